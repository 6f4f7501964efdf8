// One step of the QCL-TypeD rule: a set of a cell against the marks so far
//
// The marks hold, for every symbol, the QCL code of the CORESET that first
// claimed it in the band group. A set with a QCL code loses the occasions
// whose symbols carry a different code, and marks the symbols of the rest.
`include "kpd_defs.vh"

module kpd_plan_qcl (
    input  wire [      `KPD_CELLS-1:0] cells,
    input  wire [    2*`KPD_CELLS-1:0] cell_band,
    input  wire [                 1:0] group,
    input  wire                        uss,
    input  wire [     `KPD_CELL_W-1:0] cell_index,
    input  wire [                 3:0] set,
    input  wire [                13:0] marks,
    input  wire [                41:0] mark_ids,
    input  wire [   10*`KPD_CELLS-1:0] set_css,
    input  wire [ 10*2*`KPD_CELLS-1:0] set_cs,
    input  wire [10*14*`KPD_CELLS-1:0] set_occ,
    input  wire [  3*2*`KPD_CELLS-1:0] cs_dur,
    input  wire [  3*4*`KPD_CELLS-1:0] cs_qcl,
    output wire                        active,
    output reg  [                13:0] kept,
    output reg  [                13:0] new_marks,
    output wire [                 2:0] code
);

  localparam SETS = 10;
  localparam SET_SLOTS = 16;
  localparam CS_SLOTS = 4;

  integer index;

  // the cell's slices, padded
  wire [SET_SLOTS*14-1:0] cell_occ = {
    {((SET_SLOTS - SETS) * 14) {1'b0}}, set_occ[cell_index*SETS*14+:SETS*14]
  };
  wire [SET_SLOTS-1:0] cell_css = {{(SET_SLOTS - SETS) {1'b0}}, set_css[cell_index*SETS+:SETS]};
  wire [SET_SLOTS*2-1:0] cell_cs = {
    {((SET_SLOTS - SETS) * 2) {1'b0}}, set_cs[cell_index*SETS*2+:SETS*2]
  };
  wire [CS_SLOTS*2-1:0] cell_dur = {2'd0, cs_dur[cell_index*6+:6]};
  wire [CS_SLOTS*4-1:0] cell_qcl = {4'd0, cs_qcl[cell_index*12+:12]};

  // the set and its CORESET
  wire [13:0] occ = cell_occ[set*14+:14];
  wire [1:0] coreset = cell_cs[set*2+:2];
  wire [1:0] dur = cell_dur[coreset*2+:2];
  wire [3:0] qcl = cell_qcl[coreset*4+:4];

  assign active = cells[cell_index] && (cell_band[cell_index*2+:2] == group) && (cell_css[set] == !uss) &&
      (occ != 14'd0);
  assign code = qcl[2:0];

  // occasions of duration d starting at a bitmap, as a symbol span
  function [13:0] spread;
    input [13:0] starts;
    input [1:0] d;
    begin
      spread = starts | ((d >= 2'd2) ? {starts[12:0], 1'b0} : 14'd0) |
          ((d == 2'd3) ? {starts[11:0], 2'b00} : 14'd0);
    end
  endfunction

  reg [13:0] differ;
  reg [13:0] conflict;

  always @(*) begin
    for (index = 0; index < 14; index = index + 1) begin
      differ[index] = marks[index] & (mark_ids[index*3+:3] != qcl[2:0]);
    end
    // an occasion starting at s conflicts through any symbol it spans
    conflict = differ | ((dur >= 2'd2) ? {1'b0, differ[13:1]} : 14'd0) |
        ((dur == 2'd3) ? {2'b00, differ[13:2]} : 14'd0);
    kept = qcl[3] ? (occ & ~conflict) : occ;
    new_marks = qcl[3] ? (spread(kept, dur) & ~marks) : 14'd0;
  end

endmodule
