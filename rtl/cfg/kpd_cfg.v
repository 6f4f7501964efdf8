// Configuration block: APB registers, configuration RAM and slot ticks
//
// Software writes the shadow bank over APB and sets COMMIT. At the cell's
// next accepted tick the cell's words are copied into the active bank. The
// copy waits until the planner holds no earlier request of the cell, and the
// tick is offered to the planner as a plan request once that wait is over, so
// the copy may still run. The planner then loads the cell only after the copy
// has ended. The planner reads the active bank with priority over the APB
// debug reads and the copy writes.
`include "kpd_defs.vh"

module kpd_cfg (
    input  wire                               clk,
    input  wire                               rst_n,
    input  wire                               s_apb_psel,
    input  wire                               s_apb_penable,
    input  wire                               s_apb_pwrite,
    input  wire [                       15:0] s_apb_paddr,
    input  wire [                       31:0] s_apb_pwdata,
    input  wire [                        3:0] s_apb_pstrb,
    // protection type has no meaning here
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [                        2:0] s_apb_pprot,
    /* verilator lint_on UNUSEDSIGNAL */
    output wire                               s_apb_pready,
    output wire [                       31:0] s_apb_prdata,
    output wire                               s_apb_pslverr,
    input  wire [             `KPD_CELLS-1:0] slot_tick,
    input  wire [`KPD_CELLS*`KPD_FRAME_W-1:0] slot_frame,
    input  wire [ `KPD_CELLS*`KPD_SLOT_W-1:0] slot_num,
    input  wire [  `KPD_CELLS*`KPD_BWP_W-1:0] slot_bwp,
    output wire                               plan_req_valid,
    input  wire                               plan_req_ready,
    output wire [             `KPD_CELLS-1:0] plan_req_cells,
    output wire [`KPD_CELLS*`KPD_FRAME_W-1:0] plan_req_frame,
    output wire [ `KPD_CELLS*`KPD_SLOT_W-1:0] plan_req_slot,
    output wire [  `KPD_CELLS*`KPD_BWP_W-1:0] plan_req_bwp,
    output wire [             `KPD_CELLS-1:0] tick_pending,
    input  wire [             `KPD_CELLS-1:0] plan_busy,
    input  wire                               act_rd_en,
    input  wire [        `KPD_CFG_ADDR_W-1:0] act_rd_addr,
    output wire [                       31:0] act_rd_data,
    output wire [             `KPD_CELLS-1:0] act_copy_cells,
    output wire                               cfg_dp_reset,
    output wire [             `KPD_CELLS-1:0] cfg_cell_primary,
    output wire [           2*`KPD_CELLS-1:0] cfg_cell_band,
    output wire [           6*`KPD_CELLS-1:0] cfg_m_max,
    output wire [           8*`KPD_CELLS-1:0] cfg_c_max,
    output wire [                        4:0] cfg_n_cap,
    output wire [           4*`KPD_CELLS-1:0] cfg_n_cells,
    input  wire [           `KPD_CAUSE_W-1:0] err_event,
    input  wire                               result_event,
    input  wire [                        4:0] result_level,
    input  wire                               dp_busy,
    output wire                               irq
);

  localparam CAUSES = `KPD_E_OVERBOOK_PCELL + 1;
  localparam BANK_DEPTH = `KPD_CELLS * `KPD_CFG_WORDS;

  wire                       ctrl_enable;
  wire [     `KPD_CELLS-1:0] cell_enable;
  wire [     `KPD_CELLS-1:0] commit_bits;
  wire [     `KPD_CELLS-1:0] commit_done;
  wire [     `KPD_CELLS-1:0] copy_cells;
  wire [     `KPD_CELLS-1:0] copy_request;
  wire [     `KPD_CELLS-1:0] head_cells;
  wire [     `KPD_CELLS-1:0] offer_cells;
  wire [     `KPD_CELLS-1:0] held_cells;
  wire [     `KPD_CELLS-1:0] offered_cells;
  wire                       overrun;

  wire [               31:0] irq_status;
  wire [               31:0] irq_enable;
  wire [               31:0] busy_cycles;
  wire [      16*CAUSES-1:0] err_count;
  wire                       irq_status_wr;
  wire                       irq_enable_wr;
  wire                       busy_cycles_wr;
  wire [         CAUSES-1:0] err_count_clear;
  wire [               31:0] wr_data;
  wire [   `KPD_CAUSE_W-1:0] err_all;

  // shadow bank port
  wire                       apb_sh_en;
  wire                       apb_sh_we;
  wire [`KPD_CFG_ADDR_W-1:0] apb_sh_addr;
  wire [               31:0] apb_sh_wdata;
  wire                       copy_sh_en;
  wire [`KPD_CFG_ADDR_W-1:0] copy_sh_addr;
  wire                       sh_en;
  wire                       sh_we;
  wire [`KPD_CFG_ADDR_W-1:0] sh_addr;
  wire [               31:0] sh_rdata;

  // active bank port
  wire                       apb_act_en;
  wire [`KPD_CFG_ADDR_W-1:0] apb_act_addr;
  wire                       copy_act_we;
  wire [`KPD_CFG_ADDR_W-1:0] copy_act_addr;
  wire [               31:0] copy_act_wdata;
  wire                       act_en;
  wire [`KPD_CFG_ADDR_W-1:0] act_addr;
  wire [               31:0] act_rdata;

  kpd_cfg_apb #(
      .CAUSES(CAUSES)
  ) u_apb (
      .clk            (clk),
      .rst_n          (rst_n),
      .s_apb_psel     (s_apb_psel),
      .s_apb_penable  (s_apb_penable),
      .s_apb_pwrite   (s_apb_pwrite),
      .s_apb_paddr    (s_apb_paddr),
      .s_apb_pwdata   (s_apb_pwdata),
      .s_apb_pstrb    (s_apb_pstrb),
      .s_apb_pready   (s_apb_pready),
      .s_apb_prdata   (s_apb_prdata),
      .s_apb_pslverr  (s_apb_pslverr),
      .copy_busy      (|copy_cells),
      .copy_cells     (copy_cells),
      .commit_done    (commit_done),
      .tick_pending   (tick_pending),
      .dp_busy        (dp_busy),
      .result_level   (result_level),
      .irq_status     (irq_status),
      .irq_enable     (irq_enable),
      .busy_cycles    (busy_cycles),
      .err_count      (err_count),
      .ctrl_enable    (ctrl_enable),
      .ctrl_dp_reset  (cfg_dp_reset),
      .cell_enable    (cell_enable),
      .cell_primary   (cfg_cell_primary),
      .cell_band      (cfg_cell_band),
      .commit_bits    (commit_bits),
      .m_max          (cfg_m_max),
      .c_max          (cfg_c_max),
      .n_cap          (cfg_n_cap),
      .n_cells        (cfg_n_cells),
      .irq_status_wr  (irq_status_wr),
      .irq_enable_wr  (irq_enable_wr),
      .busy_cycles_wr (busy_cycles_wr),
      .err_count_clear(err_count_clear),
      .wr_data        (wr_data),
      .sh_en          (apb_sh_en),
      .sh_we          (apb_sh_we),
      .sh_addr        (apb_sh_addr),
      .sh_wdata       (apb_sh_wdata),
      .sh_rdata       (sh_rdata),
      .act_plan_rd    (act_rd_en),
      .act_en         (apb_act_en),
      .act_addr       (apb_act_addr),
      .act_rdata      (act_rdata)
  );

  kpd_cfg_tick u_tick (
      .clk           (clk),
      .rst_n         (rst_n),
      .slot_tick     (slot_tick),
      .slot_frame    (slot_frame),
      .slot_num      (slot_num),
      .slot_bwp      (slot_bwp),
      .ctrl_enable   (ctrl_enable),
      .ctrl_dp_reset (cfg_dp_reset),
      .cell_enable   (cell_enable),
      .commit_bits   (commit_bits),
      .copy_cells    (copy_cells),
      .held_cells    (held_cells),
      .copy_request  (copy_request),
      .head_cells    (head_cells),
      .offer_cells   (offer_cells),
      .offered_cells (offered_cells),
      .overrun       (overrun),
      .plan_req_valid(plan_req_valid),
      .plan_req_ready(plan_req_ready),
      .plan_req_cells(plan_req_cells),
      .plan_req_frame(plan_req_frame),
      .plan_req_slot (plan_req_slot),
      .plan_req_bwp  (plan_req_bwp),
      .tick_pending  (tick_pending)
  );

  kpd_cfg_copy u_copy (
      .clk          (clk),
      .rst_n        (rst_n),
      .copy_request (copy_request),
      .head_cells   (head_cells),
      .offer_cells  (offer_cells),
      .planned_cells(plan_busy | offered_cells),
      .act_port_busy(act_rd_en | apb_act_en),
      .copy_cells   (copy_cells),
      .copy_done    (commit_done),
      .held_cells   (held_cells),
      .wait_cells   (act_copy_cells),
      .sh_rd_en     (copy_sh_en),
      .sh_rd_addr   (copy_sh_addr),
      .sh_rdata     (sh_rdata),
      .act_wr_en    (copy_act_we),
      .act_wr_addr  (copy_act_addr),
      .act_wr_data  (copy_act_wdata)
  );

  assign err_all = err_event | {{(`KPD_CAUSE_W - 1) {1'b0}}, overrun};

  kpd_cfg_status #(
      .CAUSES(CAUSES)
  ) u_status (
      .clk            (clk),
      .rst_n          (rst_n),
      .err_event      (err_all),
      .result_event   (result_event),
      .dp_busy        (dp_busy),
      .irq_status_wr  (irq_status_wr),
      .irq_enable_wr  (irq_enable_wr),
      .busy_cycles_wr (busy_cycles_wr),
      .err_count_clear(err_count_clear),
      .wr_data        (wr_data),
      .irq_status     (irq_status),
      .irq_enable     (irq_enable),
      .busy_cycles    (busy_cycles),
      .err_count      (err_count),
      .irq            (irq)
  );

  // The APB only reaches the shadow bank while no copy is pending or
  // running, and the copy only runs then, so the two never meet.
  assign sh_en   = apb_sh_en | copy_sh_en;
  assign sh_we   = apb_sh_we;
  assign sh_addr = copy_sh_en ? copy_sh_addr : apb_sh_addr;

  kpd_ram_sp #(
      .DEPTH (BANK_DEPTH),
      .WIDTH (32),
      .ADDR_W(`KPD_CFG_ADDR_W)
  ) u_shadow (
      .clk  (clk),
      .en   (sh_en),
      .we   (sh_we),
      .addr (sh_addr),
      .wdata(apb_sh_wdata),
      .rdata(sh_rdata)
  );

  // planner first, then APB debug reads, then copy writes
  assign act_en   = act_rd_en | apb_act_en | copy_act_we;
  assign act_addr = act_rd_en ? act_rd_addr : (apb_act_en ? apb_act_addr : copy_act_addr);

  kpd_ram_sp #(
      .DEPTH (BANK_DEPTH),
      .WIDTH (32),
      .ADDR_W(`KPD_CFG_ADDR_W)
  ) u_active (
      .clk  (clk),
      .en   (act_en),
      .we   (copy_act_we),
      .addr (act_addr),
      .wdata(copy_act_wdata),
      .rdata(act_rdata)
  );

  assign act_rd_data = act_rdata;

endmodule
