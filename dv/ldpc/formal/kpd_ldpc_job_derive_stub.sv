// Derive stand-in for the job proof: one held job with free CB count and error
//
// The job is popped into a register at once, and its result comes after a
// free delay. The CB count (1 to 3), the split and the descriptor error are
// picked at the pop and held. The other parameters are zero, because the
// issue stage only copies them into commands. The proof leaves the picks
// undriven, so they are free inputs, and the simulator draws them at random.
`include "kpd_ldpc_defs.vh"

module kpd_ldpc_job_derive (
    input  wire                             clk,
    input  wire                             rst_n,
    input  wire                             job_valid,
    output wire                             job_ready,
    input  wire [     `KPD_LDPC_DESC_W-1:0] job_desc,
    output wire                             held_valid,
    output wire [      `KPD_LDPC_TAG_W-1:0] held_tag,
    output wire                             prm_valid,
    input  wire                             prm_take,
    output wire [     `KPD_LDPC_DESC_W-1:0] prm_desc,
    output wire                             prm_error,
    output wire [        `KPD_LDPC_C_W-1:0] prm_cbs,
    output wire [        `KPD_LDPC_C_W-1:0] prm_split,
    output wire [        `KPD_LDPC_K_W-1:0] prm_kprime,
    output wire [       `KPD_LDPC_ZC_W-1:0] prm_zc,
    output wire [      `KPD_LDPC_ILS_W-1:0] prm_ils,
    output wire [        `KPD_LDPC_K_W-1:0] prm_filler,
    output wire [      `KPD_LDPC_NCB_W-1:0] prm_ncbc,
    output wire [     `KPD_LDPC_WORD_W-1:0] prm_old_len,
    output wire [     `KPD_LDPC_WORD_W-1:0] prm_comb_len,
    output wire [      `KPD_LDPC_ROW_W-1:0] prm_rows,
    output wire [        `KPD_LDPC_E_W-1:0] prm_e_lo,
    output wire [        `KPD_LDPC_E_W-1:0] prm_e_hi,
    output wire [       `KPD_LDPC_ES_W-1:0] prm_es_lo,
    output wire [       `KPD_LDPC_ES_W-1:0] prm_es_hi,
    output wire [    8*`KPD_LDPC_NCB_W-1:0] prm_starts_lo,
    output wire [    8*`KPD_LDPC_NCB_W-1:0] prm_starts_hi,
    output wire [                     15:0] prm_stride,
    output wire [`KPD_LDPC_JOB_WORDS_W-1:0] prm_job_words
);

  // picks
  wire       finish_pick;
  wire [1:0] cbs_pick;
  wire       split_pick;
  wire       error_pick;
  wire [3:0] words_pick;

`ifndef FORMAL
  reg       finish_draw;
  reg [1:0] cbs_draw;
  reg       split_draw;
  reg       error_draw;
  reg [3:0] words_draw;
  always @(negedge clk) begin
    finish_draw <= ($urandom % 4) == 0;
    cbs_draw    <= $urandom;
    split_draw  <= $urandom;
    error_draw  <= ($urandom % 4) == 0;
    words_draw  <= $urandom;
  end
  assign finish_pick = finish_draw;
  assign cbs_pick    = cbs_draw;
  assign split_pick  = split_draw;
  assign error_pick  = error_draw;
  assign words_pick  = words_draw;
`endif

  reg                          busy_reg;
  reg                          done_reg;
  reg [  `KPD_LDPC_DESC_W-1:0] desc_reg;
  reg [     `KPD_LDPC_C_W-1:0] cbs_reg;
  reg [     `KPD_LDPC_C_W-1:0] split_reg;
  reg                          error_reg;
  reg [                   3:0] words_reg;
  wire                         pop = job_valid & job_ready;

  always @(posedge clk) begin
    if (!rst_n) begin
      busy_reg <= 1'b0;
      done_reg <= 1'b0;
    end else if (pop) begin
      busy_reg <= 1'b1;
      done_reg <= 1'b0;
    end else if (busy_reg && !done_reg && finish_pick) begin
      done_reg <= 1'b1;
    end else if (done_reg && prm_take) begin
      busy_reg <= 1'b0;
      done_reg <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if (pop) begin
      desc_reg  <= job_desc;
      cbs_reg   <= (cbs_pick == 2'd0) ? 9'd1 : {7'd0, cbs_pick};
      split_reg <= split_pick ? 9'd1 : 9'd0;
      error_reg <= error_pick;
      words_reg <= words_pick;
    end
  end

  assign job_ready     = rst_n & ~busy_reg;
  assign held_valid    = busy_reg;
  assign held_tag      = desc_reg[`KPD_LDPC_D_TAG];
  assign prm_valid     = done_reg;
  assign prm_desc      = desc_reg;
  assign prm_error     = error_reg;
  assign prm_cbs       = cbs_reg;
  assign prm_split     = split_reg;
  assign prm_kprime    = '0;
  assign prm_zc        = '0;
  assign prm_ils       = '0;
  assign prm_filler    = '0;
  assign prm_ncbc      = '0;
  assign prm_old_len   = '0;
  assign prm_comb_len  = '0;
  assign prm_rows      = '0;
  assign prm_e_lo      = '0;
  assign prm_e_hi      = '0;
  assign prm_es_lo     = '0;
  assign prm_es_hi     = '0;
  assign prm_starts_lo = '0;
  assign prm_starts_hi = '0;
  assign prm_stride    = '0;
  assign prm_job_words = {15'd0, words_reg};

endmodule
