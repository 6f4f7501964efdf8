// Node kinds of the Fast-SSCL tree, from the frozen mask
//
// Every aligned block of the code gets its rate-0, rate-1, repetition and
// SPC flags, built bottom-up from its two halves and registered, since the
// mask is constant for a whole decode. The lookup port names the kind of
// one block, and the root port answers for block 0 straight from the mask
// so that a root node is known in the decoder's first cycle.
`include "kpd_defs.vh"

module kpd_scl_node (
    input  wire                         clk,
    input  wire [        `KPD_NMAX-1:0] frozen,
    input  wire [      `KPD_NLOG_W-1:0] root_level,
    input  wire [      `KPD_NLOG_W-1:0] look_level,
    input  wire [$clog2(`KPD_NMAX)-1:0] look_pos,
    output reg  [                  2:0] root_kind,
    output reg  [                  2:0] look_kind
);

  localparam NMAX = `KPD_NMAX;
  localparam LEVELS = $clog2(NMAX);
  localparam SPECIAL_LEVELS = 5;
  localparam FLAT_W = 2 * NMAX - 1;
  localparam LEVEL_W = `KPD_NLOG_W;

  // kinds, shared with kpd_scl_dec
  localparam [2:0] KIND_NONE = 3'd0;
  localparam [2:0] KIND_RATE0 = 3'd1;
  localparam [2:0] KIND_RATE1 = 3'd2;
  localparam [2:0] KIND_REP = 3'd3;
  localparam [2:0] KIND_SPC = 3'd4;
  localparam [2:0] KIND_LEAF = 3'd5;

  // level l block i at flat index 2 NMAX - (2 NMAX >> l) + i
  wire [FLAT_W-1:0] rate0;
  wire [FLAT_W-1:0] rate1;
  wire [FLAT_W-1:0] rep;
  wire [FLAT_W-1:0] spc;
  reg  [FLAT_W-1:0] rate0_reg;
  reg  [FLAT_W-1:0] rate1_reg;
  reg  [FLAT_W-1:0] rep_reg;
  reg  [FLAT_W-1:0] spc_reg;

  assign rate0[NMAX-1:0] = frozen;
  assign rate1[NMAX-1:0] = ~frozen;
  assign rep[NMAX-1:0]   = ~frozen;
  assign spc[NMAX-1:0]   = {NMAX{1'b0}};

  genvar level;
  genvar block;
  generate
    for (level = 1; level <= LEVELS; level = level + 1) begin : g_level
      localparam BASE = 2 * NMAX - ((2 * NMAX) >> level);
      localparam LOWER = 2 * NMAX - ((2 * NMAX) >> (level - 1));
      localparam BLOCKS = NMAX >> level;

      for (block = 0; block < BLOCKS; block = block + 1) begin : g_block
        assign rate0[BASE+block] = rate0[LOWER+2*block] & rate0[LOWER+2*block+1];
        if (level <= SPECIAL_LEVELS) begin : g_special
          wire left_rate0;
          wire left_rate1;
          wire right_rate1;
          wire right_rep;
          wire left_spc_pair;

          assign left_rate0 = rate0[LOWER+2*block];
          assign left_rate1 = rate1[LOWER+2*block];
          assign right_rate1 = rate1[LOWER+2*block+1];
          assign right_rep = rep[LOWER+2*block+1];
          assign left_spc_pair = (level == 2) ? rep[LOWER+2*block] : spc[LOWER+2*block];

          assign rate1[BASE+block] = left_rate1 & right_rate1;
          assign rep[BASE+block] = left_rate0 & right_rep;
          assign spc[BASE+block] = (level >= 2) & left_spc_pair & right_rate1;
        end else begin : g_plain
          assign rate1[BASE+block] = 1'b0;
          assign rep[BASE+block]   = 1'b0;
          assign spc[BASE+block]   = 1'b0;
        end
      end
    end
  endgenerate

  always @(posedge clk) begin
    rate0_reg <= rate0;
    rate1_reg <= rate1;
    rep_reg   <= rep;
    spc_reg   <= spc;
  end

  // kind by table order
  function [2:0] kind_of;
    input rate0_flag;
    input rate1_flag;
    input rep_flag;
    input spc_flag;
    input leaf_flag;
    begin
      if (rate0_flag) kind_of = KIND_RATE0;
      else if (leaf_flag) kind_of = KIND_LEAF;
      else if (rate1_flag) kind_of = KIND_RATE1;
      else if (rep_flag) kind_of = KIND_REP;
      else if (spc_flag) kind_of = KIND_SPC;
      else kind_of = KIND_NONE;
    end
  endfunction

  // block lookup
  integer look_index;
  reg [LEVELS-1:0] look_block;
  reg look_rate0;
  reg look_rate1;
  reg look_rep;
  reg look_spc;
  always @* begin
    look_rate0 = 1'b0;
    look_rate1 = 1'b0;
    look_rep   = 1'b0;
    look_spc   = 1'b0;
    look_block = {LEVELS{1'b0}};
    for (look_index = 0; look_index <= LEVELS; look_index = look_index + 1) begin
      if (look_level == look_index[LEVEL_W-1:0]) begin
        look_block = look_pos >> look_index;
        look_rate0 = rate0_reg[2*NMAX-(2*NMAX>>look_index)+look_block];
        look_rate1 = rate1_reg[2*NMAX-(2*NMAX>>look_index)+look_block];
        look_rep   = rep_reg[2*NMAX-(2*NMAX>>look_index)+look_block];
        look_spc   = spc_reg[2*NMAX-(2*NMAX>>look_index)+look_block];
      end
    end
    look_kind = kind_of(look_rate0, look_rate1, look_rep, look_spc, look_level == {LEVEL_W{1'b0}});
  end

  // root block, unregistered
  integer root_index;
  reg root_rate0;
  reg root_rate1;
  reg root_rep;
  reg root_spc;
  always @* begin
    root_rate0 = 1'b0;
    root_rate1 = 1'b0;
    root_rep   = 1'b0;
    root_spc   = 1'b0;
    for (root_index = 0; root_index <= LEVELS; root_index = root_index + 1) begin
      if (root_level == root_index[LEVEL_W-1:0]) begin
        root_rate0 = rate0[2*NMAX-(2*NMAX>>root_index)];
        root_rate1 = rate1[2*NMAX-(2*NMAX>>root_index)];
        root_rep   = rep[2*NMAX-(2*NMAX>>root_index)];
        root_spc   = spc[2*NMAX-(2*NMAX>>root_index)];
      end
    end
    root_kind = kind_of(root_rate0, root_rate1, root_rep, root_spc, 1'b0);
  end

endmodule
