// Assertions bound into kpd_ldpc_job: handshakes, pairing and per-job command order
`include "kpd_ldpc_defs.vh"

module kpd_ldpc_job_checker (
    input wire                        clk,
    input wire                        rst_n,
    input wire                        job_valid,
    input wire                        job_ready,
    input wire [`KPD_LDPC_DESC_W-1:0] job_desc,
    input wire                        pkt_valid,
    input wire [ `KPD_LDPC_TAG_W-1:0] pkt_tag,
    input wire                        rxc_valid,
    input wire                        rxc_ready,
    input wire [ `KPD_LDPC_RXC_W-1:0] rxc_data,
    input wire                        hqc_valid,
    input wire                        hqc_ready,
    input wire [ `KPD_LDPC_HQC_W-1:0] hqc_data,
    input wire                        outc_valid,
    input wire                        outc_ready,
    input wire [`KPD_LDPC_OUTC_W-1:0] outc_data,
    input wire [                 1:0] issue_state,
    input wire [                 1:0] issue_mode,
    input wire [   `KPD_LDPC_C_W-1:0] issue_cbs,
    input wire [ `KPD_LDPC_TAG_W-1:0] issue_tag,
    input wire                        pair_take,
    input wire                        pair_match,
    input wire                        pair_missing
);

  localparam C_W = `KPD_LDPC_C_W;
  localparam SEQ_W = `KPD_LDPC_SEQ_W;
  localparam [1:0] ST_ISSUE = 2'd2;
  localparam [1:0] MODE_DECODE = 2'd0;
  localparam [1:0] MODE_DROP = 2'd1;
  localparam [1:0] MODE_MISSING = 2'd2;

  wire rx_take = rxc_valid && rxc_ready;
  wire hq_take = hqc_valid && hqc_ready;
  wire out_take = outc_valid && outc_ready;

  wire rx_cb = rxc_data[`KPD_LDPC_RXC_KIND] == `KPD_LDPC_KIND_CB;
  wire rx_first = rxc_data[`KPD_LDPC_RXC_FIRST];
  wire rx_last = rxc_data[`KPD_LDPC_RXC_LAST];
  wire [`KPD_LDPC_CBP_W-1:0] rx_params = rxc_data[`KPD_LDPC_RXC_CBP];
  wire [SEQ_W-1:0] rx_seq = rx_params[`KPD_LDPC_P_SEQ];
  wire hq_first = hqc_data[`KPD_LDPC_HQC_FIRST];
  wire hq_last = hqc_data[`KPD_LDPC_HQC_LAST];
  wire [1:0] out_kind = outc_data[`KPD_LDPC_OUTC_KIND];
  wire out_first = outc_data[`KPD_LDPC_OUTC_FIRST];
  wire out_last = outc_data[`KPD_LDPC_OUTC_LAST];
  wire [SEQ_W-1:0] out_seq = outc_data[`KPD_LDPC_OUTC_SEQ];
  wire [C_W-1:0] out_cbs = outc_data[`KPD_LDPC_OUTC_CBS];

  // commands taken since the job was paired, and the next sequence numbers
  reg [C_W-1:0] rx_count;
  reg [C_W-1:0] hq_count;
  reg [C_W-1:0] out_count;
  reg [SEQ_W-1:0] rx_seq_next;
  reg [SEQ_W-1:0] out_seq_next;
  wire [C_W-1:0] rx_expected = issue_mode == MODE_DECODE ? issue_cbs :
      (issue_mode == MODE_DROP ? 9'd1 : 9'd0);
  wire [C_W-1:0] hq_expected = issue_mode == MODE_DECODE ? issue_cbs : 9'd0;
  wire [C_W-1:0] out_expected = issue_mode == MODE_DECODE ? issue_cbs : 9'd1;
  wire issue_done = issue_state == ST_ISSUE && !rxc_valid && !hqc_valid && !outc_valid;

  always @(posedge clk) begin
    if (!rst_n) begin
      rx_count     <= {C_W{1'b0}};
      hq_count     <= {C_W{1'b0}};
      out_count    <= {C_W{1'b0}};
      rx_seq_next  <= {SEQ_W{1'b0}};
      out_seq_next <= {SEQ_W{1'b0}};
    end else begin
      if (pair_take) begin
        rx_count  <= {C_W{1'b0}};
        hq_count  <= {C_W{1'b0}};
        out_count <= {C_W{1'b0}};
      end else begin
        if (rx_take) rx_count <= rx_count + 1'b1;
        if (hq_take) hq_count <= hq_count + 1'b1;
        if (out_take) out_count <= out_count + 1'b1;
      end
      if (rx_take && rx_cb) rx_seq_next <= rx_seq + 1'b1;
      if (out_take && out_kind == `KPD_LDPC_OUT_CB) out_seq_next <= out_seq + 1'b1;
    end
  end

  // handshakes
  // job_valid falls with CTRL.ENABLE, so only the head's payload must hold
  a_job_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      job_valid && !job_ready ##1 job_valid |-> $stable(
      job_desc
  ))
  else $error("job descriptor changed while waiting");

  a_rx_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      rxc_valid && !rxc_ready |=> rxc_valid && $stable(
      rxc_data
  ))
  else $error("rx command changed or withdrawn while waiting");

  a_hq_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      hqc_valid && !hqc_ready |=> hqc_valid && $stable(
      hqc_data
  ))
  else $error("harq command changed or withdrawn while waiting");

  a_out_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      outc_valid && !outc_ready |=> outc_valid && $stable(
      outc_data
  ))
  else $error("out command changed or withdrawn while waiting");

  // from the second cycle of reset on, once the synchronous reset has acted
  a_quiet_in_reset :
  assert property (@(posedge clk)
      !rst_n ##1 !rst_n |-> !job_ready && !rxc_valid && !hqc_valid && !outc_valid)
  else $error("port active in reset");

  // pairing
  a_match_has_packet :
  assert property (@(posedge clk) disable iff (!rst_n) pair_take && pair_match |-> $past(
      pkt_valid
  ) && $past(
      pkt_tag
  ) == issue_tag)
  else $error("job paired without its packet at the front");

  a_missing_has_other_packet :
  assert property (@(posedge clk) disable iff (!rst_n) pair_take && pair_missing |-> $past(
      pkt_valid
  ) && $past(
      pkt_tag
  ) != issue_tag)
  else $error("job closed as missing without another packet at the front");

  a_commands_after_pairing :
  assert property (@(posedge clk) disable iff (!rst_n)
      rxc_valid || hqc_valid || outc_valid |-> issue_state == ST_ISSUE)
  else $error("command offered before the job was paired");

  a_missing_out_only :
  assert property (@(posedge clk) disable iff (!rst_n)
      issue_state == ST_ISSUE && issue_mode == MODE_MISSING |->
      !rxc_valid && !hqc_valid && (!outc_valid || out_kind == `KPD_LDPC_OUT_MISSING))
  else $error("missing job sent a command other than out MISSING");

  a_drop_no_harq :
  assert property (@(posedge clk) disable iff (!rst_n)
      issue_state == ST_ISSUE && issue_mode == MODE_DROP |->
      !hqc_valid && (!rxc_valid || !rx_cb) && (!outc_valid || out_kind == `KPD_LDPC_OUT_DROP))
  else $error("dropped job sent a CB command");

  // CB order, first and last flags
  a_rx_first :
  assert property (@(posedge clk) disable iff (!rst_n)
      rxc_valid |-> rx_first == (rx_count == 9'd0) && rx_last == (rx_count + 1'b1 == rx_expected))
  else $error("rx first or last flag out of place");

  a_hq_first :
  assert property (@(posedge clk) disable iff (!rst_n)
      hqc_valid |-> hq_first == (hq_count == 9'd0) && hq_last == (hq_count + 1'b1 == hq_expected))
  else $error("harq first or last flag out of place");

  a_out_first :
  assert property (@(posedge clk) disable iff (!rst_n)
      outc_valid |-> out_first == (out_count == 9'd0) &&
      out_last == (out_count + 1'b1 == out_expected))
  else $error("out first or last flag out of place");

  a_out_cbs :
  assert property (@(posedge clk) disable iff (!rst_n)
      outc_valid && out_kind == `KPD_LDPC_OUT_CB |-> out_cbs == issue_cbs)
  else $error("out CB command with a C other than the job's");

  a_tags :
  assert property (@(posedge clk) disable iff (!rst_n)
      rxc_valid |-> rxc_data[`KPD_LDPC_RXC_TAG] == issue_tag)
  else $error("rx command with another job's tag");

  a_out_tags :
  assert property (@(posedge clk) disable iff (!rst_n)
      outc_valid |-> outc_data[`KPD_LDPC_OUTC_TAG] == issue_tag)
  else $error("out command with another job's tag");

  // every destination has all of its commands before the next job
  a_counts_per_job :
  assert property (@(posedge clk) disable iff (!rst_n)
      issue_done |-> rx_count == rx_expected && hq_count == hq_expected &&
      out_count == out_expected)
  else $error("job finished with a command count other than C at a destination");

  // sequence numbers count every decoded CB
  a_rx_seq :
  assert property (@(posedge clk) disable iff (!rst_n) rxc_valid && rx_cb |-> rx_seq == rx_seq_next)
  else $error("rx sequence number skipped");

  a_out_seq :
  assert property (@(posedge clk) disable iff (!rst_n)
      outc_valid && out_kind == `KPD_LDPC_OUT_CB |-> out_seq == out_seq_next)
  else $error("out sequence number skipped");

endmodule

bind kpd_ldpc_job kpd_ldpc_job_checker u_kpd_ldpc_job_checker (
    .clk         (clk),
    .rst_n       (rst_n),
    .job_valid   (job_valid),
    .job_ready   (job_ready),
    .job_desc    (job_desc),
    .pkt_valid   (pkt_valid),
    .pkt_tag     (pkt_tag),
    .rxc_valid   (rxc_valid),
    .rxc_ready   (rxc_ready),
    .rxc_data    (rxc_data),
    .hqc_valid   (hqc_valid),
    .hqc_ready   (hqc_ready),
    .hqc_data    (hqc_data),
    .outc_valid  (outc_valid),
    .outc_ready  (outc_ready),
    .outc_data   (outc_data),
    .issue_state (state_reg),
    .issue_mode  (mode_reg),
    .issue_cbs   (cbs_reg),
    .issue_tag   (desc_reg[`KPD_LDPC_D_TAG]),
    .pair_take   (pair_take),
    .pair_match  (match_reg),
    .pair_missing(missing_reg)
);
