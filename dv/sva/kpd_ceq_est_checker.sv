// Token order, latency, noise close and queue checks of kpd_ceq_est
`include "kpd_ceq_defs.vh"

module kpd_ceq_est_checker #(
    parameter ID_W = 34
) (
    input wire                         clk,
    input wire                         rst_n,
    input wire                         grp_valid,
    input wire                         grp_marker,
    input wire [  `KPD_CEQ_CELL_W-1:0] grp_cell,
    input wire [ `KPD_CEQ_GROUP_W-1:0] grp_group,
    input wire                         grp_unit_start,
    input wire                         grp_unit_end,
    input wire                         grp_tlast,
    input wire [             ID_W-1:0] grp_id,
    input wire                         ref_valid,
    input wire                         est_valid,
    input wire                         est_marker,
    input wire [             ID_W-1:0] est_id,
    input wire                         noise_valid,
    input wire [  `KPD_CEQ_CELL_W-1:0] noise_cell,
    input wire [                  2:0] noise_count,
    input wire                         noise_close
);

  localparam LATENCY = `KPD_CEQ_DMRS_LATENCY;
  localparam LOOK_AHEAD = 4;
  // a token whose look-ahead is in leaves within the DMRS delay, the queue
  // write, four queued groups ahead of it and five pipeline stages
  localparam BOUND = LATENCY + 1 + LOOK_AHEAD + 5;
  localparam FIFO_W = 6;
  localparam FIFO_DEPTH = 1 << FIFO_W;
  localparam CELLS = `KPD_CEQ_CELLS;
  localparam CNT_W = 32;

  wire                 in_token = grp_valid;
  wire                 in_sample = grp_valid && !grp_marker && !grp_unit_start;

  // tokens in flight, in input order
  reg  [     ID_W-1:0] token_fifo                                           [0:FIFO_DEPTH-1];
  reg  [   FIFO_W-1:0] token_wr_reg;
  reg  [   FIFO_W-1:0] token_rd_reg;
  reg  [     FIFO_W:0] token_level_reg;

  // tokens whose look-ahead is complete, and tokens out
  reg  [          2:0] open_reg;
  reg  [          2:0] open_next;
  reg  [    CNT_W-1:0] complete_reg;
  reg  [    CNT_W-1:0] complete_next;
  reg  [    CNT_W-1:0] complete_hist                                        [0:BOUND-1];
  reg  [    CNT_W-1:0] out_reg;
  reg  [    BOUND-1:0] hist_valid_reg;

  // unit and PRB framing of the input
  reg                  unit_open_reg;
  reg  [          1:0] prb_next_group_reg;
  reg  [      LATENCY-1:0] ref_due_reg;

  // noise samples per cell, and the closes in order with their targets
  reg  [    CNT_W-1:0] sample_in_reg                                        [0:CELLS-1];
  reg  [    CNT_W-1:0] sample_out_reg                                       [0:CELLS-1];
  reg  [CNT_W+`KPD_CEQ_CELL_W-1:0] close_fifo                               [0:FIFO_DEPTH-1];
  reg  [   FIFO_W-1:0] close_wr_reg;
  reg  [   FIFO_W-1:0] close_rd_reg;
  reg  [     FIFO_W:0] close_level_reg;
  wire [    CNT_W-1:0] close_target = close_fifo[close_rd_reg][CNT_W-1:0];
  wire [`KPD_CEQ_CELL_W-1:0] close_cell = close_fifo[close_rd_reg][CNT_W+:`KPD_CEQ_CELL_W];

  integer              index;

  always @* begin
    open_next     = open_reg;
    complete_next = complete_reg;
    if (in_token) begin
      if (grp_marker || grp_unit_end) begin
        complete_next = complete_reg + {{(CNT_W - 3) {1'b0}}, open_reg} + 1;
        open_next     = 3'd0;
      end else if (open_reg == LOOK_AHEAD[2:0]) begin
        complete_next = complete_reg + 1;
      end else begin
        open_next = open_reg + 3'd1;
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      token_wr_reg <= {FIFO_W{1'b0}};
      token_rd_reg <= {FIFO_W{1'b0}};
      token_level_reg <= {(FIFO_W + 1) {1'b0}};
      open_reg <= 3'd0;
      complete_reg <= {CNT_W{1'b0}};
      out_reg <= {CNT_W{1'b0}};
      hist_valid_reg <= {BOUND{1'b0}};
      unit_open_reg <= 1'b0;
      prb_next_group_reg <= 2'd0;
      ref_due_reg <= {LATENCY{1'b0}};
      close_wr_reg <= {FIFO_W{1'b0}};
      close_rd_reg <= {FIFO_W{1'b0}};
      close_level_reg <= {(FIFO_W + 1) {1'b0}};
      for (index = 0; index < CELLS; index = index + 1) begin
        sample_in_reg[index]  <= {CNT_W{1'b0}};
        sample_out_reg[index] <= {CNT_W{1'b0}};
      end
    end else begin
      if (in_token) begin
        token_fifo[token_wr_reg] <= grp_id;
        token_wr_reg <= token_wr_reg + 1'b1;
      end
      if (est_valid) token_rd_reg <= token_rd_reg + 1'b1;
      token_level_reg <= token_level_reg + {{FIFO_W{1'b0}}, in_token} -
                         {{FIFO_W{1'b0}}, est_valid};

      open_reg <= open_next;
      complete_reg <= complete_next;
      out_reg <= out_reg + {{(CNT_W - 1) {1'b0}}, est_valid};
      hist_valid_reg <= {hist_valid_reg[BOUND-2:0], 1'b1};
      complete_hist[0] <= complete_next;
      for (index = 1; index < BOUND; index = index + 1)
        complete_hist[index] <= complete_hist[index-1];

      if (in_token && !grp_marker) begin
        if (grp_unit_start) unit_open_reg <= 1'b1;
        if (grp_unit_end) unit_open_reg <= 1'b0;
        prb_next_group_reg <= (grp_group == 2'd2) ? 2'd0 : grp_group + 2'd1;
      end
      ref_due_reg <= {ref_due_reg[LATENCY-2:0], in_token && !grp_marker && grp_group == 2'd0};

      if (in_sample) sample_in_reg[grp_cell] <= sample_in_reg[grp_cell] + 1;
      if (noise_valid) sample_out_reg[noise_cell] <= sample_out_reg[noise_cell] + 1;
      if (in_token && grp_tlast) begin
        close_fifo[close_wr_reg] <= {grp_cell, sample_in_reg[grp_cell] + {{(CNT_W - 1) {1'b0}},
                                                                         in_sample}};
        close_wr_reg <= close_wr_reg + 1'b1;
      end
      if (noise_close) close_rd_reg <= close_rd_reg + 1'b1;
      close_level_reg <= close_level_reg + {{FIFO_W{1'b0}}, in_token && grp_tlast} -
                         {{FIFO_W{1'b0}}, noise_close};
    end
  end

  // every token leaves once, in input order, unchanged
  property p_out_in_order;
    @(posedge clk) disable iff (!rst_n)
    est_valid |-> token_level_reg != 0 && est_id == token_fifo[token_rd_reg];
  endproperty
  a_out_in_order : assert property (p_out_in_order);

  property p_in_flight_bound;
    @(posedge clk) disable iff (!rst_n) token_level_reg < FIFO_DEPTH;
  endproperty
  a_in_flight_bound : assert property (p_in_flight_bound);

  // a token whose look-ahead has arrived leaves within BOUND cycles
  property p_latency;
    @(posedge clk) disable iff (!rst_n)
    hist_valid_reg[BOUND-1] |->
        out_reg + {{(CNT_W - 1) {1'b0}}, est_valid} >= complete_hist[BOUND-1];
  endproperty
  a_latency : assert property (p_latency);

  // input framing that the estimator relies on
  property p_unit_start_group0;
    @(posedge clk) disable iff (!rst_n)
    grp_valid && grp_unit_start |-> !grp_marker && grp_group == 2'd0 && !unit_open_reg;
  endproperty
  a_unit_start_group0 : assert property (p_unit_start_group0);

  property p_unit_end_group2;
    @(posedge clk) disable iff (!rst_n)
    grp_valid && grp_unit_end |-> !grp_marker && grp_group == 2'd2;
  endproperty
  a_unit_end_group2 : assert property (p_unit_end_group2);

  property p_group_in_unit;
    @(posedge clk) disable iff (!rst_n)
    grp_valid && !grp_marker && !grp_unit_start |-> unit_open_reg;
  endproperty
  a_group_in_unit : assert property (p_group_in_unit);

  property p_marker_between_units;
    @(posedge clk) disable iff (!rst_n) grp_valid && grp_marker |-> !unit_open_reg;
  endproperty
  a_marker_between_units : assert property (p_marker_between_units);

  property p_prb_groups_in_order;
    @(posedge clk) disable iff (!rst_n)
    grp_valid && !grp_marker |-> grp_group == prb_next_group_reg;
  endproperty
  a_prb_groups_in_order : assert property (p_prb_groups_in_order);

  property p_prb_groups_back_to_back;
    @(posedge clk) disable iff (!rst_n)
    grp_valid && !grp_marker && grp_group != 2'd2 |=> grp_valid && !grp_marker;
  endproperty
  a_prb_groups_back_to_back : assert property (p_prb_groups_back_to_back);

  property p_ref_aligned;
    @(posedge clk) disable iff (!rst_n) ref_valid == ref_due_reg[LATENCY-1];
  endproperty
  a_ref_aligned : assert property (p_ref_aligned);

  // noise samples ride with their token, and a close follows the samples of
  // every token of its cell taken before the close
  property p_noise_with_group;
    @(posedge clk) disable iff (!rst_n)
    noise_valid |-> est_valid && !est_marker && noise_count != 3'd0;
  endproperty
  a_noise_with_group : assert property (p_noise_with_group);

  property p_close_after_samples;
    @(posedge clk) disable iff (!rst_n)
    noise_close |-> close_level_reg != 0 && noise_cell == close_cell &&
        sample_out_reg[noise_cell] + {{(CNT_W - 1) {1'b0}}, noise_valid} == close_target;
  endproperty
  a_close_after_samples : assert property (p_close_after_samples);

endmodule

// The queue may hold a blocked head with three groups of its unit behind it,
// plus the group arriving in that cycle, and never more.
module kpd_ceq_est_queue_checker #(
    parameter DEPTH_W = 3
) (
    input wire             clk,
    input wire             rst_n,
    input wire             push,
    input wire             pop,
    input wire [DEPTH_W:0] count
);

  localparam DEPTH = 1 << DEPTH_W;
  localparam PEAK = 5;

  property p_no_overflow;
    @(posedge clk) disable iff (!rst_n) push && !pop |-> count < DEPTH;
  endproperty
  a_no_overflow : assert property (p_no_overflow);

  property p_peak;
    @(posedge clk) disable iff (!rst_n) count <= PEAK;
  endproperty
  a_peak : assert property (p_peak);

  property p_pop_nonempty;
    @(posedge clk) disable iff (!rst_n) pop |-> count != 0;
  endproperty
  a_pop_nonempty : assert property (p_pop_nonempty);

endmodule

bind kpd_ceq_est kpd_ceq_est_checker #(
    .ID_W(INFO_W)
) u_est_checker (
    .clk           (clk),
    .rst_n         (rst_n),
    .grp_valid     (grp_valid),
    .grp_marker    (grp_marker),
    .grp_cell      (grp_cell),
    .grp_group     (grp_group),
    .grp_unit_start(grp_unit_start),
    .grp_unit_end  (grp_unit_end),
    .grp_tlast     (grp_tlast),
    .grp_id        ({grp_marker, grp_zero_valid, grp_cell, grp_slot, grp_symbol, grp_prb,
                     grp_group, grp_run_start, grp_run_end, grp_adjacent, grp_tlast,
                     grp_antennas, grp_credit, grp_scale_mant, grp_scale_shift}),
    .ref_valid     (ref_valid),
    .est_valid     (est_valid),
    .est_marker    (est_marker),
    .est_id        ({est_marker, est_zero_valid, est_cell, est_slot, est_symbol, est_prb,
                     est_group, est_run_start, est_run_end, est_adjacent, est_tlast,
                     est_antennas, est_credit, est_scale_mant, est_scale_shift}),
    .noise_valid   (noise_valid),
    .noise_cell    (noise_cell),
    .noise_count   (noise_count),
    .noise_close   (noise_close)
);

bind kpd_ceq_est_queue kpd_ceq_est_queue_checker #(
    .DEPTH_W(DEPTH_W)
) u_queue_checker (
    .clk  (clk),
    .rst_n(rst_n),
    .push (push),
    .pop  (pop),
    .count(count_reg)
);
