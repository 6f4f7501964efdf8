// FIFO harness: one tracked word, level and handshake checks
module kpd_fifo_props #(
    parameter WIDTH   = 4,
    parameter DEPTH_W = 2
) (
    input wire             clk,
    input wire             rst_n,
    input wire             s_valid,
    input wire [WIDTH-1:0] s_data,
    input wire             m_ready,
    input wire             track_pick
);

  localparam DEPTH = 1 << DEPTH_W;

  wire               s_ready;
  wire               m_valid;
  wire [  WIDTH-1:0] m_data;
  wire [  DEPTH_W:0] level;

  kpd_fifo #(
      .WIDTH  (WIDTH),
      .DEPTH_W(DEPTH_W)
  ) u_fifo (
      .clk    (clk),
      .rst_n  (rst_n),
      .s_valid(s_valid),
      .s_ready(s_ready),
      .s_data (s_data),
      .m_valid(m_valid),
      .m_ready(m_ready),
      .m_data (m_data),
      .level  (level)
  );

  wire push = s_valid & s_ready;
  wire pop  = m_valid & m_ready;

  // reference level
  reg [DEPTH_W:0] model_level;
  always @(posedge clk) begin
    if (!rst_n) model_level <= '0;
    else model_level <= model_level + push - pop;
  end

  // tracked word and the words queued ahead of it
  reg             tracking;
  reg [WIDTH-1:0] track_data;
  reg [DEPTH_W:0] track_ahead;
  wire            track_start = push & track_pick & ~tracking;
  wire            track_head  = tracking & (track_ahead == '0);

  always @(posedge clk) begin
    if (!rst_n) begin
      tracking <= 1'b0;
      track_ahead <= '0;
    end else if (track_start) begin
      tracking <= 1'b1;
      track_data <= s_data;
      track_ahead <= level - pop;
    end else if (tracking & pop) begin
      if (track_head) tracking <= 1'b0;
      else track_ahead <= track_ahead - 1'b1;
    end
  end

  // previous cycle, for the restricted form
  reg             started = 1'b0;
  reg             prev_rst_n;
  reg             prev_stall;
  reg [WIDTH-1:0] prev_m_data;
  always @(posedge clk) begin
    started <= 1'b1;
    prev_rst_n <= rst_n;
    prev_stall <= m_valid & ~m_ready;
    prev_m_data <= m_data;
  end

`ifdef FORMAL
  assume property (@(posedge clk) started || !rst_n);

  a_level_bound : assert property (@(posedge clk) !rst_n || level <= DEPTH);
  a_level_count : assert property (@(posedge clk) !rst_n || level == model_level);
  a_valid_empty : assert property (@(posedge clk) !rst_n || m_valid == (level != 0));
  a_output_hold : assert property (@(posedge clk)
      !(rst_n && prev_rst_n && prev_stall) || (m_valid && m_data == prev_m_data));
  a_track_head : assert property (@(posedge clk)
      !(rst_n && track_head) || (m_valid && m_data == track_data));
`else
  a_level_bound : assert property (@(posedge clk) disable iff (!rst_n) level <= DEPTH);
  a_level_count : assert property (@(posedge clk) disable iff (!rst_n) level == model_level);
  a_valid_empty : assert property (@(posedge clk) disable iff (!rst_n) m_valid == (level != 0));
  a_output_hold : assert property (@(posedge clk) disable iff (!rst_n)
      m_valid && !m_ready |=> m_valid && $stable(m_data));
  a_track_head : assert property (@(posedge clk) disable iff (!rst_n)
      track_head |-> m_valid && m_data == track_data);
`endif

endmodule
