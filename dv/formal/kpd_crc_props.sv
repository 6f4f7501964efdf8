// CRC check harness: posted results match, the result queue keeps every result
`include "kpd_defs.vh"

module kpd_crc_props (
    input wire                        clk,
    input wire                        rst_n,
    input wire                        crcq_push,
    input wire [     `KPD_DESC_W-1:0] crcq_desc,
    input wire [     `KPD_CELL_W-1:0] crcq_cell,
    input wire [      `KPD_CTX_W-1:0] crcq_ctx,
    input wire [      `KPD_SEQ_W-1:0] crcq_seq,
    input wire                        snap_wr_en,
    input wire [`KPD_SNAP_ADDR_W-1:0] snap_wr_addr,
    input wire [                31:0] snap_wr_data,
    input wire                        s_valid,
    input wire [       `KPD_KMAX-1:0] s_bits,
    input wire [       `KPD_PM_W-1:0] s_pm,
    input wire                        s_last,
    input wire [      `KPD_SEQ_W-1:0] s_seq,
    input wire [        `KPD_K_W-1:0] s_k,
    input wire                        m_axis_dci_tready,
    input wire                        track_pick
);

  // The harness follows RNTI entries 0 to 3, and entries 4 to 15 are read
  // as invalid. The tracked result is told apart by four bits of its frame.
  localparam RNTIS = 4;
  localparam TAG_LSB = 2;
  localparam TAG_W = 4;
  localparam COUNT_W = 5;
  localparam [5:0] WORD_RNTI = `KPD_SW_RNTI;
  localparam [3:0] S_IDLE = 4'd0;
  localparam [3:0] S_LOAD = 4'd1;
  localparam [3:0] S_PREP = 4'd2;
  localparam [3:0] S_PATH = 4'd4;
  localparam [3:0] S_CHECK = 4'd5;
  localparam [3:0] S_DECIDE = 4'd6;

  wire                        crcq_full;
  wire                        s_ready;
  wire                        verdict_valid;
  wire [     `KPD_CELL_W-1:0] verdict_cell;
  wire [      `KPD_CTX_W-1:0] verdict_ctx;
  wire                        m_axis_dci_tvalid;
  wire [`KPD_DCI_TDATA_W-1:0] m_axis_dci_tdata;
  wire                        m_axis_dci_tlast;
  wire                        result_event;
  wire [                 4:0] result_level;

  kpd_crc u_crc (
      .clk              (clk),
      .rst_n            (rst_n),
      .dp_rst_n         (1'b1),
      .crcq_push        (crcq_push),
      .crcq_desc        (crcq_desc),
      .crcq_cell        (crcq_cell),
      .crcq_ctx         (crcq_ctx),
      .crcq_seq         (crcq_seq),
      .crcq_full        (crcq_full),
      .snap_wr_en       (snap_wr_en),
      .snap_wr_addr     (snap_wr_addr),
      .snap_wr_data     (snap_wr_data),
      .s_valid          (s_valid),
      .s_ready          (s_ready),
      .s_bits           (s_bits),
      .s_pm             (s_pm),
      .s_last           (s_last),
      .s_seq            (s_seq),
      .s_k              (s_k),
      .verdict_valid    (verdict_valid),
      .verdict_cell     (verdict_cell),
      .verdict_ctx      (verdict_ctx),
      .m_axis_dci_tvalid(m_axis_dci_tvalid),
      .m_axis_dci_tready(m_axis_dci_tready),
      .m_axis_dci_tdata (m_axis_dci_tdata),
      .m_axis_dci_tlast (m_axis_dci_tlast),
      .result_event     (result_event),
      .result_level     (result_level)
  );

  // check internals
  wire                        ram_read = u_crc.ram_en & ~u_crc.snap_wr_en;
  wire [                 5:0] ram_word = u_crc.ram_addr[5:0];
  wire [                31:0] ram_rdata = u_crc.ram_rdata;
  wire                        path_done = u_crc.path_done;
  wire [                23:0] syndrome = u_crc.path_syndrome;
  wire [                 7:0] desc_types = u_crc.desc_types;
  wire                        winner = u_crc.winner_reg;
  wire [                 3:0] state = u_crc.state_reg;
  wire                        decide_pass = (state == S_DECIDE) & u_crc.pass;
  wire                        result_push = u_crc.result_push;
  wire                        desc_pop = u_crc.desc_pop;
  wire [       TAG_W-1:0] push_tag = u_crc.result_entry[TAG_LSB+:TAG_W];
  wire                        out_holding = u_crc.u_out.valid_reg;

  // RNTI entries as read from the snapshot
  reg                         read_pending;
  reg  [                 5:0] read_word;
  reg  [           RNTIS-1:0] rnti_valid;
  reg  [         RNTIS*3-1:0] rnti_type;
  reg  [        RNTIS*16-1:0] rnti_value;
  integer                     entry;
  integer                     match_entry;
  integer                     usable_entry;
  integer                     load_entry;

  always @(posedge clk) begin
    if (!rst_n) begin
      read_pending <= 1'b0;
      read_word <= 6'd0;
      rnti_valid <= {RNTIS{1'b0}};
    end else begin
      read_pending <= ram_read;
      read_word <= ram_word;
      for (entry = 0; entry < RNTIS; entry = entry + 1) begin
        if (read_pending && read_word == WORD_RNTI + entry) begin
          rnti_valid[entry] <= ram_rdata[31];
          rnti_type[entry*3+:3] <= ram_rdata[18:16];
          rnti_value[entry*16+:16] <= ram_rdata[15:0];
        end
      end
    end
  end

  wire read_rnti_high = read_pending && read_word >= WORD_RNTI + RNTIS &&
      read_word < WORD_RNTI + 16;

  // CRC and RNTI match of the path just checked
  reg path_match;
  always @* begin
    path_match = 1'b0;
    for (match_entry = 0; match_entry < RNTIS; match_entry = match_entry + 1) begin
      if (rnti_valid[match_entry] && desc_types[rnti_type[match_entry*3+:3]] && syndrome[23:16] == 8'd0 &&
          syndrome[15:0] == rnti_value[match_entry*16+:16])
        path_match = 1'b1;
    end
  end

  // per decode: last path, winner declared and results posted
  reg last_match;
  reg declared;
  reg won_match;
  reg posted;
  always @(posedge clk) begin
    if (!rst_n) begin
      last_match <= 1'b0;
      declared <= 1'b0;
      won_match <= 1'b0;
      posted <= 1'b0;
    end else begin
      if (path_done) last_match <= path_match;
      if (desc_pop) begin
        declared <= 1'b0;
        won_match <= 1'b0;
        posted <= 1'b0;
      end else begin
        if (decide_pass) begin
          declared <= 1'b1;
          won_match <= last_match;
        end
        if (result_push) posted <= 1'b1;
      end
    end
  end

  // result port: beats of a set, results pushed and sets sent
  wire                 take = m_axis_dci_tvalid & m_axis_dci_tready;
  wire                 set_done = take & m_axis_dci_tlast;
  reg  [          1:0] port_beat;
  reg  [  COUNT_W-1:0] pushed;
  reg  [  COUNT_W-1:0] sent;
  wire [  COUNT_W-1:0] in_flight = pushed - sent;
  always @(posedge clk) begin
    if (!rst_n) begin
      port_beat <= 2'd0;
      pushed <= {COUNT_W{1'b0}};
      sent <= {COUNT_W{1'b0}};
    end else begin
      if (take) port_beat <= m_axis_dci_tlast ? 2'd0 : port_beat + 2'd1;
      if (result_push) pushed <= pushed + 1'b1;
      if (set_done) sent <= sent + 1'b1;
    end
  end

  // tracked result and the results ahead of it
  reg               tracking;
  reg [  TAG_W-1:0] track_tag;
  reg [COUNT_W-1:0] track_ahead;
  wire              track_start = result_push & track_pick & ~tracking;
  wire              track_head = tracking & (track_ahead == {COUNT_W{1'b0}});
  always @(posedge clk) begin
    if (!rst_n) begin
      tracking <= 1'b0;
      track_tag <= {TAG_W{1'b0}};
      track_ahead <= {COUNT_W{1'b0}};
    end else if (track_start) begin
      tracking <= 1'b1;
      track_tag <= push_tag;
      track_ahead <= in_flight - set_done;
    end else if (tracking & set_done) begin
      if (track_head) tracking <= 1'b0;
      else track_ahead <= track_ahead - 1'b1;
    end
  end

  // helper terms: the check's copies of the RNTI entries, the path unit, the
  // two queues and the output stage
  localparam [3:0] S_WAIT = 4'd3;
  localparam [3:0] S_PUSH = 4'd8;
  wire after_load = (state >= S_PREP) && (state <= S_PUSH);
  wire after_prep = (state >= S_WAIT) && (state <= S_PUSH);
  wire in_check = (state == S_PATH) || (state == S_CHECK) || (state == S_DECIDE);
  reg [RNTIS-1:0] usable;
  always @* begin
    for (usable_entry = 0; usable_entry < RNTIS; usable_entry = usable_entry + 1)
      usable[usable_entry] = rnti_valid[usable_entry] & desc_types[rnti_type[usable_entry*3+:3]];
  end

  wire snapshot_ok = u_crc.rnti_valid_reg == {{(16 - RNTIS) {1'b0}}, rnti_valid} &&
      u_crc.rnti_type_reg[RNTIS*3-1:0] == rnti_type &&
      u_crc.rnti_value_reg[RNTIS*16-1:0] == rnti_value;
  wire usable_ok = u_crc.rnti_usable_reg == {{(16 - RNTIS) {1'b0}}, usable};
  // snapshot copy in progress: RNTI entries already captured agree
  wire [4:0] read_index = u_crc.read_index_reg;
  wire [4:0] capture_index = u_crc.capture_index_reg;
  wire [5:0] captured = {1'b0, read_index} - {5'd0, read_pending};
  wire [5:0] capture_word = (capture_index == 5'd0) ? 6'd0 :
      (capture_index < 5'd15) ? {1'b0, capture_index} + 6'd3 : {1'b0, capture_index} + 6'd17;
  reg load_ok;
  always @* begin
    load_ok = (read_pending == u_crc.read_pending_reg) && (!read_pending || read_word == capture_word);
    if (state == S_LOAD) begin
      if (read_pending && capture_index != read_index - 5'd1) load_ok = 1'b0;
      for (load_entry = 0; load_entry < 16; load_entry = load_entry + 1) begin
        if (15 + load_entry < captured) begin
          if (load_entry < RNTIS) begin
            if (u_crc.rnti_valid_reg[load_entry] != rnti_valid[load_entry] ||
                u_crc.rnti_type_reg[load_entry*3+:3] != rnti_type[load_entry*3+:3] ||
                u_crc.rnti_value_reg[load_entry*16+:16] != rnti_value[load_entry*16+:16])
              load_ok = 1'b0;
          end else if (u_crc.rnti_valid_reg[load_entry]) begin
            load_ok = 1'b0;
          end
        end
      end
    end else if (read_pending) begin
      load_ok = 1'b0;
    end
  end

  wire check_ok = (state != S_CHECK || last_match == path_match) &&
      !(u_crc.u_path.busy_reg && u_crc.u_path.done_reg) &&
      (state != S_DECIDE || u_crc.hit_reg == last_match) &&
      (!u_crc.u_path.busy_reg || state == S_PATH) && (!u_crc.u_path.done_reg || state == S_PATH);
  wire winner_ok = (after_prep ? (winner == declared) : !declared) && (!declared || won_match) &&
      !posted && (!in_check || !winner) && (state <= S_PUSH);

  wire [4:0] desc_count = u_crc.u_desc_queue.count_reg;
  wire [4:0] result_count = u_crc.u_result_queue.count_reg;
  wire [3:0] result_rd_ptr = u_crc.u_result_queue.rd_ptr_reg;
  wire queues_ok = desc_count <= 5'd16 && result_count <= 5'd16 &&
      u_crc.u_desc_queue.wr_ptr_reg == u_crc.u_desc_queue.rd_ptr_reg + desc_count[3:0] &&
      u_crc.u_result_queue.wr_ptr_reg == result_rd_ptr + result_count[3:0] &&
      (state == S_IDLE || desc_count != 5'd0) &&
      port_beat == u_crc.u_out.beat_reg && (out_holding || port_beat == 2'd0);

  wire [3:0] track_slot = result_rd_ptr + track_ahead[3:0] - {3'd0, out_holding};
  wire [TAG_W-1:0] slot_tag = u_crc.u_result_queue.mem[track_slot][TAG_LSB+:TAG_W];
  wire [TAG_W-1:0] stage_tag = u_crc.u_out.data_reg[TAG_LSB+:TAG_W];
  wire track_ok = !tracking || (track_ahead < in_flight &&
      (track_ahead < {4'd0, out_holding} || slot_tag == track_tag) &&
      !(track_ahead == 5'd0 && out_holding && port_beat == 2'd0 && stage_tag != track_tag));

  // previous cycle, for the restricted form
  reg started = 1'b0;
  always @(posedge clk) started <= 1'b1;

`ifdef FORMAL
  // scheduler side: no push into a full queue; snapshot: RNTI entries 4 to 15 invalid
  assume property (@(posedge clk) started || !rst_n);
  assume property (@(posedge clk) !crcq_push || !crcq_full);
  assume property (@(posedge clk) !(rst_n && read_rnti_high) || !ram_rdata[31]);

  a_post_match : assert property (@(posedge clk) !(rst_n && result_push) || won_match);
  a_post_once : assert property (@(posedge clk) !(rst_n && result_push) || !posted);
  a_verdict_result : assert property (@(posedge clk)
      !(rst_n && desc_pop) || result_push == declared);
  a_result_beats : assert property (@(posedge clk)
      !(rst_n && m_axis_dci_tvalid) || m_axis_dci_tlast == (port_beat == 2'd3));
  a_track_result : assert property (@(posedge clk)
      !(rst_n && track_head && m_axis_dci_tvalid && port_beat == 2'd0) ||
      m_axis_dci_tdata[TAG_LSB+:TAG_W] == track_tag);
  h_in_flight : assert property (@(posedge clk)
      !rst_n || in_flight == result_level + out_holding);
  h_snapshot : assert property (@(posedge clk)
      !rst_n || (load_ok && (!after_load || snapshot_ok) && (!after_prep || usable_ok)));
  h_check : assert property (@(posedge clk) !rst_n || (check_ok && winner_ok));
  h_queues : assert property (@(posedge clk) !rst_n || (queues_ok && track_ok));
`else
  m_queue_room : assume property (@(posedge clk) disable iff (!rst_n) crcq_push |-> !crcq_full);
  m_rnti_high : assume property (@(posedge clk) disable iff (!rst_n) read_rnti_high |-> !ram_rdata[31]);

  a_post_match : assert property (@(posedge clk) disable iff (!rst_n) result_push |-> won_match);
  a_post_once : assert property (@(posedge clk) disable iff (!rst_n) result_push |-> !posted);
  a_verdict_result : assert property (@(posedge clk) disable iff (!rst_n)
      desc_pop |-> result_push == declared);
  a_result_beats : assert property (@(posedge clk) disable iff (!rst_n)
      m_axis_dci_tvalid |-> m_axis_dci_tlast == (port_beat == 2'd3));
  a_track_result : assert property (@(posedge clk) disable iff (!rst_n)
      track_head && m_axis_dci_tvalid && port_beat == 2'd0 |->
      m_axis_dci_tdata[TAG_LSB+:TAG_W] == track_tag);
  h_in_flight : assert property (@(posedge clk) disable iff (!rst_n)
      in_flight == result_level + out_holding);
  h_snapshot : assert property (@(posedge clk) disable iff (!rst_n)
      load_ok && (!after_load || snapshot_ok) && (!after_prep || usable_ok));
  h_check : assert property (@(posedge clk) disable iff (!rst_n) check_ok && winner_ok);
  h_queues : assert property (@(posedge clk) disable iff (!rst_n) queues_ok && track_ok);
`endif

endmodule
