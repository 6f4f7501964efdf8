// LLR buffer harness: binding, row writes and freeing of the four buffers
`include "kpd_defs.vh"

module kpd_llrbuf_props (
    input wire       clk,
    input wire       rst_n,
    input wire       s_axis_llr_tvalid,
    input wire       s_axis_llr_tlast,
    input wire       beat_cell,
    input wire       beat_slot,
    input wire [1:0] beat_sym,
    input wire       beat_prb,
    input wire [3:0] beat_re,
    input wire [3:0] beat_nre,
    input wire       s_win_valid,
    input wire       win_cell,
    input wire [1:0] win_ctx,
    input wire       win_slot,
    input wire [1:0] win_first,
    input wire [1:0] win_last,
    input wire       cancel_valid,
    input wire       cancel_cell,
    input wire [1:0] cancel_ctx,
    input wire [1:0] hold,
    input wire       rel_valid,
    input wire [1:0] rel_buf,
    input wire       retire_valid,
    input wire [2:0] retire_pick
);

  // The stream is limited to cells 0 and 1, four contexts a cell, slots 0
  // and 1, symbols 0 to 3 and PRBs 0 and 1. With eight contexts a window can
  // still be waiting when all four buffers are bound.
  localparam BUFS = `KPD_BUFS;

  wire                        s_axis_llr_tready;
  wire [`KPD_LLR_TUSER_W-1:0] tuser;
  wire                        s_win_ready;
  wire                        prog_valid;
  wire [     `KPD_CELL_W-1:0] prog_cell;
  wire [      `KPD_CTX_W-1:0] prog_ctx;
  wire                        prog_bound;
  wire [      `KPD_BUF_W-1:0] prog_buf;
  wire [      `KPD_SYM_W-1:0] prog_sym;
  wire                        prog_closed;
  wire                        rd_ready;
  wire                        rd_resp_valid;
  wire [      `KPD_ROW_W-1:0] rd_resp_data;
  wire                        rd_resp_written;
  wire [    `KPD_CAUSE_W-1:0] err_event;

  assign tuser[`KPD_TU_CELL] = {1'b0, beat_cell};
  assign tuser[`KPD_TU_SLOT] = {6'd0, beat_slot};
  assign tuser[`KPD_TU_SYM]  = {2'd0, beat_sym};
  assign tuser[`KPD_TU_REG]  = {8'd0, beat_prb};
  assign tuser[`KPD_TU_RE]   = beat_re;
  assign tuser[`KPD_TU_NRE]  = beat_nre;

  kpd_llrbuf u_llrbuf (
      .clk              (clk),
      .rst_n            (rst_n),
      .s_axis_llr_tvalid(s_axis_llr_tvalid),
      .s_axis_llr_tready(s_axis_llr_tready),
      .s_axis_llr_tdata ({`KPD_LLR_TDATA_W{1'b0}}),
      .s_axis_llr_tuser (tuser),
      .s_axis_llr_tlast (s_axis_llr_tlast),
      .s_win_valid      (s_win_valid),
      .s_win_ready      (s_win_ready),
      .s_win_cell       ({1'b0, win_cell}),
      .s_win_ctx        ({1'b0, win_ctx}),
      .s_win_slot       ({6'd0, win_slot}),
      .s_win_first_sym  ({2'd0, win_first}),
      .s_win_last_sym   ({2'd0, win_last}),
      .cancel_valid     (cancel_valid),
      .cancel_cell      ({1'b0, cancel_cell}),
      .cancel_ctx       ({1'b0, cancel_ctx}),
      .hold_cells       ({2'b00, hold}),
      .prog_valid       (prog_valid),
      .prog_cell        (prog_cell),
      .prog_ctx         (prog_ctx),
      .prog_bound       (prog_bound),
      .prog_buf         (prog_buf),
      .prog_sym         (prog_sym),
      .prog_closed      (prog_closed),
      .rd_valid         (1'b0),
      .rd_ready         (rd_ready),
      .rd_buf           ({`KPD_BUF_W{1'b0}}),
      .rd_row           ({`KPD_ROW_ADDR_W{1'b0}}),
      .rd_resp_valid    (rd_resp_valid),
      .rd_resp_data     (rd_resp_data),
      .rd_resp_written  (rd_resp_written),
      .rel_valid        (rel_valid),
      .rel_buf          (rel_buf),
      .err_event        (err_event)
  );

  // binding, row writes and frees inside the block
  wire                  binding = u_llrbuf.binding;
  wire [1:0]            bind_buf = u_llrbuf.free_buf;
  wire [2:0]            bind_ctx = {u_llrbuf.beat_cell[0], u_llrbuf.head_ctx[u_llrbuf.beat_cell][1:0]};
  wire [BUFS-1:0]       freeing = {u_llrbuf.g_alloc[3].free_this, u_llrbuf.g_alloc[2].free_this,
                                   u_llrbuf.g_alloc[1].free_this, u_llrbuf.g_alloc[0].free_this};
  wire                  row_write = u_llrbuf.u_bank.wr_valid;
  wire [1:0]            write_buf = u_llrbuf.u_bank.wr_buf;
  wire [2:0]            write_ctx = {u_llrbuf.s3_cell_reg[0], u_llrbuf.s3_ctx_reg[1:0]};
  wire [2:0]            prog_id = {prog_cell[0], prog_ctx[1:0]};
  wire [2:0]            cancel_id = {cancel_cell, cancel_ctx};

  // head windows of cells 0 and 1
  wire [1:0]            head_bound = u_llrbuf.head_bound_reg[1:0];
  wire [1:0]            head_buf_0 = u_llrbuf.head_buf_reg[0];
  wire [1:0]            head_buf_1 = u_llrbuf.head_buf_reg[1];
  wire [2:0]            head_ctx_0 = {1'b0, u_llrbuf.head_ctx[0][1:0]};
  wire [2:0]            head_ctx_1 = {1'b1, u_llrbuf.head_ctx[1][1:0]};

  // input queue head and published windows of cells 0 and 1
  wire            beat_waits = u_llrbuf.in_valid & ~u_llrbuf.in_ready;
  wire            beat_closes = u_llrbuf.act_close_early;
  wire            beat_held = u_llrbuf.hold_cells[u_llrbuf.beat_cell];
  wire [     7:0] queued = {u_llrbuf.g_win[1].u_window.valid_reg[3:0],
                            u_llrbuf.g_win[0].u_window.valid_reg[3:0]};
  wire [     7:0] queued_spare = {u_llrbuf.g_win[1].u_window.valid_reg[7:4],
                                  u_llrbuf.g_win[0].u_window.valid_reg[7:4]};
  wire [     3:0] queued_other = {|u_llrbuf.g_win[3].u_window.valid_reg,
                                  |u_llrbuf.g_win[2].u_window.valid_reg, 2'b00};

  // cancel of the previous cycle
  reg             cancel_prev_valid;
  reg  [     2:0] cancel_prev_id;
  always @(posedge clk) begin
    cancel_prev_valid <= rst_n & cancel_valid;
    cancel_prev_id <= cancel_id;
  end

  // buffer life as the harness sees it
  reg  [BUFS-1:0] held;
  reg  [BUFS-1:0] reported;
  reg  [BUFS-1:0] closed_seen;
  reg  [BUFS-1:0] released_seen;
  reg  [     2:0] owner        [0:BUFS-1];
  wire [BUFS-1:0] close_now;
  wire [BUFS-1:0] release_now;
  wire [BUFS-1:0] cancel_now;
  wire [BUFS-1:0] cancel_late;
  wire [BUFS-1:0] owned_by_cancel;
  wire [BUFS-1:0] cause_ok;
  wire [BUFS-1:0] free_late;

  genvar buffer;
  generate
    for (buffer = 0; buffer < BUFS; buffer = buffer + 1) begin : g_buf
      assign close_now[buffer] = prog_valid & prog_closed & prog_bound & (prog_buf == buffer);
      assign release_now[buffer] = rel_valid & (rel_buf == buffer);
      assign owned_by_cancel[buffer] = held[buffer] & (owner[buffer] == cancel_id);
      assign cancel_now[buffer] = cancel_valid & owned_by_cancel[buffer];
      // a buffer bound in the cycle of its context's cancel is freed one cycle later
      assign cancel_late[buffer] = cancel_prev_valid & held[buffer] &
          (owner[buffer] == cancel_prev_id);
      assign cause_ok[buffer] = cancel_now[buffer] | cancel_late[buffer] |
          ((closed_seen[buffer] | close_now[buffer]) & (released_seen[buffer] | release_now[buffer]));
      assign free_late[buffer] = held[buffer] & closed_seen[buffer] & released_seen[buffer];

      always @(posedge clk) begin
        if (!rst_n) begin
          held[buffer] <= 1'b0;
          reported[buffer] <= 1'b0;
          closed_seen[buffer] <= 1'b0;
          released_seen[buffer] <= 1'b0;
        end else begin
          if (freeing[buffer]) begin
            held[buffer] <= 1'b0;
            reported[buffer] <= 1'b0;
            closed_seen[buffer] <= 1'b0;
            released_seen[buffer] <= 1'b0;
          end else if (binding & (bind_buf == buffer)) begin
            held[buffer] <= 1'b1;
            owner[buffer] <= bind_ctx;
          end else begin
            if (prog_valid & prog_bound & (prog_buf == buffer)) reported[buffer] <= 1'b1;
            if (close_now[buffer]) closed_seen[buffer] <= 1'b1;
            if (release_now[buffer]) released_seen[buffer] <= 1'b1;
          end
        end
      end
    end
  endgenerate

  // contexts: published, closed or cancelled, then retired by the scheduler
  reg  [7:0] live;
  reg  [7:0] ctx_closed;
  reg  [7:0] ctx_cancelled;
  reg  [7:0] ctx_released;
  wire [2:0] win_id = {win_cell, win_ctx};
  wire [7:0] ctx_holds;

  genvar id;
  generate
    for (id = 0; id < 8; id = id + 1) begin : g_ctx
      assign ctx_holds[id] = |{held[0] & (owner[0] == id), held[1] & (owner[1] == id),
                               held[2] & (owner[2] == id), held[3] & (owner[3] == id)};
    end
  endgenerate

  always @(posedge clk) begin
    if (!rst_n) begin
      live <= 8'd0;
      ctx_closed <= 8'd0;
      ctx_cancelled <= 8'd0;
      ctx_released <= 8'd0;
    end else begin
      if (s_win_valid & s_win_ready) live[win_id] <= 1'b1;
      if (retire_valid) begin
        live[retire_pick] <= 1'b0;
        ctx_closed[retire_pick] <= 1'b0;
        ctx_cancelled[retire_pick] <= 1'b0;
        ctx_released[retire_pick] <= 1'b0;
      end
      if (prog_valid & prog_closed) ctx_closed[prog_id] <= 1'b1;
      if (cancel_valid) ctx_cancelled[cancel_id] <= 1'b1;
      if (rel_valid) ctx_released[owner[rel_buf]] <= 1'b1;
    end
  end

  // the same state picked by buffer or cell, for the assertions
  wire rel_allowed = reported[rel_buf] & ~released_seen[rel_buf] & ~ctx_cancelled[owner[rel_buf]];
  wire bind_clean = ~held[bind_buf];
  wire write_owned = held[write_buf] & (owner[write_buf] == write_ctx);
  wire head_0_owned = held[head_buf_0] & (owner[head_buf_0] == head_ctx_0);
  wire head_1_owned = held[head_buf_1] & (owner[head_buf_1] == head_ctx_1);
  wire queue_clean = ((queued & ~(live & ~ctx_cancelled & ~ctx_closed)) == 8'd0) &&
      (queued_spare == 8'd0) && (queued_other == 4'd0);
  wire beat_free = ~beat_held & (held != 4'hf);

  // buffer state that the helper invariant ties to the harness
  wire [BUFS-1:0] rtl_alloc = u_llrbuf.buf_alloc_reg;
  wire [BUFS-1:0] rtl_closed = u_llrbuf.buf_closed_reg;
  wire [BUFS-1:0] rtl_rel = u_llrbuf.buf_rel_reg;
  wire [BUFS-1:0] tracked;
  generate
    for (buffer = 0; buffer < BUFS; buffer = buffer + 1) begin : g_match
      wire [`KPD_CELL_W-1:0] rtl_cell = u_llrbuf.buf_cell_reg[buffer];
      wire [ `KPD_CTX_W-1:0] rtl_ctx = u_llrbuf.buf_ctx_reg[buffer];
      assign tracked[buffer] = (held[buffer] == rtl_alloc[buffer]) &&
          (held[buffer] ? (closed_seen[buffer] == rtl_closed[buffer] &&
                           released_seen[buffer] == rtl_rel[buffer] &&
                           {rtl_cell, rtl_ctx} == {1'b0, owner[buffer][2], 1'b0, owner[buffer][1:0]})
                        : (!reported[buffer] && !closed_seen[buffer] && !released_seen[buffer]));
    end
  endgenerate

  // previous cycle, for the restricted form
  reg started = 1'b0;
  always @(posedge clk) started <= 1'b1;

`ifdef FORMAL
  // planner, scheduler and gather
  assume property (@(posedge clk) started || !rst_n);
  assume property (@(posedge clk)
      !(rst_n && s_win_valid) || (!live[win_id] && win_first <= win_last && win_last - win_first <= 2'd2));
  assume property (@(posedge clk)
      !(rst_n && cancel_valid) || (live[cancel_id] && !ctx_cancelled[cancel_id] && !ctx_released[cancel_id]));
  assume property (@(posedge clk) !(rst_n && rel_valid) || rel_allowed);
  assume property (@(posedge clk)
      !(rst_n && retire_valid) || (live[retire_pick] &&
      ((ctx_closed[retire_pick] && !ctx_holds[retire_pick]) || ctx_cancelled[retire_pick])));
  assume property (@(posedge clk)
      !(rst_n && retire_valid && s_win_valid) || retire_pick != win_id);
  assume property (@(posedge clk)
      !(rst_n && retire_valid && cancel_valid) || retire_pick != cancel_id);

  a_bind_clean : assert property (@(posedge clk) !(rst_n && binding) || bind_clean);
  a_bind_single : assert property (@(posedge clk)
      !rst_n || ((!head_bound[0] || head_0_owned) && (!head_bound[1] || head_1_owned)));
  a_free_cause : assert property (@(posedge clk) !rst_n || (freeing & ~cause_ok) == 4'd0);
  a_write_bound : assert property (@(posedge clk) !(rst_n && row_write) || write_owned);
  a_free_prompt : assert property (@(posedge clk) !rst_n || free_late == 4'd0);
  a_publish_ready : assert property (@(posedge clk) !(rst_n && s_win_valid) || s_win_ready);
  a_queue_live : assert property (@(posedge clk) !rst_n || queue_clean);
  a_input_flows : assert property (@(posedge clk)
      !(rst_n && beat_waits && beat_free) || beat_closes);
  h_tracked : assert property (@(posedge clk) !rst_n || tracked == 4'hf);
`else
  m_window_new : assume property (@(posedge clk) disable iff (!rst_n)
      s_win_valid |-> !live[win_id] && win_first <= win_last && win_last - win_first <= 2'd2);
  m_cancel_live : assume property (@(posedge clk) disable iff (!rst_n)
      cancel_valid |-> live[cancel_id] && !ctx_cancelled[cancel_id] && !ctx_released[cancel_id]);
  m_release_bound : assume property (@(posedge clk) disable iff (!rst_n) rel_valid |-> rel_allowed);
  m_retire_done : assume property (@(posedge clk) disable iff (!rst_n)
      retire_valid |-> live[retire_pick] &&
      ((ctx_closed[retire_pick] && !ctx_holds[retire_pick]) || ctx_cancelled[retire_pick]));
  m_retire_alone : assume property (@(posedge clk) disable iff (!rst_n)
      retire_valid && s_win_valid |-> retire_pick != win_id);
  m_retire_after_cancel : assume property (@(posedge clk) disable iff (!rst_n)
      retire_valid && cancel_valid |-> retire_pick != cancel_id);

  a_bind_clean : assert property (@(posedge clk) disable iff (!rst_n) binding |-> bind_clean);
  a_bind_single : assert property (@(posedge clk) disable iff (!rst_n)
      (!head_bound[0] || head_0_owned) && (!head_bound[1] || head_1_owned));
  a_free_cause : assert property (@(posedge clk) disable iff (!rst_n) (freeing & ~cause_ok) == 4'd0);
  a_write_bound : assert property (@(posedge clk) disable iff (!rst_n) row_write |-> write_owned);
  a_free_prompt : assert property (@(posedge clk) disable iff (!rst_n) free_late == 4'd0);
  a_publish_ready : assert property (@(posedge clk) disable iff (!rst_n)
      s_win_valid |-> s_win_ready);
  a_queue_live : assert property (@(posedge clk) disable iff (!rst_n) queue_clean);
  a_input_flows : assert property (@(posedge clk) disable iff (!rst_n)
      beat_waits && beat_free |-> beat_closes);
  h_tracked : assert property (@(posedge clk) disable iff (!rst_n) tracked == 4'hf);
`endif

endmodule
