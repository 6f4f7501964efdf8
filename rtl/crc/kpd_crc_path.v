// Deinterleaves one decoded path and forms its CRC syndrome and info bits.
//
// The path is held in a shift register and expanded 16 interleaver entries a
// cycle: entry t takes the next unused decision when its pattern value is
// selected for this K. The expanded vector is indexed by the distance from the
// end of c, which does not depend on K, so the syndrome uses fixed columns
// x^d mod g(x). The info bits are the same vector shifted right by 164 - K.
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

  `include "kpd_tab_crc.vh"
  `include "kpd_tab_ilv.vh"

  localparam CHUNK = 16;
  localparam CHUNKS = 11;
  localparam SPAN = CHUNK * CHUNKS;
  localparam COUNT_W = 5;
  localparam PREFIX_W = 4;
  localparam CHUNK_INDEX_W = 4;
  localparam CHUNK_SLOTS = 1 << CHUNK_INDEX_W;

  // syndrome column of entry t for syndrome bit b
  function [SPAN-1:0] syndrome_mask;
    input [4:0] bit_index;
    reg [ 8:0] entry;
    reg [ 7:0] distance;
    reg [23:0] column;
    begin
      syndrome_mask = {SPAN{1'b0}};
      for (entry = 9'd0; entry < `KPD_KMAX; entry = entry + 9'd1) begin
        distance = 8'd163 - kpd_tab_ilv(entry[7:0]);
        if (distance < 8'd24) column = 24'd1 << distance;
        else column = kpd_tab_crc_col(distance - 8'd24);
        syndrome_mask[entry[7:0]] = column[bit_index];
      end
    end
  endfunction

  // control
  reg                             busy_reg;
  reg     [    CHUNK_INDEX_W-1:0] chunk_reg;
  reg     [           CHUNKS-1:0] next_hot_reg;
  reg                             finish_reg;
  reg                             done_reg;

  // data
  reg     [        `KPD_KMAX-1:0] path_reg;
  reg     [             SPAN-1:0] expanded_reg;
  reg     [   CHUNK*PREFIX_W-1:0] prefix_reg;
  reg     [          COUNT_W-1:0] count_reg;
  reg     [                 23:0] syndrome_reg;
  reg     [        `KPD_AMAX-1:0] info_reg;

  wire    [             SPAN-1:0] select_span;
  wire    [CHUNK*CHUNK_SLOTS-1:0] select_padded;
  reg                             busy_next;
  reg     [    CHUNK_INDEX_W-1:0] chunk_next;
  wire    [    CHUNK_INDEX_W-1:0] lookahead_chunk;
  reg     [            CHUNK-1:0] next_select;
  reg     [   CHUNK*PREFIX_W-1:0] next_prefix;
  reg     [          COUNT_W-1:0] next_count;
  wire    [            CHUNK-1:0] current_select;
  wire    [            CHUNK-1:0] path_head;
  reg     [            CHUNK-1:0] chunk_bits;
  wire    [        `KPD_KMAX-1:0] position;
  wire    [                 23:0] syndrome_next;
  // The top 24 bits after the shift are parity, never used as info bits.
  /* verilator lint_off UNUSEDSIGNAL */
  wire    [        `KPD_KMAX-1:0] info_next;
  /* verilator lint_on UNUSEDSIGNAL */
  integer                         entry;

  assign select_span = {{(SPAN - `KPD_KMAX) {1'b0}}, select};

  // chunk counter
  always @* begin
    busy_next  = busy_reg;
    chunk_next = chunk_reg;
    if (start) begin
      busy_next  = 1'b1;
      chunk_next = {CHUNK_INDEX_W{1'b0}};
    end else if (busy_reg) begin
      chunk_next = chunk_reg + 1'b1;
      if (chunk_reg == CHUNKS - 1) busy_next = 1'b0;
    end
  end

  // The chunk counted next is decoded one cycle early into a one-hot select,
  // so that the counter does not sit in front of the select mux and popcount.
  assign lookahead_chunk = (busy_next && chunk_next != CHUNKS - 1) ? chunk_next + 1'b1 :
                           {CHUNK_INDEX_W{1'b0}};

  // prefix counts one chunk ahead
  always @* begin
    next_select = {CHUNK{1'b0}};
    for (entry = 0; entry < CHUNKS; entry = entry + 1) begin
      next_select = next_select | ({CHUNK{next_hot_reg[entry]}} & select_span[entry*CHUNK+:CHUNK]);
    end
  end

  always @* begin
    next_count = {COUNT_W{1'b0}};
    for (entry = 0; entry < CHUNK; entry = entry + 1) begin
      next_prefix[entry*PREFIX_W+:PREFIX_W] = next_count[PREFIX_W-1:0];
      next_count = next_count + {{(COUNT_W - 1) {1'b0}}, next_select[entry]};
    end
  end

  // expand one chunk from the head of the path
  // chunk_reg rests at 11 when idle, so the select is padded to 16 chunks
  assign select_padded = {{(CHUNK * CHUNK_SLOTS - SPAN) {1'b0}}, select_span};
  assign current_select = select_padded[chunk_reg*CHUNK+:CHUNK];
  assign path_head = path_reg[CHUNK-1:0];

  always @* begin
    for (entry = 0; entry < CHUNK; entry = entry + 1) begin
      chunk_bits[entry] = current_select[entry] & path_head[prefix_reg[entry*PREFIX_W+:PREFIX_W]];
    end
  end

  // interleaver position of every expanded entry
  genvar index;
  generate
    for (index = 0; index < `KPD_KMAX; index = index + 1) begin : g_position
      localparam [7:0] PATTERN = kpd_tab_ilv(index);
      assign position[PATTERN] = expanded_reg[index];
    end
  endgenerate

  generate
    for (index = 0; index < 24; index = index + 1) begin : g_syndrome
      localparam [SPAN-1:0] MASK = syndrome_mask(index[4:0]);
      assign syndrome_next[index] = ones[index] ^ (^(expanded_reg & MASK));
    end
  endgenerate

  assign info_next = position >> shift;

  always @(posedge clk) begin
    if (!rst_n) begin
      busy_reg     <= 1'b0;
      chunk_reg    <= {CHUNK_INDEX_W{1'b0}};
      next_hot_reg <= {{(CHUNKS - 1) {1'b0}}, 1'b1};
      finish_reg   <= 1'b0;
      done_reg     <= 1'b0;
    end else begin
      busy_reg     <= busy_next;
      chunk_reg    <= chunk_next;
      next_hot_reg <= {{(CHUNKS - 1) {1'b0}}, 1'b1} << lookahead_chunk;
      finish_reg   <= busy_reg & ~start & (chunk_reg == CHUNKS - 1);
      done_reg     <= finish_reg;
    end
  end

  always @(posedge clk) begin
    prefix_reg <= next_prefix;
    count_reg  <= next_count;
    if (start) path_reg <= bits;
    else if (busy_reg) path_reg <= path_reg >> count_reg;
    if (busy_reg) expanded_reg <= {chunk_bits, expanded_reg[SPAN-1:CHUNK]};
    if (finish_reg) begin
      syndrome_reg <= syndrome_next;
      info_reg     <= info_next[`KPD_AMAX-1:0];
    end
  end

  assign done     = done_reg;
  assign syndrome = syndrome_reg;
  assign info     = info_reg;

endmodule
