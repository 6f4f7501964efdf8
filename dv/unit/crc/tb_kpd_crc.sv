// Unit testbench of kpd_crc, driven by vectors from gen_vectors.py
`timescale 1ns / 1ps
`include "kpd_defs.vh"

module tb_kpd_crc;

  localparam MAX_SNAP = 8192;
  localparam MAX_DESC = 512;
  localparam MAX_PATH = 4096;
  localparam MAX_BEAT = 4096;
  localparam DESC_W = 1 + `KPD_SEQ_W + `KPD_CTX_W + `KPD_CELL_W + `KPD_DESC_W;
  localparam PATH_W = 1 + 1 + `KPD_SEQ_W + `KPD_K_W + `KPD_PM_W + `KPD_KMAX;
  localparam TIMEOUT = 400000;

  reg clk = 1'b0;
  reg rst_n = 1'b0;
  reg dp_rst_n = 1'b1;

  always #1.111 clk = ~clk;

  // stimulus and expectations
  reg [42:0] snap_mem[0:MAX_SNAP-1];
  reg [DESC_W-1:0] desc_mem[0:MAX_DESC-1];
  reg [PATH_W-1:0] path_mem[0:MAX_PATH-1];
  reg [63:0] beat_mem[0:MAX_BEAT-1];
  reg [4:0] verdict_mem[0:MAX_DESC-1];
  reg [31:0] count_mem[0:7];

  integer n_snap, n_desc, n_path, n_beat, n_verdict, n_event;
  integer ready_pct, noise_pct, valid_pct, dp_mode, seed, fill_check, budget;
  string dir, test_name;

  // DUT ports
  reg crcq_push = 1'b0;
  reg [`KPD_DESC_W-1:0] crcq_desc = 0;
  reg [`KPD_CELL_W-1:0] crcq_cell = 0;
  reg [`KPD_CTX_W-1:0] crcq_ctx = 0;
  reg [`KPD_SEQ_W-1:0] crcq_seq = 0;
  wire crcq_full;
  reg snap_wr_en = 1'b0;
  reg [`KPD_SNAP_ADDR_W-1:0] snap_wr_addr = 0;
  reg [31:0] snap_wr_data = 0;
  reg s_valid = 1'b0;
  wire s_ready;
  reg [`KPD_KMAX-1:0] s_bits = 0;
  reg [`KPD_PM_W-1:0] s_pm = 0;
  reg s_last = 1'b0;
  reg [`KPD_SEQ_W-1:0] s_seq = 0;
  reg [`KPD_K_W-1:0] s_k = 0;
  wire verdict_valid;
  wire [`KPD_CELL_W-1:0] verdict_cell;
  wire [`KPD_CTX_W-1:0] verdict_ctx;
  wire dci_tvalid;
  wire m_axis_dci_tvalid;
  reg m_axis_dci_tready = 1'b0;
  integer beats_taken = 0;
  wire [63:0] m_axis_dci_tdata;
  wire m_axis_dci_tlast;
  wire result_event;
  wire [4:0] result_level;

  // top-level gating of the result valid
  assign m_axis_dci_tvalid = dci_tvalid & rst_n;

  kpd_crc u_dut (
      .clk              (clk),
      .rst_n            (rst_n),
      .dp_rst_n         (dp_rst_n),
      .crcq_push        (crcq_push),
      .crcq_desc        (crcq_desc),
      .crcq_cell        (crcq_cell),
      .crcq_ctx         (crcq_ctx),
      .crcq_seq         (crcq_seq),
      .crcq_full        (crcq_full),
      .snap_wr_en       (snap_wr_en),
      .snap_wr_addr     (snap_wr_addr),
      .snap_wr_data     (snap_wr_data),
      .s_valid          (s_valid),
      .s_ready          (s_ready),
      .s_bits           (s_bits),
      .s_pm             (s_pm),
      .s_last           (s_last),
      .s_seq            (s_seq),
      .s_k              (s_k),
      .verdict_valid    (verdict_valid),
      .verdict_cell     (verdict_cell),
      .verdict_ctx      (verdict_ctx),
      .m_axis_dci_tvalid(dci_tvalid),
      .m_axis_dci_tready(m_axis_dci_tready),
      .m_axis_dci_tdata (m_axis_dci_tdata),
      .m_axis_dci_tlast (m_axis_dci_tlast),
      .result_event     (result_event),
      .result_level     (result_level)
  );

  // progress
  integer beats_seen = 0;
  integer verdicts_seen = 0;
  integer events_seen = 0;
  integer errors = 0;
  integer phase0_desc = 0;
  integer phase0_path = 0;
  integer phase0_verdict = 0;
  reg phase1_go = 1'b0;
  reg released = 1'b0;
  reg snap_done = 1'b0;
  string first_error = "";

  task automatic fail(input string why);
    if (errors == 0) first_error = why;
    errors = errors + 1;
  endtask

  // result monitor
  always @(posedge clk) begin
    if (rst_n && m_axis_dci_tvalid && m_axis_dci_tready) begin
      if (beats_seen >= n_beat) begin
        fail($sformatf("extra result beat %h", m_axis_dci_tdata));
      end else begin
        if (m_axis_dci_tdata !== beat_mem[beats_seen])
          fail($sformatf(
               "beat %0d is %h, expected %h", beats_seen, m_axis_dci_tdata, beat_mem[beats_seen]));
        if (m_axis_dci_tlast !== (beats_seen % 4 == 3))
          fail($sformatf("tlast wrong on beat %0d", beats_seen));
      end
      beats_seen = beats_seen + 1;
    end
    if (rst_n && dp_rst_n && verdict_valid) begin
      if (verdicts_seen >= n_verdict) begin
        fail("extra verdict");
      end else if ({verdict_cell, verdict_ctx} !== verdict_mem[verdicts_seen]) begin
        fail($sformatf(
             "verdict %0d is %0d/%0d, expected %0d/%0d",
             verdicts_seen,
             verdict_cell,
             verdict_ctx,
             verdict_mem[verdicts_seen][4:3],
             verdict_mem[verdicts_seen][2:0]
             ));
      end
      verdicts_seen = verdicts_seen + 1;
    end
    if (rst_n && dp_rst_n && result_event) events_seen = events_seen + 1;
  end

  // queue fill, stall and decode time
  integer max_level = 0;
  integer stall_cycles = 0;
  integer first_path_cycle = -1;
  integer last_verdict_cycle = 0;
  integer now = 0;

  always @(posedge clk) begin
    now <= now + 1;
    if (rst_n && dp_rst_n) begin
      if (result_level > max_level) max_level = result_level;
      if (s_valid && !s_ready && result_level == 16) stall_cycles = stall_cycles + 1;
      if (s_valid && first_path_cycle < 0) first_path_cycle = now;
      if (verdict_valid) last_verdict_cycle = now;
    end
  end

  // ready with random gaps
  // the datapath reset test stops after two beats of the first result
  always @(posedge clk) begin
    beats_taken <= beats_taken + (m_axis_dci_tvalid && m_axis_dci_tready ? 1 : 0);
    m_axis_dci_tready <= ($urandom_range(
        99
    ) < ready_pct) && !(dp_mode != 0 && !released &&
                        beats_taken + (m_axis_dci_tvalid && m_axis_dci_tready ? 1 : 0) >= 2);
  end

  // descriptor pusher
  integer desc_index = 0;
  always @(posedge clk) begin
    crcq_push <= 1'b0;
    if (rst_n && dp_rst_n && snap_done && desc_index < n_desc) begin
      if ((desc_mem[desc_index][DESC_W-1] == 1'b0 || phase1_go) && !crcq_full && !crcq_push &&
          $urandom_range(
              99
          ) < 70) begin
        crcq_push <= 1'b1;
        {crcq_seq, crcq_ctx, crcq_cell, crcq_desc} <= desc_mem[desc_index][DESC_W-2:0];
        desc_index = desc_index + 1;
      end
    end
  end

  // path driver
  integer path_index = 0;
  always @(posedge clk) begin
    if (!dp_rst_n) begin
      s_valid <= 1'b0;
    end else begin
      if (s_valid && s_ready) begin
        s_valid <= 1'b0;
        path_index = path_index + 1;
      end
      if ((!s_valid || s_ready) && snap_done && path_index < n_path &&
          (path_mem[path_index][PATH_W-1] == 1'b0 || phase1_go) && $urandom_range(
              99
          ) < valid_pct) begin
        s_valid <= 1'b1;
        {s_last, s_seq, s_k, s_pm, s_bits} <= path_mem[path_index][PATH_W-2:0];
      end
    end
  end

  // snapshot writes, then noise to a context no test uses
  integer snap_index = 0;
  always @(posedge clk) begin
    snap_wr_en <= 1'b0;
    if (rst_n) begin
      if (snap_index < n_snap) begin
        snap_wr_en <= 1'b1;
        {snap_wr_addr, snap_wr_data} <= snap_mem[snap_index];
        snap_index = snap_index + 1;
      end else begin
        snap_done <= 1'b1;
        if ($urandom_range(99) < noise_pct) begin
          snap_wr_en   <= 1'b1;
          snap_wr_addr <= {2'd3, 3'd7, 6'($urandom_range(63))};
          snap_wr_data <= $urandom;
        end
      end
    end
  end

  integer cycle;
  integer quiet;

  initial begin
    if (!$value$plusargs("DIR=%s", dir)) dir = ".";
    if (!$value$plusargs("TEST=%s", test_name)) test_name = "crc";
    if (!$value$plusargs("READY=%d", ready_pct)) ready_pct = 100;
    if (!$value$plusargs("VALID=%d", valid_pct)) valid_pct = 100;
    if (!$value$plusargs("NOISE=%d", noise_pct)) noise_pct = 0;
    if (!$value$plusargs("DPRESET=%d", dp_mode)) dp_mode = 0;
    if (!$value$plusargs("FILL=%d", fill_check)) fill_check = 0;
    if (!$value$plusargs("BUDGET=%d", budget)) budget = 0;
    if ($value$plusargs("SEED=%d", seed)) void'($urandom(seed));
    $readmemh({dir, "/counts.hex"}, count_mem);
    n_snap    = count_mem[0];
    n_desc    = count_mem[1];
    n_path    = count_mem[2];
    n_beat    = count_mem[3];
    n_verdict = count_mem[4];
    n_event   = count_mem[5];
    phase0_verdict = count_mem[6];
    if (n_snap > 0) $readmemh({dir, "/snap.hex"}, snap_mem);
    if (n_desc > 0) $readmemh({dir, "/desc.hex"}, desc_mem);
    if (n_path > 0) $readmemh({dir, "/path.hex"}, path_mem);
    if (n_beat > 0) $readmemh({dir, "/beats.hex"}, beat_mem);
    if (n_verdict > 0) $readmemh({dir, "/verdict.hex"}, verdict_mem);

    repeat (5) @(posedge clk);
    rst_n <= 1'b1;

    if (dp_mode != 0) begin
      // two beats of the first result, then the reset once every phase-0 verdict is in
      wait (verdicts_seen == phase0_verdict);
      repeat (20) @(posedge clk);
      if (result_level == 0) fail("no result waiting before the datapath reset");
      dp_rst_n <= 1'b0;
      repeat (3) @(posedge clk);
      dp_rst_n <= 1'b1;
      @(posedge clk);
      if (result_level != 0) fail("result queue not emptied by the datapath reset");
      released = 1'b1;
      wait (beats_seen == 4);
      repeat (50) @(posedge clk);
      if (beats_seen != 4) fail("beats from before the datapath reset followed it");
      phase1_go = 1'b1;
    end

    cycle = 0;
    quiet = 0;
    while (cycle < TIMEOUT && quiet < 200) begin
      @(posedge clk);
      cycle = cycle + 1;
      if (beats_seen >= n_beat && verdicts_seen >= n_verdict && path_index >= n_path)
        quiet = quiet + 1;
    end
    if (cycle >= TIMEOUT)
      fail($sformatf(
           "timeout: %0d of %0d beats, %0d of %0d verdicts, %0d of %0d paths",
           beats_seen,
           n_beat,
           verdicts_seen,
           n_verdict,
           path_index,
           n_path
           ));
    if (n_event >= 0 && events_seen != n_event)
      fail($sformatf("%0d result events, expected %0d", events_seen, n_event));
    if (fill_check != 0 && (max_level != 16 || stall_cycles == 0))
      fail($sformatf(
           "queue never filled: peak level %0d, %0d stalled cycles", max_level, stall_cycles));
    if (budget > 0 && last_verdict_cycle - first_path_cycle > budget * n_desc)
      fail($sformatf(
           "%0d decodes took %0d cycles, budget %0d each",
           n_desc,
           last_verdict_cycle - first_path_cycle,
           budget
           ));
    if (budget > 0)
      $display(
          "decode time: %0d decodes in %0d cycles", n_desc, last_verdict_cycle - first_path_cycle
      );
    if (errors == 0) begin
      $display("PASS %s", test_name);
      $finish;
    end else begin
      $display("FAIL %s: %s (%0d errors)", test_name, first_error, errors);
      $fatal(1);
    end
  end

endmodule
