// Polar rate recovery of one candidate into channel LLRs and frozen flags
//
// Input beat i is stored in word i mod 32 of a 512-LLR store, and later
// beats of a repeated candidate are added to what is there. The information
// set is walked in parallel by kpd_rr_frozen. Once both are complete we read
// the store in codeword order: each group of four positions comes from one
// 4-LLR chunk of the rate-matched sequence, or is 0 (punctured) or 127
// (shortened). The next candidate is taken after the last output beat.
`include "kpd_defs.vh"

module kpd_rr (
    input  wire                                        clk,
    input  wire                                        rst_n,
    input  wire                                        s_valid,
    output wire                                        s_ready,
    input  wire [                `KPD_LLR_TDATA_W-1:0] s_llr,
    input  wire                                        s_first,
    input  wire                                        s_last,
    input  wire [                        `KPD_K_W-1:0] s_k,
    input  wire [                                 2:0] s_al,
    input  wire [                      `KPD_SEQ_W-1:0] s_seq,
    output wire                                        m_valid,
    input  wire                                        m_ready,
    output wire [`KPD_LLRS_PER_BEAT*`KPD_CH_LLR_W-1:0] m_llr,
    output wire [              `KPD_LLRS_PER_BEAT-1:0] m_frozen,
    output wire                                        m_first,
    output wire                                        m_last,
    output wire [                     `KPD_NLOG_W-1:0] m_nlog,
    output wire [                        `KPD_K_W-1:0] m_k,
    output wire [                      `KPD_SEQ_W-1:0] m_seq
);

  `include "kpd_tab_subblock.vh"

  localparam LANES = `KPD_LLRS_PER_BEAT;
  localparam IN_W = `KPD_LLR_W;
  localparam CH_W = `KPD_CH_LLR_W;
  localparam WORDS = 32;
  localparam WORD_W = LANES * CH_W;
  localparam GROUPS = 4;
  localparam GROUP_LLRS = LANES / GROUPS;
  localparam N_OPTIONS = 5;
  localparam CHUNK_W = GROUP_LLRS * CH_W;
  localparam [CH_W-1:0] LLR_MAX = 8'd127;
  localparam [CH_W-1:0] LLR_MIN = 8'd129;

  localparam [1:0] R_IN = 2'd0;
  localparam [1:0] R_WAIT = 2'd1;
  localparam [1:0] R_OUT = 2'd2;

  // chunk sources
  localparam [1:0] SRC_STORE = 2'd0;
  localparam [1:0] SRC_ZERO = 2'd1;
  localparam [1:0] SRC_MAX = 2'd2;

  integer lane;
  integer group;
  integer option;

  function [4:0] pattern_inverse;
    input [4:0] block;
    integer b;
    begin
      pattern_inverse = 5'd0;
      for (b = 0; b < 32; b = b + 1) begin
        if (kpd_tab_subblock(b[4:0]) == block) pattern_inverse = b[4:0];
      end
    end
  endfunction

  reg  [           1:0] state_reg;
  reg  [  `KPD_K_W-1:0] k_reg;
  reg  [`KPD_SEQ_W-1:0] seq_reg;
  reg  [           6:0] beat_count_reg;
  reg                   rd_valid_reg;
  wire                  in_fire;

  // the store and the information set stay untouched until the read stage is empty
  assign s_ready = (state_reg == R_IN) & ~rd_valid_reg;
  assign in_fire = s_valid & s_ready;

  // rate-matching parameters and information set
  wire [`KPD_NLOG_W-1:0] nlog;
  wire [  N_OPTIONS-1:0] n_select;
  wire                   repeat_mode;
  wire                   puncture_mode;
  wire [           10:0] e_len;
  wire [            9:0] skip_len;
  wire                   frozen_done;
  wire [  `KPD_NMAX-1:0] info;

  kpd_rr_frozen u_frozen (
      .clk          (clk),
      .rst_n        (rst_n),
      .start        (in_fire & s_first),
      .k            (s_k),
      .al           (s_al),
      .nlog         (nlog),
      .n_select     (n_select),
      .repeat_mode  (repeat_mode),
      .puncture_mode(puncture_mode),
      .e_len        (e_len),
      .skip_len     (skip_len),
      .done         (frozen_done),
      .info         (info)
  );

  // store write, with accumulation for repetition
  reg                  wr_valid_reg;
  reg [           4:0] wr_addr_reg;
  reg                  wr_add_reg;
  reg [LANES*IN_W-1:0] wr_data_reg;
  reg [    WORD_W-1:0] store_reg    [0:WORDS-1];
  reg [    WORD_W-1:0] wr_word;
  reg [        CH_W:0] sum;
  reg [      CH_W-1:0] addend;

  always @* begin
    for (lane = 0; lane < LANES; lane = lane + 1) begin
      addend = {{(CH_W - IN_W) {wr_data_reg[lane*IN_W+IN_W-1]}}, wr_data_reg[lane*IN_W+:IN_W]};
      if (wr_add_reg) begin
        sum = {store_reg[wr_addr_reg][lane*CH_W+CH_W-1], store_reg[wr_addr_reg][lane*CH_W+:CH_W]} +
              {addend[CH_W-1], addend};
      end else begin
        sum = {addend[CH_W-1], addend};
      end
      if (sum[CH_W:CH_W-1] == 2'b01 || (sum[CH_W] == 1'b0 && sum[CH_W-1:0] == 8'd128)) begin
        wr_word[lane*CH_W+:CH_W] = LLR_MAX;
      end else if (sum[CH_W] == 1'b1 && sum[CH_W-1:0] <= 8'd128) begin
        wr_word[lane*CH_W+:CH_W] = LLR_MIN;
      end else begin
        wr_word[lane*CH_W+:CH_W] = sum[CH_W-1:0];
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_n) wr_valid_reg <= 1'b0;
    else wr_valid_reg <= in_fire;
  end

  always @(posedge clk) begin
    if (in_fire) begin
      wr_addr_reg <= s_first ? 5'd0 : beat_count_reg[4:0];
      wr_add_reg  <= ~s_first & (beat_count_reg >= 7'd32);
      wr_data_reg <= s_llr;
    end
    if (wr_valid_reg) store_reg[wr_addr_reg] <= wr_word;
  end

  // read pipeline: chunk address, then output register
  reg  [            4:0] out_beat_reg;
  reg  [            4:0] rd_beat_reg;
  reg                    rd_first_reg;
  reg                    rd_last_reg;
  reg  [   GROUPS*7-1:0] rd_chunk_reg;
  reg  [   GROUPS*2-1:0] rd_src_reg;
  reg                    out_valid_reg;
  reg  [ LANES*CH_W-1:0] out_llr_reg;
  reg  [      LANES-1:0] out_frozen_reg;
  reg                    out_first_reg;
  reg                    out_last_reg;
  reg  [`KPD_NLOG_W-1:0] out_nlog_reg;
  reg  [   `KPD_K_W-1:0] out_k_reg;
  reg  [ `KPD_SEQ_W-1:0] out_seq_reg;
  wire                   pipe_en;
  wire                   rd_issue;
  wire [            4:0] last_beat;

  assign pipe_en   = ~out_valid_reg | m_ready;
  assign rd_issue  = (state_reg == R_OUT) & pipe_en;
  assign last_beat = (5'd1 << (nlog - 4'd4)) - 5'd1;

  // codeword position p = 16 beat + 4 group, sub-block p >> shift
  // Chunk and source are formed for every shift (log2 N - 5) and the
  // registered one-hot n_select picks one last, to keep the code length off
  // the long path.
  reg [         8:0] pos;
  reg [         4:0] pos_block;
  reg [         9:0] seq_index;
  reg [         6:0] chunk_index;
  reg [         6:0] chunk_option;
  reg [         1:0] src_option;
  reg [GROUPS*7-1:0] chunk_calc;
  reg [GROUPS*2-1:0] src_calc;

  always @* begin
    for (group = 0; group < GROUPS; group = group + 1) begin
      pos = {out_beat_reg, group[1:0], 2'b00};
      chunk_calc[group*7+:7] = 7'd0;
      src_calc[group*2+:2] = 2'd0;
      for (option = 0; option < N_OPTIONS; option = option + 1) begin
        case (option)
          2:       pos_block = pos[6:2];
          3:       pos_block = pos[7:3];
          default: pos_block = pos[8:4];
        endcase
        seq_index = ({5'd0, pattern_inverse(pos_block)} << option) |
            ({1'b0, pos} & ((10'd1 << option) - 10'd1));
        chunk_index = seq_index[8:2];
        src_option = SRC_STORE;
        if (repeat_mode) begin
          chunk_option = chunk_index;
        end else if (puncture_mode) begin
          chunk_option = chunk_index - skip_len[8:2];
          if (seq_index < skip_len) src_option = SRC_ZERO;
        end else begin
          chunk_option = chunk_index;
          if ({1'b0, seq_index} >= e_len) src_option = SRC_MAX;
        end
        if (n_select[option]) begin
          chunk_calc[group*7+:7] = chunk_calc[group*7+:7] | chunk_option;
          src_calc[group*2+:2]   = src_calc[group*2+:2] | src_option;
        end
      end
    end
  end

  reg [LANES*CH_W-1:0] out_llr;
  reg [   CHUNK_W-1:0] chunk;
  reg [           6:0] chunk_sel;

  always @* begin
    for (group = 0; group < GROUPS; group = group + 1) begin
      chunk_sel = rd_chunk_reg[group*7+:7];
      chunk = store_reg[chunk_sel[6:2]][chunk_sel[1:0]*CHUNK_W+:CHUNK_W];
      case (rd_src_reg[group*2+:2])
        SRC_ZERO: out_llr[group*CHUNK_W+:CHUNK_W] = {CHUNK_W{1'b0}};
        SRC_MAX:  out_llr[group*CHUNK_W+:CHUNK_W] = {GROUP_LLRS{LLR_MAX}};
        default:  out_llr[group*CHUNK_W+:CHUNK_W] = chunk;
      endcase
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      state_reg      <= R_IN;
      beat_count_reg <= 7'd0;
      out_beat_reg   <= 5'd0;
      rd_valid_reg   <= 1'b0;
      out_valid_reg  <= 1'b0;
    end else begin
      if (in_fire) beat_count_reg <= s_first ? 7'd1 : beat_count_reg + 7'd1;
      case (state_reg)
        R_IN:   if (in_fire & s_last) state_reg <= R_WAIT;
        R_WAIT: if (frozen_done & ~wr_valid_reg) state_reg <= R_OUT;
        default: begin
          if (rd_issue) begin
            out_beat_reg <= out_beat_reg + 5'd1;
            if (out_beat_reg == last_beat) begin
              out_beat_reg <= 5'd0;
              state_reg    <= R_IN;
            end
          end
        end
      endcase
      if (pipe_en) begin
        rd_valid_reg  <= rd_issue;
        out_valid_reg <= rd_valid_reg;
      end
    end
  end

  always @(posedge clk) begin
    if (in_fire & s_first) begin
      k_reg   <= s_k;
      seq_reg <= s_seq;
    end
    if (pipe_en) begin
      rd_beat_reg    <= out_beat_reg;
      rd_first_reg   <= (out_beat_reg == 5'd0);
      rd_last_reg    <= (out_beat_reg == last_beat);
      rd_chunk_reg   <= chunk_calc;
      rd_src_reg     <= src_calc;
      out_llr_reg    <= out_llr;
      out_frozen_reg <= ~info[rd_beat_reg*LANES+:LANES];
      out_first_reg  <= rd_first_reg;
      out_last_reg   <= rd_last_reg;
      out_nlog_reg   <= nlog;
      out_k_reg      <= k_reg;
      out_seq_reg    <= seq_reg;
    end
  end

  assign m_valid  = out_valid_reg;
  assign m_llr    = out_llr_reg;
  assign m_frozen = out_frozen_reg;
  assign m_first  = out_first_reg;
  assign m_last   = out_last_reg;
  assign m_nlog   = out_nlog_reg;
  assign m_k      = out_k_reg;
  assign m_seq    = out_seq_reg;

endmodule
