// PDSCH LDPC decoder with HARQ soft combining
//
// Jobs pushed over APB pair with their LLR packets by tag. kpd_ldpc_job
// derives every per-TB and per-CB parameter and sends commands in CB order
// to rx, harq and out. rx combines each CB with its stored soft bits in one
// of two CB buffers, the two cores decode, and out sends the TB's bytes and
// one status beat per job in push order.
`include "kpd_ldpc_defs.vh"

module kpd_ldpc_top (
    input  wire                              clk,
    input  wire                              rst_n,
    // APB4 registers
    input  wire                              s_apb_psel,
    input  wire                              s_apb_penable,
    input  wire                              s_apb_pwrite,
    input  wire [  `KPD_LDPC_APB_ADDR_W-1:0] s_apb_paddr,
    input  wire [                      31:0] s_apb_pwdata,
    input  wire [                       3:0] s_apb_pstrb,
    input  wire [                       2:0] s_apb_pprot,
    output wire                              s_apb_pready,
    output wire [                      31:0] s_apb_prdata,
    output wire                              s_apb_pslverr,
    // LLR packets
    input  wire                              s_axis_llr_tvalid,
    output wire                              s_axis_llr_tready,
    input  wire [ `KPD_LDPC_LLR_TDATA_W-1:0] s_axis_llr_tdata,
    input  wire [       `KPD_LDPC_TAG_W-1:0] s_axis_llr_tuser,
    input  wire                              s_axis_llr_tlast,
    // soft-buffer memory
    output wire                              m_axi_awvalid,
    input  wire                              m_axi_awready,
    output wire [    `KPD_LDPC_AXI_ID_W-1:0] m_axi_awid,
    output wire [  `KPD_LDPC_AXI_ADDR_W-1:0] m_axi_awaddr,
    output wire [                       7:0] m_axi_awlen,
    output wire [                       2:0] m_axi_awsize,
    output wire [                       1:0] m_axi_awburst,
    output wire [     `KPD_LDPC_CACHE_W-1:0] m_axi_awcache,
    output wire [      `KPD_LDPC_PROT_W-1:0] m_axi_awprot,
    output wire                              m_axi_wvalid,
    input  wire                              m_axi_wready,
    output wire [  `KPD_LDPC_AXI_DATA_W-1:0] m_axi_wdata,
    output wire [  `KPD_LDPC_AXI_STRB_W-1:0] m_axi_wstrb,
    output wire                              m_axi_wlast,
    input  wire                              m_axi_bvalid,
    output wire                              m_axi_bready,
    input  wire [    `KPD_LDPC_AXI_ID_W-1:0] m_axi_bid,
    input  wire [                       1:0] m_axi_bresp,
    output wire                              m_axi_arvalid,
    input  wire                              m_axi_arready,
    output wire [    `KPD_LDPC_AXI_ID_W-1:0] m_axi_arid,
    output wire [  `KPD_LDPC_AXI_ADDR_W-1:0] m_axi_araddr,
    output wire [                       7:0] m_axi_arlen,
    output wire [                       2:0] m_axi_arsize,
    output wire [                       1:0] m_axi_arburst,
    output wire [     `KPD_LDPC_CACHE_W-1:0] m_axi_arcache,
    output wire [      `KPD_LDPC_PROT_W-1:0] m_axi_arprot,
    input  wire                              m_axi_rvalid,
    output wire                              m_axi_rready,
    input  wire [    `KPD_LDPC_AXI_ID_W-1:0] m_axi_rid,
    input  wire [  `KPD_LDPC_AXI_DATA_W-1:0] m_axi_rdata,
    input  wire [                       1:0] m_axi_rresp,
    input  wire                              m_axi_rlast,
    // decoded TB bytes
    output wire                              m_axis_tb_tvalid,
    input  wire                              m_axis_tb_tready,
    output wire [  `KPD_LDPC_TB_TDATA_W-1:0] m_axis_tb_tdata,
    output wire [  `KPD_LDPC_TB_TKEEP_W-1:0] m_axis_tb_tkeep,
    output wire [       `KPD_LDPC_TAG_W-1:0] m_axis_tb_tuser,
    output wire                              m_axis_tb_tlast,
    // one status beat per job
    output wire                              m_axis_sts_tvalid,
    input  wire                              m_axis_sts_tready,
    output wire [       `KPD_LDPC_STS_W-1:0] m_axis_sts_tdata,
    output wire                              irq
);

  localparam CORES = 2;

  // job FIFO head and queued tags
  wire                              job_valid;
  wire                              job_ready;
  wire [      `KPD_LDPC_DESC_W-1:0] job_desc;
  wire [       `KPD_LDPC_JOBS-1:0] queue_valid;
  wire [`KPD_LDPC_JOBS*`KPD_LDPC_TAG_W-1:0] queue_tags;

  // packet at the input, not yet bound to a job
  wire                              pkt_valid;
  wire [       `KPD_LDPC_TAG_W-1:0] pkt_tag;

  // commands in CB order
  wire                              rxc_valid;
  wire                              rxc_ready;
  wire [       `KPD_LDPC_RXC_W-1:0] rxc_data;
  wire                              hqc_valid;
  wire                              hqc_ready;
  wire [       `KPD_LDPC_HQC_W-1:0] hqc_data;
  wire                              outc_valid;
  wire                              outc_ready;
  wire [      `KPD_LDPC_OUTC_W-1:0] outc_data;

  // stored and combined soft bits between rx and harq
  wire                              hq_rd_valid;
  wire                              hq_rd_ready;
  wire [  `KPD_LDPC_AXI_DATA_W-1:0] hq_rd_data;
  wire                              hq_wr_valid;
  wire                              hq_wr_ready;
  wire [  `KPD_LDPC_AXI_DATA_W-1:0] hq_wr_data;

  // per-job completion reports to out
  wire                              rx_done_valid;
  wire                              rx_done_ready;
  wire                              rx_done_short;
  wire                              rx_done_long;
  wire                              hq_done_valid;
  wire                              hq_done_ready;
  wire                              hq_done_read_error;
  wire                              hq_done_write_error;

  // CB buffer hand-off, column loads and hard decisions of each core
  wire [                 CORES-1:0] cb_valid;
  wire [                 CORES-1:0] cb_ready;
  wire [       `KPD_LDPC_CBP_W-1:0] cb_params;
  wire [                 CORES-1:0] ld_en;
  wire [CORES*`KPD_LDPC_WORD_W-1:0] ld_word;
  wire [CORES*`KPD_LDPC_LOAD_W-1:0] ld_data;
  wire [                 CORES-1:0] ld_done;
  wire [                 CORES-1:0] hd_valid;
  wire [ CORES*`KPD_LDPC_SEQ_W-1:0] hd_seq;
  wire [CORES*`KPD_LDPC_ITER_W-1:0] hd_iters;
  wire [                 CORES-1:0] hd_rd_en;
  wire [CORES*`KPD_LDPC_HD_ADDR_W-1:0] hd_rd_addr;
  wire [  CORES*`KPD_LDPC_HD_W-1:0] hd_rd_data;
  wire [                 CORES-1:0] hd_release;

  kpd_ldpc_cfg u_cfg (
      .clk              (clk),
      .rst_n            (rst_n),
      .s_apb_psel       (s_apb_psel),
      .s_apb_penable    (s_apb_penable),
      .s_apb_pwrite     (s_apb_pwrite),
      .s_apb_paddr      (s_apb_paddr),
      .s_apb_pwdata     (s_apb_pwdata),
      .s_apb_pstrb      (s_apb_pstrb),
      .s_apb_pprot      (s_apb_pprot),
      .s_apb_pready     (s_apb_pready),
      .s_apb_prdata     (s_apb_prdata),
      .s_apb_pslverr    (s_apb_pslverr),
      .job_valid        (job_valid),
      .job_ready        (job_ready),
      .job_desc         (job_desc),
      .queue_valid      (queue_valid),
      .queue_tags       (queue_tags),
      .sts_valid        (m_axis_sts_tvalid),
      .sts_ready        (m_axis_sts_tready),
      .sts_data         (m_axis_sts_tdata),
      .irq              (irq)
  );

  kpd_ldpc_job u_job (
      .clk        (clk),
      .rst_n      (rst_n),
      .job_valid  (job_valid),
      .job_ready  (job_ready),
      .job_desc   (job_desc),
      .queue_valid(queue_valid),
      .queue_tags (queue_tags),
      .pkt_valid  (pkt_valid),
      .pkt_tag    (pkt_tag),
      .rxc_valid  (rxc_valid),
      .rxc_ready  (rxc_ready),
      .rxc_data   (rxc_data),
      .hqc_valid  (hqc_valid),
      .hqc_ready  (hqc_ready),
      .hqc_data   (hqc_data),
      .outc_valid (outc_valid),
      .outc_ready (outc_ready),
      .outc_data  (outc_data)
  );

  kpd_ldpc_rx u_rx (
      .clk              (clk),
      .rst_n            (rst_n),
      .s_axis_llr_tvalid(s_axis_llr_tvalid),
      .s_axis_llr_tready(s_axis_llr_tready),
      .s_axis_llr_tdata (s_axis_llr_tdata),
      .s_axis_llr_tuser (s_axis_llr_tuser),
      .s_axis_llr_tlast (s_axis_llr_tlast),
      .pkt_valid        (pkt_valid),
      .pkt_tag          (pkt_tag),
      .rxc_valid        (rxc_valid),
      .rxc_ready        (rxc_ready),
      .rxc_data         (rxc_data),
      .hq_rd_valid      (hq_rd_valid),
      .hq_rd_ready      (hq_rd_ready),
      .hq_rd_data       (hq_rd_data),
      .hq_wr_valid      (hq_wr_valid),
      .hq_wr_ready      (hq_wr_ready),
      .hq_wr_data       (hq_wr_data),
      .cb_valid         (cb_valid),
      .cb_ready         (cb_ready),
      .cb_params        (cb_params),
      .ld_en            (ld_en),
      .ld_word          (ld_word),
      .ld_data          (ld_data),
      .ld_done          (ld_done),
      .rx_done_valid    (rx_done_valid),
      .rx_done_ready    (rx_done_ready),
      .rx_done_short    (rx_done_short),
      .rx_done_long     (rx_done_long)
  );

  kpd_ldpc_harq u_harq (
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
      .m_axi_bid          (m_axi_bid),
      .m_axi_bresp        (m_axi_bresp),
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
      .m_axi_rid          (m_axi_rid),
      .m_axi_rdata        (m_axi_rdata),
      .m_axi_rresp        (m_axi_rresp),
      .m_axi_rlast        (m_axi_rlast)
  );

  genvar core;
  generate
    for (core = 0; core < CORES; core = core + 1) begin : g_core
      kpd_ldpc_core u_core (
          .clk       (clk),
          .rst_n     (rst_n),
          .cb_valid  (cb_valid[core]),
          .cb_ready  (cb_ready[core]),
          .cb_params (cb_params),
          .ld_en     (ld_en[core]),
          .ld_word   (ld_word[core*`KPD_LDPC_WORD_W+:`KPD_LDPC_WORD_W]),
          .ld_data   (ld_data[core*`KPD_LDPC_LOAD_W+:`KPD_LDPC_LOAD_W]),
          .ld_done   (ld_done[core]),
          .hd_valid  (hd_valid[core]),
          .hd_seq    (hd_seq[core*`KPD_LDPC_SEQ_W+:`KPD_LDPC_SEQ_W]),
          .hd_iters  (hd_iters[core*`KPD_LDPC_ITER_W+:`KPD_LDPC_ITER_W]),
          .hd_rd_en  (hd_rd_en[core]),
          .hd_rd_addr(hd_rd_addr[core*`KPD_LDPC_HD_ADDR_W+:`KPD_LDPC_HD_ADDR_W]),
          .hd_rd_data(hd_rd_data[core*`KPD_LDPC_HD_W+:`KPD_LDPC_HD_W]),
          .hd_release(hd_release[core])
      );
    end
  endgenerate

  kpd_ldpc_out u_out (
      .clk                (clk),
      .rst_n              (rst_n),
      .outc_valid         (outc_valid),
      .outc_ready         (outc_ready),
      .outc_data          (outc_data),
      .hd_valid           (hd_valid),
      .hd_seq             (hd_seq),
      .hd_iters           (hd_iters),
      .hd_rd_en           (hd_rd_en),
      .hd_rd_addr         (hd_rd_addr),
      .hd_rd_data         (hd_rd_data),
      .hd_release         (hd_release),
      .rx_done_valid      (rx_done_valid),
      .rx_done_ready      (rx_done_ready),
      .rx_done_short      (rx_done_short),
      .rx_done_long       (rx_done_long),
      .hq_done_valid      (hq_done_valid),
      .hq_done_ready      (hq_done_ready),
      .hq_done_read_error (hq_done_read_error),
      .hq_done_write_error(hq_done_write_error),
      .m_axis_tb_tvalid   (m_axis_tb_tvalid),
      .m_axis_tb_tready   (m_axis_tb_tready),
      .m_axis_tb_tdata    (m_axis_tb_tdata),
      .m_axis_tb_tkeep    (m_axis_tb_tkeep),
      .m_axis_tb_tuser    (m_axis_tb_tuser),
      .m_axis_tb_tlast    (m_axis_tb_tlast),
      .m_axis_sts_tvalid  (m_axis_sts_tvalid),
      .m_axis_sts_tready  (m_axis_sts_tready),
      .m_axis_sts_tdata   (m_axis_sts_tdata)
  );

endmodule
