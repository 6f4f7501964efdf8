// Handshake and buffer-ownership checks of kpd_llrbuf
`include "kpd_defs.vh"

module kpd_llrbuf_checker (
    input wire                       clk,
    input wire                       rst_n,
    input wire                       s_win_valid,
    input wire                       s_win_ready,
    input wire [               19:0] s_win_payload,
    input wire                       rd_valid,
    input wire                       rd_ready,
    input wire [`KPD_BUF_W-1:0]      rd_buf,
    input wire [`KPD_ROW_ADDR_W-1:0] rd_row,
    input wire                       rd_resp_valid,
    input wire [      `KPD_BUFS-1:0] buf_alloc,
    input wire [     `KPD_CELLS-1:0] head_bound,
    input wire [ 2*`KPD_CELLS-1:0]   head_buf,
    input wire                       binding,
    input wire [     `KPD_BUF_W-1:0] free_buf,
    input wire                       row_write,
    input wire [     `KPD_BUF_W-1:0] row_write_buf,
    input wire                       beat_drop,
    input wire                       beat_held
);

  // window channel from the planner
  property p_win_hold;
    @(posedge clk) disable iff (!rst_n)
    s_win_valid && !s_win_ready |=> s_win_valid && $stable(s_win_payload);
  endproperty
  a_win_hold : assert property (p_win_hold);

  // row reads from the gather
  property p_rd_hold;
    @(posedge clk) disable iff (!rst_n)
    rd_valid && !rd_ready |=> rd_valid && $stable(rd_buf) && $stable(rd_row);
  endproperty
  a_rd_hold : assert property (p_rd_hold);

  property p_rd_latency;
    @(posedge clk) disable iff (!rst_n)
    rd_valid && rd_ready |-> ##2 rd_resp_valid;
  endproperty
  a_rd_latency : assert property (p_rd_latency);

  property p_rd_no_extra;
    @(posedge clk) disable iff (!rst_n)
    rd_resp_valid |-> $past(rd_valid && rd_ready, 2);
  endproperty
  a_rd_no_extra : assert property (p_rd_no_extra);

  // a buffer serves at most one open window
  genvar first, second;
  generate
    for (first = 0; first < `KPD_CELLS; first = first + 1) begin : g_first
      property p_head_allocated;
        @(posedge clk) disable iff (!rst_n)
        head_bound[first] |-> buf_alloc[head_buf[2*first+:2]];
      endproperty
      a_head_allocated : assert property (p_head_allocated);
      for (second = first + 1; second < `KPD_CELLS; second = second + 1) begin : g_second
        property p_one_owner;
          @(posedge clk) disable iff (!rst_n)
          !(head_bound[first] && head_bound[second] &&
            (head_buf[2*first+:2] == head_buf[2*second+:2]));
        endproperty
        a_one_owner : assert property (p_one_owner);
      end
    end
  endgenerate

  property p_bind_free;
    @(posedge clk) disable iff (!rst_n)
    binding |-> !buf_alloc[free_buf];
  endproperty
  a_bind_free : assert property (p_bind_free);

  // rows are written only into a bound buffer
  property p_write_bound;
    @(posedge clk) disable iff (!rst_n)
    row_write |-> buf_alloc[row_write_buf];
  endproperty
  a_write_bound : assert property (p_write_bound);

  // a beat of a cell on hold waits, even one that looks stale
  property p_no_drop_on_hold;
    @(posedge clk) disable iff (!rst_n)
    !(beat_drop && beat_held);
  endproperty
  a_no_drop_on_hold : assert property (p_no_drop_on_hold);

endmodule

bind kpd_llrbuf kpd_llrbuf_checker u_llrbuf_checker (
    .clk          (clk),
    .rst_n        (rst_n),
    .s_win_valid  (s_win_valid),
    .s_win_ready  (s_win_ready),
    .s_win_payload({s_win_cell, s_win_ctx, s_win_slot, s_win_first_sym, s_win_last_sym}),
    .rd_valid     (rd_valid),
    .rd_ready     (rd_ready),
    .rd_buf       (rd_buf),
    .rd_row       (rd_row),
    .rd_resp_valid(rd_resp_valid),
    .buf_alloc    (buf_alloc_reg),
    .head_bound   (head_bound_reg),
    .head_buf     ({head_buf_reg[3], head_buf_reg[2], head_buf_reg[1], head_buf_reg[0]}),
    .binding      (binding),
    .free_buf     (free_buf),
    .row_write    (s3_wr),
    .row_write_buf(s3_buf_reg),
    .beat_drop    (act_drop),
    .beat_held    (hold_cells[beat_cell])
);
