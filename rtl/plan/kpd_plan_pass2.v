// Planner pass 2: candidate mapping, merging, limits and commits of a cell
//
// We visit the cell's sets in priority order and, for every kept occasion,
// aggregation level, candidate and size, form one decode. The CAM finds a
// decode with the same key, whose masks are then widened in place; a new
// decode is counted against the cell's limits and written to its context's
// list. The first set that overflows a limit is undone whole, through the
// saved masks of the entries it widened, and every later set is dropped.
`include "kpd_defs.vh"

module kpd_plan_pass2 (
    input  wire                   clk,
    input  wire                   rst_n,
    input  wire                   start,
    input  wire [`KPD_CELL_W-1:0] start_cell,
    output wire                   busy,

    input wire [ `KPD_CELLS*`KPD_SLOT_W-1:0] cell_slot,
    input wire [  `KPD_CELLS*`KPD_BWP_W-1:0] cell_bwp,
    input wire [   `KPD_CELLS*`KPD_MU_W-1:0] cell_mu,
    input wire [             `KPD_CELLS-1:0] cell_size_drop,
    input wire [         3*8*`KPD_CELLS-1:0] cs_nce,
    input wire [         3*2*`KPD_CELLS-1:0] cs_dur,
    input wire [           3*`KPD_CELLS-1:0] cs_scr,
    input wire [          10*`KPD_CELLS-1:0] set_css,
    input wire [        10*2*`KPD_CELLS-1:0] set_cs,
    input wire [       10*14*`KPD_CELLS-1:0] set_occ,
    input wire [           4*`KPD_CELLS-1:0] win_valid,
    input wire [4*`KPD_CTX_W*`KPD_CELLS-1:0] win_ctx,
    input wire [4*`KPD_SYM_W*`KPD_CELLS-1:0] win_first,

    input wire [  `KPD_CELLS-1:0] cfg_cell_primary,
    input wire [6*`KPD_CELLS-1:0] cfg_m_max,
    input wire [8*`KPD_CELLS-1:0] cfg_c_max,
    input wire [             4:0] cfg_n_cap,
    input wire [4*`KPD_CELLS-1:0] cfg_n_cells,

    output wire                       rd_en,
    output wire [`KPD_CFG_ADDR_W-1:0] rd_addr,
    input  wire [               31:0] rd_data,

    output wire        div_start,
    output wire [ 1:0] div_size,
    output wire [33:0] div_dividend,
    output wire [16:0] div_divisor,
    input  wire        div_done,
    input  wire [33:0] div_quotient,
    input  wire [16:0] div_remainder,

    output reg                    m_commit_valid,
    input  wire                   m_commit_ready,
    output reg  [`KPD_CELL_W-1:0] m_commit_cell,
    output reg  [ `KPD_CTX_W-1:0] m_commit_ctx,
    output reg  [            6:0] m_commit_c_count,
    output reg  [            6:0] m_commit_s_count,

    output reg                        desc_wr_en,
    output reg [`KPD_DESC_ADDR_W-1:0] desc_wr_addr,
    output reg [     `KPD_DESC_W-1:0] desc_wr_data,

    output reg [2*`KPD_CAUSE_W-1:0] err_add
);

  // states
  localparam S_IDLE = 5'd0;
  localparam S_LIM_A = 5'd1;
  localparam S_LIM_B = 5'd2;
  localparam S_LIM_M = 5'd3;
  localparam S_LIM_C = 5'd4;
  localparam S_SIZES = 5'd5;
  localparam S_SET = 5'd6;
  localparam S_SET_RD = 5'd7;
  localparam S_HASH = 5'd8;
  localparam S_OCC = 5'd11;
  localparam S_AL = 5'd12;
  localparam S_CAND_Q = 5'd13;
  localparam S_CAND_R = 5'd14;
  localparam S_SIZE = 5'd15;
  localparam S_LOOKUP = 5'd16;
  localparam S_MERGE = 5'd17;
  localparam S_NEW = 5'd18;
  localparam S_MAP_CLR = 5'd19;
  localparam S_MAP_RD = 5'd20;
  localparam S_NEW_WR = 5'd21;
  localparam S_ROLL = 5'd22;
  localparam S_DROP = 5'd23;
  localparam S_COMMIT = 5'd24;

  localparam DIV_SIZE_18 = 2'd1;
  localparam DATA_W = 83;
  localparam MAP_WORDS = 4'd9;

  reg [4:0] state_reg;
  reg [`KPD_CELL_W-1:0] cell_reg;
  reg [1:0] mu_index_reg;
  reg div_wait_reg;

  // own reads and divisions, merged with those of the hash
  reg own_rd_en_reg;
  reg [`KPD_CFG_ADDR_W-1:0] own_rd_addr_reg;
  reg own_div_start_reg;
  reg [1:0] own_div_size_reg;
  reg [33:0] own_div_dividend_reg;
  reg [16:0] own_div_divisor_reg;

  // hash seeds of the cell's CORESETs
  reg hash_start_reg;
  wire hash_busy;
  wire hash_done;
  wire [16:0] hash_y;
  wire hash_rd_en;
  wire [`KPD_CFG_ADDR_W-1:0] hash_rd_addr;
  wire hash_div_start;
  wire [1:0] hash_div_size;
  wire [33:0] hash_div_dividend;
  wire [16:0] hash_div_divisor;
  reg [3*17-1:0] y_reg;
  reg [2:0] y_valid_reg;

  // limits
  reg [5:0] m_limit_reg;
  reg [7:0] c_limit_reg;
  reg [10:0] cap_m_reg;
  reg [12:0] cap_c_reg;
  reg [3:0] n_cells_mu_reg;
  reg [16:0] prod_m_reg;
  reg [16:0] prod_c_reg;
  reg [5:0] cell_sum_reg;

  // sizes
  reg [7:0] size_a_reg[0:3];
  reg [3:0] size_class_reg;
  reg [7:0] size_rnti_reg[0:3];
  reg [3:0] size_ok_reg;

  // read pipeline
  reg [2:0] issue_reg;
  reg [1:0] tag_reg;
  reg q1_valid_reg;
  reg [1:0] q1_tag_reg;
  reg rsp_valid_reg;
  reg [1:0] rsp_tag_reg;
  reg [29:0] rsp_data_reg;

  // set and occasion
  reg [4:0] visit_reg;
  reg [3:0] set_mask_reg;
  reg [19:0] cand_reg;
  reg [7:0] set_rnti_reg;
  reg [13:0] occ_rem_reg;
  reg [3:0] sym_reg;
  reg [7:0] occ_nce_reg;
  reg [16:0] occ_y_reg;
  reg [1:0] win_reg;
  reg [2:0] al_reg;
  reg [3:0] cand_m_reg;
  reg [16:0] q_reg;
  reg [7:0] cce_reg;
  reg [1:0] size_reg;

  // counts and checkpoint
  reg [6:0] dec_count_reg;
  reg [8:0] cce_count_reg;
  reg [27:0] c_count_reg;
  reg [27:0] s_count_reg;
  reg [6:0] save_dec_reg;
  reg [8:0] save_cce_reg;
  reg [27:0] save_c_reg;
  reg [27:0] save_s_reg;
  reg [63:0] dirty_reg;
  reg [63:0] map_init_reg;

  // decode in flight
  reg [25:0] key_reg;
  reg [7:0] k_reg;
  reg class_reg;
  reg [7:0] rnti_reg;
  reg [5:0] entry_reg;
  reg [4:0] new_cce_reg;
  reg [15:0] al_mask_reg;

  // CAM, decode data and occupancy maps
  reg cam_clear_reg;
  reg cam_lookup_reg;
  reg cam_insert_reg;
  reg [5:0] cam_insert_index_reg;
  reg [5:0] cam_index_reg;
  wire cam_valid;
  wire cam_hit;
  wire [5:0] cam_index;
  reg data_en_reg;
  reg data_we_reg;
  reg [7:0] data_addr_reg;
  reg [DATA_W-1:0] data_wdata_reg;
  wire [DATA_W-1:0] data_rdata;
  reg data_wait_reg;
  reg map_en_reg;
  reg map_we_reg;
  reg [9:0] map_addr_reg;
  reg [15:0] map_wdata_reg;
  wire [15:0] map_rdata;
  reg map_wait_reg;
  reg [3:0] clear_reg;
  reg [1:0] commit_reg;

  assign busy = (state_reg != S_IDLE);

  function [3:0] lowest14;
    input [13:0] bits;
    integer i;
    begin
      lowest14 = 4'd0;
      for (i = 13; i >= 0; i = i - 1) if (bits[i]) lowest14 = i[3:0];
    end
  endfunction

  function [5:0] lowest64;
    input [63:0] bits;
    integer i;
    begin
      lowest64 = 6'd0;
      for (i = 63; i >= 0; i = i - 1) if (bits[i]) lowest64 = i[5:0];
    end
  endfunction

  function [4:0] popcount16;
    input [15:0] bits;
    integer i;
    begin
      popcount16 = 5'd0;
      for (i = 0; i < 16; i = i + 1) popcount16 = popcount16 + {4'd0, bits[i]};
    end
  endfunction

  kpd_plan_cam #(
      .KEY_W(26)
  ) u_cam (
      .clk         (clk),
      .rst_n       (rst_n),
      .clear       (cam_clear_reg),
      .lookup      (cam_lookup_reg),
      .lookup_key  (key_reg),
      .insert      (cam_insert_reg),
      .insert_index(cam_insert_index_reg),
      .insert_key  (key_reg),
      .result_valid(cam_valid),
      .result_hit  (cam_hit),
      .result_index(cam_index)
  );

  kpd_ram_sp #(
      .DEPTH (256),
      .WIDTH (DATA_W),
      .ADDR_W(8)
  ) u_data (
      .clk  (clk),
      .en   (data_en_reg),
      .we   (data_we_reg),
      .addr (data_addr_reg),
      .wdata(data_wdata_reg),
      .rdata(data_rdata)
  );

  kpd_ram_sp #(
      .DEPTH (1024),
      .WIDTH (16),
      .ADDR_W(10)
  ) u_map (
      .clk  (clk),
      .en   (map_en_reg),
      .we   (map_we_reg),
      .addr (map_addr_reg),
      .wdata(map_wdata_reg),
      .rdata(map_rdata)
  );

  // cell and set fields
  wire [3:0] visit_set;
  wire [13:0] visit_occ;
  wire visit_css;
  wire visit_live;
  wire [1:0] coreset;
  wire [7:0] nce;
  wire [1:0] duration;
  wire scrambled;
  wire [16:0] y_value;
  wire y_valid;
  wire [3:0] al_count;
  wire [3:0] cell_win_valid;
  wire [11:0] cell_win_ctx;
  wire [1:0] sym_win;

  kpd_plan_visit u_visit (
      .cell_index    (cell_reg),
      .visit         (visit_reg),
      .sym           (sym_reg),
      .al            (al_reg),
      .set_css       (set_css),
      .set_cs        (set_cs),
      .set_occ       (set_occ),
      .cs_nce        (cs_nce),
      .cs_dur        (cs_dur),
      .cs_scr        (cs_scr),
      .win_valid     (win_valid),
      .win_ctx       (win_ctx),
      .win_first     (win_first),
      .y_table       (y_reg),
      .y_valid_table (y_valid_reg),
      .cand          (cand_reg),
      .visit_set     (visit_set),
      .visit_occ     (visit_occ),
      .visit_css     (visit_css),
      .visit_live    (visit_live),
      .coreset       (coreset),
      .nce           (nce),
      .duration      (duration),
      .scrambled     (scrambled),
      .y_value       (y_value),
      .y_valid       (y_valid),
      .al_count      (al_count),
      .cell_win_valid(cell_win_valid),
      .cell_win_ctx  (cell_win_ctx),
      .sym_win       (sym_win)
  );

  // The numerology index is registered at the start, and the cell count of
  // that numerology in S_LIM_A, so neither the select nor the configuration
  // port is in front of the limit products of S_LIM_B.
  wire [1:0] mu_index = (cell_mu[start_cell*3+:3] > 3'd3) ? 2'd3 : cell_mu[start_cell*3+:2];
  wire [5:0] m_max = cfg_m_max[mu_index_reg*6+:6];
  wire [7:0] c_max = cfg_c_max[mu_index_reg*8+:8];
  wire [3:0] n_cells_mu = cfg_n_cells[mu_index_reg*4+:4];

  wire [1:0] bwp = cell_bwp[cell_reg*2+:2];
  wire [6:0] slot = cell_slot[cell_reg*7+:7];
  wire [7:0] set_base = 8'h68 + {2'd0, bwp, 4'd0} + {3'd0, bwp, 3'd0} + {4'd0, bwp, 2'd0} +
      {5'd0, bwp, 1'b0};
  wire [7:0] cs_base = 8'h20 + {3'd0, bwp, 3'd0} + {3'd0, bwp, 3'd0} + {5'd0, bwp, 1'b0};
  wire [7:0] hash_word = cs_base + {5'd0, coreset, 1'b0} + {5'd0, coreset, 1'b0} +
      {5'd0, coreset, 1'b0} + 8'd4;
  wire [8:0] al_size = 9'd1 << al_reg;
  wire [15:0] al_ones = 16'hffff >> (5'd16 - al_size[4:0]);
  wire [7:0] cce_next = div_remainder[7:0] << al_reg;
  wire [7:0] exponent = {1'b0, slot} + 8'd1;
  wire [7:0] nce_at_al = occ_nce_reg >> al_reg;
  wire [8:0] size_k = ((size_a_reg[size_reg] < 8'd12) ? 9'd12 : {1'b0, size_a_reg[size_reg]}) +
      9'd24;
  wire [11:0] e_bits = 12'd108 << al_reg;
  wire [7:0] size_rnti = set_rnti_reg & size_rnti_reg[size_reg];
  wire [3:0] last_sym = sym_reg + {2'd0, duration} - 4'd1;

  kpd_plan_hash u_hash (
      .clk          (clk),
      .rst_n        (rst_n),
      .start        (hash_start_reg),
      .word_addr    ({cell_reg, hash_word}),
      .exponent     (exponent),
      .busy         (hash_busy),
      .done         (hash_done),
      .y            (hash_y),
      .rd_en        (hash_rd_en),
      .rd_addr      (hash_rd_addr),
      .rd_data      (rd_data),
      .div_start    (hash_div_start),
      .div_size     (hash_div_size),
      .div_dividend (hash_div_dividend),
      .div_divisor  (hash_div_divisor),
      .div_done     (div_done),
      .div_remainder(div_remainder)
  );

  assign rd_en        = own_rd_en_reg | hash_rd_en;
  assign rd_addr      = hash_rd_en ? hash_rd_addr : own_rd_addr_reg;
  assign div_start    = own_div_start_reg | hash_div_start;
  assign div_size     = hash_busy ? hash_div_size : own_div_size_reg;
  assign div_dividend = hash_busy ? hash_div_dividend : own_div_dividend_reg;
  assign div_divisor  = hash_busy ? hash_div_divisor : own_div_divisor_reg;

  wire [2:0] ctx = cell_win_ctx[win_reg*3+:3];
  wire [6:0] c_count = c_count_reg[win_reg*7+:7];
  wire [6:0] s_count = s_count_reg[win_reg*7+:7];

  // decode data word: descriptor, window, entry and the masks saved for rollback
  wire [52:0] data_desc = data_rdata[52:0];
  wire [1:0] data_win = data_rdata[54:53];
  wire [5:0] data_entry = data_rdata[60:55];
  wire [21:0] data_saved = data_rdata[82:61];
  wire [2:0] data_ctx = cell_win_ctx[data_win*3+:3];
  wire [3:0] merged_size = data_desc[32:29] | (4'd1 << size_reg);
  wire [7:0] merged_rnti = data_desc[42:35] | rnti_reg;
  wire [9:0] merged_set = data_desc[52:43] | (10'd1 << visit_set);
  wire [52:0] merged_desc = {
    merged_set, merged_rnti, data_desc[34:33], merged_size, data_desc[28:0]
  };
  wire [52:0] restored_desc = {
    data_saved[21:12], data_saved[11:4], data_desc[34:33], data_saved[3:0], data_desc[28:0]
  };
  wire entry_old = (cam_index_reg < save_dec_reg[5:0]);
  wire [15:0] new_bits = al_mask_reg & ~map_rdata;
  wire [52:0] new_desc = {
    10'd1 << visit_set,
    rnti_reg,
    class_reg,
    key_reg[0],
    4'd1 << size_reg,
    k_reg,
    al_reg,
    cce_reg,
    last_sym,
    sym_reg,
    coreset
  };
  wire [5:0] new_entry = class_reg ? (6'd63 - s_count[5:0]) : c_count[5:0];

  always @(posedge clk) begin
    if (!rst_n) begin
      state_reg <= S_IDLE;
      cell_reg <= {`KPD_CELL_W{1'b0}};
      div_wait_reg <= 1'b0;
      own_rd_en_reg <= 1'b0;
      own_rd_addr_reg <= {`KPD_CFG_ADDR_W{1'b0}};
      own_div_start_reg <= 1'b0;
      own_div_size_reg <= DIV_SIZE_18;
      own_div_dividend_reg <= 34'd0;
      own_div_divisor_reg <= 17'd0;
      hash_start_reg <= 1'b0;
      m_limit_reg <= 6'd0;
      c_limit_reg <= 8'd0;
      cap_m_reg <= 11'd0;
      cap_c_reg <= 13'd0;
      n_cells_mu_reg <= 4'd0;
      prod_m_reg <= 17'd0;
      prod_c_reg <= 17'd0;
      cell_sum_reg <= 6'd0;
      size_class_reg <= 4'd0;
      size_ok_reg <= 4'd0;
      issue_reg <= 3'd0;
      tag_reg <= 2'd0;
      q1_valid_reg <= 1'b0;
      q1_tag_reg <= 2'd0;
      rsp_valid_reg <= 1'b0;
      rsp_tag_reg <= 2'd0;
      rsp_data_reg <= 30'd0;
      visit_reg <= 5'd0;
      set_mask_reg <= 4'd0;
      cand_reg <= 20'd0;
      set_rnti_reg <= 8'd0;
      occ_rem_reg <= 14'd0;
      sym_reg <= 4'd0;
      occ_nce_reg <= 8'd0;
      occ_y_reg <= 17'd0;
      win_reg <= 2'd0;
      al_reg <= 3'd0;
      cand_m_reg <= 4'd0;
      q_reg <= 17'd0;
      cce_reg <= 8'd0;
      size_reg <= 2'd0;
      y_reg <= 51'd0;
      y_valid_reg <= 3'd0;
      mu_index_reg <= 2'd0;
      dec_count_reg <= 7'd0;
      cce_count_reg <= 9'd0;
      c_count_reg <= 28'd0;
      s_count_reg <= 28'd0;
      save_dec_reg <= 7'd0;
      save_cce_reg <= 9'd0;
      save_c_reg <= 28'd0;
      save_s_reg <= 28'd0;
      dirty_reg <= 64'd0;
      map_init_reg <= 64'd0;
      key_reg <= 26'd0;
      k_reg <= 8'd0;
      class_reg <= 1'b0;
      rnti_reg <= 8'd0;
      entry_reg <= 6'd0;
      new_cce_reg <= 5'd0;
      al_mask_reg <= 16'd0;
      cam_clear_reg <= 1'b0;
      cam_lookup_reg <= 1'b0;
      cam_insert_reg <= 1'b0;
      cam_insert_index_reg <= 6'd0;
      cam_index_reg <= 6'd0;
      data_en_reg <= 1'b0;
      data_we_reg <= 1'b0;
      data_addr_reg <= 8'd0;
      data_wdata_reg <= {DATA_W{1'b0}};
      data_wait_reg <= 1'b0;
      map_en_reg <= 1'b0;
      map_we_reg <= 1'b0;
      map_addr_reg <= 10'd0;
      map_wdata_reg <= 16'd0;
      map_wait_reg <= 1'b0;
      clear_reg <= 4'd0;
      commit_reg <= 2'd0;
      m_commit_valid <= 1'b0;
      m_commit_cell <= {`KPD_CELL_W{1'b0}};
      m_commit_ctx <= {`KPD_CTX_W{1'b0}};
      m_commit_c_count <= 7'd0;
      m_commit_s_count <= 7'd0;
      desc_wr_en <= 1'b0;
      desc_wr_addr <= {`KPD_DESC_ADDR_W{1'b0}};
      desc_wr_data <= {`KPD_DESC_W{1'b0}};
      err_add <= {(2 * `KPD_CAUSE_W) {1'b0}};
    end else begin
      own_rd_en_reg <= 1'b0;
      own_div_start_reg <= 1'b0;
      hash_start_reg <= 1'b0;
      cam_clear_reg <= 1'b0;
      cam_lookup_reg <= 1'b0;
      cam_insert_reg <= 1'b0;
      data_en_reg <= 1'b0;
      data_we_reg <= 1'b0;
      map_en_reg <= 1'b0;
      map_we_reg <= 1'b0;
      desc_wr_en <= 1'b0;
      err_add <= {(2 * `KPD_CAUSE_W) {1'b0}};

      // read pipeline, data one cycle after the enable
      q1_valid_reg <= own_rd_en_reg;
      q1_tag_reg <= tag_reg;
      rsp_valid_reg <= q1_valid_reg;
      rsp_tag_reg <= q1_tag_reg;
      rsp_data_reg <= rd_data[29:0];

      case (state_reg)
        S_IDLE: begin
          if (start) begin
            cell_reg <= start_cell;
            mu_index_reg <= mu_index;
            cam_clear_reg <= 1'b1;
            dec_count_reg <= 7'd0;
            cce_count_reg <= 9'd0;
            c_count_reg <= 28'd0;
            s_count_reg <= 28'd0;
            dirty_reg <= 64'd0;
            map_init_reg <= 64'd0;
            y_valid_reg <= 3'd0;
            state_reg <= S_LIM_A;
          end
        end

        // limits, scaled for carrier aggregation
        S_LIM_A: begin
          cap_m_reg <= cfg_n_cap * m_max;
          cap_c_reg <= cfg_n_cap * c_max;
          n_cells_mu_reg <= n_cells_mu;
          cell_sum_reg <= {2'd0, cfg_n_cells[3:0]} + {2'd0, cfg_n_cells[7:4]} +
              {2'd0, cfg_n_cells[11:8]} + {2'd0, cfg_n_cells[15:12]};
          m_limit_reg <= m_max;
          c_limit_reg <= c_max;
          state_reg <= S_LIM_B;
        end

        S_LIM_B: begin
          prod_m_reg <= {6'd0, cap_m_reg} * {13'd0, n_cells_mu_reg};
          prod_c_reg <= {4'd0, cap_c_reg} * {13'd0, n_cells_mu_reg};
          if (cell_sum_reg > {1'b0, cfg_n_cap}) state_reg <= S_LIM_M;
          else state_reg <= S_SIZES;
          issue_reg <= 3'd0;
        end

        S_LIM_M: begin
          if (!div_wait_reg) begin
            own_div_start_reg <= 1'b1;
            own_div_size_reg <= DIV_SIZE_18;
            own_div_dividend_reg <= {17'd0, prod_m_reg};
            own_div_divisor_reg <= {11'd0, cell_sum_reg};
            div_wait_reg <= 1'b1;
          end else if (div_done) begin
            div_wait_reg <= 1'b0;
            if (div_quotient < {28'd0, m_limit_reg}) m_limit_reg <= div_quotient[5:0];
            state_reg <= S_LIM_C;
          end
        end

        S_LIM_C: begin
          if (!div_wait_reg) begin
            own_div_start_reg <= 1'b1;
            own_div_size_reg <= DIV_SIZE_18;
            own_div_dividend_reg <= {17'd0, prod_c_reg};
            own_div_divisor_reg <= {11'd0, cell_sum_reg};
            div_wait_reg <= 1'b1;
          end else if (div_done) begin
            div_wait_reg <= 1'b0;
            if (div_quotient < {26'd0, c_limit_reg}) c_limit_reg <= div_quotient[7:0];
            issue_reg <= 3'd0;
            state_reg <= S_SIZES;
          end
        end

        S_SIZES: begin
          if (issue_reg != 3'd4) begin
            own_rd_en_reg <= 1'b1;
            own_rd_addr_reg <= {cell_reg, `KPD_CW_SIZE + {5'd0, issue_reg}};
            tag_reg <= issue_reg[1:0];
            issue_reg <= issue_reg + 3'd1;
          end
          if (rsp_valid_reg) begin
            size_a_reg[rsp_tag_reg] <= rsp_data_reg[7:0];
            size_class_reg[rsp_tag_reg] <= rsp_data_reg[8];
            size_rnti_reg[rsp_tag_reg] <= rsp_data_reg[23:16];
            size_ok_reg[rsp_tag_reg] <= (rsp_data_reg[7:0] != 8'd0) &&
                !(rsp_tag_reg == 2'd3 && cell_size_drop[cell_reg]);
            if (rsp_tag_reg == 2'd3) begin
              visit_reg <= 5'd0;
              state_reg <= S_SET;
            end
          end
        end

        // sets in priority order
        S_SET: begin
          tag_reg <= 2'd0;
          if (visit_reg == 5'd20) begin
            commit_reg <= 2'd0;
            state_reg  <= S_COMMIT;
          end else if (!visit_live) begin
            visit_reg <= visit_reg + 5'd1;
          end else begin
            save_dec_reg <= dec_count_reg;
            save_cce_reg <= cce_count_reg;
            save_c_reg <= c_count_reg;
            save_s_reg <= s_count_reg;
            dirty_reg <= 64'd0;
            occ_rem_reg <= visit_occ;
            issue_reg <= 3'd0;
            state_reg <= S_SET_RD;
          end
        end

        S_SET_RD: begin
          if (issue_reg != 3'd2) begin
            own_rd_en_reg <= 1'b1;
            own_rd_addr_reg <= {
              cell_reg,
              set_base + {3'd0, visit_set, 1'b0} + {4'd0, visit_set} + {5'd0, issue_reg} + 8'd1
            };
            tag_reg <= issue_reg[1:0];
            issue_reg <= issue_reg + 3'd1;
          end
          if (rsp_valid_reg) begin
            if (rsp_tag_reg == 2'd0) begin
              set_mask_reg <= rsp_data_reg[29:26];
            end else begin
              cand_reg <= rsp_data_reg[19:0];
              set_rnti_reg <= rsp_data_reg[27:20];
              issue_reg <= 3'd0;
              if (!visit_css && !y_valid) begin
                hash_start_reg <= 1'b1;
                state_reg <= S_HASH;
              end else begin
                state_reg <= S_OCC;
              end
            end
          end
        end

        // hash seed of the set's CORESET
        S_HASH: begin
          if (hash_done) begin
            y_reg[coreset*17+:17] <= hash_y;
            y_valid_reg[coreset] <= 1'b1;
            state_reg <= S_OCC;
          end
        end

        // occasions of the set, ascending first symbol
        S_OCC: begin
          if (occ_rem_reg == 14'd0) begin
            dirty_reg <= 64'd0;
            visit_reg <= visit_reg + 5'd1;
            state_reg <= S_SET;
          end else begin
            sym_reg <= lowest14(occ_rem_reg);
            // registered so the set and CORESET selects stay out of the divider's operands
            occ_nce_reg <= nce;
            occ_y_reg <= y_value;
            occ_rem_reg[lowest14(occ_rem_reg)] <= 1'b0;
            al_reg <= 3'd0;
            cand_m_reg <= 4'd0;
            state_reg <= S_AL;
          end
        end

        S_AL: begin
          win_reg <= sym_win;
          if (al_reg == 3'd5) begin
            state_reg <= S_OCC;
          end else if (cand_m_reg == al_count || al_size > {1'b0, occ_nce_reg}) begin
            al_reg <= al_reg + 3'd1;
            cand_m_reg <= 4'd0;
          end else begin
            state_reg <= S_CAND_Q;
          end
        end

        // first CCE: L * ((Y + floor(m N_CCE / (L M))) mod floor(N_CCE / L))
        S_CAND_Q: begin
          if (!div_wait_reg) begin
            own_div_start_reg <= 1'b1;
            own_div_size_reg <= DIV_SIZE_18;
            own_div_dividend_reg <= {22'd0, {4'd0, cand_m_reg} * {4'd0, occ_nce_reg}};
            own_div_divisor_reg <= {5'd0, {8'd0, al_count} << al_reg};
            div_wait_reg <= 1'b1;
          end else if (div_done) begin
            div_wait_reg <= 1'b0;
            q_reg <= div_quotient[16:0];
            state_reg <= S_CAND_R;
          end
        end

        S_CAND_R: begin
          if (!div_wait_reg) begin
            own_div_start_reg <= 1'b1;
            own_div_size_reg <= DIV_SIZE_18;
            own_div_dividend_reg <= {16'd0, {1'b0, occ_y_reg} + {1'b0, q_reg}};
            own_div_divisor_reg <= {9'd0, nce_at_al};
            div_wait_reg <= 1'b1;
          end else if (div_done) begin
            div_wait_reg <= 1'b0;
            cce_reg <= cce_next;
            al_mask_reg <= al_ones << cce_next[3:0];
            size_reg <= 2'd0;
            state_reg <= S_SIZE;
          end
        end

        // sizes of the set, ascending
        S_SIZE: begin
          k_reg <= size_k[7:0];
          class_reg <= size_class_reg[size_reg];
          rnti_reg <= size_rnti;
          key_reg <= {coreset, sym_reg, cce_reg, al_reg, size_k[7:0], scrambled};
          if (set_mask_reg[size_reg] && size_ok_reg[size_reg] && size_rnti != 8'd0 &&
              {3'd0, size_k} > e_bits) begin
            err_add[`KPD_E_K_GT_E*2+:2] <= 2'd1;
          end
          if (set_mask_reg[size_reg] && size_ok_reg[size_reg] && size_rnti != 8'd0 &&
              {3'd0, size_k} <= e_bits) begin
            cam_lookup_reg <= 1'b1;
            key_reg <= {coreset, sym_reg, cce_reg, al_reg, size_k[7:0], scrambled};
            state_reg <= S_LOOKUP;
          end else if (size_reg == 2'd3) begin
            cand_m_reg <= cand_m_reg + 4'd1;
            state_reg  <= S_AL;
          end else begin
            size_reg <= size_reg + 2'd1;
          end
        end

        S_LOOKUP: begin
          if (cam_valid) begin
            cam_index_reg <= cam_index;
            if (cam_hit) begin
              data_en_reg <= 1'b1;
              data_addr_reg <= {2'd0, cam_index};
              data_wait_reg <= 1'b1;
              state_reg <= S_MERGE;
            end else begin
              state_reg <= S_NEW;
            end
          end
        end

        // widen an existing decode
        S_MERGE: begin
          data_wait_reg <= 1'b0;
          if (!data_wait_reg) begin
            if (entry_old && !dirty_reg[cam_index_reg]) dirty_reg[cam_index_reg] <= 1'b1;
            data_en_reg <= 1'b1;
            data_we_reg <= 1'b1;
            data_addr_reg <= {2'd0, cam_index_reg};
            data_wdata_reg <= {
              (entry_old && !dirty_reg[cam_index_reg]) ?
                  {data_desc[52:43], data_desc[42:35], data_desc[32:29]} : data_saved,
              data_entry,
              data_win,
              merged_desc
            };
            desc_wr_en <= 1'b1;
            desc_wr_addr <= {cell_reg, data_ctx, data_entry};
            desc_wr_data <= {11'd0, merged_desc};
            state_reg <= S_SIZE;
            if (size_reg == 2'd3) begin
              cand_m_reg <= cand_m_reg + 4'd1;
              state_reg  <= S_AL;
            end else begin
              size_reg <= size_reg + 2'd1;
            end
          end
        end

        // a new decode: occupancy, limits, then the list
        S_NEW: begin
          if (dec_count_reg == {1'b0, m_limit_reg}) begin
            state_reg <= S_ROLL;
          end else if (!map_init_reg[{coreset, sym_reg}]) begin
            clear_reg <= 4'd0;
            state_reg <= S_MAP_CLR;
          end else begin
            map_en_reg <= 1'b1;
            map_addr_reg <= {coreset, sym_reg, cce_reg[7:4]};
            map_wait_reg <= 1'b1;
            state_reg <= S_MAP_RD;
          end
        end

        S_MAP_CLR: begin
          map_en_reg <= 1'b1;
          map_we_reg <= 1'b1;
          map_addr_reg <= {coreset, sym_reg, clear_reg};
          map_wdata_reg <= 16'd0;
          clear_reg <= clear_reg + 4'd1;
          if (clear_reg == MAP_WORDS - 4'd1) begin
            map_init_reg[{coreset, sym_reg}] <= 1'b1;
            state_reg <= S_NEW;
          end
        end

        S_MAP_RD: begin
          map_wait_reg <= 1'b0;
          if (!map_wait_reg) begin
            new_cce_reg <= popcount16(new_bits);
            map_wdata_reg <= map_rdata | al_mask_reg;
            entry_reg <= new_entry;
            if ({4'd0, cce_count_reg} + {8'd0, popcount16(new_bits)} > {5'd0, c_limit_reg}) begin
              state_reg <= S_ROLL;
            end else begin
              state_reg <= S_NEW_WR;
            end
          end
        end

        S_NEW_WR: begin
          map_en_reg <= 1'b1;
          map_we_reg <= 1'b1;
          cam_insert_reg <= 1'b1;
          cam_insert_index_reg <= dec_count_reg[5:0];
          data_en_reg <= 1'b1;
          data_we_reg <= 1'b1;
          data_addr_reg <= {1'b0, dec_count_reg};
          data_wdata_reg <= {22'd0, entry_reg, win_reg, new_desc};
          desc_wr_en <= 1'b1;
          desc_wr_addr <= {cell_reg, ctx, entry_reg};
          desc_wr_data <= {11'd0, new_desc};
          dec_count_reg <= dec_count_reg + 7'd1;
          cce_count_reg <= cce_count_reg + {4'd0, new_cce_reg};
          if (class_reg) s_count_reg[win_reg*7+:7] <= s_count + 7'd1;
          else c_count_reg[win_reg*7+:7] <= c_count + 7'd1;
          state_reg <= S_SIZE;
          if (size_reg == 2'd3) begin
            cand_m_reg <= cand_m_reg + 4'd1;
            state_reg  <= S_AL;
          end else begin
            size_reg <= size_reg + 2'd1;
          end
        end

        // undo the set: restore every widened entry and the counts
        S_ROLL: begin
          dec_count_reg <= save_dec_reg;
          cce_count_reg <= save_cce_reg;
          c_count_reg   <= save_c_reg;
          s_count_reg   <= save_s_reg;
          data_wait_reg <= 1'b0;
          if (data_wait_reg) begin
            data_wait_reg <= 1'b1;
            if (data_en_reg == 1'b0) begin
              data_wait_reg <= 1'b0;
              desc_wr_en <= 1'b1;
              desc_wr_addr <= {cell_reg, data_ctx, data_entry};
              desc_wr_data <= {11'd0, restored_desc};
            end
          end else if (dirty_reg != 64'd0) begin
            data_en_reg <= 1'b1;
            data_addr_reg <= {2'd0, lowest64(dirty_reg)};
            dirty_reg[lowest64(dirty_reg)] <= 1'b0;
            data_wait_reg <= 1'b1;
          end else begin
            state_reg <= S_DROP;
          end
        end

        S_DROP: begin
          if (visit_reg == 5'd20) begin
            commit_reg <= 2'd0;
            state_reg  <= S_COMMIT;
          end else begin
            if (visit_live) begin
              if (visit_css) err_add[`KPD_E_CSS_OVER_LIMIT*2+:2] <= 2'd1;
              if (!cfg_cell_primary[cell_reg]) err_add[`KPD_E_OVERBOOK_SCELL*2+:2] <= 2'd1;
              else if (!visit_css) err_add[`KPD_E_OVERBOOK_PCELL*2+:2] <= 2'd1;
            end
            visit_reg <= visit_reg + 5'd1;
          end
        end

        // commit every context of the cell in window order
        S_COMMIT: begin
          if (m_commit_valid) begin
            if (m_commit_ready) begin
              m_commit_valid <= 1'b0;
              commit_reg <= commit_reg + 2'd1;
              if (commit_reg == 2'd3) state_reg <= S_IDLE;
            end
          end else if (cell_win_valid[commit_reg]) begin
            m_commit_valid <= 1'b1;
            m_commit_cell <= cell_reg;
            m_commit_ctx <= cell_win_ctx[commit_reg*3+:3];
            m_commit_c_count <= c_count_reg[commit_reg*7+:7];
            m_commit_s_count <= s_count_reg[commit_reg*7+:7];
          end else begin
            commit_reg <= commit_reg + 2'd1;
            if (commit_reg == 2'd3) state_reg <= S_IDLE;
          end
        end

        default: state_reg <= S_IDLE;
      endcase
    end
  end

endmodule
