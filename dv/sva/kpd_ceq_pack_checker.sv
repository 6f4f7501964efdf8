// Assertions bound into kpd_ceq_pack: LLR stream, FIFO levels, token order and credits
`include "kpd_ceq_defs.vh"

module kpd_ceq_pack_checker (
    input wire                             clk,
    input wire                             rst_n,
    input wire                             eq_valid,
    input wire                             eq_marker,
    input wire                             eq_zero_valid,
    input wire [       `KPD_CEQ_PRB_W-1:0] eq_prb,
    input wire [     `KPD_CEQ_GROUP_W-1:0] eq_group,
    input wire                             eq_run_end,
    input wire                             eq_adjacent,
    input wire                             eq_tlast,
    input wire [    `KPD_CEQ_CREDIT_W-1:0] eq_credit,
    input wire                             m_axis_llr_tvalid,
    input wire                             m_axis_llr_tready,
    input wire [ `KPD_CEQ_LLR_TDATA_W-1:0] m_axis_llr_tdata,
    input wire [ `KPD_CEQ_LLR_TUSER_W-1:0] m_axis_llr_tuser,
    input wire                             m_axis_llr_tlast,
    input wire [`KPD_CEQ_CREDIT_CNT_W-1:0] credit_return,
    input wire [                      2:0] fill_count,
    input wire [                      1:0] started,
    input wire                             emit_first,
    input wire                             emit_second,
    input wire [                      2:0] write_buffer_count,
    input wire [                      1:0] push_count,
    input wire                             write_buffer_pop,
    input wire [                      2:0] read_buffer_count,
    input wire                             read_buffer_push,
    input wire                             read_buffer_pop,
    input wire [   `KPD_CEQ_FIFO_ADDR_W:0] ram_count,
    input wire                             do_write,
    input wire                             do_read,
    input wire                             do_skip
);

  localparam WRITE_BUFFER_DEPTH = 4;
  localparam READ_BUFFER_DEPTH = 4;
  localparam DEPTH = `KPD_CEQ_FIFO_DEPTH;

  wire [3:0] nre = m_axis_llr_tuser[`KPD_CEQ_LU_NRE];
  wire [3:0] re = m_axis_llr_tuser[`KPD_CEQ_LU_RE];
  wire handshake = m_axis_llr_tvalid && m_axis_llr_tready;
  wire group_token = eq_valid && !eq_marker;

  // beats held in the unit, a zero-REG entry counts as its two beats
  int beats_in;
  int occupancy;
  int run_balance;
  bit follow_group;
  bit [1:0] expect_group;
  bit [`KPD_CEQ_PRB_W-1:0] expect_prb;

  always_comb begin
    beats_in = 0;
    if (emit_first) beats_in += (eq_valid && eq_marker) ? 2 : 1;
    if (emit_second) beats_in += 1;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      occupancy    <= 0;
      run_balance  <= 0;
      follow_group <= 1'b0;
    end else begin
      occupancy <= occupancy + beats_in - (handshake ? 1 : 0);
      if (group_token) begin
        run_balance  <= eq_run_end ? 0 : run_balance + int'(eq_credit) - int'(started);
        follow_group <= !eq_run_end && !(eq_group == 2'd2 && !eq_adjacent);
        expect_group <= (eq_group == 2'd2) ? 2'd0 : eq_group + 2'd1;
        expect_prb   <= (eq_group == 2'd2) ? eq_prb + 1'b1 : eq_prb;
      end else if (eq_valid) begin
        follow_group <= 1'b0;
      end
    end
  end

  // LLR stream
  a_tvalid_low_in_reset :
  assert property (@(posedge clk) !rst_n |-> !m_axis_llr_tvalid)
  else $error("m_axis_llr_tvalid high while rst_n is low");

  a_stream_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_axis_llr_tvalid && !m_axis_llr_tready |=> m_axis_llr_tvalid &&
      $stable(m_axis_llr_tdata) && $stable(m_axis_llr_tuser) && $stable(m_axis_llr_tlast))
  else $error("LLR beat changed or withdrawn before it was taken");

  a_nre_range :
  assert property (@(posedge clk) disable iff (!rst_n) m_axis_llr_tvalid |-> nre >= 4'd1 && nre <= 4'd8)
  else $error("nre %0d outside 1 to 8", nre);

  a_re_range :
  assert property (@(posedge clk) disable iff (!rst_n) m_axis_llr_tvalid |-> re <= 4'd8)
  else $error("re %0d outside 0 to 8", re);

  a_unused_llrs_zero :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_axis_llr_tvalid && nre < 4'd8 |-> (m_axis_llr_tdata >> (12 * nre)) == '0)
  else $error("LLRs past 2 nre are not zero");

  // FIFO
  a_fifo_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n) occupancy + beats_in <= DEPTH)
  else $error("output FIFO overflow, %0d beats", occupancy + beats_in);

  a_fifo_no_underflow :
  assert property (@(posedge clk) disable iff (!rst_n) handshake |-> occupancy > 0)
  else $error("beat sent from an empty FIFO");

  a_write_buffer_room :
  assert property (@(posedge clk) disable iff (!rst_n)
      int'(write_buffer_count) + int'(push_count) - (write_buffer_pop ? 1 : 0) <= WRITE_BUFFER_DEPTH)
  else $error("write buffer overflow");

  a_write_buffer_pop :
  assert property (@(posedge clk) disable iff (!rst_n) write_buffer_pop |-> write_buffer_count != 0)
  else $error("write buffer underflow");

  a_read_buffer_room :
  assert property (@(posedge clk) disable iff (!rst_n)
      int'(read_buffer_count) + (read_buffer_push ? 1 : 0) - (read_buffer_pop ? 1 : 0) <= READ_BUFFER_DEPTH)
  else $error("read buffer overflow");

  a_read_buffer_pop :
  assert property (@(posedge clk) disable iff (!rst_n) read_buffer_pop |-> read_buffer_count != 0)
  else $error("read buffer underflow");

  a_ram_room :
  assert property (@(posedge clk) disable iff (!rst_n) do_write |-> ram_count < DEPTH)
  else $error("RAM section overflow");

  a_ram_read_data :
  assert property (@(posedge clk) disable iff (!rst_n) do_read |-> ram_count != 0)
  else $error("RAM section read while empty");

  a_one_ram_access :
  assert property (@(posedge clk) disable iff (!rst_n) !(do_write && do_read))
  else $error("read and write on the single RAM port");

  a_skip_only_when_empty :
  assert property (@(posedge clk) disable iff (!rst_n) do_skip |-> ram_count == 0)
  else $error("beat skipped the RAM past older beats");

  // tokens as the input releases them
  a_group_follows :
  assert property (@(posedge clk) disable iff (!rst_n)
      eq_valid && follow_group |-> !eq_marker && eq_group == expect_group && eq_prb == expect_prb)
  else $error("token out of order inside a run");

  a_run_starts_at_group_0 :
  assert property (@(posedge clk) disable iff (!rst_n)
      group_token && !follow_group |-> eq_group == 2'd0)
  else $error("run or PRB starts at group %0d", eq_group);

  a_run_end_on_group_2 :
  assert property (@(posedge clk) disable iff (!rst_n)
      group_token && (eq_run_end || eq_tlast) |-> eq_group == 2'd2)
  else $error("run end or tlast on group %0d", eq_group);

  a_marker_between_runs :
  assert property (@(posedge clk) disable iff (!rst_n)
      eq_valid && eq_marker |-> fill_count == 3'd0 && eq_credit == 2'd2)
  else $error("close marker inside a run or without its two credits");

  // credits
  a_token_credit :
  assert property (@(posedge clk) disable iff (!rst_n) eq_valid |-> eq_credit >= started)
  else $error("token starts %0d beats with %0d credits", started, eq_credit);

  a_run_credit :
  assert property (@(posedge clk) disable iff (!rst_n)
      group_token |-> run_balance + int'(eq_credit) - int'(started) >= 0)
  else $error("run produced more beats than it carried credits");

  a_credit_bounded :
  assert property (@(posedge clk) disable iff (!rst_n) credit_return <= 8'd4)
  else $error("credit return of %0d in one cycle", credit_return);

  // the stream carries every case the FIFO arbitrates between
  c_ram_used :
  cover property (@(posedge clk) disable iff (!rst_n) do_write);
  c_two_entries :
  cover property (@(posedge clk) disable iff (!rst_n) emit_first && emit_second);
  c_zero_reg :
  cover property (@(posedge clk) disable iff (!rst_n) handshake && m_axis_llr_tlast && nre == 4'd1);

endmodule

bind kpd_ceq_pack kpd_ceq_pack_checker u_kpd_ceq_pack_checker (
    .clk               (clk),
    .rst_n             (rst_n),
    .eq_valid          (eq_valid),
    .eq_marker         (eq_marker),
    .eq_zero_valid     (eq_zero_valid),
    .eq_prb            (eq_prb),
    .eq_group          (eq_group),
    .eq_run_end        (eq_run_end),
    .eq_adjacent       (eq_adjacent),
    .eq_tlast          (eq_tlast),
    .eq_credit         (eq_credit),
    .m_axis_llr_tvalid (m_axis_llr_tvalid),
    .m_axis_llr_tready (m_axis_llr_tready),
    .m_axis_llr_tdata  (m_axis_llr_tdata),
    .m_axis_llr_tuser  (m_axis_llr_tuser),
    .m_axis_llr_tlast  (m_axis_llr_tlast),
    .credit_return     (credit_return),
    .fill_count        (fill_count_reg),
    .started           (started),
    .emit_first        (emit_first),
    .emit_second       (emit_second),
    .write_buffer_count(write_buffer_count_reg),
    .push_count        (push_count),
    .write_buffer_pop  (write_buffer_pop),
    .read_buffer_count (read_buffer_count_reg),
    .read_buffer_push  (read_buffer_push),
    .read_buffer_pop   (read_buffer_pop),
    .ram_count         (ram_count_reg),
    .do_write          (do_write),
    .do_read           (do_read),
    .do_skip           (do_skip)
);
