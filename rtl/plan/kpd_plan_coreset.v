// CORESET words of the cell in pass 1 and the geometry fields of one CORESET
//
// The loader writes the four words of each of the BWP's three CORESETs as
// they arrive. We decode the CORESET that pass 1 is checking, and the group
// count and highest group come back through the caller's registers.
`include "kpd_defs.vh"

module kpd_plan_coreset (
    input  wire        clk,
    input  wire        word_we,
    input  wire [ 3:0] word_index,
    input  wire [31:0] word_data,
    input  wire [ 1:0] cs,
    input  wire [ 9:0] cell_id,
    input  wire [ 5:0] groups,
    input  wire [ 5:0] high_group,
    output wire [31:0] word0,
    output wire [31:0] word1,
    output wire [ 1:0] bundle_code,
    output wire [ 1:0] ilv_code,
    output wire [ 8:0] shift,
    output wire [ 3:0] qcl,
    output wire        dmrs_scrambled,
    output wire [ 1:0] duration,
    output wire        interleaved,
    output wire        basic_ok,
    output wire        bundle_ok,
    output wire [ 2:0] bundle,
    output wire [ 2:0] rows,
    output wire [15:0] nid,
    output wire [ 5:0] group_count,
    output wire [ 5:0] group_high
);

  localparam WORDS = 12;
  localparam WORD_SLOTS = 16;
  localparam LAST_RB = 10'd274;

  reg     [31:0] word_reg[0:WORDS-1];
  integer        index;

  always @(posedge clk) begin
    if (word_we) word_reg[word_index] <= word_data;
  end

  // the fourth CORESET slot reads as zero
  wire [WORD_SLOTS*32-1:0] words;

  genvar slot;
  generate
    for (slot = 0; slot < WORD_SLOTS; slot = slot + 1) begin : g_word
      if (slot < WORDS) begin : g_loaded
        assign words[slot*32+:32] = word_reg[slot];
      end else begin : g_empty
        assign words[slot*32+:32] = 32'd0;
      end
    end
  endgenerate

  // verilator lint_off UNUSEDSIGNAL
  // the other bits of these words are reserved
  wire [31:0] word2 = words[{cs, 2'd2}*32+:32];
  wire [31:0] word3 = words[{cs, 2'd3}*32+:32];
  // verilator lint_on UNUSEDSIGNAL

  // fields
  wire [44:0] bitmap = {word1[12:0], word0};
  wire [8:0] offset = word1[24:16];
  wire valid = word1[31];
  wire [16:0] dmrs = word3[16:0];
  wire [9:0] last_rb = {1'b0, offset} + {1'b0, high_group, 3'd0} - {3'd0, high_group, 1'b0} + 10'd5;

  assign word0 = words[{cs, 2'd0}*32+:32];
  assign word1 = words[{cs, 2'd1}*32+:32];
  assign bundle_code = word2[1:0];
  assign ilv_code = word2[3:2];
  assign shift = word2[16:8];
  assign qcl = word2[23:20];
  assign dmrs_scrambled = dmrs[16];
  assign duration = word1[27:26];
  assign interleaved = word1[28];

  // checks
  assign basic_ok = valid & (groups != 6'd0) & (duration != 2'd0) & (last_rb <= LAST_RB);
  assign bundle_ok = (duration == 2'd3) ? (bundle_code == 2'd1 || bundle_code == 2'd2) :
      (bundle_code == 2'd0 || bundle_code == 2'd2);
  assign bundle = (bundle_code == 2'd0) ? 3'd2 : (bundle_code == 2'd1) ? 3'd3 : 3'd6;
  assign rows = (ilv_code == 2'd0) ? 3'd2 : (ilv_code == 2'd1) ? 3'd3 : 3'd6;
  assign nid = dmrs[16] ? dmrs[15:0] : {6'd0, cell_id};

  // REG groups of the bitmap
  reg [5:0] count;
  reg [5:0] high;

  always @(*) begin
    count = 6'd0;
    high  = 6'd0;
    for (index = 0; index < 45; index = index + 1) begin
      count = count + {5'd0, bitmap[index]};
      if (bitmap[index]) high = index[5:0];
    end
  end

  assign group_count = count;
  assign group_high  = high;

endmodule
