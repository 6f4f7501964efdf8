// Assertions bound into kpd_ldpc_harq (AXI rules, streams, read after write)
// and kpd_ldpc_harq_read (read buffer)
`include "kpd_ldpc_defs.vh"

module kpd_ldpc_harq_checker (
    input wire                            clk,
    input wire                            rst_n,
    input wire                            hqc_valid,
    input wire                            hqc_ready,
    input wire [     `KPD_LDPC_HQC_W-1:0] hqc_data,
    input wire                            hq_rd_valid,
    input wire                            hq_rd_ready,
    input wire [`KPD_LDPC_AXI_DATA_W-1:0] hq_rd_data,
    input wire                            hq_wr_valid,
    input wire                            hq_wr_ready,
    input wire [`KPD_LDPC_AXI_DATA_W-1:0] hq_wr_data,
    input wire                            hq_done_valid,
    input wire                            hq_done_ready,
    input wire                            hq_done_read_error,
    input wire                            hq_done_write_error,
    input wire                            m_axi_awvalid,
    input wire                            m_axi_awready,
    input wire [  `KPD_LDPC_AXI_ID_W-1:0] m_axi_awid,
    input wire [`KPD_LDPC_AXI_ADDR_W-1:0] m_axi_awaddr,
    input wire [                     7:0] m_axi_awlen,
    input wire [                     2:0] m_axi_awsize,
    input wire [                     1:0] m_axi_awburst,
    input wire [   `KPD_LDPC_CACHE_W-1:0] m_axi_awcache,
    input wire [    `KPD_LDPC_PROT_W-1:0] m_axi_awprot,
    input wire                            m_axi_wvalid,
    input wire                            m_axi_wready,
    input wire [`KPD_LDPC_AXI_DATA_W-1:0] m_axi_wdata,
    input wire [`KPD_LDPC_AXI_STRB_W-1:0] m_axi_wstrb,
    input wire                            m_axi_wlast,
    input wire                            m_axi_bvalid,
    input wire                            m_axi_bready,
    input wire                            m_axi_arvalid,
    input wire                            m_axi_arready,
    input wire [  `KPD_LDPC_AXI_ID_W-1:0] m_axi_arid,
    input wire [`KPD_LDPC_AXI_ADDR_W-1:0] m_axi_araddr,
    input wire [                     7:0] m_axi_arlen,
    input wire [                     2:0] m_axi_arsize,
    input wire [                     1:0] m_axi_arburst,
    input wire [   `KPD_LDPC_CACHE_W-1:0] m_axi_arcache,
    input wire [    `KPD_LDPC_PROT_W-1:0] m_axi_arprot,
    input wire                            m_axi_rvalid,
    input wire                            m_axi_rready,
    input wire                            m_axi_rlast
);

  localparam int READS = `KPD_LDPC_AXI_READS;
  localparam int BURST = `KPD_LDPC_AXI_BURST;

  // job and CB bookkeeping, indexed modulo the ring sizes
  localparam int JOBS = 64;
  localparam int CBS = 64;
  localparam int BURSTS = 32;

  wire hqc_take = hqc_valid && hqc_ready;
  wire ar_take = m_axi_arvalid && m_axi_arready;
  wire aw_take = m_axi_awvalid && m_axi_awready;
  wire w_take = m_axi_wvalid && m_axi_wready;
  wire b_take = m_axi_bvalid && m_axi_bready;
  wire r_last_take = m_axi_rvalid && m_axi_rready && m_axi_rlast;
  wire done_take = hq_done_valid && hq_done_ready;

  wire cmd_first = hqc_data[`KPD_LDPC_HQC_FIRST];
  wire [`KPD_LDPC_WORD_W-1:0] cmd_rd_len = hqc_data[`KPD_LDPC_HQC_RD_LEN];
  wire [`KPD_LDPC_WORD_W-1:0] cmd_wr_len = hqc_data[`KPD_LDPC_HQC_WR_LEN];

  // jobs: expected and answered write words
  int jobs_seen;
  int jobs_done;
  int first_open;
  int expected_words[JOBS];
  int answered_words[JOBS];

  // CBs with reads and with writes, in command order
  int read_cb_job[CBS];
  int read_cb_words[CBS];
  int read_cb_head;
  int read_cb_tail;
  int read_cb_issued;
  int write_cb_job[CBS];
  int write_cb_words[CBS];
  int write_cb_head;
  int write_cb_tail;
  int write_cb_issued;

  // write bursts: lengths for the W beats, jobs for the responses
  int aw_len[BURSTS];
  int aw_job[BURSTS];
  int aw_tail;
  int w_head;
  int b_head;
  int w_beat;
  int reads_out;

  // job of the read burst on AR
  int ar_job;
  bit ar_known;
  bit ar_jobs_clear;

  always_comb begin
    ar_known = (read_cb_head != read_cb_tail);
    ar_job = read_cb_job[read_cb_head%CBS];
    ar_jobs_clear = 1'b1;
    for (int j = first_open; j < ar_job; j++) begin
      if (answered_words[j%JOBS] != expected_words[j%JOBS]) ar_jobs_clear = 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      jobs_seen       <= 0;
      jobs_done       <= 0;
      first_open      <= 0;
      read_cb_head    <= 0;
      read_cb_tail    <= 0;
      read_cb_issued  <= 0;
      write_cb_head   <= 0;
      write_cb_tail   <= 0;
      write_cb_issued <= 0;
      aw_tail         <= 0;
      w_head          <= 0;
      b_head          <= 0;
      w_beat          <= 0;
      reads_out       <= 0;
    end else begin
      automatic int job = cmd_first ? jobs_seen : jobs_seen - 1;
      automatic int cb_words;
      automatic int burst_words;

      // commands
      if (hqc_take) begin
        if (cmd_first) begin
          jobs_seen <= jobs_seen + 1;
          expected_words[job%JOBS] <= int'(hqc_data[`KPD_LDPC_HQC_JOB_WORDS]);
          answered_words[job%JOBS] <= 0;
        end
        if (cmd_rd_len != 0) begin
          read_cb_job[read_cb_tail%CBS]   <= job;
          read_cb_words[read_cb_tail%CBS] <= int'(cmd_rd_len);
          read_cb_tail                    <= read_cb_tail + 1;
        end
        if (cmd_wr_len != 0) begin
          write_cb_job[write_cb_tail%CBS]   <= job;
          write_cb_words[write_cb_tail%CBS] <= int'(cmd_wr_len);
          write_cb_tail                     <= write_cb_tail + 1;
        end
      end

      // read bursts
      if (ar_take) begin
        cb_words = read_cb_words[read_cb_head%CBS];
        burst_words = int'(m_axi_arlen) + 1;
        if (read_cb_issued + burst_words >= cb_words) begin
          read_cb_head   <= read_cb_head + 1;
          read_cb_issued <= 0;
        end else begin
          read_cb_issued <= read_cb_issued + burst_words;
        end
      end
      reads_out <= reads_out + (ar_take ? 1 : 0) - (r_last_take ? 1 : 0);

      // write bursts
      if (aw_take) begin
        cb_words = write_cb_words[write_cb_head%CBS];
        burst_words = int'(m_axi_awlen) + 1;
        aw_len[aw_tail%BURSTS] <= burst_words;
        aw_job[aw_tail%BURSTS] <= write_cb_job[write_cb_head%CBS];
        aw_tail <= aw_tail + 1;
        if (write_cb_issued + burst_words >= cb_words) begin
          write_cb_head   <= write_cb_head + 1;
          write_cb_issued <= 0;
        end else begin
          write_cb_issued <= write_cb_issued + burst_words;
        end
      end
      if (w_take) begin
        if (m_axi_wlast) begin
          w_head <= w_head + 1;
          w_beat <= 0;
        end else begin
          w_beat <= w_beat + 1;
        end
      end
      if (b_take) begin
        answered_words[aw_job[b_head%BURSTS]%JOBS] <=
            answered_words[aw_job[b_head%BURSTS]%JOBS] + aw_len[b_head%BURSTS];
        b_head <= b_head + 1;
      end

      // oldest job with unanswered words
      if (first_open < jobs_seen &&
          answered_words[first_open%JOBS] == expected_words[first_open%JOBS])
        first_open <= first_open + 1;

      if (done_take) jobs_done <= jobs_done + 1;
    end
  end

  // reset
  a_no_valid_in_reset :
  assert property (@(posedge clk)
      !rst_n |-> !m_axi_arvalid && !m_axi_awvalid && !m_axi_wvalid && !hq_rd_valid && !hq_done_valid)
  else $error("valid driven while rst_n is low");

  a_no_ready_in_reset :
  assert property (@(posedge clk)
      !rst_n |-> !hqc_ready && !hq_wr_ready && !m_axi_rready && !m_axi_bready)
  else $error("ready driven while rst_n is low");

  a_rready_out_of_reset :
  assert property (@(posedge clk) rst_n |-> m_axi_rready)
  else $error("rready low out of reset");

  a_bready_out_of_reset :
  assert property (@(posedge clk) rst_n |-> m_axi_bready)
  else $error("bready low out of reset");

  // AXI valid held with a stable payload
  a_ar_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_axi_arvalid && !m_axi_arready |=> m_axi_arvalid && $stable(
      m_axi_araddr
  ) && $stable(
      m_axi_arlen
  ) && $stable(
      m_axi_arcache
  ) && $stable(
      m_axi_arprot
  ))
  else $error("AR changed or withdrawn before it was taken");

  a_aw_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_axi_awvalid && !m_axi_awready |=> m_axi_awvalid && $stable(
      m_axi_awaddr
  ) && $stable(
      m_axi_awlen
  ) && $stable(
      m_axi_awcache
  ) && $stable(
      m_axi_awprot
  ))
  else $error("AW changed or withdrawn before it was taken");

  a_w_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_axi_wvalid && !m_axi_wready |=> m_axi_wvalid && $stable(
      m_axi_wdata
  ) && $stable(
      m_axi_wlast
  ) && $stable(
      m_axi_wstrb
  ))
  else $error("W beat changed or withdrawn before it was taken");

  // burst shape
  a_ar_shape :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_axi_arvalid |-> m_axi_arlen < 8'(BURST) && m_axi_arsize == 3'd5 && m_axi_arburst == 2'd1 &&
      m_axi_arid == '0 && m_axi_araddr[4:0] == 5'd0)
  else $error("AR burst of len %0d size %0d burst %0d", m_axi_arlen, m_axi_arsize, m_axi_arburst);

  a_ar_inside_block :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_axi_arvalid |-> 5'(m_axi_araddr[8:5]) + 5'(m_axi_arlen) < 5'd16)
  else $error("AR burst at %h crosses a 512-byte block", m_axi_araddr);

  a_aw_shape :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_axi_awvalid |-> m_axi_awlen < 8'(BURST) && m_axi_awsize == 3'd5 && m_axi_awburst == 2'd1 &&
      m_axi_awid == '0 && m_axi_awaddr[4:0] == 5'd0)
  else $error("AW burst of len %0d size %0d burst %0d", m_axi_awlen, m_axi_awsize, m_axi_awburst);

  a_aw_inside_block :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_axi_awvalid |-> 5'(m_axi_awaddr[8:5]) + 5'(m_axi_awlen) < 5'd16)
  else $error("AW burst at %h crosses a 512-byte block", m_axi_awaddr);

  a_wstrb_full :
  assert property (@(posedge clk) disable iff (!rst_n) m_axi_wvalid |-> &m_axi_wstrb)
  else $error("wstrb not all ones");

  // W beats follow their AW, WLAST on exactly the last beat
  a_w_after_aw :
  assert property (@(posedge clk) disable iff (!rst_n) m_axi_wvalid |-> aw_tail > w_head)
  else $error("W beat before its AW handshake");

  a_wlast_exact :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_axi_wvalid && aw_tail > w_head |-> m_axi_wlast == (w_beat == aw_len[w_head%BURSTS] - 1))
  else
    $error("wlast %0d on beat %0d of a %0d-beat burst", m_axi_wlast, w_beat, aw_len[w_head%BURSTS]);

  // read bursts outstanding, counting one still on AR
  a_reads_outstanding :
  assert property (@(posedge clk) disable iff (!rst_n) reads_out + (m_axi_arvalid ? 1 : 0) <= READS)
  else $error("%0d read bursts outstanding", reads_out + (m_axi_arvalid ? 1 : 0));

  // every AR belongs to a CB with reads left
  a_ar_expected :
  assert property (@(posedge clk) disable iff (!rst_n) m_axi_arvalid |-> ar_known)
  else $error("AR with no CB reads left");

  a_aw_expected :
  assert property (@(posedge clk) disable iff (!rst_n) m_axi_awvalid |-> write_cb_head != write_cb_tail)
  else $error("AW with no CB writes left");

  // read after write: no AR of a job while an earlier job has unanswered words
  a_read_after_write :
  assert property (@(posedge clk) disable iff (!rst_n) m_axi_arvalid && ar_known |-> ar_jobs_clear)
  else $error("AR of job %0d while an earlier job has unanswered writes", ar_job);

  a_answers_bounded :
  assert property (@(posedge clk) disable iff (!rst_n)
      b_take |-> answered_words[aw_job[b_head%BURSTS]%JOBS] + aw_len[b_head%BURSTS] <=
      expected_words[aw_job[b_head%BURSTS]%JOBS])
  else $error("write response past the job's expected words");

  // completion in job order, after every write of the job is answered
  a_done_after_writes :
  assert property (@(posedge clk) disable iff (!rst_n)
      hq_done_valid |-> jobs_done < jobs_seen &&
      answered_words[jobs_done%JOBS] == expected_words[jobs_done%JOBS])
  else $error("job %0d reported done with writes unanswered", jobs_done);

  // command and data streams
  a_hqc_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      hqc_valid && !hqc_ready |=> hqc_valid && $stable(
      hqc_data
  ))
  else $error("command changed or withdrawn before it was taken");

  a_hqc_aligned :
  assert property (@(posedge clk) disable iff (!rst_n) hqc_valid |-> hqc_data[8:0] == 9'd0)
  else $error("CB address not a multiple of 512");

  a_hq_wr_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      hq_wr_valid && !hq_wr_ready |=> hq_wr_valid && $stable(
      hq_wr_data
  ))
  else $error("combined word changed or withdrawn before it was taken");

  a_hq_rd_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      hq_rd_valid && !hq_rd_ready |=> hq_rd_valid && $stable(
      hq_rd_data
  ))
  else $error("stored word changed or withdrawn before it was taken");

  a_hq_done_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      hq_done_valid && !hq_done_ready |=> hq_done_valid && $stable(
      hq_done_read_error
  ) && $stable(
      hq_done_write_error
  ))
  else $error("completion report changed or withdrawn before it was taken");

  // the memory side keeps its own valids
  a_r_taken :
  assert property (@(posedge clk) disable iff (!rst_n) m_axi_rvalid |-> m_axi_rready)
  else $error("R beat refused");

  a_b_taken :
  assert property (@(posedge clk) disable iff (!rst_n) m_axi_bvalid |-> m_axi_bready)
  else $error("B response refused");

  c_ar_waits_for_writes :
  cover property (@(posedge clk) disable iff (!rst_n)
      ar_known && !ar_jobs_clear && read_cb_head != read_cb_tail);
  c_eight_reads :
  cover property (@(posedge clk) disable iff (!rst_n) reads_out == READS);
  c_done_error :
  cover property (@(posedge clk) disable iff (!rst_n)
      done_take && hq_done_read_error && hq_done_write_error);

