// Stream words to bank queues of kpd_ldpc_rx
//
// Each cycle every bank takes the lowest stream whose head word falls in it.
// Heads of other streams for the same word join that update when their lanes
// overlap none of the lower streams aiming at the word, so the merge is a
// plain OR. The rest wait a cycle in their stream FIFO.
`include "kpd_ldpc_defs.vh"

module kpd_ldpc_rx_merge #(
    parameter STREAMS = 8
) (
    // heads of the stream FIFOs
    input  wire [                                            STREAMS-1:0] s_valid,
    output wire [                                            STREAMS-1:0] s_ready,
    input  wire [                                            STREAMS-1:0] s_buf,
    input  wire [                           STREAMS*`KPD_LDPC_WORD_W-1:0] s_word,
    input  wire [                        STREAMS*`KPD_LDPC_BEAT_LLRS-1:0] s_mask,
    input  wire [        STREAMS*`KPD_LDPC_BEAT_LLRS*`KPD_LDPC_LLR_W-1:0] s_data,
    // bank queues
    output wire [                                    `KPD_LDPC_BANKS-1:0] m_valid,
    input  wire [                                    `KPD_LDPC_BANKS-1:0] m_ready,
    output wire [                                    `KPD_LDPC_BANKS-1:0] m_buf,
    output wire [              `KPD_LDPC_BANKS*`KPD_LDPC_BANK_ADDR_W-1:0] m_addr,
    output wire [`KPD_LDPC_BANKS*`KPD_LDPC_BEAT_LLRS*`KPD_LDPC_LLR_W-1:0] m_data
);

  localparam BANKS = `KPD_LDPC_BANKS;
  localparam WORD_W = `KPD_LDPC_WORD_W;
  localparam LANES = `KPD_LDPC_BEAT_LLRS;
  localparam DATA_W = LANES * `KPD_LDPC_LLR_W;
  localparam ADDR_W = `KPD_LDPC_BANK_ADDR_W;
  localparam BANK_SEL_W = 4;

  // pairwise relations of the heads
  reg [STREAMS*STREAMS-1:0] same_word;
  reg [STREAMS*STREAMS-1:0] overlap;
  integer first;
  integer second;
  always @* begin
    for (first = 0; first < STREAMS; first = first + 1) begin
      for (second = 0; second < STREAMS; second = second + 1) begin
        same_word[first*STREAMS+second] = (s_buf[first] == s_buf[second]) &&
            (s_word[first*WORD_W+:WORD_W] == s_word[second*WORD_W+:WORD_W]);
        overlap[first*STREAMS+second] = |(s_mask[first*LANES+:LANES] & s_mask[second*LANES+:LANES]);
      end
    end
  end

  wire [BANKS*STREAMS-1:0] select;

  genvar bank;
  generate
    for (bank = 0; bank < BANKS; bank = bank + 1) begin : g_bank
      reg     [STREAMS-1:0] hit;
      reg     [STREAMS-1:0] winner;
      reg     [STREAMS-1:0] take;
      reg     [ DATA_W-1:0] data;
      reg                   buffer;
      reg     [ ADDR_W-1:0] addr;
      reg                   seen;
      reg                   joins;
      reg                   blocked;
      integer               stream;
      integer               lower;

      always @* begin
        for (stream = 0; stream < STREAMS; stream = stream + 1) begin
          hit[stream] = s_valid[stream] && m_ready[bank] &&
              (s_word[stream*WORD_W+:BANK_SEL_W] == bank);
        end

        // lowest stream wins the bank
        seen = 1'b0;
        for (stream = 0; stream < STREAMS; stream = stream + 1) begin
          winner[stream] = hit[stream] && !seen;
          seen = seen | hit[stream];
        end

        // same word, lanes clear of every lower stream at that word
        for (stream = 0; stream < STREAMS; stream = stream + 1) begin
          joins   = 1'b0;
          blocked = 1'b0;
          for (lower = 0; lower < STREAMS; lower = lower + 1) begin
            if (lower < stream) begin
              joins = joins | (winner[lower] && same_word[lower*STREAMS+stream]);
              blocked = blocked | (hit[lower] && same_word[lower*STREAMS+stream] &&
                                   overlap[lower*STREAMS+stream]);
            end
          end
          take[stream] = winner[stream] || (hit[stream] && joins && !blocked);
        end

        data   = {DATA_W{1'b0}};
        buffer = 1'b0;
        addr   = {ADDR_W{1'b0}};
        for (stream = 0; stream < STREAMS; stream = stream + 1) begin
          if (take[stream]) data = data | s_data[stream*DATA_W+:DATA_W];
          if (winner[stream]) begin
            buffer = s_buf[stream];
            addr   = s_word[stream*WORD_W+BANK_SEL_W+:ADDR_W];
          end
        end
      end

      assign select[bank*STREAMS+:STREAMS] = take;
      assign m_valid[bank] = seen;
      assign m_buf[bank] = buffer;
      assign m_addr[bank*ADDR_W+:ADDR_W] = addr;
      assign m_data[bank*DATA_W+:DATA_W] = data;
    end
  endgenerate

  // a head leaves when some bank took it
  genvar stream_out;
  generate
    for (stream_out = 0; stream_out < STREAMS; stream_out = stream_out + 1) begin : g_ready
      wire [BANKS-1:0] taken_by;
      genvar bank_in;
      for (bank_in = 0; bank_in < BANKS; bank_in = bank_in + 1) begin : g_taken
        assign taken_by[bank_in] = select[bank_in*STREAMS+stream_out];
      end
      assign s_ready[stream_out] = |taken_by;
    end
  endgenerate

endmodule
