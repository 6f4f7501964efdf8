// Single-port RAM stand-in for the rx proof
//
// The proof follows buffer control only, so read data is left undriven and
// is a free input every cycle. The simulator bench uses the real RAM.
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

endmodule
