// COMMIT copy of one cell's 256 words from the shadow to the active bank
//
// Copies wait in a pending mask and run one at a time. A cell's copy starts
// only once the planner has finished every earlier request of the cell. The
// tick unit offers a request as soon as no copy of its cells waits for such an
// earlier request, and from then on the pending copies of its cells are armed:
// they start ahead of every other copy, and the planner loads each cell only
// after its copy has ended. Shadow reads stream one word a cycle. A word that
// cannot be written because the active port is taken parks in a hold
// register. The next shadow read is issued only while nothing is parked, so
// the hold and a read in flight are never both occupied.
`include "kpd_defs.vh"

module kpd_cfg_copy (
    input  wire                       clk,
    input  wire                       rst_n,
    input  wire [     `KPD_CELLS-1:0] copy_request,
    input  wire [     `KPD_CELLS-1:0] head_cells,
    input  wire [     `KPD_CELLS-1:0] offer_cells,
    input  wire [     `KPD_CELLS-1:0] planned_cells,
    input  wire                       act_port_busy,
    output wire [     `KPD_CELLS-1:0] copy_cells,
    output wire [     `KPD_CELLS-1:0] copy_done,
    output wire [     `KPD_CELLS-1:0] held_cells,
    output wire [     `KPD_CELLS-1:0] wait_cells,
    output wire                       sh_rd_en,
    output wire [`KPD_CFG_ADDR_W-1:0] sh_rd_addr,
    input  wire [               31:0] sh_rdata,
    output wire                       act_wr_en,
    output wire [`KPD_CFG_ADDR_W-1:0] act_wr_addr,
    output wire [               31:0] act_wr_data
);

  localparam WORD_W = 8;
  localparam [WORD_W:0] WORDS = `KPD_CFG_WORDS;
  localparam [WORD_W-1:0] LAST_WORD = WORDS[WORD_W-1:0] - 1'b1;

  reg  [ `KPD_CELLS-1:0] pending_reg;
  reg  [ `KPD_CELLS-1:0] armed_reg;
  reg                    running_reg;
  reg  [`KPD_CELL_W-1:0] cell_reg;
  reg  [       WORD_W:0] rd_word_reg;
  reg  [     WORD_W-1:0] wr_word_reg;
  reg                    flight_reg;
  reg                    hold_valid_reg;
  reg  [           31:0] hold_data_reg;

  wire                   word_ready;
  wire                   write_now;
  wire                   hold_next;
  wire                   last_write;
  wire                   start;
  wire [ `KPD_CELLS-1:0] held;
  wire [ `KPD_CELLS-1:0] startable;
  wire [ `KPD_CELLS-1:0] urgent;
  wire [ `KPD_CELLS-1:0] preferred;
  wire [ `KPD_CELLS-1:0] choice;
  reg  [`KPD_CELL_W-1:0] start_cell;
  wire [ `KPD_CELLS-1:0] start_onehot;
  wire [ `KPD_CELLS-1:0] running_onehot;

  // next cell: armed copies, then the oldest queued request, lowest index first
  assign held      = pending_reg & planned_cells & ~armed_reg;
  assign startable = pending_reg & ~held;
  assign urgent    = startable & armed_reg;
  assign preferred = startable & head_cells;
  assign choice    = (|urgent) ? urgent : ((|preferred) ? preferred : startable);

  integer cell_index;

  always @* begin
    start_cell = {`KPD_CELL_W{1'b0}};
    for (cell_index = `KPD_CELLS - 1; cell_index >= 0; cell_index = cell_index - 1) begin
      if (choice[cell_index]) start_cell = cell_index[`KPD_CELL_W-1:0];
    end
  end

  assign start = ~running_reg & (|startable);
  assign start_onehot   = start ? ({{(`KPD_CELLS - 1) {1'b0}}, 1'b1} << start_cell) : {`KPD_CELLS{1'b0}};
  assign running_onehot = running_reg ? ({{(`KPD_CELLS - 1) {1'b0}}, 1'b1} << cell_reg) : {`KPD_CELLS{1'b0}};

  // word pipeline: shadow read, optional hold, active write
  assign word_ready = hold_valid_reg | flight_reg;
  assign write_now = word_ready & ~act_port_busy;
  assign hold_next = word_ready & act_port_busy;
  assign last_write = write_now & (wr_word_reg == LAST_WORD);

  assign sh_rd_en = running_reg & ~rd_word_reg[WORD_W] & ~hold_next;
  assign sh_rd_addr = {cell_reg, rd_word_reg[WORD_W-1:0]};
  assign act_wr_en = write_now;
  assign act_wr_addr = {cell_reg, wr_word_reg};
  assign act_wr_data = hold_valid_reg ? hold_data_reg : sh_rdata;

  always @(posedge clk) begin
    if (!rst_n) begin
      pending_reg    <= {`KPD_CELLS{1'b0}};
      armed_reg      <= {`KPD_CELLS{1'b0}};
      running_reg    <= 1'b0;
      cell_reg       <= {`KPD_CELL_W{1'b0}};
      rd_word_reg    <= {(WORD_W + 1) {1'b0}};
      wr_word_reg    <= {WORD_W{1'b0}};
      flight_reg     <= 1'b0;
      hold_valid_reg <= 1'b0;
    end else begin
      pending_reg <= (pending_reg & ~start_onehot) | copy_request;
      armed_reg   <= (armed_reg | (offer_cells & pending_reg)) & ~start_onehot;
      flight_reg  <= sh_rd_en;
      if (start) begin
        running_reg <= 1'b1;
        cell_reg    <= start_cell;
        rd_word_reg <= {(WORD_W + 1) {1'b0}};
        wr_word_reg <= {WORD_W{1'b0}};
      end else if (last_write) begin
        running_reg <= 1'b0;
      end
      if (sh_rd_en) rd_word_reg <= rd_word_reg + 1'b1;
      if (write_now) wr_word_reg <= wr_word_reg + 1'b1;
      hold_valid_reg <= hold_next;
    end
  end

  // park a word that arrives while the active port is taken
  always @(posedge clk) begin
    if (flight_reg && act_port_busy) hold_data_reg <= sh_rdata;
  end

  assign copy_cells = pending_reg | running_onehot;
  assign copy_done  = last_write ? running_onehot : {`KPD_CELLS{1'b0}};
  assign held_cells = held;
  assign wait_cells = armed_reg | running_onehot;

endmodule
