// Fixed latency, passed fields and LLR range of kpd_ceq_eq
`include "kpd_ceq_defs.vh"

module kpd_ceq_eq_checker #(
    parameter int LATENCY = 7
) (
    input logic                             clk,
    input logic                             rst_n,
    input logic                             est_valid,
    input logic                             est_marker,
    input logic [      `KPD_CEQ_CELL_W-1:0] est_cell,
    input logic [       `KPD_CEQ_PRB_W-1:0] est_prb,
    input logic [     `KPD_CEQ_GROUP_W-1:0] est_group,
    input logic                             est_tlast,
    input logic [     `KPD_CEQ_SCALE_W-1:0] est_scale_mant,
    input logic                             eq_valid,
    input logic                             eq_marker,
    input logic [      `KPD_CEQ_CELL_W-1:0] eq_cell,
    input logic [       `KPD_CEQ_PRB_W-1:0] eq_prb,
    input logic [     `KPD_CEQ_GROUP_W-1:0] eq_group,
    input logic                             eq_tlast,
    input logic [`KPD_CEQ_GROUP_LLRS_W-1:0] eq_llr,
    input logic [                      2:0] ev_saturated,
    input logic [      `KPD_CEQ_CELL_W-1:0] ev_saturated_cell
);

  localparam int LLRS = `KPD_CEQ_GROUP_LLRS_W / `KPD_CEQ_LLR_W;

  // cycles since reset, so that $past never reaches into the reset
  int unsigned age;
  always_ff @(posedge clk) begin
    if (!rst_n) age <= 0;
    else if (age < LATENCY + 1) age <= age + 1;
  end

  a_fixed_latency :
  assert property (@(posedge clk) disable iff (!rst_n) age > LATENCY |-> eq_valid == $past(
      est_valid, LATENCY
  ))
  else $error("a token did not come out exactly %0d cycles after it went in", LATENCY);

  a_fields_in_order :
  assert property (@(posedge clk) disable iff (!rst_n)
    age > LATENCY && eq_valid |->
      {eq_marker, eq_cell, eq_prb, eq_group, eq_tlast} ==
      $past(
      {est_marker, est_cell, est_prb, est_group, est_tlast}, LATENCY
  ))
  else $error("token fields changed or reordered in the equalizer");

  // -32 is never sent
  logic llr_in_range;
  always_comb begin
    llr_in_range = 1'b1;
    for (int k = 0; k < LLRS; k++) begin
      if ($signed(eq_llr[k*`KPD_CEQ_LLR_W+:`KPD_CEQ_LLR_W]) < -`KPD_CEQ_LLR_MAX)
        llr_in_range = 1'b0;
    end
  end

  a_llr_range :
  assert property (@(posedge clk) disable iff (!rst_n) eq_valid |-> llr_in_range)
  else $error("an LLR of -32 was sent");

  // M = 0 gives LLRs of 0 and nothing saturated, whatever the token's z
  a_zero_scale :
  assert property (@(posedge clk) disable iff (!rst_n) age > LATENCY && eq_valid && $past(
      est_scale_mant == '0, LATENCY
  ) |-> eq_llr == '0 && ev_saturated == 3'd0)
  else $error("LLRs from a token with M = 0");

  a_saturated_count :
  assert property (@(posedge clk) disable iff (!rst_n)
    ev_saturated <= LLRS && ((eq_valid && !eq_marker) || ev_saturated == 3'd0))
  else $error("saturation count above six or without a data token");

  a_saturated_cell :
  assert property (@(posedge clk) disable iff (!rst_n)
    ev_saturated != 3'd0 |-> ev_saturated_cell == eq_cell)
  else $error("saturation counted for another cell");

endmodule

bind kpd_ceq_eq kpd_ceq_eq_checker #(
    .LATENCY(LATENCY)
) u_kpd_ceq_eq_checker (
    .clk              (clk),
    .rst_n            (rst_n),
    .est_valid        (est_valid),
    .est_marker       (est_marker),
    .est_cell         (est_cell),
    .est_prb          (est_prb),
    .est_group        (est_group),
    .est_tlast        (est_tlast),
    .est_scale_mant   (est_scale_mant),
    .eq_valid         (eq_valid),
    .eq_marker        (eq_marker),
    .eq_cell          (eq_cell),
    .eq_prb           (eq_prb),
    .eq_group         (eq_group),
    .eq_tlast         (eq_tlast),
    .eq_llr           (eq_llr),
    .ev_saturated     (ev_saturated),
    .ev_saturated_cell(ev_saturated_cell)
);
