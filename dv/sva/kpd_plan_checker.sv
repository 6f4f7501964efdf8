// Bound checks of the planner: handshakes, context ownership and limits
`include "kpd_defs.vh"

module kpd_plan_checker (
    input wire                       clk,
    input wire                       rst_n,
    input wire                       plan_req_valid,
    input wire                       plan_req_ready,
    input wire [     `KPD_CELLS-1:0] plan_req_cells,
    input wire [     `KPD_CELLS-1:0] plan_busy,
    input wire                       act_rd_en,
    input wire [`KPD_CFG_ADDR_W-1:0] act_rd_addr,
    input wire [     `KPD_CELLS-1:0] act_copy_cells,
    input wire                       m_win_valid,
    input wire                       m_win_ready,
    input wire [    `KPD_CELL_W-1:0] m_win_cell,
    input wire [     `KPD_CTX_W-1:0] m_win_ctx,
    input wire [    `KPD_SLOT_W-1:0] m_win_slot,
    input wire [     `KPD_SYM_W-1:0] m_win_first_sym,
    input wire [     `KPD_SYM_W-1:0] m_win_last_sym,
    input wire                       m_commit_valid,
    input wire                       m_commit_ready,
    input wire [    `KPD_CELL_W-1:0] m_commit_cell,
    input wire [     `KPD_CTX_W-1:0] m_commit_ctx,
    input wire [                6:0] m_commit_c_count,
    input wire [                6:0] m_commit_s_count,
    input wire                       ctx_release_valid,
    input wire [  `KPD_CTX_ID_W-1:0] ctx_release_id,
    input wire [                6:0] dec_count,
    input wire [                8:0] cce_count,
    input wire [                5:0] m_limit,
    input wire [                7:0] c_limit,
    input wire                       pass2_busy,
    input wire [               27:0] c_counts,
    input wire [               27:0] s_counts,
    input wire                       pass2_push,
    input wire                       pass2_room,
    input wire [     `KPD_CELLS-1:0] pass2_pending,
    input wire [     `KPD_CELLS-1:0] parked
);

  reg  [31:0] free_shadow;
  wire [ 4:0] win_id = {m_win_cell, m_win_ctx};
  wire [ 4:0] commit_id = {m_commit_cell, m_commit_ctx};

  // contexts taken at publish and freed by a release
  always @(posedge clk) begin
    if (!rst_n) begin
      free_shadow <= 32'hffffffff;
    end else begin
      if (m_win_valid && m_win_ready) free_shadow[win_id] <= 1'b0;
      if (ctx_release_valid) free_shadow[ctx_release_id] <= 1'b1;
    end
  end

  // window channel
  win_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
    m_win_valid && !m_win_ready |=> m_win_valid && $stable(
      m_win_cell
  ) && $stable(
      m_win_ctx
  ) && $stable(
      m_win_slot
  ) && $stable(
      m_win_first_sym
  ) && $stable(
      m_win_last_sym
  ));

  win_ctx_free :
  assert property (@(posedge clk) disable iff (!rst_n) m_win_valid |-> free_shadow[win_id]);

  win_symbols :
  assert property (@(posedge clk) disable iff (!rst_n)
    m_win_valid |-> m_win_first_sym <= m_win_last_sym && m_win_last_sym <= 4'd13 &&
      m_win_last_sym <= m_win_first_sym + 4'd2);

  // commit channel
  commit_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
    m_commit_valid && !m_commit_ready |=> m_commit_valid && $stable(
      m_commit_cell
  ) && $stable(
      m_commit_ctx
  ) && $stable(
      m_commit_c_count
  ) && $stable(
      m_commit_s_count
  ));

  commit_owned :
  assert property (@(posedge clk) disable iff (!rst_n) m_commit_valid |-> !free_shadow[commit_id]);

  commit_fits :
  assert property (@(posedge clk) disable iff (!rst_n)
    m_commit_valid |-> ({1'b0, m_commit_c_count} + {1'b0, m_commit_s_count}) <= 8'd64);

  // a cell stays busy from its request to its last read and commit
  busy_after_request :
  assert property (@(posedge clk) disable iff (!rst_n)
    plan_req_valid && plan_req_ready |=> (plan_busy & $past(
      plan_req_cells
  )) == $past(
      plan_req_cells
  ));

  busy_while_reading :
  assert property (@(posedge clk) disable iff (!rst_n)
    act_rd_en |-> plan_busy[act_rd_addr[`KPD_CFG_ADDR_W-1-:`KPD_CELL_W]]);

  // one configuration a slot: no read of a cell while its COMMIT copy is due or running
  read_after_copy :
  assert property (@(posedge clk) disable iff (!rst_n)
    act_rd_en |-> !act_copy_cells[act_rd_addr[`KPD_CFG_ADDR_W-1-:`KPD_CELL_W]]);

  busy_while_committing :
  assert property (@(posedge clk) disable iff (!rst_n) m_commit_valid |-> plan_busy[m_commit_cell]);

  // a cell holds at most two requests' results and sits in the pass-2 queue once
  pass2_queue_room :
  assert property (@(posedge clk) disable iff (!rst_n) pass2_push |-> pass2_room);

  parked_behind_pass2 :
  assert property (@(posedge clk) disable iff (!rst_n) (parked & ~pass2_pending) == {`KPD_CELLS{1'b0}});

  // limits of the cell in pass 2
  decode_limit :
  assert property (@(posedge clk) disable iff (!rst_n) pass2_busy |-> dec_count <= {1'b0, m_limit});

  cce_limit :
  assert property (@(posedge clk) disable iff (!rst_n) pass2_busy |-> cce_count <= {1'b0, c_limit});

  context_lists :
  assert property (@(posedge clk) disable iff (!rst_n)
    ({1'b0, c_counts[6:0]} + {1'b0, s_counts[6:0]} <= 8'd64) &&
    ({1'b0, c_counts[13:7]} + {1'b0, s_counts[13:7]} <= 8'd64) &&
    ({1'b0, c_counts[20:14]} + {1'b0, s_counts[20:14]} <= 8'd64) &&
    ({1'b0, c_counts[27:21]} + {1'b0, s_counts[27:21]} <= 8'd64));

endmodule

bind kpd_plan kpd_plan_checker u_checker (
    .clk              (clk),
    .rst_n            (rst_n),
    .plan_req_valid   (plan_req_valid),
    .plan_req_ready   (plan_req_ready),
    .plan_req_cells   (plan_req_cells),
    .plan_busy        (plan_busy),
    .act_rd_en        (act_rd_en),
    .act_rd_addr      (act_rd_addr),
    .act_copy_cells   (act_copy_cells),
    .m_win_valid      (m_win_valid),
    .m_win_ready      (m_win_ready),
    .m_win_cell       (m_win_cell),
    .m_win_ctx        (m_win_ctx),
    .m_win_slot       (m_win_slot),
    .m_win_first_sym  (m_win_first_sym),
    .m_win_last_sym   (m_win_last_sym),
    .m_commit_valid   (m_commit_valid),
    .m_commit_ready   (m_commit_ready),
    .m_commit_cell    (m_commit_cell),
    .m_commit_ctx     (m_commit_ctx),
    .m_commit_c_count (m_commit_c_count),
    .m_commit_s_count (m_commit_s_count),
    .ctx_release_valid(ctx_release_valid),
    .ctx_release_id   (ctx_release_id),
    .dec_count        (u_pass2.u_list.dec_count_reg),
    .cce_count        (u_pass2.u_list.cce_count_reg),
    .m_limit          (u_pass2.u_limits.m_limit),
    .c_limit          (u_pass2.u_limits.c_limit),
    .pass2_busy       (p2_busy),
    .c_counts         (u_pass2.u_list.c_count_reg),
    .s_counts         (u_pass2.u_list.s_count_reg),
    .pass2_push       (p2q_push),
    .pass2_room       (p2q_ready),
    .pass2_pending    (p2_pending_reg),
    .parked           (parked_reg)
);
