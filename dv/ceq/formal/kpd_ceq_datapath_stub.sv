// Stand-in for kpd_ceq_est and kpd_ceq_eq in the order proof: tokens after a fixed delay
//
// Every token field that kpd_ceq_pack reads is passed on unchanged LATENCY
// cycles later. The LLRs are replaced by a tag: bit 0 of the even and odd
// LLR of payload RE r come from tag bits 2r and 2r + 1, and every other LLR
// bit is zero, so the proof follows six bits of each group.
`include "kpd_ceq_defs.vh"

module kpd_ceq_datapath_stub #(
    parameter LATENCY = 3
) (
    input  wire                             clk,
    input  wire                             rst_n,
    input  wire                             grp_valid,
    input  wire                             grp_marker,
    input  wire                             grp_zero_valid,
    input  wire [      `KPD_CEQ_CELL_W-1:0] grp_cell,
    input  wire [      `KPD_CEQ_SLOT_W-1:0] grp_slot,
    input  wire [       `KPD_CEQ_SYM_W-1:0] grp_symbol,
    input  wire [       `KPD_CEQ_PRB_W-1:0] grp_prb,
    input  wire [     `KPD_CEQ_GROUP_W-1:0] grp_group,
    input  wire                             grp_run_end,
    input  wire                             grp_adjacent,
    input  wire                             grp_tlast,
    input  wire [    `KPD_CEQ_CREDIT_W-1:0] grp_credit,
    input  wire [                      5:0] grp_tag,
    output wire                             eq_valid,
    output wire                             eq_marker,
    output wire                             eq_zero_valid,
    output wire [      `KPD_CEQ_CELL_W-1:0] eq_cell,
    output wire [      `KPD_CEQ_SLOT_W-1:0] eq_slot,
    output wire [       `KPD_CEQ_SYM_W-1:0] eq_symbol,
    output wire [       `KPD_CEQ_PRB_W-1:0] eq_prb,
    output wire [     `KPD_CEQ_GROUP_W-1:0] eq_group,
    output wire                             eq_run_end,
    output wire                             eq_adjacent,
    output wire                             eq_tlast,
    output wire [    `KPD_CEQ_CREDIT_W-1:0] eq_credit,
    output wire [`KPD_CEQ_GROUP_LLRS_W-1:0] eq_llr
);

  localparam FIELDS_W = 1 + 1 + `KPD_CEQ_CELL_W + `KPD_CEQ_SLOT_W + `KPD_CEQ_SYM_W +
      `KPD_CEQ_PRB_W + `KPD_CEQ_GROUP_W + 1 + 1 + 1 + `KPD_CEQ_CREDIT_W + 6;

  reg [LATENCY-1:0] valid_reg;
  reg [FIELDS_W-1:0] fields_reg[0:LATENCY-1];
  wire [FIELDS_W-1:0] fields_in = {
    grp_marker,
    grp_zero_valid,
    grp_cell,
    grp_slot,
    grp_symbol,
    grp_prb,
    grp_group,
    grp_run_end,
    grp_adjacent,
    grp_tlast,
    grp_credit,
    grp_tag
  };
  wire [5:0] tag;
  integer stage;

  always @(posedge clk) begin
    if (!rst_n) valid_reg <= {LATENCY{1'b0}};
    else valid_reg <= {valid_reg[LATENCY-2:0], grp_valid};
  end

  always @(posedge clk) begin
    fields_reg[0] <= fields_in;
    for (stage = 1; stage < LATENCY; stage = stage + 1) fields_reg[stage] <= fields_reg[stage-1];
  end

  assign eq_valid = valid_reg[LATENCY-1];
  assign {eq_marker, eq_zero_valid, eq_cell, eq_slot, eq_symbol, eq_prb, eq_group, eq_run_end,
          eq_adjacent, eq_tlast, eq_credit, tag} = fields_reg[LATENCY-1];

  // tag bits in bit 0 of LLRs 2r and 2r + 1
  assign eq_llr = {
    5'd0, tag[5], 5'd0, tag[4], 5'd0, tag[3], 5'd0, tag[2], 5'd0, tag[1], 5'd0, tag[0]
  };

endmodule
