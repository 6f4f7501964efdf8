// Partial-sum update of one path after the decision of a leaf
//
// Level s holds the 2^s partial sums of the last left child of size 2^s, at
// offset 2^s - 1 of the flat vector. The new decision is folded up through
// every level where the leaf index has a one and stored at the first level
// where it has a zero.
`include "kpd_defs.vh"

module kpd_scl_ps #(
    parameter LEVELS = 9
) (
    input  wire [(1<<LEVELS)-2:0] s_psum,
    input  wire                   s_bit,
    input  wire [     LEVELS-1:0] s_leaf,
    output wire [(1<<LEVELS)-2:0] m_psum
);

  wire [(1<<LEVELS)-2:0] fold;
  wire [     LEVELS-1:0] ones_below;

  assign fold[0] = s_bit;
  assign ones_below[0] = 1'b1;

  genvar level;
  generate
    for (level = 0; level < LEVELS; level = level + 1) begin : g_level
      localparam BASE = (1 << level) - 1;
      localparam SIZE = 1 << level;

      if (level > 0) begin : g_fold
        assign fold[BASE+:SIZE] = {
          fold[(SIZE/2-1)+:SIZE/2], s_psum[(SIZE/2-1)+:SIZE/2] ^ fold[(SIZE/2-1)+:SIZE/2]
        };
        assign ones_below[level] = ones_below[level-1] & s_leaf[level-1];
      end

      assign m_psum[BASE+:SIZE] = (ones_below[level] & ~s_leaf[level]) ? fold[BASE+:SIZE] :
                                                                         s_psum[BASE+:SIZE];
    end
  endgenerate

endmodule
