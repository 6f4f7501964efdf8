// Fast-SSCL list-8 polar decoder
//
// All eight paths walk the node tree in lockstep on 32 lanes a path. The
// f and g operations down to the next node are fetched from the stage
// memories into operand registers, then executed and written to the path's
// own row, and an f that needs only the word just produced skips the fetch.
// A rate-0 node is settled on the fly by the penalty adders. Every other
// node is decided from its LLRs in the result register by a series of
// splits, each ranking sixteen candidates and copying pointers and path
// state from each survivor's parent, and a final ranking sends the paths
// best first.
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
  localparam LLR_MAX = (1 << (LLR_W - 1)) - 1;
  localparam MAG_W = LLR_W - 1;
  localparam WORD_W = LANES * LLR_W;
  localparam LANE_LOG = $clog2(LANES);
  localparam PM_W = `KPD_PM_W;
  localparam PM_MAX = (1 << PM_W) - 1;
  localparam KMAX = `KPD_KMAX;
  localparam K_W = `KPD_K_W;
  localparam NLOG_W = `KPD_NLOG_W;
  localparam LEVELS = $clog2(`KPD_NMAX);
  localparam POS_W = LEVELS + 1;
  localparam PS_W = `KPD_NMAX - 1;
  localparam MEM_STAGES = LEVELS - 1;
  localparam STAGE_W = NLOG_W;
  localparam CHUNK_W = LEVELS - 1 - LANE_LOG;
  localparam CANDS = 2 * PATHS;
  localparam ACT_W = PATH_W + 1;
  localparam [STAGE_W-1:0] LANE_STAGE = LANE_LOG[STAGE_W-1:0];
  localparam integer LAST_PATH = PATHS - 1;
  localparam [PATH_W-1:0] LAST_RANK = LAST_PATH[PATH_W-1:0];

  // reliability order: p_0 .. p_8 a slot
  localparam ORDER = 9;
  localparam INDEX_W = LANE_LOG;
  localparam COST_W = MAG_W + 1;
  localparam SPLIT_W = 4;

  // node kinds, shared with kpd_scl_node
  localparam [2:0] KIND_NONE = 3'd0;
  localparam [2:0] KIND_RATE0 = 3'd1;
  localparam [2:0] KIND_RATE1 = 3'd2;
  localparam [2:0] KIND_REP = 3'd3;
  localparam [2:0] KIND_SPC = 3'd4;
  localparam [2:0] KIND_LEAF = 3'd5;

  // states
  localparam ST_IDLE = 4'd0;
  localparam ST_START = 4'd1;
  localparam ST_ISSUE = 4'd2;
  localparam ST_BUBBLE = 4'd3;
  localparam ST_NODE_EX = 4'd4;
  localparam ST_SEARCH = 4'd5;
  localparam ST_PREP = 4'd6;
  localparam ST_PREP2 = 4'd7;
  localparam ST_RANK = 4'd8;
  localparam ST_SEL = 4'd9;
  localparam ST_DRAIN = 4'd10;
  localparam ST_FRANK = 4'd11;
  localparam ST_OUT = 4'd12;

  // control
  reg  [                        3:0] state_reg;
  reg  [                 NLOG_W-1:0] nlog_reg;
  reg  [                    K_W-1:0] k_reg;
  reg  [             `KPD_SEQ_W-1:0] seq_reg;
  reg  [                  POS_W-1:0] pos_reg;
  reg  [                STAGE_W-1:0] op_stage_reg;
  reg                                op_g_reg;
  reg  [                CHUNK_W-1:0] op_chunk_reg;
  reg                                op_fwd_reg;
  reg                                op_pass_reg;
  reg  [                  ACT_W-1:0] active_reg;
  reg  [                    K_W-1:0] info_count_reg;
  reg  [                 PATH_W-1:0] out_rank_reg;
  reg  [                        2:0] node_kind_reg;
  reg  [                SPLIT_W-1:0] split_reg;
  reg                                search_on_reg;
  reg  [                        3:0] search_index_reg;

  // execute stage
  reg                                ex_valid_reg;
  reg                                ex_fwd_reg;
  reg                                ex_g_reg;
  reg                                ex_pass_reg;
  reg                                ex_rate0_reg;
  reg  [                STAGE_W-1:0] ex_stage_reg;
  reg  [                STAGE_W-1:0] ex_level_reg;
  reg  [                CHUNK_W-1:0] ex_chunk_reg;
  reg  [           PATHS*WORD_W-1:0] opa_reg;
  reg  [           PATHS*WORD_W-1:0] opb_reg;
  reg  [            PATHS*LANES-1:0] opu_reg;
  reg  [           PATHS*WORD_W-1:0] res_reg;
  reg  [                STAGE_W-1:0] res_level_reg;
  reg                                res_rate0_reg;
  reg                                sum_rate0_reg;

  // path state
  reg  [             PATHS*PM_W-1:0] pm_reg;
  reg  [PATHS*MEM_STAGES*PATH_W-1:0] ptr_reg;
  reg  [             PATHS*PS_W-1:0] psum_reg;
  reg  [             PATHS*KMAX-1:0] bits_reg;
  reg  [            PATHS*LANES-1:0] x_reg;
  reg  [            PATHS*LANES-1:0] xflip_reg;
  reg  [                  PATHS-1:0] parity_reg;
  reg  [           PATHS*PATH_W-1:0] src_reg;
  reg  [             CANDS*PM_W-1:0] cand_pm_reg;
  reg  [           CANDS*COST_W-1:0] cost_reg;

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
  wire [                STAGE_W-1:0] look_level;
  wire [                        2:0] look_kind;
  wire [                        2:0] root_kind;
  wire                               rate0_done;
  wire [                  POS_W-1:0] next_pos;
  wire                               next_done;
  reg  [                STAGE_W-1:0] next_g_stage;
  wire [                  ACT_W-1:0] active_next;
  wire                               search_step;
  wire                               prep_step;
  wire                               prep2_step;
  wire                               rank_step;
  wire                               select_step;
  wire                               last_split;
  reg  [                SPLIT_W-1:0] split_limit;
  wire                               is_rate1;
  wire                               is_rep;
  wire                               is_spc;
  wire [                  LANES-1:0] node_mask;
  wire [                  LANES-1:0] sum_mask;
  wire [                    K_W-1:0] node_info;
  wire [                        4:0] slice_shift;
  wire                               out_load;

  wire [MEM_STAGES*PATHS*WORD_W-1:0] stage_lo;
  wire [MEM_STAGES*PATHS*WORD_W-1:0] stage_hi;
  wire [           PATHS*WORD_W-1:0] pe_llr;
  wire [            PATHS*CANDS-1:0] select;
  wire [             CANDS*PM_W-1:0] sort_metric;
  wire [                  CANDS-1:0] sort_valid;
  wire                               sort_load;

  // per-slot statistics
  wire [            PATHS*LANES-1:0] slot_hard;
  wire [    PATHS*ORDER*INDEX_W-1:0] slot_index;
  wire [      PATHS*ORDER*MAG_W-1:0] slot_mag;
  wire [             PATHS*PM_W-1:0] slot_neg;
  wire [             PATHS*PM_W-1:0] slot_pos;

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

  // node tree walk
  assign look_level = op_stage_reg + {{(STAGE_W - 1) {1'b0}}, op_pass_reg};

  kpd_scl_node u_node (
      .clk       (clk),
      .frozen    (frozen),
      .root_level(nlog_reg),
      .look_level(look_level),
      .look_pos  (pos_reg[LEVELS-1:0]),
      .root_kind (root_kind),
      .look_kind (look_kind)
  );

  assign rate0_done = issue & last_chunk & (look_kind == KIND_RATE0);
  assign next_pos = pos_reg + ({{(POS_W - 1) {1'b0}}, 1'b1} << look_level);
  assign next_done = (next_pos == ({{(POS_W - 1) {1'b0}}, 1'b1} << nlog_reg));
  assign active_next = active_reg[ACT_W-1] ? active_reg : {active_reg[ACT_W-2:0], 1'b0};

  // the next node's g starts at the trailing zeros of its position
  integer zero_index;
  always @* begin
    next_g_stage = {STAGE_W{1'b0}};
    for (zero_index = LEVELS - 1; zero_index >= 0; zero_index = zero_index - 1) begin
      if (next_pos[zero_index]) next_g_stage = zero_index[STAGE_W-1:0];
    end
  end

  // node decision steps
  assign search_step = (state_reg == ST_SEARCH);
  assign prep_step = (state_reg == ST_PREP);
  assign prep2_step = (state_reg == ST_PREP2);
  assign rank_step = (state_reg == ST_RANK);
  assign select_step = (state_reg == ST_SEL);
  assign is_rate1 = (node_kind_reg == KIND_RATE1) | (node_kind_reg == KIND_LEAF);
  assign is_rep = (node_kind_reg == KIND_REP);
  assign is_spc = (node_kind_reg == KIND_SPC);

  // last split: min(7, s) - 1 for rate-1, min(8, s - 1) for SPC
  always @* begin
    case (look_level)
      4'd0: split_limit = 4'd0;
      4'd1: split_limit = 4'd1;
      4'd2: split_limit = 4'd3;
      4'd3: split_limit = is_spc ? 4'd7 : 4'd6;
      default: split_limit = is_spc ? 4'd8 : 4'd6;
    endcase
  end

  assign last_split = is_rep | (split_reg == split_limit);

  // lanes of a block of 2^level LLRs
  function [LANES-1:0] level_lanes;
    input [STAGE_W-1:0] level;
    begin
      case (level)
        4'd0: level_lanes = 32'h0000_0001;
        4'd1: level_lanes = 32'h0000_0003;
        4'd2: level_lanes = 32'h0000_000F;
        4'd3: level_lanes = 32'h0000_00FF;
        4'd4: level_lanes = 32'h0000_FFFF;
        default: level_lanes = 32'hFFFF_FFFF;
      endcase
    end
  endfunction

  assign node_mask = level_lanes(look_level);
  assign sum_mask = level_lanes(res_level_reg);

  // information bits of the node: the top s, s - 1 or 1 bits of u
  assign node_info = is_rate1 ? ({{(K_W - 1) {1'b0}}, 1'b1} << look_level) :
                     is_spc ? ({{(K_W - 1) {1'b0}}, 1'b1} << look_level) - 1'b1 :
                     {{(K_W - 1) {1'b0}}, 1'b1};
  assign slice_shift = is_rate1 ? 5'd0 : is_spc ? 5'd1 : ~(5'b11111 << look_level);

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
      // a root node passes its channel word through f(a, 127) = a
      assign pe_b = ex_fwd_reg ? upper_half(
          res_reg[path*WORD_W+:WORD_W], ex_stage_reg + 1'b1
      ) : ex_pass_reg ? {LANES{LLR_MAX[LLR_W-1:0]}} : opb_reg[path*WORD_W+:WORD_W];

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

  // node statistics per slot
  generate
    for (path = 0; path < PATHS; path = path + 1) begin : g_slot
      kpd_scl_slot #(
          .LANES(LANES),
          .ORDER(ORDER)
      ) u_slot (
          .clk          (clk),
          .s_llr        (res_reg[path*WORD_W+:WORD_W]),
          .s_node_mask  (node_mask),
          .s_sum_mask   (sum_mask),
          .search_en    (search_on_reg),
          .search_first (search_step),
          .search_index (search_index_reg),
          .m_hard       (slot_hard[path*LANES+:LANES]),
          .m_order_index(slot_index[path*ORDER*INDEX_W+:ORDER*INDEX_W]),
          .m_order_mag  (slot_mag[path*ORDER*MAG_W+:ORDER*MAG_W]),
          .m_neg_sum    (slot_neg[path*PM_W+:PM_W]),
          .m_pos_sum    (slot_pos[path*PM_W+:PM_W])
      );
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

  assign sort_load = rank_step | (state_reg == ST_FRANK);

  kpd_scl_sort u_sort (
      .clk     (clk),
      .rst_n   (rst_n),
      .load    (sort_load),
      .s_metric(sort_metric),
      .s_valid (sort_valid),
      .m_select(select)
  );

  // saturating metric sum
  function [PM_W-1:0] add_metric;
    input [PM_W-1:0] metric;
    input [PM_W-1:0] increment;
    reg [PM_W:0] sum;
    begin
      sum = {1'b0, metric} + {1'b0, increment};
      add_metric = sum[PM_W] ? PM_MAX[PM_W-1:0] : sum[PM_W-1:0];
    end
  endfunction

  function [LANES-1:0] lane_bit;
    input [INDEX_W-1:0] index;
    begin
      lane_bit = {{(LANES - 1) {1'b0}}, 1'b1} << index;
    end
  endfunction

  // u = x G_32, which is x G_s in the low s lanes when x is zero above them
  function [LANES-1:0] polar_transform;
    input [LANES-1:0] x;
    integer step;
    integer lane;
    begin
      polar_transform = x;
      for (step = 1; step < LANES; step = step * 2) begin
        for (lane = 0; lane < LANES; lane = lane + 1) begin
          if ((lane & step) == 0) begin
            polar_transform[lane] = polar_transform[lane] ^ polar_transform[lane+step];
          end
        end
      end
    end
  endfunction

  // order entries of every slot at the current split and the next
  wire [ PATHS*LANES-1:0] slot_flip;
  wire [PATHS*COST_W-1:0] slot_cost_even;
  wire [PATHS*COST_W-1:0] slot_cost_odd;
  wire [     SPLIT_W-1:0] next_split;

  assign next_split = split_reg + 1'b1;

  generate
    for (path = 0; path < PATHS; path = path + 1) begin : g_order
      reg [INDEX_W-1:0] index_now;
      reg [MAG_W-1:0] mag_next;
      wire [INDEX_W-1:0] index_first;
      wire [MAG_W-1:0] mag_first;
      integer entry;

      assign index_first = slot_index[path*ORDER*INDEX_W+:INDEX_W];
      assign mag_first   = slot_mag[path*ORDER*MAG_W+:MAG_W];

      always @* begin
        index_now = {INDEX_W{1'b0}};
        mag_next  = {MAG_W{1'b0}};
        for (entry = 0; entry < ORDER; entry = entry + 1) begin
          if (split_reg == entry[SPLIT_W-1:0]) begin
            index_now = slot_index[(path*ORDER+entry)*INDEX_W+:INDEX_W];
          end
          if (next_split == entry[SPLIT_W-1:0]) begin
            mag_next = slot_mag[(path*ORDER+entry)*MAG_W+:MAG_W];
          end
        end
      end

      // flip pattern of this split, and the next split's cost for parity 0 and 1
      assign slot_flip[path*LANES+:LANES] = is_rep ? node_mask : lane_bit(
          index_now
      ) | (is_spc ? lane_bit(
          index_first
      ) : {LANES{1'b0}});
      assign slot_cost_even[path*COST_W+:COST_W] = {1'b0, mag_next} +
          (is_spc ? {1'b0, mag_first} : {COST_W{1'b0}});
      assign slot_cost_odd[path*COST_W+:COST_W] = {1'b0, mag_next} - {1'b0, mag_first};
    end
  endgenerate

  // per path: node preparation, split candidates and survivors
  generate
    for (path = 0; path < PATHS; path = path + 1) begin : g_child
      wire    [            CANDS-1:0] pick;
      reg     [             PM_W-1:0] metric;
      reg     [           COST_W-1:0] cost;
      reg     [MEM_STAGES*PATH_W-1:0] ptr_copy;
      reg     [             PS_W-1:0] psum_copy;
      reg     [             KMAX-1:0] bits_copy;
      reg     [            LANES-1:0] x_copy;
      reg                             parity_copy;
      reg     [           PATH_W-1:0] src_copy;
      reg     [            LANES-1:0] flip_own;
      reg     [           COST_W-1:0] even_own;
      reg     [           COST_W-1:0] odd_own;
      wire    [             PS_W-1:0] psum_in;
      wire    [            LANES-1:0] x_in;
      wire    [             PS_W-1:0] psum_out;
      wire    [            LANES-1:0] slice;
      wire    [             KMAX-1:0] slice_wide;
      wire    [             PM_W-1:0] pm;
      wire    [            LANES-1:0] x_own;
      wire    [           PATH_W-1:0] src_own;
      wire    [          INDEX_W-1:0] first_index;
      wire    [            MAG_W-1:0] first_mag;
      wire    [            MAG_W-1:0] second_mag;
      wire                            parity;
      wire    [             PM_W-1:0] neg_sum;
      wire    [             PM_W-1:0] pos_sum;
      wire                            prefer_one;
      wire    [           COST_W-1:0] spc_cost;
      integer                         parent_index;
      integer                         stage_index;
      integer                         slot;
      localparam [PATH_W-1:0] PATH_ID = path;

      assign pick = select[path*CANDS+:CANDS];
      assign pm = pm_reg[path*PM_W+:PM_W];
      assign x_own = x_reg[path*LANES+:LANES];
      assign src_own = src_reg[path*PATH_W+:PATH_W];
      assign first_index = slot_index[path*ORDER*INDEX_W+:INDEX_W];
      assign first_mag = slot_mag[path*ORDER*MAG_W+:MAG_W];
      assign second_mag = slot_mag[(path*ORDER+1)*MAG_W+:MAG_W];
      assign parity = ^x_own;
      assign neg_sum = slot_neg[path*PM_W+:PM_W];
      assign pos_sum = slot_pos[path*PM_W+:PM_W];
      assign prefer_one = (pos_sum < neg_sum);
      assign spc_cost = parity_reg[path] ? ({1'b0, second_mag} - {1'b0, first_mag}) :
                                           ({1'b0, second_mag} + {1'b0, first_mag});

      // flip pattern and costs of the slot this path's node LLRs came from
      always @* begin
        flip_own = {LANES{1'b0}};
        even_own = {COST_W{1'b0}};
        odd_own  = {COST_W{1'b0}};
        for (slot = 0; slot < PATHS; slot = slot + 1) begin
          if (src_own == slot[PATH_W-1:0]) begin
            flip_own = slot_flip[slot*LANES+:LANES];
            even_own = slot_cost_even[slot*COST_W+:COST_W];
            odd_own  = slot_cost_odd[slot*COST_W+:COST_W];
          end
        end
      end

      // survivor of rank path: its parent's state and candidate
      always @* begin
        metric = {PM_W{1'b0}};
        cost = {COST_W{1'b0}};
        ptr_copy = {(MEM_STAGES * PATH_W) {1'b0}};
        psum_copy = {PS_W{1'b0}};
        bits_copy = {KMAX{1'b0}};
        x_copy = {LANES{1'b0}};
        parity_copy = 1'b0;
        src_copy = {PATH_W{1'b0}};
        for (parent_index = 0; parent_index < PATHS; parent_index = parent_index + 1) begin
          if (pick[2*parent_index] | pick[2*parent_index+1]) begin
            ptr_copy  = ptr_copy | ptr_reg[parent_index*MEM_STAGES*PATH_W+:MEM_STAGES*PATH_W];
            psum_copy = psum_copy | psum_reg[parent_index*PS_W+:PS_W];
            bits_copy = bits_copy | bits_reg[parent_index*KMAX+:KMAX];
            src_copy  = src_copy | src_reg[parent_index*PATH_W+:PATH_W];
          end
          if (pick[2*parent_index]) begin
            x_copy = x_copy | x_reg[parent_index*LANES+:LANES];
            parity_copy = parity_copy | parity_reg[parent_index];
          end
          if (pick[2*parent_index+1]) begin
            x_copy = x_copy | xflip_reg[parent_index*LANES+:LANES];
            parity_copy = parity_copy | (parity_reg[parent_index] ^ is_spc);
          end
        end
        for (parent_index = 0; parent_index < CANDS; parent_index = parent_index + 1) begin
          if (pick[parent_index]) begin
            metric = metric | cand_pm_reg[parent_index*PM_W+:PM_W];
            cost   = cost | cost_reg[parent_index*COST_W+:COST_W];
          end
        end
      end

      // partial sums: the survivor's node bits, or a rate-0 node's zeros
      assign psum_in = select_step ? psum_copy : psum_reg[path*PS_W+:PS_W];
      assign x_in = select_step ? x_copy : {LANES{1'b0}};

      kpd_scl_ps #(
          .LEVELS(LEVELS),
          .LANES (LANES)
      ) u_ps (
          .s_psum (psum_in),
          .s_x    (x_in),
          .s_level(look_level),
          .s_pos  (pos_reg[LEVELS-1:0]),
          .m_psum (psum_out)
      );

      // information bits appended after the last split
      assign slice = polar_transform(x_copy) >> slice_shift;
      assign slice_wide = {{(KMAX - LANES) {1'b0}}, slice} << info_count_reg;

      always @(posedge clk) begin
        // node preparation
        if (search_step) begin
          x_reg[path*LANES+:LANES] <= slot_hard[path*LANES+:LANES];
          parity_reg[path] <= 1'b0;
          src_reg[path*PATH_W+:PATH_W] <= PATH_ID;
        end else if (prep_step & is_spc) begin
          x_reg[path*LANES+:LANES] <= parity ? x_own ^ lane_bit(first_index) : x_own;
          parity_reg[path] <= parity;
        end else if (prep2_step & is_rep) begin
          x_reg[path*LANES+:LANES] <= prefer_one ? node_mask : {LANES{1'b0}};
        end else if (select_step & (|pick)) begin
          x_reg[path*LANES+:LANES] <= x_copy;
          parity_reg[path] <= parity_copy;
          src_reg[path*PATH_W+:PATH_W] <= src_copy;
        end

        // flipped node bits and next costs of both candidates
        if (rank_step) begin
          xflip_reg[path*LANES+:LANES] <= x_own ^ flip_own;
          cost_reg[2*path*COST_W+:COST_W] <= parity_reg[path] ? odd_own : even_own;
          cost_reg[(2*path+1)*COST_W+:COST_W] <= (parity_reg[path] ^ is_spc) ? odd_own : even_own;
        end

        // candidates 2l and 2l + 1
        if (prep_step & is_rate1) begin
          cand_pm_reg[2*path*PM_W+:PM_W] <= pm;
          cand_pm_reg[(2*path+1)*PM_W+:PM_W] <= add_metric(
              pm, {{(PM_W - MAG_W) {1'b0}}, first_mag}
          );
        end else if (prep2_step & is_rep) begin
          cand_pm_reg[2*path*PM_W+:PM_W] <= add_metric(pm, prefer_one ? pos_sum : neg_sum);
          cand_pm_reg[(2*path+1)*PM_W+:PM_W] <= add_metric(pm, prefer_one ? neg_sum : pos_sum);
        end else if (prep2_step) begin
          cand_pm_reg[2*path*PM_W+:PM_W] <= pm;
          cand_pm_reg[(2*path+1)*PM_W+:PM_W] <= add_metric(
              pm, {{(PM_W - COST_W) {1'b0}}, spc_cost}
          );
        end else if (select_step & ~last_split) begin
          cand_pm_reg[2*path*PM_W+:PM_W] <= metric;
          cand_pm_reg[(2*path+1)*PM_W+:PM_W] <= add_metric(
              metric, {{(PM_W - COST_W) {1'b0}}, cost}
          );
        end

        // path metric
        if (start) begin
          pm_reg[path*PM_W+:PM_W] <= {PM_W{1'b0}};
        end else if (sum_rate0_reg) begin
          pm_reg[path*PM_W+:PM_W] <= add_metric(pm, neg_sum);
        end else if (prep_step & is_spc & parity) begin
          pm_reg[path*PM_W+:PM_W] <= add_metric(pm, {{(PM_W - MAG_W) {1'b0}}, first_mag});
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
        if (rate0_done | (select_step & (|pick))) begin
          psum_reg[path*PS_W+:PS_W] <= psum_out;
        end

        // decisions
        if (start) begin
          bits_reg[path*KMAX+:KMAX] <= {KMAX{1'b0}};
        end else if (select_step & (|pick)) begin
          bits_reg[path*KMAX+:KMAX] <= last_split ? bits_copy | slice_wide : bits_copy;
        end
      end
    end
  endgenerate

  // sequencer
  always @(posedge clk) begin
    if (!rst_n) begin
      state_reg <= ST_IDLE;
      ex_valid_reg <= 1'b0;
      res_rate0_reg <= 1'b0;
      sum_rate0_reg <= 1'b0;
      search_on_reg <= 1'b0;
      op_fwd_reg <= 1'b0;
      op_pass_reg <= 1'b0;
      out_rank_reg <= {PATH_W{1'b0}};
    end else begin
      ex_valid_reg  <= issue;
      res_rate0_reg <= ex_valid_reg & ex_rate0_reg;
      sum_rate0_reg <= res_rate0_reg;

      if (state_reg == ST_NODE_EX) begin
        search_on_reg <= 1'b1;
      end else if (search_index_reg == ORDER - 1) begin
        search_on_reg <= 1'b0;
      end

      case (state_reg)
        ST_IDLE: begin
          if (start_valid) begin
            pos_reg <= {POS_W{1'b0}};
            active_reg <= {{(ACT_W - 1) {1'b0}}, 1'b1};
            info_count_reg <= {K_W{1'b0}};
            state_reg <= ST_START;
          end
        end

        // the node flags are registered in this cycle
        ST_START: begin
          op_stage_reg <= nlog_reg - 1'b1;
          op_g_reg <= 1'b0;
          op_chunk_reg <= {CHUNK_W{1'b0}};
          op_fwd_reg <= 1'b0;
          op_pass_reg <= (root_kind != KIND_NONE);
          state_reg <= ST_ISSUE;
        end

        ST_ISSUE: begin
          if (!last_chunk) begin
            op_chunk_reg <= op_chunk_reg + 1'b1;
          end else if (look_kind == KIND_NONE) begin
            op_stage_reg <= op_stage_reg - 1'b1;
            op_g_reg <= 1'b0;
            op_chunk_reg <= {CHUNK_W{1'b0}};
            op_fwd_reg <= (op_stage_reg <= LANE_STAGE);
            if (op_stage_reg > LANE_STAGE) state_reg <= ST_BUBBLE;
          end else if (look_kind == KIND_RATE0) begin
            pos_reg <= next_pos;
            if (next_done) begin
              state_reg <= ST_DRAIN;
            end else begin
              op_stage_reg <= next_g_stage;
              op_g_reg <= 1'b1;
              op_chunk_reg <= {CHUNK_W{1'b0}};
              op_fwd_reg <= 1'b0;
            end
          end else begin
            node_kind_reg <= look_kind;
            state_reg <= ST_NODE_EX;
          end
        end

        ST_BUBBLE: state_reg <= ST_ISSUE;

        ST_NODE_EX: state_reg <= ST_SEARCH;

        ST_SEARCH: state_reg <= ST_PREP;

        ST_PREP: begin
          split_reg <= is_spc ? {{(SPLIT_W - 1) {1'b0}}, 1'b1} : {SPLIT_W{1'b0}};
          state_reg <= is_rate1 ? ST_RANK : ST_PREP2;
        end

        ST_PREP2: state_reg <= ST_RANK;

        ST_RANK: state_reg <= ST_SEL;

        ST_SEL: begin
          active_reg <= active_next;
          if (!last_split) begin
            split_reg <= next_split;
            state_reg <= ST_RANK;
          end else begin
            info_count_reg <= info_count_reg + node_info;
            pos_reg <= next_pos;
            op_pass_reg <= 1'b0;
            if (next_done) begin
              state_reg <= ST_DRAIN;
            end else begin
              op_stage_reg <= next_g_stage;
              op_g_reg <= 1'b1;
              op_chunk_reg <= {CHUNK_W{1'b0}};
              op_fwd_reg <= 1'b0;
              state_reg <= ST_ISSUE;
            end
          end
        end

        // rate-0 penalties still in the adders
        ST_DRAIN: begin
          if (!ex_valid_reg && !res_rate0_reg && !sum_rate0_reg) state_reg <= ST_FRANK;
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

  // decode parameters and counters
  always @(posedge clk) begin
    if (start) begin
      nlog_reg <= start_nlog;
      k_reg <= start_k;
      seq_reg <= start_seq;
    end
    if (state_reg == ST_NODE_EX) begin
      search_index_reg <= 4'd0;
    end else if (search_on_reg) begin
      search_index_reg <= search_index_reg + 1'b1;
    end
  end

  always @(posedge clk) begin
    if (issue) begin
      ex_fwd_reg <= op_fwd_reg;
      ex_g_reg <= op_g_reg;
      ex_pass_reg <= op_pass_reg;
      ex_rate0_reg <= (look_kind == KIND_RATE0);
      ex_stage_reg <= op_stage_reg;
      ex_level_reg <= look_level;
      ex_chunk_reg <= op_chunk_reg;
    end
    if (ex_valid_reg) begin
      res_level_reg <= ex_level_reg;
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

  // decisions past K are dropped
  integer out_path;
  integer out_rank;
  integer k_index;
  reg [CANDS-1:0] out_pick;
  reg [KMAX-1:0] out_bits;
  reg [PM_W-1:0] out_pm;
  reg [KMAX-1:0] k_mask;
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
    for (k_index = 0; k_index < KMAX; k_index = k_index + 1) begin
      k_mask[k_index] = (k_index < k_reg);
    end
  end

  always @(posedge clk) begin
    if (out_load) begin
      m_bits_reg <= out_bits & k_mask;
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
