// kpd_ldpc_top testbench: plays a packed case and checks every port against its expected outputs
`include "kpd_ldpc_defs.vh"

module tb_ldpc_top;

  localparam int RESET_CYCLES = 4;
  localparam int DRAIN_CYCLES = 200;
  localparam int MAX_READS = 8;
  localparam int MAX_BURST = 16;
  localparam int BLOCK_BYTES = 512;
  localparam int WORD_BYTES = 32;
  localparam int MAX_ERRORS = 20;
  localparam int APB_WAIT_STATES = 1;
  localparam int IRQ_SLACK = 4;
  localparam logic [11:0] JOB_PUSH = `KPD_LDPC_R_JOB_PUSH;
  localparam logic [11:0] AXI_ATTR = `KPD_LDPC_R_AXI_ATTR;
  localparam logic [11:0] IRQ_STATUS = `KPD_LDPC_R_IRQ_STATUS;
  localparam logic [11:0] IRQ_ENABLE = `KPD_LDPC_R_IRQ_ENABLE;

  // operations of the packed case
  localparam int APB_ACCESS = 0;
  localparam int APB_WAITSTS = 2;
  localparam int APB_RESET = 3;
  localparam int APB_END = 4;
  localparam int LLR_BEAT = 0;
  localparam int LLR_WAITSTS = 1;
  localparam int LLR_END = 2;
  localparam int LLR_RESET = 3;
  localparam int FLAG_CHECK_DATA = 1;
  localparam int FLAG_ERROR = 2;
  localparam int FLAG_READ = 4;

  typedef logic [`KPD_LDPC_AXI_DATA_W-1:0] word_t;
  typedef logic [`KPD_LDPC_AXI_ADDR_W-1:0] addr_t;
  typedef logic [`KPD_LDPC_TB_TDATA_W-1:0] tb_data_t;
  typedef logic [`KPD_LDPC_STS_W-1:0] status_t;

  typedef struct packed {
    addr_t       addr;
    logic [4:0]  beats;
    logic        error;
    logic [31:0] job;
    logic [63:0] due;
  } burst_t;

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  always #1 clk = ~clk;

  // APB
  logic                              s_apb_psel = 1'b0;
  logic                              s_apb_penable = 1'b0;
  logic                              s_apb_pwrite = 1'b0;
  logic [  `KPD_LDPC_APB_ADDR_W-1:0] s_apb_paddr = '0;
  logic [                      31:0] s_apb_pwdata = '0;
  logic                              s_apb_pready;
  logic [                      31:0] s_apb_prdata;
  logic                              s_apb_pslverr;

  // LLR source
  logic                              llr_valid = 1'b0;
  logic                              s_axis_llr_tvalid;
  logic                              s_axis_llr_tready;
  logic [ `KPD_LDPC_LLR_TDATA_W-1:0] s_axis_llr_tdata = '0;
  logic [       `KPD_LDPC_TAG_W-1:0] s_axis_llr_tuser = '0;
  logic                              s_axis_llr_tlast = 1'b0;

  // memory slave
  logic                              m_axi_awvalid;
  logic                              awready = 1'b0;
  logic                              m_axi_awready;
  logic [    `KPD_LDPC_AXI_ID_W-1:0] m_axi_awid;
  addr_t                             m_axi_awaddr;
  logic [                       7:0] m_axi_awlen;
  logic [                       2:0] m_axi_awsize;
  logic [                       1:0] m_axi_awburst;
  logic [     `KPD_LDPC_CACHE_W-1:0] m_axi_awcache;
  logic [      `KPD_LDPC_PROT_W-1:0] m_axi_awprot;
  logic                              m_axi_wvalid;
  logic                              wready = 1'b0;
  logic                              m_axi_wready;
  word_t                             m_axi_wdata;
  logic [  `KPD_LDPC_AXI_STRB_W-1:0] m_axi_wstrb;
  logic                              m_axi_wlast;
  logic                              bvalid = 1'b0;
  logic                              m_axi_bvalid;
  logic                              m_axi_bready;
  logic [                       1:0] m_axi_bresp = '0;
  logic                              m_axi_arvalid;
  logic                              arready = 1'b0;
  logic                              m_axi_arready;
  logic [    `KPD_LDPC_AXI_ID_W-1:0] m_axi_arid;
  addr_t                             m_axi_araddr;
  logic [                       7:0] m_axi_arlen;
  logic [                       2:0] m_axi_arsize;
  logic [                       1:0] m_axi_arburst;
  logic [     `KPD_LDPC_CACHE_W-1:0] m_axi_arcache;
  logic [      `KPD_LDPC_PROT_W-1:0] m_axi_arprot;
  logic                              rvalid = 1'b0;
  logic                              m_axi_rvalid;
  logic                              m_axi_rready;
  word_t                             m_axi_rdata = '0;
  logic [                       1:0] m_axi_rresp = '0;
  logic                              m_axi_rlast = 1'b0;

  // sinks
  logic                              m_axis_tb_tvalid;
  logic                              tb_ready = 1'b0;
  logic                              m_axis_tb_tready;
  tb_data_t                          m_axis_tb_tdata;
  logic [  `KPD_LDPC_TB_TKEEP_W-1:0] m_axis_tb_tkeep;
  logic [       `KPD_LDPC_TAG_W-1:0] m_axis_tb_tuser;
  logic                              m_axis_tb_tlast;
  logic                              m_axis_sts_tvalid;
  logic                              sts_ready = 1'b0;
  logic                              m_axis_sts_tready;
  status_t                           m_axis_sts_tdata;
  logic                              irq;

  // Every source, sink and the memory are reset together with the block.
  assign s_axis_llr_tvalid = llr_valid & rst_n;
  assign m_axi_awready     = awready & rst_n;
  assign m_axi_wready      = wready & rst_n;
  assign m_axi_bvalid      = bvalid & rst_n;
  assign m_axi_arready     = arready & rst_n;
  assign m_axi_rvalid      = rvalid & rst_n;
  assign m_axis_tb_tready  = tb_ready & rst_n;
  assign m_axis_sts_tready = sts_ready & rst_n;

  kpd_ldpc_top u_dut (
      .clk              (clk),
      .rst_n            (rst_n),
      .s_apb_psel       (s_apb_psel),
      .s_apb_penable    (s_apb_penable),
      .s_apb_pwrite     (s_apb_pwrite),
      .s_apb_paddr      (s_apb_paddr),
      .s_apb_pwdata     (s_apb_pwdata),
      .s_apb_pstrb      (4'hf),
      .s_apb_pprot      (3'd0),
      .s_apb_pready     (s_apb_pready),
      .s_apb_prdata     (s_apb_prdata),
      .s_apb_pslverr    (s_apb_pslverr),
      .s_axis_llr_tvalid(s_axis_llr_tvalid),
      .s_axis_llr_tready(s_axis_llr_tready),
      .s_axis_llr_tdata (s_axis_llr_tdata),
      .s_axis_llr_tuser (s_axis_llr_tuser),
      .s_axis_llr_tlast (s_axis_llr_tlast),
      .m_axi_awvalid    (m_axi_awvalid),
      .m_axi_awready    (m_axi_awready),
      .m_axi_awid       (m_axi_awid),
      .m_axi_awaddr     (m_axi_awaddr),
      .m_axi_awlen      (m_axi_awlen),
      .m_axi_awsize     (m_axi_awsize),
      .m_axi_awburst    (m_axi_awburst),
      .m_axi_awcache    (m_axi_awcache),
      .m_axi_awprot     (m_axi_awprot),
      .m_axi_wvalid     (m_axi_wvalid),
      .m_axi_wready     (m_axi_wready),
      .m_axi_wdata      (m_axi_wdata),
      .m_axi_wstrb      (m_axi_wstrb),
      .m_axi_wlast      (m_axi_wlast),
      .m_axi_bvalid     (m_axi_bvalid),
      .m_axi_bready     (m_axi_bready),
      .m_axi_bid        ('0),
      .m_axi_bresp      (m_axi_bresp),
      .m_axi_arvalid    (m_axi_arvalid),
      .m_axi_arready    (m_axi_arready),
      .m_axi_arid       (m_axi_arid),
      .m_axi_araddr     (m_axi_araddr),
      .m_axi_arlen      (m_axi_arlen),
      .m_axi_arsize     (m_axi_arsize),
      .m_axi_arburst    (m_axi_arburst),
      .m_axi_arcache    (m_axi_arcache),
      .m_axi_arprot     (m_axi_arprot),
      .m_axi_rvalid     (m_axi_rvalid),
      .m_axi_rready     (m_axi_rready),
      .m_axi_rid        ('0),
      .m_axi_rdata      (m_axi_rdata),
      .m_axi_rresp      (m_axi_rresp),
      .m_axi_rlast      (m_axi_rlast),
      .m_axis_tb_tvalid (m_axis_tb_tvalid),
      .m_axis_tb_tready (m_axis_tb_tready),
      .m_axis_tb_tdata  (m_axis_tb_tdata),
      .m_axis_tb_tkeep  (m_axis_tb_tkeep),
      .m_axis_tb_tuser  (m_axis_tb_tuser),
      .m_axis_tb_tlast  (m_axis_tb_tlast),
      .m_axis_sts_tvalid(m_axis_sts_tvalid),
      .m_axis_sts_tready(m_axis_sts_tready),
      .m_axis_sts_tdata (m_axis_sts_tdata),
      .irq              (irq)
  );

  // settings
  int unsigned seed = 1;
  int rd_lat_min = 100;
  int rd_lat_max = 100;
  int wr_lat_min = 100;
  int wr_lat_max = 100;
  int ar_ready_pct = 100;
  int aw_ready_pct = 100;
  int w_ready_pct = 100;
  int tb_ready_pct = 100;
  int sts_ready_pct = 100;
  int llr_valid_pct = 100;
  int watchdog = 200000;

  // APB thread
  int apb_op[$];
  int apb_gap[$];
  logic [11:0] apb_addr[$];
  logic [31:0] apb_data[$];
  int apb_flags[$];

  // LLR thread
  int llr_op[$];
  int llr_gap[$];
  logic [7:0] llr_tag[$];
  logic llr_last[$];
  word_t llr_data[$];

  // memory
  word_t mem[longint];
  bit written[longint];
  bit read_error_at[longint];
  bit write_error_at[longint];

  // expected outputs, grouped by reset segment
  int tb_start[$];
  int sts_start[$];
  int rd_start[$];
  int wr_start[$];
  logic [7:0] exp_tb_tag[$];
  logic exp_tb_last[$];
  logic [`KPD_LDPC_TB_TKEEP_W-1:0] exp_tb_keep[$];
  tb_data_t exp_tb_data[$];
  status_t exp_sts[$];
  int exp_sts_beats[$];
  int exp_rd_job[$];
  addr_t exp_rd_addr[$];
  int exp_rd_beats[$];
  int exp_wr_job[$];
  addr_t exp_wr_addr[$];
  int exp_wr_beats[$];
  longint exp_memw_word[$];
  word_t exp_memw_data[$];
  logic [11:0] exp_reg_addr[$];
  logic [31:0] exp_reg_value[$];

  // run state
  string name = "case";
  bit trace = 1'b0;
  longint cycle = 0;
  int errors = 0;
  string first_error = "";
  int segment = 0;
  int reset_epoch = 0;
  int reset_seen = 0;
  int progress = 0;
  int idle_cycles = 0;

  int tb_pos = 0;
  int sts_pos = 0;
  int rd_pos = 0;
  int wr_pos = 0;
  int tb_beats_segment = 0;
  bit tb_wrong = 1'b0;
  int sts_total = 0;
  int llr_accepted = 0;
  int apb_done = 0;
  logic [31:0] apb_rdata_seen = '0;
  logic apb_err_seen = 1'b0;
  int apb_phase = 0;

  // jobs as pushed: index, AXI_ATTR copy, first job of each segment
  int pushes = 0;
  logic [6:0] axi_attr_shadow = '0;
  logic [6:0] job_attr[int];
  int job_base[$];
  int writes_left[int];
  int writers[longint][$];

  // interrupt as the register map defines it, from the events seen at the ports
  logic [`KPD_LDPC_IRQ_W-1:0] irq_status_model = '0;
  logic [`KPD_LDPC_IRQ_W-1:0] irq_enable_model = '0;
  logic irq_expected = 1'b0;
  int irq_stable = 0;

  // memory slave state
  burst_t read_queue[$];
  int read_beat = 0;
  burst_t aw_queue[$];
  int w_beat = 0;
  burst_t b_queue[$];
  word_t w_data[$];

  // stream hold checks
  logic tb_held = 1'b0;
  logic [`KPD_LDPC_TB_TDATA_W+`KPD_LDPC_TB_TKEEP_W+`KPD_LDPC_TAG_W:0] tb_held_payload;
  logic sts_held = 1'b0;
  status_t sts_held_payload;
  logic ar_held = 1'b0;
  logic [63:0] ar_held_payload;
  logic aw_held = 1'b0;
  logic [63:0] aw_held_payload;
  logic w_held = 1'b0;
  logic [`KPD_LDPC_AXI_DATA_W+`KPD_LDPC_AXI_STRB_W:0] w_held_payload;
  logic sts_presented = 1'b0;
  logic [`KPD_LDPC_TB_TDATA_W+`KPD_LDPC_TB_TKEEP_W+`KPD_LDPC_TAG_W:0] tb_payload;
  logic [63:0] ar_payload;
  logic [`KPD_LDPC_IRQ_W-1:0] irq_set;
  logic [`KPD_LDPC_IRQ_W-1:0] irq_clear;
  logic irq_level;
  logic [63:0] aw_payload;
  logic [`KPD_LDPC_AXI_DATA_W+`KPD_LDPC_AXI_STRB_W:0] w_payload;

  // performance
  longint last_llr_cycle[int];
  longint first_llr_offer = -1;
  longint last_sts_cycle = -1;
  longint reset_release_cycle = 0;
  longint llr_stall_cycles = 0;
  longint latency_max = -1;
  string perf_lines[$];

  // random streams
  int unsigned random_ar;
  int unsigned random_aw;
  int unsigned random_w;
  int unsigned random_tb;
  int unsigned random_sts;
  int unsigned random_llr;
  int unsigned random_latency;

  function automatic int unsigned next_random(inout int unsigned state);
    state = state ^ (state << 13);
    state = state ^ (state >> 17);
    state = state ^ (state << 5);
    return state;
  endfunction

  function automatic bit chance(inout int unsigned state, input int pct);
    int unsigned draw;
    draw = next_random(state);
    return (draw % 100) < pct;
  endfunction

  function automatic int latency(input int low, input int high);
    int unsigned draw;
    draw = next_random(random_latency);
    if (high <= low) return low;
    return low + int'(draw % (high - low + 1));
  endfunction

  function automatic int unsigned stream_seed(input int unsigned salt);
    int unsigned state;
    int i;
    state = (seed * 32'h9E3779B1) ^ (salt * 32'h85EBCA77) ^ 32'h2545F491;
    if (state == 0) state = 32'h1234567;
    for (i = 0; i < 4; i++) void'(next_random(state));
    return state;
  endfunction

  // errors

  task automatic finish_run();
    int i;
    for (i = 0; i < perf_lines.size(); i++) $display("%s", perf_lines[i]);
    if (errors == 0) begin
      $display("PASS %s", name);
      $finish;
    end else begin
      $display("FAIL %s: %s (%0d errors)", name, first_error, errors);
      $fatal(1, "tb_ldpc_top: %s failed", name);
    end
  endtask

  task automatic error(input string text);
    if (errors == 0) first_error = $sformatf("cycle %0d: %s", cycle, text);
    errors++;
    $display("tb_ldpc_top: cycle %0d: %s", cycle, text);
    if (errors >= MAX_ERRORS) finish_run();
  endtask

  // packed case

  task automatic load(input string path);
    int fd;
    int n;
    int kind;
    int a;
    int b;
    int c;
    longint word_index;
    logic [63:0] value;
    logic [31:0] data32;
    word_t word;
    tb_data_t tb_data;
    logic [15:0] keep;
    string line;
    string key;
    int line_number;
    fd = $fopen(path, "r");
    if (fd == 0) begin
      error($sformatf("cannot open the packed case %s", path));
      finish_run();
    end
    tb_start.push_back(0);
    sts_start.push_back(0);
    rd_start.push_back(0);
    wr_start.push_back(0);
    line_number = 0;
    while (!$feof(fd)) begin
      line = "";
      void'($fgets(line, fd));
      line_number++;
      if (line.len() < 2) continue;
      kind = line.getc(0);
      case (kind)
        "S": begin
          n = $sscanf(line, "S %s %d", key, a);
          case (key)
            "seed": seed = a;
            "rd_lat_min": rd_lat_min = a;
            "rd_lat_max": rd_lat_max = a;
            "wr_lat_min": wr_lat_min = a;
            "wr_lat_max": wr_lat_max = a;
            "ar_ready_pct": ar_ready_pct = a;
            "aw_ready_pct": aw_ready_pct = a;
            "w_ready_pct": w_ready_pct = a;
            "tb_ready_pct": tb_ready_pct = a;
            "sts_ready_pct": sts_ready_pct = a;
            "llr_valid_pct": llr_valid_pct = a;
            "watchdog": watchdog = a;
            default: n = 0;
          endcase
        end
        "M": begin
          n = $sscanf(line, "M %h %h", word_index, word);
          mem[word_index] = word;
        end
        "E": begin
          n = $sscanf(line, "E %d %h", a, word_index);
          if (a == 0) read_error_at[word_index] = 1'b1;
          else write_error_at[word_index] = 1'b1;
        end
        "A": begin
          n = $sscanf(line, "A %d %d %h %h %d", a, b, value, data32, c) - 3;
          apb_op.push_back(a);
          apb_gap.push_back(b);
          apb_addr.push_back(value[11:0]);
          apb_data.push_back(data32);
          apb_flags.push_back(c);
        end
        "L": begin
          n = $sscanf(line, "L %d %d %h %d %h", a, b, value, c, word) - 3;
          llr_op.push_back(a);
          llr_gap.push_back(b);
          llr_tag.push_back(value[7:0]);
          llr_last.push_back(c[0]);
          llr_data.push_back(word);
        end
        "X": begin
          n = 2;
          tb_start.push_back(exp_tb_tag.size());
          sts_start.push_back(exp_sts.size());
          rd_start.push_back(exp_rd_job.size());
          wr_start.push_back(exp_wr_job.size());
        end
        "T": begin
          n = $sscanf(line, "T %h %d %h %h", value, a, keep, tb_data) - 2;
          exp_tb_tag.push_back(value[7:0]);
          exp_tb_last.push_back(a[0]);
          exp_tb_keep.push_back(keep);
          exp_tb_data.push_back(tb_data);
        end
        "Q": begin
          n = $sscanf(line, "Q %h %d", value, a);
          exp_sts.push_back(value);
          exp_sts_beats.push_back(a);
        end
        "R", "W": begin
          n = $sscanf(line.substr(2, line.len() - 1), "%d %h %d", a, value, b);
          if (kind == "R") begin
            exp_rd_job.push_back(a);
            exp_rd_addr.push_back(value[`KPD_LDPC_AXI_ADDR_W-1:0]);
            exp_rd_beats.push_back(b);
          end else begin
            exp_wr_job.push_back(a);
            exp_wr_addr.push_back(value[`KPD_LDPC_AXI_ADDR_W-1:0]);
            exp_wr_beats.push_back(b);
          end
        end
        "N": begin
          n = $sscanf(line, "N %h %h", word_index, word);
          exp_memw_word.push_back(word_index);
          exp_memw_data.push_back(word);
        end
        "G": begin
          n = $sscanf(line, "G %h %h", value, data32);
          exp_reg_addr.push_back(value[11:0]);
          exp_reg_value.push_back(data32);
        end
        "#": n = 2;
        default: n = 0;
      endcase
      if (n < 2) begin
        error($sformatf("%s line %0d not understood: %s", path, line_number, line));
        finish_run();
      end
    end
    $fclose(fd);
    tb_start.push_back(exp_tb_tag.size());
    sts_start.push_back(exp_sts.size());
    rd_start.push_back(exp_rd_job.size());
    wr_start.push_back(exp_wr_job.size());
    if (apb_op.size() == 0 || apb_op[apb_op.size()-1] != APB_END ||
        llr_op.size() == 0 || llr_op[llr_op.size()-1] != LLR_END) begin
      error($sformatf("%s has no end record in both threads", path));
      finish_run();
    end
  endtask

  // segment bookkeeping

  task automatic start_segment(input int index);
    int i;
    int k;
    longint word_index;
    segment = index;
    tb_pos = tb_start[index];
    sts_pos = sts_start[index];
    rd_pos = rd_start[index];
    wr_pos = wr_start[index];
    tb_beats_segment = 0;
    tb_wrong = 1'b0;
    job_base.push_back(pushes);
    writes_left.delete();
    writers.delete();
    for (i = wr_start[index]; i < wr_start[index+1]; i++) begin
      if (!writes_left.exists(exp_wr_job[i])) writes_left[exp_wr_job[i]] = 0;
      writes_left[exp_wr_job[i]]++;
      for (k = 0; k < exp_wr_beats[i]; k++) begin
        word_index = longint'(exp_wr_addr[i] / WORD_BYTES) + k;
        writers[word_index].push_back(exp_wr_job[i]);
      end
    end
  endtask

  task automatic end_segment();
    if (sts_pos != sts_start[segment+1] || tb_pos != tb_start[segment+1] ||
        rd_pos != rd_start[segment+1] || wr_pos != wr_start[segment+1]) begin
      $display("tb_ldpc_top: reset after %0d of %0d status beats, %0d of %0d TB beats, %0d of %0d reads and %0d of %0d writes of the segment",
               sts_pos - sts_start[segment], sts_start[segment+1] - sts_start[segment],
               tb_pos - tb_start[segment], tb_start[segment+1] - tb_start[segment],
               rd_pos - rd_start[segment], rd_start[segment+1] - rd_start[segment],
               wr_pos - wr_start[segment], wr_start[segment+1] - wr_start[segment]);
    end
  endtask

  // port checks

  function automatic bit burst_legal(input string channel, input addr_t addr, input logic [7:0] len,
                                     input logic [2:0] size, input logic [1:0] burst,
                                     input logic id, output string why);
    longint offset;
    offset = longint'(addr % BLOCK_BYTES);
    why = "";
    if (len > MAX_BURST - 1) why = $sformatf("%s burst of %0d beats", channel, len + 1);
    else if (burst != 2'd1) why = $sformatf("%s burst type %0d, not INCR", channel, burst);
    else if (size != 3'd5) why = $sformatf("%s size %0d, not 5", channel, size);
    else if (addr % WORD_BYTES != 0) why = $sformatf("%s address %h not word aligned", channel, addr);
    else if (offset + (longint'(len) + 1) * WORD_BYTES > BLOCK_BYTES)
      why = $sformatf("%s burst at %h of %0d beats leaves its 512-byte block", channel, addr, len + 1);
    else if (id != 1'b0) why = $sformatf("%s id %0d, not 0", channel, id);
    return why == "";
  endfunction

  task automatic check_attributes(input string channel, input int job, input logic [3:0] cache,
                                  input logic [2:0] prot);
    logic [6:0] seen;
    seen = {prot, cache};
    if (job_attr.exists(job) && seen !== job_attr[job])
      error($sformatf("%s of job %0d: cache %h prot %h, the job's AXI_ATTR is %h", channel, job,
                      cache, prot, job_attr[job]));
  endtask

  task automatic accept_read();
    burst_t burst;
    string why;
    longint word_index;
    int k;
    int i;
    if (!burst_legal("read", m_axi_araddr, m_axi_arlen, m_axi_arsize, m_axi_arburst, m_axi_arid, why))
      error(why);
    if (read_queue.size() >= MAX_READS) error($sformatf("read at %h is read %0d outstanding",
                                                       m_axi_araddr, read_queue.size() + 1));
    burst.addr = m_axi_araddr;
    burst.beats = 5'(m_axi_arlen + 1);
    burst.error = read_error_at.exists(longint'(m_axi_araddr));
    burst.due = 64'(cycle + latency(rd_lat_min, rd_lat_max) - 1);
    burst.job = -1;
    if (rd_pos >= rd_start[segment+1]) begin
      error($sformatf("read burst at %h of %0d beats, none expected", m_axi_araddr, m_axi_arlen + 1));
    end else begin
      burst.job = exp_rd_job[rd_pos];
      if (m_axi_araddr !== exp_rd_addr[rd_pos] || int'(m_axi_arlen) + 1 != exp_rd_beats[rd_pos])
        error($sformatf("read burst %0d of the segment at %h of %0d beats, expected %h of %0d (job %0d)",
                        rd_pos - rd_start[segment], m_axi_araddr, m_axi_arlen + 1,
                        exp_rd_addr[rd_pos], exp_rd_beats[rd_pos], exp_rd_job[rd_pos]));
      check_attributes("read", burst.job, m_axi_arcache, m_axi_arprot);
      rd_pos++;
      if (trace) $display("trace %0d AR job %0d %h %0d", cycle, burst.job, m_axi_araddr, m_axi_arlen + 1);
    end

    // reads after an earlier job's unanswered write
    for (k = 0; k <= int'(m_axi_arlen); k++) begin
      word_index = longint'(m_axi_araddr / WORD_BYTES) + k;
      if (writers.exists(word_index)) begin
        for (i = 0; i < writers[word_index].size(); i++) begin
          if (writers[word_index][i] < int'(burst.job)) begin
            error($sformatf("job %0d reads %h before the write of job %0d there is answered",
                            burst.job, word_index * WORD_BYTES, writers[word_index][i]));
            break;
          end
        end
      end
    end
    read_queue.push_back(burst);
  endtask

  task automatic accept_write_address();
    burst_t burst;
    string why;
    if (!burst_legal("write", m_axi_awaddr, m_axi_awlen, m_axi_awsize, m_axi_awburst, m_axi_awid, why))
      error(why);
    burst.addr = m_axi_awaddr;
    burst.beats = 5'(m_axi_awlen + 1);
    burst.error = write_error_at.exists(longint'(m_axi_awaddr));
    burst.due = '0;
    burst.job = -1;
    if (wr_pos >= wr_start[segment+1]) begin
      error($sformatf("write burst at %h of %0d beats, none expected", m_axi_awaddr, m_axi_awlen + 1));
    end else begin
      burst.job = exp_wr_job[wr_pos];
      if (m_axi_awaddr !== exp_wr_addr[wr_pos] || int'(m_axi_awlen) + 1 != exp_wr_beats[wr_pos])
        error($sformatf("write burst %0d of the segment at %h of %0d beats, expected %h of %0d (job %0d)",
                        wr_pos - wr_start[segment], m_axi_awaddr, m_axi_awlen + 1,
                        exp_wr_addr[wr_pos], exp_wr_beats[wr_pos], exp_wr_job[wr_pos]));
      check_attributes("write", burst.job, m_axi_awcache, m_axi_awprot);
      wr_pos++;
      if (trace) $display("trace %0d AW job %0d %h %0d", cycle, burst.job, m_axi_awaddr, m_axi_awlen + 1);
    end
    aw_queue.push_back(burst);
  endtask

  task automatic accept_write_data();
    burst_t burst;
    logic last;
    if (aw_queue.size() == 0) begin
      error("W beat accepted before its AW handshake");
      return;
    end
    if (m_axi_wstrb !== '1) error($sformatf("wstrb %h, not all ones", m_axi_wstrb));
    last = w_beat == int'(aw_queue[0].beats) - 1;
    if (m_axi_wlast !== last)
      error($sformatf("wlast %0d on beat %0d of a %0d-beat write at %h", m_axi_wlast, w_beat,
                      aw_queue[0].beats, aw_queue[0].addr));
    w_data.push_back(m_axi_wdata);
    w_beat++;
    if (w_beat == int'(aw_queue[0].beats)) begin
      burst = aw_queue.pop_front();
      burst.due = 64'(cycle + latency(wr_lat_min, wr_lat_max) - 1);
      b_queue.push_back(burst);
      w_beat = 0;
    end
  endtask

  task automatic answer_write();
    burst_t burst;
    longint word_index;
    int k;
    int i;
    burst = b_queue.pop_front();
    if (trace) $display("trace %0d B job %0d %h resp %0d", cycle, burst.job, burst.addr, m_axi_bresp);
    for (k = 0; k < int'(burst.beats); k++) begin
      word_index = longint'(burst.addr / WORD_BYTES) + k;
      if (!burst.error) begin
        mem[word_index] = w_data[0];
        written[word_index] = 1'b1;
      end
      void'(w_data.pop_front());
      if (writers.exists(word_index)) begin
        for (i = 0; i < writers[word_index].size(); i++) begin
          if (writers[word_index][i] == int'(burst.job)) begin
            writers[word_index].delete(i);
            break;
          end
        end
      end
    end
    if (writes_left.exists(int'(burst.job))) writes_left[int'(burst.job)]--;
  endtask

  task automatic accept_tb_beat();
    if (tb_pos >= tb_start[segment+1]) begin
      error($sformatf("TB beat of tag %h, none expected", m_axis_tb_tuser));
      return;
    end
    // one report for each TB, at its first wrong beat
    if (!tb_wrong && (m_axis_tb_tuser !== exp_tb_tag[tb_pos] || m_axis_tb_tlast !== exp_tb_last[tb_pos] ||
        m_axis_tb_tkeep !== exp_tb_keep[tb_pos] || m_axis_tb_tdata !== exp_tb_data[tb_pos])) begin
      tb_wrong = 1'b1;
      error($sformatf("TB beat %0d of the segment: tag %h last %0d keep %h data %h, expected tag %h last %0d keep %h data %h",
                      tb_beats_segment, m_axis_tb_tuser, m_axis_tb_tlast, m_axis_tb_tkeep, m_axis_tb_tdata,
                      exp_tb_tag[tb_pos], exp_tb_last[tb_pos], exp_tb_keep[tb_pos], exp_tb_data[tb_pos]));
    end
    if (exp_tb_last[tb_pos]) tb_wrong = 1'b0;
    tb_pos++;
    tb_beats_segment++;
  endtask

  task automatic accept_status();
    int job;
    int index;
    string text;
    index = sts_pos - sts_start[segment];
    job = job_base[segment] + index;
    if (trace) $display("trace %0d STS job %0d %h", cycle, job, m_axis_sts_tdata);
    if (sts_pos >= sts_start[segment+1]) begin
      error($sformatf("status %h, none expected", m_axis_sts_tdata));
    end else begin
      if (m_axis_sts_tdata !== exp_sts[sts_pos])
        error($sformatf("status %0d of the segment %h, expected %h", index, m_axis_sts_tdata,
                        exp_sts[sts_pos]));
      if (tb_beats_segment < exp_sts_beats[sts_pos])
        error($sformatf("status of tag %h before the last beat of its TB", m_axis_sts_tdata[7:0]));
      if (writes_left.exists(job) && writes_left[job] != 0)
        error($sformatf("status of job %0d with %0d write bursts unanswered", job, writes_left[job]));
      sts_pos++;
    end
    sts_total++;
  endtask

  // monitor and checks, sampled at the rising edge

  always @(posedge clk) begin
    cycle++;
    if (!rst_n) begin
      reset_seen++;
      if (reset_seen == 1 && cycle > 1) begin
        end_segment();
        start_segment(segment + 1);
      end

      // A synchronous reset shows from the second cycle on.
      if (reset_seen > 1 && (s_axis_llr_tready !== 1'b0 || s_apb_pready !== 1'b0 ||
                             m_axis_tb_tvalid !== 1'b0 || m_axis_sts_tvalid !== 1'b0 ||
                             m_axi_arvalid !== 1'b0 || m_axi_awvalid !== 1'b0 ||
                             m_axi_wvalid !== 1'b0 || m_axi_rready !== 1'b0 || m_axi_bready !== 1'b0 ||
                             irq !== 1'b0))
        error($sformatf("port active in reset: llr tready %b pready %b tb %b sts %b ar %b aw %b w %b rready %b bready %b irq %b",
                        s_axis_llr_tready, s_apb_pready, m_axis_tb_tvalid, m_axis_sts_tvalid,
                        m_axi_arvalid, m_axi_awvalid, m_axi_wvalid, m_axi_rready, m_axi_bready, irq));
      read_queue.delete();
      aw_queue.delete();
      b_queue.delete();
      w_data.delete();
      read_beat = 0;
      w_beat = 0;
      apb_phase = 0;
      axi_attr_shadow = '0;
      irq_status_model = '0;
      irq_enable_model = '0;
      irq_expected = 1'b0;
      irq_stable = 0;
      tb_held = 1'b0;
      sts_held = 1'b0;
      ar_held = 1'b0;
      aw_held = 1'b0;
      w_held = 1'b0;
      sts_presented = 1'b0;
      idle_cycles = 0;
    end else begin
      if (reset_seen != 0) reset_release_cycle = cycle;
      reset_seen = 0;

      if ($isunknown({s_axis_llr_tready, s_apb_pready, m_axis_tb_tvalid, m_axis_sts_tvalid,
                      m_axi_arvalid, m_axi_awvalid, m_axi_wvalid, m_axi_rready, m_axi_bready, irq}))
        error("unknown value on a handshake output or irq");

      // APB
      irq_set = '0;
      irq_clear = '0;
      if (s_apb_psel && s_apb_penable) begin
        if (apb_phase < APB_WAIT_STATES && s_apb_pready)
          error($sformatf("APB access to %h completed without its wait state", s_apb_paddr));
        if (apb_phase >= APB_WAIT_STATES && !s_apb_pready)
          error($sformatf("APB access to %h has more than one wait state", s_apb_paddr));
        apb_phase++;
        if (s_apb_pready) begin
          apb_phase = 0;
          apb_rdata_seen = s_apb_prdata;
          apb_err_seen = s_apb_pslverr;
          apb_done++;
          progress++;
          if (s_apb_pwrite && s_apb_pslverr && s_apb_paddr == JOB_PUSH)
            irq_set[`KPD_LDPC_IRQ_PUSH_REJECT] = 1'b1;
          if (s_apb_pwrite && !s_apb_pslverr) begin
            if (s_apb_paddr == IRQ_STATUS) irq_clear = s_apb_pwdata[`KPD_LDPC_IRQ_W-1:0];
            if (s_apb_paddr == IRQ_ENABLE) irq_enable_model = s_apb_pwdata[`KPD_LDPC_IRQ_W-1:0];
            if (s_apb_paddr == JOB_PUSH) begin
              job_attr[pushes] = axi_attr_shadow;
              pushes++;
            end
            if (s_apb_paddr == AXI_ATTR) axi_attr_shadow = s_apb_pwdata[6:0];
          end
        end
      end else begin
        apb_phase = 0;
      end
      if (!(s_apb_psel && s_apb_penable && s_apb_pready && !s_apb_pwrite) && s_apb_prdata !== '0)
        error($sformatf("prdata %h outside a read's ready cycle", s_apb_prdata));

      // LLR input
      if (s_axis_llr_tvalid && first_llr_offer < 0) first_llr_offer = cycle;
      if (s_axis_llr_tvalid && !s_axis_llr_tready) llr_stall_cycles++;
      if (s_axis_llr_tvalid && s_axis_llr_tready) begin
        llr_accepted++;
        progress++;
        if (s_axis_llr_tlast) last_llr_cycle[int'(s_axis_llr_tuser)] = cycle;
        if (trace && s_axis_llr_tlast) $display("trace %0d LLR last tag %h", cycle, s_axis_llr_tuser);
      end

      // TB stream
      tb_payload = {m_axis_tb_tdata, m_axis_tb_tkeep, m_axis_tb_tuser, m_axis_tb_tlast};
      if (tb_held && (!m_axis_tb_tvalid || tb_payload !== tb_held_payload))
        error("m_axis_tb changed while tvalid was high and tready low");
      tb_held = m_axis_tb_tvalid && !m_axis_tb_tready;
      tb_held_payload = tb_payload;
      if (m_axis_tb_tvalid && m_axis_tb_tready) begin
        progress++;
        accept_tb_beat();
      end

      // status stream
      if (sts_held && (!m_axis_sts_tvalid || m_axis_sts_tdata !== sts_held_payload))
        error("m_axis_sts changed while tvalid was high and tready low");
      sts_held = m_axis_sts_tvalid && !m_axis_sts_tready;
      sts_held_payload = m_axis_sts_tdata;
      if (m_axis_sts_tvalid && !sts_presented) begin
        if (last_llr_cycle.exists(int'(m_axis_sts_tdata[7:0]))) begin
          longint wait_cycles;
          wait_cycles = cycle - last_llr_cycle[int'(m_axis_sts_tdata[7:0])];
          perf_lines.push_back($sformatf("perf latency_%02h %0d", m_axis_sts_tdata[7:0], wait_cycles));
          if (wait_cycles > latency_max) latency_max = wait_cycles;
          last_llr_cycle.delete(int'(m_axis_sts_tdata[7:0]));
        end
        last_sts_cycle = cycle;
      end
      sts_presented = m_axis_sts_tvalid && !m_axis_sts_tready;
      if (m_axis_sts_tvalid && m_axis_sts_tready) begin
        progress++;
        accept_status();
        irq_set[`KPD_LDPC_IRQ_JOB_DONE] = 1'b1;
        irq_set[`KPD_LDPC_IRQ_DESC_ERROR] = m_axis_sts_tdata[`KPD_LDPC_S_DESC_ERROR];
        irq_set[`KPD_LDPC_IRQ_FRAMING] = m_axis_sts_tdata[`KPD_LDPC_S_MISSING] |
            m_axis_sts_tdata[`KPD_LDPC_S_SHORT] | m_axis_sts_tdata[`KPD_LDPC_S_LONG];
        irq_set[`KPD_LDPC_IRQ_AXI_ERROR] = m_axis_sts_tdata[`KPD_LDPC_S_READ_ERROR] |
            m_axis_sts_tdata[`KPD_LDPC_S_WRITE_ERROR];
        irq_set[`KPD_LDPC_IRQ_CRC_FAIL] = m_axis_sts_tdata[`KPD_LDPC_S_TB_CRC_FAIL];
      end

      // The pin may follow its events by a few cycles, so it is compared once
      // the expected level has held for IRQ_SLACK cycles.
      irq_status_model = (irq_status_model & ~irq_clear) | irq_set;
      irq_level = |(irq_status_model & irq_enable_model);
      if (irq_level != irq_expected) irq_stable = 0;
      else irq_stable++;
      irq_expected = irq_level;
      if (irq_stable >= IRQ_SLACK && irq !== irq_expected) begin
        error($sformatf("irq %b, expected %b from IRQ_STATUS %h and IRQ_ENABLE %h", irq, irq_expected,
                        irq_status_model, irq_enable_model));
        irq_stable = -(1 << 30);
      end

      // read channels: R before AR, so a burst ending now frees its place
      if (m_axi_rready !== 1'b1) error("rready low out of reset");
      if (m_axi_rvalid && m_axi_rready) begin
        progress++;
        read_beat++;
        if (read_beat == int'(read_queue[0].beats)) begin
          void'(read_queue.pop_front());
          read_beat = 0;
        end
      end
      ar_payload = 64'({m_axi_araddr, m_axi_arlen, m_axi_arsize, m_axi_arburst, m_axi_arcache,
                        m_axi_arprot});
      if (ar_held && (!m_axi_arvalid || ar_payload !== ar_held_payload))
        error("AR changed while arvalid was high and arready low");
      ar_held = m_axi_arvalid && !m_axi_arready;
      ar_held_payload = ar_payload;
      if (m_axi_arvalid && m_axi_arready) begin
        progress++;
        accept_read();
      end

      // write channels: W before AW, so a beat in the cycle of its own AW is caught
      w_payload = {m_axi_wdata, m_axi_wstrb, m_axi_wlast};
      if (w_held && (!m_axi_wvalid || w_payload !== w_held_payload))
        error("W changed while wvalid was high and wready low");
      w_held = m_axi_wvalid && !m_axi_wready;
      w_held_payload = w_payload;
      if (m_axi_wvalid && m_axi_wready) begin
        progress++;
        accept_write_data();
      end
      aw_payload = 64'({m_axi_awaddr, m_axi_awlen, m_axi_awsize, m_axi_awburst, m_axi_awcache,
                        m_axi_awprot});
      if (aw_held && (!m_axi_awvalid || aw_payload !== aw_held_payload))
        error("AW changed while awvalid was high and awready low");
      aw_held = m_axi_awvalid && !m_axi_awready;
      aw_held_payload = aw_payload;
      if (m_axi_awvalid && m_axi_awready) begin
        progress++;
        accept_write_address();
      end
      if (m_axi_bvalid && m_axi_bready) begin
        progress++;
        answer_write();
      end

      // watchdog
      if (progress != 0) idle_cycles = 0;
      else idle_cycles++;
      progress = 0;
      if (idle_cycles > watchdog) begin
        error($sformatf("watchdog: no progress for %0d cycles (%0d of %0d status beats, %0d reads and %0d writes outstanding, %0d LLR beats taken)",
                        watchdog, sts_pos - sts_start[segment], sts_start[segment+1] - sts_start[segment],
                        read_queue.size(), aw_queue.size() + b_queue.size(), llr_accepted));
        finish_run();
      end
    end
  end

  // slave and sink outputs, driven at the falling edge

  always @(negedge clk) begin
    longint word_index;
    if (!rst_n) begin
      awready = 1'b0;
      wready = 1'b0;
      arready = 1'b0;
      bvalid = 1'b0;
      rvalid = 1'b0;
      tb_ready = 1'b0;
      sts_ready = 1'b0;
    end else begin
      arready = chance(random_ar, ar_ready_pct);
      awready = chance(random_aw, aw_ready_pct);
      wready = chance(random_w, w_ready_pct);
      tb_ready = chance(random_tb, tb_ready_pct);
      sts_ready = chance(random_sts, sts_ready_pct);

      if (read_queue.size() != 0 && cycle >= longint'(read_queue[0].due)) begin
        word_index = longint'(read_queue[0].addr / WORD_BYTES) + read_beat;
        rvalid = 1'b1;
        m_axi_rlast = read_beat == int'(read_queue[0].beats) - 1;
        m_axi_rresp = read_queue[0].error ? 2'b10 : 2'b00;
        if (read_queue[0].error) m_axi_rdata = {8{32'hA5C3_0000 ^ 32'(word_index)}};
        else if (mem.exists(word_index)) m_axi_rdata = mem[word_index];
        else m_axi_rdata = '0;
      end else begin
        rvalid = 1'b0;
        m_axi_rlast = 1'b0;
        m_axi_rresp = 2'b00;
        m_axi_rdata = '0;
      end

      if (b_queue.size() != 0 && cycle >= longint'(b_queue[0].due)) begin
        bvalid = 1'b1;
        m_axi_bresp = b_queue[0].error ? 2'b10 : 2'b00;
      end else begin
        bvalid = 1'b0;
        m_axi_bresp = 2'b00;
      end
    end
  end

  // APB thread

  task automatic idle(input int cycles);
    int i;
    for (i = 0; i < cycles; i++) begin
      progress++;
      @(negedge clk);
    end
  endtask

  task automatic apb_access(input bit write, input logic [11:0] addr, input logic [31:0] data,
                            output logic [31:0] rdata, output logic err);
    int done;
    done = apb_done;
    s_apb_psel = 1'b1;
    s_apb_penable = 1'b0;
    s_apb_pwrite = write;
    s_apb_paddr = addr;
    s_apb_pwdata = write ? data : '0;
    @(negedge clk);
    s_apb_penable = 1'b1;
    while (apb_done == done) @(negedge clk);
    rdata = apb_rdata_seen;
    err = apb_err_seen;
    s_apb_psel = 1'b0;
    s_apb_penable = 1'b0;
    s_apb_pwrite = 1'b0;
    s_apb_paddr = '0;
    s_apb_pwdata = '0;
  endtask

  task automatic wait_status(input int count, input int epoch);
    while (sts_total < count && reset_epoch == epoch) @(negedge clk);
  endtask

  task automatic apb_thread();
    int i;
    logic [31:0] rdata;
    logic err;
    bit expect_error;
    bit read;
    for (i = 0; i < apb_op.size(); i++) begin
      case (apb_op[i])
        APB_ACCESS: begin
          idle(apb_gap[i]);
          read = (apb_flags[i] & FLAG_READ) != 0;
          expect_error = (apb_flags[i] & FLAG_ERROR) != 0;
          apb_access(!read, apb_addr[i], apb_data[i], rdata, err);
          if (err !== expect_error)
            error($sformatf("APB %s of %h: pslverr %b, expected %b", read ? "read" : "write",
                            apb_addr[i], err, expect_error));
          else if ((apb_flags[i] & FLAG_CHECK_DATA) != 0 && rdata !== apb_data[i])
            error($sformatf("APB read of %h: %h, expected %h", apb_addr[i], rdata, apb_data[i]));
        end
        APB_WAITSTS: wait_status(apb_gap[i], reset_epoch);
        APB_RESET: begin
          idle(apb_gap[i]);
          reset_epoch++;
          rst_n = 1'b0;
          repeat (RESET_CYCLES) @(negedge clk);
          rst_n = 1'b1;
        end
        default: break;
      endcase
    end
  endtask

  // LLR thread. At a reset it drops its record and goes on after its own reset marker.

  task automatic llr_thread();
    int i;
    int passed;
    int taken;
    int n;
    i = 0;
    passed = 0;
    while (i < llr_op.size() && llr_op[i] != LLR_END) begin
      if (llr_op[i] == LLR_RESET) begin
        while (reset_epoch == passed) @(negedge clk);
        passed++;
        while (!rst_n) @(negedge clk);
        i++;
        continue;
      end
      if (llr_op[i] == LLR_WAITSTS) begin
        wait_status(llr_gap[i], passed);
      end else begin
        for (n = 0; n < llr_gap[i] && reset_epoch == passed; n++) begin
          progress++;
          @(negedge clk);
        end
        while (reset_epoch == passed && !chance(random_llr, llr_valid_pct)) begin
          progress++;
          @(negedge clk);
        end
        if (reset_epoch == passed) begin
          taken = llr_accepted;
          llr_valid = 1'b1;
          s_axis_llr_tuser = llr_tag[i];
          s_axis_llr_tlast = llr_last[i];
          s_axis_llr_tdata = llr_data[i];
          do @(negedge clk); while (llr_accepted == taken && reset_epoch == passed);
          llr_valid = 1'b0;
          s_axis_llr_tlast = 1'b0;
        end
      end
      if (reset_epoch != passed) begin
        llr_valid = 1'b0;
        s_axis_llr_tlast = 1'b0;
        while (i < llr_op.size() && llr_op[i] != LLR_RESET && llr_op[i] != LLR_END) i++;
      end else begin
        i++;
      end
    end
  endtask

  // end of the run

  function automatic bit segment_done();
    return sts_pos == sts_start[segment+1] && tb_pos == tb_start[segment+1] &&
           rd_pos == rd_start[segment+1] && wr_pos == wr_start[segment+1] &&
           read_queue.size() == 0 && aw_queue.size() == 0 && b_queue.size() == 0;
  endfunction

  task automatic final_checks();
    int i;
    logic [31:0] rdata;
    logic err;
    logic [31:0] irq_status;
    logic [31:0] irq_enable;
    logic irq_expected;
    bit have_status;
    bit have_enable;
    bit listed[longint];
    longint word_index;

    // registers
    have_status = 1'b0;
    have_enable = 1'b0;
    for (i = 0; i < exp_reg_addr.size(); i++) begin
      apb_access(1'b0, exp_reg_addr[i], '0, rdata, err);
      if (err !== 1'b0 || rdata !== exp_reg_value[i])
        error($sformatf("register %h reads %h (pslverr %b), expected %h", exp_reg_addr[i], rdata, err,
                        exp_reg_value[i]));
      if (exp_reg_addr[i] == IRQ_STATUS) begin
        irq_status = rdata;
        have_status = 1'b1;
      end
      if (exp_reg_addr[i] == IRQ_ENABLE) begin
        irq_enable = rdata;
        have_enable = 1'b1;
      end
    end
    if (!have_enable) begin
      apb_access(1'b0, IRQ_ENABLE, '0, irq_enable, err);
      have_enable = 1'b1;
    end
    if (!have_status) apb_access(1'b0, IRQ_STATUS, '0, irq_status, err);
    @(negedge clk);
    irq_expected = |(irq_status[`KPD_LDPC_IRQ_W-1:0] & irq_enable[`KPD_LDPC_IRQ_W-1:0]);
    if (irq !== irq_expected)
      error($sformatf("irq %b with IRQ_STATUS %h and IRQ_ENABLE %h", irq, irq_status, irq_enable));

    // memory
    for (i = 0; i < exp_memw_word.size(); i++) listed[exp_memw_word[i]] = 1'b1;
    for (i = 0; i < exp_memw_word.size(); i++) begin
      word_index = exp_memw_word[i];
      if (!mem.exists(word_index) || mem[word_index] !== exp_memw_data[i]) begin
        error($sformatf("memory word %h is %h, expected %h", word_index * WORD_BYTES,
                        mem.exists(word_index) ? mem[word_index] : '0, exp_memw_data[i]));
        break;
      end
    end
    foreach (written[w]) begin
      if (!listed.exists(w)) begin
        error($sformatf("memory word %h written, none expected", w * WORD_BYTES));
        break;
      end
    end
  endtask

  initial begin
    string path;
    if (!$value$plusargs("case=%s", path)) begin
      $display("FAIL tb_ldpc_top: no +case=FILE");
      $fatal(1, "no case");
    end
    if (!$value$plusargs("name=%s", name)) name = path;
    trace = $test$plusargs("trace");
    load(path);
    random_ar = stream_seed(1);
    random_aw = stream_seed(2);
    random_w = stream_seed(3);
    random_tb = stream_seed(4);
    random_sts = stream_seed(5);
    random_llr = stream_seed(6);
    random_latency = stream_seed(7);
    start_segment(0);

    repeat (RESET_CYCLES) @(negedge clk);
    rst_n = 1'b1;
    fork
      apb_thread();
      llr_thread();
    join

    // drain: the watchdog ends a run that stops here
    while (!segment_done()) @(negedge clk);
    repeat (DRAIN_CYCLES) @(negedge clk);
    final_checks();

    perf_lines.push_back($sformatf("perf llr_stall_cycles %0d", llr_stall_cycles));
    perf_lines.push_back($sformatf("perf cycles %0d", cycle - reset_release_cycle));
    if (first_llr_offer >= 0 && last_sts_cycle >= 0)
      perf_lines.push_back($sformatf("perf total %0d", last_sts_cycle - first_llr_offer));
    if (latency_max >= 0) perf_lines.push_back($sformatf("perf latency_max %0d", latency_max));
    finish_run();
  end

endmodule
