// Gold sequence of TS 38.211 section 5.2.1, sixteen bits a cycle
//
// A load puts both shift registers at step 1600 (x1 from a constant, x2 from
// the warm-up matrix applied to init). Every step then advances them by
// sixteen, and seq holds c(i) to c(i+15) of the current position.
`include "kpd_defs.vh"

module kpd_gold (
    input  wire        clk,
    input  wire        rst_n,
    input  wire        load,
    input  wire [30:0] init,
    input  wire        step,
    output wire [15:0] seq
);

  `include "kpd_tab_gold.vh"

  localparam STEP = 16;

  reg     [30:0] x1_reg;
  reg     [30:0] x2_reg;
  reg     [30:0] x1_next;
  reg     [30:0] x2_next;

  integer        bit_idx;

  // x1(n+31) = x1(n+3) + x1(n), x2(n+31) = x2(n+3) + x2(n+2) + x2(n+1) + x2(n)
  always @* begin
    x1_next = {{STEP{1'b0}}, x1_reg[30:STEP]};
    x2_next = {{STEP{1'b0}}, x2_reg[30:STEP]};
    for (bit_idx = 0; bit_idx < STEP; bit_idx = bit_idx + 1) begin
      x1_next[31-STEP+bit_idx] = x1_reg[bit_idx+3] ^ x1_reg[bit_idx];
      x2_next[31-STEP+bit_idx] = x2_reg[bit_idx+3] ^ x2_reg[bit_idx+2] ^ x2_reg[bit_idx+1] ^
                                 x2_reg[bit_idx];
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      x1_reg <= 31'd0;
      x2_reg <= 31'd0;
    end else if (load) begin
      x1_reg <= `KPD_GOLD_X1_WARM;
      x2_reg <= kpd_tab_gold_x2(init);
    end else if (step) begin
      x1_reg <= x1_next;
      x2_reg <= x2_next;
    end
  end

  assign seq = x1_reg[STEP-1:0] ^ x2_reg[STEP-1:0];

endmodule
