// AXI4 master of kpd_ldpc for the HARQ soft buffers
//
// Each CB command is split between a read side, which reads the stored words
// ahead into a 128-beat buffer and hands them to rx in order, and a write
// side, which writes the combined words back. A job table tracks every live
// job's unanswered write words and outstanding reads. A job's reads wait
// until every earlier job is fully answered, and each job is reported done
// in order once its reads have returned and its writes are answered.
`include "kpd_ldpc_defs.vh"

module kpd_ldpc_harq (
    input  wire                            clk,
    input  wire                            rst_n,
    // CB commands from the job unit
    input  wire                            hqc_valid,
    output wire                            hqc_ready,
    input  wire [     `KPD_LDPC_HQC_W-1:0] hqc_data,
    // stored words to rx
    output wire                            hq_rd_valid,
    input  wire                            hq_rd_ready,
    output wire [`KPD_LDPC_AXI_DATA_W-1:0] hq_rd_data,
    // combined words from rx
    input  wire                            hq_wr_valid,
    output wire                            hq_wr_ready,
    input  wire [`KPD_LDPC_AXI_DATA_W-1:0] hq_wr_data,
    // job completion to out
    output wire                            hq_done_valid,
    input  wire                            hq_done_ready,
    output wire                            hq_done_read_error,
    output wire                            hq_done_write_error,
    // AXI4 master
    output wire                            m_axi_awvalid,
    input  wire                            m_axi_awready,
    output wire [  `KPD_LDPC_AXI_ID_W-1:0] m_axi_awid,
    output wire [`KPD_LDPC_AXI_ADDR_W-1:0] m_axi_awaddr,
    output wire [                     7:0] m_axi_awlen,
    output wire [                     2:0] m_axi_awsize,
    output wire [                     1:0] m_axi_awburst,
    output wire [   `KPD_LDPC_CACHE_W-1:0] m_axi_awcache,
    output wire [    `KPD_LDPC_PROT_W-1:0] m_axi_awprot,
    output wire                            m_axi_wvalid,
    input  wire                            m_axi_wready,
    output wire [`KPD_LDPC_AXI_DATA_W-1:0] m_axi_wdata,
    output wire [`KPD_LDPC_AXI_STRB_W-1:0] m_axi_wstrb,
    output wire                            m_axi_wlast,
    input  wire                            m_axi_bvalid,
    output wire                            m_axi_bready,
    input  wire [  `KPD_LDPC_AXI_ID_W-1:0] m_axi_bid,
    input  wire [                     1:0] m_axi_bresp,
    output wire                            m_axi_arvalid,
    input  wire                            m_axi_arready,
    output wire [  `KPD_LDPC_AXI_ID_W-1:0] m_axi_arid,
    output wire [`KPD_LDPC_AXI_ADDR_W-1:0] m_axi_araddr,
    output wire [                     7:0] m_axi_arlen,
    output wire [                     2:0] m_axi_arsize,
    output wire [                     1:0] m_axi_arburst,
    output wire [   `KPD_LDPC_CACHE_W-1:0] m_axi_arcache,
    output wire [    `KPD_LDPC_PROT_W-1:0] m_axi_arprot,
    input  wire                            m_axi_rvalid,
    output wire                            m_axi_rready,
    input  wire [  `KPD_LDPC_AXI_ID_W-1:0] m_axi_rid,
    input  wire [`KPD_LDPC_AXI_DATA_W-1:0] m_axi_rdata,
    input  wire [                     1:0] m_axi_rresp,
    input  wire                            m_axi_rlast
);

  localparam SLOT_W = 2;
  localparam SEQ_W = SLOT_W + 1;
  localparam WORDS_W = `KPD_LDPC_JOB_WORDS_W;
  localparam BURST_W = 5;
  localparam READS_W = 4;
  localparam CMD_DEPTH_W = 1;

  // AXI constants: one ID, full-width INCR bursts
  localparam [2:0] AXSIZE_32_BYTES = 3'd5;
  localparam [1:0] AXBURST_INCR = 2'd1;

  // command input FIFO
  wire                       cmd_valid;
  wire                       cmd_pop;
  wire [`KPD_LDPC_HQC_W-1:0] cmd;
  wire [      CMD_DEPTH_W:0] unused_cmd_level;
  wire                       cmd_first;
  wire                       cmd_writes;
  wire                       hqc_fifo_ready;

  // dispatch
  reg  [          SEQ_W-1:0] job_seq_reg;
  wire [          SEQ_W-1:0] cmd_seq;
  wire                       read_ready;
  wire                       write_ready;
  wire                       alloc_ready;
  wire [          SEQ_W-1:0] alloc_seq;
  wire                       dispatch;

  // job table events
  wire [          SEQ_W-1:0] retire_seq;
  wire                       read_issue;
  wire [         SLOT_W-1:0] read_issue_slot;
  wire                       read_complete;
  wire [         SLOT_W-1:0] read_complete_slot;
  wire                       read_complete_error;
  wire                       read_final;
  wire [         SLOT_W-1:0] read_final_slot;
  wire                       write_answer;
  wire [         SLOT_W-1:0] write_answer_slot;
  wire [        BURST_W-1:0] write_answer_words;
  wire                       write_answer_error;

  // IDs and last flags are not needed with one ID and counted bursts
  wire                       unused_axi;

  assign unused_axi = ^{m_axi_bid, m_axi_rid, m_axi_rlast};

  // command input FIFO
  kpd_fifo #(
      .WIDTH  (`KPD_LDPC_HQC_W),
      .DEPTH_W(CMD_DEPTH_W)
  ) u_cmd (
      .clk    (clk),
      .rst_n  (rst_n),
      .s_valid(hqc_valid),
      .s_ready(hqc_fifo_ready),
      .s_data (hqc_data),
      .m_valid(cmd_valid),
      .m_ready(cmd_pop),
      .m_data (cmd),
      .level  (unused_cmd_level)
  );

  assign hqc_ready = rst_n & hqc_fifo_ready;

  // dispatch to both sides, a slot taken at the job's first command
  assign cmd_first = cmd[`KPD_LDPC_HQC_FIRST];
  assign cmd_writes = (cmd[`KPD_LDPC_HQC_WR_LEN] != {`KPD_LDPC_WORD_W{1'b0}});
  assign cmd_seq = cmd_first ? alloc_seq : job_seq_reg;
  assign dispatch   = rst_n & cmd_valid & read_ready & (write_ready | ~cmd_writes) &
      (alloc_ready | ~cmd_first);
  assign cmd_pop = dispatch;

  always @(posedge clk) begin
    if (!rst_n) begin
      job_seq_reg <= {SEQ_W{1'b0}};
    end else if (dispatch) begin
      job_seq_reg <= cmd_seq;
    end
  end

  kpd_ldpc_harq_jobs #(
      .SLOT_W (SLOT_W),
      .WORDS_W(WORDS_W),
      .BURST_W(BURST_W),
      .READS_W(READS_W)
  ) u_jobs (
      .clk                (clk),
      .rst_n              (rst_n),
      .alloc_valid        (dispatch & cmd_first),
      .alloc_words        (cmd[`KPD_LDPC_HQC_JOB_WORDS]),
      .alloc_ready        (alloc_ready),
      .alloc_seq          (alloc_seq),
      .read_issue         (read_issue),
      .read_issue_slot    (read_issue_slot),
      .read_complete      (read_complete),
      .read_complete_slot (read_complete_slot),
      .read_complete_error(read_complete_error),
      .read_final         (read_final),
      .read_final_slot    (read_final_slot),
      .write_answer       (write_answer),
      .write_answer_slot  (write_answer_slot),
      .write_answer_words (write_answer_words),
      .write_answer_error (write_answer_error),
      .retire_seq         (retire_seq),
      .done_valid         (hq_done_valid),
      .done_ready         (hq_done_ready),
      .done_read_error    (hq_done_read_error),
      .done_write_error   (hq_done_write_error)
  );

  // Every command enters the read side, even with no words to read, so that
  // the job's last command marks its reads final.
  kpd_ldpc_harq_read #(
      .SLOT_W(SLOT_W)
  ) u_read (
      .clk                (clk),
      .rst_n              (rst_n),
      .cmd_valid          (dispatch),
      .cmd_ready          (read_ready),
      .cmd_addr           (cmd[`KPD_LDPC_HQC_ADDR]),
      .cmd_words          (cmd[`KPD_LDPC_HQC_RD_LEN]),
      .cmd_seq            (cmd_seq),
      .cmd_last           (cmd[`KPD_LDPC_HQC_LAST]),
      .cmd_cache          (cmd[`KPD_LDPC_HQC_CACHE]),
      .cmd_prot           (cmd[`KPD_LDPC_HQC_PROT]),
      .retire_seq         (retire_seq),
      .read_issue         (read_issue),
      .read_issue_slot    (read_issue_slot),
      .read_complete      (read_complete),
      .read_complete_slot (read_complete_slot),
      .read_complete_error(read_complete_error),
      .read_final         (read_final),
      .read_final_slot    (read_final_slot),
      .m_axi_arvalid      (m_axi_arvalid),
      .m_axi_arready      (m_axi_arready),
      .m_axi_araddr       (m_axi_araddr),
      .m_axi_arlen        (m_axi_arlen),
      .m_axi_arcache      (m_axi_arcache),
      .m_axi_arprot       (m_axi_arprot),
      .m_axi_rvalid       (m_axi_rvalid),
      .m_axi_rready       (m_axi_rready),
      .m_axi_rdata        (m_axi_rdata),
      .m_axi_rresp        (m_axi_rresp),
      .hq_rd_valid        (hq_rd_valid),
      .hq_rd_ready        (hq_rd_ready),
      .hq_rd_data         (hq_rd_data)
  );

  kpd_ldpc_harq_write #(
      .SLOT_W(SLOT_W)
  ) u_write (
      .clk               (clk),
      .rst_n             (rst_n),
      .cmd_valid         (dispatch & cmd_writes),
      .cmd_ready         (write_ready),
      .cmd_addr          (cmd[`KPD_LDPC_HQC_ADDR]),
      .cmd_words         (cmd[`KPD_LDPC_HQC_WR_LEN]),
      .cmd_slot          (cmd_seq[SLOT_W-1:0]),
      .cmd_cache         (cmd[`KPD_LDPC_HQC_CACHE]),
      .cmd_prot          (cmd[`KPD_LDPC_HQC_PROT]),
      .hq_wr_valid       (hq_wr_valid),
      .hq_wr_ready       (hq_wr_ready),
      .hq_wr_data        (hq_wr_data),
      .write_answer      (write_answer),
      .write_answer_slot (write_answer_slot),
      .write_answer_words(write_answer_words),
      .write_answer_error(write_answer_error),
      .m_axi_awvalid     (m_axi_awvalid),
      .m_axi_awready     (m_axi_awready),
      .m_axi_awaddr      (m_axi_awaddr),
      .m_axi_awlen       (m_axi_awlen),
      .m_axi_awcache     (m_axi_awcache),
      .m_axi_awprot      (m_axi_awprot),
      .m_axi_wvalid      (m_axi_wvalid),
      .m_axi_wready      (m_axi_wready),
      .m_axi_wdata       (m_axi_wdata),
      .m_axi_wlast       (m_axi_wlast),
      .m_axi_bvalid      (m_axi_bvalid),
      .m_axi_bready      (m_axi_bready),
      .m_axi_bresp       (m_axi_bresp)
  );

  // fixed AXI fields
  assign m_axi_awid    = {`KPD_LDPC_AXI_ID_W{1'b0}};
  assign m_axi_arid    = {`KPD_LDPC_AXI_ID_W{1'b0}};
  assign m_axi_awsize  = AXSIZE_32_BYTES;
  assign m_axi_arsize  = AXSIZE_32_BYTES;
  assign m_axi_awburst = AXBURST_INCR;
  assign m_axi_arburst = AXBURST_INCR;
  assign m_axi_wstrb   = {`KPD_LDPC_AXI_STRB_W{1'b1}};

endmodule
