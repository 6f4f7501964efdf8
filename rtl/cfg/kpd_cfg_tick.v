// Slot ticks and plan requests
//
// Every accepted tick stores frame, slot and BWP in its cell's pending entry.
// The cells that tick in one cycle form a group, and groups wait in arrival
// order in a small FIFO of cell masks. The head group is moved to the request
// register once none of its cells has a COMMIT copy that still waits for an
// earlier request of the cell, and the request then stays on the port,
// unchanged, until the planner takes it. Its copies may still be running.
`include "kpd_defs.vh"

module kpd_cfg_tick (
    input  wire                               clk,
    input  wire                               rst_n,
    input  wire [             `KPD_CELLS-1:0] slot_tick,
    input  wire [`KPD_CELLS*`KPD_FRAME_W-1:0] slot_frame,
    input  wire [ `KPD_CELLS*`KPD_SLOT_W-1:0] slot_num,
    input  wire [  `KPD_CELLS*`KPD_BWP_W-1:0] slot_bwp,
    input  wire                               ctrl_enable,
    input  wire                               ctrl_dp_reset,
    input  wire [             `KPD_CELLS-1:0] cell_enable,
    input  wire [             `KPD_CELLS-1:0] commit_bits,
    input  wire [             `KPD_CELLS-1:0] copy_cells,
    input  wire [             `KPD_CELLS-1:0] held_cells,
    output wire [             `KPD_CELLS-1:0] copy_request,
    output wire [             `KPD_CELLS-1:0] head_cells,
    output wire [             `KPD_CELLS-1:0] offer_cells,
    output wire [             `KPD_CELLS-1:0] offered_cells,
    output wire                               overrun,
    output wire                               plan_req_valid,
    input  wire                               plan_req_ready,
    output wire [             `KPD_CELLS-1:0] plan_req_cells,
    output wire [`KPD_CELLS*`KPD_FRAME_W-1:0] plan_req_frame,
    output wire [ `KPD_CELLS*`KPD_SLOT_W-1:0] plan_req_slot,
    output wire [  `KPD_CELLS*`KPD_BWP_W-1:0] plan_req_bwp,
    output wire [             `KPD_CELLS-1:0] tick_pending
);

  localparam GROUPS_W = 2;

  reg  [             `KPD_CELLS-1:0] queued_reg;
  reg  [`KPD_CELLS*`KPD_FRAME_W-1:0] frame_reg;
  reg  [ `KPD_CELLS*`KPD_SLOT_W-1:0] slot_reg;
  reg  [  `KPD_CELLS*`KPD_BWP_W-1:0] bwp_reg;
  reg                                req_valid_reg;
  reg  [             `KPD_CELLS-1:0] req_cells_reg;
  reg  [`KPD_CELLS*`KPD_FRAME_W-1:0] req_frame_reg;
  reg  [ `KPD_CELLS*`KPD_SLOT_W-1:0] req_slot_reg;
  reg  [  `KPD_CELLS*`KPD_BWP_W-1:0] req_bwp_reg;

  wire                               group_rst_n;
  wire [             `KPD_CELLS-1:0] accepted;
  wire [             `KPD_CELLS-1:0] new_group;
  wire [             `KPD_CELLS-1:0] offered;
  wire                               taken;
  wire                               push;
  // The group FIFO never overflows, because a cell sits in at most one
  // queued group. The checker watches push_ready.
  /* verilator lint_off UNUSEDSIGNAL */
  wire                               push_ready;
  wire [                 GROUPS_W:0] group_level;
  /* verilator lint_on UNUSEDSIGNAL */
  wire                               head_valid;
  wire [             `KPD_CELLS-1:0] head;
  wire                               load;
  wire [             `KPD_CELLS-1:0] load_cells;

  assign accepted = slot_tick & cell_enable & {`KPD_CELLS{ctrl_enable & ~ctrl_dp_reset}};
  assign taken    = req_valid_reg & plan_req_ready;
  assign offered  = req_valid_reg ? req_cells_reg : {`KPD_CELLS{1'b0}};

  // A tick of a cell that is still queued replaces the stored fields, and
  // the cell keeps its place in its original group. A request already on the
  // port must stay unchanged, so a new tick of one of its cells starts a new
  // group instead. Both are overruns unless the planner takes the old
  // request in this very cycle.
  assign new_group = accepted & ~queued_reg;
  assign overrun = |(accepted & (queued_reg | (offered & ~{`KPD_CELLS{taken}})));

  // copies start at the tick, unless the cell's copy is already under way
  assign copy_request = accepted & commit_bits & ~copy_cells;

  // groups in arrival order, flushed while the datapath is in reset
  assign group_rst_n = rst_n & ~ctrl_dp_reset;
  assign push = |new_group;

  kpd_fifo #(
      .WIDTH  (`KPD_CELLS),
      .DEPTH_W(GROUPS_W)
  ) u_groups (
      .clk    (clk),
      .rst_n  (group_rst_n),
      .s_valid(push),
      .s_ready(push_ready),
      .s_data (new_group),
      .m_valid(head_valid),
      .m_ready(load),
      .m_data (head),
      .level  (group_level)
  );

  // the head waits for copies held by earlier requests and for a tick of its own cells
  assign head_cells = head_valid ? head : {`KPD_CELLS{1'b0}};
  assign load = head_valid & (~req_valid_reg | taken) & ~ctrl_dp_reset &
      ~(|(head & (held_cells | accepted)));
  assign load_cells = load ? head : {`KPD_CELLS{1'b0}};

  always @(posedge clk) begin
    if (!rst_n || ctrl_dp_reset) begin
      queued_reg <= {`KPD_CELLS{1'b0}};
    end else begin
      queued_reg <= (queued_reg & ~load_cells) | new_group;
    end
  end

  genvar cell_index;
  generate
    for (cell_index = 0; cell_index < `KPD_CELLS; cell_index = cell_index + 1) begin : g_cell
      always @(posedge clk) begin
        if (accepted[cell_index]) begin
          frame_reg[`KPD_FRAME_W*cell_index+:`KPD_FRAME_W] <= slot_frame[`KPD_FRAME_W*cell_index+:`KPD_FRAME_W];
          slot_reg[`KPD_SLOT_W*cell_index+:`KPD_SLOT_W]    <= slot_num[`KPD_SLOT_W*cell_index+:`KPD_SLOT_W];
          bwp_reg[`KPD_BWP_W*cell_index+:`KPD_BWP_W] <= slot_bwp[`KPD_BWP_W*cell_index+:`KPD_BWP_W];
        end
      end

      always @(posedge clk) begin
        if (load) begin
          req_frame_reg[`KPD_FRAME_W*cell_index+:`KPD_FRAME_W] <=
              head[cell_index] ? frame_reg[`KPD_FRAME_W*cell_index+:`KPD_FRAME_W] : {`KPD_FRAME_W{1'b0}};
          req_slot_reg[`KPD_SLOT_W*cell_index+:`KPD_SLOT_W] <=
              head[cell_index] ? slot_reg[`KPD_SLOT_W*cell_index+:`KPD_SLOT_W] : {`KPD_SLOT_W{1'b0}};
          req_bwp_reg[`KPD_BWP_W*cell_index+:`KPD_BWP_W] <=
              head[cell_index] ? bwp_reg[`KPD_BWP_W*cell_index+:`KPD_BWP_W] : {`KPD_BWP_W{1'b0}};
        end
      end
    end
  endgenerate

  // request register
  always @(posedge clk) begin
    if (!rst_n || ctrl_dp_reset) begin
      req_valid_reg <= 1'b0;
      req_cells_reg <= {`KPD_CELLS{1'b0}};
    end else if (load) begin
      req_valid_reg <= 1'b1;
      req_cells_reg <= head;
    end else if (taken) begin
      req_valid_reg <= 1'b0;
    end
  end

  assign plan_req_valid = req_valid_reg;
  assign plan_req_cells = req_cells_reg;
  assign plan_req_frame = req_frame_reg;
  assign plan_req_slot  = req_slot_reg;
  assign plan_req_bwp   = req_bwp_reg;
  assign tick_pending   = queued_reg | offered;
  assign offered_cells  = offered;
  assign offer_cells    = load_cells;

endmodule
