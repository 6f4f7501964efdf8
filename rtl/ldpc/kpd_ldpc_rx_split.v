// Segment to stream chunks of kpd_ldpc_rx
//
// A segment is a run of LLRs of one CB inside one beat. The first stage
// rotates the segment's first lane to lane 0 and works out which stream takes
// rotated lane 0 and how many LLRs each stream gets. The rotated beats wait
// in a small FIFO, and the second stage picks every Qm-th lane for each
// stream into the chunk register. The segment source holds a credit for
// every segment between it and the streams.
`include "kpd_ldpc_defs.vh"

module kpd_ldpc_rx_split #(
    parameter STREAMS = 8
) (
    input  wire                                                    clk,
    input  wire                                                    rst_n,
    // segment
    input  wire                                                    seg_valid,
    output wire                                                    seg_ready,
    input  wire [                       `KPD_LDPC_LLR_TDATA_W-1:0] seg_data,
    input  wire [                                             4:0] seg_lane,
    input  wire [                                             5:0] seg_count,
    input  wire [                                             2:0] seg_phase,
    input  wire [                                             3:0] seg_qm,
    input  wire                                                    seg_first,
    input  wire                                                    seg_last,
    input  wire                                                    seg_buf,
    // chunk
    output wire                                                    chunk_valid,
    input  wire                                                    chunk_pop,
    output wire [STREAMS*`KPD_LDPC_LOAD_WORDS*`KPD_LDPC_LLR_W-1:0] chunk_llrs,
    output wire [                                   STREAMS*5-1:0] chunk_counts,
    output wire                                                    chunk_first,
    output wire                                                    chunk_last,
    output wire                                                    chunk_buf
);

  localparam LANES = `KPD_LDPC_BEAT_LLRS;
  localparam LLR_W = `KPD_LDPC_LLR_W;
  localparam DATA_W = LANES * LLR_W;
  localparam CHUNK_LLRS = `KPD_LDPC_LOAD_WORDS;
  localparam CHUNK_W = CHUNK_LLRS * LLR_W;
  localparam FIFO_DEPTH_W = 2;
  localparam CREDITS = 1 << FIFO_DEPTH_W;

  // segment length as quotient and remainder by Qm
  reg [5:0] quotient;
  reg [2:0] remainder;
  reg [5:0] rest;
  always @* begin
    quotient  = 6'd0;
    remainder = 3'd0;
    rest      = seg_count;
    case (seg_qm)
      4'd2: begin
        quotient  = {1'b0, seg_count[5:1]};
        remainder = {2'b00, seg_count[0]};
      end
      4'd4: begin
        quotient  = {2'b00, seg_count[5:2]};
        remainder = {1'b0, seg_count[1:0]};
      end
      4'd6: begin
        if (rest >= 6'd24) begin
          rest     = rest - 6'd24;
          quotient = quotient + 6'd4;
        end
        if (rest >= 6'd12) begin
          rest     = rest - 6'd12;
          quotient = quotient + 6'd2;
        end
        if (rest >= 6'd6) begin
          rest     = rest - 6'd6;
          quotient = quotient + 6'd1;
        end
        remainder = rest[2:0];
      end
      default: begin
        quotient  = {3'b000, seg_count[5:3]};
        remainder = seg_count[2:0];
      end
    endcase
  end

  // stream i starts at rotated lane (i - phase) mod Qm
  reg [STREAMS*3-1:0] offsets;
  reg [STREAMS*5-1:0] counts;
  integer stream;
  reg [2:0] stream_id;
  always @* begin
    for (stream = 0; stream < STREAMS; stream = stream + 1) begin
      stream_id = stream[2:0];
      if (stream >= seg_qm) begin
        offsets[stream*3+:3] = 3'd0;
        counts[stream*5+:5]  = 5'd0;
      end else begin
        // Qm = 8 wraps in the 3-bit sum by itself
        if (stream_id >= seg_phase) offsets[stream*3+:3] = stream_id - seg_phase;
        else offsets[stream*3+:3] = stream_id + seg_qm[2:0] - seg_phase;
        counts[stream*5+:5] = quotient[4:0] + ((offsets[stream*3+:3] < remainder) ? 5'd1 : 5'd0);
      end
    end
  end

  // first stage: rotate to lane 0
  wire [ 2*DATA_W-1:0] doubled = {seg_data, seg_data};
  reg                  stage_valid_reg;
  reg  [   DATA_W-1:0] stage_data_reg;
  reg  [STREAMS*3-1:0] stage_offsets_reg;
  reg  [STREAMS*5-1:0] stage_counts_reg;
  reg  [          3:0] stage_qm_reg;
  reg                  stage_first_reg;
  reg                  stage_last_reg;
  reg                  stage_buf_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      stage_valid_reg <= 1'b0;
    end else begin
      stage_valid_reg <= seg_valid;
    end
  end

  always @(posedge clk) begin
    if (seg_valid) begin
      stage_data_reg    <= doubled[seg_lane*LLR_W+:DATA_W];
      stage_offsets_reg <= offsets;
      stage_counts_reg  <= counts;
      stage_qm_reg      <= seg_qm;
      stage_first_reg   <= seg_first;
      stage_last_reg    <= seg_last;
      stage_buf_reg     <= seg_buf;
    end
  end

  // segments wait in the FIFO as rotated beats
  localparam ENTRY_W = DATA_W + STREAMS * 3 + STREAMS * 5 + 4 + 3;

  wire               queued_valid;
  wire               queued_pop;
  wire [ENTRY_W-1:0] queued;

  kpd_fifo #(
      .WIDTH  (ENTRY_W),
      .DEPTH_W(FIFO_DEPTH_W)
  ) u_segments (
      .clk(clk),
      .rst_n(rst_n),
      .s_valid(stage_valid_reg),
      // verilator lint_off PINCONNECTEMPTY
      // the credits keep the FIFO from overflowing
      .s_ready(),
      // verilator lint_on PINCONNECTEMPTY
      .s_data({
        stage_buf_reg,
        stage_last_reg,
        stage_first_reg,
        stage_qm_reg,
        stage_counts_reg,
        stage_offsets_reg,
        stage_data_reg
      }),
      .m_valid(queued_valid),
      .m_ready(queued_pop),
      .m_data(queued),
      // verilator lint_off PINCONNECTEMPTY
      .level()
      // verilator lint_on PINCONNECTEMPTY
  );

  wire    [         DATA_W-1:0] queued_data = queued[DATA_W-1:0];
  wire    [      STREAMS*3-1:0] queued_offsets = queued[DATA_W+:STREAMS*3];
  wire    [      STREAMS*5-1:0] queued_counts = queued[DATA_W+STREAMS*3+:STREAMS*5];
  wire    [                3:0] queued_qm = queued[DATA_W+STREAMS*8+:4];
  wire    [                2:0] queued_flags = queued[ENTRY_W-1-:3];

  // second stage: every Qm-th lane from the stream's offset
  reg     [STREAMS*CHUNK_W-1:0] picked;
  reg     [         DATA_W-1:0] shifted;
  integer                       pick_stream;
  integer                       slot;
  always @* begin
    for (pick_stream = 0; pick_stream < STREAMS; pick_stream = pick_stream + 1) begin
      shifted = queued_data >> (queued_offsets[pick_stream*3+:3] * LLR_W);
      for (slot = 0; slot < CHUNK_LLRS; slot = slot + 1) begin
        picked[(pick_stream*CHUNK_LLRS+slot)*LLR_W+:LLR_W] = {LLR_W{1'b0}};
        case (queued_qm)
          4'd2: picked[(pick_stream*CHUNK_LLRS+slot)*LLR_W+:LLR_W] = shifted[(2*slot)*LLR_W+:LLR_W];
          4'd4: begin
            if (4 * slot < LANES)
              picked[(pick_stream*CHUNK_LLRS+slot)*LLR_W+:LLR_W] = shifted[(4*slot)*LLR_W+:LLR_W];
          end
          4'd6: begin
            if (6 * slot < LANES)
              picked[(pick_stream*CHUNK_LLRS+slot)*LLR_W+:LLR_W] = shifted[(6*slot)*LLR_W+:LLR_W];
          end
          default: begin
            if (8 * slot < LANES)
              picked[(pick_stream*CHUNK_LLRS+slot)*LLR_W+:LLR_W] = shifted[(8*slot)*LLR_W+:LLR_W];
          end
        endcase
      end
    end
  end

  // chunk register in front of the streams
  reg                       chunk_valid_reg;
  reg [STREAMS*CHUNK_W-1:0] chunk_llrs_reg;
  reg [      STREAMS*5-1:0] chunk_counts_reg;
  reg [                2:0] chunk_flags_reg;

  assign queued_pop = queued_valid && (!chunk_valid_reg || chunk_pop);

  always @(posedge clk) begin
    if (!rst_n) begin
      chunk_valid_reg <= 1'b0;
    end else if (queued_pop) begin
      chunk_valid_reg <= 1'b1;
    end else if (chunk_pop) begin
      chunk_valid_reg <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if (queued_pop) begin
      chunk_llrs_reg   <= picked;
      chunk_counts_reg <= queued_counts;
      chunk_flags_reg  <= queued_flags;
    end
  end

  assign chunk_valid = chunk_valid_reg;
  assign chunk_llrs = chunk_llrs_reg;
  assign chunk_counts = chunk_counts_reg;
  assign chunk_first = chunk_flags_reg[0];
  assign chunk_last = chunk_flags_reg[1];
  assign chunk_buf = chunk_flags_reg[2];

  // credits: segments anywhere between the engine and the streams
  reg [FIFO_DEPTH_W:0] held_reg;
  always @(posedge clk) begin
    if (!rst_n) begin
      held_reg <= {(FIFO_DEPTH_W + 1) {1'b0}};
    end else if (seg_valid && !chunk_pop) begin
      held_reg <= held_reg + 1'b1;
    end else if (chunk_pop && !seg_valid) begin
      held_reg <= held_reg - 1'b1;
    end
  end

  assign seg_ready = (held_reg != CREDITS[FIFO_DEPTH_W:0]);

endmodule
