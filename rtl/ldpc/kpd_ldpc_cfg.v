// Registers, job FIFO, counters and interrupt of kpd_ldpc
//
// Every APB access takes exactly one wait state. The first access cycle
// decodes the live address, makes the write and registers the read data and
// the error, and the second returns them with pready. A push copies the
// staging words, the effective MAX_ITER and AXI_ATTR into the job FIFO. The
// counters and the interrupt status follow the status beats accepted on the
// top's status stream.
`include "kpd_ldpc_defs.vh"

module kpd_ldpc_cfg (
    input  wire                                      clk,
    input  wire                                      rst_n,
    input  wire                                      s_apb_psel,
    input  wire                                      s_apb_penable,
    input  wire                                      s_apb_pwrite,
    // byte address, bits 1:0 are ignored
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [          `KPD_LDPC_APB_ADDR_W-1:0] s_apb_paddr,
    /* verilator lint_on UNUSEDSIGNAL */
    input  wire [                              31:0] s_apb_pwdata,
    // every write is a whole word and the protection type is not checked
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [                               3:0] s_apb_pstrb,
    input  wire [                               2:0] s_apb_pprot,
    /* verilator lint_on UNUSEDSIGNAL */
    output wire                                      s_apb_pready,
    output wire [                              31:0] s_apb_prdata,
    output wire                                      s_apb_pslverr,
    // head of the job FIFO and the queued tags
    output wire                                      job_valid,
    input  wire                                      job_ready,
    output wire [              `KPD_LDPC_DESC_W-1:0] job_desc,
    output wire [                `KPD_LDPC_JOBS-1:0] queue_valid,
    output wire [`KPD_LDPC_JOBS*`KPD_LDPC_TAG_W-1:0] queue_tags,
    // status beats as the top's status stream hands them over
    input  wire                                      sts_valid,
    input  wire                                      sts_ready,
    // bits 63:60 of the beat are zero
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [               `KPD_LDPC_STS_W-1:0] sts_data,
    /* verilator lint_on UNUSEDSIGNAL */
    output wire                                      irq
);

  localparam DESC_W = `KPD_LDPC_DESC_W;
  localparam IRQ_W = `KPD_LDPC_IRQ_W;
  localparam LEVEL_W = `KPD_LDPC_JOB_LEVEL_W;
  localparam ITER_W = `KPD_LDPC_ITER_W;
  localparam ADDR_W = `KPD_LDPC_APB_ADDR_W;
  localparam STAGING = 8;
  localparam STARTED_W = 8;

  // APB
  reg                   ack_reg;
  reg  [          31:0] rdata_reg;
  reg                   error_reg;
  reg                   read_reg;
  wire                  access;
  wire                  write;
  wire [    ADDR_W-1:0] address;
  reg                   mapped;
  reg                   writable;
  reg  [          31:0] read_data;

  // registers
  reg                   enable_reg;
  reg  [     IRQ_W-1:0] irq_status_reg;
  reg  [     IRQ_W-1:0] irq_enable_reg;
  reg  [    ITER_W-1:0] max_iter_reg;
  reg  [           6:0] axi_attr_reg;
  reg  [STAGING*32-1:0] staging_reg;
  reg                   irq_reg;
  wire [     IRQ_W-1:0] irq_events;
  wire [     IRQ_W-1:0] irq_status_next;
  wire [     IRQ_W-1:0] irq_enable_next;

  // write strobes
  wire                  write_ctrl;
  wire                  write_irq_status;
  wire                  write_irq_enable;
  wire                  write_max_iter;
  wire                  write_axi_attr;
  wire                  write_staging;
  wire                  write_push;
  wire                  clear_counters;

  // job FIFO
  wire [    DESC_W-1:0] push_desc;
  wire                  fifo_full;
  wire [   LEVEL_W-1:0] level;
  wire                  pop;
  wire                  push_refused;
  wire [    ITER_W-1:0] staged_max_iter;
  reg  [ STARTED_W-1:0] started_reg;
  wire                  busy;

  // status beat fields
  wire                  sts_take;
  wire                  sts_missing;
  wire                  sts_framing;
  wire                  sts_axi_error;
  wire [          31:0] count_jobs;
  wire [          31:0] count_tb_crc;
  wire [          31:0] count_cb_crc;
  wire [          31:0] count_desc_errors;
  wire [          31:0] count_framing;
  wire [          31:0] count_axi_errors;
  wire [          31:0] count_push_rejects;
  wire [          31:0] count_iterations;

  // First access cycle. The decode uses the live address, which APB holds
  // from the setup phase, so an access whose setup phase is the first cycle
  // after reset needs nothing from before it.
  assign access  = rst_n && s_apb_psel && s_apb_penable && !ack_reg;
  assign write   = access && s_apb_pwrite;
  assign address = {s_apb_paddr[ADDR_W-1:2], 2'b00};

  always @* begin
    mapped   = 1'b1;
    writable = 1'b1;
    case (address)
      `KPD_LDPC_R_ID, `KPD_LDPC_R_VERSION, `KPD_LDPC_R_STATUS: writable = 1'b0;
      `KPD_LDPC_R_CTRL, `KPD_LDPC_R_IRQ_STATUS, `KPD_LDPC_R_IRQ_ENABLE: writable = 1'b1;
      `KPD_LDPC_R_MAX_ITER, `KPD_LDPC_R_AXI_ATTR, `KPD_LDPC_R_JOB_PUSH: writable = 1'b1;
      `KPD_LDPC_R_JOBS, `KPD_LDPC_R_TB_CRC_FAIL, `KPD_LDPC_R_CB_CRC_FAIL: writable = 1'b0;
      `KPD_LDPC_R_DESC_ERRORS, `KPD_LDPC_R_FRAMING, `KPD_LDPC_R_AXI_ERRORS: writable = 1'b0;
      `KPD_LDPC_R_PUSH_REJECTS, `KPD_LDPC_R_ITERATIONS: writable = 1'b0;
      default: begin
        mapped = address >= `KPD_LDPC_R_JOB_DESC0 && address < `KPD_LDPC_R_JOB_PUSH;
      end
    endcase
  end

  assign write_ctrl = write && address == `KPD_LDPC_R_CTRL;
  assign write_irq_status = write && address == `KPD_LDPC_R_IRQ_STATUS;
  assign write_irq_enable = write && address == `KPD_LDPC_R_IRQ_ENABLE;
  assign write_max_iter = write && address == `KPD_LDPC_R_MAX_ITER;
  assign write_axi_attr = write && address == `KPD_LDPC_R_AXI_ATTR;
  assign write_staging    = write && address >= `KPD_LDPC_R_JOB_DESC0 &&
      address < `KPD_LDPC_R_JOB_PUSH;
  assign write_push = write && address == `KPD_LDPC_R_JOB_PUSH;
  assign clear_counters = write_ctrl && s_apb_pwdata[1];
  assign push_refused = write_push && fifo_full;

  // read mux
  always @* begin
    case (address)
      `KPD_LDPC_R_ID: read_data = `KPD_LDPC_ID_VALUE;
      `KPD_LDPC_R_VERSION: read_data = `KPD_LDPC_VERSION_VALUE;
      `KPD_LDPC_R_CTRL: read_data = {31'd0, enable_reg};
      `KPD_LDPC_R_STATUS: read_data = {20'd0, level, 7'd0, busy};
      `KPD_LDPC_R_IRQ_STATUS: read_data = {{(32 - IRQ_W) {1'b0}}, irq_status_reg};
      `KPD_LDPC_R_IRQ_ENABLE: read_data = {{(32 - IRQ_W) {1'b0}}, irq_enable_reg};
      `KPD_LDPC_R_MAX_ITER: read_data = {{(32 - ITER_W) {1'b0}}, max_iter_reg};
      `KPD_LDPC_R_AXI_ATTR: read_data = {25'd0, axi_attr_reg};
      `KPD_LDPC_R_JOBS: read_data = count_jobs;
      `KPD_LDPC_R_TB_CRC_FAIL: read_data = count_tb_crc;
      `KPD_LDPC_R_CB_CRC_FAIL: read_data = count_cb_crc;
      `KPD_LDPC_R_DESC_ERRORS: read_data = count_desc_errors;
      `KPD_LDPC_R_FRAMING: read_data = count_framing;
      `KPD_LDPC_R_AXI_ERRORS: read_data = count_axi_errors;
      `KPD_LDPC_R_PUSH_REJECTS: read_data = count_push_rejects;
      `KPD_LDPC_R_ITERATIONS: read_data = count_iterations;
      default: begin
        if (address >= `KPD_LDPC_R_JOB_DESC0 && address < `KPD_LDPC_R_JOB_PUSH) begin
          read_data = staging_reg[32*address[4:2]+:32];
        end else begin
          read_data = 32'd0;
        end
      end
    endcase
  end

  // second access cycle
  always @(posedge clk) begin
    if (!rst_n) begin
      ack_reg   <= 1'b0;
      rdata_reg <= 32'd0;
      error_reg <= 1'b0;
      read_reg  <= 1'b0;
    end else begin
      ack_reg   <= access;
      read_reg  <= access && !s_apb_pwrite;
      error_reg <= access && (!mapped || (s_apb_pwrite && !writable) || push_refused);
      rdata_reg <= (access && !s_apb_pwrite && mapped) ? read_data : 32'd0;
    end
  end

  // control registers
  always @(posedge clk) begin
    if (!rst_n) begin
      enable_reg     <= 1'b0;
      irq_enable_reg <= {IRQ_W{1'b0}};
      max_iter_reg   <= `KPD_LDPC_MAX_ITER_RESET;
      axi_attr_reg   <= 7'd0;
    end else begin
      if (write_ctrl) enable_reg <= s_apb_pwdata[0];
      if (write_irq_enable) irq_enable_reg <= s_apb_pwdata[IRQ_W-1:0];
      if (write_max_iter) begin
        max_iter_reg <= (s_apb_pwdata[ITER_W-1:0] == {ITER_W{1'b0}}) ?
            {{(ITER_W - 1) {1'b0}}, 1'b1} : s_apb_pwdata[ITER_W-1:0];
      end
      if (write_axi_attr) axi_attr_reg <= s_apb_pwdata[6:0];
    end
  end

  // staging words of the next job
  genvar word;
  generate
    for (word = 0; word < STAGING; word = word + 1) begin : g_staging
      localparam [2:0] INDEX = word;
      always @(posedge clk) begin
        if (!rst_n) begin
          staging_reg[32*word+:32] <= 32'd0;
        end else if (write_staging && address[4:2] == INDEX) begin
          staging_reg[32*word+:32] <= s_apb_pwdata;
        end
      end
    end
  endgenerate

  // descriptor as the push copies it
  assign staged_max_iter = staging_reg[23:18];

  assign push_desc[`KPD_LDPC_D_TAG] = staging_reg[7:0];
  assign push_desc[`KPD_LDPC_D_BG] = staging_reg[8];
  assign push_desc[`KPD_LDPC_D_RV] = staging_reg[10:9];
  assign push_desc[`KPD_LDPC_D_QM] = staging_reg[14:11];
  assign push_desc[`KPD_LDPC_D_NL] = staging_reg[17:15];
  assign push_desc[`KPD_LDPC_D_MAX_ITER] =
      (staged_max_iter == {ITER_W{1'b0}}) ? max_iter_reg : staged_max_iter;
  assign push_desc[`KPD_LDPC_D_ET] = staging_reg[24];
  assign push_desc[`KPD_LDPC_D_COMBINE] = staging_reg[25];
  assign push_desc[`KPD_LDPC_D_WRITE_BACK] = staging_reg[26];
  assign push_desc[`KPD_LDPC_D_TBS] = staging_reg[32+:21];
  assign push_desc[`KPD_LDPC_D_G] = staging_reg[64+:24];
  assign push_desc[`KPD_LDPC_D_TBS_LBRM] = staging_reg[96+:21];
  assign push_desc[`KPD_LDPC_D_BASE] = {staging_reg[160+:8], staging_reg[128+:32]};
  assign push_desc[`KPD_LDPC_D_STORED_LEN] = staging_reg[192+:10];
  assign push_desc[`KPD_LDPC_D_CACHE] = axi_attr_reg[3:0];
  assign push_desc[`KPD_LDPC_D_PROT] = axi_attr_reg[6:4];

  kpd_ldpc_cfg_fifo u_fifo (
      .clk        (clk),
      .rst_n      (rst_n),
      .push       (write_push),
      .push_desc  (push_desc),
      .full       (fifo_full),
      .pop        (pop),
      .head_desc  (job_desc),
      .level      (level),
      .queue_valid(queue_valid),
      .queue_tags (queue_tags)
  );

  assign job_valid = enable_reg && level != {LEVEL_W{1'b0}};
  assign pop       = job_valid && job_ready;

  // jobs popped whose status beat has not been accepted
  always @(posedge clk) begin
    if (!rst_n) begin
      started_reg <= {STARTED_W{1'b0}};
    end else if (pop && !sts_take) begin
      started_reg <= started_reg + 1'b1;
    end else if (sts_take && !pop && started_reg != {STARTED_W{1'b0}}) begin
      started_reg <= started_reg - 1'b1;
    end
  end

  assign busy          = level != {LEVEL_W{1'b0}} || started_reg != {STARTED_W{1'b0}};

  // status beat events
  assign sts_take      = sts_valid && sts_ready;
  assign sts_missing   = sts_data[`KPD_LDPC_S_MISSING];
  assign sts_framing   = sts_missing || sts_data[`KPD_LDPC_S_SHORT] || sts_data[`KPD_LDPC_S_LONG];
  assign sts_axi_error = sts_data[`KPD_LDPC_S_READ_ERROR] || sts_data[`KPD_LDPC_S_WRITE_ERROR];

  kpd_ldpc_cfg_count u_count_jobs (
      .clk        (clk),
      .rst_n      (rst_n),
      .clear      (clear_counters),
      .event_valid(sts_take),
      .amount     (1'b1),
      .count      (count_jobs)
  );

  kpd_ldpc_cfg_count u_count_tb_crc (
      .clk        (clk),
      .rst_n      (rst_n),
      .clear      (clear_counters),
      .event_valid(sts_take && sts_data[`KPD_LDPC_S_TB_CRC_FAIL]),
      .amount     (1'b1),
      .count      (count_tb_crc)
  );

  kpd_ldpc_cfg_count #(
      .ADD_W(9)
  ) u_count_cb_crc (
      .clk        (clk),
      .rst_n      (rst_n),
      .clear      (clear_counters),
      .event_valid(sts_take),
      .amount     (sts_data[`KPD_LDPC_S_CB_FAILS]),
      .count      (count_cb_crc)
  );

  kpd_ldpc_cfg_count u_count_desc_errors (
      .clk        (clk),
      .rst_n      (rst_n),
      .clear      (clear_counters),
      .event_valid(sts_take && sts_data[`KPD_LDPC_S_DESC_ERROR]),
      .amount     (1'b1),
      .count      (count_desc_errors)
  );

  kpd_ldpc_cfg_count u_count_framing (
      .clk        (clk),
      .rst_n      (rst_n),
      .clear      (clear_counters),
      .event_valid(sts_take && sts_framing),
      .amount     (1'b1),
      .count      (count_framing)
  );

  kpd_ldpc_cfg_count u_count_axi_errors (
      .clk        (clk),
      .rst_n      (rst_n),
      .clear      (clear_counters),
      .event_valid(sts_take && sts_axi_error),
      .amount     (1'b1),
      .count      (count_axi_errors)
  );

  kpd_ldpc_cfg_count u_count_push_rejects (
      .clk        (clk),
      .rst_n      (rst_n),
      .clear      (clear_counters),
      .event_valid(push_refused),
      .amount     (1'b1),
      .count      (count_push_rejects)
  );

  kpd_ldpc_cfg_count #(
      .ADD_W(`KPD_LDPC_ITERS_W)
  ) u_count_iterations (
      .clk        (clk),
      .rst_n      (rst_n),
      .clear      (clear_counters),
      .event_valid(sts_take),
      .amount     (sts_data[`KPD_LDPC_S_ITERATIONS]),
      .count      (count_iterations)
  );

  // interrupt status, a new event beats a clear of the same bit
  assign irq_events[`KPD_LDPC_IRQ_JOB_DONE] = sts_take;
  assign irq_events[`KPD_LDPC_IRQ_DESC_ERROR] = sts_take && sts_data[`KPD_LDPC_S_DESC_ERROR];
  assign irq_events[`KPD_LDPC_IRQ_FRAMING] = sts_take && sts_framing;
  assign irq_events[`KPD_LDPC_IRQ_AXI_ERROR] = sts_take && sts_axi_error;
  assign irq_events[`KPD_LDPC_IRQ_CRC_FAIL] = sts_take && sts_data[`KPD_LDPC_S_TB_CRC_FAIL];
  assign irq_events[`KPD_LDPC_IRQ_PUSH_REJECT] = push_refused;

  assign irq_status_next = (write_irq_status ?
                            (irq_status_reg & ~s_apb_pwdata[IRQ_W-1:0]) : irq_status_reg) |
      irq_events;
  assign irq_enable_next = write_irq_enable ? s_apb_pwdata[IRQ_W-1:0] : irq_enable_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      irq_status_reg <= {IRQ_W{1'b0}};
      irq_reg        <= 1'b0;
    end else begin
      irq_status_reg <= irq_status_next;
      irq_reg        <= |(irq_status_next & irq_enable_next);
    end
  end

  // APB response
  assign s_apb_pready  = rst_n && ack_reg;
  assign s_apb_pslverr = rst_n && ack_reg && error_reg;
  assign s_apb_prdata  = (ack_reg && read_reg) ? rdata_reg : 32'd0;
  assign irq           = irq_reg && rst_n;

endmodule
