// Decode-key CAM of free answers, standing in for kpd_plan_cam in the proof
//
// The limit proof must hold whatever the CAM answers, so the result ports are
// left undriven and SymbiYosys takes them as free inputs every cycle. A hit
// may name any entry, and an answer may come at any time or never.
module kpd_plan_cam #(
    parameter KEY_W = 26
) (
    input  wire             clk,
    input  wire             rst_n,
    input  wire             clear,
    input  wire             lookup,
    input  wire [KEY_W-1:0] lookup_key,
    input  wire             insert,
    input  wire [      5:0] insert_index,
    input  wire [KEY_W-1:0] insert_key,
    output wire             result_valid,
    output wire             result_hit,
    output wire [      5:0] result_index
);

endmodule
