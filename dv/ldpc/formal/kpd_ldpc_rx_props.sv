// Rx harness: CB buffer ownership from fill to pass to load to free, in CB order
`include "kpd_ldpc_defs.vh"

module kpd_ldpc_rx_props (
    input wire                       clk,
    input wire                       rst_n,
    // command picks, taken when a new job is offered
    input wire                       cmd_offer,
    input wire                       cmd_drop_pick,
    input wire                       cmd_two_pick,
    input wire [                1:0] cmd_tag_pick,
    input wire [                5:0] cmd_e_pick,
    input wire [                1:0] cmd_qm_pick,
    input wire                       cmd_comb_pick,
    input wire [                1:0] cmd_old_pick,
    input wire                       cmd_write_back_pick,
    // LLR stream, the beat's tag out of four
    input wire                       s_axis_llr_tvalid,
    input wire [                1:0] s_axis_llr_tag,
    input wire                       s_axis_llr_tlast,
    // harq and out
    input wire                       hq_rd_valid,
    input wire                       hq_wr_ready,
    input wire                       rx_done_ready,
    // cores: ready while idle, load requests, end of load and of decoding
    input wire [                1:0] core_ready_pick,
    input wire [                1:0] core_load_pick,
    input wire [                1:0] core_done_pick,
    input wire [                1:0] core_idle_pick,
    input wire [`KPD_LDPC_WORD_W-1:0] core_word_pick
);

  localparam WORD_W = `KPD_LDPC_WORD_W;
  localparam NCB_W = `KPD_LDPC_NCB_W;
  localparam TICKET_W = 4;

  // buffer states of kpd_ldpc_rx
  localparam [2:0] BUF_FREE = 3'd0;
  localparam [2:0] BUF_FILL = 3'd1;
  localparam [2:0] BUF_FILLED = 3'd2;
  localparam [2:0] BUF_PASS = 3'd3;
  localparam [2:0] BUF_READY = 3'd4;
  localparam [2:0] BUF_LOAD = 3'd5;

  // Command source. A job is one drop command or one to two CB commands of
  // E = 1 to 64 LLRs, Ncb' = 48 (two words), combined length 1 or 2 and a
  // stored length up to it. The proof takes Qm = 2 only, which leaves six
  // of the eight stream engines idle and the model small enough to search.
  // The simulator bench draws Qm from 2, 4, 6 and 8.
  reg                        offer_valid;
  reg                        offer_drop;
  reg  [                1:0] offer_tag;
  reg                        offer_first;
  reg                        offer_last;
  reg  [                6:0] offer_e;
  reg  [                3:0] offer_qm;
  reg  [                1:0] offer_comb;
  reg  [                1:0] offer_old;
  reg                        offer_write_back;
  wire                       rxc_ready;
  wire                       take = offer_valid & rxc_ready;
  wire [                1:0] new_comb = cmd_comb_pick ? 2'd2 : 2'd1;

  always @(posedge clk) begin
    if (!rst_n) begin
      offer_valid <= 1'b0;
    end else if (!offer_valid || take) begin
      if (take && !offer_last) begin
        offer_valid <= 1'b1;
        offer_first <= 1'b0;
        offer_last  <= 1'b1;
      end else begin
        offer_valid      <= cmd_offer;
        offer_drop       <= cmd_drop_pick;
        offer_tag        <= cmd_tag_pick;
        offer_first      <= 1'b1;
        offer_last       <= cmd_drop_pick | ~cmd_two_pick;
        offer_e          <= {1'b0, cmd_e_pick} + 7'd1;
`ifdef FORMAL
        offer_qm         <= 4'd2;
`else
        offer_qm         <= {1'b0, cmd_qm_pick, 1'b0} + 4'd2;
`endif
        offer_comb       <= new_comb;
        offer_old        <= (cmd_old_pick > new_comb) ? new_comb : cmd_old_pick;
        offer_write_back <= cmd_write_back_pick;
      end
    end
  end

  reg     [`KPD_LDPC_RXC_W-1:0] rxc_data;
  reg     [`KPD_LDPC_CBP_W-1:0] cb_params_in;
  integer                       stream;
  always @* begin
    cb_params_in                       = {`KPD_LDPC_CBP_W{1'b0}};
    cb_params_in[`KPD_LDPC_P_NCBC]     = 15'd48;
    cb_params_in[`KPD_LDPC_P_COMB_LEN] = {8'd0, offer_comb};
    rxc_data                           = {`KPD_LDPC_RXC_W{1'b0}};
    rxc_data[`KPD_LDPC_RXC_KIND]       = offer_drop ? `KPD_LDPC_KIND_DROP : `KPD_LDPC_KIND_CB;
    rxc_data[`KPD_LDPC_RXC_TAG]        = {6'd0, offer_tag};
    rxc_data[`KPD_LDPC_RXC_FIRST]      = offer_first;
    rxc_data[`KPD_LDPC_RXC_LAST]       = offer_last;
    if (!offer_drop) begin
      rxc_data[`KPD_LDPC_RXC_E]          = {12'd0, offer_e};
      rxc_data[`KPD_LDPC_RXC_QM]         = offer_qm;
      for (stream = 0; stream < 8; stream = stream + 1)
      rxc_data[52+NCB_W*stream+:NCB_W] = 15'd4 * stream;
      rxc_data[`KPD_LDPC_RXC_OLD_LEN]    = {8'd0, offer_old};
      rxc_data[`KPD_LDPC_RXC_WRITE_BACK] = offer_write_back;
      rxc_data[`KPD_LDPC_RXC_CBP]        = cb_params_in;
    end
  end

  // Core model. An idle core may raise cb_ready. After a hand-off it sends
  // load requests, ends the load with one ld_done pulse and, after a free
  // time of decoding, is idle again.
  reg  [1:0] core_loading;
  reg  [1:0] core_decoding;
  wire [1:0] cb_valid;
  wire [1:0] cb_ready = core_ready_pick & ~core_loading & ~core_decoding;
  wire [1:0] ld_en = core_load_pick & core_loading;
  wire [1:0] ld_done = core_done_pick & core_loading & ~core_load_pick;
  wire [1:0] handed = cb_valid & cb_ready;

  always @(posedge clk) begin
    if (!rst_n) begin
      core_loading  <= 2'b00;
      core_decoding <= 2'b00;
    end else begin
      core_loading  <= (core_loading | handed) & ~ld_done;
      core_decoding <= (core_decoding | ld_done) & ~(core_idle_pick & ~ld_done);
    end
  end

  wire                            s_axis_llr_tready;
  wire                            pkt_valid;
  wire [     `KPD_LDPC_TAG_W-1:0] pkt_tag;
  wire                            hq_rd_ready;
  wire                            hq_wr_valid;
  wire [`KPD_LDPC_AXI_DATA_W-1:0] hq_wr_data;
  wire [     `KPD_LDPC_CBP_W-1:0] cb_params;
  wire [  2*`KPD_LDPC_LOAD_W-1:0] ld_data;
  wire                            rx_done_valid;
  wire                            rx_done_short;
  wire                            rx_done_long;

  kpd_ldpc_rx u_rx (
      .clk              (clk),
      .rst_n            (rst_n),
      .s_axis_llr_tvalid(s_axis_llr_tvalid),
      .s_axis_llr_tready(s_axis_llr_tready),
      .s_axis_llr_tdata ({`KPD_LDPC_LLR_TDATA_W{1'b0}}),
      .s_axis_llr_tuser ({6'd0, s_axis_llr_tag}),
      .s_axis_llr_tlast (s_axis_llr_tlast),
      .pkt_valid        (pkt_valid),
      .pkt_tag          (pkt_tag),
      .rxc_valid        (offer_valid),
      .rxc_ready        (rxc_ready),
      .rxc_data         (rxc_data),
      .hq_rd_valid      (hq_rd_valid),
      .hq_rd_ready      (hq_rd_ready),
      .hq_rd_data       ({`KPD_LDPC_AXI_DATA_W{1'b0}}),
      .hq_wr_valid      (hq_wr_valid),
      .hq_wr_ready      (hq_wr_ready),
      .hq_wr_data       (hq_wr_data),
      .cb_valid         (cb_valid),
      .cb_ready         (cb_ready),
      .cb_params        (cb_params),
      .ld_en            (ld_en),
      .ld_word          ({core_word_pick, core_word_pick}),
      .ld_data          (ld_data),
      .ld_done          (ld_done),
      .rx_done_valid    (rx_done_valid),
      .rx_done_ready    (rx_done_ready),
      .rx_done_short    (rx_done_short),
      .rx_done_long     (rx_done_long)
  );

  // buffer states, owners and the accesses at each buffer's ports
  wire [2:0] state_0 = u_rx.buf_state_reg[0];
  wire [2:0] state_1 = u_rx.buf_state_reg[1];
  wire       owner_0 = u_rx.buf_owner_reg[0];
  wire       owner_1 = u_rx.buf_owner_reg[1];
  wire       fill_0 = |u_rx.g_buffer[0].u_buffer.fill_en;
  wire       fill_1 = |u_rx.g_buffer[1].u_buffer.fill_en;
  wire       clear_0 = u_rx.buf_clear[0];
  wire       clear_1 = u_rx.buf_clear[1];
  wire       pass_access = u_rx.pass_rd_en | u_rx.pass_wr_en;
  wire       pass_busy = u_rx.pass_busy;
  wire       pass_buf = u_rx.pass_buf_reg;
  wire       pass_start = u_rx.pass_start;
  wire       pass_pick = u_rx.pass_pick;
  wire       offer_buf = u_rx.offer_buf_reg;
  wire       offer_core = u_rx.offer_core_reg;
  wire [2:0] pass_state = pass_buf ? state_1 : state_0;
  wire [2:0] offer_state = offer_buf ? state_1 : state_0;

  // Tickets in fill order: the pass and the hand-off must take the buffers
  // in the order their fills began.
  reg [TICKET_W-1:0] ticket_0;
  reg [TICKET_W-1:0] ticket_1;
  reg [TICKET_W-1:0] fill_next;
  reg [TICKET_W-1:0] pass_next;
  reg [TICKET_W-1:0] hand_next;
  wire [TICKET_W-1:0] pass_ticket = pass_pick ? ticket_1 : ticket_0;
  wire [TICKET_W-1:0] hand_ticket = offer_buf ? ticket_1 : ticket_0;
  wire hand_off = |handed;

  always @(posedge clk) begin
    if (!rst_n) begin
      fill_next <= '0;
      pass_next <= '0;
      hand_next <= '0;
    end else begin
      if (clear_0) ticket_0 <= fill_next;
      if (clear_1) ticket_1 <= fill_next;
      fill_next <= fill_next + (clear_0 | clear_1);
      if (pass_start) pass_next <= pass_next + 1'b1;
      if (hand_off) hand_next <= hand_next + 1'b1;
    end
  end

  // previous cycle, for the one-expression form
  reg       started = 1'b0;
  reg       prev_rst_n;
  reg [2:0] prev_state_0;
  reg [2:0] prev_state_1;
  always @(posedge clk) begin
    started      <= 1'b1;
    prev_rst_n   <= rst_n;
    prev_state_0 <= state_0;
    prev_state_1 <= state_1;
  end

  function automatic step_ok(input [2:0] old_state, input [2:0] new_state);
    step_ok = (new_state == old_state) || (new_state == old_state + 3'd1 && old_state != BUF_LOAD) ||
        (old_state == BUF_LOAD && new_state == BUF_FREE);
  endfunction

  // loads of core k go to the one buffer that core k owns
  wire load_0_owned = (state_0 == BUF_LOAD && owner_0 == 1'b0) ^ (state_1 == BUF_LOAD && owner_1 == 1'b0);
  wire load_1_owned = (state_0 == BUF_LOAD && owner_0 == 1'b1) ^ (state_1 == BUF_LOAD && owner_1 == 1'b1);
  wire owned_0 = (state_0 == BUF_LOAD && owner_0 == 1'b0) || (state_1 == BUF_LOAD && owner_1 == 1'b0);
  wire owned_1 = (state_0 == BUF_LOAD && owner_0 == 1'b1) || (state_1 == BUF_LOAD && owner_1 == 1'b1);

  // rules
  wire states_legal = state_0 <= BUF_LOAD && state_1 <= BUF_LOAD;
  wire states_step = !prev_rst_n || (step_ok(prev_state_0, state_0) && step_ok(prev_state_1, state_1));
  wire fill_owner = (!fill_0 || state_0 == BUF_FILL) && (!fill_1 || state_1 == BUF_FILL) &&
      (!clear_0 || state_0 == BUF_FREE) && (!clear_1 || state_1 == BUF_FREE);
  wire pass_owner = !(pass_access || pass_busy) || pass_state == BUF_PASS;
  wire one_pass = !(state_0 == BUF_PASS && state_1 == BUF_PASS);
  wire load_owner = (core_loading[0] == owned_0) && (core_loading[1] == owned_1) &&
      (!core_loading[0] || load_0_owned) && (!core_loading[1] || load_1_owned);
  wire hand_owner = !(|cb_valid) || (cb_valid == (offer_core ? 2'b10 : 2'b01) &&
      offer_state == BUF_READY && !core_loading[offer_core]);
  wire in_order = (!pass_start || pass_ticket == pass_next) && (!hand_off || hand_ticket == hand_next);

`ifdef FORMAL
  assume property (@(posedge clk) started || !rst_n);

  a_states_legal : assert property (@(posedge clk) !rst_n || states_legal);
  a_states_step : assert property (@(posedge clk) !rst_n || states_step);
  a_fill_owner : assert property (@(posedge clk) !rst_n || fill_owner);
  a_pass_owner : assert property (@(posedge clk) !rst_n || (pass_owner && one_pass));
  a_load_owner : assert property (@(posedge clk) !rst_n || load_owner);
  a_hand_owner : assert property (@(posedge clk) !rst_n || hand_owner);
  a_in_order : assert property (@(posedge clk) !rst_n || in_order);
`else
  a_states_legal : assert property (@(posedge clk) disable iff (!rst_n) states_legal);
  a_states_step : assert property (@(posedge clk) disable iff (!rst_n)
      ##1 step_ok($past(state_0), state_0) && step_ok($past(state_1), state_1));
  a_fill_owner : assert property (@(posedge clk) disable iff (!rst_n) fill_owner);
  a_pass_owner : assert property (@(posedge clk) disable iff (!rst_n) pass_owner && one_pass);
  a_load_owner : assert property (@(posedge clk) disable iff (!rst_n) load_owner);
  a_hand_owner : assert property (@(posedge clk) disable iff (!rst_n)
      |cb_valid |-> hand_owner);
  a_in_order : assert property (@(posedge clk) disable iff (!rst_n) in_order);
`endif

endmodule
