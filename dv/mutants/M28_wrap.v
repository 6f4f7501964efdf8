`include "kpd_defs.vh"

// Root kind compared only for root levels the decoder can load (0 to 9)
module M28_wrap (
    input  wire                         clk,
    input  wire [        `KPD_NMAX-1:0] frozen,
    input  wire [      `KPD_NLOG_W-1:0] root_level,
    input  wire [      `KPD_NLOG_W-1:0] look_level,
    input  wire [$clog2(`KPD_NMAX)-1:0] look_pos,
    output wire [                  2:0] root_kind,
    output wire [                  2:0] look_kind
);

  wire [2:0] node_root_kind;

  kpd_scl_node u_node (
      .clk       (clk),
      .frozen    (frozen),
      .root_level(root_level),
      .look_level(look_level),
      .look_pos  (look_pos),
      .root_kind (node_root_kind),
      .look_kind (look_kind)
  );

  assign root_kind = (root_level <= $clog2(`KPD_NMAX)) ? node_root_kind : 3'd0;

endmodule
