// Harq harness: AXI burst rules, outstanding limits, read buffer and read after write
`include "kpd_ldpc_defs.vh"

module kpd_ldpc_harq_props (
    input wire       clk,
    input wire       rst_n,
    // command picks, taken when a new job is offered
    input wire       cmd_offer,
    input wire       cmd_two_pick,
    input wire [4:0] cmd_read_pick,
    input wire [4:0] cmd_write_pick,
    input wire [3:0] cmd_base_pick,
    // rx side
    input wire       hq_rd_ready,
    input wire       hq_wr_valid,
    input wire       hq_done_ready,
    // memory
    input wire       m_axi_awready,
    input wire       m_axi_wready,
    input wire       m_axi_bvalid,
    input wire [1:0] m_axi_bresp,
    input wire       m_axi_arready,
    input wire       m_axi_rvalid,
    input wire [1:0] m_axi_rresp,
    input wire       m_axi_rlast,
    input wire       track_pick
);

  localparam ADDR_W = `KPD_LDPC_AXI_ADDR_W;
  localparam WORD_W = `KPD_LDPC_WORD_W;
  localparam WORDS_W = `KPD_LDPC_JOB_WORDS_W;
  localparam READS = `KPD_LDPC_AXI_READS;
  localparam WRITES = 8;
  localparam BUFFER_BEATS = `KPD_LDPC_AXI_READ_BEATS;
  localparam COUNT_W = 8;
  localparam QUEUE_W = 5;

  // Command source. A job is one or two CB commands with the same read and
  // write lengths (0 to 31 words), the second CB one 512-byte block (two for
  // a length above 16) after the first, and the job's expected words in
  // every command. An offer is held until harq takes it.
  reg                      offer_valid;
  reg                      offer_first;
  reg                      offer_last;
  reg  [       ADDR_W-1:0] offer_addr;
  reg  [       WORD_W-1:0] offer_read;
  reg  [       WORD_W-1:0] offer_write;
  reg  [      WORDS_W-1:0] offer_words;
  reg  [       ADDR_W-1:0] offer_stride;
  wire                     hqc_ready;
  wire                     take = offer_valid & hqc_ready;
  wire [              4:0] new_longest = (cmd_read_pick > cmd_write_pick) ? cmd_read_pick : cmd_write_pick;
  wire [       ADDR_W-1:0] new_stride = (new_longest > 5'd16) ? 40'd1024 : 40'd512;

  always @(posedge clk) begin
    if (!rst_n) begin
      offer_valid <= 1'b0;
    end else if (!offer_valid || take) begin
      if (take && !offer_last) begin
        offer_valid <= 1'b1;
        offer_first <= 1'b0;
        offer_last  <= 1'b1;
        offer_addr  <= offer_addr + offer_stride;
      end else begin
        offer_valid  <= cmd_offer;
        offer_first  <= 1'b1;
        offer_last   <= ~cmd_two_pick;
        offer_addr   <= {27'd0, cmd_base_pick, 9'd0};
        offer_read   <= {5'd0, cmd_read_pick};
        offer_write  <= {5'd0, cmd_write_pick};
        offer_words  <= cmd_two_pick ? {13'd0, cmd_write_pick, 1'b0} : {14'd0, cmd_write_pick};
        offer_stride <= new_stride;
      end
    end
  end

  reg [`KPD_LDPC_HQC_W-1:0] hqc_data;
  always @* begin
    hqc_data                          = {`KPD_LDPC_HQC_W{1'b0}};
    hqc_data[`KPD_LDPC_HQC_ADDR]      = offer_addr;
    hqc_data[`KPD_LDPC_HQC_RD_LEN]    = offer_read;
    hqc_data[`KPD_LDPC_HQC_WR_LEN]    = offer_write;
    hqc_data[`KPD_LDPC_HQC_FIRST]     = offer_first;
    hqc_data[`KPD_LDPC_HQC_LAST]      = offer_last;
    hqc_data[`KPD_LDPC_HQC_JOB_WORDS] = offer_words;
  end

  // combined words from rx, never more than the commands taken ask for
  reg  [COUNT_W-1:0] wr_words_owed;
  wire               hq_wr_ready;
  wire               wr_push = hq_wr_valid & (wr_words_owed != '0) & hq_wr_ready;

  wire                             hq_rd_valid;
  wire [`KPD_LDPC_AXI_DATA_W-1:0]  hq_rd_data;
  wire                             hq_done_valid;
  wire                             hq_done_read_error;
  wire                             hq_done_write_error;
  wire                             m_axi_awvalid;
  wire [  `KPD_LDPC_AXI_ID_W-1:0]  m_axi_awid;
  wire [             ADDR_W-1:0]   m_axi_awaddr;
  wire [                     7:0]  m_axi_awlen;
  wire [                     2:0]  m_axi_awsize;
  wire [                     1:0]  m_axi_awburst;
  wire [   `KPD_LDPC_CACHE_W-1:0]  m_axi_awcache;
  wire [    `KPD_LDPC_PROT_W-1:0]  m_axi_awprot;
  wire                             m_axi_wvalid;
  wire [`KPD_LDPC_AXI_DATA_W-1:0]  m_axi_wdata;
  wire [`KPD_LDPC_AXI_STRB_W-1:0]  m_axi_wstrb;
  wire                             m_axi_wlast;
  wire                             m_axi_bready;
  wire                             m_axi_arvalid;
  wire [  `KPD_LDPC_AXI_ID_W-1:0]  m_axi_arid;
  wire [             ADDR_W-1:0]   m_axi_araddr;
  wire [                     7:0]  m_axi_arlen;
  wire [                     2:0]  m_axi_arsize;
  wire [                     1:0]  m_axi_arburst;
  wire [   `KPD_LDPC_CACHE_W-1:0]  m_axi_arcache;
  wire [    `KPD_LDPC_PROT_W-1:0]  m_axi_arprot;
  wire                             m_axi_rready;

  // the memory answers only bursts it has taken
  reg  [QUEUE_W-1:0] ar_wr;
  reg  [QUEUE_W-1:0] r_rd;
  wire               r_beat = m_axi_rvalid & (ar_wr != r_rd);
  reg  [QUEUE_W-1:0] aw_wr;
  reg  [QUEUE_W-1:0] w_rd;
  reg  [QUEUE_W-1:0] b_rd;
  wire               b_answer = m_axi_bvalid & (w_rd != b_rd);

  kpd_ldpc_harq u_harq (
      .clk                (clk),
      .rst_n              (rst_n),
      .hqc_valid          (offer_valid),
      .hqc_ready          (hqc_ready),
      .hqc_data           (hqc_data),
      .hq_rd_valid        (hq_rd_valid),
      .hq_rd_ready        (hq_rd_ready),
      .hq_rd_data         (hq_rd_data),
      .hq_wr_valid        (hq_wr_valid & (wr_words_owed != '0)),
      .hq_wr_ready        (hq_wr_ready),
      .hq_wr_data         ({`KPD_LDPC_AXI_DATA_W{1'b0}}),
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
      .m_axi_bvalid       (b_answer),
      .m_axi_bready       (m_axi_bready),
      .m_axi_bid          (1'b0),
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
      .m_axi_rvalid       (r_beat),
      .m_axi_rready       (m_axi_rready),
      .m_axi_rid          (1'b0),
      .m_axi_rdata        ({`KPD_LDPC_AXI_DATA_W{1'b0}}),
      .m_axi_rresp        (m_axi_rresp),
      .m_axi_rlast        (m_axi_rlast)
  );

  // handshakes
  wire ar_take = m_axi_arvalid & m_axi_arready;
  wire aw_take = m_axi_awvalid & m_axi_awready;
  wire w_take = m_axi_wvalid & m_axi_wready;

  // burst lengths in AXI order: AR to R, AW to W and to B
  reg  [3:0] ar_len_q[0:(1<<QUEUE_W)-1];
  reg  [3:0] aw_len_q[0:(1<<QUEUE_W)-1];
  reg  [3:0] r_count;
  reg  [3:0] w_count;
  wire [3:0] r_len = ar_len_q[r_rd];
  wire       w_queued = aw_wr != w_rd;
  wire       w_open = w_queued | aw_take;
  wire [3:0] w_len = w_queued ? aw_len_q[w_rd] : m_axi_awlen[3:0];
  wire       r_done = r_beat & (r_count == r_len);
  wire       w_done = w_take & m_axi_wlast;
  wire [4:0] b_words = {1'b0, aw_len_q[b_rd]} + 5'd1;

  always @(posedge clk) begin
    if (ar_take) ar_len_q[ar_wr] <= m_axi_arlen[3:0];
    if (aw_take) aw_len_q[aw_wr] <= m_axi_awlen[3:0];
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      ar_wr   <= '0;
      r_rd    <= '0;
      aw_wr   <= '0;
      w_rd    <= '0;
      b_rd    <= '0;
      r_count <= 4'd0;
      w_count <= 4'd0;
    end else begin
      if (ar_take) ar_wr <= ar_wr + 1'b1;
      if (aw_take) aw_wr <= aw_wr + 1'b1;
      if (r_beat) begin
        r_count <= r_done ? 4'd0 : r_count + 4'd1;
        if (r_done) r_rd <= r_rd + 1'b1;
      end
      if (w_take) begin
        w_count <= m_axi_wlast ? 4'd0 : w_count + 4'd1;
        if (m_axi_wlast) w_rd <= w_rd + 1'b1;
      end
      if (b_answer) b_rd <= b_rd + 1'b1;
    end
  end

  wire [QUEUE_W-1:0] reads_out = ar_wr - r_rd;
  wire [QUEUE_W-1:0] writes_out = aw_wr - b_rd;

  // read bursts of the commands taken that are not issued yet, and expected
  // write words of the jobs taken that are not answered yet
  wire [5:0] cmd_bursts = ({1'b0, offer_read[4:0]} + 6'd15) >> 4;
  reg  [COUNT_W-1:0] bursts_unissued;
  reg  [COUNT_W-1:0] words_unanswered;
  always @(posedge clk) begin
    if (!rst_n) begin
      bursts_unissued  <= '0;
      words_unanswered <= '0;
      wr_words_owed    <= '0;
    end else begin
      bursts_unissued  <= bursts_unissued + (take ? {2'd0, cmd_bursts} : 8'd0) - ar_take;
      words_unanswered <= words_unanswered + ((take && offer_first) ? offer_words[7:0] : 8'd0) -
          (b_answer ? {3'd0, b_words} : 8'd0);
      wr_words_owed    <= wr_words_owed + (take ? offer_write[7:0] : 8'd0) - wr_push;
    end
  end

  // Tracked job: the read bursts and expected words of the jobs before it.
  // Any job can be the tracked one.
  reg               tracking;
  reg [COUNT_W-1:0] reads_before;
  reg [COUNT_W-1:0] words_before;
  wire track_start = take & offer_first & track_pick & ~tracking;
  wire track_reads = tracking & (reads_before == '0);

  always @(posedge clk) begin
    if (!rst_n) begin
      tracking     <= 1'b0;
      reads_before <= '0;
      words_before <= '0;
    end else if (track_start) begin
      tracking     <= 1'b1;
      reads_before <= bursts_unissued - ar_take;
      words_before <= words_unanswered - (b_answer ? {3'd0, b_words} : 8'd0);
    end else if (tracking) begin
      if (ar_take && reads_before != '0) reads_before <= reads_before - 1'b1;
      if (b_answer) words_before <= (words_before > {3'd0, b_words}) ?
          words_before - {3'd0, b_words} : '0;
    end
  end

  // beats in the read buffer: written from the R register, read by delivery
  reg [COUNT_W:0] buffer_level;
  wire buffer_write = u_harq.u_read.r_valid_reg;
  wire buffer_read = u_harq.u_read.deliver;
  always @(posedge clk) begin
    if (!rst_n) buffer_level <= '0;
    else buffer_level <= buffer_level + buffer_write - buffer_read;
  end

  reg started = 1'b0;
  always @(posedge clk) started <= 1'b1;

  // rules
  wire ar_burst = !m_axi_arvalid || (m_axi_arlen <= 8'd15 && m_axi_arsize == 3'd5 &&
      m_axi_arburst == 2'd1 && {1'b0, m_axi_araddr[11:0]} + {m_axi_arlen[3:0] + 5'd1, 5'd0} <= 13'd4096);
  wire aw_burst = !m_axi_awvalid || (m_axi_awlen <= 8'd15 && m_axi_awsize == 3'd5 &&
      m_axi_awburst == 2'd1 && {1'b0, m_axi_awaddr[11:0]} + {m_axi_awlen[3:0] + 5'd1, 5'd0} <= 13'd4096);
  wire w_beat = !m_axi_wvalid || (w_open && m_axi_wlast == (w_count == w_len));
  wire reads_bound = reads_out <= READS;
  wire writes_bound = writes_out <= WRITES;
  wire buffer_bound = buffer_level <= BUFFER_BEATS;
  wire rready = m_axi_rready;
  wire read_after_write = !(m_axi_arvalid && track_reads) || words_before == '0;

`ifdef FORMAL
  assume property (@(posedge clk) started || !rst_n);

  a_ar_burst : assert property (@(posedge clk) !rst_n || ar_burst);
  a_aw_burst : assert property (@(posedge clk) !rst_n || aw_burst);
  a_w_last : assert property (@(posedge clk) !rst_n || w_beat);
  a_reads_bound : assert property (@(posedge clk) !rst_n || reads_bound);
  a_writes_bound : assert property (@(posedge clk) !rst_n || writes_bound);
  a_buffer_bound : assert property (@(posedge clk) !rst_n || buffer_bound);
  a_rready : assert property (@(posedge clk) !rst_n || rready);
  a_read_after_write : assert property (@(posedge clk) !rst_n || read_after_write);
`else
  a_ar_burst : assert property (@(posedge clk) disable iff (!rst_n) m_axi_arvalid |-> ar_burst);
  a_aw_burst : assert property (@(posedge clk) disable iff (!rst_n) m_axi_awvalid |-> aw_burst);
  a_w_last : assert property (@(posedge clk) disable iff (!rst_n)
      m_axi_wvalid |-> w_open && m_axi_wlast == (w_count == w_len));
  a_reads_bound : assert property (@(posedge clk) disable iff (!rst_n) reads_bound);
  a_writes_bound : assert property (@(posedge clk) disable iff (!rst_n) writes_bound);
  a_buffer_bound : assert property (@(posedge clk) disable iff (!rst_n) buffer_bound);
  a_rready : assert property (@(posedge clk) disable iff (!rst_n) m_axi_rready);
  a_read_after_write : assert property (@(posedge clk) disable iff (!rst_n)
      m_axi_arvalid && track_reads |-> words_before == '0);
`endif

endmodule
