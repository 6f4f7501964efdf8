// Unit testbench of kpd_ldpc_cfg with a cycle model of the register map
`include "kpd_ldpc_defs.vh"

module tb_kpd_ldpc_cfg;

  localparam DESC_W = `KPD_LDPC_DESC_W;
  localparam JOBS = `KPD_LDPC_JOBS;
  localparam TAG_W = `KPD_LDPC_TAG_W;

  logic                  clk = 1'b0;
  logic                  rst_n;
  logic                  psel;
  logic                  penable;
  logic                  pwrite;
  logic [          11:0] paddr;
  logic [          31:0] pwdata;
  logic [           3:0] pstrb;
  logic [           2:0] pprot;
  wire                   pready;
  wire  [          31:0] prdata;
  wire                   pslverr;
  wire                   job_valid;
  logic                  job_ready;
  wire  [    DESC_W-1:0] job_desc;
  wire  [      JOBS-1:0] queue_valid;
  wire  [JOBS*TAG_W-1:0] queue_tags;
  logic                  sts_valid;
  logic                  sts_ready;
  logic [          63:0] sts_data;
  wire                   irq;

  always #5 clk = ~clk;

  kpd_ldpc_cfg dut (
      .clk          (clk),
      .rst_n        (rst_n),
      .s_apb_psel   (psel),
      .s_apb_penable(penable),
      .s_apb_pwrite (pwrite),
      .s_apb_paddr  (paddr),
      .s_apb_pwdata (pwdata),
      .s_apb_pstrb  (pstrb),
      .s_apb_pprot  (pprot),
      .s_apb_pready (pready),
      .s_apb_prdata (prdata),
      .s_apb_pslverr(pslverr),
      .job_valid    (job_valid),
      .job_ready    (job_ready),
      .job_desc     (job_desc),
      .queue_valid  (queue_valid),
      .queue_tags   (queue_tags),
      .sts_valid    (sts_valid),
      .sts_ready    (sts_ready),
      .sts_data     (sts_data),
      .irq          (irq)
  );

  // ---------------------------------------------------------------------
  // bookkeeping
  // ---------------------------------------------------------------------
  int passed = 0;
  int failed = 0;
  int errors = 0;
  int reads_checked = 0;
  string first_error;

  function automatic void fail(string msg);
    if (errors == 0) first_error = msg;
    errors++;
  endfunction

  function automatic void check(bit cond, string msg);
    if (!cond) fail(msg);
  endfunction

  task automatic finish_test(string name);
    if (errors == 0) begin
      $display("PASS %s", name);
      passed++;
    end else begin
      $display("FAIL %s: %s (%0d errors)", name, first_error, errors);
      failed++;
    end
    errors = 0;
  endtask

  int unsigned rng_state;

  function automatic int unsigned rnd();
    rng_state ^= rng_state << 13;
    rng_state ^= rng_state >> 17;
    rng_state ^= rng_state << 5;
    return rng_state;
  endfunction

  function automatic int below(int limit);
    return int'(rnd() % limit);
  endfunction

  // ---------------------------------------------------------------------
  // register model, written from the register table
  // ---------------------------------------------------------------------
  bit              m_enable;
  bit [       5:0] m_irq_status;
  bit [       5:0] m_irq_enable;
  bit [       5:0] m_max_iter;
  bit [       6:0] m_axi_attr;
  bit [      31:0] m_staging    [8];
  bit [DESC_W-1:0] m_fifo       [$];
  bit [      31:0] m_count      [8];
  int              m_started;
  bit              m_ack;
  bit [      31:0] m_rdata;
  bit              m_error;
  bit              m_is_read;

  localparam C_JOBS = 0;
  localparam C_TB_CRC = 1;
  localparam C_CB_CRC = 2;
  localparam C_DESC = 3;
  localparam C_FRAMING = 4;
  localparam C_AXI = 5;
  localparam C_PUSH = 6;
  localparam C_ITER = 7;

  function automatic void model_reset();
    m_enable = 0;
    m_irq_status = 0;
    m_irq_enable = 0;
    m_max_iter = 8;
    m_axi_attr = 0;
    foreach (m_staging[i]) m_staging[i] = 0;
    m_fifo.delete();
    foreach (m_count[i]) m_count[i] = 0;
    m_started = 0;
    m_ack = 0;
    m_rdata = 0;
    m_error = 0;
    m_is_read = 0;
  endfunction

  function automatic bit [DESC_W-1:0] model_desc();
    bit [DESC_W-1:0] d = '0;
    bit [5:0] iter = m_staging[0][23:18];
    d[`KPD_LDPC_D_TAG] = m_staging[0][7:0];
    d[`KPD_LDPC_D_BG] = m_staging[0][8];
    d[`KPD_LDPC_D_RV] = m_staging[0][10:9];
    d[`KPD_LDPC_D_QM] = m_staging[0][14:11];
    d[`KPD_LDPC_D_NL] = m_staging[0][17:15];
    d[`KPD_LDPC_D_MAX_ITER] = iter != 0 ? iter : m_max_iter;
    d[`KPD_LDPC_D_ET] = m_staging[0][24];
    d[`KPD_LDPC_D_COMBINE] = m_staging[0][25];
    d[`KPD_LDPC_D_WRITE_BACK] = m_staging[0][26];
    d[`KPD_LDPC_D_TBS] = m_staging[1][20:0];
    d[`KPD_LDPC_D_G] = m_staging[2][23:0];
    d[`KPD_LDPC_D_TBS_LBRM] = m_staging[3][20:0];
    d[`KPD_LDPC_D_BASE] = {m_staging[5][7:0], m_staging[4]};
    d[`KPD_LDPC_D_STORED_LEN] = m_staging[6][9:0];
    d[`KPD_LDPC_D_CACHE] = m_axi_attr[3:0];
    d[`KPD_LDPC_D_PROT] = m_axi_attr[6:4];
    return d;
  endfunction

  typedef enum {
    K_UNMAPPED,
    K_RO,
    K_RW,
    K_W1C,
    K_WO
  } kind_t;

  function automatic kind_t reg_kind(bit [11:0] addr);
    bit [11:0] a = {addr[11:2], 2'b00};
    if (a == `KPD_LDPC_R_ID || a == `KPD_LDPC_R_VERSION || a == `KPD_LDPC_R_STATUS) return K_RO;
    if (a >= `KPD_LDPC_R_JOBS && a <= `KPD_LDPC_R_ITERATIONS) return K_RO;
    if (a == `KPD_LDPC_R_IRQ_STATUS) return K_W1C;
    if (a == `KPD_LDPC_R_JOB_PUSH) return K_WO;
    if (a == `KPD_LDPC_R_CTRL || a == `KPD_LDPC_R_IRQ_ENABLE || a == `KPD_LDPC_R_MAX_ITER ||
        a == `KPD_LDPC_R_AXI_ATTR)
      return K_RW;
    if (a >= `KPD_LDPC_R_JOB_DESC0 && a < `KPD_LDPC_R_JOB_PUSH) return K_RW;
    return K_UNMAPPED;
  endfunction

  function automatic bit [31:0] model_read(bit [11:0] addr);
    bit [11:0] a = {addr[11:2], 2'b00};
    bit busy = m_fifo.size() != 0 || m_started != 0;
    case (a)
      `KPD_LDPC_R_ID: return 32'h4B4C4450;
      `KPD_LDPC_R_VERSION: return 32'h00010000;
      `KPD_LDPC_R_CTRL: return {31'd0, m_enable};
      `KPD_LDPC_R_STATUS: return {20'd0, 4'(m_fifo.size()), 7'd0, busy};
      `KPD_LDPC_R_IRQ_STATUS: return {26'd0, m_irq_status};
      `KPD_LDPC_R_IRQ_ENABLE: return {26'd0, m_irq_enable};
      `KPD_LDPC_R_MAX_ITER: return {26'd0, m_max_iter};
      `KPD_LDPC_R_AXI_ATTR: return {25'd0, m_axi_attr};
      default: begin
        if (a >= `KPD_LDPC_R_JOB_DESC0 && a < `KPD_LDPC_R_JOB_PUSH) return m_staging[a[4:2]];
        if (a >= `KPD_LDPC_R_JOBS && a <= `KPD_LDPC_R_ITERATIONS) return m_count[a[4:2]];
        return 32'd0;
      end
    endcase
  endfunction

  function automatic bit [31:0] sat_add(bit [31:0] value, longint amount);
    longint sum = longint'(value) + amount;
    return sum > 64'hFFFF_FFFF ? 32'hFFFF_FFFF : 32'(sum);
  endfunction

  // The model follows the pins: the first access cycle reads and writes,
  // a status handshake counts, a pop takes the head.
  bit pop_seen;
  always @(posedge clk) begin
    if (!rst_n) begin
      model_reset();
    end else begin
      automatic bit access = psel && penable && !m_ack;
      automatic bit [5:0] events = 0;
      automatic bit clear = 0;
      automatic bit sts_take = sts_valid && sts_ready;
      automatic bit [5:0] w1c = 0;
      automatic bit full = m_fifo.size() == JOBS;

      if (access) begin
        automatic kind_t kind = reg_kind(paddr);
        automatic bit [11:0] a = {paddr[11:2], 2'b00};
        m_is_read = !pwrite;
        m_rdata = (!pwrite && kind != K_UNMAPPED) ? model_read(paddr) : 32'd0;
        m_error = kind == K_UNMAPPED || (pwrite && kind == K_RO) ||
            (pwrite && kind == K_WO && full);
      end

      // the pop takes the head as it was before this cycle's push
      pop_seen = job_valid && job_ready;
      if (pop_seen) begin
        if (m_fifo.size() == 0) fail("pop from an empty FIFO");
        else begin
          if (job_desc !== m_fifo[0])
            fail($sformatf("popped descriptor %h, expected %h", job_desc, m_fifo[0]));
          void'(m_fifo.pop_front());
        end
      end

      if (access) begin
        automatic kind_t kind = reg_kind(paddr);
        automatic bit [11:0] a = {paddr[11:2], 2'b00};
        if (pwrite && !m_error) begin
          if (a == `KPD_LDPC_R_CTRL) begin
            m_enable = pwdata[0];
            clear = pwdata[1];
          end
          if (a == `KPD_LDPC_R_IRQ_STATUS) w1c = pwdata[5:0];
          if (a == `KPD_LDPC_R_IRQ_ENABLE) m_irq_enable = pwdata[5:0];
          if (a == `KPD_LDPC_R_MAX_ITER) m_max_iter = pwdata[5:0] == 0 ? 6'd1 : pwdata[5:0];
          if (a == `KPD_LDPC_R_AXI_ATTR) m_axi_attr = pwdata[6:0];
          if (a >= `KPD_LDPC_R_JOB_DESC0 && a < `KPD_LDPC_R_JOB_PUSH) m_staging[a[4:2]] = pwdata;
          if (a == `KPD_LDPC_R_JOB_PUSH) m_fifo.push_back(model_desc());
        end
        if (pwrite && kind == K_WO && full) begin
          events[5] = 1;
          m_count[C_PUSH] = sat_add(m_count[C_PUSH], 1);
        end
      end
      m_ack = access;

      if (pop_seen) m_started++;
      if (sts_take) begin
        if (m_started > 0) m_started--;
        events[0] = 1;
        events[1] = sts_data[9];
        events[2] = sts_data[10] | sts_data[11] | sts_data[12];
        events[3] = sts_data[13] | sts_data[14];
        events[4] = sts_data[8];
        m_count[C_JOBS] = sat_add(m_count[C_JOBS], 1);
        m_count[C_TB_CRC] = sat_add(m_count[C_TB_CRC], sts_data[8]);
        m_count[C_CB_CRC] = sat_add(m_count[C_CB_CRC], sts_data[33:25]);
        m_count[C_DESC] = sat_add(m_count[C_DESC], sts_data[9]);
        m_count[C_FRAMING] = sat_add(m_count[C_FRAMING], events[2]);
        m_count[C_AXI] = sat_add(m_count[C_AXI], events[3]);
        m_count[C_ITER] = sat_add(m_count[C_ITER], sts_data[59:44]);
      end
      if (clear) foreach (m_count[i]) m_count[i] = 0;
      m_irq_status = (m_irq_status & ~w1c) | events;
    end
  end

  // outputs that follow the model every cycle
  always @(negedge clk) begin
    if (rst_n) begin
      automatic int level = m_fifo.size();
      check(job_valid == (m_enable && level != 0), "job_valid differs from the model");
      for (int i = 0; i < JOBS; i++) begin
        check(queue_valid[i] == (i < level), "queue_valid differs from the model");
        if (i < level) check(queue_tags[8*i+:8] == m_fifo[i][7:0], "queue tag differs");
      end
      check(irq == |(m_irq_status & m_irq_enable), "irq differs from the model");
    end
  end

  // pin trace for debugging, +trace
  bit trace;
  always @(posedge clk) begin
    if (trace) begin
      $display("%0t psel %b penable %b pwrite %b paddr %h pready %b pslverr %b prdata %h", $time,
               psel, penable, pwrite, paddr, pready, pslverr, prdata);
    end
  end

  // ---------------------------------------------------------------------
  // APB driver: setup, first access cycle without pready, second with it
  // ---------------------------------------------------------------------
  // Pins change on the falling edge only, and every task starts and ends
  // there, so accesses can follow each other without an idle cycle.
  task automatic apb(bit write, bit [11:0] addr, bit [31:0] data, output bit [31:0] rdata,
                     output bit error);
    psel = 1'b1;
    penable = 1'b0;
    pwrite = write;
    paddr = addr;
    pwdata = data;
    @(negedge clk);
    penable = 1'b1;
    check(!pready, $sformatf("pready in the first access cycle at 0x%03h", addr));
    @(negedge clk);
    check(pready, $sformatf("no pready in the second access cycle at 0x%03h", addr));
    rdata = prdata;
    error = pslverr;
    check(error == m_error, $sformatf("pslverr %0d at 0x%03h, expected %0d", error, addr, m_error));
    if (!write) begin
      check(rdata == m_rdata, $sformatf(
            "read 0x%03h gave 0x%08h, expected 0x%08h", addr, rdata, m_rdata));
      reads_checked++;
    end
    @(negedge clk);
    psel = 1'b0;
    penable = 1'b0;
  endtask

  task automatic wr(bit [11:0] addr, bit [31:0] data);
    bit [31:0] rdata;
    bit error;
    apb(1'b1, addr, data, rdata, error);
  endtask

  task automatic rd(bit [11:0] addr, output bit [31:0] rdata);
    bit error;
    apb(1'b0, addr, 32'h0, rdata, error);
  endtask

  task automatic rd_check(bit [11:0] addr, bit [31:0] expected, string what);
    bit [31:0] rdata;
    rd(addr, rdata);
    check(rdata == expected, $sformatf("%s: 0x%08h, expected 0x%08h", what, rdata, expected));
  endtask

  // status beat, one cycle
  task automatic status(bit [63:0] beat);
    sts_valid = 1'b1;
    sts_ready = 1'b1;
    sts_data  = beat;
    @(negedge clk);
    sts_valid = 1'b0;
    sts_ready = 1'b0;
    sts_data  = '0;
  endtask

  function automatic bit [63:0] random_beat();
    bit [63:0] beat = {rnd(), rnd()};
    beat[63:60] = 0;
    if (below(3) == 0) beat[14:8] = 0;
    return beat;
  endfunction

  task automatic do_reset();
    rst_n = 1'b0;
    job_ready = 1'b0;
    sts_valid = 1'b0;
    sts_ready = 1'b0;
    sts_data = '0;
    psel = 1'b0;
    penable = 1'b0;
    pwrite = 1'b0;
    paddr = '0;
    pwdata = '0;
    repeat (3) @(posedge clk);
    #1;
    check(!pready, "pready high in reset");
    check(!job_valid, "job_valid high in reset");
    check(!irq, "irq high in reset");
    @(negedge clk);
    rst_n = 1'b1;
  endtask

  // ---------------------------------------------------------------------
  // tests
  // ---------------------------------------------------------------------
  localparam bit [11:0] MAPPED[20] = '{
      12'h000,
      12'h004,
      12'h008,
      12'h00C,
      12'h010,
      12'h014,
      12'h018,
      12'h01C,
      12'h020,
      12'h03C,
      12'h040,
      12'h080,
      12'h084,
      12'h088,
      12'h08C,
      12'h090,
      12'h094,
      12'h098,
      12'h09C,
      12'h02C
  };

  task automatic t_reset_values();
    do_reset();
    rd_check(`KPD_LDPC_R_ID, 32'h4B4C4450, "ID");
    rd_check(`KPD_LDPC_R_VERSION, 32'h00010000, "VERSION");
    rd_check(`KPD_LDPC_R_CTRL, 0, "CTRL");
    rd_check(`KPD_LDPC_R_STATUS, 0, "STATUS");
    rd_check(`KPD_LDPC_R_IRQ_STATUS, 0, "IRQ_STATUS");
    rd_check(`KPD_LDPC_R_IRQ_ENABLE, 0, "IRQ_ENABLE");
    rd_check(`KPD_LDPC_R_MAX_ITER, 8, "MAX_ITER");
    rd_check(`KPD_LDPC_R_AXI_ATTR, 0, "AXI_ATTR");
    for (int w = 0; w < 8; w++) rd_check(12'h020 + 12'(4 * w), 0, "JOB_DESC");
    rd_check(`KPD_LDPC_R_JOB_PUSH, 0, "JOB_PUSH");
    for (int c = 0; c < 8; c++) rd_check(12'h080 + 12'(4 * c), 0, "counter");
    finish_test("ldpc_cfg_reset_values");
  endtask

  task automatic t_first_access();
    bit [31:0] rdata;
    rst_n = 1'b0;
    repeat (2) @(negedge clk);
    rst_n = 1'b1;
    psel = 1'b1;
    penable = 1'b0;
    pwrite = 1'b0;
    paddr = `KPD_LDPC_R_ID;
    @(negedge clk);
    penable = 1'b1;
    check(!pready, "pready in the first access cycle after reset");
    @(negedge clk);
    check(pready && prdata == 32'h4B4C4450 && !pslverr, "read right after reset failed");
    @(negedge clk);
    psel = 1'b0;
    penable = 1'b0;
    // and a write as the very first access
    rst_n = 1'b0;
    repeat (2) @(negedge clk);
    rst_n  = 1'b1;
    psel   = 1'b1;
    pwrite = 1'b1;
    paddr  = `KPD_LDPC_R_MAX_ITER;
    pwdata = 32'd21;
    @(negedge clk);
    penable = 1'b1;
    @(negedge clk);
    check(pready && !pslverr, "write right after reset failed");
    @(negedge clk);
    psel = 1'b0;
    penable = 1'b0;
    rd(`KPD_LDPC_R_MAX_ITER, rdata);
    check(rdata == 21, "write in the first access after reset lost");
    finish_test("ldpc_cfg_first_access");
  endtask

  localparam bit [11:0] FIXED_UNMAPPED[6] = '{12'h044, 12'h07C, 12'h0A0, 12'hFFC, 12'h100, 12'h048};

  task automatic t_access();
    bit [31:0] rdata;
    bit error;
    do_reset();
    // read-only registers refuse writes
    foreach (MAPPED[i]) begin
      if (reg_kind(MAPPED[i]) == K_RO) apb(1'b1, MAPPED[i], 32'hFFFF_FFFF, rdata, error);
    end
    rd_check(`KPD_LDPC_R_ID, 32'h4B4C4450, "ID after a write");
    // unmapped addresses
    for (int k = 0; k < 60; k++) begin
      bit [11:0] a = 12'(rnd());
      if (k < 6) a = FIXED_UNMAPPED[k];
      if (reg_kind(a) == K_UNMAPPED) begin
        apb(1'b1, a, rnd(), rdata, error);
        check(error, "unmapped write without pslverr");
        apb(1'b0, a, 0, rdata, error);
        check(error && rdata == 0, "unmapped read without pslverr");
      end
    end
    // read-write registers and their fields
    wr(`KPD_LDPC_R_IRQ_ENABLE, 32'hFFFF_FFFF);
    wr(`KPD_LDPC_R_AXI_ATTR, 32'hFFFF_FFFF);
    wr(`KPD_LDPC_R_MAX_ITER, 32'hFFFF_FFC0);
    rd_check(`KPD_LDPC_R_MAX_ITER, 1, "MAX_ITER write of 0");
    wr(`KPD_LDPC_R_MAX_ITER, 63);
    rd_check(`KPD_LDPC_R_MAX_ITER, 63, "MAX_ITER");
    wr(`KPD_LDPC_R_CTRL, 32'hFFFF_FFFF);
    rd_check(`KPD_LDPC_R_CTRL, 1, "CTRL reads back ENABLE only");
    wr(`KPD_LDPC_R_CTRL, 0);
    for (int w = 0; w < 8; w++) wr(12'h020 + 12'(4 * w), rnd());
    for (int w = 0; w < 8; w++) rd(12'h020 + 12'(4 * w), rdata);
    rd(`KPD_LDPC_R_IRQ_ENABLE, rdata);
    rd(`KPD_LDPC_R_AXI_ATTR, rdata);
    // byte offsets 1 to 3 reach the same word
    rd(`KPD_LDPC_R_ID + 3, rdata);
    finish_test("ldpc_cfg_access");
  endtask

  task automatic push_job(bit [7:0] tag, bit [5:0] iter);
    wr(`KPD_LDPC_R_JOB_DESC0, {rnd()} & 32'hF803_FF00 | {iter, 18'd0} | tag | (rnd() & 32'h3_FF00));
    wr(`KPD_LDPC_R_JOB_DESC0 + 4, rnd());
    wr(`KPD_LDPC_R_JOB_DESC0 + 16, rnd());
    wr(`KPD_LDPC_R_JOB_DESC0 + 20, rnd());
    wr(`KPD_LDPC_R_JOB_PUSH, rnd());
  endtask

  // a push whose first access cycle carries a pop
  task automatic push_with_pop(bit refused);
    psel   = 1'b1;
    pwrite = 1'b1;
    paddr  = `KPD_LDPC_R_JOB_PUSH;
    @(negedge clk);
    penable   = 1'b1;
    job_ready = 1'b1;
    @(negedge clk);
    job_ready = 1'b0;
    check(pready && pslverr == refused, "push with a pop in the same cycle");
    @(negedge clk);
    psel = 1'b0;
    penable = 1'b0;
  endtask

  task automatic t_fifo();
    bit [31:0] rdata;
    bit error;
    do_reset();
    wr(`KPD_LDPC_R_IRQ_ENABLE, 32'h20);
    wr(`KPD_LDPC_R_AXI_ATTR, 32'h5A);
    wr(`KPD_LDPC_R_MAX_ITER, 13);
    for (int j = 0; j < 8; j++) begin
      push_job(8'(j), j % 2 == 0 ? 6'd0 : 6'(j));
      if (j == 3) begin
        wr(`KPD_LDPC_R_MAX_ITER, 40);
        wr(`KPD_LDPC_R_AXI_ATTR, 32'h23);
      end
    end
    rd_check(`KPD_LDPC_R_STATUS, 32'h801, "STATUS with eight jobs");
    check(!job_valid, "job_valid while ENABLE is clear");
    // ninth push is refused
    apb(1'b1, `KPD_LDPC_R_JOB_PUSH, 0, rdata, error);
    check(error, "push into a full FIFO without pslverr");
    rd_check(`KPD_LDPC_R_PUSH_REJECTS, 1, "PUSH_REJECTS");
    check(irq, "no PUSH_REJECT interrupt");
    rd_check(`KPD_LDPC_R_IRQ_STATUS, 32'h20, "IRQ_STATUS after a refused push");
    wr(`KPD_LDPC_R_IRQ_STATUS, 32'h20);
    check(!irq, "irq after W1C");
    // push and pop in the same cycle while full: the push is refused
    wr(`KPD_LDPC_R_CTRL, 1);
    push_with_pop(1'b1);
    rd_check(`KPD_LDPC_R_STATUS, 32'h701, "STATUS after the pop");
    // push and pop in the same cycle with room: both happen
    push_with_pop(1'b0);
    rd_check(`KPD_LDPC_R_STATUS, 32'h701, "STATUS after push and pop together");
    // drain with a ready that comes and goes
    repeat (200) begin
      job_ready = below(3) == 0;
      @(negedge clk);
    end
    job_ready = 1'b0;
    rd_check(`KPD_LDPC_R_STATUS, 32'h001, "STATUS: started jobs keep BUSY");
    wr(`KPD_LDPC_R_CTRL, 0);
    finish_test("ldpc_cfg_fifo");
  endtask

  task automatic t_busy();
    do_reset();
    push_job(8'h11, 0);
    rd_check(`KPD_LDPC_R_STATUS, 32'h101, "BUSY with a queued job");
    wr(`KPD_LDPC_R_CTRL, 1);
    job_ready = 1'b1;
    @(negedge clk);
    job_ready = 1'b0;
    rd_check(`KPD_LDPC_R_STATUS, 32'h001, "BUSY with a started job");
    status(64'h11);
    rd_check(`KPD_LDPC_R_STATUS, 32'h000, "BUSY after its status");
    finish_test("ldpc_cfg_busy");
  endtask

  task automatic t_counters();
    do_reset();
    wr(`KPD_LDPC_R_IRQ_ENABLE, 32'h3F);
    for (int k = 0; k < 300; k++) begin
      status(random_beat());
      if (below(4) == 0) @(negedge clk);
      if (below(20) == 0) wr(`KPD_LDPC_R_IRQ_STATUS, rnd());
    end
    for (int c = 0; c < 8; c++) rd_check(12'h080 + 12'(4 * c), m_count[c], "counter");
    rd_check(`KPD_LDPC_R_IRQ_STATUS, m_irq_status, "IRQ_STATUS");
    // saturation, from a value placed just below the maximum
    dut.u_count_jobs.count_reg = 32'hFFFF_FFFE;
    dut.u_count_cb_crc.count_reg = 32'hFFFF_FF00;
    dut.u_count_iterations.count_reg = 32'hFFFF_0000;
    m_count[C_JOBS] = 32'hFFFF_FFFE;
    m_count[C_CB_CRC] = 32'hFFFF_FF00;
    m_count[C_ITER] = 32'hFFFF_0000;
    repeat (4) status({4'd0, 16'hFFFF, 10'd0, 9'h1FF, 9'd1, 8'h00, 8'h01});
    rd_check(`KPD_LDPC_R_JOBS, 32'hFFFF_FFFF, "JOBS saturates");
    rd_check(`KPD_LDPC_R_CB_CRC_FAIL, 32'hFFFF_FFFF, "CB_CRC_FAIL saturates");
    rd_check(`KPD_LDPC_R_ITERATIONS, 32'hFFFF_FFFF, "ITERATIONS saturates");
    wr(`KPD_LDPC_R_CTRL, 2);
    for (int c = 0; c < 8; c++) rd_check(12'h080 + 12'(4 * c), 0, "counter after CLEAR_COUNTERS");
    finish_test("ldpc_cfg_counters");
  endtask

  // an APB write whose first access cycle carries a status beat
  task automatic write_with_status(bit [11:0] addr, bit [31:0] data, bit [63:0] beat);
    psel   = 1'b1;
    pwrite = 1'b1;
    paddr  = addr;
    pwdata = data;
    @(negedge clk);
    penable   = 1'b1;
    sts_valid = 1'b1;
    sts_ready = 1'b1;
    sts_data  = beat;
    @(negedge clk);
    sts_valid = 1'b0;
    sts_ready = 1'b0;
    @(negedge clk);
    psel = 1'b0;
    penable = 1'b0;
  endtask

  task automatic t_same_cycle();
    do_reset();
    wr(`KPD_LDPC_R_IRQ_ENABLE, 32'h3F);
    status(64'h0000_0000_0000_0100);
    rd_check(`KPD_LDPC_R_IRQ_STATUS, 32'h11, "IRQ_STATUS after a CRC failure");
    // clear of JOB_DONE and CRC_FAIL while a new beat sets JOB_DONE again
    write_with_status(`KPD_LDPC_R_IRQ_STATUS, 32'h3F, 64'h0000_0000_0000_0000);
    rd_check(`KPD_LDPC_R_IRQ_STATUS, 32'h01, "W1C against a set in the same cycle");
    check(irq, "irq dropped with the event still set");
    // CLEAR_COUNTERS against a status beat
    status({4'd0, 16'd7, 10'd0, 9'd3, 9'd1, 8'h02, 8'h01});
    write_with_status(`KPD_LDPC_R_CTRL, 32'h2, {4'd0, 16'd9, 10'd0, 9'd2, 9'd1, 8'h7F, 8'h02});
    for (int c = 0; c < 8; c++) rd_check(12'h080 + 12'(4 * c), 0, "counter cleared with a beat");
    rd_check(`KPD_LDPC_R_IRQ_STATUS, 32'h1F, "IRQ_STATUS set by the beat of the clear");
    finish_test("ldpc_cfg_same_cycle");
  endtask

  task automatic t_random(int operations);
    bit [31:0] rdata;
    bit error;
    do_reset();
    fork
      begin
        for (int k = 0; k < operations; k++) begin
          int choice = below(100);
          bit [11:0] a;
          if (choice < 35) begin
            a = MAPPED[below(20)];
            apb(1'b0, a, 0, rdata, error);
          end else if (choice < 55) begin
            a = 12'h020 + 12'(4 * below(8));
            wr(a, rnd());
          end else if (choice < 70) begin
            wr(`KPD_LDPC_R_JOB_PUSH, rnd());
          end else if (choice < 90) begin
            a = MAPPED[below(20)];
            apb(1'b1, a, (a == `KPD_LDPC_R_CTRL && below(4) != 0) ? 32'h1 : rnd(), rdata, error);
          end else begin
            apb(below(2), 12'(rnd()), rnd(), rdata, error);
          end
        end
      end
      begin
        for (int k = 0; k < operations * 3; k++) begin
          job_ready = below(4) == 0;
          sts_valid = below(4) == 0;
          sts_ready = below(2) == 0;
          sts_data  = random_beat();
          @(negedge clk);
        end
        job_ready = 1'b0;
        sts_valid = 1'b0;
      end
    join
    for (int c = 0; c < 8; c++) rd(12'h080 + 12'(4 * c), rdata);
    $display("%0d reads checked", reads_checked);
    finish_test($sformatf("ldpc_cfg_random_%0d", operations));
  endtask

  initial begin
    int seed;
    seed = 1;
    void'($value$plusargs("seed=%d", seed));
    trace = $test$plusargs("trace");
    rng_state = 32'h2545_F491 ^ (32'(seed) * 32'h9E37_79B9);
    if (rng_state == 0) rng_state = 1;
    pstrb = 4'hF;
    pprot = 3'd0;
    model_reset();
    t_reset_values();
    t_first_access();
    t_access();
    t_fifo();
    t_busy();
    t_counters();
    t_same_cycle();
    t_random(4000);
    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "kpd_ldpc_cfg unit tests failed");
    $finish;
  end

endmodule
