// Planner pass 1: monitoring test, QCL-TypeD rule, windows and snapshots
//
// Every cell of a request goes through the configuration stage, which builds
// its snapshot image and finds the occasions of its monitored sets. A cell
// whose COMMIT copy is still running waits for it, while later cells copy. The
// QCL-TypeD rule then runs over the cells of each band group, and each cell's
// kept occasions are grouped into windows, each of which takes a context, gets
// its snapshot and is published.
`include "kpd_defs.vh"

module kpd_plan_pass1 (
    input  wire                               clk,
    input  wire                               rst_n,
    input  wire                               start,
    input  wire [             `KPD_CELLS-1:0] req_cells,
    input  wire [`KPD_CELLS*`KPD_FRAME_W-1:0] req_frame,
    input  wire [ `KPD_CELLS*`KPD_SLOT_W-1:0] req_slot,
    input  wire [  `KPD_CELLS*`KPD_BWP_W-1:0] req_bwp,
    input  wire [                       31:0] req_free,
    input  wire [             `KPD_CELLS-1:0] copy_cells,
    input  wire [           2*`KPD_CELLS-1:0] cell_band,
    input  wire [                       31:0] ctx_free,
    output wire                               busy,
    output reg                                cell_done,
    output reg  [            `KPD_CELL_W-1:0] cell_done_id,

    output wire                       rd_en,
    output wire [`KPD_CFG_ADDR_W-1:0] rd_addr,
    input  wire [               31:0] rd_data,

    output wire        div_start,
    output wire [ 1:0] div_size,
    output wire [33:0] div_dividend,
    output wire [16:0] div_divisor,
    input  wire        div_done,
    input  wire [33:0] div_quotient,
    input  wire [16:0] div_remainder,

    output reg                    m_win_valid,
    input  wire                   m_win_ready,
    output reg  [`KPD_CELL_W-1:0] m_win_cell,
    output reg  [ `KPD_CTX_W-1:0] m_win_ctx,
    output reg  [`KPD_SLOT_W-1:0] m_win_slot,
    output reg  [ `KPD_SYM_W-1:0] m_win_first_sym,
    output reg  [ `KPD_SYM_W-1:0] m_win_last_sym,

    output wire                        snap_wr_en,
    output wire [`KPD_SNAP_ADDR_W-1:0] snap_wr_addr,
    output wire [                31:0] snap_wr_data,

    output wire [2*`KPD_CAUSE_W-1:0] err_add,

    output wire [ `KPD_CELLS*`KPD_SLOT_W-1:0] cell_slot,
    output wire [  `KPD_CELLS*`KPD_BWP_W-1:0] cell_bwp,
    output wire [   `KPD_CELLS*`KPD_MU_W-1:0] cell_mu,
    output wire [             `KPD_CELLS-1:0] cell_size_drop,
    output wire [         3*8*`KPD_CELLS-1:0] cs_nce,
    output wire [         3*2*`KPD_CELLS-1:0] cs_dur,
    output wire [           3*`KPD_CELLS-1:0] cs_scr,
    output wire [          10*`KPD_CELLS-1:0] set_css,
    output wire [        10*2*`KPD_CELLS-1:0] set_cs,
    output reg  [       10*14*`KPD_CELLS-1:0] set_occ,
    output reg  [           4*`KPD_CELLS-1:0] win_valid,
    output reg  [4*`KPD_CTX_W*`KPD_CELLS-1:0] win_ctx,
    output reg  [4*`KPD_SYM_W*`KPD_CELLS-1:0] win_first
);

  // states
  localparam S_IDLE = 4'd0;
  localparam S_CELL = 4'd1;
  localparam S_LOAD = 4'd2;
  localparam S_QCL = 4'd3;
  localparam S_WCELL = 4'd4;
  localparam S_WFIND = 4'd5;
  localparam S_WSET = 4'd6;
  localparam S_WDEC = 4'd7;
  localparam S_SNAP = 4'd8;
  localparam S_PUB = 4'd9;
  localparam S_DONE = 4'd10;

  localparam ALL_SYMBOLS = 14'h3fff;

  reg [3:0] state_reg;

  // request
  reg [`KPD_CELLS-1:0] cells_reg;
  reg [`KPD_CELLS-1:0] todo_reg;
  reg [`KPD_CELLS*`KPD_FRAME_W-1:0] frame_reg;
  reg [`KPD_CELLS*`KPD_SLOT_W-1:0] slot_reg;
  reg [`KPD_CELLS*`KPD_BWP_W-1:0] bwp_reg;
  reg [`KPD_CELL_W-1:0] cell_reg;
  reg [31:0] req_free_reg;

  // configuration stage
  wire load_cell_ready;
  wire load_start;
  wire load_done;
  wire load_img_en;
  wire load_img_we;
  wire [7:0] load_img_addr;
  wire [31:0] load_img_wdata;
  wire load_occ_clear;
  wire load_occ_we;
  wire [5:0] load_occ_slot;
  wire [13:0] load_occ_bits;
  wire [2*`KPD_CAUSE_W-1:0] load_err_add;
  wire [12*`KPD_CELLS-1:0] cs_qcl;

  // QCL-TypeD record
  reg [1:0] qcl_group_reg;
  reg qcl_uss_reg;
  reg [1:0] qcl_cell_reg;
  reg [3:0] qcl_set_reg;
  reg [`KPD_CELLS-1:0] qcl_todo_reg;
  reg qcl_busy_reg;
  reg [13:0] mark_reg;
  reg [41:0] mark_id_reg;

  // windows
  reg [3:0] set_reg;
  reg [2:0] win_reg;
  reg [13:0] above_reg;
  reg [3:0] wfirst_reg;
  reg [3:0] wlast_reg;
  reg wany_reg;
  reg [2:0] wctx_reg;
  reg [19:0] wdur_reg;

  // snapshot copy
  reg img_en_reg;
  reg [7:0] img_addr_reg;
  reg [6:0] copy_reg;
  wire copy_valid;
  reg [2*`KPD_CAUSE_W-1:0] err_add_reg;

  integer index;

  assign busy = (state_reg != S_IDLE);

  // helpers
  function [1:0] lowest4;
    input [3:0] bits;
    begin
      lowest4 = bits[0] ? 2'd0 : bits[1] ? 2'd1 : bits[2] ? 2'd2 : bits[3] ? 2'd3 : 2'd0;
    end
  endfunction

  function [3:0] lowest14;
    input [13:0] bits;
    integer i;
    begin
      lowest14 = 4'd0;
      for (i = 13; i >= 0; i = i - 1) if (bits[i]) lowest14 = i[3:0];
    end
  endfunction

  // cells of the request in one band group
  function [`KPD_CELLS-1:0] band_cells;
    input [`KPD_CELLS-1:0] cells;
    input [2*`KPD_CELLS-1:0] bands;
    input [1:0] group;
    integer i;
    begin
      for (i = 0; i < `KPD_CELLS; i = i + 1) band_cells[i] = cells[i] && (bands[i*2+:2] == group);
    end
  endfunction

  function [2:0] lowest8;
    input [7:0] bits;
    integer i;
    begin
      lowest8 = 3'd0;
      for (i = 7; i >= 0; i = i - 1) if (bits[i]) lowest8 = i[2:0];
    end
  endfunction

  // current cell fields
  wire [`KPD_FRAME_W-1:0] cur_frame = frame_reg[cell_reg*`KPD_FRAME_W+:`KPD_FRAME_W];
  wire [ `KPD_SLOT_W-1:0] cur_slot = slot_reg[cell_reg*`KPD_SLOT_W+:`KPD_SLOT_W];
  wire [  `KPD_BWP_W-1:0] cur_bwp = bwp_reg[cell_reg*`KPD_BWP_W+:`KPD_BWP_W];

  // a cell is loaded once its COMMIT copy has ended
  assign load_cell_ready = !copy_cells[lowest4(todo_reg)];

  assign load_start = (state_reg == S_CELL) && (todo_reg != {`KPD_CELLS{1'b0}}) && load_cell_ready;
  assign err_add = load_err_add | err_add_reg;

  kpd_plan_load u_load (
      .clk           (clk),
      .rst_n         (rst_n),
      .start         (load_start),
      .cell_index    (cell_reg),
      .cur_frame     (cur_frame),
      .cur_slot      (cur_slot),
      .cur_bwp       (cur_bwp),
      .done          (load_done),
      .rd_en         (rd_en),
      .rd_addr       (rd_addr),
      .rd_data       (rd_data),
      .div_start     (div_start),
      .div_size      (div_size),
      .div_dividend  (div_dividend),
      .div_divisor   (div_divisor),
      .div_done      (div_done),
      .div_quotient  (div_quotient),
      .div_remainder (div_remainder),
      .img_en        (load_img_en),
      .img_we        (load_img_we),
      .img_addr      (load_img_addr),
      .img_wdata     (load_img_wdata),
      .occ_clear     (load_occ_clear),
      .occ_we        (load_occ_we),
      .occ_slot      (load_occ_slot),
      .occ_bits      (load_occ_bits),
      .err_add       (load_err_add),
      .cell_slot     (cell_slot),
      .cell_bwp      (cell_bwp),
      .cell_mu       (cell_mu),
      .cell_size_drop(cell_size_drop),
      .cs_nce        (cs_nce),
      .cs_dur        (cs_dur),
      .cs_scr        (cs_scr),
      .set_css       (set_css),
      .set_cs        (set_cs),
      .cs_qcl        (cs_qcl)
  );

  // The image is written by the configuration stage and read by the copy,
  // never both in one cycle.
  kpd_plan_snapshot u_snapshot (
      .clk         (clk),
      .rst_n       (rst_n),
      .img_en      (load_img_en | img_en_reg),
      .img_we      (load_img_we),
      .img_addr    (load_img_en ? load_img_addr : img_addr_reg),
      .img_wdata   (load_img_wdata),
      .cell_index  (cell_reg),
      .ctx         (wctx_reg),
      .first_sym   (wfirst_reg),
      .last_sym    (wlast_reg),
      .copy_valid  (copy_valid),
      .snap_wr_en  (snap_wr_en),
      .snap_wr_addr(snap_wr_addr),
      .snap_wr_data(snap_wr_data)
  );

  wire [5:0] set_slot = {1'b0, cell_reg, 3'd0} + {3'd0, cell_reg, 1'b0} + {2'd0, set_reg};

  // QCL step, only over the cells of each band group
  wire [5:0] qcl_slot = {1'b0, qcl_cell_reg, 3'd0} + {3'd0, qcl_cell_reg, 1'b0} + {2'd0, qcl_set_reg};
  wire [1:0] qcl_next_group = qcl_group_reg + {1'b0, qcl_uss_reg};
  wire [`KPD_CELLS-1:0] qcl_next_cells = band_cells(cells_reg, cell_band, qcl_next_group);
  wire [1:0] qcl_pick = lowest4(qcl_todo_reg);
  wire qcl_active;
  wire [13:0] qcl_kept;
  wire [13:0] qcl_new_marks;
  wire [2:0] qcl_code;

  kpd_plan_qcl u_qcl (
      .cells     (cells_reg),
      .cell_band (cell_band),
      .group     (qcl_group_reg),
      .uss       (qcl_uss_reg),
      .cell_index(qcl_cell_reg),
      .set       (qcl_set_reg),
      .marks     (mark_reg),
      .mark_ids  (mark_id_reg),
      .set_css   (set_css),
      .set_cs    (set_cs),
      .set_occ   (set_occ),
      .cs_dur    (cs_dur),
      .cs_qcl    (cs_qcl),
      .active    (qcl_active),
      .kept      (qcl_kept),
      .new_marks (qcl_new_marks),
      .code      (qcl_code)
  );

  // CORESET duration of each set of the next cell, registered in S_WCELL to
  // keep the CORESET lookup out of the window step
  wire [`KPD_CELL_W-1:0] next_cell = lowest4(todo_reg);
  wire [19:0] next_cs = set_cs[next_cell*20+:20];
  wire [7:0] next_cs_dur = {2'd0, cs_dur[next_cell*6+:6]};
  reg [19:0] next_dur;

  always @(*) begin
    for (index = 0; index < 10; index = index + 1) begin
      next_dur[index*2+:2] = next_cs_dur[next_cs[index*2+:2]*2+:2];
    end
  end

  // window step, from contexts free both now and at the request's acceptance
  wire [31:0] ctx_usable = ctx_free & req_free_reg;
  wire [13:0] find_bits;
  wire [13:0] win_mask;
  wire [13:0] wset_occ;
  wire [13:0] wset_cross;
  wire [13:0] wset_keep;
  wire [ 3:0] wset_last;
  wire [ 7:0] cell_free;
  wire [13:0] next_above;

  kpd_plan_window u_window (
      .cell_index   (cell_reg),
      .set          (set_reg),
      .above        (above_reg),
      .first        (wfirst_reg),
      .set_occ      (set_occ),
      .set_dur      (wdur_reg),
      .ctx_free     (ctx_usable),
      .find_bits    (find_bits),
      .win_mask     (win_mask),
      .set_occasions(wset_occ),
      .set_cross    (wset_cross),
      .set_keep     (wset_keep),
      .set_last     (wset_last),
      .cell_free    (cell_free),
      .next_above   (next_above)
  );

  always @(posedge clk) begin
    if (!rst_n) begin
      state_reg <= S_IDLE;
      cells_reg <= {`KPD_CELLS{1'b0}};
      todo_reg <= {`KPD_CELLS{1'b0}};
      frame_reg <= {(`KPD_CELLS * `KPD_FRAME_W) {1'b0}};
      slot_reg <= {(`KPD_CELLS * `KPD_SLOT_W) {1'b0}};
      bwp_reg <= {(`KPD_CELLS * `KPD_BWP_W) {1'b0}};
      req_free_reg <= 32'd0;
      cell_reg <= {`KPD_CELL_W{1'b0}};
      cell_done <= 1'b0;
      cell_done_id <= {`KPD_CELL_W{1'b0}};
      m_win_valid <= 1'b0;
      m_win_cell <= {`KPD_CELL_W{1'b0}};
      m_win_ctx <= {`KPD_CTX_W{1'b0}};
      m_win_slot <= {`KPD_SLOT_W{1'b0}};
      m_win_first_sym <= {`KPD_SYM_W{1'b0}};
      m_win_last_sym <= {`KPD_SYM_W{1'b0}};
      img_en_reg <= 1'b0;
      img_addr_reg <= 8'd0;
      copy_reg <= 7'd0;
      set_reg <= 4'd0;
      qcl_group_reg <= 2'd0;
      qcl_uss_reg <= 1'b0;
      qcl_cell_reg <= 2'd0;
      qcl_set_reg <= 4'd0;
      qcl_todo_reg <= {`KPD_CELLS{1'b0}};
      qcl_busy_reg <= 1'b0;
      mark_reg <= 14'd0;
      mark_id_reg <= 42'd0;
      win_reg <= 3'd0;
      above_reg <= ALL_SYMBOLS;
      wfirst_reg <= 4'd0;
      wlast_reg <= 4'd0;
      wany_reg <= 1'b0;
      wctx_reg <= 3'd0;
      wdur_reg <= 20'd0;
      set_occ <= {(140 * `KPD_CELLS) {1'b0}};
      win_valid <= {(4 * `KPD_CELLS) {1'b0}};
      win_ctx <= {(4 * `KPD_CTX_W * `KPD_CELLS) {1'b0}};
      win_first <= {(4 * `KPD_SYM_W * `KPD_CELLS) {1'b0}};
      err_add_reg <= {(2 * `KPD_CAUSE_W) {1'b0}};
    end else begin
      cell_done   <= 1'b0;
      img_en_reg  <= 1'b0;
      err_add_reg <= {(2 * `KPD_CAUSE_W) {1'b0}};

      // occasions found by the configuration stage
      if (load_occ_clear) set_occ[cell_reg*140+:140] <= 140'd0;
      if (load_occ_we) set_occ[load_occ_slot*14+:14] <= load_occ_bits;

      case (state_reg)
        S_IDLE: begin
          if (start) begin
            cells_reg <= req_cells;
            todo_reg <= req_cells;
            frame_reg <= req_frame;
            slot_reg <= req_slot;
            bwp_reg <= req_bwp;
            req_free_reg <= req_free;
            state_reg <= S_CELL;
          end
        end

        S_CELL: begin
          if (todo_reg == {`KPD_CELLS{1'b0}}) begin
            qcl_group_reg <= 2'd0;
            qcl_uss_reg <= 1'b0;
            qcl_todo_reg <= band_cells(cells_reg, cell_band, 2'd0);
            qcl_busy_reg <= 1'b0;
            mark_reg <= 14'd0;
            state_reg <= S_QCL;
          end else if (load_cell_ready) begin
            cell_reg <= lowest4(todo_reg);
            todo_reg[lowest4(todo_reg)] <= 1'b0;
            state_reg <= S_LOAD;
          end
        end

        // cell-wide words, sizes, RNTIs, CORESETs and sets
        S_LOAD: begin
          if (load_done) state_reg <= S_CELL;
        end

        // QCL-TypeD record, per band group: CSS of its cells, then USS
        S_QCL: begin
          if (qcl_busy_reg) begin
            if (qcl_active) begin
              set_occ[qcl_slot*14+:14] <= qcl_kept;
              mark_reg <= mark_reg | qcl_new_marks;
              for (index = 0; index < 14; index = index + 1) begin
                if (qcl_new_marks[index]) mark_id_reg[index*3+:3] <= qcl_code;
              end
            end
            qcl_set_reg <= qcl_set_reg + 4'd1;
            if (qcl_set_reg == 4'd9) begin
              qcl_set_reg <= 4'd0;
              qcl_cell_reg <= qcl_pick;
              qcl_todo_reg[qcl_pick] <= 1'b0;
              qcl_busy_reg <= (qcl_todo_reg != {`KPD_CELLS{1'b0}});
            end
          end else if (qcl_todo_reg != {`KPD_CELLS{1'b0}}) begin
            qcl_set_reg <= 4'd0;
            qcl_cell_reg <= qcl_pick;
            qcl_todo_reg[qcl_pick] <= 1'b0;
            qcl_busy_reg <= 1'b1;
          end else if (qcl_uss_reg && (qcl_group_reg == 2'd3)) begin
            todo_reg  <= cells_reg;
            state_reg <= S_WCELL;
          end else begin
            // the next pass: USS of this group, or CSS of the next one with no marks
            qcl_uss_reg   <= ~qcl_uss_reg;
            qcl_group_reg <= qcl_next_group;
            qcl_todo_reg  <= qcl_next_cells;
            if (qcl_uss_reg) mark_reg <= 14'd0;
          end
        end

        // windows
        S_WCELL: begin
          if (todo_reg == {`KPD_CELLS{1'b0}}) begin
            state_reg <= S_DONE;
          end else begin
            cell_reg <= next_cell;
            todo_reg[next_cell] <= 1'b0;
            wdur_reg <= next_dur;
            win_reg <= 3'd0;
            above_reg <= ALL_SYMBOLS;
            win_valid[next_cell*4+:4] <= 4'd0;
            state_reg <= S_WFIND;
          end
        end

        S_WFIND: begin
          if (find_bits == 14'd0) begin
            cell_done <= 1'b1;
            cell_done_id <= cell_reg;
            state_reg <= S_WCELL;
          end else begin
            wfirst_reg <= lowest14(find_bits);
            wlast_reg <= 4'd0;
            wany_reg <= 1'b0;
            set_reg <= 4'd0;
            state_reg <= S_WSET;
          end
        end

        S_WSET: begin
          set_occ[set_slot*14+:14] <= wset_occ & ~wset_cross;
          err_add_reg[`KPD_E_OCC_CROSSING*2+:2] <= {1'b0, |(wset_cross & (14'd1 << (wfirst_reg + 4'd1)))} +
              {1'b0, |(wset_cross & (14'd1 << (wfirst_reg + 4'd2)))};
          if (wset_keep != 14'd0) begin
            wany_reg <= 1'b1;
            if (wset_last > wlast_reg) wlast_reg <= wset_last;
          end
          set_reg <= set_reg + 4'd1;
          if (set_reg == 4'd9) state_reg <= S_WDEC;
        end

        S_WDEC: begin
          above_reg <= next_above;
          if (!wany_reg) begin
            state_reg <= S_WFIND;
          end else if (win_reg == 3'd4 || cell_free == 8'd0) begin
            err_add_reg[`KPD_E_OCC_OVERFLOW*2+:2] <= 2'd1;
            for (index = 0; index < 10; index = index + 1) begin
              set_occ[(cell_reg*10+index)*14+:14] <= set_occ[(cell_reg*10+index)*14+:14] &
                  ~win_mask;
            end
            state_reg <= S_WFIND;
          end else begin
            wctx_reg <= lowest8(cell_free);
            win_valid[cell_reg*4+win_reg[1:0]] <= 1'b1;
            win_ctx[(cell_reg*4+win_reg[1:0])*`KPD_CTX_W+:`KPD_CTX_W] <= lowest8(cell_free);
            win_first[(cell_reg*4+win_reg[1:0])*`KPD_SYM_W+:`KPD_SYM_W] <= wfirst_reg;
            copy_reg <= 7'd0;
            state_reg <= S_SNAP;
          end
        end

        S_SNAP: begin
          if (!copy_reg[6]) begin
            img_en_reg <= 1'b1;
            img_addr_reg <= {cell_reg, copy_reg[5:0]};
            copy_reg <= copy_reg + 7'd1;
          end else if (!img_en_reg && !copy_valid) begin
            m_win_valid <= 1'b1;
            m_win_cell <= cell_reg;
            m_win_ctx <= wctx_reg;
            m_win_slot <= cur_slot;
            m_win_first_sym <= wfirst_reg;
            m_win_last_sym <= wlast_reg;
            state_reg <= S_PUB;
          end
        end

        S_PUB: begin
          if (m_win_ready) begin
            m_win_valid <= 1'b0;
            win_reg <= win_reg + 3'd1;
            state_reg <= S_WFIND;
          end
        end

        S_DONE: begin
          state_reg <= S_IDLE;
        end

        default: state_reg <= S_IDLE;
      endcase
    end
  end

endmodule
