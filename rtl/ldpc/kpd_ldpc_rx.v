// LLR input, rate recovery and HARQ combining of kpd_ldpc
//
// rx binds each packet to the commands of its job, cuts the beats into
// segments of one CB each and splits them into Qm streams, whose words are
// accumulated in one of two CB buffers through per-bank queues. When a CB's
// fill is over the pass adds the stored soft bits, writes the combined words
// back into the buffer and to harq, and the buffer is handed to the first
// free core, which loads it and frees it again. Buffers move from fill to
// pass to load in CB order, one owner at a time.
`include "kpd_ldpc_defs.vh"

module kpd_ldpc_rx (
    input  wire                             clk,
    input  wire                             rst_n,
    // LLR packets
    input  wire                             s_axis_llr_tvalid,
    output wire                             s_axis_llr_tready,
    input  wire [`KPD_LDPC_LLR_TDATA_W-1:0] s_axis_llr_tdata,
    input  wire [      `KPD_LDPC_TAG_W-1:0] s_axis_llr_tuser,
    input  wire                             s_axis_llr_tlast,
    // unbound packet at the input
    output wire                             pkt_valid,
    output wire [      `KPD_LDPC_TAG_W-1:0] pkt_tag,
    // commands from kpd_ldpc_job
    input  wire                             rxc_valid,
    output wire                             rxc_ready,
    input  wire [      `KPD_LDPC_RXC_W-1:0] rxc_data,
    // stored and combined words
    input  wire                             hq_rd_valid,
    output wire                             hq_rd_ready,
    input  wire [ `KPD_LDPC_AXI_DATA_W-1:0] hq_rd_data,
    output wire                             hq_wr_valid,
    input  wire                             hq_wr_ready,
    output wire [ `KPD_LDPC_AXI_DATA_W-1:0] hq_wr_data,
    // hand-off and loads of the two cores
    output wire [                      1:0] cb_valid,
    input  wire [                      1:0] cb_ready,
    output wire [      `KPD_LDPC_CBP_W-1:0] cb_params,
    input  wire [                      1:0] ld_en,
    input  wire [   2*`KPD_LDPC_WORD_W-1:0] ld_word,
    output wire [   2*`KPD_LDPC_LOAD_W-1:0] ld_data,
    input  wire [                      1:0] ld_done,
    // per-job report to kpd_ldpc_out
    output wire                             rx_done_valid,
    input  wire                             rx_done_ready,
    output wire                             rx_done_short,
    output wire                             rx_done_long
);

  localparam CORES = 2;
  localparam STREAMS = 8;
  localparam LANES = `KPD_LDPC_BEAT_LLRS;
  localparam LLR_W = `KPD_LDPC_LLR_W;
  localparam ACC_W = `KPD_LDPC_ACC_W;
  localparam BANKS = `KPD_LDPC_BANKS;
  localparam ADDR_W = `KPD_LDPC_BANK_ADDR_W;
  localparam WORD_W = `KPD_LDPC_WORD_W;
  localparam NCB_W = `KPD_LDPC_NCB_W;
  localparam E_W = `KPD_LDPC_E_W;
  localparam TAG_W = `KPD_LDPC_TAG_W;
  localparam CBP_W = `KPD_LDPC_CBP_W;
  localparam RXC_W = `KPD_LDPC_RXC_W;
  localparam LOAD_W = `KPD_LDPC_LOAD_W;
  localparam DATA_W = LANES * LLR_W;
  localparam ACC_WORD_W = LANES * ACC_W;
  localparam BUF_DATA_W = BANKS * ACC_WORD_W;
  localparam WRITTEN_W = BANKS * `KPD_LDPC_BANK_DEPTH;
  localparam CHUNK_W = `KPD_LDPC_LOAD_WORDS * LLR_W;
  localparam STARTS_W = STREAMS * NCB_W;
  localparam CMD_DEPTH_W = 1;
  localparam REPORT_DEPTH_W = 2;
  localparam REPORT_W = 3;
  localparam FILLS_W = 3;

  // buffer states
  localparam [2:0] BUF_FREE = 3'd0;
  localparam [2:0] BUF_FILL = 3'd1;
  localparam [2:0] BUF_FILLED = 3'd2;
  localparam [2:0] BUF_PASS = 3'd3;
  localparam [2:0] BUF_READY = 3'd4;
  localparam [2:0] BUF_LOAD = 3'd5;

  // segment engine states
  localparam [1:0] ENG_IDLE = 2'd0;
  localparam [1:0] ENG_FILL = 2'd1;
  localparam [1:0] ENG_DROP = 2'd2;

  // command queue
  wire                 cmd_valid;
  wire                 cmd_pop;
  wire [    RXC_W-1:0] cmd;
  wire [CMD_DEPTH_W:0] cmd_level;
  wire                 cmd_room;

  kpd_fifo #(
      .WIDTH  (RXC_W),
      .DEPTH_W(CMD_DEPTH_W)
  ) u_commands (
      .clk    (clk),
      .rst_n  (rst_n),
      .s_valid(rxc_valid && rst_n),
      .s_ready(cmd_room),
      .s_data (rxc_data),
      .m_valid(cmd_valid),
      .m_ready(cmd_pop),
      .m_data (cmd),
      .level  (cmd_level)
  );

  assign rxc_ready = cmd_room && rst_n;

  wire cmd_drop = (cmd[`KPD_LDPC_RXC_KIND] == `KPD_LDPC_KIND_DROP);
  wire [TAG_W-1:0] cmd_tag = cmd[`KPD_LDPC_RXC_TAG];
  wire cmd_first = cmd[`KPD_LDPC_RXC_FIRST];
  wire cmd_last = cmd[`KPD_LDPC_RXC_LAST];
  wire [E_W-1:0] cmd_e = cmd[`KPD_LDPC_RXC_E];
  wire [3:0] cmd_qm = cmd[`KPD_LDPC_RXC_QM];
  wire [STARTS_W-1:0] cmd_starts = cmd[`KPD_LDPC_RXC_STARTS];
  wire [WORD_W-1:0] cmd_old = cmd[`KPD_LDPC_RXC_OLD_LEN];
  wire cmd_write_back = cmd[`KPD_LDPC_RXC_WRITE_BACK];
  wire [CBP_W-1:0] cmd_cbp = cmd[`KPD_LDPC_RXC_CBP];
  wire [NCB_W-1:0] cmd_ncb = cmd_cbp[`KPD_LDPC_P_NCBC];

  // E/Qm is not used, every stream counts its own LLRs
  /* verilator lint_off UNUSEDSIGNAL */
  wire [`KPD_LDPC_ES_W-1:0] cmd_e_stream = cmd[`KPD_LDPC_RXC_E_STREAM];
  /* verilator lint_on UNUSEDSIGNAL */

  // buffer states and the parameters of the CB each one holds
  reg [2:0] buf_state_reg[0:1];
  reg buf_done_reg[0:1];
  reg buf_owner_reg[0:1];
  reg buf_last_reg[0:1];
  reg [CBP_W-1:0] buf_cbp_reg[0:1];
  reg [WORD_W-1:0] buf_old_reg[0:1];
  reg buf_write_back_reg[0:1];
  reg [STARTS_W-1:0] buf_starts_reg[0:1];
  reg [STARTS_W-1:0] buf_to_wrap_reg[0:1];
  reg older_reg;

  wire [1:0] buf_free;
  wire [1:0] buf_fill_over;
  wire [1:0] buf_pending;
  wire [1:0] buf_clear;
  wire [1:0] buf_pass_go;
  wire [1:0] buf_handed;
  wire [1:0] buf_released;

  // segment engine: packet binding and CB cuts
  reg [1:0] eng_state_reg;
  reg bound_reg;
  reg [TAG_W-1:0] bound_tag_reg;
  reg pkt_end_reg;
  reg short_reg;
  reg long_reg;
  reg drop_job_reg;
  reg cur_buf_reg;
  reg cur_last_reg;
  reg [3:0] cur_qm_reg;
  reg [E_W-1:0] left_reg;
  reg [4:0] lane_reg;
  reg [2:0] phase_reg;
  reg first_seg_reg;

  wire seg_ready;
  wire report_room;
  wire alloc_buf = !buf_free[0];

  wire front_match = s_axis_llr_tvalid && (s_axis_llr_tuser == bound_tag_reg);
  wire front_other = s_axis_llr_tvalid && (s_axis_llr_tuser != bound_tag_reg);

  // a job's last step also needs room for its report
  wire fill_room = seg_ready && (!cur_last_reg || report_room);
  wire in_fill = (eng_state_reg == ENG_FILL);
  wire empty_seg = in_fill && fill_room && (pkt_end_reg || front_other);
  wire data_seg = in_fill && fill_room && !pkt_end_reg && front_match;

  // LLRs of the current CB in this beat
  wire [5:0] space = 6'd32 - {1'b0, lane_reg};
  wire seg_end = (left_reg <= {{(E_W - 6) {1'b0}}, space});
  wire [5:0] seg_count = seg_end ? left_reg[5:0] : space;
  wire cb_done = empty_seg || (data_seg && seg_end);
  wire                consume = data_seg && ((({1'b0, lane_reg} + seg_count) == 6'd32) ||
                                             (seg_end && cur_last_reg));
  wire ends_packet = (empty_seg && !pkt_end_reg) || (consume && s_axis_llr_tlast);
  wire                ends_short = (empty_seg && !pkt_end_reg) ||
                                   (consume && s_axis_llr_tlast && !(seg_end && cur_last_reg));
  wire goes_long = consume && seg_end && cur_last_reg && !s_axis_llr_tlast;
  wire fill_job_end = cb_done && cur_last_reg && !goes_long;

  // drop through TLAST or up to a tag change
  wire in_drop = (eng_state_reg == ENG_DROP);
  wire drop_beat = in_drop && report_room && front_match;
  wire drop_job_end = in_drop && report_room && (front_other || (front_match && s_axis_llr_tlast));

  // new command
  wire in_idle = (eng_state_reg == ENG_IDLE);
  wire take_drop = in_idle && cmd_valid && cmd_drop;
  wire take_cb = in_idle && cmd_valid && !cmd_drop && (buf_free != 2'b00);
  assign cmd_pop = take_drop || take_cb;

  // segment phase, (phase + count) mod Qm
  reg [5:0] phase_sum;
  reg [2:0] phase_next;
  always @* begin
    phase_sum = {3'b000, phase_reg} + seg_count;
    case (cur_qm_reg)
      4'd2: phase_next = {2'b00, phase_sum[0]};
      4'd4: phase_next = {1'b0, phase_sum[1:0]};
      4'd6: begin
        if (phase_sum >= 6'd24) phase_sum = phase_sum - 6'd24;
        if (phase_sum >= 6'd12) phase_sum = phase_sum - 6'd12;
        if (phase_sum >= 6'd6) phase_sum = phase_sum - 6'd6;
        phase_next = phase_sum[2:0];
      end
      default: phase_next = phase_sum[2:0];
    endcase
  end

  wire report_push = fill_job_end || drop_job_end;

  always @(posedge clk) begin
    if (!rst_n) begin
      eng_state_reg <= ENG_IDLE;
      bound_reg     <= 1'b0;
      bound_tag_reg <= {TAG_W{1'b0}};
      pkt_end_reg   <= 1'b0;
      short_reg     <= 1'b0;
      long_reg      <= 1'b0;
      drop_job_reg  <= 1'b0;
      cur_buf_reg   <= 1'b0;
      cur_last_reg  <= 1'b0;
      cur_qm_reg    <= 4'd2;
      left_reg      <= {E_W{1'b0}};
      lane_reg      <= 5'd0;
      phase_reg     <= 3'd0;
      first_seg_reg <= 1'b0;
    end else begin
      case (eng_state_reg)
        ENG_IDLE: begin
          if (take_drop) begin
            eng_state_reg <= ENG_DROP;
            bound_reg     <= 1'b1;
            bound_tag_reg <= cmd_tag;
            short_reg     <= 1'b0;
            long_reg      <= 1'b0;
            drop_job_reg  <= 1'b1;
          end else if (take_cb) begin
            eng_state_reg <= ENG_FILL;
            cur_buf_reg   <= alloc_buf;
            cur_last_reg  <= cmd_last;
            cur_qm_reg    <= cmd_qm;
            left_reg      <= cmd_e;
            phase_reg     <= 3'd0;
            first_seg_reg <= 1'b1;
            if (cmd_first || !bound_reg) begin
              bound_reg     <= 1'b1;
              bound_tag_reg <= cmd_tag;
              pkt_end_reg   <= 1'b0;
              short_reg     <= 1'b0;
              long_reg      <= 1'b0;
              drop_job_reg  <= 1'b0;
            end
          end
        end

        ENG_FILL: begin
          if (empty_seg || data_seg) begin
            first_seg_reg <= 1'b0;
            left_reg      <= left_reg - {{(E_W - 6) {1'b0}}, (data_seg ? seg_count : 6'd0)};
            phase_reg     <= phase_next;
            if (data_seg) lane_reg <= consume ? 5'd0 : lane_reg + seg_count[4:0];
            if (ends_packet) pkt_end_reg <= 1'b1;
            if (ends_short) short_reg <= 1'b1;
          end
          if (goes_long) begin
            eng_state_reg <= ENG_DROP;
            long_reg      <= 1'b1;
          end else if (fill_job_end) begin
            eng_state_reg <= ENG_IDLE;
            bound_reg     <= 1'b0;
            lane_reg      <= 5'd0;
          end else if (cb_done) begin
            eng_state_reg <= ENG_IDLE;
          end
        end

        ENG_DROP: begin
          if (drop_job_end) begin
            eng_state_reg <= ENG_IDLE;
            bound_reg     <= 1'b0;
            lane_reg      <= 5'd0;
          end
        end

        default: eng_state_reg <= ENG_IDLE;
      endcase
    end
  end

  assign s_axis_llr_tready = rst_n && (consume || drop_beat);
  assign pkt_valid = rst_n && !bound_reg && (cmd_level == {(CMD_DEPTH_W + 1) {1'b0}}) &&
                     s_axis_llr_tvalid;
  assign pkt_tag = s_axis_llr_tuser;

  // per-job reports
  wire report_valid;
  wire [REPORT_W-1:0] report;
  wire report_needs_fill = report[2];
  reg [FILLS_W-1:0] last_fills_reg;
  wire                last_fill_over = (buf_fill_over[0] && buf_last_reg[0]) ||
                                       (buf_fill_over[1] && buf_last_reg[1]);
  wire report_post;

  kpd_fifo #(
      .WIDTH  (REPORT_W),
      .DEPTH_W(REPORT_DEPTH_W)
  ) u_reports (
      .clk    (clk),
      .rst_n  (rst_n),
      .s_valid(report_push),
      .s_ready(report_room),
      .s_data ({!drop_job_reg, long_reg || goes_long, short_reg || ends_short}),
      .m_valid(report_valid),
      .m_ready(report_post),
      .m_data (report),
      // verilator lint_off PINCONNECTEMPTY
      // the engine waits for report_room, so the level is not needed
      .level  ()
      // verilator lint_on PINCONNECTEMPTY
  );

  assign rx_done_valid = rst_n && report_valid &&
                         (!report_needs_fill || (last_fills_reg != {FILLS_W{1'b0}}));
  assign rx_done_short = report[0];
  assign rx_done_long = report[1];
  assign report_post = rx_done_valid && rx_done_ready;

  always @(posedge clk) begin
    if (!rst_n) begin
      last_fills_reg <= {FILLS_W{1'b0}};
    end else if (last_fill_over && !(report_post && report_needs_fill)) begin
      last_fills_reg <= last_fills_reg + 1'b1;
    end else if (!last_fill_over && report_post && report_needs_fill) begin
      last_fills_reg <= last_fills_reg - 1'b1;
    end
  end

  // segments to stream chunks
  wire                       chunk_valid;
  wire                       chunk_pop;
  wire [STREAMS*CHUNK_W-1:0] chunk_llrs;
  wire [      STREAMS*5-1:0] chunk_counts;
  wire                       chunk_first;
  wire                       chunk_last;
  wire                       chunk_buf;

  kpd_ldpc_rx_split #(
      .STREAMS(STREAMS)
  ) u_split (
      .clk         (clk),
      .rst_n       (rst_n),
      .seg_valid   (empty_seg || data_seg),
      .seg_ready   (seg_ready),
      .seg_data    (s_axis_llr_tdata),
      .seg_lane    (lane_reg),
      .seg_count   (data_seg ? seg_count : 6'd0),
      .seg_phase   (phase_reg),
      .seg_qm      (cur_qm_reg),
      .seg_first   (first_seg_reg),
      .seg_last    (cb_done),
      .seg_buf     (cur_buf_reg),
      .chunk_valid (chunk_valid),
      .chunk_pop   (chunk_pop),
      .chunk_llrs  (chunk_llrs),
      .chunk_counts(chunk_counts),
      .chunk_first (chunk_first),
      .chunk_last  (chunk_last),
      .chunk_buf   (chunk_buf)
  );

  // streams
  wire [       STREAMS-1:0] stream_full;
  wire [       STREAMS-1:0] stream_done;
  wire [       STREAMS-1:0] stream_valid;
  wire [       STREAMS-1:0] stream_ready;
  wire [       STREAMS-1:0] stream_buf;
  wire [STREAMS*WORD_W-1:0] stream_word;
  wire [ STREAMS*LANES-1:0] stream_mask;
  wire [STREAMS*DATA_W-1:0] stream_data;
  wire [     2*STREAMS-1:0] stream_holds;
  wire                      step = chunk_valid && !(|stream_full);
  wire [      STARTS_W-1:0] chunk_starts = buf_starts_reg[chunk_buf];
  wire [      STARTS_W-1:0] chunk_to_wrap = buf_to_wrap_reg[chunk_buf];
  wire [         NCB_W-1:0] chunk_ncb = buf_cbp_reg[chunk_buf][`KPD_LDPC_P_NCBC];

  assign chunk_pop = step && (&stream_done);

  genvar stream;
  generate
    for (stream = 0; stream < STREAMS; stream = stream + 1) begin : g_stream
      kpd_ldpc_rx_stream u_stream (
          .clk        (clk),
          .rst_n      (rst_n),
          .step       (step),
          .chunk_pop  (chunk_pop),
          .chunk_llrs (chunk_llrs[stream*CHUNK_W+:CHUNK_W]),
          .chunk_count(chunk_counts[stream*5+:5]),
          .chunk_first(chunk_first),
          .chunk_last (chunk_last),
          .chunk_buf  (chunk_buf),
          .start      (chunk_starts[stream*NCB_W+:NCB_W]),
          .to_wrap    (chunk_to_wrap[stream*NCB_W+:NCB_W]),
          .ncb        (chunk_ncb),
          .done       (stream_done[stream]),
          .m_valid    (stream_valid[stream]),
          .m_ready    (stream_ready[stream]),
          .m_buf      (stream_buf[stream]),
          .m_word     (stream_word[stream*WORD_W+:WORD_W]),
          .m_mask     (stream_mask[stream*LANES+:LANES]),
          .m_data     (stream_data[stream*DATA_W+:DATA_W]),
          .full       (stream_full[stream]),
          .holds      (stream_holds[stream*2+:2])
      );
    end
  endgenerate

  // merge and bank queues
  wire [           BANKS-1:0] bank_valid;
  wire [           BANKS-1:0] bank_ready;
  wire [           BANKS-1:0] bank_buf;
  wire [    BANKS*ADDR_W-1:0] bank_addr;
  wire [    BANKS*DATA_W-1:0] bank_data;
  wire [           BANKS-1:0] ram_en;
  wire [           BANKS-1:0] ram_we;
  wire [           BANKS-1:0] ram_buf;
  wire [    BANKS*ADDR_W-1:0] ram_addr;
  wire [BANKS*ACC_WORD_W-1:0] ram_wdata;
  wire [         2*BANKS-1:0] bank_pending;
  // queue levels are read by the bound checker only
  /* verilator lint_off UNUSEDSIGNAL */
  wire [         3*BANKS-1:0] queue_level;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [      BUF_DATA_W-1:0] buf_rdata       [0:1];
  wire [       WRITTEN_W-1:0] buf_written     [0:1];
  wire [           BANKS-1:0] buf_load_written[0:1];

  kpd_ldpc_rx_merge #(
      .STREAMS(STREAMS)
  ) u_merge (
      .s_valid(stream_valid),
      .s_ready(stream_ready),
      .s_buf  (stream_buf),
      .s_word (stream_word),
      .s_mask (stream_mask),
      .s_data (stream_data),
      .m_valid(bank_valid),
      .m_ready(bank_ready),
      .m_buf  (bank_buf),
      .m_addr (bank_addr),
      .m_data (bank_data)
  );

  genvar bank;
  generate
    for (bank = 0; bank < BANKS; bank = bank + 1) begin : g_bank
      kpd_ldpc_rx_bank #(
          .BANK(bank)
      ) u_bank (
          .clk        (clk),
          .rst_n      (rst_n),
          .s_valid    (bank_valid[bank]),
          .s_ready    (bank_ready[bank]),
          .s_buf      (bank_buf[bank]),
          .s_addr     (bank_addr[bank*ADDR_W+:ADDR_W]),
          .s_data     (bank_data[bank*DATA_W+:DATA_W]),
          .written0   (buf_written[0]),
          .written1   (buf_written[1]),
          .rdata0     (buf_rdata[0][bank*ACC_WORD_W+:ACC_WORD_W]),
          .rdata1     (buf_rdata[1][bank*ACC_WORD_W+:ACC_WORD_W]),
          .ram_en     (ram_en[bank]),
          .ram_we     (ram_we[bank]),
          .ram_buf    (ram_buf[bank]),
          .ram_addr   (ram_addr[bank*ADDR_W+:ADDR_W]),
          .ram_wdata  (ram_wdata[bank*ACC_WORD_W+:ACC_WORD_W]),
          .pending    (bank_pending[bank*2+:2]),
          .queue_level(queue_level[bank*3+:3])
      );
    end
  endgenerate

  // combining pass
  wire                  pass_busy;
  wire                  pass_done;
  wire                  pass_rd_en;
  wire [    WORD_W-1:0] pass_rd_word;
  wire                  pass_wr_en;
  wire [    WORD_W-1:0] pass_wr_word;
  wire [ACC_WORD_W-1:0] pass_wr_data;
  reg                   pass_buf_reg;
  wire                  pass_wr_valid;
  wire                  pass_rd_ready;
  wire                  pass_start = |buf_pass_go;
  wire                  pass_pick = buf_pass_go[1];

  // the pass state clears at the first reset edge, so both handshakes are gated
  assign hq_wr_valid = rst_n && pass_wr_valid;
  assign hq_rd_ready = rst_n && pass_rd_ready;

  always @(posedge clk) begin
    if (!rst_n) begin
      pass_buf_reg <= 1'b0;
    end else if (pass_start) begin
      pass_buf_reg <= pass_pick;
    end
  end

  kpd_ldpc_rx_pass u_pass (
      .clk        (clk),
      .rst_n      (rst_n),
      .start      (pass_start),
      .comb_len   (buf_cbp_reg[pass_pick][`KPD_LDPC_P_COMB_LEN]),
      .old_len    (buf_old_reg[pass_pick]),
      .write_back (buf_write_back_reg[pass_pick]),
      .ncb        (buf_cbp_reg[pass_pick][`KPD_LDPC_P_NCBC]),
      .busy       (pass_busy),
      .done       (pass_done),
      .hq_rd_valid(hq_rd_valid && rst_n),
      .hq_rd_ready(pass_rd_ready),
      .hq_rd_data (hq_rd_data),
      .hq_wr_valid(pass_wr_valid),
      .hq_wr_ready(hq_wr_ready),
      .hq_wr_data (hq_wr_data),
      .rd_en      (pass_rd_en),
      .rd_word    (pass_rd_word),
      .rd_data    (buf_rdata[pass_buf_reg]),
      .written    (buf_written[pass_buf_reg]),
      .wr_en      (pass_wr_en),
      .wr_word    (pass_wr_word),
      .wr_data    (pass_wr_data)
  );

  // the two CB buffers
  genvar buffer;
  generate
    for (buffer = 0; buffer < 2; buffer = buffer + 1) begin : g_buffer
      wire [BANKS-1:0] fill_en;
      genvar fill_bank;
      for (fill_bank = 0; fill_bank < BANKS; fill_bank = fill_bank + 1) begin : g_fill
        assign fill_en[fill_bank] = ram_en[fill_bank] && (ram_buf[fill_bank] == buffer);
      end

      wire passing = (pass_buf_reg == buffer) && (buf_state_reg[buffer] == BUF_PASS);
      wire loading = (buf_state_reg[buffer] == BUF_LOAD);
      wire owner = buf_owner_reg[buffer];

      kpd_ldpc_rx_buffer u_buffer (
          .clk         (clk),
          .rst_n       (rst_n),
          .clear       (buf_clear[buffer]),
          .fill_en     (fill_en),
          .fill_we     (ram_we),
          .fill_addr   (ram_addr),
          .fill_wdata  (ram_wdata),
          .pass_rd_en  (pass_rd_en && passing),
          .pass_rd_word(pass_rd_word),
          .pass_wr_en  (pass_wr_en && passing),
          .pass_wr_word(pass_wr_word),
          .pass_wr_data(pass_wr_data),
          .load_en     (loading && ld_en[owner]),
          .load_word   (ld_word[owner*WORD_W+:WORD_W]),
          .load_written(buf_load_written[buffer]),
          .rdata       (buf_rdata[buffer]),
          .written     (buf_written[buffer])
      );

      assign buf_free[buffer] = (buf_state_reg[buffer] == BUF_FREE);
      assign buf_pending[buffer] = |{bank_pending[buffer], bank_pending[2+buffer],
                                     bank_pending[4+buffer], bank_pending[6+buffer],
                                     bank_pending[8+buffer], bank_pending[10+buffer],
                                     bank_pending[12+buffer], bank_pending[14+buffer],
                                     bank_pending[16+buffer], bank_pending[18+buffer],
                                     bank_pending[20+buffer], bank_pending[22+buffer],
                                     bank_pending[24+buffer], bank_pending[26+buffer],
                                     bank_pending[28+buffer], bank_pending[30+buffer],
                                     stream_holds[buffer], stream_holds[2+buffer],
                                     stream_holds[4+buffer], stream_holds[6+buffer],
                                     stream_holds[8+buffer], stream_holds[10+buffer],
                                     stream_holds[12+buffer], stream_holds[14+buffer]};
    end
  endgenerate

  // buffer ownership: fill, pass, load, free
  wire other_older[0:1];
  assign other_older[0] = older_reg;
  assign other_older[1] = !older_reg;

  generate
    for (buffer = 0; buffer < 2; buffer = buffer + 1) begin : g_owner
      wire [2:0] other_state = buf_state_reg[1-buffer];
      wire older_other_filling = other_older[buffer] && (other_state == BUF_FILL);

      assign buf_clear[buffer] = take_cb && (alloc_buf == buffer);
      assign buf_fill_over[buffer] = (buf_state_reg[buffer] == BUF_FILL) &&
          buf_done_reg[buffer] && !buf_pending[buffer] && !older_other_filling;
      assign buf_released[buffer] = (buf_state_reg[buffer] == BUF_LOAD) &&
          ld_done[buf_owner_reg[buffer]];
    end
  endgenerate

  // the older of two filled buffers goes first
  assign buf_pass_go[0] = !pass_busy && (buf_state_reg[0] == BUF_FILLED) &&
                          !(older_reg && (buf_state_reg[1] == BUF_FILLED));
  assign buf_pass_go[1] = !pass_busy && (buf_state_reg[1] == BUF_FILLED) && !buf_pass_go[0];

  // hand-off to the first free core, in CB order
  reg offer_reg;
  reg offer_core_reg;
  reg offer_buf_reg;
  wire [1:0] core_busy;
  assign core_busy[0] = ((buf_state_reg[0] == BUF_LOAD) && (buf_owner_reg[0] == 1'b0)) ||
                        ((buf_state_reg[1] == BUF_LOAD) && (buf_owner_reg[1] == 1'b0));
  assign core_busy[1] = ((buf_state_reg[0] == BUF_LOAD) && (buf_owner_reg[0] == 1'b1)) ||
                        ((buf_state_reg[1] == BUF_LOAD) && (buf_owner_reg[1] == 1'b1));
  wire [1:0] core_free = cb_ready & ~core_busy;
  wire       ready0 = (buf_state_reg[0] == BUF_READY) &&
                      (!older_reg || (buf_state_reg[1] == BUF_LOAD) || buf_free[1]);
  wire       ready1 = (buf_state_reg[1] == BUF_READY) &&
                      (older_reg || (buf_state_reg[0] == BUF_LOAD) || buf_free[0]);
  wire offer_start = !offer_reg && (ready0 || ready1) && (core_free != 2'b00);
  wire handed = offer_reg && cb_ready[offer_core_reg];

  always @(posedge clk) begin
    if (!rst_n) begin
      offer_reg      <= 1'b0;
      offer_core_reg <= 1'b0;
      offer_buf_reg  <= 1'b0;
    end else if (offer_start) begin
      offer_reg      <= 1'b1;
      offer_core_reg <= !core_free[0];
      offer_buf_reg  <= !ready0;
    end else if (handed) begin
      offer_reg <= 1'b0;
    end
  end

  assign buf_handed[0] = handed && (offer_buf_reg == 1'b0);
  assign buf_handed[1] = handed && (offer_buf_reg == 1'b1);
  assign cb_valid[0] = rst_n && offer_reg && (offer_core_reg == 1'b0);
  assign cb_valid[1] = rst_n && offer_reg && (offer_core_reg == 1'b1);
  assign cb_params = buf_cbp_reg[offer_buf_reg];

  // state updates
  generate
    for (buffer = 0; buffer < 2; buffer = buffer + 1) begin : g_state
      always @(posedge clk) begin
        if (!rst_n) begin
          buf_state_reg[buffer] <= BUF_FREE;
          buf_done_reg[buffer]  <= 1'b0;
          buf_owner_reg[buffer] <= 1'b0;
        end else begin
          case (buf_state_reg[buffer])
            BUF_FREE: if (buf_clear[buffer]) buf_state_reg[buffer] <= BUF_FILL;
            BUF_FILL: if (buf_fill_over[buffer]) buf_state_reg[buffer] <= BUF_FILLED;
            BUF_FILLED: if (buf_pass_go[buffer]) buf_state_reg[buffer] <= BUF_PASS;
            BUF_PASS: if (pass_done && (pass_buf_reg == buffer)) buf_state_reg[buffer] <= BUF_READY;
            BUF_READY: begin
              if (buf_handed[buffer]) begin
                buf_state_reg[buffer] <= BUF_LOAD;
                buf_owner_reg[buffer] <= offer_core_reg;
              end
            end
            BUF_LOAD: if (buf_released[buffer]) buf_state_reg[buffer] <= BUF_FREE;
            default: buf_state_reg[buffer] <= BUF_FREE;
          endcase

          if (buf_clear[buffer]) buf_done_reg[buffer] <= 1'b0;
          else if (chunk_pop && chunk_last && (chunk_buf == buffer)) buf_done_reg[buffer] <= 1'b1;
        end
      end

      // CB parameters, written when the fill takes the buffer
      integer start_index;
      always @(posedge clk) begin
        if (!rst_n) begin
          buf_last_reg[buffer] <= 1'b0;
        end else if (buf_clear[buffer]) begin
          buf_last_reg[buffer] <= cmd_last;
        end
      end

      always @(posedge clk) begin
        if (buf_clear[buffer]) begin
          buf_cbp_reg[buffer]        <= cmd_cbp;
          buf_old_reg[buffer]        <= cmd_old;
          buf_write_back_reg[buffer] <= cmd_write_back;
          buf_starts_reg[buffer]     <= cmd_starts;
          for (start_index = 0; start_index < STREAMS; start_index = start_index + 1) begin
            buf_to_wrap_reg[buffer][start_index*NCB_W+:NCB_W] <=
                cmd_ncb - cmd_starts[start_index*NCB_W+:NCB_W];
          end
        end
      end
    end
  endgenerate

  // the buffer taken by a fill becomes the younger one
  always @(posedge clk) begin
    if (!rst_n) begin
      older_reg <= 1'b0;
    end else if (take_cb) begin
      older_reg <= buf_free[!alloc_buf] ? alloc_buf : !alloc_buf;
    end
  end

  // core loads
  genvar core;
  generate
    for (core = 0; core < CORES; core = core + 1) begin : g_load
      wire load_buf = (buf_state_reg[1] == BUF_LOAD) && (buf_owner_reg[1] == core);
      kpd_ldpc_rx_load u_load (
          .clk     (clk),
          .rst_n   (rst_n),
          .ld_en   (ld_en[core]),
          .ld_bank (ld_word[core*WORD_W+:4]),
          .ld_buf  (load_buf),
          .rdata0  (buf_rdata[0]),
          .rdata1  (buf_rdata[1]),
          .written0(buf_load_written[0]),
          .written1(buf_load_written[1]),
          .ld_data (ld_data[core*LOAD_W+:LOAD_W])
      );
    end
  endgenerate

endmodule
