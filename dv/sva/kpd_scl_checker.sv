// Handshake and ordering checks for the list-decoder dispatcher
`include "kpd_defs.vh"

module kpd_scl_checker (
    input logic                                         clk,
    input logic                                         rst_n,
    input logic                                         s_valid,
    input logic                                         s_ready,
    input logic [`KPD_LLRS_PER_BEAT*`KPD_CH_LLR_W-1:0] s_llr,
    input logic [              `KPD_LLRS_PER_BEAT-1:0] s_frozen,
    input logic                                         s_first,
    input logic                                         s_last,
    input logic [                     `KPD_NLOG_W-1:0] s_nlog,
    input logic [                        `KPD_K_W-1:0] s_k,
    input logic [                      `KPD_SEQ_W-1:0] s_seq,
    input logic                                         m_valid,
    input logic                                         m_ready,
    input logic [                        `KPD_KMAX-1:0] m_bits,
    input logic [                        `KPD_PM_W-1:0] m_pm,
    input logic                                         m_last,
    input logic [                      `KPD_SEQ_W-1:0] m_seq,
    input logic [                        `KPD_K_W-1:0] m_k
);

  localparam ORDER_DEPTH = 8;
  localparam ORDER_W = 3;

  // payload held while a beat waits
  a_input_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
    s_valid && !s_ready |=> s_valid && $stable({s_llr, s_frozen, s_first, s_last, s_nlog, s_k, s_seq}))
  else $error("input beat changed or withdrawn before it was taken");

  a_output_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
    m_valid && !m_ready |=> m_valid && $stable({m_bits, m_pm, m_last, m_seq, m_k}))
  else $error("path beat changed or withdrawn before it was taken");

  // eight paths a decode
  logic [3:0] path_count;
  always_ff @(posedge clk) begin
    if (!rst_n) path_count <= '0;
    else if (m_valid && m_ready) path_count <= m_last ? '0 : path_count + 1'b1;
  end

  a_eight_paths :
  assert property (@(posedge clk) disable iff (!rst_n)
    m_valid && m_ready |-> (m_last == (path_count == 4'd7)) && (path_count < 4'd8))
  else $error("a decode did not give exactly eight paths");

  // decodes leave in the order they arrived
  logic [`KPD_SEQ_W-1:0] order_seq[0:ORDER_DEPTH-1];
  logic [`KPD_K_W-1:0] order_k[0:ORDER_DEPTH-1];
  logic [ORDER_W-1:0] order_wr;
  logic [ORDER_W-1:0] order_rd;
  logic [ORDER_W:0] order_count;
  logic order_push;
  logic order_pop;

  assign order_push = s_valid && s_ready && s_first;
  assign order_pop = m_valid && m_ready && m_last;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      order_wr <= '0;
      order_rd <= '0;
      order_count <= '0;
    end else begin
      if (order_push) begin
        order_seq[order_wr] <= s_seq;
        order_k[order_wr] <= s_k;
        order_wr <= order_wr + 1'b1;
      end
      if (order_pop) order_rd <= order_rd + 1'b1;
      order_count <= order_count + order_push - order_pop;
    end
  end

  a_sequence_order :
  assert property (@(posedge clk) disable iff (!rst_n)
    m_valid && m_ready |-> (order_count != 0) && (m_seq == order_seq[order_rd]) && (m_k == order_k[order_rd]))
  else $error("path beat out of sequence order");

  a_order_room :
  assert property (@(posedge clk) disable iff (!rst_n) order_count <= ORDER_DEPTH)
  else $error("more decodes in flight than the checker tracks");

endmodule

bind kpd_scl kpd_scl_checker u_kpd_scl_checker (
    .clk     (clk),
    .rst_n   (rst_n),
    .s_valid (s_valid),
    .s_ready (s_ready),
    .s_llr   (s_llr),
    .s_frozen(s_frozen),
    .s_first (s_first),
    .s_last  (s_last),
    .s_nlog  (s_nlog),
    .s_k     (s_k),
    .s_seq   (s_seq),
    .m_valid (m_valid),
    .m_ready (m_ready),
    .m_bits  (m_bits),
    .m_pm    (m_pm),
    .m_last  (m_last),
    .m_seq   (m_seq),
    .m_k     (m_k)
);

// Node walk checks inside one decoder
module kpd_scl_dec_checker (
    input logic                clk,
    input logic                rst_n,
    input logic                select_step,
    input logic [         3:0] split,
    input logic [         3:0] split_limit,
    input logic                final_rank,
    input logic                final_state,
    input logic [         2:0] node_kind,
    input logic [`KPD_K_W-1:0] info_count,
    input logic [`KPD_NLOG_W-1:0] nlog,
    input logic [`KPD_NMAX-1:0] frozen
);

  // information leaves of the code in use
  logic [`KPD_K_W-1:0] info_leaves;
  always_comb begin
    info_leaves = '0;
    for (int leaf = 0; leaf < `KPD_NMAX; leaf++) begin
      if (leaf < (1 << nlog) && !frozen[leaf]) info_leaves = info_leaves + 1'b1;
    end
  end

  a_split_limit :
  assert property (@(posedge clk) disable iff (!rst_n) select_step |-> split <= split_limit)
  else $error("node split %0d past its last split %0d", split, split_limit);

  a_node_kind :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(node_kind))
  else $error("more than one node kind flag set");

  a_final_rank :
  assert property (@(posedge clk) disable iff (!rst_n) final_rank == final_state)
  else $error("final ranking flag out of step with the sequencer");

  // every path holds one decision per information leaf when the ranking starts
  a_info_count :
  assert property (@(posedge clk) disable iff (!rst_n) final_rank |-> info_count == info_leaves)
  else $error("decode ended with %0d decisions for %0d information leaves", info_count, info_leaves);

endmodule

bind kpd_scl_dec kpd_scl_dec_checker u_kpd_scl_dec_checker (
    .clk        (clk),
    .rst_n      (rst_n),
    .select_step(select_step),
    .split      (split_reg),
    .split_limit(split_limit),
    .final_rank (final_rank_reg),
    .final_state(state_reg == ST_FRANK),
    .node_kind  ({node_rate1_reg, node_rep_reg, node_spc_reg}),
    .info_count (info_count_reg),
    .nlog       (nlog_reg),
    .frozen     (frozen)
);
