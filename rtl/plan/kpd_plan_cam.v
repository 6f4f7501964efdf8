// Decode-key CAM of the planner, 64 entries
//
// A lookup registers the key, compares it with every valid entry in the next
// cycle and encodes the match a cycle later, so the answer comes three cycles
// after the request. Keys are unique, so the encoder is a plain OR tree.
`include "kpd_defs.vh"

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
    output reg              result_valid,
    output reg              result_hit,
    output reg  [      5:0] result_index
);

  localparam ENTRIES = 64;

  reg     [  KEY_W-1:0] key_mem         [0:ENTRIES-1];
  reg     [ENTRIES-1:0] valid_reg;
  reg     [  KEY_W-1:0] query_reg;
  reg                   query_valid_reg;
  reg     [ENTRIES-1:0] match_reg;
  reg                   match_valid_reg;
  reg     [        5:0] match_index;

  integer               entry;

  // key store
  always @(posedge clk) begin
    if (insert) key_mem[insert_index] <= insert_key;
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      valid_reg <= {ENTRIES{1'b0}};
    end else if (clear) begin
      valid_reg <= {ENTRIES{1'b0}};
    end else if (insert) begin
      valid_reg[insert_index] <= 1'b1;
    end
  end

  // compare
  always @(posedge clk) begin
    if (!rst_n) begin
      query_valid_reg <= 1'b0;
      match_valid_reg <= 1'b0;
      query_reg       <= {KEY_W{1'b0}};
      match_reg       <= {ENTRIES{1'b0}};
    end else begin
      query_valid_reg <= lookup;
      if (lookup) query_reg <= lookup_key;
      match_valid_reg <= query_valid_reg;
      for (entry = 0; entry < ENTRIES; entry = entry + 1) begin
        match_reg[entry] <= valid_reg[entry] & (key_mem[entry] == query_reg);
      end
    end
  end

  // encode
  always @(*) begin
    match_index = 6'd0;
    for (entry = 0; entry < ENTRIES; entry = entry + 1) begin
      match_index = match_index | ({6{match_reg[entry]}} & entry[5:0]);
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      result_valid <= 1'b0;
      result_hit   <= 1'b0;
      result_index <= 6'd0;
    end else begin
      result_valid <= match_valid_reg;
      result_hit   <= |match_reg;
      result_index <= match_index;
    end
  end

endmodule
