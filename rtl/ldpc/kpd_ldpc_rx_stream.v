// Word assembly of one rate-recovery stream of kpd_ldpc_rx
//
// A chunk holds the stream's LLRs of one segment, in stream order. We place
// them at consecutive compressed indices and emit a word when it fills, when
// the stream wraps from Ncb' - 1 to 0, and at the end of the CB. A step that
// ends one word and must also emit the next (the partial last word before a
// wrap, or the flush at the end of the CB) keeps the second word pending and
// emits it in the next cycle, which holds the chunk for that cycle.
`include "kpd_ldpc_defs.vh"

module kpd_ldpc_rx_stream (
    input  wire                                            clk,
    input  wire                                            rst_n,
    // chunk, shared by all streams
    input  wire                                            step,
    input  wire                                            chunk_pop,
    input  wire [`KPD_LDPC_LOAD_WORDS*`KPD_LDPC_LLR_W-1:0] chunk_llrs,
    input  wire [                                     4:0] chunk_count,
    input  wire                                            chunk_first,
    input  wire                                            chunk_last,
    input  wire                                            chunk_buf,
    // stream start and Ncb' of the chunk's CB
    input  wire [                     `KPD_LDPC_NCB_W-1:0] start,
    input  wire [                     `KPD_LDPC_NCB_W-1:0] to_wrap,
    input  wire [                     `KPD_LDPC_NCB_W-1:0] ncb,
    output wire                                            done,
    // completed words
    output wire                                            m_valid,
    input  wire                                            m_ready,
    output wire                                            m_buf,
    output wire [                    `KPD_LDPC_WORD_W-1:0] m_word,
    output wire [                 `KPD_LDPC_BEAT_LLRS-1:0] m_mask,
    output wire [ `KPD_LDPC_BEAT_LLRS*`KPD_LDPC_LLR_W-1:0] m_data,
    output wire                                            full,
    output wire [                                     1:0] holds
);

  localparam LANES = `KPD_LDPC_BEAT_LLRS;
  localparam LLR_W = `KPD_LDPC_LLR_W;
  localparam DATA_W = LANES * LLR_W;
  localparam WORD_W = `KPD_LDPC_WORD_W;
  localparam NCB_W = `KPD_LDPC_NCB_W;
  localparam CHUNK_W = `KPD_LDPC_LOAD_WORDS * LLR_W;
  localparam LANE_W = 5;
  localparam ENTRY_W = 1 + WORD_W + LANES + DATA_W;
  localparam FIFO_DEPTH_W = 1;

  // word being assembled
  reg  [  LANE_W-1:0] lane_reg;
  reg  [  WORD_W-1:0] word_reg;
  reg  [   NCB_W-1:0] to_wrap_reg;
  reg  [   LANES-1:0] mask_reg;
  reg  [  DATA_W-1:0] data_reg;
  reg  [         4:0] used_reg;
  reg                 fresh_reg;
  reg                 pend_reg;
  reg                 pend_wrap_reg;

  // first step of a CB starts from the command's stream start
  wire                fresh_init = chunk_first && fresh_reg;
  wire [  LANE_W-1:0] cur_lane = fresh_init ? start[LANE_W-1:0] : lane_reg;
  wire [  WORD_W-1:0] cur_word = fresh_init ? start[NCB_W-1:LANE_W] : word_reg;
  wire [   NCB_W-1:0] cur_to_wrap = fresh_init ? to_wrap : to_wrap_reg;
  wire [   LANES-1:0] cur_mask = fresh_init ? {LANES{1'b0}} : mask_reg;
  wire [  DATA_W-1:0] cur_data = fresh_init ? {DATA_W{1'b0}} : data_reg;

  // LLRs taken this step, up to the wrap point
  wire [         4:0] avail = chunk_count - used_reg;
  wire                wrap_near = (cur_to_wrap <= {{(NCB_W - 5) {1'b0}}, avail});
  wire [         4:0] take = wrap_near ? cur_to_wrap[4:0] : avail;
  wire                wrap = wrap_near && (cur_to_wrap != {NCB_W{1'b0}});
  wire [         5:0] reach = {1'b0, cur_lane} + {1'b0, take};
  wire                complete = reach[5];
  wire [         4:0] used_next = used_reg + take;
  wire                finish = (used_next == chunk_count);

  // chunk LLR used_reg lands on lane cur_lane
  wire [  LANE_W-1:0] rotate = cur_lane - used_reg[LANE_W-1:0];
  wire [  DATA_W-1:0] padded = {{(DATA_W - CHUNK_W) {1'b0}}, chunk_llrs};
  wire [2*DATA_W-1:0] doubled = {padded, padded};
  wire [  DATA_W-1:0] placed = doubled[(LANES-rotate)*LLR_W+:DATA_W];

  function [LANES-1:0] lanes_below;
    input [5:0] count;
    integer bit_index;
    begin
      for (bit_index = 0; bit_index < LANES; bit_index = bit_index + 1) begin
        lanes_below[bit_index] = (bit_index < count);
      end
    end
  endfunction

  function [DATA_W-1:0] widen;
    input [LANES-1:0] mask;
    integer lane;
    begin
      for (lane = 0; lane < LANES; lane = lane + 1) begin
        widen[lane*LLR_W+:LLR_W] = {LLR_W{mask[lane]}};
      end
    end
  endfunction

  wire [LANES-1:0] this_lanes = lanes_below(
      complete ? 6'd32 : reach
  ) & ~lanes_below(
      {1'b0, cur_lane}
  );
  wire [LANES-1:0] next_lanes = complete ? lanes_below({1'b0, reach[4:0]}) : {LANES{1'b0}};
  wire [LANES-1:0] this_mask = cur_mask | this_lanes;
  wire [DATA_W-1:0] this_data = cur_data | (placed & widen(this_lanes));

  // word left after the step
  wire first_out = complete || wrap;
  wire [LANES-1:0] rest_mask = complete ? next_lanes : (wrap ? {LANES{1'b0}} : this_mask);
  wire [DATA_W-1:0] rest_data = complete ? (placed & widen(next_lanes)) : this_data;
  wire [WORD_W-1:0] rest_word = complete ? cur_word + 1'b1 : cur_word;
  wire rest_out = (rest_mask != {LANES{1'b0}}) && ((wrap && complete) || (finish && chunk_last));
  wire pend_next = first_out && rest_out;

  assign done = pend_reg ? (used_reg == chunk_count) : (finish && !pend_next);

  // one word out per step
  reg              push;
  reg [WORD_W-1:0] push_word;
  reg [ LANES-1:0] push_mask;
  reg [DATA_W-1:0] push_data;
  always @* begin
    push      = 1'b0;
    push_word = cur_word;
    push_mask = this_mask;
    push_data = this_data;
    if (step) begin
      if (pend_reg) begin
        push      = 1'b1;
        push_word = word_reg;
        push_mask = mask_reg;
        push_data = data_reg;
      end else if (first_out) begin
        push = 1'b1;
      end else if (rest_out) begin
        push      = 1'b1;
        push_word = rest_word;
        push_mask = rest_mask;
        push_data = rest_data;
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      fresh_reg     <= 1'b1;
      used_reg      <= 5'd0;
      pend_reg      <= 1'b0;
      pend_wrap_reg <= 1'b0;
      lane_reg      <= {LANE_W{1'b0}};
      word_reg      <= {WORD_W{1'b0}};
      to_wrap_reg   <= {NCB_W{1'b0}};
      mask_reg      <= {LANES{1'b0}};
    end else begin
      if (chunk_pop) begin
        fresh_reg <= 1'b1;
        used_reg  <= 5'd0;
      end else if (step) begin
        fresh_reg <= 1'b0;
        if (!pend_reg) used_reg <= used_next;
      end

      if (step && pend_reg) begin
        pend_reg <= 1'b0;
        lane_reg <= {LANE_W{1'b0}};
        mask_reg <= {LANES{1'b0}};
        if (pend_wrap_reg) word_reg <= {WORD_W{1'b0}};
      end else if (step) begin
        pend_reg      <= pend_next;
        pend_wrap_reg <= wrap;
        to_wrap_reg   <= wrap ? ncb : cur_to_wrap - {{(NCB_W - 5) {1'b0}}, take};
        if (pend_next) begin
          word_reg <= rest_word;
          mask_reg <= rest_mask;
        end else if (wrap) begin
          word_reg <= {WORD_W{1'b0}};
          lane_reg <= {LANE_W{1'b0}};
          mask_reg <= {LANES{1'b0}};
        end else if (rest_out) begin
          mask_reg <= {LANES{1'b0}};
        end else begin
          word_reg <= rest_word;
          lane_reg <= reach[4:0];
          mask_reg <= rest_mask;
        end
      end
    end
  end

  // lanes outside mask_reg stay zero, the merge ORs words together
  always @(posedge clk) begin
    if (!rst_n) begin
      data_reg <= {DATA_W{1'b0}};
    end else if (step && pend_reg) begin
      data_reg <= {DATA_W{1'b0}};
    end else if (step) begin
      if (pend_next) data_reg <= rest_data;
      else if (wrap || rest_out) data_reg <= {DATA_W{1'b0}};
      else data_reg <= rest_data;
    end
  end

  // output FIFO
  wire [ENTRY_W-1:0] head;
  wire [FIFO_DEPTH_W:0] level;

  kpd_fifo #(
      .WIDTH  (ENTRY_W),
      .DEPTH_W(FIFO_DEPTH_W)
  ) u_fifo (
      .clk    (clk),
      .rst_n  (rst_n),
      .s_valid(push),
      // verilator lint_off PINCONNECTEMPTY
      // steps wait while any stream FIFO is full
      .s_ready(),
      // verilator lint_on PINCONNECTEMPTY
      .s_data ({chunk_buf, push_word, push_mask, push_data}),
      .m_valid(m_valid),
      .m_ready(m_ready),
      .m_data (head),
      .level  (level)
  );

  assign m_buf  = head[ENTRY_W-1];
  assign m_word = head[DATA_W+LANES+:WORD_W];
  assign m_mask = head[DATA_W+:LANES];
  assign m_data = head[DATA_W-1:0];
  assign full   = level[FIFO_DEPTH_W];

  // words held per buffer
  reg [1:0] held_reg[0:1];
  genvar buffer;
  generate
    for (buffer = 0; buffer < 2; buffer = buffer + 1) begin : g_held
      wire inc = push && (chunk_buf == buffer);
      wire dec = m_valid && m_ready && (m_buf == buffer);
      always @(posedge clk) begin
        if (!rst_n) begin
          held_reg[buffer] <= 2'd0;
        end else if (inc && !dec) begin
          held_reg[buffer] <= held_reg[buffer] + 1'b1;
        end else if (dec && !inc) begin
          held_reg[buffer] <= held_reg[buffer] - 1'b1;
        end
      end
      assign holds[buffer] = (held_reg[buffer] != 2'd0);
    end
  endgenerate

endmodule
