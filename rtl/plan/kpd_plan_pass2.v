// Planner pass 2: candidate mapping of a cell
//
// We visit the cell's sets in priority order and form one decode for every kept
// occasion, aggregation level, candidate and size. The decode lists merge or add
// each decode within the cell's limits and roll back the first set that
// overflows them, after which every later set is dropped.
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

    output wire                   m_commit_valid,
    input  wire                   m_commit_ready,
    output wire [`KPD_CELL_W-1:0] m_commit_cell,
    output wire [ `KPD_CTX_W-1:0] m_commit_ctx,
    output wire [            6:0] m_commit_c_count,
    output wire [            6:0] m_commit_s_count,

    output wire                        desc_wr_en,
    output wire [`KPD_DESC_ADDR_W-1:0] desc_wr_addr,
    output wire [     `KPD_DESC_W-1:0] desc_wr_data,

    output reg [2*`KPD_CAUSE_W-1:0] err_add
);

  // states
  localparam S_IDLE = 4'd0;
  localparam S_LIMITS = 4'd1;
  localparam S_SIZES = 4'd2;
  localparam S_SET = 4'd3;
  localparam S_SET_RD = 4'd4;
  localparam S_HASH = 4'd5;
  localparam S_OCC = 4'd6;
  localparam S_AL = 4'd7;
  localparam S_CAND_Q = 4'd8;
  localparam S_CAND_R = 4'd9;
  localparam S_SIZE = 4'd10;
  localparam S_LIST = 4'd11;
  localparam S_DROP = 4'd12;
  localparam S_COMMIT = 4'd13;

  localparam DIV_SIZE_18 = 2'd1;

  reg [3:0] state_reg;
  reg [`KPD_CELL_W-1:0] cell_reg;
  reg div_wait_reg;

  // own reads and divisions, merged with those of the hash and the limits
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
  wire limits_busy;
  wire limits_done;
  wire [5:0] m_limit;
  wire [7:0] c_limit;
  wire limits_div_start;
  wire [1:0] limits_div_size;
  wire [33:0] limits_div_dividend;
  wire [16:0] limits_div_divisor;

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

  // decode in flight
  reg [25:0] key_reg;
  reg [7:0] k_reg;
  reg class_reg;
  reg [7:0] rnti_reg;
  reg [15:0] al_mask_reg;

  assign busy = (state_reg != S_IDLE);

  function [3:0] lowest14;
    input [13:0] bits;
    integer i;
    begin
      lowest14 = 4'd0;
      for (i = 13; i >= 0; i = i - 1) if (bits[i]) lowest14 = i[3:0];
    end
  endfunction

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

  wire [1:0] mu_index = (cell_mu[start_cell*3+:3] > 3'd3) ? 2'd3 : cell_mu[start_cell*3+:2];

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

  assign rd_en = own_rd_en_reg | hash_rd_en;
  assign rd_addr = hash_rd_en ? hash_rd_addr : own_rd_addr_reg;
  assign div_start = own_div_start_reg | hash_div_start | limits_div_start;
  assign div_size = hash_busy ? hash_div_size : limits_busy ? limits_div_size : own_div_size_reg;
  assign div_dividend = hash_busy ? hash_div_dividend :
      limits_busy ? limits_div_dividend : own_div_dividend_reg;
  assign div_divisor = hash_busy ? hash_div_divisor :
      limits_busy ? limits_div_divisor : own_div_divisor_reg;

  // decode handed to the lists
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

  // handshakes with the limits and the lists
  wire cell_start = (state_reg == S_IDLE) && start;
  wire size_live = set_mask_reg[size_reg] && size_ok_reg[size_reg] && size_rnti != 8'd0;
  wire size_fits = ({3'd0, size_k} <= e_bits);
  wire list_add = (state_reg == S_SIZE) && size_live && size_fits;
  wire list_checkpoint = (state_reg == S_SET) && (visit_reg != 5'd20) && visit_live;
  wire list_commit = ((state_reg == S_SET) || (state_reg == S_DROP)) && (visit_reg == 5'd20);
  wire list_add_done;
  wire list_rolled;
  wire list_commit_done;

  kpd_plan_limits u_limits (
      .clk         (clk),
      .rst_n       (rst_n),
      .start       (cell_start),
      .mu_index    (mu_index),
      .busy        (limits_busy),
      .done        (limits_done),
      .cfg_m_max   (cfg_m_max),
      .cfg_c_max   (cfg_c_max),
      .cfg_n_cap   (cfg_n_cap),
      .cfg_n_cells (cfg_n_cells),
      .m_limit     (m_limit),
      .c_limit     (c_limit),
      .div_start   (limits_div_start),
      .div_size    (limits_div_size),
      .div_dividend(limits_div_dividend),
      .div_divisor (limits_div_divisor),
      .div_done    (div_done),
      .div_quotient(div_quotient)
  );

  kpd_plan_list u_list (
      .clk             (clk),
      .rst_n           (rst_n),
      .clear           (cell_start),
      .checkpoint      (list_checkpoint),
      .add             (list_add),
      .commit          (list_commit),
      .cell_index      (cell_reg),
      .cell_win_ctx    (cell_win_ctx),
      .cell_win_valid  (cell_win_valid),
      .m_limit         (m_limit),
      .c_limit         (c_limit),
      .key             (key_reg),
      .desc            (new_desc),
      .win             (win_reg),
      .al_mask         (al_mask_reg),
      .add_done        (list_add_done),
      .rolled          (list_rolled),
      .commit_done     (list_commit_done),
      .m_commit_valid  (m_commit_valid),
      .m_commit_ready  (m_commit_ready),
      .m_commit_cell   (m_commit_cell),
      .m_commit_ctx    (m_commit_ctx),
      .m_commit_c_count(m_commit_c_count),
      .m_commit_s_count(m_commit_s_count),
      .desc_wr_en      (desc_wr_en),
      .desc_wr_addr    (desc_wr_addr),
      .desc_wr_data    (desc_wr_data)
  );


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
      key_reg <= 26'd0;
      k_reg <= 8'd0;
      class_reg <= 1'b0;
      rnti_reg <= 8'd0;
      al_mask_reg <= 16'd0;
      err_add <= {(2 * `KPD_CAUSE_W) {1'b0}};
    end else begin
      own_rd_en_reg <= 1'b0;
      own_div_start_reg <= 1'b0;
      hash_start_reg <= 1'b0;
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
            y_valid_reg <= 3'd0;
            state_reg <= S_LIMITS;
          end
        end

        // limits, scaled for carrier aggregation
        S_LIMITS: begin
          if (limits_done) begin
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
            state_reg <= S_COMMIT;
          end else if (!visit_live) begin
            visit_reg <= visit_reg + 5'd1;
          end else begin
            occ_rem_reg <= visit_occ;
            issue_reg   <= 3'd0;
            state_reg   <= S_SET_RD;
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
          if (size_live && !size_fits) err_add[`KPD_E_K_GT_E*2+:2] <= 2'd1;
          if (list_add) begin
            state_reg <= S_LIST;
          end else if (size_reg == 2'd3) begin
            cand_m_reg <= cand_m_reg + 4'd1;
            state_reg  <= S_AL;
          end else begin
            size_reg <= size_reg + 2'd1;
          end
        end

        // merge or add in the lists, or roll the set back
        S_LIST: begin
          if (list_add_done) begin
            state_reg <= S_SIZE;
            if (size_reg == 2'd3) begin
              cand_m_reg <= cand_m_reg + 4'd1;
              state_reg  <= S_AL;
            end else begin
              size_reg <= size_reg + 2'd1;
            end
          end else if (list_rolled) begin
            state_reg <= S_DROP;
          end
        end

        S_DROP: begin
          if (visit_reg == 5'd20) begin
            state_reg <= S_COMMIT;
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
          if (list_commit_done) state_reg <= S_IDLE;
        end

        default: state_reg <= S_IDLE;
      endcase
    end
  end

endmodule
