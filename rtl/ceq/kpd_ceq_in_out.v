// Data ring and token sequencer of kpd_ceq_in
//
// The framing stage writes the groups of good PRBs to the ring in stream
// order and unwinds the ring's tail when the PRB in progress is dropped.
// The sequencer takes the release queue's head and sends a PRB as three
// tokens in consecutive cycles, or a marker as one, with the DMRS request
// beside group 0.
`include "kpd_ceq_defs.vh"

module kpd_ceq_in_out #(
    parameter RING_W = 4
) (
    input  wire                           clk,
    input  wire                           rst_n,
    input  wire                           ring_write,
    input  wire [                    1:0] ring_unwind,
    input  wire [`KPD_CEQ_RE_TDATA_W-1:0] ring_data,
    input  wire                           head_valid,
    output wire                           head_pop,
    input  wire                           head_marker,
    input  wire                           head_zero_valid,
    input  wire [    `KPD_CEQ_CELL_W-1:0] head_cell,
    input  wire [    `KPD_CEQ_SLOT_W-1:0] head_slot,
    input  wire [     `KPD_CEQ_SYM_W-1:0] head_symbol,
    input  wire [     `KPD_CEQ_PRB_W-1:0] head_prb,
    input  wire                           head_run_start,
    input  wire                           head_unit_start,
    input  wire                           head_unit_end,
    input  wire                           head_run_end,
    input  wire                           head_adjacent,
    input  wire                           head_tlast,
    input  wire [                    1:0] head_antennas,
    input  wire [                    1:0] head_width,
    input  wire [   `KPD_CEQ_SCALE_W-1:0] head_scale_mant,
    input  wire [   `KPD_CEQ_SHIFT_W-1:0] head_scale_shift,
    input  wire [     `KPD_CEQ_NID_W-1:0] head_nid,
    input  wire [      `KPD_CEQ_RB_W-1:0] head_rb,
    output wire                           grp_valid,
    output wire                           grp_marker,
    output wire                           grp_zero_valid,
    output wire [    `KPD_CEQ_CELL_W-1:0] grp_cell,
    output wire [    `KPD_CEQ_SLOT_W-1:0] grp_slot,
    output wire [     `KPD_CEQ_SYM_W-1:0] grp_symbol,
    output wire [     `KPD_CEQ_PRB_W-1:0] grp_prb,
    output wire [   `KPD_CEQ_GROUP_W-1:0] grp_group,
    output wire [`KPD_CEQ_RE_TDATA_W-1:0] grp_data,
    output wire                           grp_run_start,
    output wire                           grp_unit_start,
    output wire                           grp_unit_end,
    output wire                           grp_run_end,
    output wire                           grp_adjacent,
    output wire                           grp_tlast,
    output wire [                    1:0] grp_antennas,
    output wire [                    1:0] grp_width,
    output wire [   `KPD_CEQ_SCALE_W-1:0] grp_scale_mant,
    output wire [   `KPD_CEQ_SHIFT_W-1:0] grp_scale_shift,
    output wire [  `KPD_CEQ_CREDIT_W-1:0] grp_credit,
    output wire                           dmrs_req_valid,
    output wire [    `KPD_CEQ_SLOT_W-1:0] dmrs_req_slot,
    output wire [     `KPD_CEQ_SYM_W-1:0] dmrs_req_symbol,
    output wire [     `KPD_CEQ_NID_W-1:0] dmrs_req_nid,
    output wire [      `KPD_CEQ_RB_W-1:0] dmrs_req_rb
);

  localparam DEPTH = 1 << RING_W;
  localparam DATA_W = `KPD_CEQ_RE_TDATA_W;
  localparam GROUP_W = `KPD_CEQ_GROUP_W;
  localparam CREDIT_W = `KPD_CEQ_CREDIT_W;
  localparam SCALE_W = `KPD_CEQ_SCALE_W;
  localparam SHIFT_W = `KPD_CEQ_SHIFT_W;
  localparam [GROUP_W-1:0] GROUP_LAST = 2'd2;
  localparam [CREDIT_W-1:0] CREDIT_ONE = 2'd1;
  localparam [CREDIT_W-1:0] CREDIT_CLOSE = 2'd2;

  // ring
  reg [DATA_W-1:0] ring_reg[0:DEPTH-1];
  reg [RING_W:0] wr_ptr_reg;
  reg [RING_W:0] rd_ptr_reg;

  wire [RING_W:0] wr_base = wr_ptr_reg - {{(RING_W - 1) {1'b0}}, ring_unwind};

  always @(posedge clk) begin
    if (ring_write) ring_reg[wr_base[RING_W-1:0]] <= ring_data;
  end

  // sequencer
  reg                busy_reg;
  reg  [GROUP_W-1:0] group_reg;

  wire               start = ~busy_reg & head_valid;
  wire               emit = busy_reg | start;
  wire               emit_marker = start & head_marker;
  wire               emit_group = emit & ~emit_marker;
  wire [GROUP_W-1:0] group = busy_reg ? group_reg : 2'd0;
  wire               group_last = busy_reg & (group_reg == GROUP_LAST);

  assign head_pop = group_last | emit_marker;

  always @(posedge clk) begin
    if (!rst_n) begin
      wr_ptr_reg <= {(RING_W + 1) {1'b0}};
      rd_ptr_reg <= {(RING_W + 1) {1'b0}};
      busy_reg   <= 1'b0;
      group_reg  <= 2'd0;
    end else begin
      wr_ptr_reg <= wr_base + {{RING_W{1'b0}}, ring_write};
      rd_ptr_reg <= rd_ptr_reg + {{RING_W{1'b0}}, emit_group};
      if (start && !head_marker) begin
        busy_reg  <= 1'b1;
        group_reg <= 2'd1;
      end else if (busy_reg) begin
        busy_reg  <= ~group_last;
        group_reg <= group_reg + 2'd1;
      end
    end
  end

  // tokens
  reg                        valid_reg;
  reg                        marker_reg;
  reg                        zero_valid_reg;
  reg  [`KPD_CEQ_CELL_W-1:0] cell_reg;
  reg  [`KPD_CEQ_SLOT_W-1:0] slot_reg;
  reg  [ `KPD_CEQ_SYM_W-1:0] symbol_reg;
  reg  [ `KPD_CEQ_PRB_W-1:0] prb_reg;
  reg  [        GROUP_W-1:0] group_out_reg;
  reg  [         DATA_W-1:0] data_reg;
  reg                        run_start_reg;
  reg                        unit_start_reg;
  reg                        unit_end_reg;
  reg                        run_end_reg;
  reg                        adjacent_reg;
  reg                        tlast_reg;
  reg  [                1:0] antennas_reg;
  reg  [                1:0] width_reg;
  reg  [        SCALE_W-1:0] mant_reg;
  reg  [        SHIFT_W-1:0] shift_reg;
  reg  [       CREDIT_W-1:0] credit_reg;
  reg                        req_valid_reg;
  reg  [ `KPD_CEQ_NID_W-1:0] req_nid_reg;
  reg  [  `KPD_CEQ_RB_W-1:0] req_rb_reg;

  wire                       first_group = emit_group & ~busy_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      valid_reg      <= 1'b0;
      marker_reg     <= 1'b0;
      zero_valid_reg <= 1'b0;
      run_start_reg  <= 1'b0;
      unit_start_reg <= 1'b0;
      unit_end_reg   <= 1'b0;
      run_end_reg    <= 1'b0;
      adjacent_reg   <= 1'b0;
      tlast_reg      <= 1'b0;
      req_valid_reg  <= 1'b0;
    end else begin
      valid_reg      <= emit;
      marker_reg     <= emit_marker;
      zero_valid_reg <= emit_marker & head_zero_valid;
      run_start_reg  <= first_group & head_run_start;
      unit_start_reg <= first_group & head_unit_start;
      unit_end_reg   <= group_last & head_unit_end;
      run_end_reg    <= group_last & head_run_end;
      adjacent_reg   <= group_last & head_adjacent;
      tlast_reg      <= emit_marker | (group_last & head_tlast);
      req_valid_reg  <= first_group;
    end
  end

  always @(posedge clk) begin
    if (emit) begin
      cell_reg      <= head_cell;
      slot_reg      <= head_slot;
      symbol_reg    <= head_symbol;
      prb_reg       <= (emit_marker & ~head_zero_valid) ? {`KPD_CEQ_PRB_W{1'b0}} : head_prb;
      group_out_reg <= group;
      data_reg      <= emit_marker ? {DATA_W{1'b0}} : ring_reg[rd_ptr_reg[RING_W-1:0]];
      antennas_reg  <= emit_marker ? 2'd0 : head_antennas;
      width_reg     <= emit_marker ? 2'd0 : head_width;
      mant_reg      <= emit_marker ? {SCALE_W{1'b0}} : head_scale_mant;
      shift_reg     <= emit_marker ? {SHIFT_W{1'b0}} : head_scale_shift;
      credit_reg    <= (emit_marker | (group_last & head_tlast)) ? CREDIT_CLOSE : CREDIT_ONE;
      req_nid_reg   <= head_nid;
      req_rb_reg    <= head_rb;
    end
  end

  assign grp_valid       = valid_reg;
  assign grp_marker      = marker_reg;
  assign grp_zero_valid  = zero_valid_reg;
  assign grp_cell        = cell_reg;
  assign grp_slot        = slot_reg;
  assign grp_symbol      = symbol_reg;
  assign grp_prb         = prb_reg;
  assign grp_group       = group_out_reg;
  assign grp_data        = data_reg;
  assign grp_run_start   = run_start_reg;
  assign grp_unit_start  = unit_start_reg;
  assign grp_unit_end    = unit_end_reg;
  assign grp_run_end     = run_end_reg;
  assign grp_adjacent    = adjacent_reg;
  assign grp_tlast       = tlast_reg;
  assign grp_antennas    = antennas_reg;
  assign grp_width       = width_reg;
  assign grp_scale_mant  = mant_reg;
  assign grp_scale_shift = shift_reg;
  assign grp_credit      = credit_reg;
  assign dmrs_req_valid  = req_valid_reg;
  assign dmrs_req_slot   = slot_reg;
  assign dmrs_req_symbol = symbol_reg;
  assign dmrs_req_nid    = req_nid_reg;
  assign dmrs_req_rb     = req_rb_reg;

endmodule
