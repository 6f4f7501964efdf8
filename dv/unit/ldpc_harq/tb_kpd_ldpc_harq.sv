// Unit testbench of kpd_ldpc_harq with an AXI memory model, an rx model and
// its own expectation of every burst and word
`include "kpd_ldpc_defs.vh"

module tb_kpd_ldpc_harq;

  localparam int HQC_W = `KPD_LDPC_HQC_W;
  localparam int DATA_W = `KPD_LDPC_AXI_DATA_W;
  localparam int BURST = `KPD_LDPC_AXI_BURST;
  localparam int WORDS_MAX = `KPD_LDPC_WORDS_MAX;
  localparam int WORD_BYTES = 32;
  localparam int BLOCK_BYTES = 512;
  localparam bit [1:0] RESP_OKAY = 2'd0;
  localparam bit [1:0] RESP_SLVERR = 2'd2;
  localparam bit [1:0] RESP_DECERR = 2'd3;

  // ---------------------------------------------------------------------
  // DUT
  // ---------------------------------------------------------------------
  logic              clk = 1'b0;
  logic              rst_n;
  logic              hqc_valid;
  wire               hqc_ready;
  logic [ HQC_W-1:0] hqc_data;
  wire               hq_rd_valid;
  logic              hq_rd_ready;
  wire  [DATA_W-1:0] hq_rd_data;
  logic              hq_wr_valid;
  wire               hq_wr_ready;
  logic [DATA_W-1:0] hq_wr_data;
  wire               hq_done_valid;
  logic              hq_done_ready;
  wire               hq_done_read_error;
  wire               hq_done_write_error;
  wire               awvalid;
  logic              awready;
  wire  [       0:0] awid;
  wire  [      39:0] awaddr;
  wire  [       7:0] awlen;
  wire  [       2:0] awsize;
  wire  [       1:0] awburst;
  wire  [       3:0] awcache;
  wire  [       2:0] awprot;
  wire               wvalid;
  logic              wready;
  wire  [DATA_W-1:0] wdata;
  wire  [      31:0] wstrb;
  wire               wlast;
  logic              bvalid;
  wire               bready;
  logic [       1:0] bresp;
  wire               arvalid;
  logic              arready;
  wire  [       0:0] arid;
  wire  [      39:0] araddr;
  wire  [       7:0] arlen;
  wire  [       2:0] arsize;
  wire  [       1:0] arburst;
  wire  [       3:0] arcache;
  wire  [       2:0] arprot;
  logic              rvalid;
  wire               rready;
  logic [DATA_W-1:0] rdata;
  logic [       1:0] rresp;
  logic              rlast;

  always #5 clk = ~clk;

  // A hang ends the run here rather than at the wall-clock limit.
  localparam int WATCHDOG_CYCLES = 4000000;
  int unsigned cycle = 0;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG_CYCLES) $fatal(1, "watchdog: %0d cycles", WATCHDOG_CYCLES);
  end

  kpd_ldpc_harq dut (
      .clk                (clk),
      .rst_n              (rst_n),
      .hqc_valid          (hqc_valid),
      .hqc_ready          (hqc_ready),
      .hqc_data           (hqc_data),
      .hq_rd_valid        (hq_rd_valid),
      .hq_rd_ready        (hq_rd_ready),
      .hq_rd_data         (hq_rd_data),
      .hq_wr_valid        (hq_wr_valid),
      .hq_wr_ready        (hq_wr_ready),
      .hq_wr_data         (hq_wr_data),
      .hq_done_valid      (hq_done_valid),
      .hq_done_ready      (hq_done_ready),
      .hq_done_read_error (hq_done_read_error),
      .hq_done_write_error(hq_done_write_error),
      .m_axi_awvalid      (awvalid),
      .m_axi_awready      (awready),
      .m_axi_awid         (awid),
      .m_axi_awaddr       (awaddr),
      .m_axi_awlen        (awlen),
      .m_axi_awsize       (awsize),
      .m_axi_awburst      (awburst),
      .m_axi_awcache      (awcache),
      .m_axi_awprot       (awprot),
      .m_axi_wvalid       (wvalid),
      .m_axi_wready       (wready),
      .m_axi_wdata        (wdata),
      .m_axi_wstrb        (wstrb),
      .m_axi_wlast        (wlast),
      .m_axi_bvalid       (bvalid),
      .m_axi_bready       (bready),
      .m_axi_bid          (1'b0),
      .m_axi_bresp        (bresp),
      .m_axi_arvalid      (arvalid),
      .m_axi_arready      (arready),
      .m_axi_arid         (arid),
      .m_axi_araddr       (araddr),
      .m_axi_arlen        (arlen),
      .m_axi_arsize       (arsize),
      .m_axi_arburst      (arburst),
      .m_axi_arcache      (arcache),
      .m_axi_arprot       (arprot),
      .m_axi_rvalid       (rvalid),
      .m_axi_rready       (rready),
      .m_axi_rid          (1'b0),
      .m_axi_rdata        (rdata),
      .m_axi_rresp        (rresp),
      .m_axi_rlast        (rlast)
  );

  // ---------------------------------------------------------------------
  // bookkeeping
  // ---------------------------------------------------------------------
  int passed = 0;
  int failed = 0;
  int errors = 0;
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

  // xorshift, so every simulator sees the same stimulus for a seed
  int unsigned rng_state = 32'h1234_5678;

  function automatic int unsigned rnd();
    rng_state ^= rng_state << 13;
    rng_state ^= rng_state >> 17;
    rng_state ^= rng_state << 5;
    return rng_state;
  endfunction

  function automatic int below(int limit);
    return int'(rnd() % limit);
  endfunction

  function automatic int between(int low, int high);
    return low + below(high - low + 1);
  endfunction

  function automatic bit chance(int percent);
    return below(100) < percent;
  endfunction

  // ---------------------------------------------------------------------
  // channel settings of a test, percentages per cycle
  // ---------------------------------------------------------------------
  int ar_ready_pct;
  int aw_ready_pct;
  int w_ready_pct;
  int r_valid_pct;
  int b_valid_pct;
  int r_latency_min;
  int r_latency_max;
  int b_latency_min;
  int b_latency_max;
  int cmd_pct;
  int rx_read_pct;
  int rx_write_pct;
  int rx_lookahead;
  int done_pct;
  int read_error_pct;
  int write_error_pct;

  task automatic set_channels(int ar, int aw, int w, int r, int b, int r_lat_min, int r_lat_max,
                              int b_lat_min, int b_lat_max);
    ar_ready_pct  = ar;
    aw_ready_pct  = aw;
    w_ready_pct   = w;
    r_valid_pct   = r;
    b_valid_pct   = b;
    r_latency_min = r_lat_min;
    r_latency_max = r_lat_max;
    b_latency_min = b_lat_min;
    b_latency_max = b_lat_max;
  endtask

  task automatic set_clients(int cmd, int rx_read, int rx_write, int lookahead, int done);
    cmd_pct      = cmd;
    rx_read_pct  = rx_read;
    rx_write_pct = rx_write;
    rx_lookahead = lookahead;
    done_pct     = done;
  endtask

  // ---------------------------------------------------------------------
  // plan: commands and the expectation computed from them
  // ---------------------------------------------------------------------
  typedef struct {
    longint   addr;
    int       rd_len;
    int       wr_len;
    bit       first;
    bit       last;
    int       job_words;
    bit [3:0] cache;
    bit [2:0] prot;
    int       job;
    int       cb;
  } cmd_t;

  typedef struct {
    longint   addr;
    int       len;
    bit [3:0] cache;
    bit [2:0] prot;
    int       job;
    int       error_beat;
    bit [1:0] error_resp;
  } read_burst_t;

  typedef struct {
    longint   addr;
    int       len;
    bit [3:0] cache;
    bit [2:0] prot;
    int       job;
    bit [1:0] resp;
  } write_burst_t;

  typedef struct {
    bit read_error;
    bit write_error;
    int read_bursts;
    int write_bursts;
  } done_t;

  cmd_t                      cmds          [$];
  read_burst_t               exp_ar        [$];
  write_burst_t              exp_aw        [$];
  logic         [DATA_W-1:0] exp_rd_words  [$];
  logic         [DATA_W-1:0] exp_wr_words  [$];
  done_t                     exp_done      [$];
  int                        jobs_planned;
  int                        test_salt = 0;

  // reference memory, word address to word, filled from the commands
  logic         [DATA_W-1:0] ref_mem       [longint];

  function automatic logic [DATA_W-1:0] mix(longint a, longint b);
    logic [DATA_W-1:0] word;
    longint x = a * 64'h9E37_79B9_7F4A_7C15 + b * 64'hBF58_476D_1CE4_E5B9 + 64'h94D0_49BB_1331_11EB;
    for (int i = 0; i < DATA_W / 64; i++) begin
      x ^= x >> 31;
      x *= 64'h7FB5_D329_728E_A185;
      x ^= x >> 27;
      word[64*i+:64] = x;
    end
    return word;
  endfunction

  // memory contents before any write of the test
  function automatic logic [DATA_W-1:0] initial_word(longint word_addr);
    return mix(word_addr, 64'(test_salt));
  endfunction

  // the words rx sends for word w of CB cb of job job
  function automatic logic [DATA_W-1:0] combined_word(int job, int cb, int w);
    return mix(64'(test_salt) * 1000003 + 64'(job) * 1009 + 64'(cb), 64'(w) + 64'h5555);
  endfunction

  function automatic logic [DATA_W-1:0] ref_read(longint word_addr);
    if (ref_mem.exists(word_addr)) return ref_mem[word_addr];
    return initial_word(word_addr);
  endfunction

  // One job of C CBs at base + r * stride. Bursts, words and the completion
  // flags follow from the lengths alone, CB by CB, reads before writes.
  function automatic void add_job(longint base, int cbs, int stride, int rd_len, int wr_len);
    int job = jobs_planned;
    bit [3:0] cache = 4'(below(16));
    bit [2:0] prot = 3'(below(8));
    done_t done = '{read_error: 1'b0, write_error: 1'b0, read_bursts: 0, write_bursts: 0};

    for (int r = 0; r < cbs; r++) begin
      longint addr = base + longint'(r) * longint'(stride);
      cmd_t   c;
      c.addr      = addr;
      c.rd_len    = rd_len;
      c.wr_len    = wr_len;
      c.first     = (r == 0);
      c.last      = (r == cbs - 1);
      c.job_words = cbs * wr_len;
      c.cache     = cache;
      c.prot      = prot;
      c.job       = job;
      c.cb        = r;
      cmds.push_back(c);

      for (int start = 0; start < rd_len; start += BURST) begin
        read_burst_t rb;
        bit error = chance(read_error_pct);
        rb.addr       = addr + longint'(start) * WORD_BYTES;
        rb.len        = (rd_len - start < BURST) ? rd_len - start : BURST;
        rb.cache      = cache;
        rb.prot       = prot;
        rb.job        = job;
        rb.error_beat = error ? below(rb.len) : -1;
        rb.error_resp = chance(50) ? RESP_SLVERR : RESP_DECERR;
        exp_ar.push_back(rb);
        done.read_bursts++;
        if (error) done.read_error = 1'b1;
        for (int i = 0; i < rb.len; i++) begin
          exp_rd_words.push_back(error ? '0 : ref_read(rb.addr / WORD_BYTES + i));
        end
      end

      for (int start = 0; start < wr_len; start += BURST) begin
        write_burst_t wb;
        bit error = chance(write_error_pct);
        wb.addr  = addr + longint'(start) * WORD_BYTES;
        wb.len   = (wr_len - start < BURST) ? wr_len - start : BURST;
        wb.cache = cache;
        wb.prot  = prot;
        wb.job   = job;
        wb.resp  = error ? (chance(50) ? RESP_SLVERR : RESP_DECERR) : RESP_OKAY;
        exp_aw.push_back(wb);
        done.write_bursts++;
        if (error) done.write_error = 1'b1;
        for (int i = 0; i < wb.len; i++) begin
          logic [DATA_W-1:0] word = combined_word(job, r, start + i);
          exp_wr_words.push_back(word);
          // a write with an error response leaves the memory as it was
          if (!error) ref_mem[wb.addr/WORD_BYTES+i] = word;
        end
      end
    end
    exp_done.push_back(done);
    jobs_planned++;
  endfunction

  // HARQ processes: base, CBs, buffer length and the length now stored
  longint proc_base  [8];
  int     proc_cbs   [8];
  int     proc_words [8];
  int     proc_stored[8];

  function automatic void new_process(int p, int max_cbs, int max_words);
    proc_base[p] = 64'h12_0000_0000 + longint'(p) * 64'h0100_0000 +
        longint'(below(64)) * BLOCK_BYTES;
    proc_cbs[p] = between(1, max_cbs);
    proc_words[p] = between(1, max_words);
    proc_stored[p] = 0;
  endfunction

  function automatic int stride_of(int words);
    return ((words + BURST - 1) / BURST) * BLOCK_BYTES;
  endfunction

  // A transmission of process p: it combines when asked and something is
  // stored, and writes a combined length of at least the stored one.
  function automatic void add_transmission(int p, bit combine, bit write_back);
    int old = (combine && proc_stored[p] != 0) ? proc_stored[p] : 0;
    int low = (old > 0) ? old : 1;
    int lc = between(low, proc_words[p]);
    add_job(proc_base[p], proc_cbs[p], stride_of(proc_words[p]), old, write_back ? lc : 0);
    if (write_back) proc_stored[p] = lc;
  endfunction

  // ---------------------------------------------------------------------
  // command driver
  // ---------------------------------------------------------------------
  bit run = 1'b0;
  int cmd_pos;

  typedef struct {
    int     job;
    longint addr;
    int     words;
    int     answered;
  } write_record_t;

  // CB writes known from the accepted commands, for the read-after-write flag
  write_record_t write_records[$];

  function automatic logic [HQC_W-1:0] pack(cmd_t c);
    logic [HQC_W-1:0] d = '0;
    d[`KPD_LDPC_HQC_ADDR]      = c.addr[39:0];
    d[`KPD_LDPC_HQC_RD_LEN]    = 10'(c.rd_len);
    d[`KPD_LDPC_HQC_WR_LEN]    = 10'(c.wr_len);
    d[`KPD_LDPC_HQC_FIRST]     = c.first;
    d[`KPD_LDPC_HQC_LAST]      = c.last;
    d[`KPD_LDPC_HQC_JOB_WORDS] = c.first ? 19'(c.job_words) : 19'(0);
    d[`KPD_LDPC_HQC_CACHE]     = c.cache;
    d[`KPD_LDPC_HQC_PROT]      = c.prot;
    return d;
  endfunction

  always @(posedge clk) begin
    if (!rst_n || !run) begin
      hqc_valid <= 1'b0;
    end else begin
      if (hqc_valid && hqc_ready) begin
        automatic cmd_t c = cmds[cmd_pos];
        if (c.wr_len != 0) write_records.push_back('{c.job, c.addr, c.wr_len, 0});
        cmd_pos++;
      end
      if (!hqc_valid || hqc_ready) begin
        if (cmd_pos < cmds.size() && chance(cmd_pct)) begin
          hqc_valid <= 1'b1;
          hqc_data  <= pack(cmds[cmd_pos]);
        end else begin
          hqc_valid <= 1'b0;
          hqc_data  <= {HQC_W{1'bx}};
        end
      end
    end
  end

  // ---------------------------------------------------------------------
  // rx model: reads a CB's stored words in order and sends its combined
  // words, word w only after stored word w, at most rx_lookahead stored
  // words ahead of the combined ones
  // ---------------------------------------------------------------------
  int rx_read_pos;
  int rx_write_cmd;
  int rx_write_word;
  int rx_read_prefix[$];
  int rx_read_total;
  int rx_words_read;
  longint rx_first_read_cycle;
  longint rx_last_read_cycle;
  int rx_wr_stalls;
  int rx_wr_offers;

  // stored words that must have been read before the next combined word
  function automatic int rx_needed();
    cmd_t c = cmds[rx_write_cmd];
    int   upto = (rx_write_word + 1 < c.rd_len) ? rx_write_word + 1 : c.rd_len;
    return rx_read_prefix[rx_write_cmd] + upto;
  endfunction

  function automatic void rx_skip_empty();
    while (rx_write_cmd < cmds.size() && rx_write_word >= cmds[rx_write_cmd].wr_len) begin
      rx_write_cmd++;
      rx_write_word = 0;
    end
  endfunction

  always @(posedge clk) begin
    if (!rst_n || !run) begin
      hq_rd_ready <= 1'b0;
      hq_wr_valid <= 1'b0;
    end else begin
      bit writes_left;
      bit read_allowed;

      if (hq_rd_valid && hq_rd_ready) begin
        if (exp_rd_words.size() == 0) begin
          fail($sformatf("stored word %0d not expected", rx_read_pos));
        end else begin
          automatic logic [DATA_W-1:0] want = exp_rd_words.pop_front();
          check(hq_rd_data === want, $sformatf(
                "stored word %0d: %h, expected %h", rx_read_pos, hq_rd_data[63:0], want[63:0]));
        end
        if (rx_words_read == 0) rx_first_read_cycle = cycle;
        rx_last_read_cycle = cycle;
        rx_words_read++;
        rx_read_pos++;
      end

      if (hq_wr_valid) begin
        rx_wr_offers++;
        if (!hq_wr_ready) rx_wr_stalls++;
      end
      if (hq_wr_valid && hq_wr_ready) begin
        rx_write_word++;
        rx_skip_empty();
      end

      writes_left  = (rx_write_cmd < cmds.size());
      read_allowed = !writes_left || (rx_read_pos < rx_needed() + rx_lookahead);
      hq_rd_ready <= read_allowed && chance(rx_read_pct);

      if (!hq_wr_valid || hq_wr_ready) begin
        if (writes_left && rx_read_pos >= rx_needed() && chance(rx_write_pct)) begin
          hq_wr_valid <= 1'b1;
          hq_wr_data <= combined_word(cmds[rx_write_cmd].job, cmds[rx_write_cmd].cb, rx_write_word);
        end else begin
          hq_wr_valid <= 1'b0;
          hq_wr_data  <= {DATA_W{1'bx}};
        end
      end
    end
  end

  // ---------------------------------------------------------------------
  // AXI memory model
  // ---------------------------------------------------------------------
  typedef struct {
    logic [DATA_W-1:0] data;
    bit [1:0]          resp;
    bit                last;
    int                job;
    longint            due;
  } r_beat_t;

  typedef struct {
    write_burst_t         burst;
    logic [16*DATA_W-1:0] data;
    longint               due;
  } b_entry_t;

  logic         [   DATA_W-1:0] mem                  [longint];
  r_beat_t                      r_beats              [$];
  write_burst_t                 w_bursts             [$];
  b_entry_t                     b_pending            [$];
  logic         [16*DATA_W-1:0] w_collect;
  int                           w_beat;
  int                           r_job;
  int                           reads_open;
  int                           read_bursts_returned [int];
  int                           write_bursts_answered[int];
  int                           raw_violations;
  int                           ar_count;
  int                           aw_count;

  function automatic logic [DATA_W-1:0] mem_read(longint word_addr);
    if (mem.exists(word_addr)) return mem[word_addr];
    return initial_word(word_addr);
  endfunction

  // A read of job j must not touch any word that an earlier job is to write
  // and whose write has not been answered, whether issued or not.
  function automatic void raw_check(int job, longint addr, int len);
    foreach (write_records[i]) begin
      write_record_t w = write_records[i];
      longint pending_lo = w.addr + longint'(w.answered) * WORD_BYTES;
      longint pending_hi = w.addr + longint'(w.words) * WORD_BYTES;
      longint read_hi = addr + longint'(len) * WORD_BYTES;
      if (w.job < job && pending_lo < pending_hi && addr < pending_hi && pending_lo < read_hi) begin
        raw_violations++;
        fail($sformatf(
             "read of job %0d at %h before job %0d's write there was answered", job, addr, w.job));
      end
    end
  endfunction

  function automatic void answer_records(write_burst_t wb);
    foreach (write_records[i]) begin
      if (write_records[i].job == wb.job && wb.addr >= write_records[i].addr &&
          wb.addr < write_records[i].addr + longint'(write_records[i].words) * WORD_BYTES) begin
        write_records[i].answered += wb.len;
      end
    end
    while (write_records.size() != 0 && write_records[0].answered == write_records[0].words) begin
      void'(write_records.pop_front());
    end
  endfunction

  always @(posedge clk) begin
    if (!rst_n || !run) begin
      arready <= 1'b0;
      awready <= 1'b0;
      wready  <= 1'b0;
      rvalid  <= 1'b0;
      bvalid  <= 1'b0;
    end else begin
      // AR, checked against the expectation before this edge's responses
      if (arvalid && arready) begin
        ar_count++;
        if (exp_ar.size() == 0) begin
          fail($sformatf("AR at %h not expected", araddr));
        end else begin
          automatic read_burst_t rb = exp_ar.pop_front();
          automatic longint lat = longint'(between(r_latency_min, r_latency_max));
          check(araddr == rb.addr[39:0] && int'(arlen) + 1 == rb.len, $sformatf(
                "AR %0d at %h len %0d, expected %h len %0d",
                ar_count - 1,
                araddr,
                arlen + 1,
                rb.addr,
                rb.len
                ));
          check(
              arcache == rb.cache && arprot == rb.prot && arsize == 3'd5 && arburst == 2'd1 &&
                    arid == 1'b0,
              $sformatf("AR %0d attributes", ar_count - 1));
          raw_check(rb.job, {24'd0, araddr}, int'(arlen) + 1);
          for (int i = 0; i <= int'(arlen); i++) begin
            automatic r_beat_t beat;
            beat.data = mem_read({24'd0, araddr} / WORD_BYTES + i);
            beat.resp = (i == rb.error_beat) ? rb.error_resp : RESP_OKAY;
            beat.last = (i == int'(arlen));
            beat.job  = rb.job;
            beat.due  = cycle + lat;
            r_beats.push_back(beat);
          end
          reads_open++;
        end
      end
      arready <= chance(ar_ready_pct);

      // R, one ID so bursts return in order
      if (rvalid) begin
        check(rready, "rready low with a beat on R");
        if (rready && rlast) begin
          read_bursts_returned[r_job] = read_bursts_returned[r_job] + 1;
          reads_open--;
        end
      end
      if (!rvalid || rready) begin
        if (r_beats.size() != 0 && r_beats[0].due <= cycle && chance(r_valid_pct)) begin
          automatic r_beat_t beat = r_beats.pop_front();
          rvalid <= 1'b1;
          rdata  <= beat.data;
          rresp  <= beat.resp;
          rlast  <= beat.last;
          r_job = beat.job;
        end else begin
          rvalid <= 1'b0;
          rdata  <= {DATA_W{1'bx}};
          rlast  <= 1'bx;
        end
      end

      // AW
      if (awvalid && awready) begin
        aw_count++;
        if (exp_aw.size() == 0) begin
          fail($sformatf("AW at %h not expected", awaddr));
        end else begin
          automatic write_burst_t wb = exp_aw.pop_front();
          check(awaddr == wb.addr[39:0] && int'(awlen) + 1 == wb.len, $sformatf(
                "AW %0d at %h len %0d, expected %h len %0d",
                aw_count - 1,
                awaddr,
                awlen + 1,
                wb.addr,
                wb.len
                ));
          check(
              awcache == wb.cache && awprot == wb.prot && awsize == 3'd5 && awburst == 2'd1 &&
                    awid == 1'b0,
              $sformatf("AW %0d attributes", aw_count - 1));
          w_bursts.push_back(wb);
        end
      end
      awready <= chance(aw_ready_pct);

      // W
      if (wvalid && wready) begin
        if (w_bursts.size() == 0) begin
          fail("W beat before its AW handshake");
        end else begin
          automatic write_burst_t wb = w_bursts[0];
          automatic
          logic [DATA_W-1:0]
          want = (exp_wr_words.size() != 0) ? exp_wr_words.pop_front() : 'x;
          check(
              wdata === want, $sformatf(
              "W beat %0d of burst at %h: %h, expected %h", w_beat, wb.addr, wdata[63:0], want[63:0]
              ));
          check(&wstrb, "wstrb not all ones");
          check(wlast == (w_beat == wb.len - 1), $sformatf(
                "wlast %0d on beat %0d of %0d", wlast, w_beat, wb.len));
          w_collect[DATA_W*w_beat+:DATA_W] = wdata;
          if (w_beat == wb.len - 1) begin
            automatic b_entry_t b;
            b.burst = wb;
            b.data  = w_collect;
            b.due   = cycle + longint'(between(b_latency_min, b_latency_max));
            b_pending.push_back(b);
            void'(w_bursts.pop_front());
            w_beat = 0;
          end else begin
            w_beat++;
          end
        end
      end
      wready <= chance(w_ready_pct);

      // B, the write lands when it is answered
      if (bvalid) begin
        check(bready, "bready low with a response on B");
        if (bready) begin
          automatic b_entry_t b = b_pending.pop_front();
          if (b.burst.resp == RESP_OKAY) begin
            for (int i = 0; i < b.burst.len; i++) begin
              mem[b.burst.addr/WORD_BYTES+i] = b.data[DATA_W*i+:DATA_W];
            end
          end
          write_bursts_answered[b.burst.job] = write_bursts_answered[b.burst.job] + 1;
          answer_records(b.burst);
        end
      end
      if (!bvalid || bready) begin
        if (b_pending.size() != 0 && b_pending[0].due <= cycle && chance(b_valid_pct)) begin
          bvalid <= 1'b1;
          bresp  <= b_pending[0].burst.resp;
        end else begin
          bvalid <= 1'b0;
          bresp  <= 2'bxx;
        end
      end
    end
  end

  // ---------------------------------------------------------------------
  // completion monitor
  // ---------------------------------------------------------------------
  int dones;

  always @(posedge clk) begin
    if (!rst_n || !run) begin
      hq_done_ready <= 1'b0;
    end else begin
      if (hq_done_valid && hq_done_ready) begin
        if (exp_done.size() == 0) begin
          fail("completion report not expected");
        end else begin
          automatic done_t d = exp_done.pop_front();
          check(hq_done_read_error == d.read_error && hq_done_write_error == d.write_error,
                $sformatf(
                "job %0d flags read %0d write %0d, expected %0d %0d",
                dones,
                hq_done_read_error,
                hq_done_write_error,
                d.read_error,
                d.write_error
                ));
          check(read_bursts_returned[dones] == d.read_bursts, $sformatf(
                "job %0d done with %0d of %0d read bursts returned",
                dones,
                read_bursts_returned[dones],
                d.read_bursts
                ));
          check(write_bursts_answered[dones] == d.write_bursts, $sformatf(
                "job %0d done with %0d of %0d write bursts answered",
                dones,
                write_bursts_answered[dones],
                d.write_bursts
                ));
        end
        dones++;
      end
      hq_done_ready <= chance(done_pct);
    end
  end

  // ---------------------------------------------------------------------
  // test steps
  // ---------------------------------------------------------------------
  task automatic clear_bench();
    cmds.delete();
    exp_ar.delete();
    exp_aw.delete();
    exp_rd_words.delete();
    exp_wr_words.delete();
    exp_done.delete();
    ref_mem.delete();
    mem.delete();
    write_records.delete();
    r_beats.delete();
    w_bursts.delete();
    b_pending.delete();
    read_bursts_returned.delete();
    write_bursts_answered.delete();
    rx_read_prefix.delete();
    jobs_planned    = 0;
    cmd_pos         = 0;
    rx_read_pos     = 0;
    rx_write_cmd    = 0;
    rx_write_word   = 0;
    rx_words_read   = 0;
    rx_wr_stalls    = 0;
    rx_wr_offers    = 0;
    w_beat          = 0;
    reads_open      = 0;
    raw_violations  = 0;
    ar_count        = 0;
    aw_count        = 0;
    dones           = 0;
    read_error_pct  = 0;
    write_error_pct = 0;
    test_salt++;
  endtask

  task automatic reset_dut();
    run = 1'b0;
    @(negedge clk);
    rst_n = 1'b0;
    repeat (4) @(negedge clk);
    clear_bench();
    rst_n = 1'b1;
    @(negedge clk);
  endtask

  // rx needs the running count of stored words before each CB
  function automatic void prepare_rx();
    int total = 0;
    foreach (cmds[i]) begin
      rx_read_prefix.push_back(total);
      total += cmds[i].rd_len;
    end
    rx_read_total = total;
    rx_skip_empty();
  endfunction

  // Runs the planned jobs to their last completion, then checks that
  // nothing is left over on either side.
  task automatic run_plan(string name, int max_cycles);
    int waited = 0;
    int expected_jobs = jobs_planned;
    prepare_rx();
    run = 1'b1;
    // a job without write-back is done before rx has taken its stored words
    while ((dones < expected_jobs || exp_rd_words.size() != 0) && waited < max_cycles &&
           errors < 20) begin
      @(negedge clk);
      waited++;
    end
    check(dones == expected_jobs, $sformatf(
          "%0d of %0d jobs done after %0d cycles", dones, expected_jobs, waited));
    repeat (30) @(negedge clk);
    check(exp_ar.size() == 0, $sformatf("%0d read bursts never issued", exp_ar.size()));
    check(exp_aw.size() == 0, $sformatf("%0d write bursts never issued", exp_aw.size()));
    check(exp_rd_words.size() == 0, $sformatf(
          "%0d stored words never delivered", exp_rd_words.size()));
    check(exp_wr_words.size() == 0, $sformatf(
          "%0d combined words never written", exp_wr_words.size()));
    check(r_beats.size() == 0 && b_pending.size() == 0 && w_bursts.size() == 0,
          "memory model holds undelivered beats or responses");
    check(!arvalid && !awvalid && !wvalid && !hq_rd_valid && !hq_done_valid,
          "valid still high after the last job");
    check(raw_violations == 0, $sformatf("%0d read-after-write violations", raw_violations));
    run = 1'b0;
    @(negedge clk);
  endtask

  // ---------------------------------------------------------------------
  // tests
  // ---------------------------------------------------------------------

  // A new transmission with write-back and its combining retransmission
  // pushed right behind it at the same base, with the write channel slow
  // and rx late with its combined words, so the first job's writes are not
  // yet issued when the second job's commands arrive.
  task automatic t_retransmission_same_base(string name, int cbs, int words, int stored);
    reset_dut();
    set_channels(100, 15, 25, 100, 60, 2, 6, 40, 120);
    set_clients(100, 100, 20, 4, 100);
    add_job(64'h00_4000_0000, cbs, stride_of(words), 0, stored);
    add_job(64'h00_4000_0000, cbs, stride_of(words), stored, words);
    run_plan(name, 400000);
    finish_test(name);
  endtask

  // every length class of one CB: below, at and past a burst, the maximum
  task automatic t_lengths();
    int lengths[$] = '{1, 2, 15, 16, 17, 31, 32, 33, 100, 467, WORDS_MAX};
    reset_dut();
    set_channels(80, 80, 80, 80, 80, 1, 10, 1, 10);
    set_clients(90, 90, 90, 4, 90);
    foreach (lengths[i]) begin
      add_job(64'h00_0800_0000, 1, stride_of(WORDS_MAX), 0, lengths[i]);
      add_job(64'h00_0800_0000, 1, stride_of(WORDS_MAX), lengths[i], lengths[i]);
      add_job(64'h00_0800_0000, 1, stride_of(WORDS_MAX), lengths[i], 0);
    end
    // a job with neither reads nor writes
    add_job(64'h00_0900_0000, 3, BLOCK_BYTES, 0, 0);
    run_plan("lengths", 400000);
    finish_test("lengths");
  endtask

  // random transmissions of a few HARQ processes
  task automatic t_random(string name, int jobs, int processes, int max_cbs, int max_words,
                          int read_errors, int write_errors);
    reset_dut();
    read_error_pct  = read_errors;
    write_error_pct = write_errors;
    for (int p = 0; p < processes; p++) new_process(p, max_cbs, max_words);
    for (int j = 0; j < jobs; j++) begin
      int p = below(processes);
      add_transmission(p, chance(70), chance(80));
    end
    run_plan(name, 2000000);
    finish_test(name);
  endtask

  // rx takes stored words rarely, so the read buffer fills from prefetch
  task automatic t_slow_rx(string name);
    reset_dut();
    set_channels(100, 100, 100, 100, 100, 1, 4, 1, 4);
    set_clients(100, 5, 100, 200, 100);
    for (int p = 0; p < 3; p++) new_process(p, 4, 200);
    for (int j = 0; j < 12; j++) add_transmission(j % 3, 1'b1, j % 2 == 0);
    run_plan(name, 2000000);
    finish_test(name);
  endtask

  // the four job slots fill while the completion reports are held back
  task automatic t_slots_full(string name);
    reset_dut();
    set_channels(100, 100, 100, 100, 100, 1, 3, 1, 3);
    set_clients(100, 100, 100, 4, 3);
    for (int j = 0; j < 24; j++) begin
      add_job(64'h00_2000_0000 + longint'(j % 3) * 64'h10_0000, 1 + j % 2, BLOCK_BYTES * 2,
              (j >= 3) ? 1 + (j % 3) * 7 : 0, (j % 4 == 3) ? 0 : 1 + (j % 3) * 7);
    end
    run_plan(name, 400000);
    finish_test(name);
  endtask

  // reset in mid-traffic, then a clean run on the same DUT
  task automatic t_reset_mid_run(string name);
    reset_dut();
    set_channels(60, 60, 60, 60, 60, 2, 20, 2, 20);
    set_clients(90, 90, 90, 8, 90);
    for (int p = 0; p < 3; p++) new_process(p, 4, 300);
    for (int j = 0; j < 12; j++) add_transmission(below(3), 1'b1, 1'b1);
    prepare_rx();
    run = 1'b1;
    repeat (between(300, 1500)) @(negedge clk);
    check(dones < jobs_planned, "all jobs finished before the reset");
    reset_dut();
    // the memory was cleared with the reset, so no job may combine
    for (int p = 0; p < 3; p++) new_process(p, 4, 300);
    for (int j = 0; j < 12; j++) add_transmission(below(3), 1'b1, 1'b1);
    run_plan(name, 400000);
    finish_test(name);
  endtask

  // Stored words of one long CB with a fast memory: the words must come at
  // least 0.95 a cycle once the first has arrived.
  task automatic t_read_rate(string name, int latency);
    int  words = WORDS_MAX;
    real rate;
    reset_dut();
    set_channels(100, 100, 100, 100, 100, latency, latency, 4, 4);
    set_clients(100, 100, 100, WORDS_MAX, 100);
    add_job(64'h00_3000_0000, 1, stride_of(words), words, 0);
    run_plan(name, 100000);
    rate = real'(rx_words_read - 1) / real'(rx_last_read_cycle - rx_first_read_cycle);
    $display("  %s: %0d words in %0d cycles, %.3f a cycle", name, rx_words_read,
             rx_last_read_cycle - rx_first_read_cycle + 1, rate);
    check(rate >= 0.95, $sformatf("%.3f stored words a cycle", rate));
    finish_test(name);
  endtask

  // Combined words of one long CB with a memory that is always ready: every
  // word offered by rx must be taken in the cycle it is offered.
  task automatic t_write_rate(string name);
    reset_dut();
    set_channels(100, 100, 100, 100, 100, 4, 4, 8, 8);
    set_clients(100, 100, 100, 4, 100);
    add_job(64'h00_3800_0000, 2, stride_of(WORDS_MAX), 0, WORDS_MAX);
    run_plan(name, 100000);
    $display("  %s: %0d of %0d offered words refused", name, rx_wr_stalls, rx_wr_offers);
    check(rx_wr_stalls == 0, $sformatf(
          "hq_wr_ready low in %0d of %0d offers", rx_wr_stalls, rx_wr_offers));
    finish_test(name);
  endtask

  initial begin
    int seed = 1;
    void'($value$plusargs("seed=%d", seed));
    rng_state = 32'h1234_5678 ^ (32'(seed) * 32'h9E37_79B9);
    if (rng_state == 0) rng_state = 1;
    rst_n = 1'b0;
    set_channels(100, 100, 100, 100, 100, 1, 1, 1, 1);
    set_clients(100, 100, 100, 4, 100);

    t_retransmission_same_base("retransmission_same_base_c1", 1, 723, 467);
    t_retransmission_same_base("retransmission_same_base_c7", 7, 723, 467);
    t_retransmission_same_base("retransmission_same_base_short", 1, 20, 3);
    t_lengths();

    set_channels(100, 100, 100, 100, 100, 1, 1, 1, 1);
    set_clients(100, 100, 100, 4, 100);
    t_random("random_ideal", 30, 3, 4, 120, 0, 0);
    set_channels(50, 50, 50, 60, 60, 2, 40, 2, 40);
    set_clients(70, 70, 70, 8, 70);
    t_random("random_mixed_ready", 40, 3, 4, 200, 0, 0);
    set_channels(20, 10, 15, 30, 20, 10, 80, 20, 150);
    set_clients(100, 90, 90, 4, 90);
    t_random("random_slow_memory", 25, 2, 3, 150, 0, 0);
    set_channels(100, 100, 100, 100, 100, 30, 30, 5, 5);
    set_clients(100, 100, 100, 16, 100);
    t_random("random_large", 8, 2, 3, WORDS_MAX, 0, 0);

    set_channels(70, 70, 70, 70, 70, 2, 20, 2, 20);
    set_clients(90, 80, 80, 8, 80);
    t_random("read_errors", 30, 3, 4, 150, 25, 0);
    t_random("write_errors", 30, 3, 4, 150, 0, 25);
    t_random("read_and_write_errors", 30, 3, 4, 150, 15, 15);

    t_slow_rx("slow_rx_prefetch");
    t_slots_full("slots_full");
    t_reset_mid_run("reset_mid_run");
    t_read_rate("read_rate_latency_20", 20);
    t_read_rate("read_rate_latency_100", 100);
    t_write_rate("write_rate");

    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "kpd_ldpc_harq unit tests failed");
    $finish;
  end

endmodule
