// Partial-sum update of one path after the decision of a node
//
// Level s holds the 2^s partial sums of the last left child of size 2^s, at
// offset 2^s - 1 of the flat vector. The node's codeword bits enter at the
// node's level and are folded up through every level where the node's
// position has a one, then stored at the first level where it has a zero.
// Nodes above 32 bits are rate-0 nodes, whose bits are all zero.
`include "kpd_defs.vh"

module kpd_scl_ps #(
    parameter LEVELS = 9,
    parameter LANES  = 32
) (
    input  wire [(1<<LEVELS)-2:0] s_psum,
    input  wire [      LANES-1:0] s_x,
    input  wire [`KPD_NLOG_W-1:0] s_level,
    input  wire [     LEVELS-1:0] s_pos,
    output wire [(1<<LEVELS)-2:0] m_psum
);

  wire [(1<<LEVELS)-2:0] fold;
  wire [     LEVELS-1:0] active;

  genvar level;
  generate
    for (level = 0; level < LEVELS; level = level + 1) begin : g_level
      localparam BASE = (1 << level) - 1;
      localparam SIZE = 1 << level;
      localparam [`KPD_NLOG_W-1:0] LEVEL_ID = level;
      wire [SIZE-1:0] entry;

      if (SIZE <= LANES) begin : g_narrow
        assign entry = s_x[SIZE-1:0];
      end else begin : g_wide
        assign entry = {{(SIZE - LANES) {1'b0}}, s_x};
      end

      if (level == 0) begin : g_first
        assign fold[BASE+:SIZE] = entry;
        assign active[level] = (s_level == LEVEL_ID);
      end else begin : g_fold
        assign fold[BASE+:SIZE] = (s_level == LEVEL_ID) ? entry : {
          fold[(SIZE/2-1)+:SIZE/2], s_psum[(SIZE/2-1)+:SIZE/2] ^ fold[(SIZE/2-1)+:SIZE/2]
        };
        assign active[level] = (s_level == LEVEL_ID) | (active[level-1] & s_pos[level-1]);
      end

      assign m_psum[BASE+:SIZE] = (active[level] & ~s_pos[level]) ? fold[BASE+:SIZE] :
                                                                    s_psum[BASE+:SIZE];
    end
  endgenerate

endmodule
