// Gather of one candidate's LLRs in PDCCH order, with descrambling
//
// kpd_gather_map turns each job into REG row reads. We issue them to the LLR
// buffer only while the REG FIFO has room for every read in flight, because
// responses come back two cycles later and cannot be refused. An 18-to-16
// gearbox then packs the REGs into beats, and the Gold sequence is applied
// to each beat on its way to the output register.
`include "kpd_defs.vh"

module kpd_gather (
    input  wire                        clk,
    input  wire                        rst_n,
    input  wire                        s_job_valid,
    output wire                        s_job_ready,
    input  wire [     `KPD_DESC_W-1:0] s_job_desc,
    input  wire [     `KPD_GEOM_W-1:0] s_job_geom,
    input  wire                        s_job_buf_valid,
    input  wire [      `KPD_BUF_W-1:0] s_job_buf,
    input  wire [      `KPD_SEQ_W-1:0] s_job_seq,
    input  wire                        s_job_last,
    output wire                        rd_valid,
    input  wire                        rd_ready,
    output wire [      `KPD_BUF_W-1:0] rd_buf,
    output wire [ `KPD_ROW_ADDR_W-1:0] rd_row,
    // verilator lint_off UNUSEDSIGNAL
    // responses are timed by our own two-cycle delay line, the checker compares
    input  wire                        rd_resp_valid,
    // verilator lint_on UNUSEDSIGNAL
    input  wire [      `KPD_ROW_W-1:0] rd_resp_data,
    input  wire                        rd_resp_written,
    output wire                        rel_valid,
    output wire [      `KPD_BUF_W-1:0] rel_buf,
    output wire                        m_valid,
    input  wire                        m_ready,
    output wire [`KPD_LLR_TDATA_W-1:0] m_llr,
    output wire                        m_first,
    output wire                        m_last,
    output wire [        `KPD_K_W-1:0] m_k,
    output wire [                 2:0] m_al,
    output wire [      `KPD_SEQ_W-1:0] m_seq
);

  localparam LLR_W = `KPD_LLR_W;
  localparam REG_LLRS = `KPD_REG_LLRS;
  localparam BEAT_LLRS = `KPD_LLRS_PER_BEAT;
  localparam ACC_LLRS = BEAT_LLRS + REG_LLRS;
  localparam REGQ_DEPTH_W = 3;
  localparam [REGQ_DEPTH_W:0] REGQ_DEPTH = 1 << REGQ_DEPTH_W;
  localparam JOBQ_DEPTH_W = 2;
  localparam JOBQ_W = `KPD_K_W + 3 + `KPD_SEQ_W + 31;
  localparam REGQ_W = `KPD_ROW_W + 1;
  localparam [LLR_W-1:0] LLR_MIN = {1'b1, {(LLR_W - 1) {1'b0}}};

  integer                       lane;

  // REG requests
  wire                          map_valid;
  wire                          map_ready;
  wire    [`KPD_ROW_ADDR_W-1:0] map_row;
  wire                          map_first;
  wire                          map_last;
  wire                          map_nodata;
  wire    [     `KPD_BUF_W-1:0] map_buf;
  wire                          map_release;
  wire    [       `KPD_K_W-1:0] map_k;
  wire    [                2:0] map_al;
  wire    [     `KPD_SEQ_W-1:0] map_seq;
  wire    [               30:0] map_cinit;

  kpd_gather_map u_map (
      .clk            (clk),
      .rst_n          (rst_n),
      .s_job_valid    (s_job_valid),
      .s_job_ready    (s_job_ready),
      .s_job_desc     (s_job_desc),
      .s_job_geom     (s_job_geom),
      .s_job_buf_valid(s_job_buf_valid),
      .s_job_buf      (s_job_buf),
      .s_job_seq      (s_job_seq),
      .s_job_last     (s_job_last),
      .m_valid        (map_valid),
      .m_ready        (map_ready),
      .m_row          (map_row),
      .m_first        (map_first),
      .m_last         (map_last),
      .m_nodata       (map_nodata),
      .m_buf          (map_buf),
      .m_release      (map_release),
      .m_k            (map_k),
      .m_al           (map_al),
      .m_seq          (map_seq),
      .m_cinit        (map_cinit)
  );

  // issue with credit
  wire                  jobq_s_ready;
  wire                  jobq_valid;
  wire                  jobq_pop;
  wire [    JOBQ_W-1:0] jobq_data;
  // verilator lint_off UNUSEDSIGNAL
  // the job queue is gated by its s_ready, the REG FIFO by the credit count
  wire [JOBQ_DEPTH_W:0] jobq_level;
  wire                  regq_s_ready;
  // verilator lint_on UNUSEDSIGNAL
  wire [REGQ_DEPTH_W:0] regq_level;
  reg                   flight1_valid_reg;
  reg                   flight1_nodata_reg;
  reg                   flight1_last_reg;
  reg                   flight1_release_reg;
  reg  [`KPD_BUF_W-1:0] flight1_buf_reg;
  reg                   flight2_valid_reg;
  reg                   flight2_nodata_reg;
  reg                   flight2_last_reg;
  reg                   flight2_release_reg;
  reg  [`KPD_BUF_W-1:0] flight2_buf_reg;
  wire [REGQ_DEPTH_W:0] regq_committed;
  wire                  credit_ok;
  wire                  issue_ok;
  wire                  issue_fire;

  assign regq_committed = regq_level + {{REGQ_DEPTH_W{1'b0}}, flight1_valid_reg} +
                          {{REGQ_DEPTH_W{1'b0}}, flight2_valid_reg};
  assign credit_ok = (regq_committed < REGQ_DEPTH);
  assign issue_ok = map_valid & credit_ok & (jobq_s_ready | ~map_first);
  assign rd_valid = issue_ok & ~map_nodata;
  assign rd_buf = map_buf;
  assign rd_row = map_row;
  assign issue_fire = issue_ok & (map_nodata | rd_ready);
  assign map_ready = issue_fire;

  kpd_fifo #(
      .WIDTH  (JOBQ_W),
      .DEPTH_W(JOBQ_DEPTH_W)
  ) u_jobq (
      .clk    (clk),
      .rst_n  (rst_n),
      .s_valid(issue_fire & map_first),
      .s_ready(jobq_s_ready),
      .s_data ({map_k, map_al, map_seq, map_cinit}),
      .m_valid(jobq_valid),
      .m_ready(jobq_pop),
      .m_data (jobq_data),
      .level  (jobq_level)
  );

  // responses, two cycles after the issue
  always @(posedge clk) begin
    if (!rst_n) begin
      flight1_valid_reg <= 1'b0;
      flight2_valid_reg <= 1'b0;
    end else begin
      flight1_valid_reg <= issue_fire;
      flight2_valid_reg <= flight1_valid_reg;
    end
  end

  always @(posedge clk) begin
    flight1_nodata_reg  <= map_nodata;
    flight1_last_reg    <= map_last;
    flight1_release_reg <= map_release;
    flight1_buf_reg     <= map_buf;
    flight2_nodata_reg  <= flight1_nodata_reg;
    flight2_last_reg    <= flight1_last_reg;
    flight2_release_reg <= flight1_release_reg;
    flight2_buf_reg     <= flight1_buf_reg;
  end

  wire [`KPD_ROW_W-1:0] resp_llrs;

  assign resp_llrs = (flight2_nodata_reg | ~rd_resp_written) ? {`KPD_ROW_W{1'b0}} : rd_resp_data;
  assign rel_valid = flight2_valid_reg & flight2_release_reg;
  assign rel_buf   = flight2_buf_reg;

  // REG FIFO
  wire              regq_valid;
  wire              regq_pop;
  wire [REGQ_W-1:0] regq_data;

  kpd_fifo #(
      .WIDTH  (REGQ_W),
      .DEPTH_W(REGQ_DEPTH_W)
  ) u_regq (
      .clk    (clk),
      .rst_n  (rst_n),
      .s_valid(flight2_valid_reg),
      .s_ready(regq_s_ready),
      .s_data ({flight2_last_reg, resp_llrs}),
      .m_valid(regq_valid),
      .m_ready(regq_pop),
      .m_data (regq_data),
      .level  (regq_level)
  );

  // gearbox
  reg  [  ACC_LLRS*LLR_W-1:0] acc_reg;
  reg  [                 5:0] acc_count_reg;
  reg                         acc_tail_reg;
  reg                         first_pending_reg;
  reg                         gold_loaded_reg;
  reg                         out_valid_reg;
  reg  [`KPD_LLR_TDATA_W-1:0] out_llr_reg;
  reg                         out_first_reg;
  reg                         out_last_reg;
  reg  [        `KPD_K_W-1:0] out_k_reg;
  reg  [                 2:0] out_al_reg;
  reg  [      `KPD_SEQ_W-1:0] out_seq_reg;
  wire                        beat_avail;
  wire                        beat_last;
  wire                        beat_fire;
  wire [                 5:0] count_after;
  wire                        reg_take;
  reg  [  ACC_LLRS*LLR_W-1:0] acc_next;
  reg  [  ACC_LLRS*LLR_W-1:0] reg_llrs;
  reg  [        ACC_LLRS-1:0] reg_lanes;
  wire [                15:0] gold_seq;
  wire                        gold_load;

  assign beat_last = acc_tail_reg & (acc_count_reg <= BEAT_LLRS[5:0]);
  assign beat_avail = gold_loaded_reg &
                      ((acc_count_reg >= BEAT_LLRS[5:0]) | (acc_tail_reg & (acc_count_reg != 6'd0)));
  assign beat_fire = beat_avail & (~out_valid_reg | m_ready);
  assign count_after = beat_fire ? (beat_last ? 6'd0 : acc_count_reg - BEAT_LLRS[5:0]) :
                       acc_count_reg;
  assign reg_take = regq_valid & ~acc_tail_reg & (count_after <= BEAT_LLRS[5:0]);
  assign regq_pop = reg_take;
  assign jobq_pop = beat_fire & beat_last;
  assign gold_load = ~gold_loaded_reg & jobq_valid;

  // The REG is shifted into place lane by lane through the bits of the count,
  // which keeps the count out of any index and off a subtractor.
  always @* begin
    reg_llrs  = {{((ACC_LLRS - REG_LLRS) * LLR_W) {1'b0}}, regq_data[REG_LLRS*LLR_W-1:0]};
    reg_lanes = {{(ACC_LLRS - REG_LLRS) {1'b0}}, {REG_LLRS{1'b1}}};
    for (lane = 0; lane < 6; lane = lane + 1) begin
      if (count_after[lane]) begin
        reg_llrs  = reg_llrs << ((1 << lane) * LLR_W);
        reg_lanes = reg_lanes << (1 << lane);
      end
    end
    acc_next = beat_fire ? {{(BEAT_LLRS * LLR_W) {1'b0}}, acc_reg[ACC_LLRS*LLR_W-1:BEAT_LLRS*LLR_W]} :
               acc_reg;
    for (lane = 0; lane < ACC_LLRS; lane = lane + 1) begin
      if (reg_take && reg_lanes[lane]) acc_next[lane*LLR_W+:LLR_W] = reg_llrs[lane*LLR_W+:LLR_W];
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      acc_count_reg     <= 6'd0;
      acc_tail_reg      <= 1'b0;
      first_pending_reg <= 1'b1;
      gold_loaded_reg   <= 1'b0;
    end else begin
      acc_count_reg <= count_after + (reg_take ? REG_LLRS[5:0] : 6'd0);
      if (beat_fire & beat_last) acc_tail_reg <= 1'b0;
      else if (reg_take & regq_data[REGQ_W-1]) acc_tail_reg <= 1'b1;
      if (beat_fire) first_pending_reg <= beat_last;
      if (gold_load) gold_loaded_reg <= 1'b1;
      else if (beat_fire & beat_last) gold_loaded_reg <= 1'b0;
    end
  end

  always @(posedge clk) begin
    acc_reg <= acc_next;
  end

  kpd_gold u_gold (
      .clk  (clk),
      .rst_n(rst_n),
      .load (gold_load),
      .init (jobq_data[30:0]),
      .step (beat_fire),
      .seq  (gold_seq)
  );

  // descrambling
  reg [`KPD_LLR_TDATA_W-1:0] beat_llr;
  reg [           LLR_W-1:0] llr_in;
  reg [           LLR_W-1:0] llr_clip;

  always @* begin
    for (lane = 0; lane < BEAT_LLRS; lane = lane + 1) begin
      llr_in   = acc_reg[lane*LLR_W+:LLR_W];
      llr_clip = (llr_in == LLR_MIN) ? LLR_MIN + 1'b1 : llr_in;
      if (lane >= acc_count_reg) beat_llr[lane*LLR_W+:LLR_W] = {LLR_W{1'b0}};
      else if (gold_seq[lane]) beat_llr[lane*LLR_W+:LLR_W] = -llr_clip;
      else beat_llr[lane*LLR_W+:LLR_W] = llr_clip;
    end
  end

  // output register
  always @(posedge clk) begin
    if (!rst_n) begin
      out_valid_reg <= 1'b0;
    end else if (beat_fire) begin
      out_valid_reg <= 1'b1;
    end else if (m_ready) begin
      out_valid_reg <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if (beat_fire) begin
      out_llr_reg <= beat_llr;
      out_first_reg <= first_pending_reg;
      out_last_reg <= beat_last;
      {out_k_reg, out_al_reg, out_seq_reg} <= jobq_data[JOBQ_W-1:31];
    end
  end

  assign m_valid = out_valid_reg;
  assign m_llr   = out_llr_reg;
  assign m_first = out_first_reg;
  assign m_last  = out_last_reg;
  assign m_k     = out_k_reg;
  assign m_al    = out_al_reg;
  assign m_seq   = out_seq_reg;

endmodule
