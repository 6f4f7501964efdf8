// Least reliable remaining position of one path's node LLRs
//
// A five-level tree of compare-select cells finds the smallest magnitude
// among the lanes still in s_mask. The right input wins only when it is
// strictly smaller, so equal magnitudes go to the lower lane.
`include "kpd_defs.vh"

module kpd_scl_min #(
    parameter LANES = 32,
    parameter MAG_W = 7
) (
    input  wire [  LANES*MAG_W-1:0] s_mag,
    input  wire [        LANES-1:0] s_mask,
    output wire [$clog2(LANES)-1:0] m_index,
    output wire [        MAG_W-1:0] m_mag
);

  localparam INDEX_W = $clog2(LANES);
  localparam KEY_W = MAG_W + 1;
  localparam NODES = 2 * LANES - 1;

  // node n has children 2n + 1 and 2n + 2, leaves from LANES - 1 on
  // verilator lint_off UNUSEDSIGNAL
  // the root's mask bit is dropped, since searches past the node size are never read
  wire [  NODES*KEY_W-1:0] key;
  // verilator lint_on UNUSEDSIGNAL
  wire [NODES*INDEX_W-1:0] index;

  genvar node;
  generate
    for (node = 0; node < NODES; node = node + 1) begin : g_node
      if (node >= LANES - 1) begin : g_leaf
        localparam integer LANE = node - (LANES - 1);
        localparam [INDEX_W-1:0] LANE_ID = LANE[INDEX_W-1:0];
        // a masked lane sorts after every real magnitude
        assign key[node*KEY_W+:KEY_W] = {~s_mask[LANE], s_mag[LANE*MAG_W+:MAG_W]};
        assign index[node*INDEX_W+:INDEX_W] = LANE_ID;
      end else begin : g_cell
        wire [KEY_W-1:0] left_key;
        wire [KEY_W-1:0] right_key;
        wire             take_right;

        assign left_key = key[(2*node+1)*KEY_W+:KEY_W];
        assign right_key = key[(2*node+2)*KEY_W+:KEY_W];
        assign take_right = right_key < left_key;
        assign key[node*KEY_W+:KEY_W] = take_right ? right_key : left_key;
        assign index[node*INDEX_W+:INDEX_W] = take_right ? index[(2*node+2)*INDEX_W+:INDEX_W] :
                                                           index[(2*node+1)*INDEX_W+:INDEX_W];
      end
    end
  endgenerate

  assign m_index = index[INDEX_W-1:0];
  assign m_mag   = key[MAG_W-1:0];

endmodule
