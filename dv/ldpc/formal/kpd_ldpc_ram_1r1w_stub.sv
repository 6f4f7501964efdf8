// Two-port RAM stand-in for the core proof: one word kept
//
// The word at keep_addr is stored and read back with the wrapper's timing,
// so a read of the address written in the same cycle returns the old word.
// keep_addr and the read data of any other address are undriven and so free
// inputs. A harness that relies on the kept word assumes keep_addr stable.
// The simulator benches use the real RAM.
module kpd_ram_1r1w #(
    parameter DEPTH  = 64,
    parameter WIDTH  = 32,
    parameter ADDR_W = 6,
    parameter MACRO  = 0
) (
    input  wire              clk,
    input  wire              rd_en,
    input  wire [ADDR_W-1:0] rd_addr,
    output wire [ WIDTH-1:0] rd_data,
    input  wire              wr_en,
    input  wire [ADDR_W-1:0] wr_addr,
    input  wire [ WIDTH-1:0] wr_data
);

  wire [ADDR_W-1:0] keep_addr;
  reg  [ WIDTH-1:0] keep_word;
  reg               kept_reg;
  reg  [ WIDTH-1:0] kept_word_reg;
  wire [ WIDTH-1:0] other_word;

  always @(posedge clk) begin
    if (wr_en && wr_addr == keep_addr) keep_word <= wr_data;
    if (rd_en) begin
      kept_reg      <= rd_addr == keep_addr;
      kept_word_reg <= keep_word;
    end
  end

  assign rd_data = kept_reg ? kept_word_reg : other_word;

endmodule
