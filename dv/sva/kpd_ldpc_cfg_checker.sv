// Assertions bound into kpd_ldpc_cfg: APB protocol, job FIFO, counters and interrupt
`include "kpd_ldpc_defs.vh"

module kpd_ldpc_cfg_checker (
    input wire                                      clk,
    input wire                                      rst_n,
    input wire                                      s_apb_psel,
    input wire                                      s_apb_penable,
    input wire                                      s_apb_pwrite,
    input wire [          `KPD_LDPC_APB_ADDR_W-1:0] s_apb_paddr,
    input wire [                              31:0] s_apb_pwdata,
    input wire                                      s_apb_pready,
    input wire [                              31:0] s_apb_prdata,
    input wire                                      s_apb_pslverr,
    input wire                                      job_valid,
    input wire                                      job_ready,
    input wire [              `KPD_LDPC_DESC_W-1:0] job_desc,
    input wire [                `KPD_LDPC_JOBS-1:0] queue_valid,
    input wire [`KPD_LDPC_JOBS*`KPD_LDPC_TAG_W-1:0] queue_tags,
    input wire                                      irq,
    input wire [               `KPD_LDPC_IRQ_W-1:0] irq_status,
    input wire [               `KPD_LDPC_IRQ_W-1:0] irq_enable,
    input wire                                      enable,
    input wire [         `KPD_LDPC_JOB_LEVEL_W-1:0] level,
    input wire                                      write_push,
    input wire                                      fifo_full,
    input wire                                      clear_counters,
    input wire [                          8*32-1:0] counters
);

  localparam LEVEL_W = `KPD_LDPC_JOB_LEVEL_W;
  localparam [LEVEL_W-1:0] DEPTH = `KPD_LDPC_JOBS;

  wire pop = job_valid && job_ready;
  wire push = write_push && !fifo_full;
  wire [`KPD_LDPC_JOBS:0] ones = (9'd1 << level) - 9'd1;

  // APB, exactly one wait state
  a_pready_in_access :
  assert property (@(posedge clk) s_apb_pready |-> s_apb_psel && s_apb_penable)
  else $error("pready outside an access phase");

  a_first_access_waits :
  assert property (@(posedge clk) disable iff (!rst_n)
      s_apb_psel && !s_apb_penable ##1 s_apb_psel && s_apb_penable |-> !s_apb_pready)
  else $error("pready in the first access cycle");

  a_second_access_ready :
  assert property (@(posedge clk) disable iff (!rst_n)
      s_apb_psel && !s_apb_penable ##1 s_apb_psel && s_apb_penable |=> s_apb_pready)
  else $error("no pready in the second access cycle");

  a_setup_then_access :
  assert property (@(posedge clk) disable iff (!rst_n)
      s_apb_psel && !s_apb_penable |=> s_apb_psel && s_apb_penable &&
      $stable(
      s_apb_paddr
  ) && $stable(
      s_apb_pwrite
  ) && $stable(
      s_apb_pwdata
  ))
  else $error("setup phase not followed by its access phase");

  a_pready_low_in_reset :
  assert property (@(posedge clk) !rst_n |-> !s_apb_pready && !irq)
  else $error("pready or irq high in reset");

  // from the second cycle of reset on, once the synchronous reset has acted
  a_no_job_in_reset :
  assert property (@(posedge clk) !rst_n ##1 !rst_n |-> !job_valid)
  else $error("job_valid high in reset");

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

  // job FIFO
  a_level_bound :
  assert property (@(posedge clk) disable iff (!rst_n) level <= DEPTH)
  else $error("FIFO level above eight");

  a_level_step :
  assert property (@(posedge clk) disable iff (!rst_n) $past(
      rst_n
  ) |-> level == $past(
      level
  ) + $past(
      push
  ) - $past(
      pop
  ))
  else $error("FIFO level changed without a push or pop");

  a_full_refused :
  assert property (@(posedge clk) disable iff (!rst_n)
      write_push && fifo_full |=> s_apb_pslverr && level <= DEPTH)
  else $error("push into a full FIFO without pslverr");

  a_job_valid :
  assert property (@(posedge clk) disable iff (!rst_n)
      job_valid == (enable && level != {LEVEL_W{1'b0}}))
  else $error("job_valid differs from ENABLE and a non-empty FIFO");

  a_head_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      job_valid && !job_ready ##1 job_valid |-> $stable(
      job_desc
  ))
  else $error("head of the FIFO changed without a pop");

  a_queue_valid :
  assert property (@(posedge clk) disable iff (!rst_n) queue_valid == ones[`KPD_LDPC_JOBS-1:0])
  else $error("queue_valid is not the FIFO level");

  a_queue_head_tag :
  assert property (@(posedge clk) disable iff (!rst_n)
      job_valid |-> queue_tags[`KPD_LDPC_TAG_W-1:0] == job_desc[`KPD_LDPC_D_TAG])
  else $error("entry 0 of queue_tags is not the head's tag");

  // interrupt
  a_irq_level :
  assert property (@(posedge clk) irq == (rst_n && |(irq_status & irq_enable)))
  else $error("irq differs from IRQ_STATUS & IRQ_ENABLE");

  // counters only grow until CLEAR_COUNTERS
  genvar counter;
  generate
    for (counter = 0; counter < 8; counter = counter + 1) begin : g_counter
      a_no_wrap :
      assert property (@(posedge clk) disable iff (!rst_n) $past(
          rst_n
      ) && !$past(
          clear_counters
      ) |-> counters[32*counter+:32] >= $past(
          counters[32*counter+:32]
      ))
      else $error("counter %0d went down without CLEAR_COUNTERS", counter);

      a_cleared :
      assert property (@(posedge clk) disable iff (!rst_n)
          clear_counters |=> counters[32*counter+:32] == 32'd0)
      else $error("counter %0d not cleared", counter);
    end
  endgenerate

endmodule

bind kpd_ldpc_cfg kpd_ldpc_cfg_checker u_kpd_ldpc_cfg_checker (
    .clk(clk),
    .rst_n(rst_n),
    .s_apb_psel(s_apb_psel),
    .s_apb_penable(s_apb_penable),
    .s_apb_pwrite(s_apb_pwrite),
    .s_apb_paddr(s_apb_paddr),
    .s_apb_pwdata(s_apb_pwdata),
    .s_apb_pready(s_apb_pready),
    .s_apb_prdata(s_apb_prdata),
    .s_apb_pslverr(s_apb_pslverr),
    .job_valid(job_valid),
    .job_ready(job_ready),
    .job_desc(job_desc),
    .queue_valid(queue_valid),
    .queue_tags(queue_tags),
    .irq(irq),
    .irq_status(irq_status_reg),
    .irq_enable(irq_enable_reg),
    .enable(enable_reg),
    .level(level),
    .write_push(write_push),
    .fifo_full(fifo_full),
    .clear_counters(clear_counters),
    .counters({
      count_iterations,
      count_push_rejects,
      count_axi_errors,
      count_framing,
      count_desc_errors,
      count_cb_crc,
      count_tb_crc,
      count_jobs
    })
);
