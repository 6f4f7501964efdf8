// Single-port RAM wrapper, one-cycle read latency
//
// Behavioural array by default. With KPD_MACROS defined the known shapes map
// onto the ASAP7 fake RAM macros, banked on the high address bits. The macros
// have no write mask, so every write is a whole word.
module kpd_ram_sp #(
    parameter DEPTH  = 256,
    parameter WIDTH  = 32,
    parameter ADDR_W = 8
) (
    input  wire              clk,
    input  wire              en,
    input  wire              we,
    input  wire [ADDR_W-1:0] addr,
    input  wire [ WIDTH-1:0] wdata,
    output wire [ WIDTH-1:0] rdata
);

`ifdef KPD_MACROS
  localparam MACRO_DEPTH = (DEPTH == 2048 && WIDTH <= 39) ? 2048 : 256;
  localparam MACRO_WIDTH = (DEPTH == 2048 && WIDTH <= 39) ? 39 :
                           (WIDTH <= 32) ? 32 : (WIDTH <= 64) ? 64 : 128;
  localparam MACRO_ADDR_W = (MACRO_DEPTH == 2048) ? 11 : 8;
  localparam BANKS = DEPTH / MACRO_DEPTH;
  localparam BANK_W = (BANKS > 1) ? ADDR_W - MACRO_ADDR_W : 1;

  wire [MACRO_WIDTH*BANKS-1:0] bank_rdata;
  wire [      MACRO_WIDTH-1:0] macro_wdata;
  reg  [           BANK_W-1:0] bank_sel_reg;

  assign macro_wdata = {{(MACRO_WIDTH - WIDTH) {1'b0}}, wdata};

  genvar bank;
  generate
    for (bank = 0; bank < BANKS; bank = bank + 1) begin : g_bank
      wire bank_en;
      if (BANKS > 1) begin : g_sel
        assign bank_en = en & (addr[ADDR_W-1:MACRO_ADDR_W] == bank);
      end else begin : g_one
        assign bank_en = en;
      end
      if (MACRO_DEPTH == 2048) begin : g_m2048x39
        fakeram7_2048x39 u_macro (
            .clk   (clk),
            .ce_in (bank_en),
            .we_in (we),
            .addr_in(addr[MACRO_ADDR_W-1:0]),
            .wd_in (macro_wdata),
            .rd_out(bank_rdata[bank*MACRO_WIDTH+:MACRO_WIDTH])
        );
      end else if (MACRO_WIDTH == 32) begin : g_m256x32
        fakeram7_256x32 u_macro (
            .clk   (clk),
            .ce_in (bank_en),
            .we_in (we),
            .addr_in(addr[MACRO_ADDR_W-1:0]),
            .wd_in (macro_wdata),
            .rd_out(bank_rdata[bank*MACRO_WIDTH+:MACRO_WIDTH])
        );
      end else if (MACRO_WIDTH == 64) begin : g_m256x64
        fakeram_256x64 u_macro (
            .clk   (clk),
            .ce_in (bank_en),
            .we_in (we),
            .addr_in(addr[MACRO_ADDR_W-1:0]),
            .wd_in (macro_wdata),
            .rd_out(bank_rdata[bank*MACRO_WIDTH+:MACRO_WIDTH])
        );
      end else begin : g_m256x128
        fakeram_256x128 u_macro (
            .clk   (clk),
            .ce_in (bank_en),
            .we_in (we),
            .addr_in(addr[MACRO_ADDR_W-1:0]),
            .wd_in (macro_wdata),
            .rd_out(bank_rdata[bank*MACRO_WIDTH+:MACRO_WIDTH])
        );
      end
    end
  endgenerate

  generate
    if (BANKS > 1) begin : g_bank_sel
      always @(posedge clk) begin
        if (en) bank_sel_reg <= addr[ADDR_W-1:MACRO_ADDR_W];
      end

      assign rdata = bank_rdata[bank_sel_reg*MACRO_WIDTH+:WIDTH];
    end else begin : g_no_sel
      always @(posedge clk) bank_sel_reg <= 1'b0;

      assign rdata = bank_rdata[WIDTH-1:0];
    end
  endgenerate
`else
  reg [WIDTH-1:0] mem     [0:DEPTH-1];
  reg [WIDTH-1:0] rdata_reg;

  always @(posedge clk) begin
    if (en) begin
      if (we) mem[addr] <= wdata;
      rdata_reg <= mem[addr];
    end
  end

  assign rdata = rdata_reg;
`endif

endmodule
