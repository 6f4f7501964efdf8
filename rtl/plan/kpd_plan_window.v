// One step of the window builder: the next window of a cell and one of its sets
//
// A window spans the three symbols from its first one, which is the lowest
// occasion start still above the previous window. Occasions of the set that
// start in the window but run past its end are the crossing ones, and the
// caller drops them. Each set's CORESET duration comes from pass 1, which
// looks it up when it moves to the cell.
`include "kpd_defs.vh"

module kpd_plan_window (
    input  wire [     `KPD_CELL_W-1:0] cell_index,
    input  wire [                 3:0] set,
    input  wire [                13:0] above,
    input  wire [                 3:0] first,
    input  wire [10*14*`KPD_CELLS-1:0] set_occ,
    input  wire [                19:0] set_dur,
    input  wire [                31:0] ctx_free,
    output wire [                13:0] find_bits,
    output wire [                13:0] win_mask,
    output wire [                13:0] set_occasions,
    output wire [                13:0] set_cross,
    output wire [                13:0] set_keep,
    output wire [                 3:0] set_last,
    output wire [                 7:0] cell_free,
    output wire [                13:0] next_above
);

  localparam SETS = 10;
  localparam SET_SLOTS = 16;

  function [3:0] highest14;
    input [13:0] bits;
    integer i;
    begin
      highest14 = 4'd0;
      for (i = 0; i < 14; i = i + 1) if (bits[i]) highest14 = i[3:0];
    end
  endfunction

  // the cell's slices, padded
  wire [SETS*14-1:0] cell_sets = set_occ[cell_index*SETS*14+:SETS*14];
  wire [SET_SLOTS*14-1:0] cell_occ = {{((SET_SLOTS - SETS) * 14) {1'b0}}, cell_sets};
  wire [SET_SLOTS*2-1:0] cell_dur = {{((SET_SLOTS - SETS) * 2) {1'b0}}, set_dur};

  // symbols where any set of the cell has an occasion
  reg [13:0] cell_any;
  integer index;

  always @(*) begin
    cell_any = 14'd0;
    for (index = 0; index < SETS; index = index + 1) begin
      cell_any = cell_any | cell_sets[index*14+:14];
    end
  end

  assign find_bits  = cell_any & above;
  assign win_mask   = (14'd7 << first);
  assign next_above = ~((14'd8 << first) - 14'd1);
  assign cell_free  = ctx_free[cell_index*8+:8];

  // the set against the window
  wire [1:0] dur = cell_dur[set*2+:2];
  wire [13:0] in_window = set_occasions & win_mask;
  wire [13:0] late = ((dur >= 2'd2) ? (14'd1 << (first + 4'd2)) : 14'd0) |
      ((dur == 2'd3) ? (14'd1 << (first + 4'd1)) : 14'd0);

  assign set_occasions = cell_occ[set*14+:14];
  assign set_cross = in_window & late;
  assign set_keep = in_window & ~set_cross;
  assign set_last = highest14(set_keep) + {2'd0, dur} - 4'd1;

endmodule