endmodule

// read buffer of kpd_ldpc_harq_read
module kpd_ldpc_harq_read_checker (
    input wire       clk,
    input wire       rst_n,
    input wire       issue,
    input wire [4:0] burst_words,
    input wire [7:0] free,
    input wire [3:0] outstanding,
    input wire [4:0] records,
    input wire       r_valid,
    input wire       deliver,
    input wire       inflight,
    input wire [2:0] out_level,
    input wire       hq_rd_valid,
    input wire       hq_rd_ready
);

  localparam int BUFFER_BEATS = `KPD_LDPC_AXI_READ_BEATS;
  localparam int OUT_DEPTH = 4;

  // beats written into the buffer and not yet read out of it
  int buffer_beats;
  int reserve;

  assign reserve = BUFFER_BEATS - int'(free);

  always_ff @(posedge clk) begin
    if (!rst_n) buffer_beats <= 0;
    else buffer_beats <= buffer_beats + (r_valid ? 1 : 0) - (deliver ? 1 : 0);
  end

  a_reserve_bounded :
  assert property (@(posedge clk) disable iff (!rst_n) reserve >= 0 && reserve <= BUFFER_BEATS)
  else $error("%0d beats reserved in a %0d-beat buffer", reserve, BUFFER_BEATS);

  a_issue_has_room :
  assert property (@(posedge clk) disable iff (!rst_n)
      issue |-> reserve + int'(burst_words) <= BUFFER_BEATS)
  else $error("burst issued without room in the read buffer");

  a_buffer_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n)
      buffer_beats + (r_valid ? 1 : 0) <= BUFFER_BEATS)
  else $error("read buffer overflow");

  a_buffer_covered :
  assert property (@(posedge clk) disable iff (!rst_n) buffer_beats <= reserve)
  else $error("buffer holds %0d beats with %0d reserved", buffer_beats, reserve);

  a_deliver_not_empty :
  assert property (@(posedge clk) disable iff (!rst_n) deliver |-> buffer_beats > 0)
  else $error("read from an empty buffer");

  a_outstanding_bounded :
  assert property (@(posedge clk) disable iff (!rst_n) int'(outstanding) <= 8)
  else $error("%0d bursts outstanding", outstanding);

  a_records_bounded :
  assert property (@(posedge clk) disable iff (!rst_n) int'(records) <= 16)
  else $error("%0d burst records", records);

  a_out_room :
  assert property (@(posedge clk) disable iff (!rst_n)
      int'(out_level) + (inflight ? 1 : 0) <= OUT_DEPTH)
  else $error("output queue overflow");

  a_out_pop :
  assert property (@(posedge clk) disable iff (!rst_n)
      hq_rd_valid && hq_rd_ready |-> out_level != 0)
  else $error("word taken from an empty output queue");

endmodule

bind kpd_ldpc_harq kpd_ldpc_harq_checker u_kpd_ldpc_harq_checker (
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
    .m_axi_awvalid      (m_axi_awvalid),
    .m_axi_awready      (m_axi_awready),
    .m_axi_awid         (m_axi_awid),
    .m_axi_awaddr       (m_axi_awaddr),
    .m_axi_awlen        (m_axi_awlen),
    .m_axi_awsize       (m_axi_awsize),
    .m_axi_awburst      (m_axi_awburst),
    .m_axi_awcache      (m_axi_awcache),
    .m_axi_awprot       (m_axi_awprot),
    .m_axi_wvalid       (m_axi_wvalid),
    .m_axi_wready       (m_axi_wready),
    .m_axi_wdata        (m_axi_wdata),
    .m_axi_wstrb        (m_axi_wstrb),
    .m_axi_wlast        (m_axi_wlast),
    .m_axi_bvalid       (m_axi_bvalid),
    .m_axi_bready       (m_axi_bready),
    .m_axi_arvalid      (m_axi_arvalid),
    .m_axi_arready      (m_axi_arready),
    .m_axi_arid         (m_axi_arid),
    .m_axi_araddr       (m_axi_araddr),
    .m_axi_arlen        (m_axi_arlen),
    .m_axi_arsize       (m_axi_arsize),
    .m_axi_arburst      (m_axi_arburst),
    .m_axi_arcache      (m_axi_arcache),
    .m_axi_arprot       (m_axi_arprot),
    .m_axi_rvalid       (m_axi_rvalid),
    .m_axi_rready       (m_axi_rready),
    .m_axi_rlast        (m_axi_rlast)
);

bind kpd_ldpc_harq_read kpd_ldpc_harq_read_checker u_kpd_ldpc_harq_read_checker (
    .clk        (clk),
    .rst_n      (rst_n),
    .issue      (issue),
    .burst_words(cursor_burst_reg),
    .free       (free_reg),
    .outstanding(outstanding_reg),
    .records    (records_reg),
    .r_valid    (r_valid_reg),
    .deliver    (deliver),
    .inflight   (inflight_reg),
    .out_level  (out_level),
    .hq_rd_valid(hq_rd_valid),
    .hq_rd_ready(hq_rd_ready)
);
