// kpd_ldpc_core bound checker
//
// Handshakes of the cb, ld and hd interfaces, the column scoreboard (no
// APP read of a column whose write is pending unless that write is
// forwarded), the V2C store depth, the row queue depth, hd_valid held
// until hd_release, and the iteration count within MAX_ITER.
`include "kpd_ldpc_defs.vh"

module kpd_ldpc_core_checker (
    input wire                         clk,
    input wire                         rst_n,
    input wire                         cb_valid,
    input wire                         cb_ready,
    input wire [  `KPD_LDPC_CBP_W-1:0] cb_params,
    input wire                         ld_en,
    input wire                         ld_done,
    input wire                         hd_valid,
    input wire [  `KPD_LDPC_SEQ_W-1:0] hd_seq,
    input wire [ `KPD_LDPC_ITER_W-1:0] hd_iters,
    input wire                         hd_rd_en,
    input wire                         hd_release,
    // internals
    input wire                         app_rd_en,
    input wire [                  1:0] app_rd_cnt,
    input wire                         fwd_ws,
    input wire                         fwd_pws,
    input wire                         v2c_wr,
    input wire                         v2c_rd,
    input wire [                  2:0] rq_cnt,
    input wire [                  5:0] iter,
    input wire [                  5:0] max_iter,
    input wire                         load_busy
);

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  // ---------------------------------------------------------- cb
  // environment: a CB offer is held until taken
  a_cb_hold: assert property (cb_valid && !cb_ready |=> cb_valid && $stable(cb_params));
  // one CB at a time: after a take, not ready until the CB is done
  a_cb_take: assert property (cb_valid && cb_ready |=> !cb_ready);
  a_cb_reset: assert property (@(posedge clk) !rst_n |-> !cb_ready);

  // ---------------------------------------------------------- ld
  reg loading;
  always @(posedge clk) begin
    if (!rst_n) loading <= 1'b0;
    else if (cb_valid && cb_ready) loading <= 1'b1;
    else if (ld_done) loading <= 1'b0;
  end
  a_ld_en_in_cb: assert property (ld_en |-> loading);
  a_ld_done_pulse: assert property (ld_done |=> !ld_done);
  a_ld_done_in_cb: assert property (ld_done |-> loading && !ld_en);

  // ---------------------------------------------------------- hd
  a_hd_stable: assert property (hd_valid && !hd_release |=>
                                hd_valid && $stable(hd_seq) && $stable(hd_iters));
  a_hd_release: assert property (hd_release |-> hd_valid);      // environment
  a_hd_rd: assert property (hd_rd_en |-> hd_valid);              // environment
  a_hd_iters: assert property (hd_valid |-> hd_iters != 0);

  // ---------------------------------------------------------- scoreboard
  a_scoreboard: assert property (app_rd_en |->
                                 (app_rd_cnt == 2'd0) ||
                                 (app_rd_cnt == 2'd1 && (fwd_ws || fwd_pws)));

  // ---------------------------------------------------------- V2C store depth
  integer live;
  always @(posedge clk) begin
    if (!rst_n || (cb_valid && cb_ready)) live <= 0;
    else live <= live + (v2c_wr ? 1 : 0) - (v2c_rd ? 1 : 0);
  end
  a_v2c_depth: assert property (live <= 64 && live >= 0);
  a_v2c_rd: assert property (v2c_rd |-> live > 0);
  a_rq_depth: assert property (rq_cnt <= 3'd4);

  // ---------------------------------------------------------- iterations
  a_iter: assert property (iter <= max_iter);
  a_hd_iter_max: assert property ($rose(hd_valid) |-> hd_iters <= max_iter && hd_iters == iter);

endmodule

bind kpd_ldpc_core kpd_ldpc_core_checker u_kpd_ldpc_core_checker (
    .clk       (clk),
    .rst_n     (rst_n),
    .cb_valid  (cb_valid),
    .cb_ready  (cb_ready),
    .cb_params (cb_params),
    .ld_en     (ld_en),
    .ld_done   (ld_done),
    .hd_valid  (hd_valid),
    .hd_seq    (hd_seq),
    .hd_iters  (hd_iters),
    .hd_rd_en  (hd_rd_en),
    .hd_release(hd_release),
    .app_rd_en (i_go),
    .app_rd_cnt(i_cnt),
    .fwd_ws    (fwd_ws),
    .fwd_pws   (fwd_pws),
    .v2c_wr    (s5_edge),
    .v2c_rd    (w0_go),
    .rq_cnt    (rq_cnt),
    .iter      (iter),
    .max_iter  (p_max_iter),
    .load_busy (load_busy)
);
