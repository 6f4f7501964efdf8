// Fields of the set that pass 2 visits, and the windows of its cell
//
// Visits 0 to 9 take the cell's sets as CSS and 10 to 19 as USS. Every table
// is first cut to the cell's own slice and then padded to a power of two, so
// the set and CORESET indices never read past a table.
`include "kpd_defs.vh"

module kpd_plan_visit (
    input wire [`KPD_CELL_W-1:0] cell_index,
    input wire [            4:0] visit,
    input wire [ `KPD_SYM_W-1:0] sym,
    input wire [            2:0] al,

    input wire [          10*`KPD_CELLS-1:0] set_css,
    input wire [        10*2*`KPD_CELLS-1:0] set_cs,
    input wire [       10*14*`KPD_CELLS-1:0] set_occ,
    input wire [         3*8*`KPD_CELLS-1:0] cs_nce,
    input wire [         3*2*`KPD_CELLS-1:0] cs_dur,
    input wire [           3*`KPD_CELLS-1:0] cs_scr,
    input wire [           4*`KPD_CELLS-1:0] win_valid,
    input wire [4*`KPD_CTX_W*`KPD_CELLS-1:0] win_ctx,
    input wire [4*`KPD_SYM_W*`KPD_CELLS-1:0] win_first,
    input wire [                       50:0] y_table,
    input wire [                        2:0] y_valid_table,
    input wire [                       19:0] cand,

    output wire [             3:0] visit_set,
    output wire [            13:0] visit_occ,
    output wire                    visit_css,
    output wire                    visit_live,
    output wire [             1:0] coreset,
    output wire [             7:0] nce,
    output wire [             1:0] duration,
    output wire                    scrambled,
    output wire [            16:0] y_value,
    output wire                    y_valid,
    output wire [             3:0] al_count,
    output wire [             3:0] cell_win_valid,
    output wire [4*`KPD_CTX_W-1:0] cell_win_ctx,
    output reg  [             1:0] sym_win
);

  localparam SETS = 10;
  localparam SET_SLOTS = 16;
  localparam CS_SLOTS = 4;

  wire                       visit_uss = (visit >= 5'd10);

  integer                    index;

  // the cell's slices, padded
  wire    [SET_SLOTS*14-1:0] cell_occ;
  wire    [   SET_SLOTS-1:0] cell_css;
  wire    [ SET_SLOTS*2-1:0] cell_cs;
  wire    [  CS_SLOTS*8-1:0] cell_nce;
  wire    [  CS_SLOTS*2-1:0] cell_dur;
  wire    [    CS_SLOTS-1:0] cell_scr;
  wire    [ CS_SLOTS*17-1:0] y_padded;
  wire    [    CS_SLOTS-1:0] y_valid_padded;
  wire    [            31:0] cand_padded;
  wire    [            15:0] cell_win_first;

  assign cell_occ = {{((SET_SLOTS - SETS) * 14) {1'b0}}, set_occ[cell_index*SETS*14+:SETS*14]};
  assign cell_css = {{(SET_SLOTS - SETS) {1'b0}}, set_css[cell_index*SETS+:SETS]};
  assign cell_cs = {{((SET_SLOTS - SETS) * 2) {1'b0}}, set_cs[cell_index*SETS*2+:SETS*2]};
  assign cell_nce = {8'd0, cs_nce[cell_index*24+:24]};
  assign cell_dur = {2'd0, cs_dur[cell_index*6+:6]};
  assign cell_scr = {1'b0, cs_scr[cell_index*3+:3]};
  assign y_padded = {17'd0, y_table};
  assign y_valid_padded = {1'b0, y_valid_table};
  assign cand_padded = {12'd0, cand};

  // set of the visit
  assign visit_set = visit_uss ? visit[3:0] - 4'd10 : visit[3:0];
  assign visit_occ = cell_occ[visit_set*14+:14];
  assign visit_css = cell_css[visit_set];
  assign visit_live = (visit < 5'd20) && (visit_occ != 14'd0) && (visit_css == !visit_uss);
  assign coreset = cell_cs[visit_set*2+:2];

  // its CORESET
  assign nce = cell_nce[coreset*8+:8];
  assign duration = cell_dur[coreset*2+:2];
  assign scrambled = !visit_css && cell_scr[coreset];
  assign y_value = visit_css ? 17'd0 : y_padded[coreset*17+:17];
  assign y_valid = y_valid_padded[coreset];
  assign al_count = cand_padded[al*4+:4];

  // windows of the cell
  assign cell_win_valid = win_valid[cell_index*4+:4];
  assign cell_win_first = win_first[cell_index*16+:16];
  assign cell_win_ctx = win_ctx[cell_index*12+:12];

  reg [3:0] win_hit;

  always @(*) begin
    for (index = 0; index < 4; index = index + 1) begin
      win_hit[index] = cell_win_valid[index] && (sym >= cell_win_first[index*4+:4]) &&
          (sym <= cell_win_first[index*4+:4] + 4'd2);
    end
    sym_win = win_hit[0] ? 2'd0 : win_hit[1] ? 2'd1 : win_hit[2] ? 2'd2 : win_hit[3] ? 2'd3 : 2'd0;
  end

endmodule
