// Request range and fixed latency checks of kpd_ceq_dmrs
`include "kpd_ceq_defs.vh"

module kpd_ceq_dmrs_checker (
    input wire                     clk,
    input wire                     rst_n,
    input wire                     req_valid,
    input wire [`KPD_CEQ_RB_W-1:0] req_rb,
    input wire                     ref_valid
);

  localparam LATENCY = `KPD_CEQ_DMRS_LATENCY;
  localparam RB_MAX = 4095 + 274;

  // requests of the last LATENCY cycles, cleared by reset like the unit
  reg [LATENCY-1:0] req_history_reg;

  always @(posedge clk) begin
    if (!rst_n) req_history_reg <= {LATENCY{1'b0}};
    else req_history_reg <= {req_history_reg[LATENCY-2:0], req_valid};
  end

  property p_rb_range;
    @(posedge clk) disable iff (!rst_n) req_valid |-> req_rb <= RB_MAX;
  endproperty
  a_rb_range : assert property (p_rb_range);

  property p_latency;
    @(posedge clk) disable iff (!rst_n) ref_valid == req_history_reg[LATENCY-1];
  endproperty
  a_latency : assert property (p_latency);

endmodule

bind kpd_ceq_dmrs kpd_ceq_dmrs_checker u_dmrs_checker (
    .clk      (clk),
    .rst_n    (rst_n),
    .req_valid(req_valid),
    .req_rb   (req_rb),
    .ref_valid(ref_valid)
);
