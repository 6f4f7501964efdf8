// Assertions bound into kpd_ldpc_out: output streams, TB framing, status order, CB reads
`include "kpd_ldpc_defs.vh"

module kpd_ldpc_out_checker (
    input wire                             clk,
    input wire                             rst_n,
    input wire                             outc_valid,
    input wire                             outc_ready,
    input wire [     `KPD_LDPC_OUTC_W-1:0] outc_data,
    input wire [                      1:0] hd_valid,
    input wire [    2*`KPD_LDPC_SEQ_W-1:0] hd_seq,
    input wire [                      1:0] hd_rd_en,
    input wire [2*`KPD_LDPC_HD_ADDR_W-1:0] hd_rd_addr,
    input wire [                      1:0] hd_release,
    input wire                             rx_done_valid,
    input wire                             rx_done_ready,
    input wire                             hq_done_valid,
    input wire                             hq_done_ready,
    input wire                             m_axis_tb_tvalid,
    input wire                             m_axis_tb_tready,
    input wire [ `KPD_LDPC_TB_TDATA_W-1:0] m_axis_tb_tdata,
    input wire [ `KPD_LDPC_TB_TKEEP_W-1:0] m_axis_tb_tkeep,
    input wire [      `KPD_LDPC_TAG_W-1:0] m_axis_tb_tuser,
    input wire                             m_axis_tb_tlast,
    input wire                             m_axis_sts_tvalid,
    input wire                             m_axis_sts_tready,
    input wire [      `KPD_LDPC_STS_W-1:0] m_axis_sts_tdata,
    input wire                             beat_valid,
    input wire                             beat_room,
    input wire                             entry_valid,
    input wire                             entry_room,
    input wire                             tb_crc_end,
    input wire                             tb_crc_valid
);

  localparam int SEQ_W = `KPD_LDPC_SEQ_W;
  localparam int ADDR_W = `KPD_LDPC_HD_ADDR_W;

  typedef struct {
    bit [7:0]  tag;
    bit [1:0]  kind;
    bit [20:0] tbs;
  } job_t;

  typedef struct {
    bit [SEQ_W-1:0] seq;
    int             words;
  } cb_t;

  wire [1:0] cmd_kind = outc_data[`KPD_LDPC_OUTC_KIND];
  wire cmd_take = outc_valid && outc_ready;
  wire cmd_job = cmd_take && (cmd_kind != `KPD_LDPC_OUT_CB || outc_data[`KPD_LDPC_OUTC_FIRST]);
  wire cmd_cb = cmd_take && cmd_kind == `KPD_LDPC_OUT_CB;
  wire tb_take = m_axis_tb_tvalid && m_axis_tb_tready;
  wire sts_take = m_axis_sts_tvalid && m_axis_sts_tready;
  wire sts_decoded = m_axis_sts_tdata[`KPD_LDPC_S_DECODED];
  wire sts_drop = m_axis_sts_tdata[`KPD_LDPC_S_DESC_ERROR];
  wire sts_missing = m_axis_sts_tdata[`KPD_LDPC_S_MISSING];

  // jobs in command order, for the status stream and for the TB stream
  job_t status_jobs[$];
  job_t data_jobs[$];
  cb_t cbs[$];

  // bytes of the TB on the stream so far
  int tb_bytes;
  int keep_count;
  int keep_valid;

  // completion counts
  int lasts_taken;
  int rx_taken;
  int hq_taken;
  int decoded_posted;
  int reports_posted;

  // reads of the CB at the head
  int reads;

  // a clock edge has passed in reset, so the registers are reset
  bit reset_edge_seen = 1'b0;

  bit [1:0] head_kind;
  bit [7:0] head_tag;
  int head_bytes;
  bit data_pending;
  bit [7:0] data_tag;
  bit status_pending;
  bit cb_pending;
  bit [SEQ_W-1:0] cb_seq;
  int cb_words;

  // a release comes the cycle after the last read, when the next CB's first read may already be out
  int read_index;
  bit read_pending;
  bit [SEQ_W-1:0] read_seq;
  int read_words;
  int read_count;

  always_comb begin
    keep_count = $countones(m_axis_tb_tkeep);
    keep_valid = (m_axis_tb_tkeep & (m_axis_tb_tkeep + 1'b1)) == 0;
    status_pending = status_jobs.size() != 0;
    head_kind = status_pending ? status_jobs[0].kind : 2'd0;
    head_tag = status_pending ? status_jobs[0].tag : 8'd0;
    data_pending = data_jobs.size() != 0;
    head_bytes = data_pending ? int'(data_jobs[0].tbs) / 8 : 0;
    data_tag = data_pending ? data_jobs[0].tag : 8'd0;
    cb_pending = cbs.size() != 0;
    cb_seq = cb_pending ? cbs[0].seq : '0;
    cb_words = cb_pending ? cbs[0].words : 0;
    read_index = (|hd_release) ? 1 : 0;
    read_pending = cbs.size() > read_index;
    read_seq = read_pending ? cbs[read_index].seq : '0;
    read_words = read_pending ? cbs[read_index].words : 0;
    read_count = (|hd_release) ? 0 : reads;
  end

  always_ff @(posedge clk) reset_edge_seen <= !rst_n;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      status_jobs.delete();
      data_jobs.delete();
      cbs.delete();
      tb_bytes <= 0;
      lasts_taken <= 0;
      rx_taken <= 0;
      hq_taken <= 0;
      decoded_posted <= 0;
      reports_posted <= 0;
      reads <= 0;
    end else begin
      if (cmd_job) begin
        status_jobs.push_back('{outc_data[`KPD_LDPC_OUTC_TAG], cmd_kind,
                              outc_data[`KPD_LDPC_OUTC_TBS]});
        if (cmd_kind == `KPD_LDPC_OUT_CB)
          data_jobs.push_back('{outc_data[`KPD_LDPC_OUTC_TAG], cmd_kind,
                              outc_data[`KPD_LDPC_OUTC_TBS]});
      end
      if (cmd_cb)
        cbs.push_back('{outc_data[`KPD_LDPC_OUTC_SEQ],
                      (int'(outc_data[`KPD_LDPC_OUTC_KPRIME]) + 127) / 128});
      if (tb_take) begin
        tb_bytes <= m_axis_tb_tlast ? 0 : tb_bytes + keep_count;
        if (m_axis_tb_tlast) begin
          lasts_taken <= lasts_taken + 1;
          if (data_pending) void'(data_jobs.pop_front());
        end
      end
      if (sts_take && status_pending) void'(status_jobs.pop_front());
      if (rx_done_valid && rx_done_ready) rx_taken <= rx_taken + 1;
      if (hq_done_valid && hq_done_ready) hq_taken <= hq_taken + 1;
      if (sts_take && sts_decoded) decoded_posted <= decoded_posted + 1;
      if (sts_take && (sts_decoded || sts_drop)) reports_posted <= reports_posted + 1;
      if (|hd_release && cb_pending) void'(cbs.pop_front());
      reads <= read_count + ((|hd_rd_en) ? 1 : 0);
    end
  end

  // output streams, from the first clock edge in reset on
  a_tb_idle_in_reset :
  assert property (@(posedge clk) !rst_n && reset_edge_seen |-> !m_axis_tb_tvalid)
  else $error("m_axis_tb_tvalid high in reset");

  a_sts_idle_in_reset :
  assert property (@(posedge clk) !rst_n && reset_edge_seen |-> !m_axis_sts_tvalid)
  else $error("m_axis_sts_tvalid high in reset");

  a_cores_idle_in_reset :
  assert property (@(posedge clk) !rst_n && reset_edge_seen |-> hd_rd_en == 2'b00 &&
      hd_release == 2'b00)
  else $error("core read or release in reset");

  a_tb_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_axis_tb_tvalid && !m_axis_tb_tready |=> m_axis_tb_tvalid &&
      $stable(m_axis_tb_tdata) && $stable(m_axis_tb_tkeep) && $stable(m_axis_tb_tuser) &&
      $stable(m_axis_tb_tlast))
  else $error("TB beat changed or withdrawn before it was taken");

  a_sts_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_axis_sts_tvalid && !m_axis_sts_tready |=> m_axis_sts_tvalid &&
      $stable(m_axis_sts_tdata))
  else $error("status beat changed or withdrawn before it was taken");

  // TB framing
  a_tb_has_job :
  assert property (@(posedge clk) disable iff (!rst_n) m_axis_tb_tvalid |-> data_pending)
  else $error("TB beat with no decoded job open");

  a_tb_tag :
  assert property (@(posedge clk) disable iff (!rst_n) m_axis_tb_tvalid |-> m_axis_tb_tuser == data_tag)
  else $error("TB beat tag %02x, job tag %02x", m_axis_tb_tuser, data_tag);

  a_tb_keep_low :
  assert property (@(posedge clk) disable iff (!rst_n) m_axis_tb_tvalid |-> keep_valid && keep_count != 0)
  else $error("TKEEP %04x not a run of low bytes", m_axis_tb_tkeep);

  a_tb_keep_full :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_axis_tb_tvalid && !m_axis_tb_tlast |-> m_axis_tb_tkeep == 16'hFFFF)
  else $error("partial TKEEP before TLAST");

  a_tb_zero_bytes :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_axis_tb_tvalid && m_axis_tb_tlast && m_axis_tb_tkeep != 16'hFFFF |->
      (m_axis_tb_tdata >> (8 * keep_count)) == '0)
  else $error("bytes past TKEEP are not zero");

  a_tb_last_at_end :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_axis_tb_tvalid && m_axis_tb_tlast |-> tb_bytes + keep_count == head_bytes)
  else $error("TLAST after %0d bytes, TBS/8 is %0d", tb_bytes + keep_count, head_bytes);

  a_tb_no_early_end :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_axis_tb_tvalid && !m_axis_tb_tlast |-> tb_bytes + keep_count < head_bytes)
  else $error("TB runs past TBS/8 = %0d bytes without TLAST", head_bytes);

  // one status per job, in command order, after its data and reports
  a_sts_has_job :
  assert property (@(posedge clk) disable iff (!rst_n) m_axis_sts_tvalid |-> status_pending)
  else $error("status beat with no job waiting");

  a_sts_tag :
  assert property (@(posedge clk) disable iff (!rst_n) m_axis_sts_tvalid |->
      m_axis_sts_tdata[`KPD_LDPC_S_TAG] == head_tag)
  else $error("status tag %02x, job tag %02x", m_axis_sts_tdata[`KPD_LDPC_S_TAG], head_tag);

  a_sts_kind :
  assert property (@(posedge clk) disable iff (!rst_n) m_axis_sts_tvalid |->
      sts_decoded == (head_kind == `KPD_LDPC_OUT_CB) &&
      sts_drop == (head_kind == `KPD_LDPC_OUT_DROP) &&
      sts_missing == (head_kind == `KPD_LDPC_OUT_MISSING))
  else $error("status flags do not match the job's command kind %0d", head_kind);

  a_sts_after_data :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_axis_sts_tvalid && sts_decoded |-> lasts_taken > decoded_posted)
  else $error("status of a decoded job before its last data beat");

  a_sts_after_harq :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_axis_sts_tvalid && sts_decoded |-> hq_taken > decoded_posted)
  else $error("status of a decoded job before its harq report");

  a_sts_after_rx :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_axis_sts_tvalid && !sts_missing |-> rx_taken > reports_posted)
  else $error("status before the job's rx report");

  a_sts_no_report_count :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_axis_sts_tvalid && !sts_decoded |-> m_axis_sts_tdata[`KPD_LDPC_S_CBS] == '0 &&
      m_axis_sts_tdata[`KPD_LDPC_S_ITERATIONS] == '0)
  else $error("CBS or ITERATIONS set for a job that was not decoded");

  // hard-decision reads in CB order
  a_one_read :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(hd_rd_en) && $onehot0(hd_release))
  else $error("two cores read or released at once");

  a_read_holder :
  assert property (@(posedge clk) disable iff (!rst_n)
      hd_rd_en[0] |-> read_pending && hd_valid[0] && hd_seq[SEQ_W-1:0] == read_seq)
  else $error("core 0 read while it does not hold the CB in order");

  a_read_holder_1 :
  assert property (@(posedge clk) disable iff (!rst_n)
      hd_rd_en[1] |-> read_pending && hd_valid[1] && hd_seq[2*SEQ_W-1:SEQ_W] == read_seq)
  else $error("core 1 read while it does not hold the CB in order");

  a_read_address :
  assert property (@(posedge clk) disable iff (!rst_n)
      |hd_rd_en |-> (hd_rd_en[0] ? int'(hd_rd_addr[ADDR_W-1:0]) :
      int'(hd_rd_addr[2*ADDR_W-1:ADDR_W])) == read_count && read_count < read_words)
  else $error("read of word %0d out of order or past the CB", read_count);

  a_release_holder :
  assert property (@(posedge clk) disable iff (!rst_n)
      hd_release[0] |-> cb_pending && hd_valid[0] && hd_seq[SEQ_W-1:0] == cb_seq)
  else $error("release of core 0, which does not hold the CB in order");

  a_release_holder_1 :
  assert property (@(posedge clk) disable iff (!rst_n)
      hd_release[1] |-> cb_pending && hd_valid[1] && hd_seq[2*SEQ_W-1:SEQ_W] == cb_seq)
  else $error("release of core 1, which does not hold the CB in order");

  a_release_after_reads :
  assert property (@(posedge clk) disable iff (!rst_n) |hd_release |-> reads == cb_words)
  else $error("release after %0d of %0d reads", reads, cb_words);

  a_release_follows_read :
  assert property (@(posedge clk) disable iff (!rst_n)
      |hd_release |-> $past(hd_rd_en) == hd_release)
  else $error("release not in the cycle after the CB's last read");

  // internal FIFOs, their room is reserved at issue
  a_beat_fifo_room :
  assert property (@(posedge clk) disable iff (!rst_n) beat_valid |-> beat_room)
  else $error("beat pushed into a full beat FIFO");

  a_entry_fifo_room :
  assert property (@(posedge clk) disable iff (!rst_n) entry_valid |-> entry_room)
  else $error("status entry pushed into a full FIFO");

  a_tb_crc_result :
  assert property (@(posedge clk) disable iff (!rst_n) tb_crc_end |-> tb_crc_valid)
  else $error("end token without its TB CRC result");

  // the cases that the stream must meet
  c_tb_stall :
  cover property (@(posedge clk) disable iff (!rst_n) m_axis_tb_tvalid && !m_axis_tb_tready);
  c_sts_stall :
  cover property (@(posedge clk) disable iff (!rst_n) m_axis_sts_tvalid && !m_axis_sts_tready);
  c_core_1_first :
  cover property (@(posedge clk) disable iff (!rst_n) hd_valid == 2'b10 && cb_pending &&
      hd_seq[2*SEQ_W-1:SEQ_W] != cb_seq);
  c_partial_last :
  cover property (@(posedge clk) disable iff (!rst_n) tb_take && m_axis_tb_tlast && m_axis_tb_tkeep != 16'hFFFF);

endmodule

bind kpd_ldpc_out kpd_ldpc_out_checker u_kpd_ldpc_out_checker (
    .clk              (clk),
    .rst_n            (rst_n),
    .outc_valid       (outc_valid),
    .outc_ready       (outc_ready),
    .outc_data        (outc_data),
    .hd_valid         (hd_valid),
    .hd_seq           (hd_seq),
    .hd_rd_en         (hd_rd_en),
    .hd_rd_addr       (hd_rd_addr),
    .hd_release       (hd_release),
    .rx_done_valid    (rx_done_valid),
    .rx_done_ready    (rx_done_ready),
    .hq_done_valid    (hq_done_valid),
    .hq_done_ready    (hq_done_ready),
    .m_axis_tb_tvalid (m_axis_tb_tvalid),
    .m_axis_tb_tready (m_axis_tb_tready),
    .m_axis_tb_tdata  (m_axis_tb_tdata),
    .m_axis_tb_tkeep  (m_axis_tb_tkeep),
    .m_axis_tb_tuser  (m_axis_tb_tuser),
    .m_axis_tb_tlast  (m_axis_tb_tlast),
    .m_axis_sts_tvalid(m_axis_sts_tvalid),
    .m_axis_sts_tready(m_axis_sts_tready),
    .m_axis_sts_tdata (m_axis_sts_tdata),
    .beat_valid       (beat_valid),
    .beat_room        (beat_room),
    .entry_valid      (entry_valid),
    .entry_room       (u_status.entry_room),
    .tb_crc_end       (u_pack.t3_valid_reg && u_pack.t3_type_reg == 2'd1),
    .tb_crc_valid     (u_pack.crc24a_valid && u_pack.crc16_valid)
);
