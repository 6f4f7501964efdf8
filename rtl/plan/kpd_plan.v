// Per-slot planner
//
// Plan requests wait in a small queue, each with the contexts that were free
// when it was accepted, and a window takes only a context that is free both
// then and now. Pass 1 of a request publishes the windows of all its cells,
// and each cell then waits in the pass-2 queue for its candidates to be
// mapped and its contexts committed. A waiting request runs its pass 1
// before the next pass 2 starts. Pass 2 reads its own copy of a cell's pass-1
// results, so a cell holds the results of two requests, and only a third
// request of a cell waits for that cell's pass 2.
`include "kpd_defs.vh"

module kpd_plan (
    input  wire                               clk,
    input  wire                               rst_n,
    input  wire                               plan_req_valid,
    output wire                               plan_req_ready,
    input  wire [             `KPD_CELLS-1:0] plan_req_cells,
    input  wire [`KPD_CELLS*`KPD_FRAME_W-1:0] plan_req_frame,
    input  wire [ `KPD_CELLS*`KPD_SLOT_W-1:0] plan_req_slot,
    input  wire [  `KPD_CELLS*`KPD_BWP_W-1:0] plan_req_bwp,

    output wire                       act_rd_en,
    output wire [`KPD_CFG_ADDR_W-1:0] act_rd_addr,
    input  wire [               31:0] act_rd_data,
    input  wire [     `KPD_CELLS-1:0] act_copy_cells,

    input wire [  `KPD_CELLS-1:0] cfg_cell_primary,
    input wire [2*`KPD_CELLS-1:0] cfg_cell_band,
    input wire [6*`KPD_CELLS-1:0] cfg_m_max,
    input wire [8*`KPD_CELLS-1:0] cfg_c_max,
    input wire [             4:0] cfg_n_cap,
    input wire [4*`KPD_CELLS-1:0] cfg_n_cells,

    output wire [`KPD_CELLS-1:0] pass1_busy,
    output wire [`KPD_CELLS-1:0] plan_busy,

    output wire                   m_win_valid,
    input  wire                   m_win_ready,
    output wire [`KPD_CELL_W-1:0] m_win_cell,
    output wire [ `KPD_CTX_W-1:0] m_win_ctx,
    output wire [`KPD_SLOT_W-1:0] m_win_slot,
    output wire [ `KPD_SYM_W-1:0] m_win_first_sym,
    output wire [ `KPD_SYM_W-1:0] m_win_last_sym,

    output wire                   m_commit_valid,
    input  wire                   m_commit_ready,
    output wire [`KPD_CELL_W-1:0] m_commit_cell,
    output wire [ `KPD_CTX_W-1:0] m_commit_ctx,
    output wire [            6:0] m_commit_c_count,
    output wire [            6:0] m_commit_s_count,

    output wire                        desc_wr_en,
    output wire [`KPD_DESC_ADDR_W-1:0] desc_wr_addr,
    output wire [     `KPD_DESC_W-1:0] desc_wr_data,
    output wire                        snap_wr_en,
    output wire [`KPD_SNAP_ADDR_W-1:0] snap_wr_addr,
    output wire [                31:0] snap_wr_data,

    input wire                     ctx_release_valid,
    input wire [`KPD_CTX_ID_W-1:0] ctx_release_id,

    output wire [`KPD_CAUSE_W-1:0] err_event
);

  localparam CTX_TOTAL = `KPD_CELLS * `KPD_CTX_PER_CELL;
  localparam FIELDS_W = `KPD_CELLS * (1 + `KPD_FRAME_W + `KPD_SLOT_W + `KPD_BWP_W);
  localparam REQ_W = FIELDS_W + CTX_TOTAL;

  // sequencer states
  localparam S_IDLE = 2'd0;
  localparam S_P1 = 2'd1;
  localparam S_P2 = 2'd2;

  reg     [                        1:0] state_reg;
  reg                                   started_reg;
  reg     [             `KPD_CELLS-1:0] p2_pending_reg;
  reg     [             `KPD_CELLS-1:0] parked_reg;
  reg     [            `KPD_CELL_W-1:0] p2_cell_reg;
  reg     [              CTX_TOTAL-1:0] ctx_free_reg;
  reg     [           3*`KPD_CELLS-1:0] busy_count_reg;
  reg     [         8*`KPD_CAUSE_W-1:0] err_pending_reg;
  reg     [           `KPD_CAUSE_W-1:0] err_event_reg;

  // A cell enters the pass-2 queue at most once, so that queue never fills,
  // and neither queue level is needed.
  /* verilator lint_off UNUSEDSIGNAL */
  wire    [                        2:0] req_level;
  wire    [                        2:0] p2q_level;
  wire                                  p2q_ready;
  /* verilator lint_on UNUSEDSIGNAL */

  // request queue
  wire                                  req_valid;
  wire                                  req_pop;
  wire    [                  REQ_W-1:0] req_data;
  wire    [             `KPD_CELLS-1:0] req_cells;
  wire    [              CTX_TOTAL-1:0] req_free;
  wire                                  req_push;

  // pass-2 queue
  wire                                  p2q_valid;
  wire                                  p2q_pop;
  wire    [            `KPD_CELL_W-1:0] p2q_cell;

  // pass 1
  wire                                  p1_start;
  wire                                  p1_busy;
  wire                                  p1_cell_done;
  wire    [            `KPD_CELL_W-1:0] p1_cell_done_id;
  wire                                  p1_rd_en;
  wire    [        `KPD_CFG_ADDR_W-1:0] p1_rd_addr;
  wire                                  p1_div_start;
  wire    [                        1:0] p1_div_size;
  wire    [                       33:0] p1_div_dividend;
  wire    [                       16:0] p1_div_divisor;
  wire    [         2*`KPD_CAUSE_W-1:0] p1_err_add;

  // pass 2
  wire                                  p2_start;
  wire                                  p2_busy;
  wire                                  p2_rd_en;
  wire    [        `KPD_CFG_ADDR_W-1:0] p2_rd_addr;
  wire                                  p2_div_start;
  wire    [                        1:0] p2_div_size;
  wire    [                       33:0] p2_div_dividend;
  wire    [                       16:0] p2_div_divisor;
  wire    [         2*`KPD_CAUSE_W-1:0] p2_err_add;

  // divider
  wire                                  div_start;
  wire    [                        1:0] div_size;
  wire    [                       33:0] div_dividend;
  wire    [                       16:0] div_divisor;
  wire                                  div_done;
  wire    [                       33:0] div_quotient;
  wire    [                       16:0] div_remainder;

  // per-cell results of pass 1, and the copies that pass 2 reads
  wire    [ `KPD_CELLS*`KPD_SLOT_W-1:0] cell_slot;
  wire    [  `KPD_CELLS*`KPD_BWP_W-1:0] cell_bwp;
  wire    [   `KPD_CELLS*`KPD_MU_W-1:0] cell_mu;
  wire    [             `KPD_CELLS-1:0] cell_size_drop;
  wire    [         3*8*`KPD_CELLS-1:0] cs_nce;
  wire    [         3*2*`KPD_CELLS-1:0] cs_dur;
  wire    [           3*`KPD_CELLS-1:0] cs_scr;
  wire    [          10*`KPD_CELLS-1:0] set_css;
  wire    [        10*2*`KPD_CELLS-1:0] set_cs;
  wire    [       10*14*`KPD_CELLS-1:0] set_occ;
  wire    [           4*`KPD_CELLS-1:0] win_valid;
  wire    [4*`KPD_CTX_W*`KPD_CELLS-1:0] win_ctx;
  wire    [4*`KPD_SYM_W*`KPD_CELLS-1:0] win_first;
  reg     [ `KPD_CELLS*`KPD_SLOT_W-1:0] p2_slot_reg;
  reg     [  `KPD_CELLS*`KPD_BWP_W-1:0] p2_bwp_reg;
  reg     [   `KPD_CELLS*`KPD_MU_W-1:0] p2_mu_reg;
  reg     [             `KPD_CELLS-1:0] p2_size_drop_reg;
  reg     [         3*8*`KPD_CELLS-1:0] p2_cs_nce_reg;
  reg     [         3*2*`KPD_CELLS-1:0] p2_cs_dur_reg;
  reg     [           3*`KPD_CELLS-1:0] p2_cs_scr_reg;
  reg     [          10*`KPD_CELLS-1:0] p2_set_css_reg;
  reg     [        10*2*`KPD_CELLS-1:0] p2_set_cs_reg;
  reg     [       10*14*`KPD_CELLS-1:0] p2_set_occ_reg;
  reg     [           4*`KPD_CELLS-1:0] p2_win_valid_reg;
  reg     [4*`KPD_CTX_W*`KPD_CELLS-1:0] p2_win_ctx_reg;
  reg     [4*`KPD_SYM_W*`KPD_CELLS-1:0] p2_win_first_reg;

  integer                               index;

  assign req_push  = plan_req_valid & plan_req_ready;
  assign req_cells = req_data[REQ_W-1-:`KPD_CELLS];
  assign req_free  = req_data[CTX_TOTAL-1:0];

  kpd_fifo #(
      .WIDTH  (REQ_W),
      .DEPTH_W(2)
  ) u_req_queue (
      .clk    (clk),
      .rst_n  (rst_n),
      .s_valid(plan_req_valid),
      .s_ready(plan_req_ready),
      .s_data ({plan_req_cells, plan_req_frame, plan_req_slot, plan_req_bwp, ctx_free_reg}),
      .m_valid(req_valid),
      .m_ready(req_pop),
      .m_data (req_data),
      .level  (req_level)
  );

  // A cell enters the pass-2 queue when pass 1 finishes it and its copy is
  // free, or, with results parked, when its previous pass 2 ends. Pass 1 and
  // pass 2 never run together, so the two never push in one cycle.
  wire                   p2_end;
  wire                   p1_to_copy;
  wire                   park_to_copy;
  wire                   p2q_push;
  wire [`KPD_CELL_W-1:0] p2q_push_cell;

  assign p2_end = (state_reg == S_P2) && !started_reg && !p2_busy;
  assign p1_to_copy = p1_cell_done && !p2_pending_reg[p1_cell_done_id];
  assign park_to_copy = p2_end && parked_reg[p2_cell_reg];
  assign p2q_push = p1_to_copy | park_to_copy;
  assign p2q_push_cell = p1_cell_done ? p1_cell_done_id : p2_cell_reg;

  kpd_fifo #(
      .WIDTH  (`KPD_CELL_W),
      .DEPTH_W(2)
  ) u_pass2_queue (
      .clk    (clk),
      .rst_n  (rst_n),
      .s_valid(p2q_push),
      .s_ready(p2q_ready),
      .s_data (p2q_push_cell),
      .m_valid(p2q_valid),
      .m_ready(p2q_pop),
      .m_data (p2q_cell),
      .level  (p2q_level)
  );

  // pass selection
  wire p1_go = req_valid && ((req_cells & parked_reg) == {`KPD_CELLS{1'b0}});

  assign p1_start = (state_reg == S_IDLE) && p1_go;
  assign req_pop  = p1_start;
  assign p2_start = (state_reg == S_IDLE) && !p1_go && p2q_valid;
  assign p2q_pop  = p2_start;

  always @(posedge clk) begin
    if (!rst_n) begin
      state_reg <= S_IDLE;
      started_reg <= 1'b0;
      p2_pending_reg <= {`KPD_CELLS{1'b0}};
      parked_reg <= {`KPD_CELLS{1'b0}};
      p2_cell_reg <= {`KPD_CELL_W{1'b0}};
    end else begin
      started_reg <= p1_start | p2_start;
      if (p1_to_copy) p2_pending_reg[p1_cell_done_id] <= 1'b1;
      if (p1_cell_done && p2_pending_reg[p1_cell_done_id]) parked_reg[p1_cell_done_id] <= 1'b1;
      if (park_to_copy) parked_reg[p2_cell_reg] <= 1'b0;
      case (state_reg)
        S_IDLE: begin
          if (p1_start) begin
            state_reg <= S_P1;
          end else if (p2_start) begin
            p2_cell_reg <= p2q_cell;
            state_reg   <= S_P2;
          end
        end
        S_P1: begin
          if (!started_reg && !p1_busy) state_reg <= S_IDLE;
        end
        S_P2: begin
          if (p2_end) begin
            p2_pending_reg[p2_cell_reg] <= parked_reg[p2_cell_reg];
            state_reg <= S_IDLE;
          end
        end
        default: state_reg <= S_IDLE;
      endcase
    end
  end

  // pass-1 busy per cell, counted over queued requests
  genvar gc;
  generate
    for (gc = 0; gc < `KPD_CELLS; gc = gc + 1) begin : g_busy
      wire add = req_push & plan_req_cells[gc];
      wire sub = p1_cell_done & (p1_cell_done_id == gc);
      always @(posedge clk) begin
        if (!rst_n) begin
          busy_count_reg[gc*3+:3] <= 3'd0;
        end else if (add & ~sub) begin
          busy_count_reg[gc*3+:3] <= busy_count_reg[gc*3+:3] + 3'd1;
        end else if (sub & ~add) begin
          busy_count_reg[gc*3+:3] <= busy_count_reg[gc*3+:3] - 3'd1;
        end
      end
      assign pass1_busy[gc] = (busy_count_reg[gc*3+:3] != 3'd0);
    end
  endgenerate

  // A cell's configuration must not be copied while any of its requests is
  // queued, in pass 1 or waiting for or in pass 2.
  assign plan_busy = pass1_busy | p2_pending_reg | parked_reg;

  // pass-2 copies, one cell at a time
  generate
    for (gc = 0; gc < `KPD_CELLS; gc = gc + 1) begin : g_copy
      wire load = (p1_to_copy && (p1_cell_done_id == gc)) || (park_to_copy && (p2_cell_reg == gc));

      always @(posedge clk) begin
        if (load) begin
          p2_slot_reg[gc*`KPD_SLOT_W+:`KPD_SLOT_W] <= cell_slot[gc*`KPD_SLOT_W+:`KPD_SLOT_W];
          p2_bwp_reg[gc*`KPD_BWP_W+:`KPD_BWP_W] <= cell_bwp[gc*`KPD_BWP_W+:`KPD_BWP_W];
          p2_mu_reg[gc*`KPD_MU_W+:`KPD_MU_W] <= cell_mu[gc*`KPD_MU_W+:`KPD_MU_W];
          p2_size_drop_reg[gc] <= cell_size_drop[gc];
          p2_cs_nce_reg[gc*24+:24] <= cs_nce[gc*24+:24];
          p2_cs_dur_reg[gc*6+:6] <= cs_dur[gc*6+:6];
          p2_cs_scr_reg[gc*3+:3] <= cs_scr[gc*3+:3];
          p2_set_css_reg[gc*10+:10] <= set_css[gc*10+:10];
          p2_set_cs_reg[gc*20+:20] <= set_cs[gc*20+:20];
          p2_set_occ_reg[gc*140+:140] <= set_occ[gc*140+:140];
          p2_win_valid_reg[gc*4+:4] <= win_valid[gc*4+:4];
          p2_win_ctx_reg[gc*4*`KPD_CTX_W+:4*`KPD_CTX_W] <= win_ctx[gc*4*`KPD_CTX_W+:4*`KPD_CTX_W];
          p2_win_first_reg[gc*4*`KPD_SYM_W+:4*`KPD_SYM_W] <=
              win_first[gc*4*`KPD_SYM_W+:4*`KPD_SYM_W];
        end
      end
    end
  endgenerate

  // free contexts
  always @(posedge clk) begin
    if (!rst_n) begin
      ctx_free_reg <= {CTX_TOTAL{1'b1}};
    end else begin
      if (m_win_valid && m_win_ready) ctx_free_reg[{m_win_cell, m_win_ctx}] <= 1'b0;
      if (ctx_release_valid) ctx_free_reg[ctx_release_id] <= 1'b1;
    end
  end

  // error pulses, one a cycle per cause
  always @(posedge clk) begin
    if (!rst_n) begin
      err_pending_reg <= {(8 * `KPD_CAUSE_W) {1'b0}};
      err_event_reg   <= {`KPD_CAUSE_W{1'b0}};
    end else begin
      for (index = 0; index < `KPD_CAUSE_W; index = index + 1) begin
        err_event_reg[index] <= (err_pending_reg[index*8+:8] != 8'd0);
        err_pending_reg[index*8+:8] <= err_pending_reg[index*8+:8] +
            {6'd0, p1_err_add[index*2+:2]} + {6'd0, p2_err_add[index*2+:2]} -
            {7'd0, (err_pending_reg[index*8+:8] != 8'd0)};
      end
    end
  end

  assign err_event = err_event_reg;

  // shared configuration port and divider
  assign act_rd_en = p1_rd_en | p2_rd_en;
  assign act_rd_addr = p2_rd_en ? p2_rd_addr : p1_rd_addr;
  assign div_start = p1_div_start | p2_div_start;
  assign div_size = (state_reg == S_P2) ? p2_div_size : p1_div_size;
  assign div_dividend = (state_reg == S_P2) ? p2_div_dividend : p1_div_dividend;
  assign div_divisor = (state_reg == S_P2) ? p2_div_divisor : p1_div_divisor;

  kpd_plan_div u_div (
      .clk      (clk),
      .rst_n    (rst_n),
      .start    (div_start),
      .size     (div_size),
      .dividend (div_dividend),
      .divisor  (div_divisor),
      .done     (div_done),
      .quotient (div_quotient),
      .remainder(div_remainder)
  );

  kpd_plan_pass1 u_pass1 (
      .clk(clk),
      .rst_n(rst_n),
      .start(p1_start),
      .req_cells(req_cells),
      .req_frame(req_data[REQ_W-`KPD_CELLS-1-:`KPD_CELLS*`KPD_FRAME_W]),
      .req_slot(req_data[CTX_TOTAL+`KPD_CELLS*(`KPD_SLOT_W+`KPD_BWP_W)-1-:`KPD_CELLS*`KPD_SLOT_W]),
      .req_bwp(req_data[CTX_TOTAL+`KPD_CELLS*`KPD_BWP_W-1-:`KPD_CELLS*`KPD_BWP_W]),
      .req_free(req_free),
      .copy_cells(act_copy_cells),
      .cell_band(cfg_cell_band),
      .ctx_free(ctx_free_reg),
      .busy(p1_busy),
      .cell_done(p1_cell_done),
      .cell_done_id(p1_cell_done_id),
      .rd_en(p1_rd_en),
      .rd_addr(p1_rd_addr),
      .rd_data(act_rd_data),
      .div_start(p1_div_start),
      .div_size(p1_div_size),
      .div_dividend(p1_div_dividend),
      .div_divisor(p1_div_divisor),
      .div_done(div_done),
      .div_quotient(div_quotient),
      .div_remainder(div_remainder),
      .m_win_valid(m_win_valid),
      .m_win_ready(m_win_ready),
      .m_win_cell(m_win_cell),
      .m_win_ctx(m_win_ctx),
      .m_win_slot(m_win_slot),
      .m_win_first_sym(m_win_first_sym),
      .m_win_last_sym(m_win_last_sym),
      .snap_wr_en(snap_wr_en),
      .snap_wr_addr(snap_wr_addr),
      .snap_wr_data(snap_wr_data),
      .err_add(p1_err_add),
      .cell_slot(cell_slot),
      .cell_bwp(cell_bwp),
      .cell_mu(cell_mu),
      .cell_size_drop(cell_size_drop),
      .cs_nce(cs_nce),
      .cs_dur(cs_dur),
      .cs_scr(cs_scr),
      .set_css(set_css),
      .set_cs(set_cs),
      .set_occ(set_occ),
      .win_valid(win_valid),
      .win_ctx(win_ctx),
      .win_first(win_first)
  );

  kpd_plan_pass2 u_pass2 (
      .clk             (clk),
      .rst_n           (rst_n),
      .start           (p2_start),
      .start_cell      (p2q_cell),
      .busy            (p2_busy),
      .cell_slot       (p2_slot_reg),
      .cell_bwp        (p2_bwp_reg),
      .cell_mu         (p2_mu_reg),
      .cell_size_drop  (p2_size_drop_reg),
      .cs_nce          (p2_cs_nce_reg),
      .cs_dur          (p2_cs_dur_reg),
      .cs_scr          (p2_cs_scr_reg),
      .set_css         (p2_set_css_reg),
      .set_cs          (p2_set_cs_reg),
      .set_occ         (p2_set_occ_reg),
      .win_valid       (p2_win_valid_reg),
      .win_ctx         (p2_win_ctx_reg),
      .win_first       (p2_win_first_reg),
      .cfg_cell_primary(cfg_cell_primary),
      .cfg_m_max       (cfg_m_max),
      .cfg_c_max       (cfg_c_max),
      .cfg_n_cap       (cfg_n_cap),
      .cfg_n_cells     (cfg_n_cells),
      .rd_en           (p2_rd_en),
      .rd_addr         (p2_rd_addr),
      .rd_data         (act_rd_data),
      .div_start       (p2_div_start),
      .div_size        (p2_div_size),
      .div_dividend    (p2_div_dividend),
      .div_divisor     (p2_div_divisor),
      .div_done        (div_done),
      .div_quotient    (div_quotient),
      .div_remainder   (div_remainder),
      .m_commit_valid  (m_commit_valid),
      .m_commit_ready  (m_commit_ready),
      .m_commit_cell   (m_commit_cell),
      .m_commit_ctx    (m_commit_ctx),
      .m_commit_c_count(m_commit_c_count),
      .m_commit_s_count(m_commit_s_count),
      .desc_wr_en      (desc_wr_en),
      .desc_wr_addr    (desc_wr_addr),
      .desc_wr_data    (desc_wr_data),
      .err_add         (p2_err_add)
  );

endmodule
