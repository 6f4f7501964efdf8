// Assertions bound into kpd_ceq_cfg: APB protocol, COMMIT copy, counters and interrupt
`include "kpd_ceq_defs.vh"

module kpd_ceq_cfg_checker (
    input wire                                        clk,
    input wire                                        rst_n,
    input wire                                        s_apb_psel,
    input wire                                        s_apb_penable,
    input wire                                        s_apb_pwrite,
    input wire [                 `KPD_CEQ_ADDR_W-1:0] s_apb_paddr,
    input wire [                                31:0] s_apb_pwdata,
    input wire                                        s_apb_pready,
    input wire [                                31:0] s_apb_prdata,
    input wire                                        s_apb_pslverr,
    input wire                                        irq,
    input wire [               `KPD_CEQ_IRQ_BITS-1:0] irq_status,
    input wire [               `KPD_CEQ_IRQ_BITS-1:0] irq_enable,
    input wire [                  `KPD_CEQ_CELLS-1:0] commit_pending,
    input wire [                  `KPD_CEQ_CELLS-1:0] commit_take,
    input wire [`KPD_CEQ_CELLS*`KPD_CEQ_CELL_CFG_W-1:0] cell_shadow,
    input wire [`KPD_CEQ_CELLS*`KPD_CEQ_CELL_CFG_W-1:0] cell_active,
    input wire [  `KPD_CEQ_DESCS*`KPD_CEQ_DESC_W-1:0] desc_shadow,
    input wire [  `KPD_CEQ_DESCS*`KPD_CEQ_DESC_W-1:0] desc_active,
    input wire                                        cell_wr,
    input wire [                 `KPD_CEQ_CELL_W-1:0] cell_sel,
    input wire [                                 5:0] cell_offset,
    input wire [               `KPD_CEQ_CELLS*16-1:0] dropped,
    input wire [               `KPD_CEQ_CELLS*16-1:0] framing,
    input wire [               `KPD_CEQ_CELLS*16-1:0] overlap,
    input wire [               `KPD_CEQ_CELLS*32-1:0] saturated
);

  localparam CELL_W = `KPD_CEQ_CELL_CFG_W;
  localparam DESC_W = `KPD_CEQ_DESC_W;
  localparam CELL_DESC_W = `KPD_CEQ_CORESETS * DESC_W;

  wire [`KPD_CEQ_CELLS-1:0] clear_dropped;
  wire [`KPD_CEQ_CELLS-1:0] clear_framing;
  wire [`KPD_CEQ_CELLS-1:0] clear_overlap;
  wire [`KPD_CEQ_CELLS-1:0] clear_saturated;

  // APB, no wait states
  a_pready_in_access :
  assert property (@(posedge clk) s_apb_pready |-> s_apb_psel && s_apb_penable)
  else $error("pready outside an access phase");

  a_no_wait_states :
  assert property (@(posedge clk) disable iff (!rst_n) s_apb_psel && s_apb_penable |-> s_apb_pready)
  else $error("access phase with a wait state");

  a_pready_low_in_reset :
  assert property (@(posedge clk) !rst_n |-> !s_apb_pready)
  else $error("pready high while rst_n is low");

  a_pslverr_with_pready :
  assert property (@(posedge clk) s_apb_pslverr |-> s_apb_pready)
  else $error("pslverr without pready");

  a_prdata_only_on_read :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(s_apb_pready && !s_apb_pwrite) |-> s_apb_prdata == 32'd0)
  else $error("prdata driven outside a read completion");

  a_error_reads_zero :
  assert property (@(posedge clk) s_apb_pslverr |-> s_apb_prdata == 32'd0)
  else $error("read with pslverr returned data");

  a_setup_then_access :
  assert property (@(posedge clk) disable iff (!rst_n)
      s_apb_psel && !s_apb_penable |=> s_apb_psel && s_apb_penable &&
      $stable(s_apb_paddr) && $stable(s_apb_pwrite) && $stable(s_apb_pwdata))
  else $error("setup phase not followed by its access phase");

  // interrupt
  a_irq_level :
  assert property (@(posedge clk) irq == (rst_n && |(irq_status & irq_enable)))
  else $error("irq differs from IRQ_STATUS & IRQ_ENABLE");

  a_commit_sets_irq :
  assert property (@(posedge clk) disable iff (!rst_n) |commit_take |=> irq_status[`KPD_CEQ_IRQ_COMMIT])
  else $error("copy without IRQ_STATUS.COMMIT");

  genvar c;
  generate
    for (c = 0; c < `KPD_CEQ_CELLS; c = c + 1) begin : g_cell
      // counter writes of this cell
      assign clear_dropped[c]   = cell_wr && cell_sel == c && cell_offset == `KPD_CEQ_CR_DROPPED;
      assign clear_framing[c]   = cell_wr && cell_sel == c && cell_offset == `KPD_CEQ_CR_FRAMING;
      assign clear_overlap[c]   = cell_wr && cell_sel == c && cell_offset == `KPD_CEQ_CR_OVERLAP;
      assign clear_saturated[c] = cell_wr && cell_sel == c && cell_offset == `KPD_CEQ_CR_SATURATED;

      // COMMIT and the copy
      a_commit_clear_by_copy :
      assert property (@(posedge clk) disable iff (!rst_n)
          $past(rst_n) && $fell(commit_pending[c]) |-> $past(commit_take[c]))
      else $error("COMMIT of cell %0d cleared without a copy", c);

      a_copy_cell :
      assert property (@(posedge clk) disable iff (!rst_n)
          $past(rst_n) && $past(commit_take[c]) |->
          cell_active[CELL_W*c+:CELL_W] == $past(cell_shadow[CELL_W*c+:CELL_W]))
      else $error("cell %0d settings not copied from the shadow bank", c);

      a_copy_descriptors :
      assert property (@(posedge clk) disable iff (!rst_n)
          $past(rst_n) && $past(commit_take[c]) |->
          desc_active[CELL_DESC_W*c+:CELL_DESC_W] == $past(desc_shadow[CELL_DESC_W*c+:CELL_DESC_W]))
      else $error("descriptors of cell %0d not copied from the shadow bank", c);

      a_active_held :
      assert property (@(posedge clk) disable iff (!rst_n)
          $past(rst_n) && !$past(commit_take[c]) |-> $stable(cell_active[CELL_W*c+:CELL_W]) &&
          $stable(desc_active[CELL_DESC_W*c+:CELL_DESC_W]))
      else $error("active bank of cell %0d changed without a copy", c);

      // counters only grow, and stay at their maximum, until a write clears them
      a_dropped_no_wrap :
      assert property (@(posedge clk) disable iff (!rst_n)
          $past(rst_n) && !$past(clear_dropped[c]) |-> dropped[16*c+:16] >= $past(dropped[16*c+:16]))
      else $error("DROPPED_RUNS of cell %0d went down without a write", c);

      a_framing_no_wrap :
      assert property (@(posedge clk) disable iff (!rst_n)
          $past(rst_n) && !$past(clear_framing[c]) |-> framing[16*c+:16] >= $past(framing[16*c+:16]))
      else $error("FRAMING of cell %0d went down without a write", c);

      a_overlap_no_wrap :
      assert property (@(posedge clk) disable iff (!rst_n)
          $past(rst_n) && !$past(clear_overlap[c]) |-> overlap[16*c+:16] >= $past(overlap[16*c+:16]))
      else $error("OVERLAP of cell %0d went down without a write", c);

      a_saturated_no_wrap :
      assert property (@(posedge clk) disable iff (!rst_n)
          $past(rst_n) && !$past(clear_saturated[c]) |-> saturated[32*c+:32] >= $past(saturated[32*c+:32]))
      else $error("SATURATED_LLRS of cell %0d went down without a write", c);

      a_counter_cleared :
      assert property (@(posedge clk) disable iff (!rst_n)
          $past(rst_n) && $past(clear_dropped[c]) |-> dropped[16*c+:16] == 16'd0)
      else $error("DROPPED_RUNS of cell %0d not cleared by its write", c);
    end
  endgenerate

endmodule

bind kpd_ceq_cfg kpd_ceq_cfg_checker u_kpd_ceq_cfg_checker (
    .clk           (clk),
    .rst_n         (rst_n),
    .s_apb_psel    (s_apb_psel),
    .s_apb_penable (s_apb_penable),
    .s_apb_pwrite  (s_apb_pwrite),
    .s_apb_paddr   (s_apb_paddr),
    .s_apb_pwdata  (s_apb_pwdata),
    .s_apb_pready  (s_apb_pready),
    .s_apb_prdata  (s_apb_prdata),
    .s_apb_pslverr (s_apb_pslverr),
    .irq           (irq),
    .irq_status    (irq_status_reg),
    .irq_enable    (irq_enable_reg),
    .commit_pending(commit_pending),
    .commit_take   (commit_take),
    .cell_shadow   ({g_cell[3].shadow_reg, g_cell[2].shadow_reg, g_cell[1].shadow_reg, g_cell[0].shadow_reg}),
    .cell_active   (cell_active),
    .desc_shadow   ({g_desc[47].shadow_reg, g_desc[46].shadow_reg, g_desc[45].shadow_reg,
        g_desc[44].shadow_reg, g_desc[43].shadow_reg, g_desc[42].shadow_reg,
        g_desc[41].shadow_reg, g_desc[40].shadow_reg, g_desc[39].shadow_reg,
        g_desc[38].shadow_reg, g_desc[37].shadow_reg, g_desc[36].shadow_reg,
        g_desc[35].shadow_reg, g_desc[34].shadow_reg, g_desc[33].shadow_reg,
        g_desc[32].shadow_reg, g_desc[31].shadow_reg, g_desc[30].shadow_reg,
        g_desc[29].shadow_reg, g_desc[28].shadow_reg, g_desc[27].shadow_reg,
        g_desc[26].shadow_reg, g_desc[25].shadow_reg, g_desc[24].shadow_reg,
        g_desc[23].shadow_reg, g_desc[22].shadow_reg, g_desc[21].shadow_reg,
        g_desc[20].shadow_reg, g_desc[19].shadow_reg, g_desc[18].shadow_reg,
        g_desc[17].shadow_reg, g_desc[16].shadow_reg, g_desc[15].shadow_reg,
        g_desc[14].shadow_reg, g_desc[13].shadow_reg, g_desc[12].shadow_reg,
        g_desc[11].shadow_reg, g_desc[10].shadow_reg, g_desc[9].shadow_reg,
        g_desc[8].shadow_reg, g_desc[7].shadow_reg, g_desc[6].shadow_reg,
        g_desc[5].shadow_reg, g_desc[4].shadow_reg, g_desc[3].shadow_reg,
        g_desc[2].shadow_reg, g_desc[1].shadow_reg, g_desc[0].shadow_reg}),
    .desc_active   (desc_active),
    .cell_wr       (cell_wr),
    .cell_sel      (cell_sel),
    .cell_offset   (cell_offset),
    .dropped       ({g_cell[3].dropped_reg, g_cell[2].dropped_reg, g_cell[1].dropped_reg,
        g_cell[0].dropped_reg}),
    .framing       ({g_cell[3].framing_reg, g_cell[2].framing_reg, g_cell[1].framing_reg,
        g_cell[0].framing_reg}),
    .overlap       ({g_cell[3].overlap_reg, g_cell[2].overlap_reg, g_cell[1].overlap_reg,
        g_cell[0].overlap_reg}),
    .saturated     ({g_cell[3].saturated_reg, g_cell[2].saturated_reg, g_cell[1].saturated_reg,
        g_cell[0].saturated_reg})
);
