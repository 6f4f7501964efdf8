// Output unit of kpd_ldpc: CB reads, CRC checks, TB bytes and status beats
//
// Commands are served in order. The issue stage reads each CB from the core
// that holds its sequence number and releases the core, the pack pipeline
// checks CRC24B per CB and the TB CRC over the packed TB bits and cuts the
// first TBS bits into byte beats, and the status stage posts one beat per job
// once rx and harq have reported it. Every token reserves its beat and status
// slot at issue, so backpressure only holds back the issue of new reads.
`include "kpd_ldpc_defs.vh"

module kpd_ldpc_out (
    input  wire                             clk,
    input  wire                             rst_n,
    // commands from job
    input  wire                             outc_valid,
    output wire                             outc_ready,
    input  wire [     `KPD_LDPC_OUTC_W-1:0] outc_data,
    // hard decisions of the two cores
    input  wire [                      1:0] hd_valid,
    input  wire [    2*`KPD_LDPC_SEQ_W-1:0] hd_seq,
    input  wire [   2*`KPD_LDPC_ITER_W-1:0] hd_iters,
    output wire [                      1:0] hd_rd_en,
    output wire [2*`KPD_LDPC_HD_ADDR_W-1:0] hd_rd_addr,
    input  wire [     2*`KPD_LDPC_HD_W-1:0] hd_rd_data,
    output wire [                      1:0] hd_release,
    // completion reports
    input  wire                             rx_done_valid,
    output wire                             rx_done_ready,
    input  wire                             rx_done_short,
    input  wire                             rx_done_long,
    input  wire                             hq_done_valid,
    output wire                             hq_done_ready,
    input  wire                             hq_done_read_error,
    input  wire                             hq_done_write_error,
    // TB bytes
    output wire                             m_axis_tb_tvalid,
    input  wire                             m_axis_tb_tready,
    output wire [ `KPD_LDPC_TB_TDATA_W-1:0] m_axis_tb_tdata,
    output wire [ `KPD_LDPC_TB_TKEEP_W-1:0] m_axis_tb_tkeep,
    output wire [      `KPD_LDPC_TAG_W-1:0] m_axis_tb_tuser,
    output wire                             m_axis_tb_tlast,
    // status beats
    output wire                             m_axis_sts_tvalid,
    input  wire                             m_axis_sts_tready,
    output wire [      `KPD_LDPC_STS_W-1:0] m_axis_sts_tdata
);

  localparam WORD = `KPD_LDPC_HD_W;
  localparam TDATA_W = `KPD_LDPC_TB_TDATA_W;
  localparam TKEEP_W = `KPD_LDPC_TB_TKEEP_W;
  localparam TAG_W = `KPD_LDPC_TAG_W;
  localparam ITER_W = `KPD_LDPC_ITER_W;
  localparam ITERS_W = `KPD_LDPC_ITERS_W;
  localparam TBS_W = `KPD_LDPC_TBS_W;
  localparam C_W = `KPD_LDPC_C_W;
  localparam LEN_W = `KPD_LDPC_WORD_W;
  localparam BEAT_W = TDATA_W + TKEEP_W + TAG_W + 1;

  // Eight beat slots cover the seven cycles from issue to a slot given back,
  // so an unstalled sink sees one beat a cycle.
  localparam BEAT_DEPTH_W = 3;
  localparam ENTRY_DEPTH_W = 2;
  localparam CMD_DEPTH_W = 1;

  // command queue
  wire                        cmd_valid;
  wire                        cmd_ready;
  wire [`KPD_LDPC_OUTC_W-1:0] cmd_data;

  // tokens
  wire                        tok_valid;
  wire [                 1:0] tok_type;
  wire [            WORD-1:0] tok_crc_word;
  wire [            WORD-1:0] tok_gear_word;
  wire [                 7:0] tok_gear_bits;
  wire                        tok_cb_last;
  wire                        tok_cb_check;
  wire                        tok_job_first;
  wire [          ITER_W-1:0] tok_iters;
  wire [                 1:0] tok_kind;
  wire [           TAG_W-1:0] tok_tag;
  wire [           TBS_W-1:0] tok_tbs;
  wire [             C_W-1:0] tok_cbs;
  wire                        tok_crc24a;
  wire [           LEN_W-1:0] tok_stored_len;

  // beats
  wire                        beat_valid;
  wire [         TDATA_W-1:0] beat_data;
  wire [         TKEEP_W-1:0] beat_keep;
  wire                        beat_last;
  wire [           TAG_W-1:0] beat_tag;
  wire                        beat_skip;
  wire                        beat_done;

  // FIFO levels, read only by the bound checker
  /* verilator lint_off UNUSEDSIGNAL */
  wire                        beat_room;
  wire [      BEAT_DEPTH_W:0] beat_level;
  wire [       CMD_DEPTH_W:0] cmd_level;
  /* verilator lint_on UNUSEDSIGNAL */

  // status entries
  wire                        entry_valid;
  wire [                 1:0] entry_kind;
  wire [           TAG_W-1:0] entry_tag;
  wire                        entry_tb_fail;
  wire [             C_W-1:0] entry_cbs;
  wire [             C_W-1:0] entry_cb_fails;
  wire [           LEN_W-1:0] entry_stored_len;
  wire [         ITERS_W-1:0] entry_iters;
  wire                        entry_done;

  // command queue
  kpd_fifo #(
      .WIDTH  (`KPD_LDPC_OUTC_W),
      .DEPTH_W(CMD_DEPTH_W)
  ) u_cmd_fifo (
      .clk    (clk),
      .rst_n  (rst_n),
      .s_valid(outc_valid),
      .s_ready(outc_ready),
      .s_data (outc_data),
      .m_valid(cmd_valid),
      .m_ready(cmd_ready),
      .m_data (cmd_data),
      .level  (cmd_level)
  );

  // reads and tokens
  kpd_ldpc_out_issue #(
      .DATA_SLOTS  (1 << BEAT_DEPTH_W),
      .STATUS_SLOTS(1 << ENTRY_DEPTH_W)
  ) u_issue (
      .clk           (clk),
      .rst_n         (rst_n),
      .cmd_valid     (cmd_valid),
      .cmd_ready     (cmd_ready),
      .cmd_data      (cmd_data),
      .hd_valid      (hd_valid),
      .hd_seq        (hd_seq),
      .hd_iters      (hd_iters),
      .hd_rd_en      (hd_rd_en),
      .hd_rd_addr    (hd_rd_addr),
      .hd_rd_data    (hd_rd_data),
      .hd_release    (hd_release),
      .beat_done     (beat_done),
      .beat_skip     (beat_skip),
      .status_done   (entry_done),
      .tok_valid     (tok_valid),
      .tok_type      (tok_type),
      .tok_crc_word  (tok_crc_word),
      .tok_gear_word (tok_gear_word),
      .tok_gear_bits (tok_gear_bits),
      .tok_cb_last   (tok_cb_last),
      .tok_cb_check  (tok_cb_check),
      .tok_job_first (tok_job_first),
      .tok_iters     (tok_iters),
      .tok_kind      (tok_kind),
      .tok_tag       (tok_tag),
      .tok_tbs       (tok_tbs),
      .tok_cbs       (tok_cbs),
      .tok_crc24a    (tok_crc24a),
      .tok_stored_len(tok_stored_len)
  );

  // CRCs, gearbox, beats and entries
  kpd_ldpc_out_pack u_pack (
      .clk             (clk),
      .rst_n           (rst_n),
      .tok_valid       (tok_valid),
      .tok_type        (tok_type),
      .tok_crc_word    (tok_crc_word),
      .tok_gear_word   (tok_gear_word),
      .tok_gear_bits   (tok_gear_bits),
      .tok_cb_last     (tok_cb_last),
      .tok_cb_check    (tok_cb_check),
      .tok_job_first   (tok_job_first),
      .tok_iters       (tok_iters),
      .tok_kind        (tok_kind),
      .tok_tag         (tok_tag),
      .tok_tbs         (tok_tbs),
      .tok_cbs         (tok_cbs),
      .tok_crc24a      (tok_crc24a),
      .tok_stored_len  (tok_stored_len),
      .beat_valid      (beat_valid),
      .beat_data       (beat_data),
      .beat_keep       (beat_keep),
      .beat_last       (beat_last),
      .beat_tag        (beat_tag),
      .beat_skip       (beat_skip),
      .entry_valid     (entry_valid),
      .entry_kind      (entry_kind),
      .entry_tag       (entry_tag),
      .entry_tb_fail   (entry_tb_fail),
      .entry_cbs       (entry_cbs),
      .entry_cb_fails  (entry_cb_fails),
      .entry_stored_len(entry_stored_len),
      .entry_iters     (entry_iters)
  );

  // beat FIFO, its room is reserved at issue
  kpd_fifo #(
      .WIDTH  (BEAT_W),
      .DEPTH_W(BEAT_DEPTH_W)
  ) u_beat_fifo (
      .clk    (clk),
      .rst_n  (rst_n),
      .s_valid(beat_valid),
      .s_ready(beat_room),
      .s_data ({beat_last, beat_tag, beat_keep, beat_data}),
      .m_valid(m_axis_tb_tvalid),
      .m_ready(m_axis_tb_tready),
      .m_data ({m_axis_tb_tlast, m_axis_tb_tuser, m_axis_tb_tkeep, m_axis_tb_tdata}),
      .level  (beat_level)
  );

  assign beat_done = m_axis_tb_tvalid & m_axis_tb_tready;

  // status beats
  kpd_ldpc_out_status #(
      .ENTRY_DEPTH_W (ENTRY_DEPTH_W),
      .REPORT_DEPTH_W(2)
  ) u_status (
      .clk                (clk),
      .rst_n              (rst_n),
      .entry_valid        (entry_valid),
      .entry_kind         (entry_kind),
      .entry_tag          (entry_tag),
      .entry_tb_fail      (entry_tb_fail),
      .entry_cbs          (entry_cbs),
      .entry_cb_fails     (entry_cb_fails),
      .entry_stored_len   (entry_stored_len),
      .entry_iters        (entry_iters),
      .entry_done         (entry_done),
      .tb_last_done       (beat_done & m_axis_tb_tlast),
      .rx_done_valid      (rx_done_valid),
      .rx_done_ready      (rx_done_ready),
      .rx_done_short      (rx_done_short),
      .rx_done_long       (rx_done_long),
      .hq_done_valid      (hq_done_valid),
      .hq_done_ready      (hq_done_ready),
      .hq_done_read_error (hq_done_read_error),
      .hq_done_write_error(hq_done_write_error),
      .m_axis_sts_tvalid  (m_axis_sts_tvalid),
      .m_axis_sts_tready  (m_axis_sts_tready),
      .m_axis_sts_tdata   (m_axis_sts_tdata)
  );

endmodule
