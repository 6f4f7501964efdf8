// Job harness: commands of each job to rx, harq and out, their count, flags and order
`include "kpd_ldpc_defs.vh"

module kpd_ldpc_job_props (
    input wire                                      clk,
    input wire                                      rst_n,
    input wire                                      job_valid,
    input wire [               `KPD_LDPC_TAG_W-1:0] job_tag_pick,
    input wire [                `KPD_LDPC_JOBS-1:0] queue_valid,
    input wire [`KPD_LDPC_JOBS*`KPD_LDPC_TAG_W-1:0] queue_tags,
    input wire                                      pkt_valid,
    input wire [               `KPD_LDPC_TAG_W-1:0] pkt_tag,
    input wire                                      rx_end_pick,
    input wire                                      rxc_ready,
    input wire                                      hqc_ready,
    input wire                                      outc_ready
);

  localparam TAG_W = `KPD_LDPC_TAG_W;
  localparam SEQ_W = `KPD_LDPC_SEQ_W;
  localparam C_W = `KPD_LDPC_C_W;
  localparam WORDS_W = `KPD_LDPC_JOB_WORDS_W;

  localparam [1:0] MODE_DECODE = 2'd0;
  localparam [1:0] MODE_DROP = 2'd1;
  localparam [1:0] MODE_MISSING = 2'd2;

  reg [`KPD_LDPC_DESC_W-1:0] job_desc;
  always @* begin
    job_desc = {`KPD_LDPC_DESC_W{1'b0}};
    job_desc[`KPD_LDPC_D_TAG] = job_tag_pick;
    job_desc[`KPD_LDPC_D_WRITE_BACK] = 1'b1;
  end

  wire                        job_ready;
  wire                        rxc_valid;
  wire [ `KPD_LDPC_RXC_W-1:0] rxc_data;
  wire                        hqc_valid;
  wire [ `KPD_LDPC_HQC_W-1:0] hqc_data;
  wire                        outc_valid;
  wire [`KPD_LDPC_OUTC_W-1:0] outc_data;

  kpd_ldpc_job u_job (
      .clk        (clk),
      .rst_n      (rst_n),
      .job_valid  (job_valid),
      .job_ready  (job_ready),
      .job_desc   (job_desc),
      .queue_valid(queue_valid),
      .queue_tags (queue_tags),
      .pkt_valid  (pkt_valid),
      .pkt_tag    (pkt_tag),
      .rxc_valid  (rxc_valid),
      .rxc_ready  (rxc_ready),
      .rxc_data   (rxc_data),
      .hqc_valid  (hqc_valid),
      .hqc_ready  (hqc_ready),
      .hqc_data   (hqc_data),
      .outc_valid (outc_valid),
      .outc_ready (outc_ready),
      .outc_data  (outc_data)
  );

  // stand-in results, read at the hand-over to the issue stage
  wire               prm_take = u_job.prm_take;
  wire [    C_W-1:0] prm_cbs = u_job.prm_cbs;
  wire               prm_error = u_job.prm_error;
  wire [WORDS_W-1:0] prm_words = u_job.prm_job_words;

  // command fields
  wire rx_take = rxc_valid & rxc_ready;
  wire hq_take = hqc_valid & hqc_ready;
  wire out_take = outc_valid & outc_ready;
  wire rx_cb = rxc_data[`KPD_LDPC_RXC_KIND] == `KPD_LDPC_KIND_CB;
  wire [TAG_W-1:0] rx_tag = rxc_data[`KPD_LDPC_RXC_TAG];
  wire rx_first = rxc_data[`KPD_LDPC_RXC_FIRST];
  wire rx_last = rxc_data[`KPD_LDPC_RXC_LAST];
  wire [SEQ_W-1:0] rx_seq = rxc_data[`KPD_LDPC_RXC_CBP] >> 79;
  wire hq_first = hqc_data[`KPD_LDPC_HQC_FIRST];
  wire hq_last = hqc_data[`KPD_LDPC_HQC_LAST];
  wire [WORDS_W-1:0] hq_words = hqc_data[`KPD_LDPC_HQC_JOB_WORDS];
  wire [1:0] out_kind = outc_data[`KPD_LDPC_OUTC_KIND];
  wire [TAG_W-1:0] out_tag = outc_data[`KPD_LDPC_OUTC_TAG];
  wire out_first = outc_data[`KPD_LDPC_OUTC_FIRST];
  wire out_last = outc_data[`KPD_LDPC_OUTC_LAST];
  wire [SEQ_W-1:0] out_seq = outc_data[`KPD_LDPC_OUTC_SEQ];

  // tag of the job held by the derive stage, in pop order
  reg [TAG_W-1:0] pop_tag;
  always @(posedge clk) begin
    if (job_valid & job_ready) pop_tag <= job_tag_pick;
  end

  // the job in the issue stage and what it has sent
  reg               cur_valid;
  reg [  TAG_W-1:0] cur_tag;
  reg [    C_W-1:0] cur_cbs;
  reg               cur_error;
  reg [WORDS_W-1:0] cur_words;
  reg [        1:0] cur_rx;
  reg [        1:0] cur_hq;
  reg [        1:0] cur_out;
  reg               cur_mode_known;
  reg [        1:0] cur_mode;
  reg               saw_own;
  reg               saw_other;
  reg [  SEQ_W-1:0] rx_seq_next;
  reg [  SEQ_W-1:0] out_seq_next;

  wire [1:0] offered_mode = outc_valid ? out_kind : (rxc_valid && !rx_cb) ? MODE_DROP : MODE_DECODE;
  wire [1:0] mode = cur_mode_known ? cur_mode : offered_mode;
  wire any_offer = rxc_valid | hqc_valid | outc_valid;

  // counts the job must have reached when the next one is taken
  wire [1:0] want_rx = (mode == MODE_DECODE) ? cur_cbs[1:0] : (mode == MODE_DROP) ? 2'd1 : 2'd0;
  wire [1:0] want_hq = (mode == MODE_DECODE) ? cur_cbs[1:0] : 2'd0;
  wire [1:0] want_out = (mode == MODE_DECODE) ? cur_cbs[1:0] : 2'd1;

  always @(posedge clk) begin
    if (!rst_n) begin
      cur_valid      <= 1'b0;
      cur_rx         <= 2'd0;
      cur_hq         <= 2'd0;
      cur_out        <= 2'd0;
      cur_mode_known <= 1'b0;
      saw_own        <= 1'b0;
      saw_other      <= 1'b0;
      rx_seq_next    <= '0;
      out_seq_next   <= '0;
    end else begin
      if (prm_take) begin
        cur_valid      <= 1'b1;
        cur_tag        <= pop_tag;
        cur_cbs        <= prm_cbs;
        cur_error      <= prm_error;
        cur_words      <= prm_words;
        cur_rx         <= 2'd0;
        cur_hq         <= 2'd0;
        cur_out        <= 2'd0;
        cur_mode_known <= 1'b0;
        saw_own        <= 1'b0;
        saw_other      <= 1'b0;
      end else begin
        if (rx_take) cur_rx <= cur_rx + 2'd1;
        if (hq_take) cur_hq <= cur_hq + 2'd1;
        if (out_take) cur_out <= cur_out + 2'd1;
        if (any_offer) begin
          cur_mode_known <= 1'b1;
          cur_mode       <= mode;
        end
        if (pkt_valid && pkt_tag == cur_tag) saw_own <= 1'b1;
        if (pkt_valid && pkt_tag != cur_tag) saw_other <= 1'b1;
      end
      if (rx_take && rx_cb) rx_seq_next <= rx_seq_next + 1'b1;
      if (out_take && out_kind == `KPD_LDPC_OUT_CB) out_seq_next <= out_seq_next + 1'b1;
    end
  end

  // rx model: a command binds the packet until a free time after the job's
  // last command, and an unbound beat at the front stays until a command
  reg rx_bound;
  reg rx_done_sent;
  always @(posedge clk) begin
    if (!rst_n) begin
      rx_bound     <= 1'b0;
      rx_done_sent <= 1'b0;
    end else begin
      if (rx_take) begin
        rx_bound     <= 1'b1;
        rx_done_sent <= rx_last | ~rx_cb;
      end else if (rx_bound && rx_done_sent && rx_end_pick) begin
        rx_bound     <= 1'b0;
        rx_done_sent <= 1'b0;
      end
    end
  end

  reg             started = 1'b0;
  reg             prev_rst_n;
  reg             prev_pkt_valid;
  reg [TAG_W-1:0] prev_pkt_tag;
  reg             prev_rx_take;
  always @(posedge clk) begin
    started        <= 1'b1;
    prev_rst_n     <= rst_n;
    prev_pkt_valid <= pkt_valid;
    prev_pkt_tag   <= pkt_tag;
    prev_rx_take   <= rx_take;
  end

  wire env_unbound = !rx_bound || !pkt_valid;
  wire env_front = !(prev_rst_n && prev_pkt_valid && !prev_rx_take) ||
      (pkt_valid && pkt_tag == prev_pkt_tag);

  // rules
  wire rx_rule = !rxc_valid || (cur_valid && rx_tag == cur_tag && saw_own &&
      (rx_cb ? (!cur_error && mode == MODE_DECODE && {7'd0, cur_rx} < cur_cbs &&
                rx_first == (cur_rx == 2'd0) && rx_last == ({7'd0, cur_rx} == cur_cbs - 1'b1) &&
                rx_seq == rx_seq_next) :
               (cur_error && mode == MODE_DROP && cur_rx == 2'd0)));
  wire hq_rule = !hqc_valid || (cur_valid && saw_own && !cur_error && mode == MODE_DECODE &&
      {7'd0, cur_hq} < cur_cbs && hq_first == (cur_hq == 2'd0) &&
      hq_last == ({7'd0, cur_hq} == cur_cbs - 1'b1) && hq_words == cur_words);
  wire out_rule = !outc_valid || (cur_valid && out_tag == cur_tag && out_kind == mode &&
      (out_kind == `KPD_LDPC_OUT_CB ? (saw_own && !cur_error && {7'd0, cur_out} < cur_cbs &&
          out_first == (cur_out == 2'd0) && out_last == ({7'd0, cur_out} == cur_cbs - 1'b1) &&
          out_seq == out_seq_next) :
       out_kind == `KPD_LDPC_OUT_DROP ? (saw_own && cur_error && cur_out == 2'd0) :
       (out_kind == `KPD_LDPC_OUT_MISSING && saw_other && cur_out == 2'd0)));
  wire job_complete = !(prm_take && cur_valid) ||
      (cur_mode_known && cur_rx == want_rx && cur_hq == want_hq && cur_out == want_out);

`ifdef FORMAL
  assume property (@(posedge clk) started || !rst_n);
  m_unbound : assume property (@(posedge clk) !rst_n || env_unbound);
  m_front : assume property (@(posedge clk) !rst_n || env_front);

  a_rx_command : assert property (@(posedge clk) !rst_n || rx_rule);
  a_hq_command : assert property (@(posedge clk) !rst_n || hq_rule);
  a_out_command : assert property (@(posedge clk) !rst_n || out_rule);
  a_job_complete : assert property (@(posedge clk) !rst_n || job_complete);
`else
  m_unbound : assume property (@(posedge clk) disable iff (!rst_n) rx_bound |-> !pkt_valid);
  m_front : assume property (@(posedge clk) disable iff (!rst_n)
      pkt_valid && !rx_take |=> pkt_valid && $stable(pkt_tag));

  a_rx_command : assert property (@(posedge clk) disable iff (!rst_n) rxc_valid |-> rx_rule);
  a_hq_command : assert property (@(posedge clk) disable iff (!rst_n) hqc_valid |-> hq_rule);
  a_out_command : assert property (@(posedge clk) disable iff (!rst_n) outc_valid |-> out_rule);
  a_job_complete : assert property (@(posedge clk) disable iff (!rst_n)
      prm_take && cur_valid |-> cur_mode_known && cur_rx == want_rx && cur_hq == want_hq &&
      cur_out == want_out);
`endif

endmodule
