// Assertions bound into kpd_cfg: APB protocol, plan request and COMMIT copy rules
`include "kpd_defs.vh"

module kpd_cfg_checker (
    input wire                               clk,
    input wire                               rst_n,
    input wire                               s_apb_psel,
    input wire                               s_apb_penable,
    input wire                               s_apb_pwrite,
    input wire [                       15:0] s_apb_paddr,
    input wire [                       31:0] s_apb_pwdata,
    input wire [                        3:0] s_apb_pstrb,
    input wire                               s_apb_pready,
    input wire [                       31:0] s_apb_prdata,
    input wire                               s_apb_pslverr,
    input wire                               plan_req_valid,
    input wire                               plan_req_ready,
    input wire [             `KPD_CELLS-1:0] plan_req_cells,
    input wire [`KPD_CELLS*`KPD_FRAME_W-1:0] plan_req_frame,
    input wire [ `KPD_CELLS*`KPD_SLOT_W-1:0] plan_req_slot,
    input wire [  `KPD_CELLS*`KPD_BWP_W-1:0] plan_req_bwp,
    input wire [             `KPD_CELLS-1:0] tick_pending,
    input wire                               act_rd_en,
    input wire [             `KPD_CELLS-1:0] act_copy_cells,
    input wire                               cfg_dp_reset,
    input wire                               irq,
    input wire [             `KPD_CELLS-1:0] copy_cells,
    input wire [             `KPD_CELLS-1:0] commit_bits,
    input wire [             `KPD_CELLS-1:0] commit_done,
    input wire                               apb_sh_en,
    input wire                               apb_sh_we,
    input wire                               copy_sh_en,
    input wire                               copy_act_we,
    input wire [        `KPD_CFG_ADDR_W-1:0] copy_act_addr,
    input wire [             `KPD_CELLS-1:0] plan_busy,
    input wire                               apb_act_en,
    input wire                               group_push,
    input wire                               group_push_ready,
    input wire [                       31:0] irq_status,
    input wire [                       31:0] irq_enable
);

  // APB
  a_pready_in_access :
  assert property (@(posedge clk) s_apb_pready |-> s_apb_psel && s_apb_penable)
  else $error("pready outside an access phase");

  a_pready_low_in_reset :
  assert property (@(posedge clk) !rst_n |-> !s_apb_pready)
  else $error("pready high while rst_n is low");

  a_pslverr_with_pready :
  assert property (@(posedge clk) disable iff (!rst_n) s_apb_pslverr |-> s_apb_pready)
  else $error("pslverr without pready");

  a_prdata_idle_zero :
  assert property (@(posedge clk) disable iff (!rst_n) !s_apb_pready |-> s_apb_prdata == 32'd0)
  else $error("prdata driven outside a read completion");

  a_setup_then_access :
  assert property (@(posedge clk) disable iff (!rst_n)
      s_apb_psel && !s_apb_penable |=> s_apb_psel && s_apb_penable)
  else $error("setup phase not followed by an access phase");

  a_access_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      s_apb_psel && s_apb_penable && !s_apb_pready |=>
      s_apb_psel && s_apb_penable && $stable(s_apb_paddr) && $stable(s_apb_pwrite) &&
      $stable(s_apb_pwdata) && $stable(s_apb_pstrb))
  else $error("APB signals changed during wait states");

  // plan request, dropped on purpose by the datapath reset
  a_request_held :
  assert property (@(posedge clk) disable iff (!rst_n || cfg_dp_reset)
      plan_req_valid && !plan_req_ready |=> plan_req_valid && $stable(plan_req_cells) &&
      $stable(plan_req_frame) && $stable(plan_req_slot) && $stable(plan_req_bwp))
  else $error("plan request changed or withdrawn before it was taken");

  a_request_not_empty :
  assert property (@(posedge clk) disable iff (!rst_n) plan_req_valid |-> plan_req_cells != 0)
  else $error("plan request without cells");

  a_request_pending :
  assert property (@(posedge clk) disable iff (!rst_n)
      plan_req_valid |-> (plan_req_cells & ~tick_pending) == 0)
  else $error("offered cell not shown in tick_pending");

  // Cells whose pending or running copy was there when a request of the cell
  // was offered. Such a copy belongs to that request, which the planner waits
  // for, and a later request of the cell may be offered while it runs.
  reg  [`KPD_CELLS-1:0] offered_copy_reg;
  reg                   request_waiting_reg;
  wire                  request_new = plan_req_valid && !request_waiting_reg;

  always @(posedge clk) request_waiting_reg <= rst_n && plan_req_valid && !plan_req_ready;

  always @(posedge clk) begin
    if (!rst_n) begin
      offered_copy_reg <= {`KPD_CELLS{1'b0}};
    end else begin
      offered_copy_reg <= (offered_copy_reg |
          ({`KPD_CELLS{request_new}} & plan_req_cells & copy_cells)) & ~commit_done;
    end
  end

  // A request is not offered while a copy of its cells waits for an earlier
  // request of the cell, that is, a copy that no offered request holds while
  // the planner still has an earlier request of the cell.
  a_request_copy_alone :
  assert property (@(posedge clk) disable iff (!rst_n)
      request_new |-> (plan_req_cells & copy_cells & plan_busy & ~offered_copy_reg) == 0)
  else $error("request offered with a copy that waits for an earlier request of its cell");

  // Every copy that a request is offered with is one the planner waits for.
  a_request_copy_shown :
  assert property (@(posedge clk) disable iff (!rst_n)
      request_new |-> (plan_req_cells & copy_cells & ~act_copy_cells) == 0)
  else $error("request offered with a copy that the planner is not told to wait for");

  a_copy_wait_in_copy :
  assert property (@(posedge clk) disable iff (!rst_n) (act_copy_cells & ~copy_cells) == 0)
  else $error("planner told to wait for a copy that is neither pending nor running");

  a_group_fifo_room :
  assert property (@(posedge clk) disable iff (!rst_n) group_push |-> group_push_ready)
  else $error("tick group FIFO overflow");

  // configuration RAM ports
  a_no_shadow_write_in_copy :
  assert property (@(posedge clk) disable iff (!rst_n) copy_cells != 0 |-> !apb_sh_en)
  else $error("APB shadow access while a copy is pending or running");

  a_no_shadow_write_while_copying :
  assert property (@(posedge clk) disable iff (!rst_n) copy_sh_en |-> !(apb_sh_en && apb_sh_we))
  else $error("shadow write while the copy reads the bank");

  a_shadow_port_shared :
  assert property (@(posedge clk) disable iff (!rst_n) !(apb_sh_en && copy_sh_en))
  else $error("APB and copy on the shadow port together");

  a_planner_first :
  assert property (@(posedge clk) disable iff (!rst_n) act_rd_en |-> !copy_act_we && !apb_act_en)
  else $error("planner read not served first");

  a_one_active_user :
  assert property (@(posedge clk) disable iff (!rst_n) !(copy_act_we && apb_act_en))
  else $error("APB read and copy write on the active port together");

  // COMMIT
  genvar cell_index;
  generate
    for (cell_index = 0; cell_index < `KPD_CELLS; cell_index = cell_index + 1) begin : g_cell
      a_commit_clear_after_copy :
      assert property (@(posedge clk) disable iff (!rst_n)
          $past(rst_n) && $fell(commit_bits[cell_index]) |-> $past(commit_done[cell_index]))
      else $error("COMMIT of cell %0d cleared without a copy", cell_index);

      a_copy_keeps_commit :
      assert property (@(posedge clk) disable iff (!rst_n)
          copy_cells[cell_index] |-> commit_bits[cell_index])
      else $error("copy of cell %0d without its COMMIT bit", cell_index);

      a_copy_after_plan :
      assert property (@(posedge clk) disable iff (!rst_n)
          copy_act_we && copy_act_addr[`KPD_CFG_ADDR_W-1-:`KPD_CELL_W] == cell_index |->
          !plan_busy[cell_index] || offered_copy_reg[cell_index])
      else $error("copy wrote cell %0d during an earlier request of it", cell_index);

      a_copy_wait_until_done :
      assert property (@(posedge clk) disable iff (!rst_n)
          $past(rst_n) && $fell(act_copy_cells[cell_index]) |-> $past(commit_done[cell_index]))
      else $error("planner released from the copy of cell %0d before it ended", cell_index);

      a_done_ends_copy :
      assert property (@(posedge clk) disable iff (!rst_n)
          commit_done[cell_index] |-> copy_cells[cell_index])
      else $error("copy of cell %0d ended without running", cell_index);
    end
  endgenerate

  // interrupt
  a_irq_level :
  assert property (@(posedge clk) disable iff (!rst_n) irq == |(irq_status & irq_enable))
  else $error("irq differs from IRQ_STATUS & IRQ_ENABLE");

endmodule

bind kpd_cfg kpd_cfg_checker u_kpd_cfg_checker (
    .clk             (clk),
    .rst_n           (rst_n),
    .s_apb_psel      (s_apb_psel),
    .s_apb_penable   (s_apb_penable),
    .s_apb_pwrite    (s_apb_pwrite),
    .s_apb_paddr     (s_apb_paddr),
    .s_apb_pwdata    (s_apb_pwdata),
    .s_apb_pstrb     (s_apb_pstrb),
    .s_apb_pready    (s_apb_pready),
    .s_apb_prdata    (s_apb_prdata),
    .s_apb_pslverr   (s_apb_pslverr),
    .plan_req_valid  (plan_req_valid),
    .plan_req_ready  (plan_req_ready),
    .plan_req_cells  (plan_req_cells),
    .plan_req_frame  (plan_req_frame),
    .plan_req_slot   (plan_req_slot),
    .plan_req_bwp    (plan_req_bwp),
    .tick_pending    (tick_pending),
    .act_rd_en       (act_rd_en),
    .act_copy_cells  (act_copy_cells),
    .cfg_dp_reset    (cfg_dp_reset),
    .irq             (irq),
    .copy_cells      (copy_cells),
    .commit_bits     (commit_bits),
    .commit_done     (commit_done),
    .apb_sh_en       (apb_sh_en),
    .apb_sh_we       (apb_sh_we),
    .copy_sh_en      (copy_sh_en),
    .copy_act_we     (copy_act_we),
    .copy_act_addr   (copy_act_addr),
    .plan_busy       (plan_busy),
    .apb_act_en      (apb_act_en),
    .group_push      (u_tick.push),
    .group_push_ready(u_tick.push_ready),
    .irq_status      (irq_status),
    .irq_enable      (irq_enable)
);
