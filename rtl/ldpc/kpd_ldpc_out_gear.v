// Bit gearbox from CB pieces to packed TB words
//
// Each word brings 0 to 128 TB bits, already masked to zero above its count,
// and lands right after the bits held back. Every 128 bits collected leave
// as one word, bit 0 first in time. A flush sends out what is held, zero
// padded, and empties the gearbox for the next TB.
module kpd_ldpc_out_gear (
    input  wire         clk,
    input  wire         rst_n,
    input  wire         in_valid,
    input  wire [127:0] in_word,
    input  wire [  7:0] in_bits,
    input  wire         in_flush,
    output wire         out_valid,
    output wire [127:0] out_word
);

  localparam WORD = 128;
  localparam FILL_W = 7;

  // held bits, zero at and above fill
  reg  [  WORD-1:0] held_reg;
  reg  [FILL_W-1:0] fill_reg;
  reg               out_valid_reg;
  reg  [  WORD-1:0] out_word_reg;

  wire [2*WORD-1:0] merged;
  wire [  FILL_W:0] total;
  wire              full;

  assign merged = {{WORD{1'b0}}, held_reg} | ({{WORD{1'b0}}, in_word} << fill_reg);
  assign total  = {1'b0, fill_reg} + in_bits;
  assign full   = total[FILL_W];

  always @(posedge clk) begin
    if (!rst_n) begin
      held_reg      <= {WORD{1'b0}};
      fill_reg      <= {FILL_W{1'b0}};
      out_valid_reg <= 1'b0;
    end else begin
      out_valid_reg <= 1'b0;
      if (in_valid) begin
        out_valid_reg <= full;
        held_reg      <= full ? merged[2*WORD-1:WORD] : merged[WORD-1:0];
        fill_reg      <= total[FILL_W-1:0];
      end else if (in_flush) begin
        out_valid_reg <= |fill_reg;
        held_reg      <= {WORD{1'b0}};
        fill_reg      <= {FILL_W{1'b0}};
      end
    end
  end

  always @(posedge clk) begin
    if (in_valid | in_flush) out_word_reg <= in_valid ? merged[WORD-1:0] : held_reg;
  end

  assign out_valid = out_valid_reg;
  assign out_word  = out_word_reg;

endmodule
