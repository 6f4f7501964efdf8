// One CB buffer of kpd_ldpc_rx: 16 single-port banks and the written bits
//
// Word w sits in bank w mod 16 at address w div 16, 32 accumulators of 12
// bits. Exactly one owner drives the ports at a time (fill engines, the pass
// or one core), so each bank simply takes whichever request is present.
// The written bits make a word that was not written since the last clear
// read as zero, and a clear takes one cycle.
`include "kpd_ldpc_defs.vh"

module kpd_ldpc_rx_buffer (
    input  wire                                                           clk,
    input  wire                                                           rst_n,
    input  wire                                                           clear,
    // fill engines, one port per bank
    input  wire [                                    `KPD_LDPC_BANKS-1:0] fill_en,
    input  wire [                                    `KPD_LDPC_BANKS-1:0] fill_we,
    input  wire [              `KPD_LDPC_BANKS*`KPD_LDPC_BANK_ADDR_W-1:0] fill_addr,
    input  wire [`KPD_LDPC_BANKS*`KPD_LDPC_BEAT_LLRS*`KPD_LDPC_ACC_W-1:0] fill_wdata,
    // combining pass
    input  wire                                                           pass_rd_en,
    input  wire [                                   `KPD_LDPC_WORD_W-1:0] pass_rd_word,
    input  wire                                                           pass_wr_en,
    input  wire [                                   `KPD_LDPC_WORD_W-1:0] pass_wr_word,
    input  wire [                `KPD_LDPC_BEAT_LLRS*`KPD_LDPC_ACC_W-1:0] pass_wr_data,
    // core load, words w to w + 15
    input  wire                                                           load_en,
    input  wire [                                   `KPD_LDPC_WORD_W-1:0] load_word,
    output wire [                                    `KPD_LDPC_BANKS-1:0] load_written,
    // read data of every bank and the written bit of every word
    output wire [`KPD_LDPC_BANKS*`KPD_LDPC_BEAT_LLRS*`KPD_LDPC_ACC_W-1:0] rdata,
    output wire [               `KPD_LDPC_BANKS*`KPD_LDPC_BANK_DEPTH-1:0] written
);

  localparam BANKS = `KPD_LDPC_BANKS;
  localparam DEPTH = `KPD_LDPC_BANK_DEPTH;
  localparam ADDR_W = `KPD_LDPC_BANK_ADDR_W;
  localparam WORDS = BANKS * DEPTH;
  localparam ACC_WORD_W = `KPD_LDPC_BEAT_LLRS * `KPD_LDPC_ACC_W;
  localparam BANK_SEL_W = 4;

  reg  [           WORDS-1:0] written_reg;
  reg  [           BANKS-1:0] load_written_reg;
  wire [           BANKS-1:0] bank_en;
  wire [           BANKS-1:0] bank_we;
  wire [    BANKS*ADDR_W-1:0] bank_addr;
  wire [    BANKS*ADDR_W-1:0] load_addr;
  wire [           BANKS-1:0] load_in_range;
  wire [BANKS*ACC_WORD_W-1:0] bank_wdata;

  wire [      BANK_SEL_W-1:0] load_first_bank = load_word[BANK_SEL_W-1:0];
  wire [          ADDR_W-1:0] load_row = load_word[`KPD_LDPC_WORD_W-1:BANK_SEL_W];

  genvar bank;
  generate
    for (bank = 0; bank < BANKS; bank = bank + 1) begin : g_bank
      wire pass_rd_hit = pass_rd_en && (pass_rd_word[BANK_SEL_W-1:0] == bank);
      wire pass_wr_hit = pass_wr_en && (pass_wr_word[BANK_SEL_W-1:0] == bank);
      wire [ADDR_W-1:0] fill_row = fill_addr[bank*ADDR_W+:ADDR_W];

      // banks below the first one of a load hold words of the next row
      wire next_row;
      if (bank == BANKS - 1) begin : g_last
        assign next_row = 1'b0;
      end else begin : g_lower
        assign next_row = (load_first_bank > bank);
      end
      assign load_addr[bank*ADDR_W+:ADDR_W] = load_row + {{(ADDR_W - 1) {1'b0}}, next_row};
      assign load_in_range[bank] = load_addr[bank*ADDR_W+:ADDR_W] < DEPTH;

      assign bank_en[bank] = fill_en[bank] | pass_rd_hit | pass_wr_hit |
          (load_en & load_in_range[bank]);
      assign bank_we[bank] = fill_en[bank] ? fill_we[bank] : pass_wr_hit;
      assign bank_addr[bank*ADDR_W+:ADDR_W] =
          fill_en[bank] ? fill_row :
          pass_wr_hit ? pass_wr_word[`KPD_LDPC_WORD_W-1:BANK_SEL_W] :
          pass_rd_hit ? pass_rd_word[`KPD_LDPC_WORD_W-1:BANK_SEL_W] :
          load_addr[bank*ADDR_W+:ADDR_W];
      assign bank_wdata[bank*ACC_WORD_W+:ACC_WORD_W] =
          fill_en[bank] ? fill_wdata[bank*ACC_WORD_W+:ACC_WORD_W] : pass_wr_data;

      kpd_ram_sp #(
          .DEPTH (DEPTH),
          .WIDTH (ACC_WORD_W),
          .ADDR_W(ADDR_W)
      ) u_ram (
          .clk  (clk),
          .en   (bank_en[bank]),
          .we   (bank_we[bank]),
          .addr (bank_addr[bank*ADDR_W+:ADDR_W]),
          .wdata(bank_wdata[bank*ACC_WORD_W+:ACC_WORD_W]),
          .rdata(rdata[bank*ACC_WORD_W+:ACC_WORD_W])
      );

      // written bits of the words a load returns, aligned with the RAM data
      always @(posedge clk) begin
        if (!rst_n) begin
          load_written_reg[bank] <= 1'b0;
        end else if (load_en) begin
          load_written_reg[bank] <= load_in_range[bank] &&
              written_reg[load_addr[bank*ADDR_W+:ADDR_W]*BANKS+bank];
        end
      end
    end
  endgenerate

  // written bits, word w at bit w
  genvar word;
  generate
    for (word = 0; word < WORDS; word = word + 1) begin : g_written
      localparam WORD_BANK = word % BANKS;
      localparam [31:0] WORD_ROW = word / BANKS;
      wire fill_set = fill_en[WORD_BANK] && fill_we[WORD_BANK] &&
          ({{(32 - ADDR_W) {1'b0}}, fill_addr[WORD_BANK*ADDR_W+:ADDR_W]} == WORD_ROW);
      wire pass_set = pass_wr_en && (pass_wr_word == word);

      always @(posedge clk) begin
        if (!rst_n || clear) begin
          written_reg[word] <= 1'b0;
        end else if (fill_set || pass_set) begin
          written_reg[word] <= 1'b1;
        end
      end
    end
  endgenerate

  assign written = written_reg;
  assign load_written = load_written_reg;

endmodule
