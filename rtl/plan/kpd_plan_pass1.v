// Planner pass 1: monitoring test, QCL-TypeD rule, windows and snapshots
//
// For every cell of a request we read the BWP's configuration, build the
// cell's snapshot image in a local RAM, check the CORESET geometry and find
// the occasions of every monitored set. The QCL-TypeD rule then runs over the
// cells of each band group, and each cell's kept occasions are grouped into
// windows, each of which takes a context, gets its snapshot and is published.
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
    input  wire [           2*`KPD_CELLS-1:0] cell_band,
    input  wire [                       31:0] ctx_free,
    output wire                               busy,
    output reg                                cell_done,
    output reg  [            `KPD_CELL_W-1:0] cell_done_id,

    output reg                        rd_en,
    output reg  [`KPD_CFG_ADDR_W-1:0] rd_addr,
    input  wire [               31:0] rd_data,

    output reg         div_start,
    output reg  [ 1:0] div_size,
    output reg  [33:0] div_dividend,
    output reg  [16:0] div_divisor,
    input  wire        div_done,
    // only the low quotient bits are needed here
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [33:0] div_quotient,
    /* verilator lint_on UNUSEDSIGNAL */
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

    output reg [2*`KPD_CAUSE_W-1:0] err_add,

    output reg [ `KPD_CELLS*`KPD_SLOT_W-1:0] cell_slot,
    output reg [  `KPD_CELLS*`KPD_BWP_W-1:0] cell_bwp,
    output reg [   `KPD_CELLS*`KPD_MU_W-1:0] cell_mu,
    output reg [             `KPD_CELLS-1:0] cell_size_drop,
    output reg [         3*8*`KPD_CELLS-1:0] cs_nce,
    output reg [         3*2*`KPD_CELLS-1:0] cs_dur,
    output reg [           3*`KPD_CELLS-1:0] cs_scr,
    output reg [          10*`KPD_CELLS-1:0] set_css,
    output reg [        10*2*`KPD_CELLS-1:0] set_cs,
    output reg [       10*14*`KPD_CELLS-1:0] set_occ,
    output reg [           4*`KPD_CELLS-1:0] win_valid,
    output reg [4*`KPD_CTX_W*`KPD_CELLS-1:0] win_ctx,
    output reg [4*`KPD_SYM_W*`KPD_CELLS-1:0] win_first
);

  // states
  localparam S_IDLE = 5'd0;
  localparam S_CELL = 5'd1;
  localparam S_LOAD = 5'd2;
  localparam S_HDR = 5'd3;
  localparam S_CS_A = 5'd4;
  localparam S_CS_B = 5'd5;
  localparam S_CS_D1 = 5'd6;
  localparam S_CS_D2 = 5'd7;
  localparam S_CS_D3 = 5'd8;
  localparam S_CS_W = 5'd9;
  localparam S_SET_RD = 5'd10;
  localparam S_SET_EVAL = 5'd11;
  localparam S_SET_DIV = 5'd12;
  localparam S_QCL = 5'd13;
  localparam S_WCELL = 5'd14;
  localparam S_WFIND = 5'd15;
  localparam S_WSET = 5'd16;
  localparam S_WDEC = 5'd17;
  localparam S_SNAP = 5'd18;
  localparam S_PUB = 5'd19;
  localparam S_DONE = 5'd20;

  // configuration reads of one cell
  localparam LOAD_READS = 6'd34;
  localparam TAG_BWP = 6'd0;
  localparam TAG_CELL = 6'd1;
  localparam TAG_SIZE = 6'd2;
  localparam TAG_RNTI = 6'd6;
  localparam TAG_CORESET = 6'd22;
  localparam DIV_SIZE_10 = 2'd0;
  localparam DIV_SIZE_22 = 2'd2;
  localparam ALL_SYMBOLS = 14'h3fff;

  reg [4:0] state_reg;

  // request
  reg [`KPD_CELLS-1:0] cells_reg;
  reg [`KPD_CELLS-1:0] todo_reg;
  reg [`KPD_CELLS*`KPD_FRAME_W-1:0] frame_reg;
  reg [`KPD_CELLS*`KPD_SLOT_W-1:0] slot_reg;
  reg [`KPD_CELLS*`KPD_BWP_W-1:0] bwp_reg;
  reg [`KPD_CELL_W-1:0] cell_reg;
  reg [31:0] req_free_reg;

  // read pipeline
  reg [5:0] issue_reg;
  reg [5:0] tag_reg;
  reg q1_valid_reg;
  reg [5:0] q1_tag_reg;
  reg rsp_valid_reg;
  reg [5:0] rsp_tag_reg;
  reg [31:0] rsp_data_reg;

  // cell words
  reg bwp_valid_reg;
  reg [2:0] mu_reg;
  reg [9:0] cell_id_reg;
  reg [23:0] size_reg[0:3];
  reg [15:0] crnti_reg;
  reg crnti_found_reg;
  reg [2:0] step_reg;
  reg [13:0] frame10_reg;
  reg [20:0] nabs_reg;
  reg [21:0] modulus_reg;
  reg size_drop_reg;

  // CORESET geometry
  reg [1:0] cs_reg;
  reg [5:0] groups_reg;
  reg [5:0] high_group_reg;
  reg [7:0] nce_reg;
  reg [9:0] nreg_reg;
  reg [8:0] bundles_reg;
  reg [8:0] columns_reg;
  reg [8:0] shift_reg;
  reg usable_reg;
  reg div_wait_reg;

  // sets
  reg [3:0] set_reg;
  reg [31:0] set_word_reg[0:2];
  reg [21:0] diff_reg;

  // QCL-TypeD record
  reg [1:0] qcl_group_reg;
  reg qcl_uss_reg;
  reg [1:0] qcl_cell_reg;
  reg [3:0] qcl_set_reg;
  reg [13:0] mark_reg;
  reg [41:0] mark_id_reg;
  reg [12*`KPD_CELLS-1:0] cs_qcl_reg;
  reg [3*`KPD_CELLS-1:0] cs_usable;

  // windows
  reg [2:0] win_reg;
  reg [13:0] above_reg;
  reg [3:0] wfirst_reg;
  reg [3:0] wlast_reg;
  reg wany_reg;
  reg [2:0] wctx_reg;

  // snapshot image and copy
  reg img_en_reg;
  reg img_we_reg;
  reg [7:0] img_addr_reg;
  reg [31:0] img_wdata_reg;
  reg [6:0] copy_reg;
  wire copy_valid;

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

  function [2:0] lowest8;
    input [7:0] bits;
    integer i;
    begin
      lowest8 = 3'd0;
      for (i = 7; i >= 0; i = i - 1) if (bits[i]) lowest8 = i[2:0];
    end
  endfunction

  kpd_plan_snapshot u_snapshot (
      .clk         (clk),
      .rst_n       (rst_n),
      .img_en      (img_en_reg),
      .img_we      (img_we_reg),
      .img_addr    (img_addr_reg),
      .img_wdata   (img_wdata_reg),
      .cell_index  (cell_reg),
      .ctx         (wctx_reg),
      .first_sym   (wfirst_reg),
      .last_sym    (wlast_reg),
      .copy_valid  (copy_valid),
      .snap_wr_en  (snap_wr_en),
      .snap_wr_addr(snap_wr_addr),
      .snap_wr_data(snap_wr_data)
  );

  // current cell fields
  wire [`KPD_FRAME_W-1:0] cur_frame = frame_reg[cell_reg*`KPD_FRAME_W+:`KPD_FRAME_W];
  wire [`KPD_SLOT_W-1:0] cur_slot = slot_reg[cell_reg*`KPD_SLOT_W+:`KPD_SLOT_W];
  wire [`KPD_BWP_W-1:0] cur_bwp = bwp_reg[cell_reg*`KPD_BWP_W+:`KPD_BWP_W];
  wire [7:0] cs_base = 8'h20 + {3'd0, cur_bwp, 3'd0} + {3'd0, cur_bwp, 3'd0} + {5'd0, cur_bwp, 1'b0};
  wire [7:0] set_base = 8'h68 + {2'd0, cur_bwp, 4'd0} + {3'd0, cur_bwp, 3'd0} +
      {4'd0, cur_bwp, 2'd0} + {5'd0, cur_bwp, 1'b0};
  wire [5:0] load_tag = issue_reg;
  wire [5:0] load_cs = issue_reg - TAG_CORESET;
  wire [3:0] load_rsp_cs = rsp_tag_reg[3:0] - TAG_CORESET[3:0];
  reg [7:0] load_word;

  always @(*) begin
    if (load_tag == TAG_BWP) load_word = {6'd0, cur_bwp};
    else if (load_tag == TAG_CELL) load_word = `KPD_CW_CELL_ID;
    else if (load_tag < TAG_RNTI) load_word = `KPD_CW_SIZE + {2'd0, load_tag - TAG_SIZE};
    else if (load_tag < TAG_CORESET) load_word = `KPD_CW_RNTI + {2'd0, load_tag - TAG_RNTI};
    else load_word = cs_base + {2'd0, load_cs} + {3'd0, load_cs[5:2], 1'b0};
  end

  // CORESET fields of the current k
  wire cs_word_we = (state_reg == S_LOAD) && rsp_valid_reg && (rsp_tag_reg >= TAG_CORESET);
  wire [3:0] cs_slot = {cell_reg, 1'b0} + {2'd0, cell_reg} + {2'd0, cs_reg};
  wire [31:0] cw0;
  wire [31:0] cw1;
  wire [1:0] cs_bundle_code;
  wire [1:0] cs_ilv_code;
  wire [8:0] cs_shift;
  wire [3:0] cs_qcl;
  wire cs_scrambled;
  wire [1:0] cs_duration;
  wire cs_interleaved;
  wire cs_basic_ok;
  wire cs_bundle_ok;
  wire [2:0] cs_bundle;
  wire [2:0] cs_rows;
  wire [15:0] cs_nid;
  wire [5:0] cs_group_count;
  wire [5:0] cs_group_high;

  kpd_plan_coreset u_coreset (
      .clk           (clk),
      .word_we       (cs_word_we),
      .word_index    (load_rsp_cs),
      .word_data     (rsp_data_reg),
      .cs            (cs_reg),
      .cell_id       (cell_id_reg),
      .groups        (groups_reg),
      .high_group    (high_group_reg),
      .word0         (cw0),
      .word1         (cw1),
      .bundle_code   (cs_bundle_code),
      .ilv_code      (cs_ilv_code),
      .shift         (cs_shift),
      .qcl           (cs_qcl),
      .dmrs_scrambled(cs_scrambled),
      .duration      (cs_duration),
      .interleaved   (cs_interleaved),
      .basic_ok      (cs_basic_ok),
      .bundle_ok     (cs_bundle_ok),
      .bundle        (cs_bundle),
      .rows          (cs_rows),
      .nid           (cs_nid),
      .group_count   (cs_group_count),
      .group_high    (cs_group_high)
  );

  // set fields
  wire [11:0] set_period = set_word_reg[0][11:0];
  wire [11:0] set_offset = set_word_reg[0][23:12];
  wire [1:0] set_coreset = set_word_reg[0][25:24];
  wire set_is_css = set_word_reg[0][28];
  wire set_enable = set_word_reg[0][31];
  wire [11:0] set_duration = set_word_reg[1][11:0];
  wire [13:0] set_symbols = set_word_reg[1][25:12];
  wire [7:0] set_rnti_mask = set_word_reg[2][27:20];
  wire [3:0] cell_usable = {1'b0, cs_usable[cell_reg*3+:3]};
  wire [7:0] cell_dur = {2'd0, cs_dur[cell_reg*6+:6]};
  wire set_cs_ok = (set_coreset != 2'd3) && cell_usable[set_coreset];
  wire [1:0] set_cs_dur = cell_dur[set_coreset*2+:2];
  wire [21:0] diff_raw = {1'b0, nabs_reg} - {10'd0, set_offset};
  wire [5:0] set_slot = {1'b0, cell_reg, 3'd0} + {3'd0, cell_reg, 1'b0} + {2'd0, set_reg};

  // QCL step
  wire [5:0] qcl_slot = {1'b0, qcl_cell_reg, 3'd0} + {3'd0, qcl_cell_reg, 1'b0} + {2'd0, qcl_set_reg};
  wire qcl_active;
  wire [13:0] qcl_mark;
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
      .cs_qcl    (cs_qcl_reg),
      .active    (qcl_active),
      .marks_in  (qcl_mark),
      .kept      (qcl_kept),
      .new_marks (qcl_new_marks),
      .code      (qcl_code)
  );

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
      .set_cs       (set_cs),
      .set_occ      (set_occ),
      .cs_dur       (cs_dur),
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
      issue_reg <= 6'd0;
      tag_reg <= 6'd0;
      rd_en <= 1'b0;
      rd_addr <= {`KPD_CFG_ADDR_W{1'b0}};
      q1_valid_reg <= 1'b0;
      q1_tag_reg <= 6'd0;
      rsp_valid_reg <= 1'b0;
      rsp_tag_reg <= 6'd0;
      rsp_data_reg <= 32'd0;
      cell_done <= 1'b0;
      cell_done_id <= {`KPD_CELL_W{1'b0}};
      div_start <= 1'b0;
      div_size <= DIV_SIZE_10;
      div_dividend <= 34'd0;
      div_divisor <= 17'd0;
      div_wait_reg <= 1'b0;
      m_win_valid <= 1'b0;
      m_win_cell <= {`KPD_CELL_W{1'b0}};
      m_win_ctx <= {`KPD_CTX_W{1'b0}};
      m_win_slot <= {`KPD_SLOT_W{1'b0}};
      m_win_first_sym <= {`KPD_SYM_W{1'b0}};
      m_win_last_sym <= {`KPD_SYM_W{1'b0}};
      err_add <= {(2 * `KPD_CAUSE_W) {1'b0}};
      img_en_reg <= 1'b0;
      img_we_reg <= 1'b0;
      img_addr_reg <= 8'd0;
      img_wdata_reg <= 32'd0;
      copy_reg <= 7'd0;
      bwp_valid_reg <= 1'b0;
      mu_reg <= 3'd0;
      cell_id_reg <= 10'd0;
      crnti_reg <= 16'd0;
      crnti_found_reg <= 1'b0;
      step_reg <= 3'd0;
      frame10_reg <= 14'd0;
      nabs_reg <= 21'd0;
      modulus_reg <= 22'd0;
      size_drop_reg <= 1'b0;
      cs_reg <= 2'd0;
      groups_reg <= 6'd0;
      high_group_reg <= 6'd0;
      nce_reg <= 8'd0;
      nreg_reg <= 10'd0;
      bundles_reg <= 9'd0;
      columns_reg <= 9'd0;
      shift_reg <= 9'd0;
      usable_reg <= 1'b0;
      set_reg <= 4'd0;
      diff_reg <= 22'd0;
      qcl_group_reg <= 2'd0;
      qcl_uss_reg <= 1'b0;
      qcl_cell_reg <= 2'd0;
      qcl_set_reg <= 4'd0;
      mark_reg <= 14'd0;
      mark_id_reg <= 42'd0;
      win_reg <= 3'd0;
      above_reg <= ALL_SYMBOLS;
      wfirst_reg <= 4'd0;
      wlast_reg <= 4'd0;
      wany_reg <= 1'b0;
      wctx_reg <= 3'd0;
      cell_slot <= {(`KPD_CELLS * `KPD_SLOT_W) {1'b0}};
      cell_bwp <= {(`KPD_CELLS * `KPD_BWP_W) {1'b0}};
      cell_mu <= {(`KPD_CELLS * `KPD_MU_W) {1'b0}};
      cell_size_drop <= {`KPD_CELLS{1'b0}};
      cs_usable <= {(3 * `KPD_CELLS) {1'b0}};
      cs_nce <= {(24 * `KPD_CELLS) {1'b0}};
      cs_dur <= {(6 * `KPD_CELLS) {1'b0}};
      cs_scr <= {(3 * `KPD_CELLS) {1'b0}};
      cs_qcl_reg <= {(12 * `KPD_CELLS) {1'b0}};
      set_css <= {(10 * `KPD_CELLS) {1'b0}};
      set_cs <= {(20 * `KPD_CELLS) {1'b0}};
      set_occ <= {(140 * `KPD_CELLS) {1'b0}};
      win_valid <= {(4 * `KPD_CELLS) {1'b0}};
      win_ctx <= {(4 * `KPD_CTX_W * `KPD_CELLS) {1'b0}};
      win_first <= {(4 * `KPD_SYM_W * `KPD_CELLS) {1'b0}};
    end else begin
      rd_en <= 1'b0;
      cell_done <= 1'b0;
      div_start <= 1'b0;
      img_en_reg <= 1'b0;
      img_we_reg <= 1'b0;
      err_add <= {(2 * `KPD_CAUSE_W) {1'b0}};

      // read pipeline, data one cycle after the enable
      q1_valid_reg <= rd_en;
      q1_tag_reg <= tag_reg;
      rsp_valid_reg <= q1_valid_reg;
      rsp_tag_reg <= q1_tag_reg;
      rsp_data_reg <= rd_data;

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
            qcl_cell_reg <= 2'd0;
            qcl_set_reg <= 4'd0;
            state_reg <= S_QCL;
          end else begin
            cell_reg <= lowest4(todo_reg);
            todo_reg[lowest4(todo_reg)] <= 1'b0;
            issue_reg <= 6'd0;
            crnti_reg <= 16'd0;
            crnti_found_reg <= 1'b0;
            state_reg <= S_LOAD;
          end
        end

        // cell-wide words, sizes, RNTIs and the BWP's CORESET words
        S_LOAD: begin
          if (issue_reg != LOAD_READS) begin
            rd_en <= 1'b1;
            rd_addr <= {cell_reg, load_word};
            tag_reg <= issue_reg;
            issue_reg <= issue_reg + 6'd1;
          end
          if (rsp_valid_reg) begin
            if (rsp_tag_reg == TAG_BWP) begin
              bwp_valid_reg <= rsp_data_reg[31];
              mu_reg <= rsp_data_reg[2:0];
            end else if (rsp_tag_reg == TAG_CELL) begin
              cell_id_reg <= rsp_data_reg[9:0];
            end else if (rsp_tag_reg < TAG_RNTI) begin
              size_reg[rsp_tag_reg[1:0]-2'd2] <= rsp_data_reg[23:0];
            end else if (rsp_tag_reg < TAG_CORESET) begin
              img_en_reg <= 1'b1;
              img_we_reg <= 1'b1;
              img_addr_reg <= {cell_reg, `KPD_SW_RNTI + (rsp_tag_reg - TAG_RNTI)};
              img_wdata_reg <= rsp_data_reg;
              if (!crnti_found_reg && rsp_data_reg[31] && rsp_data_reg[18:16] == `KPD_RNTI_C) begin
                crnti_found_reg <= 1'b1;
                crnti_reg <= rsp_data_reg[15:0];
              end
            end
            if (rsp_tag_reg == LOAD_READS - 6'd1) begin
              step_reg  <= 3'd0;
              state_reg <= S_HDR;
            end
          end
        end

        // header, sizes and the slot count
        S_HDR: begin
          step_reg   <= step_reg + 3'd1;
          img_en_reg <= 1'b1;
          img_we_reg <= 1'b1;
          case (step_reg)
            3'd0: begin
              img_addr_reg <= {cell_reg, `KPD_SW_HEADER};
              img_wdata_reg <= {10'd0, mu_reg, cur_bwp, cur_slot, cur_frame};
              frame10_reg <= {1'b0, cur_frame, 3'd0} + {3'd0, cur_frame, 1'b0};
              size_drop_reg <= (size_reg[0][7:0] != 8'd0) && !size_reg[0][8] &&
                  (size_reg[1][7:0] != 8'd0) && !size_reg[1][8] &&
                  (size_reg[2][7:0] != 8'd0) && !size_reg[2][8] &&
                  (size_reg[3][7:0] != 8'd0) && !size_reg[3][8];
            end
            3'd1: begin
              img_addr_reg <= {cell_reg, `KPD_SW_CRNTI};
              img_wdata_reg <= {16'd0, crnti_reg};
              nabs_reg <= ({7'd0, frame10_reg} << mu_reg) + {14'd0, cur_slot};
              modulus_reg <= 22'd10240 << mu_reg;
            end
            default: begin
              img_addr_reg <= {cell_reg, `KPD_SW_SIZE + {3'd0, step_reg - 3'd2}};
              img_wdata_reg <= (step_reg == 3'd5 && size_drop_reg) ? 32'd0 :
                  {8'd0, size_reg[step_reg[1:0]-2'd2]};
            end
          endcase
          if (step_reg == 3'd5) begin
            cell_slot[cell_reg*`KPD_SLOT_W+:`KPD_SLOT_W] <= cur_slot;
            cell_bwp[cell_reg*`KPD_BWP_W+:`KPD_BWP_W] <= cur_bwp;
            cell_mu[cell_reg*`KPD_MU_W+:`KPD_MU_W] <= mu_reg;
            cell_size_drop[cell_reg] <= size_drop_reg & bwp_valid_reg;
            set_occ[cell_reg*140+:140] <= 140'd0;
            cs_usable[cell_reg*3+:3] <= 3'd0;
            if (bwp_valid_reg) begin
              err_add[`KPD_E_SIZE_BUDGET*2+:2] <= {1'b0, size_drop_reg};
              cs_reg <= 2'd0;
              state_reg <= S_CS_A;
            end else begin
              state_reg <= S_CELL;
            end
          end
        end

        // CORESET geometry
        S_CS_A: begin
          groups_reg <= cs_group_count;
          high_group_reg <= cs_group_high;
          state_reg <= S_CS_B;
        end

        S_CS_B: begin
          nce_reg <= groups_reg * {6'd0, cs_duration};
          nreg_reg <= ({2'd0, groups_reg * {6'd0, cs_duration}} << 2) +
              ({2'd0, groups_reg * {6'd0, cs_duration}} << 1);
          bundles_reg <= {1'b0, groups_reg * {6'd0, cs_duration}};
          columns_reg <= 9'd0;
          shift_reg <= 9'd0;
          step_reg <= 3'd0;
          if (cs_basic_ok && cs_interleaved && cs_bundle_ok && cs_ilv_code != 2'd3) begin
            state_reg <= S_CS_D1;
          end else begin
            usable_reg <= cs_basic_ok && !cs_interleaved;
            state_reg  <= S_CS_W;
          end
        end

        S_CS_D1: begin
          if (!div_wait_reg) begin
            div_start <= 1'b1;
            div_size <= DIV_SIZE_10;
            div_dividend <= {24'd0, nreg_reg};
            div_divisor <= {14'd0, cs_bundle};
            div_wait_reg <= 1'b1;
          end else if (div_done) begin
            div_wait_reg <= 1'b0;
            bundles_reg <= div_quotient[8:0];
            state_reg <= S_CS_D2;
          end
        end

        S_CS_D2: begin
          if (!div_wait_reg) begin
            div_start <= 1'b1;
            div_size <= DIV_SIZE_10;
            div_dividend <= {25'd0, bundles_reg};
            div_divisor <= {14'd0, cs_rows};
            div_wait_reg <= 1'b1;
          end else if (div_done) begin
            div_wait_reg <= 1'b0;
            columns_reg  <= div_quotient[8:0];
            if (div_remainder != 17'd0) begin
              usable_reg <= 1'b0;
              state_reg  <= S_CS_W;
            end else begin
              state_reg <= S_CS_D3;
            end
          end
        end

        S_CS_D3: begin
          if (!div_wait_reg) begin
            div_start <= 1'b1;
            div_size <= DIV_SIZE_10;
            div_dividend <= {25'd0, cs_shift};
            div_divisor <= {8'd0, bundles_reg};
            div_wait_reg <= 1'b1;
          end else if (div_done) begin
            div_wait_reg <= 1'b0;
            shift_reg <= div_remainder[8:0];
            usable_reg <= 1'b1;
            state_reg <= S_CS_W;
          end
        end

        S_CS_W: begin
          step_reg <= step_reg + 3'd1;
          img_en_reg <= 1'b1;
          img_we_reg <= 1'b1;
          img_addr_reg <= {cell_reg, `KPD_SW_CORESET + {2'd0, cs_reg, step_reg[1:0]}};
          if (!usable_reg) begin
            img_wdata_reg <= 32'd0;
          end else begin
            case (step_reg[1:0])
              2'd0: img_wdata_reg <= cw0;
              2'd1: img_wdata_reg <= cw1 & 32'h1dff1fff;
              2'd2:
              img_wdata_reg <= cs_interleaved ?
                  {1'b0, cs_ilv_code, cs_bundle_code, columns_reg, bundles_reg, shift_reg} :
                  {1'b0, 2'd0, 2'd2, 9'd0, bundles_reg, 9'd0};
              default: img_wdata_reg <= {8'd0, nce_reg, cs_nid};
            endcase
          end
          if (step_reg == 3'd0) begin
            cs_usable[cs_slot] <= usable_reg;
            cs_nce[cs_slot*8+:8] <= nce_reg;
            cs_dur[cs_slot*2+:2] <= cs_duration;
            cs_scr[cs_slot] <= cs_scrambled;
            cs_qcl_reg[cs_slot*4+:4] <= cs_qcl;
          end
          if (step_reg == 3'd3) begin
            if (cs_reg == 2'd2) begin
              set_reg   <= 4'd0;
              issue_reg <= 6'd0;
              state_reg <= S_SET_RD;
            end else begin
              cs_reg <= cs_reg + 2'd1;
              state_reg <= S_CS_A;
            end
          end
        end

        // search-space sets
        S_SET_RD: begin
          if (issue_reg != 6'd3) begin
            rd_en <= 1'b1;
            rd_addr <= {
              cell_reg, set_base + {3'd0, set_reg, 1'b0} + {4'd0, set_reg} + {2'd0, issue_reg}
            };
            tag_reg <= issue_reg;
            issue_reg <= issue_reg + 6'd1;
          end
          if (rsp_valid_reg) begin
            set_word_reg[rsp_tag_reg[1:0]] <= rsp_data_reg;
            if (rsp_tag_reg == 6'd2) state_reg <= S_SET_EVAL;
          end
        end

        S_SET_EVAL: begin
          img_en_reg <= 1'b1;
          img_we_reg <= 1'b1;
          img_addr_reg <= {cell_reg, `KPD_SW_SET + {2'd0, set_reg}};
          img_wdata_reg <= {23'd0, set_is_css, set_rnti_mask};
          diff_reg <= diff_raw[21] ? diff_raw + modulus_reg : diff_raw;
          set_css[set_slot] <= set_is_css;
          set_cs[set_slot*2+:2] <= set_coreset;
          if (set_enable && set_period != 12'd0) begin
            state_reg <= S_SET_DIV;
          end else begin
            set_occ[set_slot*14+:14] <= 14'd0;
            state_reg <= S_SET_RD;
            issue_reg <= 6'd0;
            set_reg <= set_reg + 4'd1;
            if (set_reg == 4'd9) state_reg <= S_CELL;
          end
        end

        S_SET_DIV: begin
          if (!div_wait_reg) begin
            div_start <= 1'b1;
            div_size <= DIV_SIZE_22;
            div_dividend <= {12'd0, diff_reg};
            div_divisor <= {5'd0, set_period};
            div_wait_reg <= 1'b1;
          end else if (div_done) begin
            div_wait_reg <= 1'b0;
            set_occ[set_slot*14+:14] <= 14'd0;
            if (div_remainder[11:0] < set_duration) begin
              if (!set_cs_ok) begin
                err_add[`KPD_E_CFG_GEOMETRY*2+:2] <= 2'd1;
              end else begin
                // occasions that run past symbol 13
                set_occ[set_slot*14+:14] <= set_symbols &
                    ~(((set_cs_dur >= 2'd2) ? 14'h2000 : 14'd0) |
                      ((set_cs_dur == 2'd3) ? 14'h1000 : 14'd0));
                err_add[`KPD_E_CFG_GEOMETRY*2+:2] <=
                    {1'b0, set_symbols[13] & (set_cs_dur >= 2'd2)} +
                    {1'b0, set_symbols[12] & (set_cs_dur == 2'd3)};
              end
            end
            state_reg <= S_SET_RD;
            issue_reg <= 6'd0;
            set_reg   <= set_reg + 4'd1;
            if (set_reg == 4'd9) state_reg <= S_CELL;
          end
        end

        // QCL-TypeD record, per band group: CSS of its cells, then USS
        S_QCL: begin
          if (qcl_active) begin
            set_occ[qcl_slot*14+:14] <= qcl_kept;
            mark_reg <= qcl_mark | qcl_new_marks;
            for (index = 0; index < 14; index = index + 1) begin
              if (qcl_new_marks[index]) mark_id_reg[index*3+:3] <= qcl_code;
            end
          end else begin
            mark_reg <= qcl_mark;
          end
          qcl_set_reg <= qcl_set_reg + 4'd1;
          if (qcl_set_reg == 4'd9) begin
            qcl_set_reg  <= 4'd0;
            qcl_cell_reg <= qcl_cell_reg + 2'd1;
            if (qcl_cell_reg == 2'd3) begin
              qcl_uss_reg <= ~qcl_uss_reg;
              if (qcl_uss_reg) begin
                qcl_group_reg <= qcl_group_reg + 2'd1;
                if (qcl_group_reg == 2'd3) begin
                  todo_reg  <= cells_reg;
                  state_reg <= S_WCELL;
                end
              end
            end
          end
        end

        // windows
        S_WCELL: begin
          if (todo_reg == {`KPD_CELLS{1'b0}}) begin
            state_reg <= S_DONE;
          end else begin
            cell_reg <= lowest4(todo_reg);
            todo_reg[lowest4(todo_reg)] <= 1'b0;
            win_reg <= 3'd0;
            above_reg <= ALL_SYMBOLS;
            win_valid[lowest4(todo_reg)*4+:4] <= 4'd0;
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
          err_add[`KPD_E_OCC_CROSSING*2+:2] <= {1'b0, |(wset_cross & (14'd1 << (wfirst_reg + 4'd1)))} +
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
            err_add[`KPD_E_OCC_OVERFLOW*2+:2] <= 2'd1;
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
