// Update queue and accumulate engine of one bank position in both CB buffers
//
// Updates of one bank wait in a four-entry queue and are applied in arrival
// order. A word not yet written in this CB is written at once, any other
// word is read and written back with the update added in the next cycle, so
// the following update of the same word always reads the new sum.
`include "kpd_ldpc_defs.vh"

module kpd_ldpc_rx_bank #(
    parameter BANK = 0
) (
    input  wire                                            clk,
    input  wire                                            rst_n,
    // merged update
    input  wire                                            s_valid,
    output wire                                            s_ready,
    input  wire                                            s_buf,
    input  wire [               `KPD_LDPC_BANK_ADDR_W-1:0] s_addr,
    input  wire [ `KPD_LDPC_BEAT_LLRS*`KPD_LDPC_LLR_W-1:0] s_data,
    // written bits and read data of this bank in buffers 0 and 1
    input  wire [`KPD_LDPC_BANKS*`KPD_LDPC_BANK_DEPTH-1:0] written0,
    input  wire [`KPD_LDPC_BANKS*`KPD_LDPC_BANK_DEPTH-1:0] written1,
    input  wire [ `KPD_LDPC_BEAT_LLRS*`KPD_LDPC_ACC_W-1:0] rdata0,
    input  wire [ `KPD_LDPC_BEAT_LLRS*`KPD_LDPC_ACC_W-1:0] rdata1,
    // RAM port of this bank
    output wire                                            ram_en,
    output wire                                            ram_we,
    output wire                                            ram_buf,
    output wire [               `KPD_LDPC_BANK_ADDR_W-1:0] ram_addr,
    output wire [ `KPD_LDPC_BEAT_LLRS*`KPD_LDPC_ACC_W-1:0] ram_wdata,
    // updates queued or in flight per buffer
    output wire [                                     1:0] pending,
    output wire [                                     2:0] queue_level
);

  localparam LANES = `KPD_LDPC_BEAT_LLRS;
  localparam LLR_W = `KPD_LDPC_LLR_W;
  localparam ACC_W = `KPD_LDPC_ACC_W;
  localparam ADDR_W = `KPD_LDPC_BANK_ADDR_W;
  localparam BANKS = `KPD_LDPC_BANKS;
  localparam DATA_W = LANES * LLR_W;
  localparam ENTRY_W = DATA_W + ADDR_W + 1;
  localparam QUEUE_DEPTH_W = 2;
  localparam COUNT_W = 3;

  wire               head_valid;
  wire               head_pop;
  wire [ENTRY_W-1:0] head;
  wire [ENTRY_W-1:0] entry = {s_buf, s_addr, s_data};

  kpd_fifo #(
      .WIDTH  (ENTRY_W),
      .DEPTH_W(QUEUE_DEPTH_W)
  ) u_queue (
      .clk    (clk),
      .rst_n  (rst_n),
      .s_valid(s_valid),
      .s_ready(s_ready),
      .s_data (entry),
      .m_valid(head_valid),
      .m_ready(head_pop),
      .m_data (head),
      .level  (queue_level)
  );

  wire head_buf = head[ENTRY_W-1];
  wire [ADDR_W-1:0] head_addr = head[DATA_W+:ADDR_W];
  wire [DATA_W-1:0] head_data = head[DATA_W-1:0];
  wire head_written = head_buf ? written1[head_addr*BANKS+BANK] : written0[head_addr*BANKS+BANK];

  // read-modify-write in progress
  reg rmw_reg;
  reg hold_buf_reg;
  reg [ADDR_W-1:0] hold_addr_reg;
  reg [DATA_W-1:0] hold_data_reg;

  assign head_pop = head_valid && !rmw_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      rmw_reg <= 1'b0;
    end else begin
      rmw_reg <= head_pop && head_written;
    end
  end

  always @(posedge clk) begin
    if (head_pop) begin
      hold_buf_reg  <= head_buf;
      hold_addr_reg <= head_addr;
      hold_data_reg <= head_data;
    end
  end

  // sum of the stored word and the update, or the update alone
  wire [LANES*ACC_W-1:0] old_word = hold_buf_reg ? rdata1 : rdata0;
  reg [LANES*ACC_W-1:0] write_word;
  integer lane;
  always @* begin
    for (lane = 0; lane < LANES; lane = lane + 1) begin
      if (rmw_reg) begin
        write_word[lane*ACC_W+:ACC_W] = old_word[lane*ACC_W+:ACC_W] +
            {{(ACC_W - LLR_W) {hold_data_reg[lane*LLR_W+LLR_W-1]}}, hold_data_reg[lane*LLR_W+:LLR_W]};
      end else begin
        write_word[lane*ACC_W+:ACC_W] = {
          {(ACC_W - LLR_W) {head_data[lane*LLR_W+LLR_W-1]}}, head_data[lane*LLR_W+:LLR_W]
        };
      end
    end
  end

  assign ram_en = rmw_reg || head_pop;
  assign ram_we = rmw_reg || (head_pop && !head_written);
  assign ram_buf = rmw_reg ? hold_buf_reg : head_buf;
  assign ram_addr = rmw_reg ? hold_addr_reg : head_addr;
  assign ram_wdata = write_word;

  // per-buffer count of updates not yet written
  wire               push = s_valid && s_ready;
  wire               finish = ram_en && ram_we;
  reg  [COUNT_W-1:0] count_reg                 [0:1];

  genvar buffer;
  generate
    for (buffer = 0; buffer < 2; buffer = buffer + 1) begin : g_count
      wire inc = push && (s_buf == buffer);
      wire dec = finish && (ram_buf == buffer);
      always @(posedge clk) begin
        if (!rst_n) begin
          count_reg[buffer] <= {COUNT_W{1'b0}};
        end else if (inc && !dec) begin
          count_reg[buffer] <= count_reg[buffer] + 1'b1;
        end else if (dec && !inc) begin
          count_reg[buffer] <= count_reg[buffer] - 1'b1;
        end
      end
      assign pending[buffer] = (count_reg[buffer] != {COUNT_W{1'b0}});
    end
  endgenerate

endmodule
