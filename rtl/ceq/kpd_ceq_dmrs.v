// DMRS Gold sequence of a PRB with a pipelined jump
//
// Each request forms c_init from the slot, symbol and N_ID, then walks both
// Gold registers to offset 1600 + 6n, two distance bits a stage: a stage
// picks one of four constant GF(2) matrices (I, M^a, M^2a, M^3a) by its bits.
// The matrices are built at elaboration by the constant functions below, so
// a new request is taken every cycle and the latency is fixed.
`include "kpd_ceq_defs.vh"

module kpd_ceq_dmrs (
    input  wire                         clk,
    input  wire                         rst_n,
    input  wire                         req_valid,
    input  wire [  `KPD_CEQ_SLOT_W-1:0] req_slot,
    input  wire [   `KPD_CEQ_SYM_W-1:0] req_symbol,
    input  wire [   `KPD_CEQ_NID_W-1:0] req_nid,
    input  wire [    `KPD_CEQ_RB_W-1:0] req_rb,
    output wire                         ref_valid,
    output wire [`KPD_CEQ_REF_BITS-1:0] ref_bits
);

  localparam GOLD_W = `KPD_CEQ_CINIT_W;
  localparam MAT_W = GOLD_W * GOLD_W;
  localparam JUMP_W = `KPD_CEQ_JUMP_W;
  localparam JUMP_STAGES = (JUMP_W + 1) / 2;
  localparam SLOT_FACTOR_W = 11;
  localparam PROD_W = GOLD_W - 17;
  localparam [JUMP_W-1:0] GOLD_NC = `KPD_CEQ_GOLD_NC;

  // feedback taps of x(n+31) among x(n) .. x(n+3)
  localparam [3:0] X1_TAPS = 4'b1001;
  localparam [3:0] X2_TAPS = 4'b1111;

  // Matrices are stored a column a word: column k is the image of unit
  // vector k, at bits [GOLD_W*k +: GOLD_W].
  function [GOLD_W-1:0] gold_apply;
    input [MAT_W-1:0] mat;
    input [GOLD_W-1:0] vec;
    integer k;
    begin
      gold_apply = {GOLD_W{1'b0}};
      for (k = 0; k < GOLD_W; k = k + 1) begin
        if (vec[k]) gold_apply = gold_apply ^ mat[GOLD_W*k+:GOLD_W];
      end
    end
  endfunction

  function [MAT_W-1:0] gold_mul;
    input [MAT_W-1:0] left;
    input [MAT_W-1:0] right;
    integer k;
    begin
      for (k = 0; k < GOLD_W; k = k + 1) begin
        gold_mul[GOLD_W*k+:GOLD_W] = gold_apply(left, right[GOLD_W*k+:GOLD_W]);
      end
    end
  endfunction

  // one step of the register, then 2^log2_dist steps by squaring
  function [MAT_W-1:0] gold_power;
    input [3:0] taps;
    input integer log2_dist;
    integer k;
    reg [GOLD_W-1:0] unit;
    begin
      for (k = 0; k < GOLD_W; k = k + 1) begin
        unit = {GOLD_W{1'b0}};
        unit[k] = 1'b1;
        gold_power[GOLD_W*k+:GOLD_W] = {^(unit[3:0] & taps), unit[GOLD_W-1:1]};
      end
      for (k = 0; k < log2_dist; k = k + 1) gold_power = gold_mul(gold_power, gold_power);
    end
  endfunction

  // request fields
  reg                       s0_valid_reg;
  reg  [ SLOT_FACTOR_W-1:0] s0_slot_factor_reg;
  reg  [        PROD_W-1:0] s0_nid_factor_reg;
  reg  [`KPD_CEQ_NID_W-1:0] s0_nid_reg;
  reg  [        JUMP_W-1:0] s0_dist_reg;
  wire [        JUMP_W-1:0] jump_distance;

  // c_init
  reg                       s1_valid_reg;
  reg  [        GOLD_W-1:0] s1_cinit_reg;
  reg  [        JUMP_W-1:0] s1_dist_reg;
  wire [        PROD_W-1:0] cinit_prod;

  // jump stages, index 0 is the c_init stage
  wire [     JUMP_STAGES:0] jump_valid;
  wire [        GOLD_W-1:0] jump_x1            [0:JUMP_STAGES];
  wire [        GOLD_W-1:0] jump_x2            [0:JUMP_STAGES];
  wire [        JUMP_W-1:0] jump_dist          [0:JUMP_STAGES];

  // RB indices reach 4,369, so the distance fits 15 bits
  assign jump_distance = GOLD_NC + 15'd6 * {2'd0, req_rb};

  always @(posedge clk) begin
    if (!rst_n) begin
      s0_valid_reg <= 1'b0;
    end else begin
      s0_valid_reg <= req_valid;
    end
  end

  always @(posedge clk) begin
    if (req_valid) begin
      s0_slot_factor_reg <= 11'd14 * {4'd0, req_slot} + {7'd0, req_symbol} + 11'd1;
      s0_nid_factor_reg  <= {req_nid[PROD_W-2:0], 1'b1};
      s0_nid_reg         <= req_nid;
      s0_dist_reg        <= jump_distance;
    end
  end

  // Only bits 30:17 of the product term survive the mod 2^31, and 2 N_ID
  // fills bits 16:0, so c_init needs no adder.
  assign cinit_prod = s0_slot_factor_reg * s0_nid_factor_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      s1_valid_reg <= 1'b0;
    end else begin
      s1_valid_reg <= s0_valid_reg;
    end
  end

  always @(posedge clk) begin
    if (s0_valid_reg) begin
      s1_cinit_reg <= {cinit_prod, s0_nid_reg, 1'b0};
      s1_dist_reg  <= s0_dist_reg;
    end
  end

  assign jump_valid[0] = s1_valid_reg;
  assign jump_x1[0] = {{(GOLD_W - 1) {1'b0}}, 1'b1};
  assign jump_x2[0] = s1_cinit_reg;
  assign jump_dist[0] = s1_dist_reg;

  genvar stage;
  generate
    for (stage = 0; stage < JUMP_STAGES; stage = stage + 1) begin : g_jump
      localparam [MAT_W-1:0] X1_ONE = gold_power(X1_TAPS, 2 * stage);
      localparam [MAT_W-1:0] X1_TWO = gold_mul(X1_ONE, X1_ONE);
      localparam [MAT_W-1:0] X1_THREE = gold_mul(X1_TWO, X1_ONE);
      localparam [MAT_W-1:0] X2_ONE = gold_power(X2_TAPS, 2 * stage);
      localparam [MAT_W-1:0] X2_TWO = gold_mul(X2_ONE, X2_ONE);
      localparam [MAT_W-1:0] X2_THREE = gold_mul(X2_TWO, X2_ONE);

      wire [       1:0] dist_bits;
      reg               valid_reg;
      reg  [GOLD_W-1:0] x1_reg;
      reg  [GOLD_W-1:0] x2_reg;
      reg  [JUMP_W-1:0] dist_reg;
      reg  [GOLD_W-1:0] x1_next;
      reg  [GOLD_W-1:0] x2_next;

      // the top stage of an odd distance width has one bit
      if (2 * stage + 1 < JUMP_W) begin : g_pair
        assign dist_bits = jump_dist[stage][2*stage+:2];
      end else begin : g_single
        assign dist_bits = {1'b0, jump_dist[stage][2*stage]};
      end

      always @* begin
        case (dist_bits)
          2'd1: begin
            x1_next = gold_apply(X1_ONE, jump_x1[stage]);
            x2_next = gold_apply(X2_ONE, jump_x2[stage]);
          end
          2'd2: begin
            x1_next = gold_apply(X1_TWO, jump_x1[stage]);
            x2_next = gold_apply(X2_TWO, jump_x2[stage]);
          end
          2'd3: begin
            x1_next = gold_apply(X1_THREE, jump_x1[stage]);
            x2_next = gold_apply(X2_THREE, jump_x2[stage]);
          end
          default: begin
            x1_next = jump_x1[stage];
            x2_next = jump_x2[stage];
          end
        endcase
      end

      always @(posedge clk) begin
        if (!rst_n) begin
          valid_reg <= 1'b0;
        end else begin
          valid_reg <= jump_valid[stage];
        end
      end

      always @(posedge clk) begin
        if (jump_valid[stage]) begin
          x1_reg   <= x1_next;
          x2_reg   <= x2_next;
          dist_reg <= jump_dist[stage];
        end
      end

      assign jump_valid[stage+1] = valid_reg;
      assign jump_x1[stage+1] = x1_reg;
      assign jump_x2[stage+1] = x2_reg;
      assign jump_dist[stage+1] = dist_reg;
    end
  endgenerate

  assign ref_valid = jump_valid[JUMP_STAGES];
  assign ref_bits  = jump_x1[JUMP_STAGES][`KPD_CEQ_REF_BITS-1:0] ^
                     jump_x2[JUMP_STAGES][`KPD_CEQ_REF_BITS-1:0];

endmodule
