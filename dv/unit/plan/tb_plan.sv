// Testbench of the planner: configuration RAM model, request driver and log
`timescale 1ns / 1ps
`include "kpd_defs.vh"

module tb_plan;

  reg clk = 1'b0;
  reg rst_n = 1'b0;
  always #1 clk = ~clk;

  reg [31:0] cfg_mem[0:1023];
  reg plan_req_valid;
  wire plan_req_ready;
  reg [3:0] plan_req_cells;
  reg [39:0] plan_req_frame;
  reg [27:0] plan_req_slot;
  reg [7:0] plan_req_bwp;
  wire act_rd_en;
  wire [9:0] act_rd_addr;
  reg [31:0] act_rd_data;
  reg [3:0] act_copy_cells;
  reg [3:0] cfg_cell_primary;
  reg [7:0] cfg_cell_band;
  reg [23:0] cfg_m_max;
  reg [31:0] cfg_c_max;
  reg [4:0] cfg_n_cap;
  reg [15:0] cfg_n_cells;
  wire [3:0] pass1_busy;
  wire [3:0] plan_busy;
  wire win_valid;
  reg win_ready;
  wire [1:0] win_cell;
  wire [2:0] win_ctx;
  wire [6:0] win_slot;
  wire [3:0] win_first;
  wire [3:0] win_last;
  wire commit_valid;
  reg commit_ready;
  wire [1:0] commit_cell;
  wire [2:0] commit_ctx;
  wire [6:0] commit_c;
  wire [6:0] commit_s;
  wire desc_wr_en;
  wire [10:0] desc_wr_addr;
  wire [63:0] desc_wr_data;
  wire snap_wr_en;
  wire [10:0] snap_wr_addr;
  wire [31:0] snap_wr_data;
  reg release_valid;
  reg [4:0] release_id;
  wire [15:0] err_event;

  kpd_plan u_dut (
      .clk              (clk),
      .rst_n            (rst_n),
      .plan_req_valid   (plan_req_valid),
      .plan_req_ready   (plan_req_ready),
      .plan_req_cells   (plan_req_cells),
      .plan_req_frame   (plan_req_frame),
      .plan_req_slot    (plan_req_slot),
      .plan_req_bwp     (plan_req_bwp),
      .act_rd_en        (act_rd_en),
      .act_rd_addr      (act_rd_addr),
      .act_rd_data      (act_rd_data),
      .act_copy_cells   (act_copy_cells),
      .cfg_cell_primary (cfg_cell_primary),
      .cfg_cell_band    (cfg_cell_band),
      .cfg_m_max        (cfg_m_max),
      .cfg_c_max        (cfg_c_max),
      .cfg_n_cap        (cfg_n_cap),
      .cfg_n_cells      (cfg_n_cells),
      .pass1_busy       (pass1_busy),
      .plan_busy        (plan_busy),
      .m_win_valid      (win_valid),
      .m_win_ready      (win_ready),
      .m_win_cell       (win_cell),
      .m_win_ctx        (win_ctx),
      .m_win_slot       (win_slot),
      .m_win_first_sym  (win_first),
      .m_win_last_sym   (win_last),
      .m_commit_valid   (commit_valid),
      .m_commit_ready   (commit_ready),
      .m_commit_cell    (commit_cell),
      .m_commit_ctx     (commit_ctx),
      .m_commit_c_count (commit_c),
      .m_commit_s_count (commit_s),
      .desc_wr_en       (desc_wr_en),
      .desc_wr_addr     (desc_wr_addr),
      .desc_wr_data     (desc_wr_data),
      .snap_wr_en       (snap_wr_en),
      .snap_wr_addr     (snap_wr_addr),
      .snap_wr_data     (snap_wr_data),
      .ctx_release_valid(release_valid),
      .ctx_release_id   (release_id),
      .err_event        (err_event)
  );

  // active bank, data one cycle after the enable
  always @(posedge clk) if (act_rd_en) act_rd_data <= cfg_mem[act_rd_addr];

  string case_dir;
  integer fd_stim;
  integer fd_log;
  integer burst;
  integer release_policy;
  integer ready_pct;
  integer seed;
  integer nreq;
  integer cycle = 0;
  integer quiet = 0;
  integer first_win_cycle = -1;
  integer last_win_cycle = 0;
  integer req_cycle = 0;
  reg [3:0] req_cells_mem[0:15];
  reg [39:0] req_frame_mem[0:15];
  reg [27:0] req_slot_mem[0:15];
  reg [7:0] req_bwp_mem[0:15];
  reg [4:0] release_queue[$];
  integer i;
  integer bit_index;
  integer code;
  integer primary, band, m0, m1, m2, m3, c0, c1, c2, c3, cap, n0, n1, n2, n3;
  integer cells, f0, f1, f2, f3, s0, s1, s2, s3, b0, b1, b2, b3;

  // log of everything the planner produces
  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (rst_n) begin
      if (win_valid && win_ready) begin
        $fdisplay(fd_log, "W %0d %0d %0d %0d %0d", win_cell, win_ctx, win_slot, win_first,
                  win_last);
        if (first_win_cycle < 0) first_win_cycle = cycle;
        last_win_cycle = cycle;
      end
      if (commit_valid && commit_ready) begin
        $fdisplay(fd_log, "C %0d %0d %0d %0d", commit_cell, commit_ctx, commit_c, commit_s);
        if (release_policy != 0) release_queue.push_back({commit_cell, commit_ctx});
      end
      if (desc_wr_en) $fdisplay(fd_log, "D %0d %016x", desc_wr_addr, desc_wr_data);
      if (snap_wr_en) $fdisplay(fd_log, "S %0d %08x", snap_wr_addr, snap_wr_data);
      for (bit_index = 0; bit_index < 16; bit_index = bit_index + 1)
      if (err_event[bit_index]) $fdisplay(fd_log, "E %0d", bit_index);
    end
  end

  // The planner must show a cell busy from the cycle after its request is
  // taken until its last read and commit, so a copy never changes its bank.
  reg [3:0] taken_cells;
  integer busy_errors = 0;

  always @(posedge clk) begin
    taken_cells <= (plan_req_valid && plan_req_ready) ? plan_req_cells : 4'd0;
    if (rst_n) begin
      if ((taken_cells & ~plan_busy) != 4'd0) begin
        if (busy_errors == 0)
          $fdisplay(fd_log, "F plan_busy %b low after the request of %b", plan_busy, taken_cells);
        busy_errors = busy_errors + 1;
      end
      if (act_rd_en && !plan_busy[act_rd_addr[9:8]]) begin
        if (busy_errors == 0)
          $fdisplay(fd_log, "F read of cell %0d while plan_busy %b", act_rd_addr[9:8], plan_busy);
        busy_errors = busy_errors + 1;
      end
      if (commit_valid && !plan_busy[commit_cell]) begin
        if (busy_errors == 0)
          $fdisplay(fd_log, "F commit of cell %0d while plan_busy %b", commit_cell, plan_busy);
        busy_errors = busy_errors + 1;
      end
    end
  end

  // COMMIT copies still running when a request is taken, as the
  // configuration block shows them: a random set of the request's cells that
  // the planner holds no earlier request of, copied one after another in cell
  // order, 256 cycles each. The planner must not read a cell while it copies.
  reg [3:0] copy_next;
  integer copy_cycles = 0;
  integer copy_index;

  always @(posedge clk) begin
    if (!rst_n) begin
      act_copy_cells <= 4'd0;
      copy_cycles = 0;
    end else begin
      if (act_rd_en && act_copy_cells[act_rd_addr[9:8]]) begin
        if (busy_errors == 0)
          $fdisplay(fd_log, "F read of cell %0d during its copy", act_rd_addr[9:8]);
        busy_errors = busy_errors + 1;
      end
      copy_next = act_copy_cells;
      if (copy_next != 4'd0) begin
        copy_cycles = copy_cycles + 1;
        if (copy_cycles == 256) begin
          copy_cycles = 0;
          copy_index = 0;
          while (!copy_next[copy_index]) copy_index = copy_index + 1;
          copy_next[copy_index] = 1'b0;
        end
      end
      if (plan_req_valid && plan_req_ready)
        copy_next = copy_next | (plan_req_cells & ~plan_busy & 4'($urandom));
      act_copy_cells <= copy_next;
    end
  end

  // random backpressure and releases
  always @(posedge clk) begin
    win_ready <= ($urandom % 100) < ready_pct;
    commit_ready <= ($urandom % 100) < ready_pct;
    release_valid <= 1'b0;
    if (release_queue.size() > 0 && (release_policy == 2 || ($urandom % 4) == 0)) begin
      release_valid <= 1'b1;
      release_id <= release_queue.pop_front();
    end
  end

  wire dut_idle = (u_dut.state_reg == 2'd0) && !u_dut.req_valid && !u_dut.p2q_valid &&
      !plan_req_valid && (release_queue.size() == 0) && !commit_valid && !win_valid;

  task automatic wait_idle;
    begin
      quiet = 0;
      while (quiet < 20) begin
        @(posedge clk);
        if (dut_idle) quiet = quiet + 1;
        else quiet = 0;
        if (cycle > 2000000) begin
          $display("TIMEOUT");
          $finish;
        end
      end
    end
  endtask

  // next request once every cell of this one has finished pass 1, so it is
  // taken while they wait for or run pass 2
  task automatic wait_pass1(input integer r);
    begin
      @(posedge clk);
      while ((pass1_busy & req_cells_mem[r]) != 4'd0) begin
        @(posedge clk);
        if (cycle > 2000000) begin
          $display("TIMEOUT");
          $finish;
        end
      end
      repeat (8) @(posedge clk);
    end
  endtask

  task automatic send(input integer r);
    begin
      plan_req_valid <= 1'b1;
      plan_req_cells <= req_cells_mem[r];
      plan_req_frame <= req_frame_mem[r];
      plan_req_slot  <= req_slot_mem[r];
      plan_req_bwp   <= req_bwp_mem[r];
      @(posedge clk);
      while (!plan_req_ready) @(posedge clk);
    end
  endtask

  initial begin
    if (!$value$plusargs("case=%s", case_dir)) begin
      $display("no case");
      $finish;
    end
    $readmemh({case_dir, "/cfg.hex"}, cfg_mem);
    fd_stim = $fopen({case_dir, "/stim.txt"}, "r");
    fd_log = $fopen({case_dir, "/rtl.log"}, "w");
    code = $fscanf(
        fd_stim,
        "%d %d %d %d %d %d %d %d %d %d %d %d %d %d %d %d %d %d %d %d",
        primary,
        band,
        m0,
        m1,
        m2,
        m3,
        c0,
        c1,
        c2,
        c3,
        cap,
        n0,
        n1,
        n2,
        n3,
        burst,
        release_policy,
        ready_pct,
        seed,
        nreq
    );
    for (i = 0; i < nreq; i = i + 1) begin
      code = $fscanf(
          fd_stim,
          "%d %d %d %d %d %d %d %d %d %d %d %d %d",
          cells,
          f0,
          f1,
          f2,
          f3,
          s0,
          s1,
          s2,
          s3,
          b0,
          b1,
          b2,
          b3
      );
      req_cells_mem[i] = cells[3:0];
      req_frame_mem[i] = {f3[9:0], f2[9:0], f1[9:0], f0[9:0]};
      req_slot_mem[i] = {s3[6:0], s2[6:0], s1[6:0], s0[6:0]};
      req_bwp_mem[i] = {b3[1:0], b2[1:0], b1[1:0], b0[1:0]};
    end
    code = $urandom(seed);
    cfg_cell_primary = primary[3:0];
    cfg_cell_band = band[7:0];
    cfg_m_max = {m3[5:0], m2[5:0], m1[5:0], m0[5:0]};
    cfg_c_max = {c3[7:0], c2[7:0], c1[7:0], c0[7:0]};
    cfg_n_cap = cap[4:0];
    cfg_n_cells = {n3[3:0], n2[3:0], n1[3:0], n0[3:0]};
    plan_req_valid = 1'b0;
    plan_req_cells = 4'd0;
    plan_req_frame = 40'd0;
    plan_req_slot = 28'd0;
    plan_req_bwp = 8'd0;
    act_copy_cells = 4'd0;
    release_valid = 1'b0;
    release_id = 5'd0;
    win_ready = 1'b0;
    commit_ready = 1'b0;
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    repeat (2) @(posedge clk);
    req_cycle = cycle;
    for (i = 0; i < nreq; i = i + 1) begin
      send(i);
      if (burst == 0) begin
        plan_req_valid <= 1'b0;
        wait_idle();
      end else if (burst == 2) begin
        plan_req_valid <= 1'b0;
        wait_pass1(i);
      end
    end
    plan_req_valid <= 1'b0;
    wait_idle();
    if (plan_busy != 4'd0) $fdisplay(fd_log, "F plan_busy %b when idle", plan_busy);
    $fdisplay(fd_log, "T %0d", last_win_cycle - req_cycle);
    $fclose(fd_log);
    $finish;
  end

endmodule
