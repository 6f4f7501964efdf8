// LLR stage memories and the f/g rows of all paths
//
// The stage memories hold the LLRs of every path in flops, one row per path,
// read through the paths' pointers. An operation fetches its two source words
// and the left sibling's partial sums into the operand registers, and the PE
// rows then write the result register and the target stage. An f that needs
// only the word just produced takes it straight from the result register.
`include "kpd_defs.vh"

module kpd_scl_llr (
    input  wire                                                      clk,
    input  wire                                                      fetch,
    input  wire                                                      src_chan,
    input  wire                                                      wide_op,
    input  wire [                                   `KPD_NLOG_W-1:0] op_stage,
    input  wire [                                   `KPD_NLOG_W-1:0] src_stage,
    input  wire [$clog2(`KPD_NMAX)-2-$clog2(2*`KPD_LLRS_PER_BEAT):0] op_chunk,
    input  wire [$clog2(`KPD_NMAX)-2-$clog2(2*`KPD_LLRS_PER_BEAT):0] word_lo,
    input  wire [$clog2(`KPD_NMAX)-2-$clog2(2*`KPD_LLRS_PER_BEAT):0] word_hi,
    input  wire                                                      ex_valid,
    input  wire                                                      ex_fwd,
    input  wire                                                      ex_g,
    input  wire                                                      ex_pass,
    input  wire [                                   `KPD_NLOG_W-1:0] ex_stage,
    input  wire [$clog2(`KPD_NMAX)-2-$clog2(2*`KPD_LLRS_PER_BEAT):0] ex_chunk,
    input  wire [            2*`KPD_LLRS_PER_BEAT*`KPD_CH_LLR_W-1:0] s_chan_lo,
    input  wire [            2*`KPD_LLRS_PER_BEAT*`KPD_CH_LLR_W-1:0] s_chan_hi,
    input  wire [   `KPD_LIST*($clog2(`KPD_NMAX)-1)*`KPD_PATH_W-1:0] s_ptr,
    input  wire [                       `KPD_LIST*(`KPD_NMAX-1)-1:0] s_psum,
    output wire [  `KPD_LIST*2*`KPD_LLRS_PER_BEAT*`KPD_CH_LLR_W-1:0] m_res
);

  localparam LANES = 2 * `KPD_LLRS_PER_BEAT;
  localparam PATHS = `KPD_LIST;
  localparam PATH_W = `KPD_PATH_W;
  localparam LLR_W = `KPD_CH_LLR_W;
  localparam LLR_MAX = (1 << (LLR_W - 1)) - 1;
  localparam WORD_W = LANES * LLR_W;
  localparam LANE_LOG = $clog2(LANES);
  localparam LEVELS = $clog2(`KPD_NMAX);
  localparam PS_W = `KPD_NMAX - 1;
  localparam MEM_STAGES = LEVELS - 1;
  localparam STAGE_W = `KPD_NLOG_W;
  localparam CHUNK_W = LEVELS - 1 - LANE_LOG;
  localparam STAGE_SLOTS = 1 << (STAGE_W - 1);

  reg  [           PATHS*WORD_W-1:0] opa_reg;
  reg  [           PATHS*WORD_W-1:0] opb_reg;
  reg  [            PATHS*LANES-1:0] opu_reg;
  reg  [           PATHS*WORD_W-1:0] res_reg;
  wire [STAGE_SLOTS*PATHS*WORD_W-1:0] stage_lo;
  wire [STAGE_SLOTS*PATHS*WORD_W-1:0] stage_hi;
  wire [           PATHS*WORD_W-1:0] llr;

  genvar stage;
  genvar path;
  genvar level;

  // Stage slots past the last memory stage read as zero, so that a build
  // with a shorter code length never selects outside the array.
  generate
    if (STAGE_SLOTS > MEM_STAGES) begin : g_stage_pad
      assign stage_lo[STAGE_SLOTS*PATHS*WORD_W-1:MEM_STAGES*PATHS*WORD_W] = {((STAGE_SLOTS - MEM_STAGES) * PATHS * WORD_W) {1'b0}};
      assign stage_hi[STAGE_SLOTS*PATHS*WORD_W-1:MEM_STAGES*PATHS*WORD_W] = {((STAGE_SLOTS - MEM_STAGES) * PATHS * WORD_W) {1'b0}};
    end
  endgenerate

  // stage memories, stage t at index t - 1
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
        assign wr_word = ex_chunk[T_WORD_W-1:0];
        assign rd_word_lo = word_lo[T_WORD_W-1:0];
        assign rd_word_hi = word_hi[T_WORD_W-1:0];
      end else begin : g_single
        assign wr_word = 1'b0;
        assign rd_word_lo = 1'b0;
        assign rd_word_hi = 1'b0;
      end

      for (path = 0; path < PATHS; path = path + 1) begin : g_path
        assign wr_data[path*T_ROW_W+:T_ROW_W] = llr[path*WORD_W+:T_ROW_W];
        assign rd_row[path*PATH_W+:PATH_W] = s_ptr[(path*MEM_STAGES+stage-1)*PATH_W+:PATH_W];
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
          .wr_en     (ex_valid & (ex_stage == stage)),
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

      assign src_lo = src_chan ? s_chan_lo :
                      stage_lo[{op_stage[STAGE_W-2:0], PATH_ID}*WORD_W+:WORD_W];
      assign src_hi = src_chan ? s_chan_hi :
                      stage_hi[{op_stage[STAGE_W-2:0], PATH_ID}*WORD_W+:WORD_W];
      assign fetch_b = wide_op ? src_hi : upper_half(src_lo, src_stage);

      // partial sums of the left sibling, lanes of this chunk
      for (level = 0; level < LEVELS; level = level + 1) begin : g_level
        localparam BASE = path * PS_W + (1 << level) - 1;
        localparam SIZE = (level > LANE_LOG) ? LANES : (1 << level);
        localparam CHUNKS = (level > LANE_LOG) ? (1 << (level - LANE_LOG)) : 1;
        reg     [SIZE-1:0] chunk_u;
        integer            chunk;

        always @* begin
          chunk_u = s_psum[BASE+:SIZE];
          for (chunk = 1; chunk < CHUNKS; chunk = chunk + 1) begin
            if (op_chunk == chunk[CHUNK_W-1:0]) chunk_u = s_psum[BASE+chunk*LANES+:SIZE];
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
          if (op_stage == psum_level[STAGE_W-1:0]) begin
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

      assign pe_a = ex_fwd ? res_reg[path*WORD_W+:WORD_W] : opa_reg[path*WORD_W+:WORD_W];
      // a root node passes its channel word through f(a, 127) = a
      assign pe_b = ex_fwd ? upper_half(
          res_reg[path*WORD_W+:WORD_W], ex_stage + 1'b1
      ) : ex_pass ? {LANES{LLR_MAX[LLR_W-1:0]}} : opb_reg[path*WORD_W+:WORD_W];

      kpd_scl_pe #(
          .LANES(LANES)
      ) u_pe (
          .g_mode(ex_g),
          .s_a   (pe_a),
          .s_b   (pe_b),
          .s_u   (opu_reg[path*LANES+:LANES]),
          .m_llr (llr[path*WORD_W+:WORD_W])
      );

      always @(posedge clk) begin
        if (ex_valid) begin
          res_reg[path*WORD_W+:WORD_W] <= llr[path*WORD_W+:WORD_W];
        end
      end
    end
  endgenerate

  assign m_res = res_reg;

endmodule
