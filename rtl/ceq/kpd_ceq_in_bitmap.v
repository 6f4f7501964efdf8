// Per-cell bitmaps of the PRBs sent in the current symbol, with the lowest-clear-PRB finder
//
// The framing stage sets a PRB's bit when it releases the PRB and clears a
// cell's bitmap at a run start of another symbol and after a tlast beat. The
// copy check reads one bit two beats ahead of the framing stage. The finder
// of a close marker splits the bitmap into 16-bit chunks in the request
// cycle and picks the lowest chunk with a clear bit in the next.
`include "kpd_ceq_defs.vh"

module kpd_ceq_in_bitmap #(
    parameter TAG_W = 3
) (
    input  wire                       clk,
    input  wire                       rst_n,
    input  wire                       set_valid,
    input  wire [`KPD_CEQ_CELL_W-1:0] set_cell,
    input  wire [ `KPD_CEQ_PRB_W-1:0] set_prb,
    input  wire                       start_clear,
    input  wire                       last_clear,
    input  wire [`KPD_CEQ_CELL_W-1:0] clear_cell,
    input  wire [`KPD_CEQ_CELL_W-1:0] read_cell,
    input  wire [ `KPD_CEQ_PRB_W-1:0] read_prb,
    output wire                       read_bit,
    input  wire                       find_valid,
    input  wire [          TAG_W-1:0] find_tag,
    output wire                       found_valid,
    output wire [          TAG_W-1:0] found_tag,
    output wire                       found_zero_valid,
    output wire [ `KPD_CEQ_PRB_W-1:0] found_prb
);

  localparam CELLS = `KPD_CEQ_CELLS;
  localparam CELL_W = `KPD_CEQ_CELL_W;
  localparam PRB_W = `KPD_CEQ_PRB_W;
  localparam NPRB = `KPD_CEQ_NPRB;
  localparam CHUNK = 16;
  localparam CHUNK_W = 4;
  localparam CHUNKS = (NPRB + CHUNK - 1) / CHUNK;
  localparam PAD_W = CHUNKS * CHUNK;

  reg [NPRB-1:0] map_reg[0:CELLS-1];

  integer cell_index;

  always @(posedge clk) begin
    if (!rst_n) begin
      for (cell_index = 0; cell_index < CELLS; cell_index = cell_index + 1)
      map_reg[cell_index] <= {NPRB{1'b0}};
    end else begin
      for (cell_index = 0; cell_index < CELLS; cell_index = cell_index + 1) begin
        if (clear_cell == cell_index[CELL_W-1:0] && (last_clear || start_clear)) begin
          // a tlast beat that also starts a run never releases a PRB
          map_reg[cell_index] <= {NPRB{1'b0}};
        end else if (set_valid && set_cell == cell_index[CELL_W-1:0]) begin
          map_reg[cell_index][set_prb] <= 1'b1;
        end
      end
    end
  end

  // Only the clears of the framing stage are forwarded. A bit that the
  // framing stage sets in this cycle belongs to a PRB two beats older than
  // the one read, which is never the same PRB of a whole run.
  // The map is read padded with zeros to every PRB index, so a PRB past the
  // carrier reads as clear.
  localparam READ_W = 1 << PRB_W;

  wire [READ_W-1:0] read_map = {{(READ_W - NPRB) {1'b0}}, map_reg[read_cell]};

  assign read_bit = read_map[read_prb] & ~((last_clear | start_clear) & (clear_cell == read_cell));

  // finder stage 1: lowest clear bit of every chunk
  wire [PAD_W-1:0] find_map = {{(PAD_W - NPRB) {1'b1}}, map_reg[clear_cell] & {NPRB{~start_clear}}};
  reg [CHUNKS-1:0] chunk_open;
  reg [CHUNK_W-1:0] chunk_low[0:CHUNKS-1];
  integer chunk;
  integer bit_index;

  always @(*) begin
    for (chunk = 0; chunk < CHUNKS; chunk = chunk + 1) begin
      chunk_open[chunk] = ~&find_map[chunk*CHUNK+:CHUNK];
      chunk_low[chunk]  = {CHUNK_W{1'b0}};
      for (bit_index = CHUNK - 1; bit_index >= 0; bit_index = bit_index - 1) begin
        if (!find_map[chunk*CHUNK+bit_index]) chunk_low[chunk] = bit_index[CHUNK_W-1:0];
      end
    end
  end

  reg               find_valid_reg;
  reg [  TAG_W-1:0] find_tag_reg;
  reg [ CHUNKS-1:0] chunk_open_reg;
  reg [CHUNK_W-1:0] chunk_low_reg  [0:CHUNKS-1];

  always @(posedge clk) begin
    if (!rst_n) find_valid_reg <= 1'b0;
    else find_valid_reg <= find_valid;
  end

  always @(posedge clk) begin
    if (find_valid) begin
      find_tag_reg   <= find_tag;
      chunk_open_reg <= chunk_open;
      for (chunk = 0; chunk < CHUNKS; chunk = chunk + 1) chunk_low_reg[chunk] <= chunk_low[chunk];
    end
  end

  // finder stage 2: lowest chunk with a clear bit
  reg [PRB_W-1:0] lowest;

  always @(*) begin
    lowest = {PRB_W{1'b0}};
    for (chunk = CHUNKS - 1; chunk >= 0; chunk = chunk - 1) begin
      if (chunk_open_reg[chunk]) begin
        lowest = {chunk[PRB_W-CHUNK_W-1:0], chunk_low_reg[chunk]};
      end
    end
  end

  assign found_valid      = find_valid_reg;
  assign found_tag        = find_tag_reg;
  assign found_zero_valid = |chunk_open_reg;
  assign found_prb        = lowest;

endmodule
