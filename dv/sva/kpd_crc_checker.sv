// Bound assertions of kpd_crc
module kpd_crc_checker (
    input wire        clk,
    input wire        rst_n,
    input wire        dp_rst_n,
    input wire        crcq_push,
    input wire        crcq_full,
    input wire        desc_pop,
    input wire [ 4:0] desc_level,
    input wire [63:0] head_desc,
    input wire [ 7:0] head_seq,
    input wire        s_valid,
    input wire        s_ready,
    input wire        s_last,
    input wire [ 7:0] s_seq,
    input wire [ 7:0] s_k,
    input wire        verdict_valid,
    input wire        result_event,
    input wire [ 4:0] result_level,
    input wire        m_axis_dci_tvalid,
    input wire        m_axis_dci_tready,
    input wire [63:0] m_axis_dci_tdata,
    input wire        m_axis_dci_tlast
);

  // paths taken for the decode at the head
  reg  [3:0] paths_reg;
  reg  [1:0] beats_reg;
  wire       path_take;
  wire       beat_take;

  assign path_take = s_valid & s_ready;
  assign beat_take = m_axis_dci_tvalid & m_axis_dci_tready;

  always @(posedge clk) begin
    if (!rst_n || !dp_rst_n) begin
      paths_reg <= 4'd0;
    end else if (desc_pop) begin
      paths_reg <= 4'd0;
    end else if (path_take) begin
      paths_reg <= paths_reg + 4'd1;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) beats_reg <= 2'd0;
    else if (beat_take) beats_reg <= beats_reg + 2'd1;
  end

  // verdicts
  verdict_follows_pop :
  assert property (@(posedge clk) disable iff (!rst_n || !dp_rst_n) desc_pop |=> verdict_valid);
  verdict_has_pop :
  assert property (@(posedge clk) disable iff (!rst_n || !dp_rst_n) verdict_valid |-> $past(
      desc_pop
  ));
  pop_after_eight_paths :
  assert property (@(posedge clk) disable iff (!rst_n || !dp_rst_n) desc_pop |-> paths_reg == 4'd8);
  last_on_eighth_path :
  assert property (@(posedge clk) disable iff (!rst_n || !dp_rst_n)
                   path_take |-> (s_last == (paths_reg == 4'd7)));
  path_matches_head :
  assert property (@(posedge clk) disable iff (!rst_n || !dp_rst_n)
                   path_take |-> (s_seq == head_seq) && (s_k == head_desc[28:21]));
  path_needs_descriptor :
  assert property (@(posedge clk) disable iff (!rst_n || !dp_rst_n) path_take |-> desc_level != 5'd0);

  // queues
  descriptor_queue_bound :
  assert property (@(posedge clk) disable iff (!rst_n || !dp_rst_n) desc_level <= 5'd16);
  no_push_when_full :
  assert property (@(posedge clk) disable iff (!rst_n || !dp_rst_n) crcq_push |-> !crcq_full);
  result_queue_bound :
  assert property (@(posedge clk) disable iff (!rst_n || !dp_rst_n) result_level <= 5'd16);
  event_needs_room :
  assert property (@(posedge clk) disable iff (!rst_n || !dp_rst_n) result_event |-> result_level < 5'd16);

  // result stream, kept through the datapath reset
  stream_held :
  assert property (@(posedge clk) disable iff (!rst_n)
                   m_axis_dci_tvalid && !m_axis_dci_tready |=>
                   m_axis_dci_tvalid && $stable(
      m_axis_dci_tdata
  ) && $stable(
      m_axis_dci_tlast
  ));
  last_on_fourth_beat :
  assert property (@(posedge clk) disable iff (!rst_n)
                   m_axis_dci_tvalid |-> (m_axis_dci_tlast == (beats_reg == 2'd3)));

endmodule

bind kpd_crc kpd_crc_checker u_kpd_crc_checker (
    .clk              (clk),
    .rst_n            (rst_n),
    .dp_rst_n         (dp_rst_n),
    .crcq_push        (crcq_push),
    .crcq_full        (crcq_full),
    .desc_pop         (desc_pop),
    .desc_level       (desc_level),
    .head_desc        (head_desc),
    .head_seq         (head_seq),
    .s_valid          (s_valid),
    .s_ready          (s_ready),
    .s_last           (s_last),
    .s_seq            (s_seq),
    .s_k              (s_k),
    .verdict_valid    (verdict_valid),
    .result_event     (result_event),
    .result_level     (result_level),
    .m_axis_dci_tvalid(m_axis_dci_tvalid),
    .m_axis_dci_tready(m_axis_dci_tready),
    .m_axis_dci_tdata (m_axis_dci_tdata),
    .m_axis_dci_tlast (m_axis_dci_tlast)
);
