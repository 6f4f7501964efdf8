// Status beats of kpd_ldpc_out
//
// Entries arrive in command order. The completion reports of rx and harq are
// taken as soon as they come and queued, so neither unit waits for out. The
// head entry is posted once its job's reports are queued and, for a decoded
// job, once its last data beat has been accepted.
`include "kpd_ldpc_defs.vh"

module kpd_ldpc_out_status #(
    parameter ENTRY_DEPTH_W  = 2,
    parameter REPORT_DEPTH_W = 2
) (
    input  wire                         clk,
    input  wire                         rst_n,
    // entries
    input  wire                         entry_valid,
    input  wire [                  1:0] entry_kind,
    input  wire [  `KPD_LDPC_TAG_W-1:0] entry_tag,
    input  wire                         entry_tb_fail,
    input  wire [    `KPD_LDPC_C_W-1:0] entry_cbs,
    input  wire [    `KPD_LDPC_C_W-1:0] entry_cb_fails,
    input  wire [ `KPD_LDPC_WORD_W-1:0] entry_stored_len,
    input  wire [`KPD_LDPC_ITERS_W-1:0] entry_iters,
    output wire                         entry_done,
    // last beats accepted on the TB stream
    input  wire                         tb_last_done,
    // completion reports
    input  wire                         rx_done_valid,
    output wire                         rx_done_ready,
    input  wire                         rx_done_short,
    input  wire                         rx_done_long,
    input  wire                         hq_done_valid,
    output wire                         hq_done_ready,
    input  wire                         hq_done_read_error,
    input  wire                         hq_done_write_error,
    // status stream
    output wire                         m_axis_sts_tvalid,
    input  wire                         m_axis_sts_tready,
    output wire [  `KPD_LDPC_STS_W-1:0] m_axis_sts_tdata
);

  localparam TAG_W = `KPD_LDPC_TAG_W;
  localparam C_W = `KPD_LDPC_C_W;
  localparam LEN_W = `KPD_LDPC_WORD_W;
  localparam ITERS_W = `KPD_LDPC_ITERS_W;
  localparam STS_W = `KPD_LDPC_STS_W;
  localparam ENTRY_W = 2 + TAG_W + 1 + 2 * C_W + LEN_W + ITERS_W;
  localparam LASTS_W = ENTRY_DEPTH_W + 2;
  localparam SPARE_LSB = 60;

  // entry fields, kind in the lowest bits
  localparam KIND_LSB = 0;
  localparam TAG_LSB = 2;
  localparam FAIL_BIT = TAG_LSB + TAG_W;
  localparam CBS_LSB = FAIL_BIT + 1;
  localparam FAILS_LSB = CBS_LSB + C_W;
  localparam LEN_LSB = FAILS_LSB + C_W;
  localparam ITERS_LSB = LEN_LSB + LEN_W;

  // queue levels, read only by the bound checker
  /* verilator lint_off UNUSEDSIGNAL */
  wire                    entry_room;
  wire [ ENTRY_DEPTH_W:0] entry_level;
  wire [REPORT_DEPTH_W:0] rx_level;
  wire [REPORT_DEPTH_W:0] hq_level;
  /* verilator lint_on UNUSEDSIGNAL */

  // queues
  wire                    head_valid;
  wire [     ENTRY_W-1:0] head;
  wire                    rx_valid;
  wire [             1:0] rx_flags;
  wire                    hq_valid;
  wire [             1:0] hq_flags;

  // head entry
  wire [             1:0] head_kind;
  wire                    head_decoded;
  wire                    head_drop;
  wire                    head_missing;
  wire                    head_ready;
  wire                    post;

  // last beats accepted and not yet matched by a status
  reg  [     LASTS_W-1:0] lasts_reg;

  // status register
  reg                     sts_valid_reg;
  reg  [       STS_W-1:0] sts_data_reg;
  wire [       STS_W-1:0] sts_data;

  // queues
  kpd_fifo #(
      .WIDTH  (ENTRY_W),
      .DEPTH_W(ENTRY_DEPTH_W)
  ) u_entry_fifo (
      .clk(clk),
      .rst_n(rst_n),
      .s_valid(entry_valid),
      .s_ready(entry_room),
      .s_data({
        entry_iters,
        entry_stored_len,
        entry_cb_fails,
        entry_cbs,
        entry_tb_fail,
        entry_tag,
        entry_kind
      }),
      .m_valid(head_valid),
      .m_ready(post),
      .m_data(head),
      .level(entry_level)
  );

  kpd_fifo #(
      .WIDTH  (2),
      .DEPTH_W(REPORT_DEPTH_W)
  ) u_rx_fifo (
      .clk    (clk),
      .rst_n  (rst_n),
      .s_valid(rx_done_valid),
      .s_ready(rx_done_ready),
      .s_data ({rx_done_long, rx_done_short}),
      .m_valid(rx_valid),
      .m_ready(post & (head_decoded | head_drop)),
      .m_data (rx_flags),
      .level  (rx_level)
  );

  kpd_fifo #(
      .WIDTH  (2),
      .DEPTH_W(REPORT_DEPTH_W)
  ) u_hq_fifo (
      .clk    (clk),
      .rst_n  (rst_n),
      .s_valid(hq_done_valid),
      .s_ready(hq_done_ready),
      .s_data ({hq_done_write_error, hq_done_read_error}),
      .m_valid(hq_valid),
      .m_ready(post & head_decoded),
      .m_data (hq_flags),
      .level  (hq_level)
  );

  // head entry, an unknown kind is closed like a missing job
  assign head_kind = head[KIND_LSB+:2];
  assign head_decoded = head_kind == `KPD_LDPC_OUT_CB;
  assign head_drop = head_kind == `KPD_LDPC_OUT_DROP;
  assign head_missing = ~head_decoded & ~head_drop;
  assign head_ready   = head_missing | (head_drop & rx_valid) |
      (head_decoded & rx_valid & hq_valid & (lasts_reg != {LASTS_W{1'b0}}));
  assign post = head_valid & head_ready & (~sts_valid_reg | m_axis_sts_tready);
  assign entry_done = post;

  always @(posedge clk) begin
    if (!rst_n) begin
      lasts_reg <= {LASTS_W{1'b0}};
    end else begin
      lasts_reg <= lasts_reg + {{(LASTS_W - 1) {1'b0}}, tb_last_done} -
          {{(LASTS_W - 1) {1'b0}}, post & head_decoded};
    end
  end

  // status beat
  assign sts_data[`KPD_LDPC_S_TAG] = head[TAG_LSB+:TAG_W];
  assign sts_data[`KPD_LDPC_S_TB_CRC_FAIL] = head_decoded & head[FAIL_BIT];
  assign sts_data[`KPD_LDPC_S_DESC_ERROR] = head_drop;
  assign sts_data[`KPD_LDPC_S_MISSING] = head_missing;
  assign sts_data[`KPD_LDPC_S_SHORT] = ~head_missing & rx_flags[0];
  assign sts_data[`KPD_LDPC_S_LONG] = ~head_missing & rx_flags[1];
  assign sts_data[`KPD_LDPC_S_READ_ERROR] = head_decoded & hq_flags[0];
  assign sts_data[`KPD_LDPC_S_WRITE_ERROR] = head_decoded & hq_flags[1];
  assign sts_data[`KPD_LDPC_S_DECODED] = head_decoded;
  assign sts_data[`KPD_LDPC_S_CBS] = head_decoded ? head[CBS_LSB+:C_W] : {C_W{1'b0}};
  assign sts_data[`KPD_LDPC_S_CB_FAILS] = head_decoded ? head[FAILS_LSB+:C_W] : {C_W{1'b0}};
  assign sts_data[`KPD_LDPC_S_STORED_LEN] = head[LEN_LSB+:LEN_W];
  assign sts_data[`KPD_LDPC_S_ITERATIONS]  = head_decoded ? head[ITERS_LSB+:ITERS_W] :
      {ITERS_W{1'b0}};
  assign sts_data[STS_W-1:SPARE_LSB] = {(STS_W - SPARE_LSB) {1'b0}};

  always @(posedge clk) begin
    if (!rst_n) begin
      sts_valid_reg <= 1'b0;
    end else if (post) begin
      sts_valid_reg <= 1'b1;
    end else if (m_axis_sts_tready) begin
      sts_valid_reg <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if (post) sts_data_reg <= sts_data;
  end

  assign m_axis_sts_tvalid = sts_valid_reg;
  assign m_axis_sts_tdata  = sts_data_reg;

endmodule
