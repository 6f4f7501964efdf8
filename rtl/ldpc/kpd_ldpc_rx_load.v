// Column load of one core from its CB buffer
//
// A request for word w (ld_bank = w mod 16) reads all 16 banks in the request cycle, rotates the
// banks so that word w comes first in the next cycle and registers the 16
// words, which gives the two-cycle latency. Words never written in this CB
// read as zero.
`include "kpd_ldpc_defs.vh"

module kpd_ldpc_rx_load (
    input  wire                                                           clk,
    input  wire                                                           rst_n,
    input  wire                                                           ld_en,
    input  wire [                                                    3:0] ld_bank,
    input  wire                                                           ld_buf,
    // read data and written bits of both buffers, one cycle after the request
    input  wire [`KPD_LDPC_BANKS*`KPD_LDPC_BEAT_LLRS*`KPD_LDPC_ACC_W-1:0] rdata0,
    input  wire [`KPD_LDPC_BANKS*`KPD_LDPC_BEAT_LLRS*`KPD_LDPC_ACC_W-1:0] rdata1,
    input  wire [                                    `KPD_LDPC_BANKS-1:0] written0,
    input  wire [                                    `KPD_LDPC_BANKS-1:0] written1,
    output wire [                                   `KPD_LDPC_LOAD_W-1:0] ld_data
);

  localparam BANKS = `KPD_LDPC_BANKS;
  localparam LANES = `KPD_LDPC_BEAT_LLRS;
  localparam LLR_W = `KPD_LDPC_LLR_W;
  localparam ACC_W = `KPD_LDPC_ACC_W;
  localparam DATA_W = LANES * LLR_W;
  localparam ACC_WORD_W = LANES * ACC_W;
  localparam LOAD_W = `KPD_LDPC_LOAD_W;
  localparam BANK_SEL_W = 4;

  reg                  request_reg;
  reg                  buf_reg;
  reg [BANK_SEL_W-1:0] first_bank_reg;
  reg [    LOAD_W-1:0] data_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      request_reg <= 1'b0;
    end else begin
      request_reg <= ld_en;
    end
  end

  always @(posedge clk) begin
    if (ld_en) begin
      buf_reg        <= ld_buf;
      first_bank_reg <= ld_bank;
    end
  end

  // low 8 bits of every accumulator, zero for unwritten words
  wire    [BANKS*ACC_WORD_W-1:0] bank_data = buf_reg ? rdata1 : rdata0;
  wire    [           BANKS-1:0] bank_written = buf_reg ? written1 : written0;
  reg     [    BANKS*DATA_W-1:0] narrow;
  integer                        bank;
  integer                        lane;
  always @* begin
    for (bank = 0; bank < BANKS; bank = bank + 1) begin
      for (lane = 0; lane < LANES; lane = lane + 1) begin
        narrow[bank*DATA_W+lane*LLR_W+:LLR_W] = bank_written[bank] ?
            bank_data[bank*ACC_WORD_W+lane*ACC_W+:LLR_W] : {LLR_W{1'b0}};
      end
    end
  end

  // word w + m from bank (w + m) mod 16
  wire [2*BANKS*DATA_W-1:0] doubled = {narrow, narrow};

  always @(posedge clk) begin
    if (request_reg) data_reg <= doubled[first_bank_reg*DATA_W+:LOAD_W];
  end

  assign ld_data = data_reg;

endmodule
