// CRC-aided list-8 successive-cancellation polar decoder
//
// All eight paths walk the leaves in lockstep, one g and a chain of f
// operations per leaf on 32 lanes a path. Each operation is fetched from the
// stage memories into operand registers, then executed and written to the
// path's own row, and an f that needs only the word just produced skips the
// fetch. Information leaves rank sixteen candidates and copy pointers,
// partial sums and decisions from each survivor's parent, and a final
// ranking sends the paths best first.
`include "kpd_defs.vh"

module kpd_scl_dec (
    input  wire                                          clk,
    input  wire                                          rst_n,
    input  wire                                          start_valid,
    output wire                                          start_ready,
    input  wire [                       `KPD_NLOG_W-1:0] start_nlog,
    input  wire [                          `KPD_K_W-1:0] start_k,
    input  wire [                        `KPD_SEQ_W-1:0] start_seq,
    output wire [                       `KPD_NLOG_W-1:0] chan_word_lo,
    output wire [                       `KPD_NLOG_W-1:0] chan_word_hi,
    input  wire [2*`KPD_LLRS_PER_BEAT*`KPD_CH_LLR_W-1:0] chan_lo,
    input  wire [2*`KPD_LLRS_PER_BEAT*`KPD_CH_LLR_W-1:0] chan_hi,
    input  wire [                         `KPD_NMAX-1:0] frozen,
    output wire                                          buf_release,
    output wire                                          m_valid,
    input  wire                                          m_ready,
    output wire [                         `KPD_KMAX-1:0] m_bits,
    output wire [                         `KPD_PM_W-1:0] m_pm,
    output wire                                          m_last,
    output wire [                        `KPD_SEQ_W-1:0] m_seq,
    output wire [                          `KPD_K_W-1:0] m_k
);

  localparam LANES = 2 * `KPD_LLRS_PER_BEAT;
  localparam PATHS = `KPD_LIST;
  localparam PATH_W = `KPD_PATH_W;
  localparam LLR_W = `KPD_CH_LLR_W;
  localparam WORD_W = LANES * LLR_W;
  localparam LANE_LOG = $clog2(LANES);
  localparam PM_W = `KPD_PM_W;
  localparam PM_MAX = (1 << PM_W) - 1;
  localparam KMAX = `KPD_KMAX;
  localparam K_W = `KPD_K_W;
  localparam NLOG_W = `KPD_NLOG_W;
  localparam LEVELS = $clog2(`KPD_NMAX);
  localparam LEAF_W = LEVELS;
  localparam PS_W = `KPD_NMAX - 1;
  localparam MEM_STAGES = LEVELS - 1;
  localparam STAGE_W = NLOG_W;
  localparam CHUNK_W = LEVELS - 1 - LANE_LOG;
  localparam CANDS = 2 * PATHS;
  localparam ACT_W = PATH_W + 1;
  localparam [STAGE_W-1:0] LANE_STAGE = LANE_LOG[STAGE_W-1:0];
  localparam integer LAST_PATH = PATHS - 1;
  localparam [PATH_W-1:0] LAST_RANK = LAST_PATH[PATH_W-1:0];

  // states
  localparam ST_IDLE = 4'd0;
  localparam ST_ISSUE = 4'd1;
  localparam ST_BUBBLE = 4'd2;
  localparam ST_LEAF = 4'd3;
  localparam ST_RANK = 4'd4;
  localparam ST_SEL = 4'd5;
  localparam ST_FRANK = 4'd6;
  localparam ST_OUT = 4'd7;

  // control
  reg  [                        3:0] state_reg;
  reg  [                 NLOG_W-1:0] nlog_reg;
  reg  [                    K_W-1:0] k_reg;
  reg  [             `KPD_SEQ_W-1:0] seq_reg;
  reg  [                 LEAF_W-1:0] leaf_reg;
  reg  [                STAGE_W-1:0] op_stage_reg;
  reg                                op_g_reg;
  reg  [                CHUNK_W-1:0] op_chunk_reg;
  reg                                op_fwd_reg;
  reg  [                  ACT_W-1:0] active_reg;
  reg  [                    K_W-1:0] info_count_reg;
  reg  [                 PATH_W-1:0] out_rank_reg;

  // execute stage
  reg                                ex_valid_reg;
  reg                                ex_fwd_reg;
  reg                                ex_g_reg;
  reg  [                STAGE_W-1:0] ex_stage_reg;
  reg  [                CHUNK_W-1:0] ex_chunk_reg;
  reg                                ex_frozen_reg;
  reg  [           PATHS*WORD_W-1:0] opa_reg;
  reg  [           PATHS*WORD_W-1:0] opb_reg;
  reg  [            PATHS*LANES-1:0] opu_reg;
  reg  [           PATHS*WORD_W-1:0] res_reg;

  // path state
  reg  [             PATHS*PM_W-1:0] pm_reg;
  reg  [PATHS*MEM_STAGES*PATH_W-1:0] ptr_reg;
  reg  [             PATHS*PS_W-1:0] psum_reg;
  reg  [             PATHS*KMAX-1:0] bits_reg;
  reg  [             CANDS*PM_W-1:0] cand_pm_reg;
  reg  [                  PATHS-1:0] hard_reg;

  // output register
  reg                                m_valid_reg;
  reg  [                   KMAX-1:0] m_bits_reg;
  reg  [                   PM_W-1:0] m_pm_reg;
  reg                                m_last_reg;
  reg  [             `KPD_SEQ_W-1:0] m_seq_reg;
  reg  [                    K_W-1:0] m_k_reg;

  wire                               start;
  wire                               issue;
  wire                               fetch;
  wire [                STAGE_W-1:0] src_stage;
  wire                               src_chan;
  wire                               wide_op;
  wire [                STAGE_W-1:0] wide_shift;
  wire [                 NLOG_W-1:0] word_lo;
  wire [                 NLOG_W-1:0] word_hi;
  wire                               last_chunk;
  wire                               leaf_frozen;
  wire                               leaf_last;
  wire [                 LEAF_W-1:0] next_leaf;
  reg  [                STAGE_W-1:0] next_g_stage;
  wire [                  ACT_W-1:0] active_next;
  wire                               select_step;
  wire                               frozen_step;
  wire                               out_load;
  wire                               leaf_exec;

  wire [MEM_STAGES*PATHS*WORD_W-1:0] stage_lo;
  wire [MEM_STAGES*PATHS*WORD_W-1:0] stage_hi;
  wire [           PATHS*WORD_W-1:0] pe_llr;
  wire [            PATHS*CANDS-1:0] select;
  wire [             CANDS*PM_W-1:0] sort_metric;
  wire [                  CANDS-1:0] sort_valid;
  wire                               sort_load;

  assign start = start_valid & (state_reg == ST_IDLE);
  assign start_ready = (state_reg == ST_IDLE);
  assign issue = (state_reg == ST_ISSUE);
  assign fetch = issue & ~op_fwd_reg;

  // operation geometry
  assign src_stage = op_stage_reg + 1'b1;
  assign src_chan = (src_stage == nlog_reg);
  assign wide_op = (op_stage_reg >= LANE_STAGE);
  assign wide_shift = op_stage_reg - LANE_STAGE;
  assign word_lo = wide_op ? {{(NLOG_W - CHUNK_W) {1'b0}}, op_chunk_reg} : {NLOG_W{1'b0}};
  assign word_hi = wide_op ? word_lo + ({{(NLOG_W - 1) {1'b0}}, 1'b1} << wide_shift) : {NLOG_W{1'b0}};
  assign last_chunk = ~wide_op |
                      ({{(NLOG_W - CHUNK_W) {1'b0}}, op_chunk_reg} ==
                       ({{(NLOG_W - 1) {1'b0}}, 1'b1} << wide_shift) - 1'b1);
  assign chan_word_lo = word_lo;
  assign chan_word_hi = word_hi;

  // leaf bookkeeping
  assign leaf_frozen = frozen[leaf_reg];
  assign leaf_last = ({{LEAF_W{1'b0}}, 1'b1} << nlog_reg) == ({1'b0, leaf_reg} + 1'b1);
  assign next_leaf = leaf_reg + 1'b1;
  assign active_next = active_reg[ACT_W-1] ? active_reg : {active_reg[ACT_W-2:0], 1'b0};
  assign frozen_step = issue & (op_stage_reg == {STAGE_W{1'b0}}) & leaf_frozen;
  assign select_step = (state_reg == ST_SEL);
  assign leaf_exec = ex_valid_reg & (ex_stage_reg == {STAGE_W{1'b0}});

  // first stage of the next leaf's g: trailing zeros of the leaf number
  integer zero_index;
  always @* begin
    next_g_stage = {STAGE_W{1'b0}};
    for (zero_index = LEAF_W - 1; zero_index >= 0; zero_index = zero_index - 1) begin
      if (next_leaf[zero_index]) next_g_stage = zero_index[STAGE_W-1:0];
    end
  end

  // stage memories, stage t at index t - 1
  genvar stage;
  genvar path;
  genvar level;
  generate
    for (stage = 1; stage <= MEM_STAGES; stage = stage + 1) begin : g_stage
      localparam T_LANES = (stage >= LANE_LOG) ? LANES : (1 << stage);
      localparam T_WORDS = (stage > LANE_LOG) ? (1 << (stage - LANE_LOG)) : 1;
      localparam T_WORD_W = (stage > LANE_LOG + 1) ? (stage - LANE_LOG) : 1;
      localparam T_ROW_W = T_LANES * LLR_W;

      wire [PATHS*T_ROW_W-1:0] wr_data;
      wire [PATHS*PATH_W-1:0] rd_row;
      wire [PATHS*T_ROW_W-1:0] rd_lo;
      wire [PATHS*T_ROW_W-1:0] rd_hi;
      wire [T_WORD_W-1:0] wr_word;
      wire [T_WORD_W-1:0] rd_word_lo;
      wire [T_WORD_W-1:0] rd_word_hi;

      if (T_WORDS > 1) begin : g_banked
        assign wr_word = ex_chunk_reg[T_WORD_W-1:0];
        assign rd_word_lo = word_lo[T_WORD_W-1:0];
        assign rd_word_hi = word_hi[T_WORD_W-1:0];
      end else begin : g_single
        assign wr_word = 1'b0;
        assign rd_word_lo = 1'b0;
        assign rd_word_hi = 1'b0;
      end

      for (path = 0; path < PATHS; path = path + 1) begin : g_path
        assign wr_data[path*T_ROW_W+:T_ROW_W] = pe_llr[path*WORD_W+:T_ROW_W];
        assign rd_row[path*PATH_W+:PATH_W] = ptr_reg[(path*MEM_STAGES+stage-1)*PATH_W+:PATH_W];
        if (T_ROW_W < WORD_W) begin : g_narrow
          assign stage_lo[((stage-1)*PATHS+path)*WORD_W+:WORD_W] = {
            {(WORD_W - T_ROW_W) {1'b0}}, rd_lo[path*T_ROW_W+:T_ROW_W]
          };
          assign stage_hi[((stage-1)*PATHS+path)*WORD_W+:WORD_W] = {
            {(WORD_W - T_ROW_W) {1'b0}}, rd_hi[path*T_ROW_W+:T_ROW_W]
          };
        end else begin : g_full
          assign stage_lo[((stage-1)*PATHS+path)*WORD_W+:WORD_W] = rd_lo[path*T_ROW_W+:T_ROW_W];
          assign stage_hi[((stage-1)*PATHS+path)*WORD_W+:WORD_W] = rd_hi[path*T_ROW_W+:T_ROW_W];
        end
      end

      kpd_scl_mem #(
          .LANES (T_LANES),
          .WORDS (T_WORDS),
          .WORD_W(T_WORD_W)
      ) u_mem (
          .clk       (clk),
          .wr_en     (ex_valid_reg & (ex_stage_reg == stage)),
          .wr_word   (wr_word),
          .wr_data   (wr_data),
          .rd_row    (rd_row),
          .rd_word_lo(rd_word_lo),
          .rd_word_hi(rd_word_hi),
          .rd_lo     (rd_lo),
          .rd_hi     (rd_hi)
      );
    end
  endgenerate

  // upper half of a narrow source word
  function [WORD_W-1:0] upper_half;
    input [WORD_W-1:0] word;
    input [STAGE_W-1:0] source;
    begin
      case (source)
        4'd1: upper_half = word >> LLR_W;
        4'd2: upper_half = word >> (2 * LLR_W);
        4'd3: upper_half = word >> (4 * LLR_W);
        4'd4: upper_half = word >> (8 * LLR_W);
        default: upper_half = word >> (16 * LLR_W);
      endcase
    end
  endfunction

  // fetch and execute, one PE row per path
  generate
    for (path = 0; path < PATHS; path = path + 1) begin : g_pe
      localparam [PATH_W-1:0] PATH_ID = path;
      wire    [      WORD_W-1:0] src_lo;
      wire    [      WORD_W-1:0] src_hi;
      wire    [      WORD_W-1:0] fetch_b;
      reg     [       LANES-1:0] fetch_u;
      wire    [LEVELS*LANES-1:0] level_u;
      integer                    psum_level;
      wire    [      WORD_W-1:0] pe_a;
      wire    [      WORD_W-1:0] pe_b;

      assign src_lo = src_chan ? chan_lo :
                      stage_lo[{op_stage_reg[STAGE_W-2:0], PATH_ID}*WORD_W+:WORD_W];
      assign src_hi = src_chan ? chan_hi :
                      stage_hi[{op_stage_reg[STAGE_W-2:0], PATH_ID}*WORD_W+:WORD_W];
      assign fetch_b = wide_op ? src_hi : upper_half(src_lo, src_stage);

      // partial sums of the left sibling, lanes of this chunk
      for (level = 0; level < LEVELS; level = level + 1) begin : g_level
        localparam BASE = path * PS_W + (1 << level) - 1;
        localparam SIZE = (level > LANE_LOG) ? LANES : (1 << level);
        localparam CHUNKS = (level > LANE_LOG) ? (1 << (level - LANE_LOG)) : 1;
        reg     [SIZE-1:0] chunk_u;
        integer            chunk;

        always @* begin
          chunk_u = psum_reg[BASE+:SIZE];
          for (chunk = 1; chunk < CHUNKS; chunk = chunk + 1) begin
            if (op_chunk_reg == chunk[CHUNK_W-1:0]) chunk_u = psum_reg[BASE+chunk*LANES+:SIZE];
          end
        end

        if (SIZE < LANES) begin : g_narrow
          assign level_u[level*LANES+:LANES] = {{(LANES - SIZE) {1'b0}}, chunk_u};
        end else begin : g_full
          assign level_u[level*LANES+:LANES] = chunk_u;
        end
      end

      always @* begin
        fetch_u = {LANES{1'b0}};
        for (psum_level = 0; psum_level < LEVELS; psum_level = psum_level + 1) begin
          if (op_stage_reg == psum_level[STAGE_W-1:0]) begin
            fetch_u = level_u[psum_level*LANES+:LANES];
          end
        end
      end

      always @(posedge clk) begin
        if (fetch) begin
          opa_reg[path*WORD_W+:WORD_W] <= src_lo;
          opb_reg[path*WORD_W+:WORD_W] <= fetch_b;
          opu_reg[path*LANES+:LANES]   <= fetch_u;
        end
      end

      assign pe_a = ex_fwd_reg ? res_reg[path*WORD_W+:WORD_W] : opa_reg[path*WORD_W+:WORD_W];
      assign pe_b = ex_fwd_reg ? upper_half(
          res_reg[path*WORD_W+:WORD_W], ex_stage_reg + 1'b1
      ) : opb_reg[path*WORD_W+:WORD_W];

      kpd_scl_pe #(
          .LANES(LANES)
      ) u_pe (
          .g_mode(ex_g_reg),
          .s_a   (pe_a),
          .s_b   (pe_b),
          .s_u   (opu_reg[path*LANES+:LANES]),
          .m_llr (pe_llr[path*WORD_W+:WORD_W])
      );

      always @(posedge clk) begin
        if (ex_valid_reg) begin
          res_reg[path*WORD_W+:WORD_W] <= pe_llr[path*WORD_W+:WORD_W];
        end
      end
    end
  endgenerate

  // candidate ranking, shared with the final sort
  generate
    for (path = 0; path < PATHS; path = path + 1) begin : g_sort_in
      assign sort_metric[2*path*PM_W+:PM_W] = (state_reg == ST_FRANK) ?
          pm_reg[path*PM_W+:PM_W] : cand_pm_reg[2*path*PM_W+:PM_W];
      assign sort_metric[(2*path+1)*PM_W+:PM_W] = cand_pm_reg[(2*path+1)*PM_W+:PM_W];
      assign sort_valid[2*path] = (state_reg == ST_FRANK) | (path < active_reg);
      assign sort_valid[2*path+1] = (state_reg != ST_FRANK) & (path < active_reg);
    end
  endgenerate

  assign sort_load = (state_reg == ST_RANK) | (state_reg == ST_FRANK);

  kpd_scl_sort u_sort (
      .clk     (clk),
      .rst_n   (rst_n),
      .load    (sort_load),
      .s_metric(sort_metric),
      .s_valid (sort_valid),
      .m_select(select)
  );

  // survivors: parent, decision and metric per rank
  generate
    for (path = 0; path < PATHS; path = path + 1) begin : g_child
      wire    [            CANDS-1:0] pick;
      reg                             bit_value;
      reg     [             PM_W-1:0] metric;
      reg     [MEM_STAGES*PATH_W-1:0] ptr_copy;
      reg     [             PS_W-1:0] psum_copy;
      reg     [             KMAX-1:0] bits_copy;
      wire    [             PS_W-1:0] psum_in;
      wire    [             PS_W-1:0] psum_out;
      wire    [            LLR_W-1:0] leaf_llr;
      wire    [            LLR_W-1:0] leaf_mag;
      wire    [               PM_W:0] flip_sum;
      wire    [               PM_W:0] frozen_sum;
      integer                         parent_index;
      integer                         bit_index;
      integer                         stage_index;
      localparam [PATH_W-1:0] PATH_ID = path;

      assign pick = select[path*CANDS+:CANDS];

      always @* begin
        bit_value = 1'b0;
        metric = {PM_W{1'b0}};
        ptr_copy = {(MEM_STAGES * PATH_W) {1'b0}};
        psum_copy = {PS_W{1'b0}};
        bits_copy = {KMAX{1'b0}};
        for (parent_index = 0; parent_index < PATHS; parent_index = parent_index + 1) begin
          if (pick[2*parent_index] | pick[2*parent_index+1]) begin
            bit_value = bit_value | (hard_reg[parent_index] ^ pick[2*parent_index+1]);
            ptr_copy  = ptr_copy | ptr_reg[parent_index*MEM_STAGES*PATH_W+:MEM_STAGES*PATH_W];
            psum_copy = psum_copy | psum_reg[parent_index*PS_W+:PS_W];
            bits_copy = bits_copy | bits_reg[parent_index*KMAX+:KMAX];
          end
        end
        for (parent_index = 0; parent_index < CANDS; parent_index = parent_index + 1) begin
          if (pick[parent_index]) metric = metric | cand_pm_reg[parent_index*PM_W+:PM_W];
        end
        for (bit_index = 0; bit_index < KMAX; bit_index = bit_index + 1) begin
          if ((info_count_reg == bit_index[K_W-1:0]) && (info_count_reg < k_reg)) begin
            bits_copy[bit_index] = bit_value;
          end
        end
      end

      // partial sums: survivor copy with its decision, or own sums with a frozen zero
      assign psum_in = select_step ? psum_copy : psum_reg[path*PS_W+:PS_W];

      kpd_scl_ps #(
          .LEVELS(LEVELS)
      ) u_ps (
          .s_psum(psum_in),
          .s_bit (select_step & bit_value),
          .s_leaf(leaf_reg),
          .m_psum(psum_out)
      );

      assign leaf_llr   = pe_llr[path*WORD_W+:LLR_W];
      assign leaf_mag   = leaf_llr[LLR_W-1] ? -leaf_llr : leaf_llr;
      assign flip_sum   = {1'b0, pm_reg[path*PM_W+:PM_W]} + {{(PM_W + 1 - LLR_W) {1'b0}}, leaf_mag};
      assign frozen_sum = leaf_llr[LLR_W-1] ? flip_sum : {1'b0, pm_reg[path*PM_W+:PM_W]};

      always @(posedge clk) begin
        // candidates 2l and 2l + 1
        if (leaf_exec) begin
          cand_pm_reg[2*path*PM_W+:PM_W] <= pm_reg[path*PM_W+:PM_W];
          cand_pm_reg[(2*path+1)*PM_W+:PM_W] <= flip_sum[PM_W] ? PM_MAX[PM_W-1:0] : flip_sum[PM_W-1:0];
          hard_reg[path] <= leaf_llr[LLR_W-1];
        end

        // path metric
        if (start) begin
          pm_reg[path*PM_W+:PM_W] <= {PM_W{1'b0}};
        end else if (leaf_exec & ex_frozen_reg) begin
          pm_reg[path*PM_W+:PM_W] <= frozen_sum[PM_W] ? PM_MAX[PM_W-1:0] : frozen_sum[PM_W-1:0];
        end else if (select_step & (|pick)) begin
          pm_reg[path*PM_W+:PM_W] <= metric;
        end

        // pointers
        if (start) begin
          ptr_reg[path*MEM_STAGES*PATH_W+:MEM_STAGES*PATH_W] <= {MEM_STAGES{PATH_ID}};
        end else if (select_step & (|pick)) begin
          ptr_reg[path*MEM_STAGES*PATH_W+:MEM_STAGES*PATH_W] <= ptr_copy;
        end else if (ex_valid_reg) begin
          for (stage_index = 1; stage_index <= MEM_STAGES; stage_index = stage_index + 1) begin
            if (ex_stage_reg == stage_index[STAGE_W-1:0]) begin
              ptr_reg[(path*MEM_STAGES+stage_index-1)*PATH_W+:PATH_W] <= PATH_ID;
            end
          end
        end

        // partial sums
        if (frozen_step | (select_step & (|pick))) begin
          psum_reg[path*PS_W+:PS_W] <= psum_out;
        end

        // decisions
        if (start) begin
          bits_reg[path*KMAX+:KMAX] <= {KMAX{1'b0}};
        end else if (select_step & (|pick)) begin
          bits_reg[path*KMAX+:KMAX] <= bits_copy;
        end
      end
    end
  endgenerate

  // sequencer
  always @(posedge clk) begin
    if (!rst_n) begin
      state_reg <= ST_IDLE;
      ex_valid_reg <= 1'b0;
      op_fwd_reg <= 1'b0;
      out_rank_reg <= {PATH_W{1'b0}};
    end else begin
      ex_valid_reg <= issue;

      case (state_reg)
        ST_IDLE: begin
          if (start_valid) begin
            op_stage_reg <= start_nlog - 1'b1;
            op_g_reg <= 1'b0;
            op_chunk_reg <= {CHUNK_W{1'b0}};
            op_fwd_reg <= 1'b0;
            state_reg <= ST_ISSUE;
          end
        end

        ST_ISSUE: begin
          if (!last_chunk) begin
            op_chunk_reg <= op_chunk_reg + 1'b1;
          end else if (op_stage_reg != {STAGE_W{1'b0}}) begin
            op_stage_reg <= op_stage_reg - 1'b1;
            op_g_reg <= 1'b0;
            op_chunk_reg <= {CHUNK_W{1'b0}};
            op_fwd_reg <= (op_stage_reg <= LANE_STAGE);
            if (op_stage_reg > LANE_STAGE) state_reg <= ST_BUBBLE;
          end else if (leaf_frozen & ~leaf_last) begin
            op_stage_reg <= next_g_stage;
            op_g_reg <= 1'b1;
            op_chunk_reg <= {CHUNK_W{1'b0}};
            op_fwd_reg <= 1'b0;
          end else begin
            state_reg <= ST_LEAF;
          end
        end

        ST_BUBBLE: state_reg <= ST_ISSUE;

        ST_LEAF: state_reg <= leaf_frozen ? ST_FRANK : ST_RANK;

        ST_RANK: state_reg <= ST_SEL;

        ST_SEL: begin
          if (leaf_last) begin
            state_reg <= ST_FRANK;
          end else begin
            op_stage_reg <= next_g_stage;
            op_g_reg <= 1'b1;
            op_chunk_reg <= {CHUNK_W{1'b0}};
            op_fwd_reg <= 1'b0;
            state_reg <= ST_ISSUE;
          end
        end

        ST_FRANK: begin
          out_rank_reg <= {PATH_W{1'b0}};
          state_reg <= ST_OUT;
        end

        ST_OUT: begin
          if (out_load) begin
            out_rank_reg <= out_rank_reg + 1'b1;
            if (out_rank_reg == LAST_RANK) state_reg <= ST_IDLE;
          end
        end

        default: state_reg <= ST_IDLE;
      endcase
    end
  end

  // decode parameters and leaf counters
  always @(posedge clk) begin
    if (start) begin
      nlog_reg <= start_nlog;
      k_reg <= start_k;
      seq_reg <= start_seq;
      leaf_reg <= {LEAF_W{1'b0}};
      active_reg <= {{(ACT_W - 1) {1'b0}}, 1'b1};
      info_count_reg <= {K_W{1'b0}};
    end else begin
      if (frozen_step & ~leaf_last) leaf_reg <= next_leaf;
      if (select_step) begin
        if (~leaf_last) leaf_reg <= next_leaf;
        active_reg <= active_next;
        info_count_reg <= info_count_reg + 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    if (issue) begin
      ex_fwd_reg <= op_fwd_reg;
      ex_g_reg <= op_g_reg;
      ex_stage_reg <= op_stage_reg;
      ex_chunk_reg <= op_chunk_reg;
      ex_frozen_reg <= (op_stage_reg == {STAGE_W{1'b0}}) & leaf_frozen;
    end
  end

  // output beats, best path first
  assign out_load = (state_reg == ST_OUT) & (~m_valid_reg | m_ready);

  always @(posedge clk) begin
    if (!rst_n) begin
      m_valid_reg <= 1'b0;
    end else if (out_load) begin
      m_valid_reg <= 1'b1;
    end else if (m_ready) begin
      m_valid_reg <= 1'b0;
    end
  end

  integer out_path;
  integer out_rank;
  reg [CANDS-1:0] out_pick;
  reg [KMAX-1:0] out_bits;
  reg [PM_W-1:0] out_pm;
  always @* begin
    out_pick = {CANDS{1'b0}};
    for (out_rank = 0; out_rank < PATHS; out_rank = out_rank + 1) begin
      if (out_rank_reg == out_rank[PATH_W-1:0]) out_pick = select[out_rank*CANDS+:CANDS];
    end
    out_bits = {KMAX{1'b0}};
    out_pm   = {PM_W{1'b0}};
    for (out_path = 0; out_path < PATHS; out_path = out_path + 1) begin
      if (out_pick[2*out_path]) begin
        out_bits = out_bits | bits_reg[out_path*KMAX+:KMAX];
        out_pm   = out_pm | pm_reg[out_path*PM_W+:PM_W];
      end
    end
  end

  always @(posedge clk) begin
    if (out_load) begin
      m_bits_reg <= out_bits;
      m_pm_reg <= out_pm;
      m_last_reg <= (out_rank_reg == LAST_RANK);
      m_seq_reg <= seq_reg;
      m_k_reg <= k_reg;
    end
  end

  assign buf_release = (state_reg == ST_FRANK);
  assign m_valid = m_valid_reg;
  assign m_bits = m_bits_reg;
  assign m_pm = m_pm_reg;
  assign m_last = m_last_reg;
  assign m_seq = m_seq_reg;
  assign m_k = m_k_reg;

endmodule
