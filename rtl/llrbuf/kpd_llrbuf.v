// LLR occasion buffers
//
// Beats pass a two-entry input queue, then a classify stage that matches
// them against the head window of their cell_index, binds a buffer and closes
// windows, then the REG gearbox, then the row write. Progress events travel
// down the same pipeline, so the scheduler hears of a symbol only after its
// last row is in the RAM. A buffer is freed once its window is closed and the
// gather has released it, or at once when its context is cancelled. A cancel
// reaches the beat classification only from the next cycle, so it never
// holds a beat, and whatever a beat did to the cancelled window in the
// cancel's own cycle is undone one cycle later.
`include "kpd_defs.vh"

module kpd_llrbuf (
    input  wire                        clk,
    input  wire                        rst_n,
    input  wire                        s_axis_llr_tvalid,
    output wire                        s_axis_llr_tready,
    input  wire [`KPD_LLR_TDATA_W-1:0] s_axis_llr_tdata,
    input  wire [`KPD_LLR_TUSER_W-1:0] s_axis_llr_tuser,
    input  wire                        s_axis_llr_tlast,
    input  wire                        s_win_valid,
    output wire                        s_win_ready,
    input  wire [     `KPD_CELL_W-1:0] s_win_cell,
    input  wire [      `KPD_CTX_W-1:0] s_win_ctx,
    input  wire [     `KPD_SLOT_W-1:0] s_win_slot,
    input  wire [      `KPD_SYM_W-1:0] s_win_first_sym,
    input  wire [      `KPD_SYM_W-1:0] s_win_last_sym,
    input  wire                        cancel_valid,
    input  wire [     `KPD_CELL_W-1:0] cancel_cell,
    input  wire [      `KPD_CTX_W-1:0] cancel_ctx,
    input  wire [      `KPD_CELLS-1:0] hold_cells,
    output wire                        prog_valid,
    output wire [     `KPD_CELL_W-1:0] prog_cell,
    output wire [      `KPD_CTX_W-1:0] prog_ctx,
    output wire                        prog_bound,
    output wire [      `KPD_BUF_W-1:0] prog_buf,
    output wire [      `KPD_SYM_W-1:0] prog_sym,
    output wire                        prog_closed,
    input  wire                        rd_valid,
    output wire                        rd_ready,
    input  wire [      `KPD_BUF_W-1:0] rd_buf,
    input  wire [ `KPD_ROW_ADDR_W-1:0] rd_row,
    output wire                        rd_resp_valid,
    output wire [      `KPD_ROW_W-1:0] rd_resp_data,
    output wire                        rd_resp_written,
    input  wire                        rel_valid,
    input  wire [      `KPD_BUF_W-1:0] rel_buf,
    output wire [    `KPD_CAUSE_W-1:0] err_event
);

  localparam IN_W = `KPD_LLR_TDATA_W + `KPD_LLR_TUSER_W + 1;
  localparam WIDE_W = 2 * `KPD_ROW_W - 24;
  localparam RE_BITS = 2 * `KPD_LLR_W;
  localparam RES_PER_BEAT = `KPD_LLRS_PER_BEAT / 2;
  localparam [`KPD_SYM_W-1:0] NO_SYM = {`KPD_SYM_W{1'b1}};
  localparam [`KPD_ROW_ADDR_W-1:0] ROW_SYM1 = `KPD_NPRB;
  localparam [`KPD_ROW_ADDR_W-1:0] ROW_SYM2 = 2 * `KPD_NPRB;

  // input queue
  wire                        in_valid;
  wire                        in_ready;
  wire [            IN_W-1:0] in_data;
  // verilator lint_off UNUSEDSIGNAL
  // the input queue level is not needed, tready comes from the queue itself
  wire [                 1:0] in_level;
  // verilator lint_on UNUSEDSIGNAL
  wire [`KPD_LLR_TDATA_W-1:0] beat_tdata;
  wire [`KPD_LLR_TUSER_W-1:0] beat_tuser;
  wire                        beat_last;
  wire [     `KPD_CELL_W-1:0] beat_cell;
  wire [     `KPD_SLOT_W-1:0] beat_slot;
  wire [      `KPD_SYM_W-1:0] beat_sym;
  wire [      `KPD_PRB_W-1:0] beat_prb;
  wire [                 3:0] beat_re;
  wire [                 3:0] beat_nre;

  kpd_fifo #(
      .WIDTH  (IN_W),
      .DEPTH_W(1)
  ) u_in (
      .clk    (clk),
      .rst_n  (rst_n),
      .s_valid(s_axis_llr_tvalid),
      .s_ready(s_axis_llr_tready),
      .s_data ({s_axis_llr_tlast, s_axis_llr_tuser, s_axis_llr_tdata}),
      .m_valid(in_valid),
      .m_ready(in_ready),
      .m_data (in_data),
      .level  (in_level)
  );

  assign beat_tdata = in_data[`KPD_LLR_TDATA_W-1:0];
  assign beat_tuser = in_data[`KPD_LLR_TDATA_W+:`KPD_LLR_TUSER_W];
  assign beat_last  = in_data[IN_W-1];
  assign beat_cell  = beat_tuser[`KPD_TU_CELL];
  assign beat_slot  = beat_tuser[`KPD_TU_SLOT];
  assign beat_sym   = beat_tuser[`KPD_TU_SYM];
  assign beat_prb   = beat_tuser[`KPD_TU_REG];
  assign beat_re    = beat_tuser[`KPD_TU_RE];
  assign beat_nre   = beat_tuser[`KPD_TU_NRE];

  // published windows
  wire [`KPD_CELLS-1:0] win_busy;
  wire [`KPD_CELLS-1:0] win_pop;
  wire [`KPD_CELLS-1:0] head_cancel;
  wire [`KPD_CELLS-1:0] in_head;
  wire [`KPD_CELLS-1:0] in_at_last;
  wire [`KPD_CELLS-1:0] in_later;
  wire [`KPD_CELLS-1:0] in_silent;
  wire [ `KPD_CTX_W-1:0] head_ctx   [0:`KPD_CELLS-1];
  wire [ `KPD_SYM_W-1:0] head_first [0:`KPD_CELLS-1];

  assign s_win_ready = ~win_busy[s_win_cell];

  genvar cell_index;
  generate
    for (cell_index = 0; cell_index < `KPD_CELLS; cell_index = cell_index + 1) begin : g_win
      kpd_llrbuf_window u_window (
          .clk         (clk),
          .rst_n       (rst_n),
          .push        (s_win_valid & s_win_ready & (s_win_cell == cell_index)),
          .push_ctx    (s_win_ctx),
          .push_slot   (s_win_slot),
          .push_first  (s_win_first_sym),
          .push_last   (s_win_last_sym),
          .busy        (win_busy[cell_index]),
          .pop         (win_pop[cell_index]),
          .cancel      (cancel_valid & (cancel_cell == cell_index)),
          .cancel_ctx  (cancel_ctx),
          .beat_slot   (beat_slot),
          .beat_sym    (beat_sym),
          .head_ctx    (head_ctx[cell_index]),
          .head_first  (head_first[cell_index]),
          .head_cancel (head_cancel[cell_index]),
          .beat_in_head(in_head[cell_index]),
          .beat_at_last(in_at_last[cell_index]),
          .beat_later  (in_later[cell_index]),
          .beat_silent (in_silent[cell_index])
      );
    end
  endgenerate

  // head window state per cell_index
  reg     [ `KPD_CELLS-1:0] head_bound_reg;
  reg     [ `KPD_BUF_W-1:0] head_buf_reg   [0:`KPD_CELLS-1];
  reg     [ `KPD_SYM_W-1:0] head_sym_reg   [0:`KPD_CELLS-1];

  // buffer state
  reg     [  `KPD_BUFS-1:0] buf_alloc_reg;
  reg     [  `KPD_BUFS-1:0] buf_closed_reg;
  reg     [  `KPD_BUFS-1:0] buf_rel_reg;
  reg     [`KPD_CELL_W-1:0] buf_cell_reg   [ 0:`KPD_BUFS-1];
  reg     [ `KPD_CTX_W-1:0] buf_ctx_reg    [ 0:`KPD_BUFS-1];
  reg     [ `KPD_BUF_W-1:0] free_buf;
  wire                      free_any;
  integer                   index;

  assign free_any = ~&buf_alloc_reg;
  always @(*) begin
    free_buf = {`KPD_BUF_W{1'b0}};
    for (index = `KPD_BUFS - 1; index >= 0; index = index - 1) begin
      if (!buf_alloc_reg[index]) free_buf = index[`KPD_BUF_W-1:0];
    end
  end

  // classify
  wire                  cur_in_head;
  wire                  cur_later;
  wire                  cur_silent;
  wire                  cur_bound;
  wire [`KPD_BUF_W-1:0] cur_buf;
  wire [`KPD_SYM_W-1:0] cur_sym;
  wire [`KPD_SYM_W-1:0] cur_first;
  wire [`KPD_SYM_W-1:0] sym_offset;
  wire                  act_accept;
  wire                  act_close_early;
  wire                  act_drop;
  wire                  act_unplanned;
  wire                  binding;
  wire                  sym_done;
  wire [`KPD_SYM_W-1:0] new_sym;
  wire                  close_on_last;
  wire [`KPD_BUF_W-1:0] accept_buf;

  assign cur_in_head = in_head[beat_cell];
  assign cur_later = in_later[beat_cell];
  assign cur_silent = in_silent[beat_cell];
  assign cur_bound = head_bound_reg[beat_cell];
  assign cur_buf = head_buf_reg[beat_cell];
  assign cur_sym = head_sym_reg[beat_cell];
  assign cur_first = head_first[beat_cell];

  // The windows are classified as they stood at the start of the cycle, so a
  // cancel in this cycle does not yet count. Anything the beat does to the
  // cancelled window is killed or freed by the delayed cancel below.
  assign act_accept = in_valid & cur_in_head & (cur_bound | free_any);
  assign act_close_early = in_valid & ~cur_in_head & cur_later;
  // A held beat is never dropped, not even silently. Slot numbers repeat every
  // frame, so a beat that matches a retired or cancelled slot may belong to
  // the slot being planned, and only its published windows can tell.
  assign act_drop = in_valid & ~cur_in_head & ~cur_later & ~hold_cells[beat_cell];
  assign act_unplanned = act_drop & ~cur_silent;
  assign in_ready = act_accept | act_drop;

  assign binding = act_accept & ~cur_bound;
  assign accept_buf = cur_bound ? cur_buf : free_buf;
  assign sym_done = act_accept & beat_last;
  assign new_sym = (beat_last & ((cur_sym == NO_SYM) | (beat_sym > cur_sym))) ? beat_sym : cur_sym;
  assign close_on_last = sym_done & in_at_last[beat_cell];

  generate
    for (cell_index = 0; cell_index < `KPD_CELLS; cell_index = cell_index + 1) begin : g_head
      wire this_cell;
      wire this_close;
      wire this_cancel;

      assign this_cell = (beat_cell == cell_index);
      assign this_close = this_cell & (close_on_last | act_close_early);
      assign this_cancel = head_cancel[cell_index];
      assign win_pop[cell_index] = this_close;

      always @(posedge clk) begin
        if (!rst_n) begin
          head_bound_reg[cell_index] <= 1'b0;
          head_buf_reg[cell_index]   <= {`KPD_BUF_W{1'b0}};
          head_sym_reg[cell_index]   <= NO_SYM;
        end else if (win_pop[cell_index] | this_cancel) begin
          head_bound_reg[cell_index] <= 1'b0;
          head_sym_reg[cell_index]   <= NO_SYM;
        end else if (this_cell & act_accept) begin
          head_bound_reg[cell_index] <= 1'b1;
          head_buf_reg[cell_index]   <= accept_buf;
          head_sym_reg[cell_index]   <= new_sym;
        end
      end
    end
  endgenerate

  // cancel of the previous cycle, for what a beat did in the cancel's cycle
  reg                   cancel_prev_valid_reg;
  reg [`KPD_CELL_W-1:0] cancel_prev_cell_reg;
  reg [ `KPD_CTX_W-1:0] cancel_prev_ctx_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      cancel_prev_valid_reg <= 1'b0;
      cancel_prev_cell_reg  <= {`KPD_CELL_W{1'b0}};
      cancel_prev_ctx_reg   <= {`KPD_CTX_W{1'b0}};
    end else begin
      cancel_prev_valid_reg <= cancel_valid;
      cancel_prev_cell_reg  <= cancel_cell;
      cancel_prev_ctx_reg   <= cancel_ctx;
    end
  end

  // beat placed at its RE position in a double-width REG
  reg  [WIDE_W-1:0] beat_masked;
  wire [WIDE_W-1:0] beat_wide;

  always @(*) begin
    beat_masked = {WIDE_W{1'b0}};
    for (index = 0; index < RES_PER_BEAT; index = index + 1) begin
      if (index < beat_nre) begin
        beat_masked[index*RE_BITS+:RE_BITS] = beat_tdata[index*RE_BITS+:RE_BITS];
      end
    end
  end
  assign beat_wide  = beat_masked << (beat_re * RE_BITS);

  assign sym_offset = beat_sym - cur_first;

  // gearbox stage
  reg                        s2_valid_reg;
  reg                        s2_ev_reg;
  reg                        s2_ev_bound_reg;
  reg                        s2_ev_closed_reg;
  reg  [     `KPD_SYM_W-1:0] s2_ev_sym_reg;
  reg  [    `KPD_CELL_W-1:0] s2_cell_reg;
  reg  [     `KPD_CTX_W-1:0] s2_ctx_reg;
  reg  [     `KPD_BUF_W-1:0] s2_buf_reg;
  reg  [    `KPD_SLOT_W-1:0] s2_slot_reg;
  reg  [     `KPD_SYM_W-1:0] s2_sym_reg;
  reg  [     `KPD_PRB_W-1:0] s2_prb_reg;
  reg  [                3:0] s2_re_reg;
  reg  [                3:0] s2_nre_reg;
  reg                        s2_last_reg;
  reg  [         WIDE_W-1:0] s2_wide_reg;
  reg  [`KPD_ROW_ADDR_W-1:0] s2_base_reg;
  wire                       s2_kill;
  wire                       s2_beat;
  wire                       s2_ev;

  always @(posedge clk) begin
    if (!rst_n) begin
      s2_valid_reg <= 1'b0;
      s2_ev_reg    <= 1'b0;
    end else begin
      s2_valid_reg <= act_accept & (sym_offset < 4'd3);
      s2_ev_reg    <= binding | sym_done | act_close_early;
    end
  end

  // The payload follows every offered beat and is used only under the two
  // valid flags, which keeps the late accept decision off the wide enables.
  always @(posedge clk) begin
    if (in_valid) begin
      s2_ev_bound_reg <= act_accept | cur_bound;
      s2_ev_closed_reg <= act_close_early | close_on_last;
      s2_ev_sym_reg <= act_accept ? new_sym : cur_sym;
      s2_cell_reg <= beat_cell;
      s2_ctx_reg <= head_ctx[beat_cell];
      s2_buf_reg <= accept_buf;
      s2_slot_reg <= beat_slot;
      s2_sym_reg <= beat_sym;
      s2_prb_reg <= beat_prb;
      s2_re_reg <= beat_re;
      s2_nre_reg <= beat_nre;
      s2_last_reg <= beat_last;
      s2_wide_reg <= beat_wide;
      s2_base_reg      <= (sym_offset == 4'd0) ? {`KPD_ROW_ADDR_W{1'b0}} :
                          (sym_offset == 4'd1) ? ROW_SYM1 : ROW_SYM2;
    end
  end

  assign s2_kill = (cancel_valid & (cancel_cell == s2_cell_reg) & (cancel_ctx == s2_ctx_reg)) |
      (cancel_prev_valid_reg & (cancel_prev_cell_reg == s2_cell_reg) &
       (cancel_prev_ctx_reg == s2_ctx_reg));
  assign s2_beat = s2_valid_reg & ~s2_kill;
  assign s2_ev = s2_ev_reg & ~s2_kill;

  wire                       gear_wr_valid;
  wire [`KPD_ROW_ADDR_W-1:0] gear_wr_row;
  wire [     `KPD_ROW_W-1:0] gear_wr_data;
  wire                       gear_framing;

  kpd_llrbuf_gearbox u_gearbox (
      .clk        (clk),
      .rst_n      (rst_n),
      .beat_valid (s2_beat),
      .beat_cell  (s2_cell_reg),
      .beat_ctx   (s2_ctx_reg),
      .beat_slot  (s2_slot_reg),
      .beat_sym   (s2_sym_reg),
      .beat_prb   (s2_prb_reg),
      .beat_re    (s2_re_reg),
      .beat_nre   (s2_nre_reg),
      .beat_last  (s2_last_reg),
      .beat_wide  (s2_wide_reg),
      .beat_base  (s2_base_reg),
      .cancel     (cancel_valid),
      .cancel_cell(cancel_cell),
      .cancel_ctx (cancel_ctx),
      .wr_valid   (gear_wr_valid),
      .wr_row     (gear_wr_row),
      .wr_data    (gear_wr_data),
      .framing    (gear_framing)
  );

  // write stage
  reg                        s3_wr_reg;
  reg                        s3_ev_reg;
  reg                        s3_ev_bound_reg;
  reg                        s3_ev_closed_reg;
  reg  [     `KPD_SYM_W-1:0] s3_ev_sym_reg;
  reg  [    `KPD_CELL_W-1:0] s3_cell_reg;
  reg  [     `KPD_CTX_W-1:0] s3_ctx_reg;
  reg  [     `KPD_BUF_W-1:0] s3_buf_reg;
  reg  [`KPD_ROW_ADDR_W-1:0] s3_row_reg;
  reg  [     `KPD_ROW_W-1:0] s3_data_reg;
  wire                       s3_kill;
  wire                       s3_wr;
  wire                       s3_ev;

  always @(posedge clk) begin
    if (!rst_n) begin
      s3_wr_reg <= 1'b0;
      s3_ev_reg <= 1'b0;
    end else begin
      s3_wr_reg <= gear_wr_valid;
      s3_ev_reg <= s2_ev;
    end
  end

  always @(posedge clk) begin
    if (s2_beat | s2_ev) begin
      s3_ev_bound_reg  <= s2_ev_bound_reg;
      s3_ev_closed_reg <= s2_ev_closed_reg;
      s3_ev_sym_reg    <= s2_ev_sym_reg;
      s3_cell_reg      <= s2_cell_reg;
      s3_ctx_reg       <= s2_ctx_reg;
      s3_buf_reg       <= s2_buf_reg;
      s3_row_reg       <= gear_wr_row;
      s3_data_reg      <= gear_wr_data;
    end
  end

  assign s3_kill = cancel_valid & (cancel_cell == s3_cell_reg) & (cancel_ctx == s3_ctx_reg);
  assign s3_wr   = s3_wr_reg & ~s3_kill;
  assign s3_ev   = s3_ev_reg & ~s3_kill;

  assign prog_valid  = s3_ev;
  assign prog_cell   = s3_cell_reg;
  assign prog_ctx    = s3_ctx_reg;
  assign prog_bound  = s3_ev_bound_reg;
  assign prog_buf    = s3_buf_reg;
  assign prog_sym    = s3_ev_sym_reg;
  assign prog_closed = s3_ev_closed_reg;

  // buffer allocation
  generate
    genvar bank;
    for (bank = 0; bank < `KPD_BUFS; bank = bank + 1) begin : g_alloc
      wire bind_this;
      wire close_this;
      wire rel_this;
      wire cancel_this;
      wire free_this;

      assign bind_this = binding & (free_buf == bank);
      assign close_this = s3_ev & s3_ev_closed_reg & s3_ev_bound_reg & (s3_buf_reg == bank);
      assign rel_this = rel_valid & (rel_buf == bank);
      assign cancel_this = buf_alloc_reg[bank] &
          ((cancel_valid & (buf_cell_reg[bank] == cancel_cell) & (buf_ctx_reg[bank] == cancel_ctx)) |
           (cancel_prev_valid_reg & (buf_cell_reg[bank] == cancel_prev_cell_reg) &
            (buf_ctx_reg[bank] == cancel_prev_ctx_reg)));
      assign free_this = cancel_this | (buf_alloc_reg[bank] &
          (buf_closed_reg[bank] | close_this) & (buf_rel_reg[bank] | rel_this));

      always @(posedge clk) begin
        if (!rst_n) begin
          buf_alloc_reg[bank]  <= 1'b0;
          buf_closed_reg[bank] <= 1'b0;
          buf_rel_reg[bank]    <= 1'b0;
        end else if (bind_this) begin
          buf_alloc_reg[bank]  <= 1'b1;
          buf_closed_reg[bank] <= 1'b0;
          buf_rel_reg[bank]    <= 1'b0;
        end else if (free_this) begin
          buf_alloc_reg[bank]  <= 1'b0;
          buf_closed_reg[bank] <= 1'b0;
          buf_rel_reg[bank]    <= 1'b0;
        end else if (buf_alloc_reg[bank]) begin
          buf_closed_reg[bank] <= buf_closed_reg[bank] | close_this;
          buf_rel_reg[bank]    <= buf_rel_reg[bank] | rel_this;
        end
      end

      always @(posedge clk) begin
        if (bind_this) begin
          buf_cell_reg[bank] <= beat_cell;
          buf_ctx_reg[bank]  <= head_ctx[beat_cell];
        end
      end
    end
  endgenerate

  kpd_llrbuf_bank u_bank (
      .clk            (clk),
      .rst_n          (rst_n),
      .wr_valid       (s3_wr),
      .wr_buf         (s3_buf_reg),
      .wr_row         (s3_row_reg),
      .wr_data        (s3_data_reg),
      .clear_valid    (binding),
      .clear_buf      (free_buf),
      .rd_valid       (rd_valid),
      .rd_ready       (rd_ready),
      .rd_buf         (rd_buf),
      .rd_row         (rd_row),
      .rd_resp_valid  (rd_resp_valid),
      .rd_resp_data   (rd_resp_data),
      .rd_resp_written(rd_resp_written)
  );

  // error events
  reg err_short_reg;
  reg err_unplanned_reg;
  reg err_framing_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      err_short_reg     <= 1'b0;
      err_unplanned_reg <= 1'b0;
      err_framing_reg   <= 1'b0;
    end else begin
      err_short_reg     <= act_close_early;
      err_unplanned_reg <= act_unplanned;
      err_framing_reg   <= gear_framing;
    end
  end

  assign err_event = {
    {(`KPD_CAUSE_W - `KPD_E_INPUT_FRAMING - 1) {1'b0}},
    err_framing_reg,
    err_unplanned_reg,
    err_short_reg,
    {`KPD_E_INPUT_SHORT{1'b0}}
  };

endmodule
