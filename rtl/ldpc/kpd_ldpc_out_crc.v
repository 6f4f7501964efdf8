// Parallel CRC check over 128-bit words
//
// A message arrives as whole words, bit b of a word being the b-th bit in
// time, and ends with a last marker that may come with or without a word. We
// take the word's own contribution in a first stage and close the 24-bit
// loop in the second, so the loop holds only the state matrix. A short last
// word is padded with zeros, which multiplies the remainder by a power of x
// and so keeps a zero remainder zero and a nonzero one nonzero.
module kpd_ldpc_out_crc #(
    parameter POLY = 0
) (
    input  wire         clk,
    input  wire         rst_n,
    input  wire         in_valid,
    input  wire [127:0] in_word,
    input  wire         in_last,
    output wire         check_valid,
    output wire         check_fail
);

  `include "kpd_ldpc_crc_24a.vh"
  `include "kpd_ldpc_crc_24b.vh"
  `include "kpd_ldpc_crc_16.vh"

  // polynomial codes, every other code takes CRC24B
  localparam POLY_24A = 0;
  localparam POLY_16 = 2;

  localparam CRC_W = (POLY == POLY_16) ? 16 : 24;

  // word contribution
  reg              word_valid_reg;
  reg              word_last_reg;
  reg  [CRC_W-1:0] word_crc_reg;
  wire [CRC_W-1:0] word_crc;

  // remainder loop
  reg  [CRC_W-1:0] state_reg;
  wire [CRC_W-1:0] state_shifted;
  wire [CRC_W-1:0] state_next;
  reg              check_valid_reg;
  reg              check_fail_reg;

  generate
    if (POLY == POLY_24A) begin : g_24a
      assign word_crc      = kpd_ldpc_crc24a_data(in_word);
      assign state_shifted = kpd_ldpc_crc24a_state(state_reg);
    end else if (POLY == POLY_16) begin : g_16
      assign word_crc      = kpd_ldpc_crc16_data(in_word);
      assign state_shifted = kpd_ldpc_crc16_state(state_reg);
    end else begin : g_24b
      assign word_crc      = kpd_ldpc_crc24b_data(in_word);
      assign state_shifted = kpd_ldpc_crc24b_state(state_reg);
    end
  endgenerate

  // word contribution
  always @(posedge clk) begin
    if (!rst_n) begin
      word_valid_reg <= 1'b0;
      word_last_reg  <= 1'b0;
    end else begin
      word_valid_reg <= in_valid;
      word_last_reg  <= in_last;
    end
  end

  always @(posedge clk) begin
    if (in_valid) word_crc_reg <= word_crc;
  end

  // remainder loop
  assign state_next = word_valid_reg ? (state_shifted ^ word_crc_reg) : state_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      state_reg       <= {CRC_W{1'b0}};
      check_valid_reg <= 1'b0;
      check_fail_reg  <= 1'b0;
    end else begin
      check_valid_reg <= word_last_reg;
      if (word_last_reg) begin
        state_reg      <= {CRC_W{1'b0}};
        check_fail_reg <= |state_next;
      end else begin
        state_reg <= state_next;
      end
    end
  end

  assign check_valid = check_valid_reg;
  assign check_fail  = check_fail_reg;

endmodule
