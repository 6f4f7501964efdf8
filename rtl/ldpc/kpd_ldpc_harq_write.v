// Write side of kpd_ldpc_harq: combined words from rx, AW bursts, W beats and
// write responses
//
// Words from rx go into an eight-word FIFO. An AW burst is issued only once
// the first word of that burst is in the FIFO, so its data never waits on a
// read that the memory might hold back behind the write. The W beats of a
// burst leave after its AW handshake, and each response is charged to the
// job of its burst.
`include "kpd_ldpc_defs.vh"

module kpd_ldpc_harq_write #(
    parameter SLOT_W = 2
) (
    input  wire                            clk,
    input  wire                            rst_n,
    // CB commands with a write length
    input  wire                            cmd_valid,
    output wire                            cmd_ready,
    input  wire [`KPD_LDPC_AXI_ADDR_W-1:0] cmd_addr,
    input  wire [    `KPD_LDPC_WORD_W-1:0] cmd_words,
    input  wire [              SLOT_W-1:0] cmd_slot,
    input  wire [   `KPD_LDPC_CACHE_W-1:0] cmd_cache,
    input  wire [    `KPD_LDPC_PROT_W-1:0] cmd_prot,
    // combined words from rx
    input  wire                            hq_wr_valid,
    output wire                            hq_wr_ready,
    input  wire [`KPD_LDPC_AXI_DATA_W-1:0] hq_wr_data,
    // job table
    output wire                            write_answer,
    output wire [              SLOT_W-1:0] write_answer_slot,
    output wire [                     4:0] write_answer_words,
    output wire                            write_answer_error,
    // AXI write channels
    output wire                            m_axi_awvalid,
    input  wire                            m_axi_awready,
    output wire [`KPD_LDPC_AXI_ADDR_W-1:0] m_axi_awaddr,
    output wire [                     7:0] m_axi_awlen,
    output wire [   `KPD_LDPC_CACHE_W-1:0] m_axi_awcache,
    output wire [    `KPD_LDPC_PROT_W-1:0] m_axi_awprot,
    output wire                            m_axi_wvalid,
    input  wire                            m_axi_wready,
    output wire [`KPD_LDPC_AXI_DATA_W-1:0] m_axi_wdata,
    output wire                            m_axi_wlast,
    input  wire                            m_axi_bvalid,
    output wire                            m_axi_bready,
    input  wire [                     1:0] m_axi_bresp
);

  localparam ADDR_W = `KPD_LDPC_AXI_ADDR_W;
  localparam DATA_W = `KPD_LDPC_AXI_DATA_W;
  localparam WORD_W = `KPD_LDPC_WORD_W;
  localparam CACHE_W = `KPD_LDPC_CACHE_W;
  localparam PROT_W = `KPD_LDPC_PROT_W;

  localparam BURST = `KPD_LDPC_AXI_BURST;
  localparam BURST_W = 5;
  localparam BEAT_W = 4;

  // bursts issued and not yet answered
  localparam WRITES = 8;
  localparam WRITE_W = 3;

  // command queue and data FIFO
  localparam QUEUE_DEPTH_W = 2;
  localparam DATA_DEPTH_W = 3;

  // words taken from rx less the words of the bursts issued, from -15 to 8
  localparam UNCLAIMED_W = 6;

  // command queue entry
  localparam Q_ADDR_LO = 0;
  localparam Q_WORDS_LO = Q_ADDR_LO + ADDR_W;
  localparam Q_SLOT_LO = Q_WORDS_LO + WORD_W;
  localparam Q_CACHE_LO = Q_SLOT_LO + SLOT_W;
  localparam Q_PROT_LO = Q_CACHE_LO + CACHE_W;
  localparam Q_W = Q_PROT_LO + PROT_W;

  // command queue
  wire [        Q_W-1:0] queue_in;
  wire                   head_valid;
  wire                   head_pop;
  wire [        Q_W-1:0] head;
  wire [     ADDR_W-1:0] head_addr;
  wire [     WORD_W-1:0] head_words;
  wire [     SLOT_W-1:0] head_slot;
  wire [    CACHE_W-1:0] head_cache;
  wire [     PROT_W-1:0] head_prot;
  wire [QUEUE_DEPTH_W:0] unused_queue_level;

  // burst split
  reg  [     WORD_W-1:0] issued_words_reg;
  wire [     WORD_W-1:0] remaining;
  wire                   cb_empty;
  wire                   cb_end;
  wire [    BURST_W-1:0] burst_words;
  wire                   aw_free;
  wire                   data_arrived;
  wire                   issue;
  wire                   skip;

  // AW register
  reg                    awvalid_reg;
  reg  [     ADDR_W-1:0] awaddr_reg;
  reg  [     BEAT_W-1:0] awlen_reg;
  reg  [    CACHE_W-1:0] awcache_reg;
  reg  [     PROT_W-1:0] awprot_reg;
  wire                   aw_take;

  // data FIFO
  wire                   data_push;
  wire                   data_ready;
  wire                   data_valid;
  wire                   data_pop;
  wire [ DATA_DEPTH_W:0] unused_data_level;
  reg  [UNCLAIMED_W-1:0] unclaimed_reg;

  // burst records, from AW issue to the response
  reg  [     BEAT_W-1:0] record_len_reg     [0:WRITES-1];
  reg  [     SLOT_W-1:0] record_slot_reg    [0:WRITES-1];
  reg  [    WRITE_W-1:0] record_alloc_reg;
  reg  [    WRITE_W-1:0] record_data_reg;
  reg  [    WRITE_W-1:0] record_answer_reg;
  reg  [      WRITE_W:0] writes_reg;
  reg  [      WRITE_W:0] accepted_reg;

  // W beats
  reg  [     BEAT_W-1:0] w_beat_reg;
  wire                   w_take;
  wire                   w_last;

  // B input register, bready is high out of reset
  reg                    b_valid_reg;
  reg                    b_error_reg;
  wire                   unused_okay_bit;

  // command queue
  assign queue_in[Q_WORDS_LO-1:Q_ADDR_LO] = cmd_addr;
  assign queue_in[Q_SLOT_LO-1:Q_WORDS_LO] = cmd_words;
  assign queue_in[Q_CACHE_LO-1:Q_SLOT_LO] = cmd_slot;
  assign queue_in[Q_PROT_LO-1:Q_CACHE_LO] = cmd_cache;
  assign queue_in[Q_W-1:Q_PROT_LO]        = cmd_prot;

  kpd_fifo #(
      .WIDTH  (Q_W),
      .DEPTH_W(QUEUE_DEPTH_W)
  ) u_queue (
      .clk    (clk),
      .rst_n  (rst_n),
      .s_valid(cmd_valid),
      .s_ready(cmd_ready),
      .s_data (queue_in),
      .m_valid(head_valid),
      .m_ready(head_pop),
      .m_data (head),
      .level  (unused_queue_level)
  );

  assign head_addr = head[Q_WORDS_LO-1:Q_ADDR_LO];
  assign head_words = head[Q_SLOT_LO-1:Q_WORDS_LO];
  assign head_slot = head[Q_CACHE_LO-1:Q_SLOT_LO];
  assign head_cache = head[Q_PROT_LO-1:Q_CACHE_LO];
  assign head_prot = head[Q_W-1:Q_PROT_LO];

  // burst split
  assign remaining = head_words - issued_words_reg;
  assign cb_empty = (remaining == {WORD_W{1'b0}});
  assign cb_end = (remaining <= BURST[WORD_W-1:0]);
  assign burst_words = cb_end ? remaining[BURST_W-1:0] : BURST[BURST_W-1:0];

  // Issue once the burst's first word is in the FIFO. The memory may order a
  // read behind an accepted write to the same address, so an AW must never
  // wait for data that needs a read still to come.
  assign data_arrived = ~unclaimed_reg[UNCLAIMED_W-1] & (unclaimed_reg != {UNCLAIMED_W{1'b0}});
  assign aw_free = ~awvalid_reg | m_axi_awready;
  assign issue = rst_n & head_valid & ~cb_empty & data_arrived & aw_free &
      (writes_reg != WRITES[WRITE_W:0]);
  assign skip = head_valid & cb_empty;
  assign head_pop = skip | (issue & cb_end);

  always @(posedge clk) begin
    if (!rst_n) begin
      issued_words_reg <= {WORD_W{1'b0}};
    end else if (head_pop) begin
      issued_words_reg <= {WORD_W{1'b0}};
    end else if (issue) begin
      issued_words_reg <= issued_words_reg + BURST[WORD_W-1:0];
    end
  end

  // AW register
  assign aw_take = awvalid_reg & m_axi_awready;

  always @(posedge clk) begin
    if (!rst_n) begin
      awvalid_reg <= 1'b0;
    end else if (issue) begin
      awvalid_reg <= 1'b1;
    end else if (m_axi_awready) begin
      awvalid_reg <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if (issue) begin
      awaddr_reg  <= head_addr + {{(ADDR_W - WORD_W - 5) {1'b0}}, issued_words_reg, 5'd0};
      awlen_reg   <= burst_words[BEAT_W-1:0] - 1'b1;
      awcache_reg <= head_cache;
      awprot_reg  <= head_prot;
    end
  end

  assign m_axi_awvalid = rst_n & awvalid_reg;
  assign m_axi_awaddr = awaddr_reg;
  assign m_axi_awlen = {{(8 - BEAT_W) {1'b0}}, awlen_reg};
  assign m_axi_awcache = awcache_reg;
  assign m_axi_awprot = awprot_reg;

  // data FIFO
  assign data_push = hq_wr_valid & hq_wr_ready;

  kpd_fifo #(
      .WIDTH  (DATA_W),
      .DEPTH_W(DATA_DEPTH_W)
  ) u_data (
      .clk    (clk),
      .rst_n  (rst_n),
      .s_valid(hq_wr_valid),
      .s_ready(data_ready),
      .s_data (hq_wr_data),
      .m_valid(data_valid),
      .m_ready(data_pop),
      .m_data (m_axi_wdata),
      .level  (unused_data_level)
  );

  assign hq_wr_ready = rst_n & data_ready;

  always @(posedge clk) begin
    if (!rst_n) begin
      unclaimed_reg <= {UNCLAIMED_W{1'b0}};
    end else begin
      unclaimed_reg <= unclaimed_reg + {{(UNCLAIMED_W - 1) {1'b0}}, data_push} -
          (issue ? {{(UNCLAIMED_W - BURST_W) {1'b0}}, burst_words} : {UNCLAIMED_W{1'b0}});
    end
  end

  // burst records
  always @(posedge clk) begin
    if (issue) begin
      record_len_reg[record_alloc_reg]  <= burst_words[BEAT_W-1:0] - 1'b1;
      record_slot_reg[record_alloc_reg] <= head_slot;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      record_alloc_reg  <= {WRITE_W{1'b0}};
      record_data_reg   <= {WRITE_W{1'b0}};
      record_answer_reg <= {WRITE_W{1'b0}};
      writes_reg        <= {(WRITE_W + 1) {1'b0}};
      accepted_reg      <= {(WRITE_W + 1) {1'b0}};
      w_beat_reg        <= {BEAT_W{1'b0}};
    end else begin
      if (issue) record_alloc_reg <= record_alloc_reg + 1'b1;
      if (b_valid_reg) record_answer_reg <= record_answer_reg + 1'b1;

      if (issue & ~b_valid_reg) writes_reg <= writes_reg + 1'b1;
      else if (b_valid_reg & ~issue) writes_reg <= writes_reg - 1'b1;

      if (aw_take & ~(w_take & w_last)) accepted_reg <= accepted_reg + 1'b1;
      else if (w_take & w_last & ~aw_take) accepted_reg <= accepted_reg - 1'b1;

      if (w_take) begin
        if (w_last) begin
          w_beat_reg      <= {BEAT_W{1'b0}};
          record_data_reg <= record_data_reg + 1'b1;
        end else begin
          w_beat_reg <= w_beat_reg + 1'b1;
        end
      end
    end
  end

  // W beats of bursts whose AW has been taken
  assign m_axi_wvalid = rst_n & data_valid & (accepted_reg != {(WRITE_W + 1) {1'b0}});
  assign w_last = (w_beat_reg == record_len_reg[record_data_reg]);
  assign m_axi_wlast = w_last;
  assign w_take = m_axi_wvalid & m_axi_wready;
  assign data_pop = w_take;

  // responses
  assign m_axi_bready = rst_n;
  assign unused_okay_bit = m_axi_bresp[0];

  always @(posedge clk) begin
    if (!rst_n) begin
      b_valid_reg <= 1'b0;
      b_error_reg <= 1'b0;
    end else begin
      b_valid_reg <= m_axi_bvalid;
      b_error_reg <= m_axi_bresp[1];
    end
  end

  assign write_answer       = b_valid_reg;
  assign write_answer_slot  = record_slot_reg[record_answer_reg];
  assign write_answer_words = {1'b0, record_len_reg[record_answer_reg]} + 1'b1;
  assign write_answer_error = b_error_reg;

endmodule
