// Pass 2 harness: per-slot limits, whole sets and priority order on cell 0
`include "kpd_defs.vh"

module kpd_plan_props (
    input wire clk,
    input wire rst_n,
    input wire start,

    // configuration of cell 0, taken while pass 2 is idle
    input wire [ `KPD_SLOT_W-1:0] in_slot,
    input wire [  `KPD_BWP_W-1:0] in_bwp,
    input wire [   `KPD_MU_W-1:0] in_mu,
    input wire                    in_size_drop,
    input wire                    in_primary,
    input wire [             3:0] in_set_css,
    input wire [             7:0] in_set_cs,
    input wire [             7:0] in_set_occ,
    input wire [            23:0] in_cs_nce,
    input wire [             5:0] in_cs_dur,
    input wire [             2:0] in_cs_scr,
    input wire [             3:0] in_win_valid,
    input wire [            11:0] in_win_ctx,
    input wire [            15:0] in_win_first,
    input wire [            23:0] in_m_max,
    input wire [            31:0] in_c_max,
    input wire [             4:0] in_n_cap,
    input wire [            15:0] in_n_cells,

    input  wire [31:0] rd_data,
    output wire        div_start,
    output wire [ 1:0] div_size,
    output wire [33:0] div_dividend,
    output wire [16:0] div_divisor,
    input  wire        div_done,
    input  wire [33:0] div_quotient,
    input  wire [16:0] div_remainder,
    input  wire        m_commit_ready
);

  // Sets 0 to 3 of cell 0 are used, each with occasions at symbols 0 and 1.
  // Sets 4 to 9 and cells 1 to 3 monitor nothing.
  localparam CELLS = `KPD_CELLS;
  localparam COUNT_W = 7;

  // pass 2 states
  localparam [3:0] P_IDLE = 4'd0;
  localparam [3:0] P_LIMITS = 4'd1;
  localparam [3:0] P_SIZES = 4'd2;
  localparam [3:0] P_SET = 4'd3;
  localparam [3:0] P_LIST = 4'd11;
  localparam [3:0] P_DROP = 4'd12;
  localparam [3:0] P_COMMIT = 4'd13;

  // list states
  localparam [2:0] L_IDLE = 3'd0;
  localparam [2:0] L_MAP_CLR = 3'd4;
  localparam [2:0] L_MAP_RD = 3'd5;
  localparam [2:0] L_NEW_WR = 3'd6;
  localparam [2:0] L_ROLL = 3'd7;

  // limit states
  localparam [2:0] M_IDLE = 3'd0;
  localparam [2:0] M_SCALE = 3'd1;
  localparam [2:0] M_PRODUCT = 3'd2;
  localparam [2:0] M_DIV_M = 3'd3;
  localparam [2:0] M_DIV_C = 3'd4;

  // configuration held while pass 2 is busy
  reg [ `KPD_SLOT_W-1:0] cfg_slot;
  reg [  `KPD_BWP_W-1:0] cfg_bwp;
  reg [   `KPD_MU_W-1:0] cfg_mu;
  reg                    cfg_size_drop;
  reg                    cfg_primary;
  reg [             3:0] cfg_set_css;
  reg [             7:0] cfg_set_cs;
  reg [             7:0] cfg_set_occ;
  reg [            23:0] cfg_cs_nce;
  reg [             5:0] cfg_cs_dur;
  reg [             2:0] cfg_cs_scr;
  reg [             3:0] cfg_win_valid;
  reg [            11:0] cfg_win_ctx;
  reg [            15:0] cfg_win_first;
  reg [            23:0] cfg_m_max;
  reg [            31:0] cfg_c_max;
  reg [             4:0] cfg_n_cap;
  reg [            15:0] cfg_n_cells;

  wire                   busy;
  wire                   hold = busy | start;

  always @(posedge clk) begin
    if (!hold) begin
      cfg_slot <= in_slot;
      cfg_bwp <= in_bwp;
      cfg_mu <= in_mu;
      cfg_size_drop <= in_size_drop;
      cfg_primary <= in_primary;
      cfg_set_css <= in_set_css;
      cfg_set_cs <= in_set_cs;
      cfg_set_occ <= in_set_occ;
      cfg_cs_nce <= in_cs_nce;
      cfg_cs_dur <= in_cs_dur;
      cfg_cs_scr <= in_cs_scr;
      cfg_win_valid <= in_win_valid;
      cfg_win_ctx <= in_win_ctx;
      cfg_win_first <= in_win_first;
      cfg_m_max <= in_m_max;
      cfg_c_max <= in_c_max;
      cfg_n_cap <= in_n_cap;
      cfg_n_cells <= in_n_cells;
    end
  end

  // cell 0 slices of the pass 2 tables
  wire [139:0] occ_cell;
  genvar set;
  generate
    for (set = 0; set < 10; set = set + 1) begin : g_occ
      if (set < 4) begin : g_used
        assign occ_cell[set*14+:14] = {12'd0, cfg_set_occ[set*2+:2]};
      end else begin : g_unused
        assign occ_cell[set*14+:14] = 14'd0;
      end
    end
  endgenerate

  wire                        m_commit_valid;
  wire [     `KPD_CELL_W-1:0] m_commit_cell;
  wire [      `KPD_CTX_W-1:0] m_commit_ctx;
  wire [                 6:0] m_commit_c_count;
  wire [                 6:0] m_commit_s_count;
  wire                        desc_wr_en;
  wire [`KPD_DESC_ADDR_W-1:0] desc_wr_addr;
  wire [     `KPD_DESC_W-1:0] desc_wr_data;
  wire [ 2*`KPD_CAUSE_W-1:0] err_add;
  wire                        rd_en;
  wire [ `KPD_CFG_ADDR_W-1:0] rd_addr;

  kpd_plan_pass2 u_pass2 (
      .clk             (clk),
      .rst_n           (rst_n),
      .start           (start),
      .start_cell      ({`KPD_CELL_W{1'b0}}),
      .busy            (busy),
      .cell_slot       ({{((CELLS - 1) * `KPD_SLOT_W) {1'b0}}, cfg_slot}),
      .cell_bwp        ({{((CELLS - 1) * `KPD_BWP_W) {1'b0}}, cfg_bwp}),
      .cell_mu         ({{((CELLS - 1) * `KPD_MU_W) {1'b0}}, cfg_mu}),
      .cell_size_drop  ({{(CELLS - 1) {1'b0}}, cfg_size_drop}),
      .cs_nce          ({{((CELLS - 1) * 24) {1'b0}}, cfg_cs_nce}),
      .cs_dur          ({{((CELLS - 1) * 6) {1'b0}}, cfg_cs_dur}),
      .cs_scr          ({{((CELLS - 1) * 3) {1'b0}}, cfg_cs_scr}),
      .set_css         ({{((CELLS - 1) * 10) {1'b0}}, 6'd0, cfg_set_css}),
      .set_cs          ({{((CELLS - 1) * 20) {1'b0}}, 12'd0, cfg_set_cs}),
      .set_occ         ({{((CELLS - 1) * 140) {1'b0}}, occ_cell}),
      .win_valid       ({{((CELLS - 1) * 4) {1'b0}}, cfg_win_valid}),
      .win_ctx         ({{((CELLS - 1) * 12) {1'b0}}, cfg_win_ctx}),
      .win_first       ({{((CELLS - 1) * 16) {1'b0}}, cfg_win_first}),
      .cfg_cell_primary({{(CELLS - 1) {1'b0}}, cfg_primary}),
      .cfg_m_max       (cfg_m_max),
      .cfg_c_max       (cfg_c_max),
      .cfg_n_cap       (cfg_n_cap),
      .cfg_n_cells     (cfg_n_cells),
      .rd_en           (rd_en),
      .rd_addr         (rd_addr),
      .rd_data         (rd_data),
      .div_start       (div_start),
      .div_size        (div_size),
      .div_dividend    (div_dividend),
      .div_divisor     (div_divisor),
      .div_done        (div_done),
      .div_quotient    (div_quotient),
      .div_remainder   (div_remainder),
      .m_commit_valid  (m_commit_valid),
      .m_commit_ready  (m_commit_ready),
      .m_commit_cell   (m_commit_cell),
      .m_commit_ctx    (m_commit_ctx),
      .m_commit_c_count(m_commit_c_count),
      .m_commit_s_count(m_commit_s_count),
      .desc_wr_en      (desc_wr_en),
      .desc_wr_addr    (desc_wr_addr),
      .desc_wr_data    (desc_wr_data),
      .err_add         (err_add)
  );

  // pass 2, list and limit internals
  wire [3:0] pass_state = u_pass2.state_reg;
  wire       cell_start = u_pass2.cell_start;
  wire       checkpoint = u_pass2.list_checkpoint;
  wire       list_add = u_pass2.list_add;
  wire       list_commit = u_pass2.list_commit;
  wire       rolled = u_pass2.list_rolled;
  wire [4:0] visit = u_pass2.visit_reg;
  wire [3:0] visit_set = u_pass2.visit_set;
  wire       visit_css = u_pass2.visit_css;
  wire [5:0] m_limit = u_pass2.m_limit;
  wire [7:0] c_limit = u_pass2.c_limit;
  wire [2:0] list_state = u_pass2.u_list.state_reg;
  wire [6:0] dec_count = u_pass2.u_list.dec_count_reg;
  wire [8:0] cce_count = u_pass2.u_list.cce_count_reg;
  wire [1:0] commit_window = u_pass2.u_list.commit_reg;
  wire       new_class = u_pass2.u_list.decode_class;
  wire [1:0] new_window = u_pass2.win_reg;
  wire       add_new = (list_state == L_NEW_WR);
  wire [2:0] limit_state = u_pass2.u_limits.state_reg;
  wire       limit_div_done = u_pass2.u_limits.div_wait_reg & div_done;

  // decodes of the cell: kept sets and the set being mapped, per window and class
  reg  [4*COUNT_W-1:0] kept_c;
  reg  [4*COUNT_W-1:0] kept_s;
  reg  [4*COUNT_W-1:0] cur_c;
  reg  [4*COUNT_W-1:0] cur_s;
  reg                  any_set;
  reg  [          4:0] last_visit;
  reg                  dropped;
  integer              window;
  integer              kept_window;
  integer              check_window;
  integer              cur_window;

  always @(posedge clk) begin
    if (!rst_n || cell_start) begin
      kept_c <= {4 * COUNT_W{1'b0}};
      kept_s <= {4 * COUNT_W{1'b0}};
      cur_c <= {4 * COUNT_W{1'b0}};
      cur_s <= {4 * COUNT_W{1'b0}};
      any_set <= 1'b0;
      last_visit <= 5'd0;
      dropped <= 1'b0;
    end else begin
      if (checkpoint || list_commit) begin
        for (window = 0; window < 4; window = window + 1) begin
          kept_c[window*COUNT_W+:COUNT_W] <= kept_c[window*COUNT_W+:COUNT_W] +
              cur_c[window*COUNT_W+:COUNT_W];
          kept_s[window*COUNT_W+:COUNT_W] <= kept_s[window*COUNT_W+:COUNT_W] +
              cur_s[window*COUNT_W+:COUNT_W];
        end
        cur_c <= {4 * COUNT_W{1'b0}};
        cur_s <= {4 * COUNT_W{1'b0}};
      end else if (list_state == L_ROLL) begin
        cur_c <= {4 * COUNT_W{1'b0}};
        cur_s <= {4 * COUNT_W{1'b0}};
      end else if (add_new && new_class) begin
        cur_s[new_window*COUNT_W+:COUNT_W] <= cur_s[new_window*COUNT_W+:COUNT_W] + 1'b1;
      end else if (add_new) begin
        cur_c[new_window*COUNT_W+:COUNT_W] <= cur_c[new_window*COUNT_W+:COUNT_W] + 1'b1;
      end
      if (checkpoint) begin
        any_set <= 1'b1;
        last_visit <= visit;
      end
      if (rolled) dropped <= 1'b1;
    end
  end

  reg [COUNT_W+2:0] kept_total;
  always @* begin
    kept_total = {(COUNT_W + 3) {1'b0}};
    for (kept_window = 0; kept_window < 4; kept_window = kept_window + 1)
      kept_total = kept_total + kept_c[kept_window*COUNT_W+:COUNT_W] + kept_s[kept_window*COUNT_W+:COUNT_W];
  end

  // limits expected from the configuration and the quotients returned
  reg  [ 1:0] mu_index;
  reg  [33:0] quotient_m;
  reg  [33:0] quotient_c;
  wire [ 5:0] m_max = cfg_m_max[mu_index*6+:6];
  wire [ 7:0] c_max = cfg_c_max[mu_index*8+:8];
  wire [ 3:0] n_cells_mu = cfg_n_cells[mu_index*4+:4];
  wire [ 5:0] cell_sum = {2'd0, cfg_n_cells[3:0]} + {2'd0, cfg_n_cells[7:4]} +
      {2'd0, cfg_n_cells[11:8]} + {2'd0, cfg_n_cells[15:12]};
  wire        over_cap = cell_sum > {1'b0, cfg_n_cap};
  wire [10:0] cap_m = cfg_n_cap * m_max;
  wire [12:0] cap_c = cfg_n_cap * c_max;
  wire [16:0] product_m = {6'd0, cap_m} * {13'd0, n_cells_mu};
  wire [16:0] product_c = {4'd0, cap_c} * {13'd0, n_cells_mu};
  wire [ 5:0] expect_m = !over_cap ? m_max :
      (quotient_m < {28'd0, m_max}) ? quotient_m[5:0] : m_max;
  wire [ 7:0] expect_c = !over_cap ? c_max :
      (quotient_c < {26'd0, c_max}) ? quotient_c[7:0] : c_max;
  wire        limits_set = (pass_state >= P_SIZES) && (pass_state <= P_COMMIT);

  always @(posedge clk) begin
    if (cell_start) mu_index <= (cfg_mu > 3'd3) ? 2'd3 : cfg_mu[1:0];
    if (limit_state == M_DIV_M && limit_div_done) quotient_m <= div_quotient;
    if (limit_state == M_DIV_C && limit_div_done) quotient_c <= div_quotient;
  end

  wire limit_request = u_pass2.u_limits.div_start;
  wire request_ok = (limit_state == M_DIV_M || limit_state == M_DIV_C) &&
      u_pass2.u_limits.div_dividend == {17'd0, (limit_state == M_DIV_M) ? product_m : product_c} &&
      u_pass2.u_limits.div_divisor == {11'd0, cell_sum};

  // helper terms: list counts against the harness, steps of a new decode,
  // and the limit unit step by step
  wire mapping = any_set && pass_state != P_COMMIT && pass_state != P_IDLE;
  reg counts_ok;
  always @* begin
    counts_ok = 1'b1;
    for (check_window = 0; check_window < 4; check_window = check_window + 1) begin
      if (u_pass2.u_list.c_count_reg[check_window*7+:7] !=
          kept_c[check_window*COUNT_W+:COUNT_W] + cur_c[check_window*COUNT_W+:COUNT_W])
        counts_ok = 1'b0;
      if (u_pass2.u_list.s_count_reg[check_window*7+:7] !=
          kept_s[check_window*COUNT_W+:COUNT_W] + cur_s[check_window*COUNT_W+:COUNT_W])
        counts_ok = 1'b0;
      if (mapping && u_pass2.u_list.save_c_reg[check_window*7+:7] != kept_c[check_window*COUNT_W+:COUNT_W])
        counts_ok = 1'b0;
      if (mapping && u_pass2.u_list.save_s_reg[check_window*7+:7] != kept_s[check_window*COUNT_W+:COUNT_W])
        counts_ok = 1'b0;
    end
  end

  reg [COUNT_W+2:0] cur_total;
  always @* begin
    cur_total = {(COUNT_W + 3) {1'b0}};
    for (cur_window = 0; cur_window < 4; cur_window = cur_window + 1)
      cur_total = cur_total + cur_c[cur_window*COUNT_W+:COUNT_W] + cur_s[cur_window*COUNT_W+:COUNT_W];
  end

  wire [COUNT_W+3:0] all_total = {1'b0, kept_total} + {1'b0, cur_total};
  wire count_ok = counts_ok && {4'd0, dec_count} == all_total &&
      (!mapping || {3'd0, u_pass2.u_list.save_dec_reg} == kept_total) &&
      (!mapping || u_pass2.u_list.save_cce_reg <= {1'b0, c_limit}) &&
      (!dropped || (cur_total == {(COUNT_W + 3) {1'b0}})) &&
      (any_set || (dec_count == 7'd0 && cce_count == 9'd0 && kept_total == {(COUNT_W + 3) {1'b0}} &&
                   cur_total == {(COUNT_W + 3) {1'b0}} && list_state == L_IDLE && !dropped));
  wire step_ok = ((pass_state == P_LIST) || list_state == L_IDLE) &&
      ((list_state != L_MAP_CLR && list_state != L_MAP_RD && list_state != L_NEW_WR) ||
       dec_count < {1'b0, m_limit}) &&
      (list_state != L_NEW_WR ||
       {4'd0, cce_count} + {8'd0, u_pass2.u_list.new_cce_reg} <= {5'd0, c_limit});
  wire commit_ok = (!m_commit_valid || (pass_state == P_COMMIT && u_pass2.u_list.commit_busy_reg)) &&
      (pass_state != P_COMMIT || cur_total == {(COUNT_W + 3) {1'b0}}) &&
      ((pass_state != P_LIMITS && pass_state != P_SIZES) ||
       (dec_count == 7'd0 && cce_count == 9'd0 && !any_set && !dropped)) &&
      (!dropped || pass_state == P_DROP || pass_state == P_COMMIT || pass_state == P_IDLE) &&
      visit <= 5'd20 && (pass_state < 4'd4 || pass_state > P_LIST || visit < 5'd20) &&
      pass_state <= P_COMMIT &&
      (pass_state < 4'd4 || pass_state > P_LIST || (any_set && visit == last_visit)) &&
      (pass_state != P_DROP || any_set) &&
      (!any_set || ((pass_state == P_SET ? visit > last_visit : visit >= last_visit) &&
                    visit <= 5'd20 && last_visit < 5'd20)) &&
      ((pass_state == P_COMMIT) == u_pass2.u_list.commit_busy_reg);

  wire limit_idle_ok = (limit_state <= M_DIV_C) &&
      (limits_set || pass_state == P_LIMITS || limit_state == M_IDLE) &&
      (!limits_set || limit_state == M_IDLE);
  wire limit_ok = (!limits_set || (m_limit == expect_m && c_limit == expect_c)) &&
      (limit_state == M_IDLE || limit_state == M_SCALE ||
       (u_pass2.u_limits.mu_index_reg == mu_index &&
        u_pass2.u_limits.cell_sum_reg == cell_sum && u_pass2.u_limits.n_cells_mu_reg == n_cells_mu &&
        u_pass2.u_limits.cap_m_reg == cap_m && u_pass2.u_limits.cap_c_reg == cap_c)) &&
      (limit_state != M_SCALE || u_pass2.u_limits.mu_index_reg == mu_index) &&
      ((limit_state != M_DIV_M && limit_state != M_DIV_C) ||
       (u_pass2.u_limits.prod_m_reg == product_m && u_pass2.u_limits.prod_c_reg == product_c &&
        over_cap)) &&
      (limit_state != M_DIV_M || (m_limit == m_max && c_limit == c_max)) &&
      (limit_state != M_DIV_C || (m_limit == expect_m && c_limit == c_max)) &&
      (limit_state != M_PRODUCT || (m_limit == m_max && c_limit == c_max));

  // previous cycle, for the restricted form
  reg started = 1'b0;
  always @(posedge clk) started <= 1'b1;

`ifdef FORMAL
  assume property (@(posedge clk) started || !rst_n);

  a_count_limit : assert property (@(posedge clk)
      !rst_n || ({1'b0, dec_count} <= {2'd0, m_limit} && cce_count <= {1'b0, c_limit}));
  a_commit_limit : assert property (@(posedge clk)
      !(rst_n && m_commit_valid) || kept_total <= {4'd0, m_limit});
  a_commit_whole : assert property (@(posedge clk)
      !(rst_n && m_commit_valid) ||
      (m_commit_c_count == kept_c[commit_window*COUNT_W+:COUNT_W] &&
       m_commit_s_count == kept_s[commit_window*COUNT_W+:COUNT_W]));
  a_set_order : assert property (@(posedge clk)
      !(rst_n && checkpoint) || ((!any_set || visit > last_visit) &&
      {1'b0, visit_set} + (visit_css ? 5'd0 : 5'd10) == visit));
  a_drop_final : assert property (@(posedge clk)
      !(rst_n && dropped) || (!list_add && !checkpoint));
  a_limit_value : assert property (@(posedge clk)
      !(rst_n && limits_set) || (m_limit == expect_m && c_limit == expect_c));
  a_limit_request : assert property (@(posedge clk) !(rst_n && limit_request) || request_ok);
  h_counts : assert property (@(posedge clk) !rst_n || count_ok);
  h_steps : assert property (@(posedge clk) !rst_n || step_ok);
  h_commit : assert property (@(posedge clk) !rst_n || commit_ok);
  h_limit_idle : assert property (@(posedge clk) !rst_n || limit_idle_ok);
  h_limits : assert property (@(posedge clk) !rst_n || limit_ok);
`else
  a_count_limit : assert property (@(posedge clk) disable iff (!rst_n)
      {1'b0, dec_count} <= {2'd0, m_limit} && cce_count <= {1'b0, c_limit});
  a_commit_limit : assert property (@(posedge clk) disable iff (!rst_n)
      m_commit_valid |-> kept_total <= {4'd0, m_limit});
  a_commit_whole : assert property (@(posedge clk) disable iff (!rst_n)
      m_commit_valid |-> m_commit_c_count == kept_c[commit_window*COUNT_W+:COUNT_W] &&
      m_commit_s_count == kept_s[commit_window*COUNT_W+:COUNT_W]);
  a_set_order : assert property (@(posedge clk) disable iff (!rst_n)
      checkpoint |-> (!any_set || visit > last_visit) &&
      {1'b0, visit_set} + (visit_css ? 5'd0 : 5'd10) == visit);
  a_drop_final : assert property (@(posedge clk) disable iff (!rst_n)
      dropped |-> !list_add && !checkpoint);
  a_limit_value : assert property (@(posedge clk) disable iff (!rst_n)
      limits_set |-> m_limit == expect_m && c_limit == expect_c);
  a_limit_request : assert property (@(posedge clk) disable iff (!rst_n) limit_request |-> request_ok);
  h_counts : assert property (@(posedge clk) disable iff (!rst_n) count_ok);
  h_steps : assert property (@(posedge clk) disable iff (!rst_n) step_ok);
  h_commit : assert property (@(posedge clk) disable iff (!rst_n) commit_ok);
  h_limit_idle : assert property (@(posedge clk) disable iff (!rst_n) limit_idle_ok);
  h_limits : assert property (@(posedge clk) disable iff (!rst_n) limit_ok);
`endif

endmodule
