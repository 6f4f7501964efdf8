// Configuration stage against its M08 copy, sharing every input
`include "kpd_defs.vh"

module M08_miter (
    input wire clk,
    input wire rst_n,
    input wire start,
    input wire [`KPD_CELL_W-1:0] cell_index,
    input wire [`KPD_FRAME_W-1:0] cur_frame,
    input wire [`KPD_SLOT_W-1:0] cur_slot,
    input wire [`KPD_BWP_W-1:0] cur_bwp,
    input wire [31:0] rd_data,
    input wire div_done,
    input wire [33:0] div_quotient,
    input wire [16:0] div_remainder
);

  // outputs of both copies
  wire gold_done;
  wire mutant_done;
  wire gold_rd_en;
  wire mutant_rd_en;
  wire [`KPD_CFG_ADDR_W-1:0] gold_rd_addr;
  wire [`KPD_CFG_ADDR_W-1:0] mutant_rd_addr;
  wire gold_div_start;
  wire mutant_div_start;
  wire [1:0] gold_div_size;
  wire [1:0] mutant_div_size;
  wire [33:0] gold_div_dividend;
  wire [33:0] mutant_div_dividend;
  wire [16:0] gold_div_divisor;
  wire [16:0] mutant_div_divisor;
  wire gold_img_en;
  wire mutant_img_en;
  wire gold_img_we;
  wire mutant_img_we;
  wire [7:0] gold_img_addr;
  wire [7:0] mutant_img_addr;
  wire [31:0] gold_img_wdata;
  wire [31:0] mutant_img_wdata;
  wire gold_occ_clear;
  wire mutant_occ_clear;
  wire gold_occ_we;
  wire mutant_occ_we;
  wire [5:0] gold_occ_slot;
  wire [5:0] mutant_occ_slot;
  wire [13:0] gold_occ_bits;
  wire [13:0] mutant_occ_bits;
  wire [2*`KPD_CAUSE_W-1:0] gold_err_add;
  wire [2*`KPD_CAUSE_W-1:0] mutant_err_add;
  wire [`KPD_CELLS*`KPD_SLOT_W-1:0] gold_cell_slot;
  wire [`KPD_CELLS*`KPD_SLOT_W-1:0] mutant_cell_slot;
  wire [`KPD_CELLS*`KPD_BWP_W-1:0] gold_cell_bwp;
  wire [`KPD_CELLS*`KPD_BWP_W-1:0] mutant_cell_bwp;
  wire [`KPD_CELLS*`KPD_MU_W-1:0] gold_cell_mu;
  wire [`KPD_CELLS*`KPD_MU_W-1:0] mutant_cell_mu;
  wire [`KPD_CELLS-1:0] gold_cell_size_drop;
  wire [`KPD_CELLS-1:0] mutant_cell_size_drop;
  wire [3*8*`KPD_CELLS-1:0] gold_cs_nce;
  wire [3*8*`KPD_CELLS-1:0] mutant_cs_nce;
  wire [3*2*`KPD_CELLS-1:0] gold_cs_dur;
  wire [3*2*`KPD_CELLS-1:0] mutant_cs_dur;
  wire [3*`KPD_CELLS-1:0] gold_cs_scr;
  wire [3*`KPD_CELLS-1:0] mutant_cs_scr;
  wire [10*`KPD_CELLS-1:0] gold_set_css;
  wire [10*`KPD_CELLS-1:0] mutant_set_css;
  wire [10*2*`KPD_CELLS-1:0] gold_set_cs;
  wire [10*2*`KPD_CELLS-1:0] mutant_set_cs;
  wire [12*`KPD_CELLS-1:0] gold_cs_qcl;
  wire [12*`KPD_CELLS-1:0] mutant_cs_qcl;

  kpd_plan_load u_gold (
      .clk(clk),
      .rst_n(rst_n),
      .start(start),
      .cell_index(cell_index),
      .cur_frame(cur_frame),
      .cur_slot(cur_slot),
      .cur_bwp(cur_bwp),
      .done(gold_done),
      .rd_en(gold_rd_en),
      .rd_addr(gold_rd_addr),
      .rd_data(rd_data),
      .div_start(gold_div_start),
      .div_size(gold_div_size),
      .div_dividend(gold_div_dividend),
      .div_divisor(gold_div_divisor),
      .div_done(div_done),
      .div_quotient(div_quotient),
      .div_remainder(div_remainder),
      .img_en(gold_img_en),
      .img_we(gold_img_we),
      .img_addr(gold_img_addr),
      .img_wdata(gold_img_wdata),
      .occ_clear(gold_occ_clear),
      .occ_we(gold_occ_we),
      .occ_slot(gold_occ_slot),
      .occ_bits(gold_occ_bits),
      .err_add(gold_err_add),
      .cell_slot(gold_cell_slot),
      .cell_bwp(gold_cell_bwp),
      .cell_mu(gold_cell_mu),
      .cell_size_drop(gold_cell_size_drop),
      .cs_nce(gold_cs_nce),
      .cs_dur(gold_cs_dur),
      .cs_scr(gold_cs_scr),
      .set_css(gold_set_css),
      .set_cs(gold_set_cs),
      .cs_qcl(gold_cs_qcl)
  );

  kpd_plan_load_mutant u_mutant (
      .clk(clk),
      .rst_n(rst_n),
      .start(start),
      .cell_index(cell_index),
      .cur_frame(cur_frame),
      .cur_slot(cur_slot),
      .cur_bwp(cur_bwp),
      .done(mutant_done),
      .rd_en(mutant_rd_en),
      .rd_addr(mutant_rd_addr),
      .rd_data(rd_data),
      .div_start(mutant_div_start),
      .div_size(mutant_div_size),
      .div_dividend(mutant_div_dividend),
      .div_divisor(mutant_div_divisor),
      .div_done(div_done),
      .div_quotient(div_quotient),
      .div_remainder(div_remainder),
      .img_en(mutant_img_en),
      .img_we(mutant_img_we),
      .img_addr(mutant_img_addr),
      .img_wdata(mutant_img_wdata),
      .occ_clear(mutant_occ_clear),
      .occ_we(mutant_occ_we),
      .occ_slot(mutant_occ_slot),
      .occ_bits(mutant_occ_bits),
      .err_add(mutant_err_add),
      .cell_slot(mutant_cell_slot),
      .cell_bwp(mutant_cell_bwp),
      .cell_mu(mutant_cell_mu),
      .cell_size_drop(mutant_cell_size_drop),
      .cs_nce(mutant_cs_nce),
      .cs_dur(mutant_cs_dur),
      .cs_scr(mutant_cs_scr),
      .set_css(mutant_set_css),
      .set_cs(mutant_set_cs),
      .cs_qcl(mutant_cs_qcl)
  );

  wire outputs_same = (gold_done == mutant_done) &&
      (gold_rd_en == mutant_rd_en) &&
      (gold_rd_addr == mutant_rd_addr) &&
      (gold_div_start == mutant_div_start) &&
      (gold_div_size == mutant_div_size) &&
      (gold_div_dividend == mutant_div_dividend) &&
      (gold_div_divisor == mutant_div_divisor) &&
      (gold_img_en == mutant_img_en) &&
      (gold_img_we == mutant_img_we) &&
      (gold_img_addr == mutant_img_addr) &&
      (gold_img_wdata == mutant_img_wdata) &&
      (gold_occ_clear == mutant_occ_clear) &&
      (gold_occ_we == mutant_occ_we) &&
      (gold_occ_slot == mutant_occ_slot) &&
      (gold_occ_bits == mutant_occ_bits) &&
      (gold_err_add == mutant_err_add) &&
      (gold_cell_slot == mutant_cell_slot) &&
      (gold_cell_bwp == mutant_cell_bwp) &&
      (gold_cell_mu == mutant_cell_mu) &&
      (gold_cell_size_drop == mutant_cell_size_drop) &&
      (gold_cs_nce == mutant_cs_nce) &&
      (gold_cs_dur == mutant_cs_dur) &&
      (gold_cs_scr == mutant_cs_scr) &&
      (gold_set_css == mutant_set_css) &&
      (gold_set_cs == mutant_set_cs) &&
      (gold_cs_qcl == mutant_cs_qcl);

  // The found flag may only differ while the stage is idle, since every
  // load clears it first. All other state is equal after the reset.
  wire state_same = (u_gold.state_reg == u_mutant.state_reg) &&
      (u_gold.issue_reg == u_mutant.issue_reg) &&
      (u_gold.tag_reg == u_mutant.tag_reg) &&
      (u_gold.q1_valid_reg == u_mutant.q1_valid_reg) &&
      (u_gold.q1_tag_reg == u_mutant.q1_tag_reg) &&
      (u_gold.rsp_valid_reg == u_mutant.rsp_valid_reg) &&
      (u_gold.rsp_tag_reg == u_mutant.rsp_tag_reg) &&
      (u_gold.rsp_data_reg == u_mutant.rsp_data_reg) &&
      (u_gold.bwp_valid_reg == u_mutant.bwp_valid_reg) &&
      (u_gold.mu_reg == u_mutant.mu_reg) &&
      (u_gold.cell_id_reg == u_mutant.cell_id_reg) &&
      (u_gold.crnti_reg == u_mutant.crnti_reg) &&
      (u_gold.step_reg == u_mutant.step_reg) &&
      (u_gold.frame10_reg == u_mutant.frame10_reg) &&
      (u_gold.nabs_reg == u_mutant.nabs_reg) &&
      (u_gold.modulus_reg == u_mutant.modulus_reg) &&
      (u_gold.size_drop_reg == u_mutant.size_drop_reg) &&
      (u_gold.cs_reg == u_mutant.cs_reg) &&
      (u_gold.groups_reg == u_mutant.groups_reg) &&
      (u_gold.high_group_reg == u_mutant.high_group_reg) &&
      (u_gold.nce_reg == u_mutant.nce_reg) &&
      (u_gold.nreg_reg == u_mutant.nreg_reg) &&
      (u_gold.bundles_reg == u_mutant.bundles_reg) &&
      (u_gold.columns_reg == u_mutant.columns_reg) &&
      (u_gold.shift_reg == u_mutant.shift_reg) &&
      (u_gold.usable_reg == u_mutant.usable_reg) &&
      (u_gold.div_wait_reg == u_mutant.div_wait_reg) &&
      (u_gold.set_reg == u_mutant.set_reg) &&
      (u_gold.diff_reg == u_mutant.diff_reg) &&
      (u_gold.cs_usable == u_mutant.cs_usable) &&
      (u_gold.size_reg[0] == u_mutant.size_reg[0]) &&
      (u_gold.size_reg[1] == u_mutant.size_reg[1]) &&
      (u_gold.size_reg[2] == u_mutant.size_reg[2]) &&
      (u_gold.size_reg[3] == u_mutant.size_reg[3]) &&
      (u_gold.set_word_reg[0] == u_mutant.set_word_reg[0]) &&
      (u_gold.set_word_reg[1] == u_mutant.set_word_reg[1]) &&
      (u_gold.set_word_reg[2] == u_mutant.set_word_reg[2]);

  reg     coreset_same;
  integer word;

  always @(*) begin
    coreset_same = 1'b1;
    for (word = 0; word < 12; word = word + 1) begin
      if (u_gold.u_coreset.word_reg[word] != u_mutant.u_coreset.word_reg[word]) coreset_same = 1'b0;
    end
  end

  wire found_same = (u_gold.crnti_found_reg == u_mutant.crnti_found_reg);
  wire idle = (u_gold.state_reg == 4'd0);

  // same power-up state, common reset, then compare
  reg started = 1'b0;

  always @(posedge clk) started <= 1'b1;

  always @(*) begin
    if (!started) begin
      assume (!rst_n);
      assume (outputs_same && state_same && coreset_same && found_same);
    end else begin
      assert (outputs_same);
      assert (state_same && coreset_same);
      assert (idle || found_same);
    end
  end

endmodule
