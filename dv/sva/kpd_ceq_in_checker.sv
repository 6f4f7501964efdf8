// Token, credit, flow-control and update-count checks of kpd_ceq_in
`include "kpd_ceq_defs.vh"

module kpd_ceq_in_checker (
    input wire                             clk,
    input wire                             rst_n,
    input wire                             s_axis_re_tvalid,
    input wire                             s_axis_re_tready,
    input wire [  `KPD_CEQ_RE_TUSER_W-1:0] s_axis_re_tuser,
    input wire                             s_axis_re_tlast,
    input wire                             ctrl_enable,
    input wire [       `KPD_CEQ_CELLS-1:0] commit_take,
    input wire [       `KPD_CEQ_CELLS-1:0] update_done,
    input wire [       `KPD_CEQ_CELLS-1:0] update_pending,
    input wire                             grp_valid,
    input wire                             grp_marker,
    input wire [      `KPD_CEQ_CELL_W-1:0] grp_cell,
    input wire [      `KPD_CEQ_SLOT_W-1:0] grp_slot,
    input wire [       `KPD_CEQ_SYM_W-1:0] grp_symbol,
    input wire [       `KPD_CEQ_PRB_W-1:0] grp_prb,
    input wire [     `KPD_CEQ_GROUP_W-1:0] grp_group,
    input wire                             grp_run_start,
    input wire                             grp_tlast,
    input wire [    `KPD_CEQ_CREDIT_W-1:0] grp_credit,
    input wire [     `KPD_CEQ_SCALE_W-1:0] grp_scale_mant,
    input wire [     `KPD_CEQ_SHIFT_W-1:0] grp_scale_shift,
    input wire                             dmrs_req_valid,
    input wire [`KPD_CEQ_CREDIT_CNT_W-1:0] credit,
    input wire                             first_wait,
    input wire                             first_go,
    input wire                             first_valid,
    input wire [      `KPD_CEQ_CELL_W-1:0] first_cell,
    input wire                             first_settings,
    input wire                             run_accept,
    input wire [       `KPD_CEQ_CELLS-1:0] had_run,
    input wire                             ring_write,
    input wire [                      4:0] ring_wr_base,
    input wire [                      4:0] ring_rd_ptr,
    input wire [                      3:0] queue_wr_ptr,
    input wire [                      3:0] queue_rd_ptr,
    input wire [                      1:0] queue_push
);

  localparam CELLS = `KPD_CEQ_CELLS;
  localparam KEY_W = `KPD_CEQ_SLOT_W + `KPD_CEQ_SYM_W;
  localparam [`KPD_CEQ_CREDIT_CNT_W-1:0] CREDIT_FULL = `KPD_CEQ_FIFO_DEPTH;

  // PRBs whose three groups were taken in order, in stream order. Tokens
  // leave in stream order, so each released PRB must match one of them,
  // after the one matched by the token before it.
  wire take = s_axis_re_tvalid & s_axis_re_tready;
  wire [`KPD_CEQ_CELL_W-1:0] in_cell = s_axis_re_tuser[`KPD_CEQ_TU_CELL];
  wire [KEY_W-1:0] in_key = {s_axis_re_tuser[`KPD_CEQ_TU_SLOT], s_axis_re_tuser[`KPD_CEQ_TU_SYM]};
  wire [`KPD_CEQ_CORESET_W-1:0] in_coreset = s_axis_re_tuser[`KPD_CEQ_TU_CORESET];
  wire [`KPD_CEQ_PRB_W-1:0] in_prb = s_axis_re_tuser[`KPD_CEQ_TU_PRB];
  wire [`KPD_CEQ_GROUP_W-1:0] in_group = s_axis_re_tuser[`KPD_CEQ_TU_GROUP];
  wire in_close = s_axis_re_tuser[`KPD_CEQ_TU_RUN_END] | s_axis_re_tlast;

  typedef struct packed {
    logic [`KPD_CEQ_CELL_W-1:0] cell_no;
    logic [KEY_W-1:0]           key;
    logic [`KPD_CEQ_PRB_W-1:0]  prb;
  } arrival_t;

  reg [1:0] chain_reg;
  arrival_t chain_reg_id;
  reg [`KPD_CEQ_CORESET_W-1:0] chain_coreset_reg;
  arrival_t arrivals[$];
  reg whole_miss_reg;

  wire arrival_t in_id = '{cell_no: in_cell, key: in_key, prb: in_prb};
  wire arrival_t token_id = '{cell_no: grp_cell, key: {grp_slot, grp_symbol}, prb: grp_prb};
  wire continues = (chain_reg_id == in_id) & (chain_coreset_reg == in_coreset);

  always @(posedge clk) begin
    if (!rst_n) begin
      chain_reg      <= 2'd0;
      whole_miss_reg <= 1'b0;
      arrivals.delete();
    end else begin
      if (take) begin
        chain_reg_id      <= in_id;
        chain_coreset_reg <= in_coreset;
        if (in_group == 2'd0 && !in_close) chain_reg <= 2'd1;
        else if (in_group == 2'd1 && chain_reg == 2'd1 && continues && !in_close) chain_reg <= 2'd2;
        else chain_reg <= 2'd0;
        if (in_group == 2'd2 && chain_reg == 2'd2 && continues) arrivals.push_back(in_id);
      end
      whole_miss_reg <= 1'b0;
      if (grp_valid && !grp_marker && grp_group == 2'd0) begin
        while (arrivals.size() != 0 && arrivals[0] != token_id) void'(arrivals.pop_front());
        if (arrivals.size() == 0) whole_miss_reg <= 1'b1;
        else void'(arrivals.pop_front());
      end
    end
  end

  // one token a cycle: groups of a PRB in order, in consecutive cycles
  a_group_range :
  assert property (@(posedge clk) disable iff (!rst_n) grp_valid |-> grp_group != 2'd3);

  a_group_next :
  assert property (@(posedge clk) disable iff (!rst_n)
      grp_valid && !grp_marker && grp_group != 2'd2 |=>
      grp_valid && !grp_marker && grp_group == $past(
      grp_group
  ) + 2'd1 && grp_prb == $past(
      grp_prb
  ) && grp_cell == $past(
      grp_cell
  ));

  a_group_prev :
  assert property (@(posedge clk) disable iff (!rst_n)
      grp_valid && !grp_marker && grp_group != 2'd0 |->
      $past(
      grp_valid
  ) && !$past(
      grp_marker
  ) && $past(
      grp_group
  ) == grp_group - 2'd1);

  // no token of a PRB that did not arrive whole
  a_whole :
  assert property (@(posedge clk) disable iff (!rst_n) !whole_miss_reg);

  // markers and flags
  a_marker :
  assert property (@(posedge clk) disable iff (!rst_n)
      grp_valid && grp_marker |-> grp_tlast && grp_credit == 2'd2 && !dmrs_req_valid);

  a_tlast_group :
  assert property (@(posedge clk) disable iff (!rst_n)
      grp_valid && !grp_marker && grp_tlast |-> grp_group == 2'd2 && grp_credit == 2'd2);

  a_credit_token :
  assert property (@(posedge clk) disable iff (!rst_n)
      grp_valid && !grp_marker && !grp_tlast |-> grp_credit == 2'd1);

  a_dmrs_request :
  assert property (@(posedge clk) disable iff (!rst_n)
      dmrs_req_valid == (grp_valid && !grp_marker && grp_group == 2'd0));

  // one scale for every token of a run, and none on a marker
  localparam SCALE_ALL_W = `KPD_CEQ_SCALE_W + `KPD_CEQ_SHIFT_W;

  wire [SCALE_ALL_W-1:0] grp_scale = {grp_scale_mant, grp_scale_shift};
  reg  [SCALE_ALL_W-1:0] run_scale_reg;

  always @(posedge clk) begin
    if (grp_valid && !grp_marker) run_scale_reg <= grp_scale;
  end

  a_scale_marker :
  assert property (@(posedge clk) disable iff (!rst_n)
      grp_valid && grp_marker |-> grp_scale == {SCALE_ALL_W{1'b0}});

  a_scale_run :
  assert property (@(posedge clk) disable iff (!rst_n)
      grp_valid && !grp_marker && !grp_run_start |-> grp_scale == run_scale_reg);

  // the scale is taken as the first beat leaves, with every request answered
  a_scale_settled :
  assert property (@(posedge clk) disable iff (!rst_n) first_go |-> !update_pending[first_cell]);

  // credit counter
  a_credit_range :
  assert property (@(posedge clk) disable iff (!rst_n) credit <= CREDIT_FULL);

  a_take_with_credit :
  assert property (@(posedge clk) disable iff (!rst_n) take |-> credit >= 2);

  // tready is low only in reset, for want of credit, or while a first beat waits
  a_ready_cause :
  assert property (@(posedge clk) !s_axis_re_tready |-> !rst_n || credit < 2 || first_wait);

  a_wait_cause :
  assert property (@(posedge clk) disable iff (!rst_n)
      first_wait |-> first_valid && (update_pending[first_cell] || commit_take[first_cell]));

  // CTRL.ENABLE of a run is the value in the cycle after its first beat was
  // taken, however long the beat waits, and a clear since then forgets the run
  reg  taken_reg;
  reg  enable_reg;
  reg  kept_reg;

  wire beat_enable = taken_reg ? ctrl_enable : enable_reg;
  wire beat_kept = ctrl_enable & (taken_reg | kept_reg);

  always @(posedge clk) begin
    if (!rst_n) begin
      taken_reg  <= 1'b0;
      enable_reg <= 1'b0;
      kept_reg   <= 1'b0;
    end else begin
      taken_reg  <= take;
      enable_reg <= beat_enable;
      kept_reg   <= beat_kept;
    end
  end

  a_enable_at_take :
  assert property (@(posedge clk) disable iff (!rst_n) first_go |=> run_accept == $past(
      beat_enable && first_settings
  ));

  a_enable_forgets :
  assert property (@(posedge clk) disable iff (!rst_n) first_go && !beat_kept |=> !had_run[$past(
      first_cell
  )]);

  // update counts
  genvar count_cell;
  generate
    for (count_cell = 0; count_cell < CELLS; count_cell = count_cell + 1) begin : g_count
      a_update_answered :
      assert property (@(posedge clk) disable iff (!rst_n)
          update_done[count_cell] |-> update_pending[count_cell]);
    end
  endgenerate

  // ring and release queue
  a_ring_room :
  assert property (@(posedge clk) disable iff (!rst_n)
      ring_write |-> 5'(ring_wr_base - ring_rd_ptr) < 5'd16);

  a_queue_room :
  assert property (@(posedge clk) disable iff (!rst_n)
      4'(queue_wr_ptr - queue_rd_ptr) + {2'd0, queue_push} <= 4'd8);

endmodule

bind kpd_ceq_in kpd_ceq_in_checker u_in_checker (
    .clk             (clk),
    .rst_n           (rst_n),
    .s_axis_re_tvalid(s_axis_re_tvalid),
    .s_axis_re_tready(s_axis_re_tready),
    .s_axis_re_tuser (s_axis_re_tuser),
    .s_axis_re_tlast (s_axis_re_tlast),
    .ctrl_enable     (ctrl_enable),
    .commit_take     (commit_take),
    .update_done     (update_done),
    .update_pending  (update_pending),
    .grp_valid       (grp_valid),
    .grp_marker      (grp_marker),
    .grp_cell        (grp_cell),
    .grp_slot        (grp_slot),
    .grp_symbol      (grp_symbol),
    .grp_prb         (grp_prb),
    .grp_group       (grp_group),
    .grp_run_start   (grp_run_start),
    .grp_tlast       (grp_tlast),
    .grp_credit      (grp_credit),
    .grp_scale_mant  (grp_scale_mant),
    .grp_scale_shift (grp_scale_shift),
    .dmrs_req_valid  (dmrs_req_valid),
    .credit          (u_entry.credit_reg),
    .first_wait      (u_entry.s0_wait),
    .first_go        (u_entry.s0_go & u_entry.s0_first_reg),
    .first_valid     (u_entry.s0_valid_reg & u_entry.s0_first_reg),
    .first_cell      (u_entry.s0_cell_reg),
    .first_settings  (u_check.cfg_pick[`KPD_CEQ_C_ENABLE] & u_check.desc_pick[`KPD_CEQ_D_VALID]),
    .run_accept      (u_check.r1_accept_reg),
    .had_run         (u_entry.had_run_reg),
    .ring_write      (u_out.ring_write),
    .ring_wr_base    (u_out.wr_base),
    .ring_rd_ptr     (u_out.rd_ptr_reg),
    .queue_wr_ptr    (u_frame.wr_ptr_reg),
    .queue_rd_ptr    (u_frame.rd_ptr_reg),
    .queue_push      ({1'b0, u_frame.push_first} + {1'b0, u_frame.push_second})
);
