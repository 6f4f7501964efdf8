// Abstract list decoder of free latency, standing in for kpd_scl_dec
//
// It takes a candidate, reads its buffer for any number of cycles, releases
// it, works for any number of cycles and then sends eight path beats through
// an output register. Like the real decoder it is idle again once the last
// beat is loaded, even while that beat still waits for ready. The latencies
// are free inputs to the proof and random in simulation.
`include "kpd_defs.vh"

module kpd_scl_dec (
    input  wire                                          clk,
    input  wire                                          rst_n,
    input  wire                                          start_valid,
    output wire                                          start_ready,
    input  wire [                       `KPD_NLOG_W-1:0] start_nlog,
    input  wire [                          `KPD_K_W-1:0] start_k,
    input  wire [                        `KPD_SEQ_W-1:0] start_seq,
    output wire [                       `KPD_NLOG_W-1:0] chan_word_lo,
    output wire [                       `KPD_NLOG_W-1:0] chan_word_hi,
    input  wire [2*`KPD_LLRS_PER_BEAT*`KPD_CH_LLR_W-1:0] chan_lo,
    input  wire [2*`KPD_LLRS_PER_BEAT*`KPD_CH_LLR_W-1:0] chan_hi,
    input  wire [                         `KPD_NMAX-1:0] frozen,
    output wire                                          buf_release,
    output wire                                          m_valid,
    input  wire                                          m_ready,
    output wire [                         `KPD_KMAX-1:0] m_bits,
    output wire [                         `KPD_PM_W-1:0] m_pm,
    output wire                                          m_last,
    output wire [                        `KPD_SEQ_W-1:0] m_seq,
    output wire [                          `KPD_K_W-1:0] m_k
);

  localparam ST_IDLE = 2'd0;
  localparam ST_READ = 2'd1;
  localparam ST_WORK = 2'd2;
  localparam ST_OUT = 2'd3;

  reg  [           1:0] state_reg;
  reg  [`KPD_SEQ_W-1:0] seq_reg;
  reg  [  `KPD_K_W-1:0] k_reg;
  reg  [           2:0] rank_reg;
  reg                   m_valid_reg;
  reg                   m_last_reg;
  reg  [`KPD_SEQ_W-1:0] m_seq_reg;
  reg  [  `KPD_K_W-1:0] m_k_reg;
  reg  [           2:0] m_rank_reg;

  // free latency: the proof leaves these undriven so they are free each cycle
  wire                  read_done;
  wire                  work_done;
`ifndef FORMAL
  reg                   read_done_random;
  reg                   work_done_random;
  always @(posedge clk) begin
    read_done_random <= ($urandom % 8) == 0;
    work_done_random <= ($urandom % 16) == 0;
  end
  assign read_done = read_done_random;
  assign work_done = work_done_random;
`endif

  wire start = start_valid & start_ready;
  wire out_load = (state_reg == ST_OUT) & (~m_valid_reg | m_ready);

  always @(posedge clk) begin
    if (!rst_n) begin
      state_reg <= ST_IDLE;
    end else begin
      case (state_reg)
        ST_IDLE: if (start) state_reg <= ST_READ;
        ST_READ: if (read_done) state_reg <= ST_WORK;
        ST_WORK: if (work_done) state_reg <= ST_OUT;
        default: if (out_load && rank_reg == 3'd7) state_reg <= ST_IDLE;
      endcase
    end
  end

  always @(posedge clk) begin
    if (start) begin
      seq_reg <= start_seq;
      k_reg <= start_k;
      rank_reg <= 3'd0;
    end else if (out_load) begin
      rank_reg <= rank_reg + 1'b1;
    end
  end

  // output register
  always @(posedge clk) begin
    if (!rst_n) m_valid_reg <= 1'b0;
    else if (out_load) m_valid_reg <= 1'b1;
    else if (m_ready) m_valid_reg <= 1'b0;
  end

  always @(posedge clk) begin
    if (out_load) begin
      m_last_reg <= (rank_reg == 3'd7);
      m_seq_reg <= seq_reg;
      m_k_reg <= k_reg;
      m_rank_reg <= rank_reg;
    end
  end

  assign start_ready = (state_reg == ST_IDLE);
  assign buf_release = (state_reg == ST_READ) & read_done;
  assign chan_word_lo = {`KPD_NLOG_W{1'b0}};
  assign chan_word_hi = {`KPD_NLOG_W{1'b0}};
  assign m_valid = m_valid_reg;
  assign m_bits = {{(`KPD_KMAX - 3) {1'b0}}, m_rank_reg};
  assign m_pm = {`KPD_PM_W{1'b0}};
  assign m_last = m_last_reg;
  assign m_seq = m_seq_reg;
  assign m_k = m_k_reg;

endmodule
