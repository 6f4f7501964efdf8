// In-order queue and release of the estimator
//
// A group waits here until the four DMRS REs after it in its unit have
// arrived or its unit has ended, then leaves with the LS values of offsets -3
// to +4 and the masks of its two smoothing windows (this DMRS and the next).
// Offsets -3 to -1 come from a history of the groups already released.
// Tokens arrive after the DMRS delay, so a blocked head has at most three
// groups of its unit behind it and no more than five entries are ever used.
`include "kpd_ceq_defs.vh"

module kpd_ceq_est_queue #(
    parameter INFO_W = 34
) (
    input  wire                                         clk,
    input  wire                                         rst_n,
    input  wire                                         ls_valid,
    input  wire                                         ls_marker,
    input  wire                                         ls_unit_start,
    input  wire                                         ls_unit_end,
    input  wire [                                  1:0] ls_width,
    input  wire [                           INFO_W-1:0] ls_info,
    input  wire [  `KPD_CEQ_ANTENNAS*`KPD_CEQ_RE_W-1:0] ls_dmrs,
    input  wire [               `KPD_CEQ_PAYLOAD_W-1:0] ls_payload,
    output reg                                          win_valid,
    output reg                                          win_marker,
    output reg  [                           INFO_W-1:0] win_info,
    output reg  [               `KPD_CEQ_PAYLOAD_W-1:0] win_payload,
    output reg  [8*`KPD_CEQ_ANTENNAS*`KPD_CEQ_RE_W-1:0] win_ls,
    output reg  [                                  7:0] win_mask_cur,
    output reg  [                                  7:0] win_mask_next,
    output reg  [                                  2:0] win_count_cur,
    output reg  [                                  2:0] win_count_next,
    output reg                                          win_first,
    output reg                                          win_last,
    output reg                                          win_sample
);

  localparam DEPTH_W = 3;
  localparam DEPTH = 1 << DEPTH_W;
  localparam LOOK_AHEAD = 4;
  localparam LOOK_BEHIND = 3;
  localparam WINDOW = LOOK_BEHIND + 1 + LOOK_AHEAD;
  localparam LS_W = `KPD_CEQ_ANTENNAS * `KPD_CEQ_RE_W;
  localparam SIDE_W = 1 + 1 + 1 + 2 + INFO_W;
  localparam SIDE_UNIT_END = INFO_W + 2;
  localparam [3:0] CENTRE = LOOK_BEHIND;

  function [2:0] window_count;
    input [7:0] bits;
    integer k;
    begin
      window_count = 3'd0;
      for (k = 0; k < WINDOW; k = k + 1) window_count = window_count + {2'd0, bits[k]};
    end
  endfunction

  // queue storage in flops, behind the pointers
  reg     [            SIDE_W-1:0] side_mem        [      0:DEPTH-1];
  reg     [              LS_W-1:0] ls_mem          [      0:DEPTH-1];
  reg     [`KPD_CEQ_PAYLOAD_W-1:0] payload_mem     [      0:DEPTH-1];
  reg     [           DEPTH_W-1:0] rd_ptr_reg;
  reg     [           DEPTH_W-1:0] wr_ptr_reg;
  reg     [             DEPTH_W:0] count_reg;
  wire                             push;
  wire                             pop;

  // head and look-ahead
  wire                             head_marker;
  wire                             head_unit_start;
  wire                             head_unit_end;
  wire    [                   1:0] head_width;
  wire    [            INFO_W-1:0] head_info;
  reg     [        LOOK_AHEAD-1:0] end_at;
  reg     [          LOOK_AHEAD:0] ahead_valid;
  reg                              window_closed;

  // history of released LS values of the unit, index 0 is offset -1
  reg     [              LS_W-1:0] hist_ls_reg     [0:LOOK_BEHIND-1];
  reg     [                   1:0] hist_len_reg;
  wire    [                   1:0] behind;

  // window masks, bit k is offset k - 3
  reg     [            WINDOW-1:0] present;
  reg     [            WINDOW-1:0] span_cur;
  reg     [            WINDOW-1:0] span_next;
  wire    [            WINDOW-1:0] mask_cur;
  wire    [            WINDOW-1:0] mask_next;

  integer                          offset;

  assign {head_marker, head_unit_start, head_unit_end, head_width, head_info} =
      side_mem[rd_ptr_reg];

  // a unit's end closes the window of every group before it
  always @* begin
    for (offset = 0; offset < LOOK_AHEAD; offset = offset + 1) begin
      end_at[offset] = side_mem[rd_ptr_reg+offset[DEPTH_W-1:0]][SIDE_UNIT_END];
    end
    ahead_valid[0] = 1'b1;
    for (offset = 1; offset <= LOOK_AHEAD; offset = offset + 1) begin
      ahead_valid[offset] = ahead_valid[offset-1] && !end_at[offset-1] &&
                            count_reg > offset[DEPTH_W:0];
    end
    window_closed = count_reg > LOOK_AHEAD[DEPTH_W:0];
    for (offset = 0; offset < LOOK_AHEAD; offset = offset + 1) begin
      if (count_reg > offset[DEPTH_W:0] && end_at[offset]) window_closed = 1'b1;
    end
  end

  assign pop  = (count_reg != {(DEPTH_W + 1) {1'b0}}) && (head_marker || window_closed);
  assign push = ls_valid;

  always @(posedge clk) begin
    if (push) begin
      side_mem[wr_ptr_reg]    <= {ls_marker, ls_unit_start, ls_unit_end, ls_width, ls_info};
      ls_mem[wr_ptr_reg]      <= ls_dmrs;
      payload_mem[wr_ptr_reg] <= ls_payload;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      rd_ptr_reg <= {DEPTH_W{1'b0}};
      wr_ptr_reg <= {DEPTH_W{1'b0}};
      count_reg  <= {(DEPTH_W + 1) {1'b0}};
    end else begin
      if (push) wr_ptr_reg <= wr_ptr_reg + 1'b1;
      if (pop) rd_ptr_reg <= rd_ptr_reg + 1'b1;
      if (push && !pop) count_reg <= count_reg + 1'b1;
      else if (pop && !push) count_reg <= count_reg - 1'b1;
    end
  end

  // window masks
  assign behind = head_unit_start ? 2'd0 : hist_len_reg;

  always @* begin
    for (offset = 0; offset < LOOK_BEHIND; offset = offset + 1) begin
      present[offset] = behind >= LOOK_BEHIND[1:0] - offset[1:0];
    end
    present[LOOK_BEHIND] = 1'b1;
    for (offset = 1; offset <= LOOK_AHEAD; offset = offset + 1) begin
      present[LOOK_BEHIND+offset] = ahead_valid[offset];
    end
    if (head_marker) present = {WINDOW{1'b0}};
    for (offset = 0; offset < WINDOW; offset = offset + 1) begin
      span_cur[offset] = (offset[3:0] + {2'd0, head_width} >= CENTRE) &&
                         (offset[3:0] <= CENTRE + {2'd0, head_width});
      span_next[offset] = (offset[3:0] + {2'd0, head_width} >= CENTRE + 4'd1) &&
                          (offset[3:0] <= CENTRE + 4'd1 + {2'd0, head_width});
    end
  end

  assign mask_cur  = present & span_cur;
  assign mask_next = present & span_next;

  // history of the unit
  always @(posedge clk) begin
    if (!rst_n) begin
      hist_len_reg <= 2'd0;
    end else if (pop && !head_marker && behind != LOOK_BEHIND[1:0]) begin
      hist_len_reg <= behind + 2'd1;
    end
  end

  always @(posedge clk) begin
    if (pop && !head_marker) begin
      hist_ls_reg[0] <= ls_mem[rd_ptr_reg];
      hist_ls_reg[1] <= hist_ls_reg[0];
      hist_ls_reg[2] <= hist_ls_reg[1];
    end
  end

  // window stage
  always @(posedge clk) begin
    if (!rst_n) begin
      win_valid <= 1'b0;
    end else begin
      win_valid <= pop;
    end
  end

  always @(posedge clk) begin
    if (pop) begin
      win_marker <= head_marker;
      win_info <= head_info;
      win_payload <= payload_mem[rd_ptr_reg];
      win_ls <= {
        ls_mem[rd_ptr_reg+3'd4],
        ls_mem[rd_ptr_reg+3'd3],
        ls_mem[rd_ptr_reg+3'd2],
        ls_mem[rd_ptr_reg+3'd1],
        ls_mem[rd_ptr_reg],
        hist_ls_reg[0],
        hist_ls_reg[1],
        hist_ls_reg[2]
      };
      win_mask_cur <= mask_cur;
      win_mask_next <= mask_next;
      win_count_cur <= window_count(mask_cur);
      win_count_next <= window_count(mask_next);
      win_first <= head_marker || head_unit_start;
      win_last <= head_marker || head_unit_end;
      win_sample <= !head_marker && !head_unit_start;
    end
  end

endmodule
