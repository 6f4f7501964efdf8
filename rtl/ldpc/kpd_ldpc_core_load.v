// kpd_ldpc_core column loader
//
// One column a cycle, columns 0 to ncols - 1, from the cycle after start.
// L0 requests words w..w+15 (w = q0 / 32, q0 the compressed index of lane
// 0) for columns 2 and up; L1 forms the lane masks; L2 takes ld_data (two
// cycles after the request) and shifts it by q0 mod 32 LLRs; L3 forms the
// APP values: punctured columns 0, filler +511, index at or past lim 0,
// else the LLR sign-extended. ld_done pulses with the last column in L3.
`include "kpd_ldpc_defs.vh"

module kpd_ldpc_core_load #(
    parameter LANES = 384
) (
    input  wire                   clk,
    input  wire                   rst_n,
    input  wire                   start,
    input  wire                   bg,
    input  wire [            8:0] zc,
    input  wire [           13:0] kprime,
    input  wire [           13:0] filler,
    input  wire [           15:0] lim,
    input  wire [            6:0] ncols,
    output wire                   ld_en,
    output wire [            9:0] ld_word,
    input  wire [           4095:0] ld_data,
    output reg                    ld_done,
    output wire                   busy,
    output wire                   l3_valid,
    output wire [            6:0] l3_col,
    output wire [ LANES*10-1:0]   l3_data
);

  reg        active;
  reg [ 6:0] col;
  reg [15:0] q0;

  reg        l1_valid, l2_valid, l3_valid_q;
  reg        l1_punct, l2_punct, l3_punct;
  reg        l1_last, l2_last;
  reg [ 6:0] l1_col, l2_col, l3_col_q;
  reg [ 4:0] l1_o, l2_o;
  reg signed [17:0] l1_tlim, l1_tfill;
  reg [LANES-1:0] l2_zmask, l2_fmask, l3_zmask, l3_fmask;
  reg [LANES*8-1:0] l3_llr;

  wire [6:0] kg    = bg ? 7'd10 : 7'd22;
  wire       punct = (col < 7'd2);
  wire [15:0] kp2z = {2'b00, kprime} - {6'd0, zc, 1'b0};

  assign ld_en   = active & ~punct;
  assign ld_word = q0[14:5];
  assign busy    = active | l1_valid | l2_valid | l3_valid_q;

  always @(posedge clk) begin
    if (!rst_n) begin
      active <= 1'b0;
      col    <= 7'd0;
      q0     <= 16'd0;
    end else if (start) begin
      active <= 1'b1;
      col    <= 7'd0;
      q0     <= 16'd0;
    end else if (active) begin
      col <= col + 7'd1;
      if (col == ncols - 7'd1) active <= 1'b0;
      if (!punct) q0 <= q0 + {7'd0, zc} - ((col + 7'd1 == kg) ? {2'b00, filler} : 16'd0);
    end
  end

  // L0 -> L1
  always @(posedge clk) begin
    if (!rst_n) l1_valid <= 1'b0;
    else l1_valid <= active;
    l1_punct <= punct;
    l1_last  <= (col == ncols - 7'd1);
    l1_col   <= col;
    l1_o     <= q0[4:0];
    l1_tlim  <= $signed({2'b00, lim}) - $signed({2'b00, q0});
    l1_tfill <= (col < kg) ? ($signed({2'b00, kp2z}) - $signed({2'b00, q0})) : 18'sd4095;
  end

  // L1 -> L2: lane masks
  integer l;
  reg [LANES-1:0] zmask_c, fmask_c;
  reg signed [17:0] lane_s;
  always @(*) begin
    for (l = 0; l < LANES; l = l + 1) begin
      lane_s     = l[17:0];
      zmask_c[l] = (lane_s >= l1_tlim);
      fmask_c[l] = (lane_s >= l1_tfill);
    end
  end

  always @(posedge clk) begin
    if (!rst_n) l2_valid <= 1'b0;
    else l2_valid <= l1_valid;
    l2_punct <= l1_punct;
    l2_last  <= l1_last;
    l2_col   <= l1_col;
    l2_o     <= l1_o;
    l2_zmask <= zmask_c;
    l2_fmask <= fmask_c;
  end

  // L2 -> L3: data arrives, shift by o LLRs
  /* verilator lint_off UNUSEDSIGNAL */
  wire [4095:0] shifted = ld_data >> ({l2_o, 3'd0});
  /* verilator lint_on UNUSEDSIGNAL */
  always @(posedge clk) begin
    if (!rst_n) begin
      l3_valid_q <= 1'b0;
      ld_done    <= 1'b0;
    end else begin
      l3_valid_q <= l2_valid;
      ld_done    <= l2_valid & l2_last;
    end
    l3_punct <= l2_punct;
    l3_col_q <= l2_col;
    l3_zmask <= l2_zmask;
    l3_fmask <= l2_fmask;
    l3_llr   <= shifted[LANES*8-1:0];
  end

  // L3: APP values
  genvar g;
  generate
    for (g = 0; g < LANES; g = g + 1) begin : g_lane
      wire [7:0] llr = l3_llr[g*8+:8];
      assign l3_data[g*10+:10] = l3_punct ? 10'd0 :
                                 l3_fmask[g] ? 10'd511 :
                                 l3_zmask[g] ? 10'd0 : {{2{llr[7]}}, llr};
    end
  endgenerate

  assign l3_valid = l3_valid_q;
  assign l3_col   = l3_col_q;

endmodule
