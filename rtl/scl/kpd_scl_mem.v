// LLR memory of one decoder stage, one row per path, in flops
//
// Every path writes word wr_word of its own row. A read names one physical
// row per path (the path's pointer) and two word addresses shared by all
// paths, so the lazy pointer copy costs only the row crossbar here.
`include "kpd_defs.vh"

module kpd_scl_mem #(
    parameter LANES  = 32,
    parameter WORDS  = 8,
    parameter WORD_W = 3
) (
    input  wire                                     clk,
    input  wire                                     wr_en,
    // verilator lint_off UNUSEDSIGNAL
    // a single-word stage ignores the word addresses
    input  wire [                       WORD_W-1:0] wr_word,
    input  wire [`KPD_LIST*LANES*`KPD_CH_LLR_W-1:0] wr_data,
    input  wire [        `KPD_LIST*`KPD_PATH_W-1:0] rd_row,
    input  wire [                       WORD_W-1:0] rd_word_lo,
    input  wire [                       WORD_W-1:0] rd_word_hi,
    // verilator lint_on UNUSEDSIGNAL
    output wire [`KPD_LIST*LANES*`KPD_CH_LLR_W-1:0] rd_lo,
    output wire [`KPD_LIST*LANES*`KPD_CH_LLR_W-1:0] rd_hi
);

  localparam PATHS = `KPD_LIST;
  localparam PATH_W = `KPD_PATH_W;
  localparam ROW_W = LANES * `KPD_CH_LLR_W;
  localparam ADDR_W = (WORDS > 1) ? PATH_W + WORD_W : PATH_W;

  wire [PATHS*WORDS*ROW_W-1:0] words;

  // one array per row keeps every array small
  genvar path;
  genvar word;
  generate
    for (path = 0; path < PATHS; path = path + 1) begin : g_row
      reg [ROW_W-1:0] row_mem[0:WORDS-1];

      always @(posedge clk) begin
        if (wr_en) begin
          row_mem[wr_word] <= wr_data[path*ROW_W+:ROW_W];
        end
      end

      for (word = 0; word < WORDS; word = word + 1) begin : g_word
        assign words[(path*WORDS+word)*ROW_W+:ROW_W] = row_mem[word];
      end
    end
  endgenerate

  // row crossbar
  generate
    for (path = 0; path < PATHS; path = path + 1) begin : g_read
      wire [PATH_W-1:0] row;
      wire [ADDR_W-1:0] addr_lo;
      wire [ADDR_W-1:0] addr_hi;

      assign row = rd_row[path*PATH_W+:PATH_W];
      if (WORDS > 1) begin : g_words
        assign addr_lo = {row, rd_word_lo};
        assign addr_hi = {row, rd_word_hi};
      end else begin : g_word
        assign addr_lo = row;
        assign addr_hi = row;
      end

      assign rd_lo[path*ROW_W+:ROW_W] = words[addr_lo*ROW_W+:ROW_W];
      assign rd_hi[path*ROW_W+:ROW_W] = words[addr_hi*ROW_W+:ROW_W];
    end
  endgenerate

endmodule
