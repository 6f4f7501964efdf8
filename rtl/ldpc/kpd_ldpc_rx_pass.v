// Combining pass of kpd_ldpc_rx
//
// Words 0 to Lc - 1 of the filled buffer are read in order, one a cycle
// whenever the stored word (below the old length) and room for the result
// are there. Each lane becomes clamp(acc + stored, -127, 127), or 0 past
// Ncb', and goes back into the buffer and, with WRITE_BACK, to harq. The
// pipeline is read, register, add and clamp, write, so a word is written
// three cycles after its read and never meets a read of its own bank.
`include "kpd_ldpc_defs.vh"

module kpd_ldpc_rx_pass (
    input  wire                                                           clk,
    input  wire                                                           rst_n,
    // CB to combine
    input  wire                                                           start,
    input  wire [                                   `KPD_LDPC_WORD_W-1:0] comb_len,
    input  wire [                                   `KPD_LDPC_WORD_W-1:0] old_len,
    input  wire                                                           write_back,
    input  wire [                                    `KPD_LDPC_NCB_W-1:0] ncb,
    output wire                                                           busy,
    output wire                                                           done,
    // stored words from harq
    input  wire                                                           hq_rd_valid,
    output wire                                                           hq_rd_ready,
    input  wire [                               `KPD_LDPC_AXI_DATA_W-1:0] hq_rd_data,
    // combined words to harq
    output wire                                                           hq_wr_valid,
    input  wire                                                           hq_wr_ready,
    output wire [                               `KPD_LDPC_AXI_DATA_W-1:0] hq_wr_data,
    // buffer ports
    output wire                                                           rd_en,
    output wire [                                   `KPD_LDPC_WORD_W-1:0] rd_word,
    input  wire [`KPD_LDPC_BANKS*`KPD_LDPC_BEAT_LLRS*`KPD_LDPC_ACC_W-1:0] rd_data,
    input  wire [               `KPD_LDPC_BANKS*`KPD_LDPC_BANK_DEPTH-1:0] written,
    output wire                                                           wr_en,
    output wire [                                   `KPD_LDPC_WORD_W-1:0] wr_word,
    output wire [                `KPD_LDPC_BEAT_LLRS*`KPD_LDPC_ACC_W-1:0] wr_data
);

  localparam LANES = `KPD_LDPC_BEAT_LLRS;
  localparam LLR_W = `KPD_LDPC_LLR_W;
  localparam ACC_W = `KPD_LDPC_ACC_W;
  localparam WORD_W = `KPD_LDPC_WORD_W;
  localparam NCB_W = `KPD_LDPC_NCB_W;
  localparam DATA_W = LANES * LLR_W;
  localparam ACC_WORD_W = LANES * ACC_W;
  localparam SUM_W = ACC_W + 1;
  localparam BANK_SEL_W = 4;
  localparam OUT_DEPTH_W = 3;
  localparam OUT_DEPTH = 1 << OUT_DEPTH_W;
  localparam signed [SUM_W-1:0] LLR_MAX = `KPD_LDPC_LLR_MAX;
  localparam signed [SUM_W-1:0] LLR_MIN = -`KPD_LDPC_LLR_MAX;

  reg busy_reg;
  reg [WORD_W-1:0] word_reg;
  reg [WORD_W-1:0] comb_len_reg;
  reg [WORD_W-1:0] old_len_reg;
  reg write_back_reg;
  reg [NCB_W-1:0] lanes_left_reg;

  // output FIFO room, counting words still in the pipeline
  wire [OUT_DEPTH_W:0] out_level;
  reg read_valid_reg;
  reg add_valid_reg;
  reg write_valid_reg;
  wire [OUT_DEPTH_W:0] in_flight = out_level + read_valid_reg + add_valid_reg + write_valid_reg;
  wire out_room = !write_back_reg || (in_flight < OUT_DEPTH);

  wire needs_stored = (word_reg < old_len_reg);
  wire issue = busy_reg && (word_reg != comb_len_reg) && (!needs_stored || hq_rd_valid) && out_room;
  wire last_issue = issue && (word_reg + 1'b1 == comb_len_reg);

  always @(posedge clk) begin
    if (!rst_n) begin
      busy_reg <= 1'b0;
    end else if (start) begin
      busy_reg <= 1'b1;
    end else if (done) begin
      busy_reg <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if (start) begin
      word_reg       <= {WORD_W{1'b0}};
      comb_len_reg   <= comb_len;
      old_len_reg    <= old_len;
      write_back_reg <= write_back;
      lanes_left_reg <= ncb;
    end else if (issue) begin
      word_reg <= word_reg + 1'b1;
      lanes_left_reg <= (lanes_left_reg > LANES) ? lanes_left_reg - LANES : {NCB_W{1'b0}};
    end
  end

  assign busy = busy_reg;
  assign rd_en = issue;
  assign rd_word = word_reg;
  assign hq_rd_ready = issue && needs_stored;

  // read stage: RAM access, stored word, valid lanes
  reg [WORD_W-1:0] read_word_reg;
  reg [DATA_W-1:0] read_stored_reg;
  reg [       5:0] read_lanes_reg;
  reg              read_last_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      read_valid_reg <= 1'b0;
    end else begin
      read_valid_reg <= issue;
    end
  end

  always @(posedge clk) begin
    if (issue) begin
      read_word_reg   <= word_reg;
      read_stored_reg <= needs_stored ? hq_rd_data : {DATA_W{1'b0}};
      read_lanes_reg  <= (lanes_left_reg > LANES) ? 6'd32 : lanes_left_reg[5:0];
      read_last_reg   <= last_issue;
    end
  end

  // add stage inputs: accumulators of written words only
  reg  [ACC_WORD_W-1:0] add_acc_reg;
  reg  [    DATA_W-1:0] add_stored_reg;
  reg  [     LANES-1:0] add_lanes_reg;
  reg  [    WORD_W-1:0] add_word_reg;
  reg                   add_last_reg;
  wire [BANK_SEL_W-1:0] read_bank = read_word_reg[BANK_SEL_W-1:0];
  wire                  read_written = written[read_word_reg];

  always @(posedge clk) begin
    if (!rst_n) begin
      add_valid_reg <= 1'b0;
    end else begin
      add_valid_reg <= read_valid_reg;
    end
  end

  integer lane_index;
  always @(posedge clk) begin
    if (read_valid_reg) begin
      add_acc_reg <= read_written ? rd_data[read_bank*ACC_WORD_W+:ACC_WORD_W] : {ACC_WORD_W{1'b0}};
      add_stored_reg <= read_stored_reg;
      add_word_reg <= read_word_reg;
      add_last_reg <= read_last_reg;
      for (lane_index = 0; lane_index < LANES; lane_index = lane_index + 1) begin
        add_lanes_reg[lane_index] <= (lane_index < read_lanes_reg);
      end
    end
  end

  // clamp(acc + stored), zero past Ncb'
  reg [DATA_W-1:0] combined;
  reg signed [SUM_W-1:0] sum;
  integer lane;
  always @* begin
    for (lane = 0; lane < LANES; lane = lane + 1) begin
      sum = $signed({add_acc_reg[lane*ACC_W+ACC_W-1], add_acc_reg[lane*ACC_W+:ACC_W]}) + $signed({{(SUM_W - LLR_W) {add_stored_reg[lane*LLR_W+LLR_W-1]}},
                     add_stored_reg[lane*LLR_W+:LLR_W]});
      if (!add_lanes_reg[lane]) combined[lane*LLR_W+:LLR_W] = {LLR_W{1'b0}};
      else if (sum > LLR_MAX) combined[lane*LLR_W+:LLR_W] = LLR_MAX[LLR_W-1:0];
      else if (sum < LLR_MIN) combined[lane*LLR_W+:LLR_W] = LLR_MIN[LLR_W-1:0];
      else combined[lane*LLR_W+:LLR_W] = sum[LLR_W-1:0];
    end
  end

  // write stage
  reg [DATA_W-1:0] write_data_reg;
  reg [WORD_W-1:0] write_word_reg;
  reg              write_last_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      write_valid_reg <= 1'b0;
    end else begin
      write_valid_reg <= add_valid_reg;
    end
  end

  always @(posedge clk) begin
    if (add_valid_reg) begin
      write_data_reg <= combined;
      write_word_reg <= add_word_reg;
      write_last_reg <= add_last_reg;
    end
  end

  // 8-bit results kept sign-extended in the accumulators
  reg [ACC_WORD_W-1:0] write_wide;
  integer wide_lane;
  always @* begin
    for (wide_lane = 0; wide_lane < LANES; wide_lane = wide_lane + 1) begin
      write_wide[wide_lane*ACC_W+:ACC_W] = {
        {(ACC_W - LLR_W) {write_data_reg[wide_lane*LLR_W+LLR_W-1]}},
        write_data_reg[wide_lane*LLR_W+:LLR_W]
      };
    end
  end

  assign wr_en = write_valid_reg;
  assign wr_word = write_word_reg;
  assign wr_data = write_wide;
  assign done = (write_valid_reg && write_last_reg) ||
                (busy_reg && (comb_len_reg == {WORD_W{1'b0}}));

  kpd_fifo #(
      .WIDTH  (DATA_W),
      .DEPTH_W(OUT_DEPTH_W)
  ) u_out (
      .clk    (clk),
      .rst_n  (rst_n),
      .s_valid(write_valid_reg && write_back_reg),
      // verilator lint_off PINCONNECTEMPTY
      // issue waits for room, counting the words in the pipeline
      .s_ready(),
      // verilator lint_on PINCONNECTEMPTY
      .s_data (write_data_reg),
      .m_valid(hq_wr_valid),
      .m_ready(hq_wr_ready),
      .m_data (hq_wr_data),
      .level  (out_level)
  );

endmodule
