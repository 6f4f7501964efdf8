// Code length, rate-matching mode and information set of one candidate
//
// A start pulse with K and the AL sets N, the mode and the bounds of the
// rate-matching set over two cycles. We then walk the reliability rows from
// the most reliable end, 16 positions a cycle, and keep the first K positions
// below N that are outside the rate-matching set. The walk always takes all
// 32 rows, so the information set is complete 37 cycles after the start.
// Each row is looked up a cycle ahead and already mapped for the chosen N, so
// the eligibility compare starts from registers alone.
`include "kpd_defs.vh"

module kpd_rr_frozen (
    input  wire                   clk,
    input  wire                   rst_n,
    input  wire                   start,
    input  wire [   `KPD_K_W-1:0] k,
    input  wire [            2:0] al,
    output wire [`KPD_NLOG_W-1:0] nlog,
    output wire [            4:0] n_select,
    output wire                   repeat_mode,
    output wire                   puncture_mode,
    output wire [           10:0] e_len,
    output wire [            9:0] skip_len,
    output wire                   done,
    output wire [  `KPD_NMAX-1:0] info
);

  `include "kpd_tab_reliability.vh"
  `include "kpd_tab_subblock.vh"

  localparam ROWS = 32;
  localparam ROW_POS = 16;
  localparam POS_W = 9;
  localparam N_LOW = 5;
  localparam N_OPTIONS = 5;

  localparam [1:0] W_IDLE = 2'd0;
  localparam [1:0] W_PARAM = 2'd1;
  localparam [1:0] W_WALK = 2'd2;
  localparam [1:0] W_DRAIN = 2'd3;

  integer idx;
  integer option;

  // inverse of the sub-block pattern
  function [4:0] pattern_inverse;
    input [4:0] block;
    integer b;
    begin
      pattern_inverse = 5'd0;
      for (b = 0; b < 32; b = b + 1) begin
        if (kpd_tab_subblock(b[4:0]) == block) pattern_inverse = b[4:0];
      end
    end
  endfunction

  // sub-block of a position, shift = log2 N - 5
  function [4:0] pos_shifted;
    input [8:0] value;
    input [2:0] shift;
    begin
      case (shift)
        3'd0:    pos_shifted = value[4:0];
        3'd1:    pos_shifted = value[5:1];
        3'd2:    pos_shifted = value[6:2];
        3'd3:    pos_shifted = value[7:3];
        default: pos_shifted = value[8:4];
      endcase
    end
  endfunction

  // position in the circular buffer, before rate matching
  function [9:0] pos_index_of;
    input [8:0] value;
    input [2:0] shift;
    begin
      pos_index_of = ({5'd0, pattern_inverse(pos_shifted(value, shift))} << shift) |
          ({1'b0, value} & ((10'd1 << shift) - 10'd1));
    end
  endfunction

  function [3:0] ceil_log2;
    input [10:0] value;
    integer b;
    begin
      ceil_log2 = 4'd0;
      for (b = 0; b < 11; b = b + 1) begin
        if ((value - 11'd1) >> b != 11'd0) ceil_log2 = b[3:0] + 4'd1;
      end
    end
  endfunction

  reg  [          1:0] state_reg;
  reg  [ `KPD_K_W-1:0] k_reg;
  reg  [         10:0] e_reg;
  reg  [         12:0] high_offset_reg;
  reg  [         13:0] low_offset_reg;
  reg  [          3:0] n_reg;
  reg  [N_OPTIONS-1:0] n_select_reg;
  reg                  repeat_reg;
  reg                  puncture_reg;
  reg  [          9:0] skip_reg;
  reg  [          9:0] t_reg;
  reg  [          4:0] row_reg;
  reg  [          8:0] remaining_reg;
  reg                  done_reg;
  reg  [`KPD_NMAX-1:0] info_reg;

  // code length
  wire [          4:0] l_value;
  wire [         10:0] e_value;
  wire [          3:0] e_log;
  wire [          3:0] k_log;
  wire [         14:0] e_times8;
  wire [         14:0] half_times9;
  wire [         14:0] e_times9;
  wire [         12:0] k_times16;
  reg  [          3:0] n1;
  reg  [          3:0] n_min;

  assign l_value = 5'd1 << al;
  assign e_value     = {l_value, 6'd0} + {1'b0, l_value, 5'd0} + {3'b0, l_value, 3'd0} +
                       {4'b0, l_value, 2'd0};
  assign e_log = ceil_log2(e_value);
  assign k_log = ceil_log2({3'd0, k});
  assign e_times8 = {1'b0, e_value, 3'd0};
  assign half_times9 = (15'd9 << e_log) >> 1;
  assign e_times9 = {1'b0, e_value, 3'd0} + {4'd0, e_value};
  assign k_times16 = {1'b0, k, 4'd0};

  always @* begin
    n1 = ((e_times8 <= half_times9) && ({2'd0, k_times16} < e_times9)) ? e_log - 4'd1 : e_log;
    n_min = (n1 < k_log + 4'd3) ? n1 : k_log + 4'd3;
    if (n_min > 4'd9) n_min = 4'd9;
    if (n_min < 4'd5) n_min = 4'd5;
  end

  // one-hot code length, n = 5 to 9
  wire [N_OPTIONS-1:0] n_onehot;

  genvar n_code;
  generate
    for (n_code = 0; n_code < N_OPTIONS; n_code = n_code + 1) begin : g_onehot
      localparam [3:0] N_LOG = N_LOW + n_code;
      assign n_onehot[n_code] = (n_min == N_LOG);
    end
  endgenerate

  // mode and the bounds of the rate-matching set
  wire [10:0] n_value;
  wire [13:0] e_times7;
  wire [12:0] high_offset;
  wire [13:0] low_offset;

  assign n_value     = 11'd1 << n_reg;
  assign e_times7    = {e_reg, 3'd0} - {3'd0, e_reg};
  // The E terms of the bounds depend on the AL alone, so they are formed at
  // the start and only one adder is left after the shift by n.
  assign high_offset = 13'd3 - {1'b0, e_value, 1'b0};
  assign low_offset  = 14'd15 - {1'b0, e_value, 2'd0};

  // The bound is formed for every n with n_value as a constant, and n_reg
  // only selects the result.
  wire [16*10-1:0] t_by_n;

  genvar n_option;
  generate
    // n_value is zero past 10, and the bound is then the offset alone
    for (n_option = 11; n_option < 16; n_option = n_option + 1) begin : g_no_bound
      assign t_by_n[n_option*10+:10] = high_offset_reg[11:2];
    end
    for (n_option = 0; n_option < 11; n_option = n_option + 1) begin : g_bound
      localparam [10:0] N_VALUE = 11'd1 << n_option;
      localparam [12:0] THREE_N = {1'b0, N_VALUE, 1'b0} | {2'b0, N_VALUE};
      localparam [13:0] NINE_N = {N_VALUE, 3'd0} | {3'b0, N_VALUE};
      // verilator lint_off UNUSEDSIGNAL
      // the low bits drop out of the ceiling divisions by 4 and 16
      wire [12:0] high = THREE_N + high_offset_reg;
      wire [13:0] low = NINE_N + low_offset_reg;
      // verilator lint_on UNUSEDSIGNAL
      assign t_by_n[n_option*10+:10] = ({e_reg, 2'd0} >= THREE_N) ? high[11:2] : low[13:4];
    end
  endgenerate

  // row lookup one cycle ahead
  // row_reg also loads row_next, so the lookup registers always hold the row
  // that row_reg names.
  reg  [              4:0] row_next;
  wire [ROW_POS*POS_W-1:0] next_pos;
  reg  [        POS_W-1:0] pos;
  reg  [              9:0] index_pick;
  reg                      below_pick;
  reg  [   ROW_POS*10-1:0] next_index;
  reg  [      ROW_POS-1:0] next_below;

  always @* begin
    case (state_reg)
      W_IDLE:  row_next = ROWS[4:0] - 5'd1;
      W_WALK:  row_next = row_reg - 5'd1;
      default: row_next = row_reg;
    endcase
  end

  assign next_pos = kpd_tab_rel_row(row_next);

  always @* begin
    for (idx = 0; idx < ROW_POS; idx = idx + 1) begin
      pos        = next_pos[idx*POS_W+:POS_W];
      index_pick = 10'd0;
      below_pick = 1'b0;
      for (option = 0; option < N_OPTIONS; option = option + 1) begin
        if (n_select_reg[option]) begin
          index_pick = index_pick | pos_index_of(pos, option[2:0]);
          below_pick = below_pick | ({2'd0, pos} < (11'd32 << option));
        end
      end
      next_index[idx*10+:10] = index_pick;
      next_below[idx]        = below_pick;
    end
  end

  reg [ROW_POS*POS_W-1:0] row_pos_reg;
  reg [   ROW_POS*10-1:0] row_index_reg;
  reg [      ROW_POS-1:0] row_below_reg;

  always @(posedge clk) begin
    row_pos_reg   <= next_pos;
    row_index_reg <= next_index;
    row_below_reg <= next_below;
  end

  // rate-matching set membership of one row
  reg [ROW_POS-1:0] eligible;
  reg [        9:0] pos_index;
  reg               in_set;

  always @* begin
    for (idx = 0; idx < ROW_POS; idx = idx + 1) begin
      pos_index = row_index_reg[idx*10+:10];
      if (repeat_reg) in_set = 1'b0;
      else if (puncture_reg) begin
        in_set = (pos_index < skip_reg) | ({1'b0, row_pos_reg[idx*POS_W+:POS_W]} < t_reg);
      end else in_set = ({1'b0, pos_index} >= e_reg);
      eligible[idx] = row_below_reg[idx] & ~in_set;
    end
  end

  // quota, most reliable entry first
  reg [      ROW_POS-1:0] elig_reg;
  reg [ROW_POS*POS_W-1:0] elig_pos_reg;
  reg                     elig_valid_reg;
  reg [      ROW_POS-1:0] take_reg;
  reg [ROW_POS*POS_W-1:0] take_pos_reg;
  reg [      ROW_POS-1:0] take;
  reg [              4:0] ahead;
  reg [              4:0] elig_count;
  reg [              8:0] remaining_next;

  always @* begin
    ahead = 5'd0;
    for (idx = ROW_POS - 1; idx >= 0; idx = idx - 1) begin
      take[idx] = elig_reg[idx] & ({4'd0, ahead} < remaining_reg);
      ahead     = ahead + {4'd0, elig_reg[idx]};
    end
  end

  // The row takes min(eligible, remaining) entries, so the quota is
  // updated from the popcount alone and not from the take vector.
  always @* begin
    elig_count = 5'd0;
    for (idx = 0; idx < ROW_POS; idx = idx + 1) begin
      elig_count = elig_count + {4'd0, elig_reg[idx]};
    end
    if ({4'd0, elig_count} >= remaining_reg) remaining_next = 9'd0;
    else remaining_next = remaining_reg - {4'd0, elig_count};
  end

  // information set update
  reg [`KPD_NMAX-1:0] info_set;

  always @* begin
    info_set = info_reg;
    for (idx = 0; idx < ROW_POS; idx = idx + 1) begin
      if (take_reg[idx]) info_set[take_pos_reg[idx*POS_W+:POS_W]] = 1'b1;
    end
  end

  // control
  reg [2:0] drain_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      state_reg      <= W_IDLE;
      done_reg       <= 1'b0;
      elig_valid_reg <= 1'b0;
    end else begin
      elig_valid_reg <= (state_reg == W_WALK);
      case (state_reg)
        W_IDLE: begin
          if (start) begin
            state_reg <= W_PARAM;
            done_reg  <= 1'b0;
          end
        end
        W_PARAM: state_reg <= W_WALK;
        W_WALK:  if (row_reg == 5'd0) state_reg <= W_DRAIN;
        default: begin
          if (drain_reg == 3'd2) begin
            state_reg <= W_IDLE;
            done_reg  <= 1'b1;
          end
        end
      endcase
    end
  end

  always @(posedge clk) begin
    case (state_reg)
      W_IDLE: begin
        if (start) begin
          k_reg           <= k;
          e_reg           <= e_value;
          n_reg           <= n_min;
          n_select_reg    <= n_onehot;
          high_offset_reg <= high_offset;
          low_offset_reg  <= low_offset;
        end
        row_reg   <= row_next;
        drain_reg <= 3'd0;
      end
      W_PARAM: begin
        repeat_reg   <= (e_reg >= n_value);
        puncture_reg <= (e_reg < n_value) & ({2'b0, k_reg, 4'd0} <= e_times7);
        skip_reg     <= n_value[9:0] - e_reg[9:0];
        t_reg        <= t_by_n[n_reg*10+:10];
      end
      W_WALK:  row_reg <= row_next;
      default: drain_reg <= drain_reg + 3'd1;
    endcase
  end

  always @(posedge clk) begin
    elig_reg     <= eligible;
    elig_pos_reg <= row_pos_reg;
    take_reg     <= elig_valid_reg ? take : {ROW_POS{1'b0}};
    take_pos_reg <= elig_pos_reg;
    if (state_reg == W_IDLE) remaining_reg <= {1'b0, k};
    else if (elig_valid_reg) remaining_reg <= remaining_next;
    if (state_reg == W_PARAM) info_reg <= {`KPD_NMAX{1'b0}};
    else info_reg <= info_set;
  end

  assign nlog          = n_reg;
  assign n_select      = n_select_reg;
  assign repeat_mode   = repeat_reg;
  assign puncture_mode = puncture_reg;
  assign e_len         = e_reg;
  assign skip_len      = skip_reg;
  assign done          = done_reg;
  assign info          = info_reg;

endmodule
