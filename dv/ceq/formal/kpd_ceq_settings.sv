// Settings of the proof harnesses: taken from free inputs during reset, then held
`include "kpd_ceq_defs.vh"

module kpd_ceq_settings (
    input wire        clk,
    input wire        rst_n,
    input wire        ctrl_enable_pick,
    input wire [ 1:0] cell_enable_pick,
    input wire [ 3:0] antennas_pick,
    input wire [ 3:0] desc_valid_pick,
    input wire [ 3:0] desc_ref_pick,
    input wire [ 3:0] desc_gran_pick,
    input wire [ 7:0] desc_width_pick,
    input wire [ 7:0] desc_dur_pick,
    input wire [ 7:0] desc_bundle_pick,
    input wire [63:0] desc_nid_pick,
    input wire [47:0] desc_bwp_pick,
    input wire [15:0] desc_first_pick,
    input wire [ 7:0] desc_bitmap_pick,

    output reg        ctrl_enable,
    output reg [ 1:0] cell_enable,
    output reg [ 3:0] antennas,
    output reg [ 3:0] desc_valid,
    output reg [ 3:0] desc_ref,
    output reg [ 3:0] desc_gran,
    output reg [ 7:0] desc_width,
    output reg [ 7:0] desc_dur,
    output reg [ 7:0] desc_bundle,
    output reg [63:0] desc_nid,
    output reg [47:0] desc_bwp,
    output reg [15:0] desc_first,
    output reg [ 7:0] desc_bitmap,

    output reg [`KPD_CEQ_CELLS*`KPD_CEQ_CELL_CFG_W-1:0] cell_active,
    output reg [    `KPD_CEQ_DESCS*`KPD_CEQ_DESC_W-1:0] desc_active
);

  // Only cells 0 and 1 and their CORESETs 0 and 1 (descriptors 0, 1, 12 and
  // 13) carry settings. First PRBs are 0 to 7 and bitmap groups 0 and 1 are
  // free, which covers PRBs 0 to 7. Everything else reads as 0.
  always @(posedge clk) begin
    if (!rst_n) begin
      ctrl_enable <= ctrl_enable_pick;
      cell_enable <= cell_enable_pick;
      antennas <= antennas_pick;
      desc_valid <= desc_valid_pick;
      desc_ref <= desc_ref_pick;
      desc_gran <= desc_gran_pick;
      desc_width <= desc_width_pick;
      desc_dur <= desc_dur_pick;
      desc_bundle <= desc_bundle_pick;
      desc_nid <= desc_nid_pick;
      desc_bwp <= desc_bwp_pick;
      desc_first <= desc_first_pick & 16'h7777;
      desc_bitmap <= desc_bitmap_pick;
    end
  end

  reg     [`KPD_CEQ_DESC_W-1:0] desc;
  integer                       cell_index;
  integer                       coreset;
  integer                       index;

  always @(*) begin
    cell_active = '0;
    desc_active = '0;
    for (cell_index = 0; cell_index < 2; cell_index = cell_index + 1) begin
      cell_active[cell_index*`KPD_CEQ_CELL_CFG_W+`KPD_CEQ_C_ENABLE] = cell_enable[cell_index];
      cell_active[cell_index*`KPD_CEQ_CELL_CFG_W+1+:2] = antennas[2*cell_index+:2];
      for (coreset = 0; coreset < 2; coreset = coreset + 1) begin
        index = 2 * cell_index + coreset;
        desc = '0;
        desc[`KPD_CEQ_D_VALID] = desc_valid[index];
        desc[`KPD_CEQ_D_REF] = desc_ref[index];
        desc[`KPD_CEQ_D_GRAN] = desc_gran[index];
        desc[`KPD_CEQ_D_WIDTH] = desc_width[2*index+:2];
        desc[`KPD_CEQ_D_DUR] = desc_dur[2*index+:2];
        desc[`KPD_CEQ_D_BUNDLE] = desc_bundle[2*index+:2];
        desc[`KPD_CEQ_D_NID] = desc_nid[16*index+:16];
        desc[`KPD_CEQ_D_BWP_START] = desc_bwp[12*index+:12];
        desc[`KPD_CEQ_D_FIRST_PRB] = {5'd0, desc_first[4*index+:4]};
        desc[46+:2] = desc_bitmap[2*index+:2];
        desc_active[(12*cell_index+coreset)*`KPD_CEQ_DESC_W+:`KPD_CEQ_DESC_W] = desc;
      end
    end
  end

endmodule
