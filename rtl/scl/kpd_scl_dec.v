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
  localparam MAG_W = LLR_W - 1;
  localparam WORD_W = LANES * LLR_W;
  localparam LANE_LOG = $clog2(LANES);
  localparam PM_W = `KPD_PM_W;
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
  reg                                node_rate1_reg;
  reg                                node_rep_reg;
  reg                                node_spc_reg;
  reg                                final_rank_reg;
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
  wire [           PATHS*WORD_W-1:0] res;
  reg  [                STAGE_W-1:0] res_level_reg;
  reg                                res_rate0_reg;
  reg                                sum_rate0_reg;

  // path state
  wire [             PATHS*PM_W-1:0] path_pm;
  wire [PATHS*MEM_STAGES*PATH_W-1:0] path_ptr;
  wire [             PATHS*PS_W-1:0] path_psum;
  wire [             PATHS*KMAX-1:0] path_bits;
  wire [            PATHS*LANES-1:0] path_x;
  wire [            PATHS*LANES-1:0] path_xflip;
  wire [                  PATHS-1:0] path_parity;
  wire [           PATHS*PATH_W-1:0] path_src;
  wire [             CANDS*PM_W-1:0] path_cand_pm;
  wire [           CANDS*COST_W-1:0] path_cost;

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
  wire [            PATHS*LANES-1:0] slot_flip;
  wire [           PATHS*COST_W-1:0] slot_cost_even;
  wire [           PATHS*COST_W-1:0] slot_cost_odd;
  wire [                SPLIT_W-1:0] next_split;
  wire [                  LANES-1:0] sum_mask;
  wire [                    K_W-1:0] node_info;
  wire [                        4:0] slice_shift;
  wire                               out_load;
  wire                               final_rank_next;

  wire [            PATHS*CANDS-1:0] select;
  wire [             CANDS*PM_W-1:0] sort_metric;
  wire [                  CANDS-1:0] sort_valid;
  wire                               sort_load;

  // per-slot statistics
  wire [            PATHS*LANES-1:0] slot_hard;
  wire [          PATHS*INDEX_W-1:0] slot_index;
  wire [          2*PATHS*MAG_W-1:0] slot_mag;
  wire [             PATHS*PM_W-1:0] slot_neg;
  wire [             PATHS*PM_W-1:0] slot_neg_held;
  wire [             PATHS*PM_W-1:0] slot_pos_held;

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
  assign is_rate1 = node_rate1_reg;
  assign is_rep = node_rep_reg;
  assign is_spc = node_spc_reg;

  assign next_split = split_reg + 1'b1;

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

  genvar path;

  // stage memories and PE rows
  kpd_scl_llr u_llr (
      .clk      (clk),
      .fetch    (fetch),
      .src_chan (src_chan),
      .wide_op  (wide_op),
      .op_stage (op_stage_reg),
      .src_stage(src_stage),
      .op_chunk (op_chunk_reg),
      .word_lo  (word_lo[CHUNK_W-1:0]),
      .word_hi  (word_hi[CHUNK_W-1:0]),
      .ex_valid (ex_valid_reg),
      .ex_fwd   (ex_fwd_reg),
      .ex_g     (ex_g_reg),
      .ex_pass  (ex_pass_reg),
      .ex_stage (ex_stage_reg),
      .ex_chunk (ex_chunk_reg),
      .s_chan_lo(chan_lo),
      .s_chan_hi(chan_hi),
      .s_ptr    (path_ptr),
      .s_psum   (path_psum),
      .m_res    (res)
  );

  // node statistics per slot
  generate
    for (path = 0; path < PATHS; path = path + 1) begin : g_slot
      kpd_scl_slot #(
          .LANES(LANES),
          .ORDER(ORDER)
      ) u_slot (
          .clk          (clk),
          .s_llr        (res[path*WORD_W+:WORD_W]),
          .s_node_mask  (node_mask),
          .s_sum_mask   (sum_mask),
          .search_load  (state_reg == ST_NODE_EX),
          .search_en    (search_on_reg),
          .search_index (search_index_reg),
          .split        (split_reg),
          .next_split   (next_split),
          .is_rep       (is_rep),
          .is_spc       (is_spc),
          .m_hard       (slot_hard[path*LANES+:LANES]),
          .m_first_index(slot_index[path*INDEX_W+:INDEX_W]),
          .m_first_mag  (slot_mag[2*path*MAG_W+:MAG_W]),
          .m_second_mag (slot_mag[(2*path+1)*MAG_W+:MAG_W]),
          .m_flip       (slot_flip[path*LANES+:LANES]),
          .m_cost_even  (slot_cost_even[path*COST_W+:COST_W]),
          .m_cost_odd   (slot_cost_odd[path*COST_W+:COST_W]),
          .m_neg_sum    (slot_neg[path*PM_W+:PM_W]),
          .m_neg_held   (slot_neg_held[path*PM_W+:PM_W]),
          .m_pos_held   (slot_pos_held[path*PM_W+:PM_W])
      );
    end
  endgenerate

  // candidate ranking, shared with the final sort
  generate
    for (path = 0; path < PATHS; path = path + 1) begin : g_sort_in
      assign sort_metric[2*path*PM_W+:PM_W] = final_rank_reg ?
          path_pm[path*PM_W+:PM_W] : path_cand_pm[2*path*PM_W+:PM_W];
      assign sort_metric[(2*path+1)*PM_W+:PM_W] = path_cand_pm[(2*path+1)*PM_W+:PM_W];
      assign sort_valid[2*path] = final_rank_reg | (path < active_reg);
      assign sort_valid[2*path+1] = ~final_rank_reg & (path < active_reg);
    end
  endgenerate

  assign sort_load = rank_step | final_rank_reg;

  kpd_scl_sort u_sort (
      .clk     (clk),
      .rst_n   (rst_n),
      .load    (sort_load),
      .s_metric(sort_metric),
      .s_valid (sort_valid),
      .m_select(select)
  );

  // per path: node preparation, split candidates and survivors
  generate
    for (path = 0; path < PATHS; path = path + 1) begin : g_child
      kpd_scl_path #(
          .PATH_ID(path)
      ) u_path (
          .clk          (clk),
          .start        (start),
          .search_step  (search_step),
          .prep_step    (prep_step),
          .prep2_step   (prep2_step),
          .rank_step    (rank_step),
          .select_step  (select_step),
          .last_split   (last_split),
          .is_rate1     (is_rate1),
          .is_rep       (is_rep),
          .is_spc       (is_spc),
          .rate0_done   (rate0_done),
          .sum_rate0    (sum_rate0_reg),
          .ex_valid     (ex_valid_reg),
          .ex_stage     (ex_stage_reg),
          .look_level   (look_level),
          .pos          (pos_reg[LEVELS-1:0]),
          .info_count   (info_count_reg),
          .slice_shift  (slice_shift),
          .node_mask    (node_mask),
          .s_pick       (select[path*CANDS+:CANDS]),
          .s_hard       (slot_hard[path*LANES+:LANES]),
          .s_first_index(slot_index[path*INDEX_W+:INDEX_W]),
          .s_first_mag  (slot_mag[2*path*MAG_W+:MAG_W]),
          .s_second_mag (slot_mag[(2*path+1)*MAG_W+:MAG_W]),
          .s_neg_sum    (slot_neg[path*PM_W+:PM_W]),
          .s_neg_held   (slot_neg_held[path*PM_W+:PM_W]),
          .s_pos_held   (slot_pos_held[path*PM_W+:PM_W]),
          .s_flip       (slot_flip),
          .s_cost_even  (slot_cost_even),
          .s_cost_odd   (slot_cost_odd),
          .s_ptr        (path_ptr),
          .s_psum       (path_psum),
          .s_bits       (path_bits),
          .s_x          (path_x),
          .s_xflip      (path_xflip),
          .s_parity     (path_parity),
          .s_src        (path_src),
          .s_cand_pm    (path_cand_pm),
          .s_cost       (path_cost),
          .m_pm         (path_pm[path*PM_W+:PM_W]),
          .m_ptr        (path_ptr[path*MEM_STAGES*PATH_W+:MEM_STAGES*PATH_W]),
          .m_psum       (path_psum[path*PS_W+:PS_W]),
          .m_bits       (path_bits[path*KMAX+:KMAX]),
          .m_x          (path_x[path*LANES+:LANES]),
          .m_xflip      (path_xflip[path*LANES+:LANES]),
          .m_parity     (path_parity[path]),
          .m_src        (path_src[path*PATH_W+:PATH_W]),
          .m_cand_pm    (path_cand_pm[2*path*PM_W+:2*PM_W]),
          .m_cost       (path_cost[2*path*COST_W+:2*COST_W])
      );
    end
  endgenerate

  // sequencer
  //
  // The final ranking has its own flag, set as the state enters ST_FRANK,
  // because the state decode in front of the sort inputs did not meet timing.
  assign final_rank_next = (state_reg == ST_DRAIN) & ~ex_valid_reg & ~res_rate0_reg & ~sum_rate0_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      state_reg <= ST_IDLE;
      final_rank_reg <= 1'b0;
      node_rate1_reg <= 1'b0;
      node_rep_reg <= 1'b0;
      node_spc_reg <= 1'b0;
      ex_valid_reg <= 1'b0;
      res_rate0_reg <= 1'b0;
      sum_rate0_reg <= 1'b0;
      search_on_reg <= 1'b0;
      op_fwd_reg <= 1'b0;
      op_pass_reg <= 1'b0;
      out_rank_reg <= {PATH_W{1'b0}};
    end else begin
      ex_valid_reg   <= issue;
      final_rank_reg <= final_rank_next;
      res_rate0_reg  <= ex_valid_reg & ex_rate0_reg;
      sum_rate0_reg  <= res_rate0_reg;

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
            node_rate1_reg <= (look_kind == KIND_RATE1) | (look_kind == KIND_LEAF);
            node_rep_reg <= (look_kind == KIND_REP);
            node_spc_reg <= (look_kind == KIND_SPC);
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
          if (final_rank_next) state_reg <= ST_FRANK;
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
        out_bits = out_bits | path_bits[out_path*KMAX+:KMAX];
        out_pm   = out_pm | path_pm[out_path*PM_W+:PM_W];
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

  assign buf_release = final_rank_reg;
  assign m_valid = m_valid_reg;
  assign m_bits = m_bits_reg;
  assign m_pm = m_pm_reg;
  assign m_last = m_last_reg;
  assign m_seq = m_seq_reg;
  assign m_k = m_k_reg;

endmodule
