// Abstract path check of free latency and result, standing in for kpd_crc_path
//
// It holds the ports of kpd_crc_path. After a start it works for any number
// of cycles and then loads a free syndrome and free info bits into its output
// registers, with done one cycle later, as the real unit does. The proof
// leaves the free values undriven. In simulation the syndrome is often zero
// in its top byte with an RNTI value from 0 to 5, so paths match often.
`include "kpd_defs.vh"

module kpd_crc_path (
    input  wire                 clk,
    input  wire                 rst_n,
    input  wire                 start,
    input  wire [`KPD_KMAX-1:0] bits,
    input  wire [`KPD_KMAX-1:0] select,
    input  wire [ `KPD_K_W-1:0] shift,
    input  wire [         23:0] ones,
    output wire                 done,
    output wire [         23:0] syndrome,
    output wire [`KPD_AMAX-1:0] info
);

  reg                 busy_reg;
  reg                 done_reg;
  reg [         23:0] syndrome_reg;
  reg [`KPD_AMAX-1:0] info_reg;

  // free latency and result
  wire                finish;
  wire [        23:0] syndrome_free;
  wire [`KPD_AMAX-1:0] info_free;
`ifndef FORMAL
  reg                 finish_random;
  reg [         23:0] syndrome_random;
  reg [`KPD_AMAX-1:0] info_random;
  always @(posedge clk) begin
    finish_random <= ($urandom % 4) == 0;
    syndrome_random <= ($urandom % 2) ? {8'd0, 16'($urandom % 6)} :
        {($urandom % 4) == 0 ? 8'd0 : 8'(1 + $urandom % 255),
         ($urandom % 2) ? 16'($urandom % 6) : 16'($urandom)};
    info_random <= ($urandom % 2) ? {{(`KPD_AMAX - 12) {1'b0}}, 12'($urandom)} :
        {5{$urandom}};
  end
  assign finish = finish_random;
  assign syndrome_free = syndrome_random;
  assign info_free = info_random;
`endif

  always @(posedge clk) begin
    if (!rst_n) begin
      busy_reg <= 1'b0;
      done_reg <= 1'b0;
    end else begin
      done_reg <= busy_reg & ~start & finish;
      if (start) busy_reg <= 1'b1;
      else if (finish) busy_reg <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if (busy_reg & ~start & finish) begin
      syndrome_reg <= syndrome_free;
      info_reg <= info_free;
    end
  end

  assign done = done_reg;
  assign syndrome = syndrome_reg;
  assign info = info_reg;

  wire unused_inputs = ^{bits, select, shift, ones};

endmodule
