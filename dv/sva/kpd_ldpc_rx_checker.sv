// Assertions bound into kpd_ldpc_rx: streams, packet binding, buffer ownership and queues
`include "kpd_ldpc_defs.vh"

module kpd_ldpc_rx_checker (
    input wire                             clk,
    input wire                             rst_n,
    input wire                             s_axis_llr_tvalid,
    input wire                             s_axis_llr_tready,
    input wire [`KPD_LDPC_LLR_TDATA_W-1:0] s_axis_llr_tdata,
    input wire [      `KPD_LDPC_TAG_W-1:0] s_axis_llr_tuser,
    input wire                             s_axis_llr_tlast,
    input wire                             pkt_valid,
    input wire [      `KPD_LDPC_TAG_W-1:0] pkt_tag,
    input wire                             rxc_valid,
    input wire                             rxc_ready,
    input wire [      `KPD_LDPC_RXC_W-1:0] rxc_data,
    input wire                             hq_rd_valid,
    input wire                             hq_rd_ready,
    input wire [ `KPD_LDPC_AXI_DATA_W-1:0] hq_rd_data,
    input wire                             hq_wr_valid,
    input wire                             hq_wr_ready,
    input wire [ `KPD_LDPC_AXI_DATA_W-1:0] hq_wr_data,
    input wire [                      1:0] cb_valid,
    input wire [                      1:0] cb_ready,
    input wire [      `KPD_LDPC_CBP_W-1:0] cb_params,
    input wire [                      1:0] ld_en,
    input wire [                      1:0] ld_done,
    input wire                             rx_done_valid,
    input wire                             rx_done_ready,
    input wire                             rx_done_short,
    input wire                             rx_done_long,
    // internal state
    input wire [                      1:0] eng_state,
    input wire                             bound,
    input wire [                      1:0] cmd_level,
    input wire                             cur_buf,
    input wire [                      2:0] buf0_state,
    input wire [                      2:0] buf1_state,
    input wire                             buf0_owner,
    input wire                             buf1_owner,
    input wire                             pass_buf,
    input wire                             pass_rd_en,
    input wire                             pass_wr_en,
    input wire                             offer,
    input wire                             offer_buf,
    input wire [                     15:0] ram_en,
    input wire [                     15:0] ram_buf,
    input wire [                     15:0] bank_valid,
    input wire [                     15:0] bank_ready,
    input wire [                     47:0] queue_level,
    input wire                             step,
    input wire [                      7:0] stream_full,
    input wire                             take_cb,
    input wire                             alloc_buf
);

  localparam [2:0] BUF_FREE = 3'd0;
  localparam [2:0] BUF_FILL = 3'd1;
  localparam [2:0] BUF_FILLED = 3'd2;
  localparam [2:0] BUF_PASS = 3'd3;
  localparam [2:0] BUF_READY = 3'd4;
  localparam [2:0] BUF_LOAD = 3'd5;
  localparam [1:0] ENG_FILL = 2'd1;
  localparam [1:0] ENG_DROP = 2'd2;
  localparam QUEUE_DEPTH = 4;

  // failed assertions, read by the testbench
  int             failures = 0;

  wire [1:0][2:0] state = {buf1_state, buf0_state};
  wire [1:0]      owner = {buf1_owner, buf0_owner};

  // core k owns a buffer in the load stage
  wire [1:0]      owns;
  assign owns[0] = (state[0] == BUF_LOAD && owner[0] == 1'b0) ||
                   (state[1] == BUF_LOAD && owner[1] == 1'b0);
  assign owns[1] = (state[0] == BUF_LOAD && owner[0] == 1'b1) ||
                   (state[1] == BUF_LOAD && owner[1] == 1'b1);

  // reset
  a_quiet_in_reset :
  assert property (@(posedge clk) !rst_n |-> !s_axis_llr_tready && !pkt_valid && !rxc_ready &&
                                             !hq_rd_ready && !hq_wr_valid && cb_valid == 2'b00 &&
                                             !rx_done_valid)
  else begin
    failures++;
    $error("port active while rst_n is low");
  end

  // streams driven by rx hold until taken
  a_hq_wr_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      hq_wr_valid && !hq_wr_ready |=> hq_wr_valid && $stable(hq_wr_data))
  else begin
    failures++;
    $error("combined word changed or withdrawn before it was taken");
  end

  a_rx_done_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      rx_done_valid && !rx_done_ready |=> rx_done_valid && $stable(rx_done_short) &&
                                          $stable(rx_done_long))
  else begin
    failures++;
    $error("report changed or withdrawn before it was taken");
  end

  genvar core;
  generate
    for (core = 0; core < 2; core = core + 1) begin : g_core
      a_cb_held :
      assert property (@(posedge clk) disable iff (!rst_n)
          cb_valid[core] && !cb_ready[core] |=> cb_valid[core] && $stable(cb_params))
      else begin
        failures++;
        $error("CB offer to core %0d changed or withdrawn", core);
      end

      a_load_owned :
      assert property (@(posedge clk) disable iff (!rst_n) ld_en[core] |-> owns[core])
      else begin
        failures++;
        $error("core %0d loads without a buffer", core);
      end

      a_done_owned :
      assert property (@(posedge clk) disable iff (!rst_n) ld_done[core] |-> owns[core])
      else begin
        failures++;
        $error("core %0d frees a buffer it does not own", core);
      end

      a_no_second_cb :
      assert property (@(posedge clk) disable iff (!rst_n) cb_valid[core] |-> !owns[core])
      else begin
        failures++;
        $error("CB offered to core %0d while it loads another", core);
      end
    end
  endgenerate

  a_one_core_offered :
  assert property (@(posedge clk) disable iff (!rst_n) cb_valid != 2'b11)
  else begin
    failures++;
    $error("CB offered to both cores");
  end

  // sources keep their payload too
  a_llr_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      s_axis_llr_tvalid && !s_axis_llr_tready |=> s_axis_llr_tvalid &&
      $stable(s_axis_llr_tdata) && $stable(s_axis_llr_tuser) && $stable(s_axis_llr_tlast))
  else begin
    failures++;
    $error("LLR beat changed or withdrawn before it was taken");
  end

  a_rxc_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      rxc_valid && !rxc_ready |=> rxc_valid && $stable(rxc_data))
  else begin
    failures++;
    $error("command changed or withdrawn before it was taken");
  end

  a_hq_rd_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      hq_rd_valid && !hq_rd_ready |=> hq_rd_valid && $stable(hq_rd_data))
  else begin
    failures++;
    $error("stored word changed or withdrawn before it was taken");
  end

  // packet binding
  a_pkt_valid_rule :
  assert property (@(posedge clk) disable iff (!rst_n)
      pkt_valid == (!bound && cmd_level == 2'd0 && s_axis_llr_tvalid))
  else begin
    failures++;
    $error("pkt_valid does not follow bound, queue and input");
  end

  a_pkt_tag_front :
  assert property (@(posedge clk) disable iff (!rst_n) pkt_valid |-> pkt_tag == s_axis_llr_tuser)
  else begin
    failures++;
    $error("pkt_tag is not the tag of the beat at the front");
  end

  a_pkt_cleared :
  assert property (@(posedge clk) disable iff (!rst_n) rxc_valid && rxc_ready |=> !pkt_valid)
  else begin
    failures++;
    $error("pkt_valid high the cycle after a command was taken");
  end

  a_no_beat_unbound :
  assert property (@(posedge clk) disable iff (!rst_n) s_axis_llr_tready |-> bound)
  else begin
    failures++;
    $error("beat taken with no packet bound");
  end

  // a beat is taken only by a drop or by a CB that owns a buffer in fill
  a_beat_has_buffer :
  assert property (@(posedge clk) disable iff (!rst_n)
      s_axis_llr_tready |-> eng_state == ENG_DROP ||
                            (eng_state == ENG_FILL && state[cur_buf] == BUF_FILL))
  else begin
    failures++;
    $error("beat taken while its CB has no buffer");
  end

  // buffer ownership
  a_alloc_free :
  assert property (@(posedge clk) disable iff (!rst_n) take_cb |-> state[alloc_buf] == BUF_FREE)
  else begin
    failures++;
    $error("fill took a buffer that is not free");
  end

  genvar buffer;
  generate
    for (buffer = 0; buffer < 2; buffer = buffer + 1) begin : g_buffer
      a_state_known :
      assert property (@(posedge clk) disable iff (!rst_n) state[buffer] <= BUF_LOAD)
      else begin
        failures++;
        $error("buffer %0d in an unknown state", buffer);
      end

      a_state_order :
      assert property (@(posedge clk) disable iff (!rst_n)
          state[buffer] != $past(state[buffer]) && $past(rst_n) |->
          state[buffer] == (($past(state[buffer]) == BUF_LOAD) ? BUF_FREE : $past(state[buffer]) + 3'd1))
      else begin
        failures++;
        $error("buffer %0d skipped a stage: %0d to %0d", buffer, $past(state[buffer]),
               state[buffer]);
      end

      a_fill_owner :
      assert property (@(posedge clk) disable iff (!rst_n)
          |(ram_en & (buffer ? ram_buf : ~ram_buf)) |-> state[buffer] == BUF_FILL)
      else begin
        failures++;
        $error("fill access to buffer %0d outside its fill", buffer);
      end

      a_handed_ready :
      assert property (@(posedge clk) disable iff (!rst_n)
          offer && offer_buf == buffer |-> state[buffer] == BUF_READY)
      else begin
        failures++;
        $error("buffer %0d offered before its pass ended", buffer);
      end
    end
  endgenerate

  a_pass_owner :
  assert property (@(posedge clk) disable iff (!rst_n)
      pass_rd_en || pass_wr_en |-> state[pass_buf] == BUF_PASS)
  else begin
    failures++;
    $error("pass access to a buffer it does not own");
  end

  a_one_pass :
  assert property (@(posedge clk) disable iff (!rst_n) !(state[0] == BUF_PASS && state[1] == BUF_PASS))
  else begin
    failures++;
    $error("both buffers in the pass");
  end

  a_loads_apart :
  assert property (@(posedge clk) disable iff (!rst_n)
      state[0] == BUF_LOAD && state[1] == BUF_LOAD |-> owner[0] != owner[1])
  else begin
    failures++;
    $error("one core owns both buffers");
  end

  // queues
  genvar bank;
  generate
    for (bank = 0; bank < 16; bank = bank + 1) begin : g_bank
      a_queue_bound :
      assert property (@(posedge clk) disable iff (!rst_n) queue_level[bank*3+:3] <= QUEUE_DEPTH)
      else begin
        failures++;
        $error("bank %0d queue above its depth", bank);
      end

      a_queue_room :
      assert property (@(posedge clk) disable iff (!rst_n) bank_valid[bank] |-> bank_ready[bank])
      else begin
        failures++;
        $error("update offered to the full queue of bank %0d", bank);
      end
    end
  endgenerate

  a_stream_room :
  assert property (@(posedge clk) disable iff (!rst_n) step |-> stream_full == 8'h00)
  else begin
    failures++;
    $error("stream step while a stream FIFO is full");
  end

  // coverage of the cases the rate depends on
  c_both_loading :
  cover property (@(posedge clk) disable iff (!rst_n) state[0] == BUF_LOAD && state[1] == BUF_LOAD);

  c_fill_during_pass :
  cover property (@(posedge clk) disable iff (!rst_n) s_axis_llr_tready && (state[0] == BUF_PASS ||
                                                                              state[1] == BUF_PASS));

endmodule

// one access per bank and cycle inside a CB buffer
module kpd_ldpc_rx_buffer_checker (
    input wire        clk,
    input wire        rst_n,
    input wire [15:0] fill_en,
    input wire        pass_rd_en,
    input wire [ 9:0] pass_rd_word,
    input wire        pass_wr_en,
    input wire [ 9:0] pass_wr_word,
    input wire        load_en,
    input wire        clear
);

  int failures = 0;

  genvar bank;
  generate
    for (bank = 0; bank < 16; bank = bank + 1) begin : g_bank
      wire [3:0] users = {
        fill_en[bank],
        pass_rd_en && pass_rd_word[3:0] == bank,
        pass_wr_en && pass_wr_word[3:0] == bank,
        load_en
      };
      a_one_user :
      assert property (@(posedge clk) disable iff (!rst_n) $onehot0(users))
      else begin
        failures++;
        $error("bank %0d driven by two users: %b", bank, users);
      end
    end
  endgenerate

  a_clear_idle :
  assert property (@(posedge clk) disable iff (!rst_n) clear |-> fill_en == 16'h0000 &&
                                                                  !pass_wr_en && !load_en)
  else begin
    failures++;
    $error("buffer cleared while in use");
  end

endmodule

bind kpd_ldpc_rx kpd_ldpc_rx_checker u_kpd_ldpc_rx_checker (
    .clk              (clk),
    .rst_n            (rst_n),
    .s_axis_llr_tvalid(s_axis_llr_tvalid),
    .s_axis_llr_tready(s_axis_llr_tready),
    .s_axis_llr_tdata (s_axis_llr_tdata),
    .s_axis_llr_tuser (s_axis_llr_tuser),
    .s_axis_llr_tlast (s_axis_llr_tlast),
    .pkt_valid        (pkt_valid),
    .pkt_tag          (pkt_tag),
    .rxc_valid        (rxc_valid),
    .rxc_ready        (rxc_ready),
    .rxc_data         (rxc_data),
    .hq_rd_valid      (hq_rd_valid),
    .hq_rd_ready      (hq_rd_ready),
    .hq_rd_data       (hq_rd_data),
    .hq_wr_valid      (hq_wr_valid),
    .hq_wr_ready      (hq_wr_ready),
    .hq_wr_data       (hq_wr_data),
    .cb_valid         (cb_valid),
    .cb_ready         (cb_ready),
    .cb_params        (cb_params),
    .ld_en            (ld_en),
    .ld_done          (ld_done),
    .rx_done_valid    (rx_done_valid),
    .rx_done_ready    (rx_done_ready),
    .rx_done_short    (rx_done_short),
    .rx_done_long     (rx_done_long),
    .eng_state        (eng_state_reg),
    .bound            (bound_reg),
    .cmd_level        (cmd_level),
    .cur_buf          (cur_buf_reg),
    .buf0_state       (buf_state_reg[0]),
    .buf1_state       (buf_state_reg[1]),
    .buf0_owner       (buf_owner_reg[0]),
    .buf1_owner       (buf_owner_reg[1]),
    .pass_buf         (pass_buf_reg),
    .pass_rd_en       (pass_rd_en),
    .pass_wr_en       (pass_wr_en),
    .offer            (offer_reg),
    .offer_buf        (offer_buf_reg),
    .ram_en           (ram_en),
    .ram_buf          (ram_buf),
    .bank_valid       (bank_valid),
    .bank_ready       (bank_ready),
    .queue_level      (queue_level),
    .step             (step),
    .stream_full      (stream_full),
    .take_cb          (take_cb),
    .alloc_buf        (alloc_buf)
);

bind kpd_ldpc_rx_buffer kpd_ldpc_rx_buffer_checker u_kpd_ldpc_rx_buffer_checker (
    .clk         (clk),
    .rst_n       (rst_n),
    .fill_en     (fill_en),
    .pass_rd_en  (pass_rd_en),
    .pass_rd_word(pass_rd_word),
    .pass_wr_en  (pass_wr_en),
    .pass_wr_word(pass_wr_word),
    .load_en     (load_en),
    .clear       (clear)
);
