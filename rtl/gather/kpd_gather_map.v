// CCE-to-REG mapping of one candidate into REG row addresses in PDCCH order
//
// A job is taken into one of two slots, where we set the candidate's bundles
// in a 272-bit bitmap, one bundle a cycle. The walker then scans the bitmap of
// the other slot once per CORESET symbol with a two-level priority encoder and
// sends every REG down a four-stage address pipeline, so filling the next job
// overlaps walking the current one. A slot is reused only after its last REG
// has left the pipeline, because the pipeline reads the slot's geometry.
`include "kpd_defs.vh"

module kpd_gather_map (
    input  wire                       clk,
    input  wire                       rst_n,
    input  wire                       s_job_valid,
    output wire                       s_job_ready,
    // verilator lint_off UNUSEDSIGNAL
    // the masks, class and last symbol of the descriptor are for the CRC check
    input  wire [    `KPD_DESC_W-1:0] s_job_desc,
    input  wire [    `KPD_GEOM_W-1:0] s_job_geom,
    // verilator lint_on UNUSEDSIGNAL
    input  wire                       s_job_buf_valid,
    input  wire [     `KPD_BUF_W-1:0] s_job_buf,
    input  wire [     `KPD_SEQ_W-1:0] s_job_seq,
    input  wire                       s_job_last,
    output wire                       m_valid,
    input  wire                       m_ready,
    output wire [`KPD_ROW_ADDR_W-1:0] m_row,
    output wire                       m_first,
    output wire                       m_last,
    output wire                       m_nodata,
    output wire [     `KPD_BUF_W-1:0] m_buf,
    output wire                       m_release,
    output wire [       `KPD_K_W-1:0] m_k,
    output wire [                2:0] m_al,
    output wire [     `KPD_SEQ_W-1:0] m_seq,
    output wire [               30:0] m_cinit
);

  localparam GROUPS = 45;
  localparam WORDS = 17;
  localparam WORD_W = 16;
  localparam BM_W = WORDS * WORD_W;
  localparam PRE_W = 6;
  localparam CHUNKS = 6;

  localparam [2:0] F_IDLE = 3'd0;
  localparam [2:0] F_PREP1 = 3'd1;
  localparam [2:0] F_PREP2 = 3'd2;
  localparam [2:0] F_PREP3 = 3'd3;
  localparam [2:0] F_FILL = 3'd4;
  localparam [2:0] F_DRAIN = 3'd5;

  // size codes: 0 is 2, 1 is 3, 2 is 6
  localparam [1:0] SIZE_2 = 2'd0;
  localparam [1:0] SIZE_3 = 2'd1;

  localparam [9:0] ROWS_PER_SYM = `KPD_NPRB;

  integer        idx;
  integer        step;

  // job fields
  wire    [ 2:0] job_al_code;
  wire    [ 4:0] job_l;
  wire           job_ilv;
  wire    [ 1:0] job_bcode;
  wire    [ 1:0] job_dur;
  wire    [ 7:0] job_cce;
  // verilator lint_off UNUSEDSIGNAL
  // only the low bits are kept: c_init is taken mod 2^31, a window spans three symbols
  wire    [ 3:0] job_symoff;
  wire    [15:0] job_rnti;
  // verilator lint_on UNUSEDSIGNAL
  reg     [ 5:0] job_nbc;
  reg     [ 2:0] job_w;
  reg     [ 9:0] job_x0;
  wire           job_take;

  assign job_al_code = s_job_desc[`KPD_D_AL];
  assign job_l       = 5'd1 << job_al_code;
  assign job_ilv     = s_job_geom[`KPD_G_INTERLEAVED];
  assign job_bcode   = job_ilv ? s_job_geom[`KPD_G_BUNDLE] : 2'd2;
  assign job_dur     = s_job_geom[`KPD_G_DURATION];
  assign job_cce     = s_job_desc[`KPD_D_CCE];
  assign job_rnti    = s_job_desc[`KPD_D_SCR_RNTI] ? s_job_geom[`KPD_G_CRNTI] : 16'd0;
  assign job_symoff  = s_job_desc[`KPD_D_FIRST_SYM] - s_job_geom[`KPD_G_WIN_SYM];

  always @* begin
    case (job_bcode)
      SIZE_2: begin
        job_nbc = {1'b0, job_l} + {job_l, 1'b0};
        job_x0  = {2'b0, job_cce} + {1'b0, job_cce, 1'b0};
        job_w   = (job_dur == 2'd1) ? 3'd2 : 3'd1;
      end
      SIZE_3: begin
        job_nbc = {job_l, 1'b0};
        job_x0  = {1'b0, job_cce, 1'b0};
        job_w   = 3'd1;
      end
      default: begin
        job_nbc = {1'b0, job_l};
        job_x0  = {2'b0, job_cce};
        job_w   = (job_dur == 2'd1) ? 3'd6 : (job_dur == 2'd2) ? 3'd3 : 3'd2;
      end
    endcase
  end

  // slots
  reg [             1:0] slot_full_reg;
  reg [             1:0] slot_busy_reg;
  reg [        BM_W-1:0] slot_bm_reg      [0:1];
  reg [      GROUPS-1:0] slot_grp_reg     [0:1];
  reg [GROUPS*PRE_W-1:0] slot_pre_reg     [0:1];
  reg [  `KPD_PRB_W-1:0] slot_offset_reg  [0:1];
  reg [             2:0] slot_w_reg       [0:1];
  reg [             1:0] slot_symoff_reg  [0:1];
  reg [             5:0] slot_nbc_reg     [0:1];
  reg [             6:0] slot_regs_reg    [0:1];
  reg                    slot_nodata_reg  [0:1];
  reg [  `KPD_BUF_W-1:0] slot_buf_reg     [0:1];
  reg                    slot_last_reg    [0:1];
  reg [    `KPD_K_W-1:0] slot_k_reg       [0:1];
  reg [             2:0] slot_al_reg      [0:1];
  reg [  `KPD_SEQ_W-1:0] slot_seq_reg     [0:1];
  reg [            30:0] slot_cinit_reg   [0:1];

  // fill state
  reg [             2:0] fill_state_reg;
  reg                    fill_slot_reg;
  reg                    fill_ilv_reg;
  reg [             1:0] fill_rcode_reg;
  reg [             8:0] fill_shift_reg;
  reg [             8:0] fill_nb_reg;
  reg [             8:0] fill_cols_reg;
  reg [             9:0] fill_x_reg;
  reg [             9:0] fill_c_reg;
  reg [             2:0] fill_r_reg;
  reg [             9:0] fill_rc_reg;
  reg [             5:0] fill_count_reg;
  reg                    fill_set_reg;
  reg [             8:0] fill_set_idx_reg;
  reg [    GROUPS*3-1:0] fill_local_reg;
  // verilator lint_off UNUSEDSIGNAL
  // the last chunk's total is never the base of another chunk
  reg [    CHUNKS*4-1:0] fill_total_reg;
  // verilator lint_on UNUSEDSIGNAL
  reg [CHUNKS*PRE_W-1:0] fill_base_reg;

  assign s_job_ready = (fill_state_reg == F_IDLE) & ~slot_full_reg[fill_slot_reg] &
                       ~slot_busy_reg[fill_slot_reg];
  assign job_take = s_job_valid & s_job_ready;

  // interleaver column and row of the first bundle
  reg  [ 9:0] fill_rows;
  reg  [ 9:0] fill_c0;
  // verilator lint_off UNUSEDSIGNAL
  // x / 3 is (x * 683) >> 11 for x below 2048
  reg  [20:0] third;
  // verilator lint_on UNUSEDSIGNAL
  reg  [ 9:0] fill_rc0;
  wire [ 2:0] fill_r_next;
  wire        fill_r_wrap;

  always @* begin
    case (fill_rcode_reg)
      SIZE_2: begin
        third = 21'd0;
        fill_c0 = {1'b0, fill_x_reg[9:1]};
        fill_rows = 10'd2;
      end
      SIZE_3: begin
        third = {11'd0, fill_x_reg} * 21'd683;
        fill_c0 = third[20:11];
        fill_rows = 10'd3;
      end
      default: begin
        third = {12'd0, fill_x_reg[9:1]} * 21'd683;
        fill_c0 = third[20:11];
        fill_rows = 10'd6;
      end
    endcase
  end

  always @* begin
    fill_rc0 = 10'd0;
    for (idx = 0; idx < 6; idx = idx + 1) begin
      if (fill_r_reg > idx[2:0]) fill_rc0 = fill_rc0 + {1'b0, fill_cols_reg};
    end
  end

  assign fill_r_wrap = ({7'd0, fill_r_reg} == fill_rows - 10'd1);
  assign fill_r_next = fill_r_reg + 3'd1;

  // bundle index f(x)
  wire [10:0] fill_sum;
  reg  [ 8:0] fill_wrapped;
  wire [ 8:0] fill_bundle;

  assign fill_sum = {1'b0, fill_rc_reg} + {1'b0, fill_c_reg} + {2'b0, fill_shift_reg};
  always @* begin
    if (fill_sum >= {2'b0, fill_nb_reg}) fill_wrapped = fill_sum[8:0] - fill_nb_reg;
    else fill_wrapped = fill_sum[8:0];
  end

  assign fill_bundle = fill_ilv_reg ? fill_wrapped : fill_x_reg[8:0];

  // group prefix counts, split over three cycles
  reg  [    GROUPS*3-1:0] prep_local;
  reg  [    CHUNKS*4-1:0] prep_total;
  reg  [GROUPS*PRE_W-1:0] prep_prefix;
  reg  [CHUNKS*PRE_W-1:0] prep_base;
  wire [       PRE_W-1:0] total       [0:CHUNKS-2];
  wire [       PRE_W-1:0] total_01;
  wire [       PRE_W-1:0] total_23;

  always @* begin
    prep_local = {GROUPS * 3{1'b0}};
    prep_total = {CHUNKS * 4{1'b0}};
    for (idx = 0; idx < GROUPS; idx = idx + 1) begin
      if (idx % 8 != 0) begin
        prep_local[idx*3+:3] = prep_local[(idx-1)*3+:3] + {2'b0, slot_grp_reg[fill_slot_reg][idx-1]};
      end
      prep_total[(idx/8)*4+:4] = prep_total[(idx/8)*4+:4] + {3'b0, slot_grp_reg[fill_slot_reg][idx]};
    end
  end

  genvar chunk;
  generate
    for (chunk = 0; chunk < CHUNKS - 1; chunk = chunk + 1) begin : g_total
      assign total[chunk] = {2'b0, fill_total_reg[chunk*4+:4]};
    end
  endgenerate

  // chunk bases as an adder tree, registered before the group prefixes
  assign total_01 = total[0] + total[1];
  assign total_23 = total[2] + total[3];

  always @* begin
    prep_base[0*PRE_W+:PRE_W] = {PRE_W{1'b0}};
    prep_base[1*PRE_W+:PRE_W] = total[0];
    prep_base[2*PRE_W+:PRE_W] = total_01;
    prep_base[3*PRE_W+:PRE_W] = total_01 + total[2];
    prep_base[4*PRE_W+:PRE_W] = total_01 + total_23;
    prep_base[5*PRE_W+:PRE_W] = total_01 + (total_23 + total[4]);
  end

  always @* begin
    for (idx = 0; idx < GROUPS; idx = idx + 1) begin
      prep_prefix[idx*PRE_W+:PRE_W] = fill_base_reg[(idx/8)*PRE_W+:PRE_W] +
          {3'b0, fill_local_reg[idx*3+:3]};
    end
  end

  // fill control
  always @(posedge clk) begin
    if (!rst_n) begin
      fill_state_reg <= F_IDLE;
      fill_slot_reg  <= 1'b0;
      fill_set_reg   <= 1'b0;
    end else begin
      fill_set_reg <= 1'b0;
      case (fill_state_reg)
        F_IDLE:  if (job_take) fill_state_reg <= F_PREP1;
        F_PREP1: fill_state_reg <= F_PREP2;
        F_PREP2: fill_state_reg <= F_PREP3;
        F_PREP3: fill_state_reg <= F_FILL;
        F_FILL: begin
          fill_set_reg <= 1'b1;
          if (fill_count_reg == 6'd1) fill_state_reg <= F_DRAIN;
        end
        default: begin
          fill_state_reg <= F_IDLE;
          fill_slot_reg  <= ~fill_slot_reg;
        end
      endcase
    end
  end

  always @(posedge clk) begin
    fill_set_idx_reg <= fill_bundle;
    case (fill_state_reg)
      F_IDLE: begin
        fill_ilv_reg   <= job_ilv;
        fill_rcode_reg <= s_job_geom[`KPD_G_ILV_SIZE];
        fill_shift_reg <= s_job_geom[`KPD_G_SHIFT];
        fill_nb_reg    <= s_job_geom[`KPD_G_NBUNDLES];
        fill_cols_reg  <= s_job_geom[`KPD_G_ILV_COLS];
        fill_x_reg     <= job_x0;
        fill_count_reg <= job_nbc;
      end
      F_PREP1: begin
        fill_c_reg     <= fill_c0;
        fill_local_reg <= prep_local;
        fill_total_reg <= prep_total;
      end
      F_PREP2: begin
        fill_r_reg    <= fill_x_reg[2:0] - fill_rows[2:0] * fill_c_reg[2:0];
        fill_base_reg <= prep_base;
      end
      F_PREP3: begin
        fill_rc_reg <= fill_rc0;
      end
      F_FILL: begin
        fill_x_reg     <= fill_x_reg + 10'd1;
        fill_count_reg <= fill_count_reg - 6'd1;
        if (fill_r_wrap) begin
          fill_r_reg  <= 3'd0;
          fill_rc_reg <= 10'd0;
          fill_c_reg  <= fill_c_reg + 10'd1;
        end else begin
          fill_r_reg  <= fill_r_next;
          fill_rc_reg <= fill_rc_reg + {1'b0, fill_cols_reg};
        end
      end
      default: ;
    endcase
  end

  // slot contents
  always @(posedge clk) begin
    if (job_take) begin
      slot_bm_reg[fill_slot_reg]     <= {BM_W{1'b0}};
      slot_grp_reg[fill_slot_reg]    <= s_job_geom[`KPD_G_BITMAP];
      slot_offset_reg[fill_slot_reg] <= s_job_geom[`KPD_G_RB_OFFSET];
      slot_w_reg[fill_slot_reg]      <= job_w;
      slot_symoff_reg[fill_slot_reg] <= job_symoff[1:0];
      slot_nbc_reg[fill_slot_reg]    <= job_nbc;
      slot_regs_reg[fill_slot_reg]   <= {job_l, 2'b0} + {1'b0, job_l, 1'b0};
      slot_nodata_reg[fill_slot_reg] <= ~s_job_buf_valid;
      slot_buf_reg[fill_slot_reg]    <= s_job_buf;
      slot_last_reg[fill_slot_reg]   <= s_job_last;
      slot_k_reg[fill_slot_reg]      <= s_job_desc[`KPD_D_K];
      slot_al_reg[fill_slot_reg]     <= job_al_code;
      slot_seq_reg[fill_slot_reg]    <= s_job_seq;
      slot_cinit_reg[fill_slot_reg]  <= {job_rnti[14:0], s_job_geom[`KPD_G_NID]};
    end
    // The slot is not walked before F_DRAIN, so its prefixes can wait for F_PREP3.
    if (fill_state_reg == F_PREP3) slot_pre_reg[fill_slot_reg] <= prep_prefix;
    if (fill_set_reg) slot_bm_reg[fill_slot_reg][fill_set_idx_reg] <= 1'b1;
  end

  // walker
  reg                walk_active_reg;
  reg                walk_slot_reg;
  reg  [        1:0] walk_sym_reg;
  reg  [        5:0] walk_bcnt_reg;
  reg  [        2:0] walk_t_reg;
  reg  [        8:0] walk_cur_reg;
  reg  [   BM_W-1:0] walk_work_reg;
  reg  [        6:0] walk_regs_reg;
  reg                walk_first_reg;
  wire               walk_start;
  wire               pipe_en;
  wire               walk_emit;
  wire               walk_bundle_end;
  wire               walk_sym_end;
  wire               walk_job_end;

  // lowest set bundle of the work bitmap
  reg  [  WORDS-1:0] pe_nonzero;
  reg  [  WORDS-1:0] pe_word_below;
  wire [  WORDS-1:0] pe_word_hot;
  reg  [ WORD_W-1:0] pe_word;
  reg  [ WORD_W-1:0] pe_below;
  reg  [   BM_W-1:0] pe_low_hot;
  reg  [WORDS*4-1:0] pe_low_idx;
  reg  [WORDS*6-1:0] pe_low_x3;
  reg  [        4:0] pe_word_idx;
  reg  [        5:0] pe_word_x3;
  reg  [        3:0] pe_bit_idx;
  reg  [        5:0] pe_bit_x3;
  reg  [        9:0] pe_word_rb;
  reg  [        9:0] pe_bit_rb;
  wire [        9:0] pe_rb;
  reg  [   BM_W-1:0] pe_cleared;

  // Every word finds its own lowest bit alongside the search for the lowest
  // nonzero word, so that only a select follows that search. Both searches
  // are written as prefix ORs, because a borrow chain comes out as a ripple
  // when the whole block is synthesized.
  always @* begin
    for (idx = 0; idx < WORDS; idx = idx + 1) begin
      pe_word = walk_work_reg[idx*WORD_W+:WORD_W];
      pe_nonzero[idx] = |pe_word;
      pe_below = {pe_word[WORD_W-2:0], 1'b0};
      for (step = 1; step < WORD_W; step = step * 2) begin
        pe_below = pe_below | (pe_below << step);
      end
      pe_low_hot[idx*WORD_W+:WORD_W] = pe_word & ~pe_below;
    end
    pe_word_below = {pe_nonzero[WORDS-2:0], 1'b0};
    for (step = 1; step < WORDS; step = step * 2) begin
      pe_word_below = pe_word_below | (pe_word_below << step);
    end
  end

  assign pe_word_hot = pe_nonzero & ~pe_word_below;

  // bit index and three times it, for each word
  always @* begin
    pe_low_idx = {WORDS * 4{1'b0}};
    pe_low_x3  = {WORDS * 6{1'b0}};
    for (idx = 0; idx < BM_W; idx = idx + 1) begin
      if (pe_low_hot[idx]) begin
        pe_low_idx[(idx/WORD_W)*4+:4] = pe_low_idx[(idx/WORD_W)*4+:4] | idx[3:0];
        pe_low_x3[(idx/WORD_W)*6+:6]  = pe_low_x3[(idx/WORD_W)*6+:6] | ({2'd0, idx[3:0]} * 6'd3);
      end
    end
  end

  // The selects pick the index and three times it, and the width picks the
  // RB from those, so that no multiply by w follows the search.
  always @* begin
    pe_word_idx = 5'd0;
    pe_word_x3  = 6'd0;
    pe_bit_idx  = 4'd0;
    pe_bit_x3   = 6'd0;
    for (idx = 0; idx < WORDS; idx = idx + 1) begin
      if (pe_word_hot[idx]) begin
        pe_word_idx = pe_word_idx | idx[4:0];
        pe_word_x3  = pe_word_x3 | (idx[5:0] * 6'd3);
        pe_bit_idx  = pe_bit_idx | pe_low_idx[idx*4+:4];
        pe_bit_x3   = pe_bit_x3 | pe_low_x3[idx*6+:6];
      end
    end
    for (idx = 0; idx < BM_W; idx = idx + 1) begin
      pe_cleared[idx] = walk_work_reg[idx] & ~(pe_word_hot[idx/WORD_W] & pe_low_hot[idx]);
    end
  end

  // RB of bundle b is b x w modulo 1024
  function [9:0] bundle_rb;
    input [8:0] bundle;
    input [2:0] width;
    reg [9:0] wide;
    begin
      wide = {1'b0, bundle};
      case (width)
        3'd2:    bundle_rb = {wide[8:0], 1'b0};
        3'd3:    bundle_rb = wide + {wide[8:0], 1'b0};
        3'd6:    bundle_rb = {wide[8:0], 1'b0} + {wide[7:0], 2'b0};
        default: bundle_rb = wide;
      endcase
    end
  endfunction

  always @* begin
    case (slot_w_reg[walk_slot_reg])
      3'd2: begin
        pe_word_rb = {pe_word_idx, 5'd0};
        pe_bit_rb  = {5'd0, pe_bit_idx, 1'b0};
      end
      3'd3: begin
        pe_word_rb = {pe_word_x3[5:0], 4'd0};
        pe_bit_rb  = {4'd0, pe_bit_x3};
      end
      3'd6: begin
        pe_word_rb = {pe_word_x3[4:0], 5'd0};
        pe_bit_rb  = {3'd0, pe_bit_x3, 1'b0};
      end
      default: begin
        pe_word_rb = {1'b0, pe_word_idx, 4'd0};
        pe_bit_rb  = {6'd0, pe_bit_idx};
      end
    endcase
  end

  assign pe_rb           = pe_word_rb + pe_bit_rb;

  // walk control
  assign walk_start      = ~walk_active_reg & slot_full_reg[walk_slot_reg];
  assign walk_emit       = walk_active_reg & pipe_en;
  assign walk_bundle_end = (walk_t_reg == slot_w_reg[walk_slot_reg] - 3'd1);
  assign walk_sym_end    = walk_bundle_end & (walk_bcnt_reg == 6'd1);
  assign walk_job_end    = (walk_regs_reg == 7'd1);

  always @(posedge clk) begin
    if (!rst_n) begin
      walk_active_reg <= 1'b0;
      walk_slot_reg   <= 1'b0;
    end else if (walk_start) begin
      walk_active_reg <= 1'b1;
    end else if (walk_emit & walk_job_end) begin
      walk_active_reg <= 1'b0;
      walk_slot_reg   <= ~walk_slot_reg;
    end
  end

  always @(posedge clk) begin
    if (walk_start) begin
      walk_work_reg  <= slot_bm_reg[walk_slot_reg];
      walk_sym_reg   <= 2'd0;
      walk_bcnt_reg  <= slot_nbc_reg[walk_slot_reg];
      walk_t_reg     <= 3'd0;
      walk_regs_reg  <= slot_regs_reg[walk_slot_reg];
      walk_first_reg <= 1'b1;
    end else if (walk_emit) begin
      walk_first_reg <= 1'b0;
      walk_regs_reg  <= walk_regs_reg - 7'd1;
      if (walk_t_reg == 3'd0) walk_cur_reg <= {pe_word_idx, pe_bit_idx};
      walk_t_reg <= walk_bundle_end ? 3'd0 : walk_t_reg + 3'd1;
      if (walk_sym_end) begin
        walk_work_reg <= slot_bm_reg[walk_slot_reg];
        walk_sym_reg  <= walk_sym_reg + 2'd1;
        walk_bcnt_reg <= slot_nbc_reg[walk_slot_reg];
      end else begin
        if (walk_t_reg == 3'd0) walk_work_reg <= pe_cleared;
        if (walk_bundle_end) walk_bcnt_reg <= walk_bcnt_reg - 6'd1;
      end
    end
  end

  // slot flags
  reg  issue_slot_reg;
  wire issue_done;

  assign issue_done = m_valid & m_ready & m_last;

  always @(posedge clk) begin
    if (!rst_n) begin
      slot_full_reg <= 2'b00;
      slot_busy_reg <= 2'b00;
    end else begin
      if (fill_state_reg == F_DRAIN) slot_full_reg[fill_slot_reg] <= 1'b1;
      if (walk_start) begin
        slot_full_reg[walk_slot_reg] <= 1'b0;
        slot_busy_reg[walk_slot_reg] <= 1'b1;
      end
      if (issue_done) slot_busy_reg[issue_slot_reg] <= 1'b0;
    end
  end

  // address pipeline: RB in the CORESET, group rank, group, row
  reg                       rb_valid_reg;
  reg                       rb_slot_reg;
  reg [                9:0] rb_reg;
  reg [                1:0] rb_sym_reg;
  reg                       rb_first_reg;
  reg                       rb_last_reg;
  reg                       rank_valid_reg;
  reg                       rank_slot_reg;
  reg [                2:0] rank_rb_reg;
  reg [                5:0] rank_reg;
  reg [                1:0] rank_sym_reg;
  reg                       rank_first_reg;
  reg                       rank_last_reg;
  reg                       grp_valid_reg;
  reg                       grp_slot_reg;
  reg [                5:0] grp_reg;
  reg [                2:0] grp_rb_mod_reg;
  reg [                1:0] grp_sym_reg;
  reg                       grp_first_reg;
  reg                       grp_last_reg;
  reg                       issue_valid_reg;
  reg [`KPD_ROW_ADDR_W-1:0] issue_row_reg;
  reg                       issue_first_reg;
  reg                       issue_last_reg;

  assign pipe_en = ~issue_valid_reg | m_ready;

  // RB = bundle x w + t, where t is zero on the bundle's first RB
  wire [9:0] cur_rb;
  wire [9:0] rb_calc;

  assign cur_rb  = bundle_rb(walk_cur_reg, slot_w_reg[walk_slot_reg]);
  assign rb_calc = (walk_t_reg == 3'd0) ? pe_rb : cur_rb + {7'd0, walk_t_reg};

  // rank = RB / 6, exact for RB below 2048
  // verilator lint_off UNUSEDSIGNAL
  // RB / 6 is ((RB >> 1) * 683) >> 11
  wire [19:0] rank_product;
  // verilator lint_on UNUSEDSIGNAL
  wire [ 2:0] rank_times6;
  wire [ 2:0] rb_mod;

  assign rank_product = {11'd0, rb_reg[9:1]} * 20'd683;
  assign rank_times6  = {rank_reg[1:0], 1'b0} + {rank_reg[0], 2'b0};
  assign rb_mod       = rank_rb_reg - rank_times6;

  // group of the rank-th set bit of the bitmap
  reg [5:0] grp_sel;
  wire [GROUPS-1:0] grp_bits;
  wire [GROUPS*PRE_W-1:0] grp_prefix;

  assign grp_bits   = slot_grp_reg[rank_slot_reg];
  assign grp_prefix = slot_pre_reg[rank_slot_reg];

  always @* begin
    grp_sel = 6'd0;
    for (idx = 0; idx < GROUPS; idx = idx + 1) begin
      if (grp_bits[idx] && grp_prefix[idx*PRE_W+:PRE_W] == rank_reg) grp_sel = grp_sel | idx[5:0];
    end
  end

  // row = symbol base + offset + 6 g + (RB mod 6)
  reg  [9:0] row_base;
  wire [1:0] row_sym;
  wire [9:0] row_calc;

  assign row_sym = slot_symoff_reg[grp_slot_reg] + grp_sym_reg;

  always @* begin
    case (row_sym)
      2'd0:    row_base = 10'd0;
      2'd1:    row_base = ROWS_PER_SYM;
      default: row_base = ROWS_PER_SYM + ROWS_PER_SYM;
    endcase
  end

  assign row_calc = row_base + {1'b0, slot_offset_reg[grp_slot_reg]} +
                    {3'd0, grp_reg, 1'b0} + {2'd0, grp_reg, 2'b0} + {7'd0, grp_rb_mod_reg};

  always @(posedge clk) begin
    if (!rst_n) begin
      rb_valid_reg    <= 1'b0;
      rank_valid_reg  <= 1'b0;
      grp_valid_reg   <= 1'b0;
      issue_valid_reg <= 1'b0;
    end else if (pipe_en) begin
      rb_valid_reg    <= walk_emit;
      rank_valid_reg  <= rb_valid_reg;
      grp_valid_reg   <= rank_valid_reg;
      issue_valid_reg <= grp_valid_reg;
    end
  end

  always @(posedge clk) begin
    if (pipe_en) begin
      rb_slot_reg     <= walk_slot_reg;
      rb_reg          <= rb_calc;
      rb_sym_reg      <= walk_sym_reg;
      rb_first_reg    <= walk_first_reg;
      rb_last_reg     <= walk_job_end;
      rank_slot_reg   <= rb_slot_reg;
      rank_rb_reg     <= rb_reg[2:0];
      rank_reg        <= rank_product[16:11];
      rank_sym_reg    <= rb_sym_reg;
      rank_first_reg  <= rb_first_reg;
      rank_last_reg   <= rb_last_reg;
      grp_slot_reg    <= rank_slot_reg;
      grp_reg         <= grp_sel;
      grp_rb_mod_reg  <= rb_mod;
      grp_sym_reg     <= rank_sym_reg;
      grp_first_reg   <= rank_first_reg;
      grp_last_reg    <= rank_last_reg;
      issue_slot_reg  <= grp_slot_reg;
      issue_row_reg   <= row_calc;
      issue_first_reg <= grp_first_reg;
      issue_last_reg  <= grp_last_reg;
    end
  end

  assign m_valid = issue_valid_reg;
  assign m_row = issue_row_reg;
  assign m_first = issue_first_reg;
  assign m_last = issue_last_reg;
  assign m_nodata = slot_nodata_reg[issue_slot_reg];
  assign m_buf = slot_buf_reg[issue_slot_reg];
  assign m_release = issue_last_reg & slot_last_reg[issue_slot_reg] &
                     ~slot_nodata_reg[issue_slot_reg];
  assign m_k = slot_k_reg[issue_slot_reg];
  assign m_al = slot_al_reg[issue_slot_reg];
  assign m_seq = slot_seq_reg[issue_slot_reg];
  assign m_cinit = slot_cinit_reg[issue_slot_reg];

endmodule
