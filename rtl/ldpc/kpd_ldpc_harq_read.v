// Read side of kpd_ldpc_harq: AR bursts, the 128-beat read buffer and the
// stored words to rx
//
// CB commands are split into bursts of up to 16 beats in order. A burst is
// issued once its beats are reserved in the read buffer, fewer than eight
// bursts are outstanding and the write retirement has reached its job. Each
// burst keeps a record with its error flag, and its words leave the buffer
// only after its last beat has arrived, so a burst with an error response on
// any beat can be replaced by zeros as a whole.
`include "kpd_ldpc_defs.vh"

module kpd_ldpc_harq_read #(
    parameter SLOT_W = 2
) (
    input  wire                            clk,
    input  wire                            rst_n,
    // CB commands
    input  wire                            cmd_valid,
    output wire                            cmd_ready,
    input  wire [`KPD_LDPC_AXI_ADDR_W-1:0] cmd_addr,
    input  wire [    `KPD_LDPC_WORD_W-1:0] cmd_words,
    input  wire [                SLOT_W:0] cmd_seq,
    input  wire                            cmd_last,
    input  wire [   `KPD_LDPC_CACHE_W-1:0] cmd_cache,
    input  wire [    `KPD_LDPC_PROT_W-1:0] cmd_prot,
    // job table
    input  wire [                SLOT_W:0] retire_seq,
    output wire                            read_issue,
    output wire [              SLOT_W-1:0] read_issue_slot,
    output wire                            read_complete,
    output wire [              SLOT_W-1:0] read_complete_slot,
    output wire                            read_complete_error,
    output wire                            read_final,
    output wire [              SLOT_W-1:0] read_final_slot,
    // AXI read channels
    output wire                            m_axi_arvalid,
    input  wire                            m_axi_arready,
    output wire [`KPD_LDPC_AXI_ADDR_W-1:0] m_axi_araddr,
    output wire [                     7:0] m_axi_arlen,
    output wire [   `KPD_LDPC_CACHE_W-1:0] m_axi_arcache,
    output wire [    `KPD_LDPC_PROT_W-1:0] m_axi_arprot,
    input  wire                            m_axi_rvalid,
    output wire                            m_axi_rready,
    input  wire [`KPD_LDPC_AXI_DATA_W-1:0] m_axi_rdata,
    input  wire [                     1:0] m_axi_rresp,
    // stored words to rx
    output wire                            hq_rd_valid,
    input  wire                            hq_rd_ready,
    output wire [`KPD_LDPC_AXI_DATA_W-1:0] hq_rd_data
);

  localparam SEQ_W = SLOT_W + 1;
  localparam SLOTS = 1 << SLOT_W;
  localparam ADDR_W = `KPD_LDPC_AXI_ADDR_W;
  localparam DATA_W = `KPD_LDPC_AXI_DATA_W;
  localparam WORD_W = `KPD_LDPC_WORD_W;
  localparam CACHE_W = `KPD_LDPC_CACHE_W;
  localparam PROT_W = `KPD_LDPC_PROT_W;

  // bursts and buffer
  localparam BURST = `KPD_LDPC_AXI_BURST;
  localparam BURST_W = 5;
  localparam [`KPD_LDPC_AXI_ADDR_W-1:0] BLOCK_STEP = BURST * 32;
  localparam BEAT_W = 4;
  localparam BUFFER_BEATS = `KPD_LDPC_AXI_READ_BEATS;
  localparam BUFFER_ADDR_W = 7;
  localparam RESERVE_W = BUFFER_ADDR_W + 1;
  localparam READS = `KPD_LDPC_AXI_READS;
  localparam READS_W = 4;

  // burst records: outstanding bursts and complete bursts still in the buffer
  localparam RECORDS = 16;
  localparam RECORD_W = 4;

  // command queue and the output queue of words read from the buffer
  localparam QUEUE_DEPTH_W = 2;
  localparam OUT_DEPTH_W = 2;
  localparam OUT_DEPTH = 1 << OUT_DEPTH_W;

  // command queue entry
  localparam Q_ADDR_LO = 0;
  localparam Q_WORDS_LO = Q_ADDR_LO + ADDR_W;
  localparam Q_SEQ_LO = Q_WORDS_LO + WORD_W;
  localparam Q_LAST = Q_SEQ_LO + SEQ_W;
  localparam Q_CACHE_LO = Q_LAST + 1;
  localparam Q_PROT_LO = Q_CACHE_LO + CACHE_W;
  localparam Q_W = Q_PROT_LO + PROT_W;

  // command queue
  wire [          Q_W-1:0] queue_in;
  wire                     head_valid;
  wire                     head_pop;
  wire [          Q_W-1:0] head;
  wire [       ADDR_W-1:0] head_addr;
  wire [       WORD_W-1:0] head_words;
  wire [        SEQ_W-1:0] head_seq;
  wire                     head_last;
  wire [      CACHE_W-1:0] head_cache;
  wire [       PROT_W-1:0] head_prot;
  wire [  QUEUE_DEPTH_W:0] unused_queue_level;

  // burst cursor: the CB being split, with its next burst worked out ahead
  reg                      cursor_valid_reg;
  reg  [       ADDR_W-1:0] cursor_addr_reg;
  reg  [       WORD_W-1:0] cursor_remaining_reg;
  reg  [      BURST_W-1:0] cursor_burst_reg;
  reg                      cursor_end_reg;
  reg  [        SEQ_W-1:0] cursor_seq_reg;
  reg                      cursor_last_reg;
  reg  [      CACHE_W-1:0] cursor_cache_reg;
  reg  [       PROT_W-1:0] cursor_prot_reg;
  wire                     head_end;
  wire [      BURST_W-1:0] head_burst;
  wire [       WORD_W-1:0] after_remaining;
  wire                     after_end;
  wire [      BURST_W-1:0] after_burst;
  wire                     cursor_free;
  wire                     load;
  wire [        SEQ_W-1:0] retire_distance;
  wire                     job_clear;
  wire                     buffer_room;
  wire                     ar_free;
  wire                     issue;
  wire                     skip;
  wire [    RESERVE_W-1:0] issue_words;

  // AR register
  reg                      arvalid_reg;
  reg  [       ADDR_W-1:0] araddr_reg;
  reg  [       BEAT_W-1:0] arlen_reg;
  reg  [      CACHE_W-1:0] arcache_reg;
  reg  [       PROT_W-1:0] arprot_reg;

  // counts
  reg  [    RESERVE_W-1:0] free_reg;
  reg  [      READS_W-1:0] outstanding_reg;
  reg  [       RECORD_W:0] records_reg;

  // burst records
  reg  [       BEAT_W-1:0] record_len_reg       [0:RECORDS-1];
  reg  [       SLOT_W-1:0] record_slot_reg      [0:RECORDS-1];
  reg  [      RECORDS-1:0] record_error_reg;
  reg  [      RECORDS-1:0] record_complete_reg;
  reg  [     RECORD_W-1:0] record_alloc_reg;
  reg  [     RECORD_W-1:0] record_receive_reg;
  reg  [     RECORD_W-1:0] record_deliver_reg;

  // R input register, rready is high out of reset
  reg                      r_valid_reg;
  reg  [       DATA_W-1:0] r_data_reg;
  reg                      r_error_reg;
  reg  [       BEAT_W-1:0] r_beat_reg;
  reg  [BUFFER_ADDR_W-1:0] buffer_write_reg;
  wire                     r_last;
  wire                     r_burst_error;
  wire                     unused_okay_bit;

  // delivery
  reg  [       BEAT_W-1:0] deliver_beat_reg;
  reg  [BUFFER_ADDR_W-1:0] buffer_read_reg;
  reg                      inflight_reg;
  reg                      inflight_zero_reg;
  wire                     deliver;
  wire                     deliver_last;
  wire [       DATA_W-1:0] buffer_rdata;
  wire [       DATA_W-1:0] out_data;
  wire [    OUT_DEPTH_W:0] out_level;
  wire                     out_valid;
  wire                     unused_out_ready;

  // command queue
  assign queue_in[Q_WORDS_LO-1:Q_ADDR_LO] = cmd_addr;
  assign queue_in[Q_SEQ_LO-1:Q_WORDS_LO]  = cmd_words;
  assign queue_in[Q_LAST-1:Q_SEQ_LO]      = cmd_seq;
  assign queue_in[Q_LAST]                 = cmd_last;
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
  assign head_words = head[Q_SEQ_LO-1:Q_WORDS_LO];
  assign head_seq = head[Q_LAST-1:Q_SEQ_LO];
  assign head_last = head[Q_LAST];
  assign head_cache = head[Q_PROT_LO-1:Q_CACHE_LO];
  assign head_prot = head[Q_W-1:Q_PROT_LO];

  // first burst of the CB at the head of the queue
  assign head_end = (head_words <= BURST[WORD_W-1:0]);
  assign head_burst = head_end ? head_words[BURST_W-1:0] : BURST[BURST_W-1:0];

  // the burst after the one now in the cursor
  assign after_remaining = cursor_remaining_reg - {{(WORD_W - BURST_W) {1'b0}}, cursor_burst_reg};
  assign after_end = (after_remaining <= BURST[WORD_W-1:0]);
  assign after_burst = after_end ? after_remaining[BURST_W-1:0] : BURST[BURST_W-1:0];

  // Sequence numbers wrap, so the job may read when the retirement is at most
  // SLOTS jobs ahead of it. Both lie between the oldest live job and the
  // next allocation, and that window never holds more than SLOTS jobs.
  assign retire_distance = retire_seq - cursor_seq_reg;
  assign job_clear = (retire_distance <= SLOTS[SEQ_W-1:0]);

  assign buffer_room = (free_reg >= {{(RESERVE_W - BURST_W) {1'b0}}, cursor_burst_reg});
  assign ar_free = ~arvalid_reg | m_axi_arready;
  assign issue = rst_n & cursor_valid_reg & job_clear & buffer_room & ar_free &
      (outstanding_reg != READS[READS_W-1:0]) & (records_reg != RECORDS[RECORD_W:0]);
  assign issue_words = issue ? {{(RESERVE_W - BURST_W) {1'b0}}, cursor_burst_reg} : {RESERVE_W{1'b0}};

  // A CB without reads only passes its last flag on. It waits for an empty
  // cursor, so two jobs never mark their reads final in one cycle.
  assign cursor_free = ~cursor_valid_reg | (issue & cursor_end_reg);
  assign load = rst_n & cursor_free & head_valid & (head_words != {WORD_W{1'b0}});
  assign skip = rst_n & ~cursor_valid_reg & head_valid & (head_words == {WORD_W{1'b0}});
  assign head_pop = load | skip;

  always @(posedge clk) begin
    if (!rst_n) begin
      cursor_valid_reg <= 1'b0;
    end else if (load) begin
      cursor_valid_reg <= 1'b1;
    end else if (issue & cursor_end_reg) begin
      cursor_valid_reg <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if (load) begin
      cursor_addr_reg      <= head_addr;
      cursor_remaining_reg <= head_words;
      cursor_burst_reg     <= head_burst;
      cursor_end_reg       <= head_end;
      cursor_seq_reg       <= head_seq;
      cursor_last_reg      <= head_last;
      cursor_cache_reg     <= head_cache;
      cursor_prot_reg      <= head_prot;
    end else if (issue) begin
      cursor_addr_reg      <= cursor_addr_reg + BLOCK_STEP;
      cursor_remaining_reg <= after_remaining;
      cursor_burst_reg     <= after_burst;
      cursor_end_reg       <= after_end;
    end
  end

  // AR register
  always @(posedge clk) begin
    if (!rst_n) begin
      arvalid_reg <= 1'b0;
    end else if (issue) begin
      arvalid_reg <= 1'b1;
    end else if (m_axi_arready) begin
      arvalid_reg <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if (issue) begin
      araddr_reg  <= cursor_addr_reg;
      arlen_reg   <= cursor_burst_reg[BEAT_W-1:0] - 1'b1;
      arcache_reg <= cursor_cache_reg;
      arprot_reg  <= cursor_prot_reg;
    end
  end

  assign m_axi_arvalid       = rst_n & arvalid_reg;
  assign m_axi_araddr        = araddr_reg;
  assign m_axi_arlen         = {{(8 - BEAT_W) {1'b0}}, arlen_reg};
  assign m_axi_arcache       = arcache_reg;
  assign m_axi_arprot        = arprot_reg;

  // job table events
  assign read_issue          = issue;
  assign read_issue_slot     = cursor_seq_reg[SLOT_W-1:0];
  assign read_final          = (issue & cursor_end_reg & cursor_last_reg) | (skip & head_last);
  assign read_final_slot     = skip ? head_seq[SLOT_W-1:0] : cursor_seq_reg[SLOT_W-1:0];
  assign read_complete       = r_valid_reg & r_last;
  assign read_complete_slot  = record_slot_reg[record_receive_reg];
  assign read_complete_error = r_burst_error;

  // R input register
  assign m_axi_rready        = rst_n;
  assign unused_okay_bit     = m_axi_rresp[0];

  always @(posedge clk) begin
    if (!rst_n) begin
      r_valid_reg <= 1'b0;
      r_error_reg <= 1'b0;
    end else begin
      r_valid_reg <= m_axi_rvalid;
      r_error_reg <= m_axi_rresp[1];
    end
  end

  always @(posedge clk) begin
    if (m_axi_rvalid) r_data_reg <= m_axi_rdata;
  end

  // The beat count of the record ends the burst. RLAST is not used, so a
  // slave that gets it wrong cannot shift the buffer against the records.
  assign r_last = (r_beat_reg == record_len_reg[record_receive_reg]);
  assign r_burst_error = r_error_reg | record_error_reg[record_receive_reg];

  always @(posedge clk) begin
    if (!rst_n) begin
      r_beat_reg         <= {BEAT_W{1'b0}};
      buffer_write_reg   <= {BUFFER_ADDR_W{1'b0}};
      record_receive_reg <= {RECORD_W{1'b0}};
    end else if (r_valid_reg) begin
      buffer_write_reg <= buffer_write_reg + 1'b1;
      if (r_last) begin
        r_beat_reg         <= {BEAT_W{1'b0}};
        record_receive_reg <= record_receive_reg + 1'b1;
      end else begin
        r_beat_reg <= r_beat_reg + 1'b1;
      end
    end
  end

  // burst records
  always @(posedge clk) begin
    if (issue) begin
      record_len_reg[record_alloc_reg]  <= cursor_burst_reg[BEAT_W-1:0] - 1'b1;
      record_slot_reg[record_alloc_reg] <= cursor_seq_reg[SLOT_W-1:0];
    end
  end

  genvar record;
  generate
    for (record = 0; record < RECORDS; record = record + 1) begin : g_record
      always @(posedge clk) begin
        if (!rst_n) begin
          record_error_reg[record]    <= 1'b0;
          record_complete_reg[record] <= 1'b0;
        end else begin
          if (issue & (record_alloc_reg == record)) begin
            record_error_reg[record] <= 1'b0;
          end else if (r_valid_reg & (record_receive_reg == record)) begin
            record_error_reg[record] <= r_burst_error;
          end

          if (r_valid_reg & r_last & (record_receive_reg == record)) begin
            record_complete_reg[record] <= 1'b1;
          end else if (deliver & deliver_last & (record_deliver_reg == record)) begin
            record_complete_reg[record] <= 1'b0;
          end
        end
      end
    end
  endgenerate

  always @(posedge clk) begin
    if (!rst_n) begin
      record_alloc_reg <= {RECORD_W{1'b0}};
      free_reg         <= BUFFER_BEATS[RESERVE_W-1:0];
      outstanding_reg  <= {READS_W{1'b0}};
      records_reg      <= {(RECORD_W + 1) {1'b0}};
    end else begin
      if (issue) record_alloc_reg <= record_alloc_reg + 1'b1;

      free_reg <= free_reg - issue_words + {{(RESERVE_W - 1) {1'b0}}, deliver};

      if (issue & ~read_complete) outstanding_reg <= outstanding_reg + 1'b1;
      else if (read_complete & ~issue) outstanding_reg <= outstanding_reg - 1'b1;

      if (issue & ~(deliver & deliver_last)) records_reg <= records_reg + 1'b1;
      else if (deliver & deliver_last & ~issue) records_reg <= records_reg - 1'b1;
    end
  end

  // read buffer
  kpd_ram_1r1w #(
      .DEPTH (BUFFER_BEATS),
      .WIDTH (DATA_W),
      .ADDR_W(BUFFER_ADDR_W)
  ) u_buffer (
      .clk    (clk),
      .rd_en  (deliver),
      .rd_addr(buffer_read_reg),
      .rd_data(buffer_rdata),
      .wr_en  (r_valid_reg),
      .wr_addr(buffer_write_reg),
      .wr_data(r_data_reg)
  );

  // delivery of complete bursts, zeros for a burst with an error
  assign deliver_last = (deliver_beat_reg == record_len_reg[record_deliver_reg]);
  assign deliver = rst_n & record_complete_reg[record_deliver_reg] &
      (({1'b0, out_level} + {{OUT_DEPTH_W {1'b0}}, inflight_reg}) < OUT_DEPTH[OUT_DEPTH_W+1:0]);

  always @(posedge clk) begin
    if (!rst_n) begin
      deliver_beat_reg   <= {BEAT_W{1'b0}};
      buffer_read_reg    <= {BUFFER_ADDR_W{1'b0}};
      record_deliver_reg <= {RECORD_W{1'b0}};
      inflight_reg       <= 1'b0;
      inflight_zero_reg  <= 1'b0;
    end else begin
      inflight_reg      <= deliver;
      inflight_zero_reg <= record_error_reg[record_deliver_reg];
      if (deliver) begin
        buffer_read_reg <= buffer_read_reg + 1'b1;
        if (deliver_last) begin
          deliver_beat_reg   <= {BEAT_W{1'b0}};
          record_deliver_reg <= record_deliver_reg + 1'b1;
        end else begin
          deliver_beat_reg <= deliver_beat_reg + 1'b1;
        end
      end
    end
  end

  assign out_data = inflight_zero_reg ? {DATA_W{1'b0}} : buffer_rdata;

  // room is kept by the level check above, so the queue never refuses a word
  kpd_fifo #(
      .WIDTH  (DATA_W),
      .DEPTH_W(OUT_DEPTH_W)
  ) u_out (
      .clk    (clk),
      .rst_n  (rst_n),
      .s_valid(inflight_reg),
      .s_ready(unused_out_ready),
      .s_data (out_data),
      .m_valid(out_valid),
      .m_ready(hq_rd_ready),
      .m_data (hq_rd_data),
      .level  (out_level)
  );

  assign hq_rd_valid = rst_n & out_valid;

endmodule
