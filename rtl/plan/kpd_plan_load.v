// Configuration stage of one cell in pass 1: monitoring test and snapshot image
//
// We read the cell's BWP words, sizes, RNTIs and CORESET words, write the
// cell's snapshot image and check the geometry of each CORESET, dividing on
// the shared divider for interleaved ones. Every set is then tested against
// the slot, and its occasions in the slot go back to pass 1.
`include "kpd_defs.vh"

module kpd_plan_load (
    input  wire                    clk,
    input  wire                    rst_n,
    input  wire                    start,
    input  wire [ `KPD_CELL_W-1:0] cell_index,
    input  wire [`KPD_FRAME_W-1:0] cur_frame,
    input  wire [ `KPD_SLOT_W-1:0] cur_slot,
    input  wire [  `KPD_BWP_W-1:0] cur_bwp,
    output wire                    done,

    output reg                        rd_en,
    output reg  [`KPD_CFG_ADDR_W-1:0] rd_addr,
    input  wire [               31:0] rd_data,

    output reg         div_start,
    output reg  [ 1:0] div_size,
    output reg  [33:0] div_dividend,
    output reg  [16:0] div_divisor,
    input  wire        div_done,
    // only the low quotient bits are needed here
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [33:0] div_quotient,
    /* verilator lint_on UNUSEDSIGNAL */
    input  wire [16:0] div_remainder,

    output reg        img_en,
    output reg        img_we,
    output reg [ 7:0] img_addr,
    output reg [31:0] img_wdata,

    output wire        occ_clear,
    output wire        occ_we,
    output wire [ 5:0] occ_slot,
    output wire [13:0] occ_bits,

    output reg [2*`KPD_CAUSE_W-1:0] err_add,

    output reg [`KPD_CELLS*`KPD_SLOT_W-1:0] cell_slot,
    output reg [ `KPD_CELLS*`KPD_BWP_W-1:0] cell_bwp,
    output reg [  `KPD_CELLS*`KPD_MU_W-1:0] cell_mu,
    output reg [            `KPD_CELLS-1:0] cell_size_drop,
    output reg [        3*8*`KPD_CELLS-1:0] cs_nce,
    output reg [        3*2*`KPD_CELLS-1:0] cs_dur,
    output reg [          3*`KPD_CELLS-1:0] cs_scr,
    output reg [         10*`KPD_CELLS-1:0] set_css,
    output reg [       10*2*`KPD_CELLS-1:0] set_cs,
    output reg [         12*`KPD_CELLS-1:0] cs_qcl
);

  // states
  localparam S_IDLE = 4'd0;
  localparam S_LOAD = 4'd1;
  localparam S_HDR = 4'd2;
  localparam S_CS_A = 4'd3;
  localparam S_CS_B = 4'd4;
  localparam S_CS_D1 = 4'd5;
  localparam S_CS_D2 = 4'd6;
  localparam S_CS_D3 = 4'd7;
  localparam S_CS_W = 4'd8;
  localparam S_SET_RD = 4'd9;
  localparam S_SET_EVAL = 4'd10;
  localparam S_SET_DIV = 4'd11;

  // configuration reads of one cell
  localparam LOAD_READS = 6'd34;
  localparam TAG_BWP = 6'd0;
  localparam TAG_CELL = 6'd1;
  localparam TAG_SIZE = 6'd2;
  localparam TAG_RNTI = 6'd6;
  localparam TAG_CORESET = 6'd22;
  localparam DIV_SIZE_10 = 2'd0;
  localparam DIV_SIZE_22 = 2'd2;

  reg [3:0] state_reg;

  // read pipeline
  reg [5:0] issue_reg;
  reg [5:0] tag_reg;
  reg q1_valid_reg;
  reg [5:0] q1_tag_reg;
  reg rsp_valid_reg;
  reg [5:0] rsp_tag_reg;
  reg [31:0] rsp_data_reg;

  // cell words
  reg bwp_valid_reg;
  reg [2:0] mu_reg;
  reg [9:0] cell_id_reg;
  reg [23:0] size_reg[0:3];
  reg [15:0] crnti_reg;
  reg crnti_found_reg;
  reg [2:0] step_reg;
  reg [13:0] frame10_reg;
  reg [20:0] nabs_reg;
  reg [21:0] modulus_reg;
  reg size_drop_reg;

  // CORESET geometry
  reg [1:0] cs_reg;
  reg [5:0] groups_reg;
  reg [5:0] high_group_reg;
  reg [7:0] nce_reg;
  reg [9:0] nreg_reg;
  reg [8:0] bundles_reg;
  reg [8:0] columns_reg;
  reg [8:0] shift_reg;
  reg usable_reg;
  reg div_wait_reg;

  // sets
  reg [3:0] set_reg;
  reg [31:0] set_word_reg[0:2];
  reg [21:0] diff_reg;

  reg [3*`KPD_CELLS-1:0] cs_usable;

  wire [7:0] cs_base = 8'h20 + {3'd0, cur_bwp, 3'd0} + {3'd0, cur_bwp, 3'd0} + {5'd0, cur_bwp, 1'b0};
  wire [7:0] set_base = 8'h68 + {2'd0, cur_bwp, 4'd0} + {3'd0, cur_bwp, 3'd0} +
      {4'd0, cur_bwp, 2'd0} + {5'd0, cur_bwp, 1'b0};
  wire [5:0] load_tag = issue_reg;
  wire [5:0] load_cs = issue_reg - TAG_CORESET;
  wire [3:0] load_rsp_cs = rsp_tag_reg[3:0] - TAG_CORESET[3:0];
  reg [7:0] load_word;

  always @(*) begin
    if (load_tag == TAG_BWP) load_word = {6'd0, cur_bwp};
    else if (load_tag == TAG_CELL) load_word = `KPD_CW_CELL_ID;
    else if (load_tag < TAG_RNTI) load_word = `KPD_CW_SIZE + {2'd0, load_tag - TAG_SIZE};
    else if (load_tag < TAG_CORESET) load_word = `KPD_CW_RNTI + {2'd0, load_tag - TAG_RNTI};
    else load_word = cs_base + {2'd0, load_cs} + {3'd0, load_cs[5:2], 1'b0};
  end

  // CORESET fields of the current k
  wire cs_word_we = (state_reg == S_LOAD) && rsp_valid_reg && (rsp_tag_reg >= TAG_CORESET);
  wire [3:0] cs_slot = {cell_index, 1'b0} + {2'd0, cell_index} + {2'd0, cs_reg};
  wire [31:0] cw0;
  wire [31:0] cw1;
  wire [1:0] cs_bundle_code;
  wire [1:0] cs_ilv_code;
  wire [8:0] cs_shift;
  wire [3:0] cur_qcl;
  wire cs_scrambled;
  wire [1:0] cs_duration;
  wire cs_interleaved;
  wire cs_basic_ok;
  wire cs_bundle_ok;
  wire [2:0] cs_bundle;
  wire [2:0] cs_rows;
  wire [15:0] cs_nid;
  wire [5:0] cs_group_count;
  wire [5:0] cs_group_high;

  kpd_plan_coreset u_coreset (
      .clk           (clk),
      .word_we       (cs_word_we),
      .word_index    (load_rsp_cs),
      .word_data     (rsp_data_reg),
      .cs            (cs_reg),
      .cell_id       (cell_id_reg),
      .groups        (groups_reg),
      .high_group    (high_group_reg),
      .word0         (cw0),
      .word1         (cw1),
      .bundle_code   (cs_bundle_code),
      .ilv_code      (cs_ilv_code),
      .shift         (cs_shift),
      .qcl           (cur_qcl),
      .dmrs_scrambled(cs_scrambled),
      .duration      (cs_duration),
      .interleaved   (cs_interleaved),
      .basic_ok      (cs_basic_ok),
      .bundle_ok     (cs_bundle_ok),
      .bundle        (cs_bundle),
      .rows          (cs_rows),
      .nid           (cs_nid),
      .group_count   (cs_group_count),
      .group_high    (cs_group_high)
  );

  // set fields
  wire [11:0] set_period = set_word_reg[0][11:0];
  wire [11:0] set_offset = set_word_reg[0][23:12];
  wire [1:0] set_coreset = set_word_reg[0][25:24];
  wire set_is_css = set_word_reg[0][28];
  wire set_enable = set_word_reg[0][31];
  wire [11:0] set_duration = set_word_reg[1][11:0];
  wire [13:0] set_symbols = set_word_reg[1][25:12];
  wire [7:0] set_rnti_mask = set_word_reg[2][27:20];
  wire [3:0] cell_usable = {1'b0, cs_usable[cell_index*3+:3]};
  wire [7:0] cell_dur = {2'd0, cs_dur[cell_index*6+:6]};
  wire set_cs_ok = (set_coreset != 2'd3) && cell_usable[set_coreset];
  wire [1:0] set_cs_dur = cell_dur[set_coreset*2+:2];
  wire [21:0] diff_raw = {1'b0, nabs_reg} - {10'd0, set_offset};
  wire [5:0] set_slot = {1'b0, cell_index, 3'd0} + {3'd0, cell_index, 1'b0} + {2'd0, set_reg};
  wire set_live = set_enable && (set_period != 12'd0);
  wire set_in_window = (div_remainder[11:0] < set_duration);

  // The handshake and the occasion writes are decoded from the state, so pass 1
  // moves on and updates its set table in the cycle of the last step here.
  assign done = ((state_reg == S_HDR) && (step_reg == 3'd5) && !bwp_valid_reg) ||
      ((state_reg == S_SET_EVAL) && !set_live && (set_reg == 4'd9)) ||
      ((state_reg == S_SET_DIV) && div_wait_reg && div_done && (set_reg == 4'd9));
  assign occ_clear = (state_reg == S_HDR) && (step_reg == 3'd5);
  assign occ_we = ((state_reg == S_SET_EVAL) && !set_live) ||
      ((state_reg == S_SET_DIV) && div_wait_reg && div_done);
  assign occ_slot = set_slot;

  // occasions that run past symbol 13 are dropped
  assign occ_bits = ((state_reg == S_SET_DIV) && set_in_window && set_cs_ok) ?
      set_symbols & ~(((set_cs_dur >= 2'd2) ? 14'h2000 : 14'd0) |
                      ((set_cs_dur == 2'd3) ? 14'h1000 : 14'd0)) : 14'd0;

  always @(posedge clk) begin
    if (!rst_n) begin
      state_reg <= S_IDLE;
      issue_reg <= 6'd0;
      tag_reg <= 6'd0;
      rd_en <= 1'b0;
      rd_addr <= {`KPD_CFG_ADDR_W{1'b0}};
      q1_valid_reg <= 1'b0;
      q1_tag_reg <= 6'd0;
      rsp_valid_reg <= 1'b0;
      rsp_tag_reg <= 6'd0;
      rsp_data_reg <= 32'd0;
      div_start <= 1'b0;
      div_size <= DIV_SIZE_10;
      div_dividend <= 34'd0;
      div_divisor <= 17'd0;
      div_wait_reg <= 1'b0;
      err_add <= {(2 * `KPD_CAUSE_W) {1'b0}};
      img_en <= 1'b0;
      img_we <= 1'b0;
      img_addr <= 8'd0;
      img_wdata <= 32'd0;
      bwp_valid_reg <= 1'b0;
      mu_reg <= 3'd0;
      cell_id_reg <= 10'd0;
      crnti_reg <= 16'd0;
      crnti_found_reg <= 1'b0;
      step_reg <= 3'd0;
      frame10_reg <= 14'd0;
      nabs_reg <= 21'd0;
      modulus_reg <= 22'd0;
      size_drop_reg <= 1'b0;
      cs_reg <= 2'd0;
      groups_reg <= 6'd0;
      high_group_reg <= 6'd0;
      nce_reg <= 8'd0;
      nreg_reg <= 10'd0;
      bundles_reg <= 9'd0;
      columns_reg <= 9'd0;
      shift_reg <= 9'd0;
      usable_reg <= 1'b0;
      set_reg <= 4'd0;
      diff_reg <= 22'd0;
      cell_slot <= {(`KPD_CELLS * `KPD_SLOT_W) {1'b0}};
      cell_bwp <= {(`KPD_CELLS * `KPD_BWP_W) {1'b0}};
      cell_mu <= {(`KPD_CELLS * `KPD_MU_W) {1'b0}};
      cell_size_drop <= {`KPD_CELLS{1'b0}};
      cs_usable <= {(3 * `KPD_CELLS) {1'b0}};
      cs_nce <= {(24 * `KPD_CELLS) {1'b0}};
      cs_dur <= {(6 * `KPD_CELLS) {1'b0}};
      cs_scr <= {(3 * `KPD_CELLS) {1'b0}};
      cs_qcl <= {(12 * `KPD_CELLS) {1'b0}};
      set_css <= {(10 * `KPD_CELLS) {1'b0}};
      set_cs <= {(20 * `KPD_CELLS) {1'b0}};
      rd_en <= 1'b0;
    end else begin
      rd_en <= 1'b0;
      div_start <= 1'b0;
      img_en <= 1'b0;
      img_we <= 1'b0;
      err_add <= {(2 * `KPD_CAUSE_W) {1'b0}};

      // read pipeline, data one cycle after the enable
      q1_valid_reg <= rd_en;
      q1_tag_reg <= tag_reg;
      rsp_valid_reg <= q1_valid_reg;
      rsp_tag_reg <= q1_tag_reg;
      rsp_data_reg <= rd_data;

      case (state_reg)
        S_IDLE: begin
          if (start) begin
            issue_reg <= 6'd0;
            crnti_reg <= 16'd0;
            crnti_found_reg <= 1'b0;
            state_reg <= S_LOAD;
          end
        end

        // cell-wide words, sizes, RNTIs and the BWP's CORESET words
        S_LOAD: begin
          if (issue_reg != LOAD_READS) begin
            rd_en <= 1'b1;
            rd_addr <= {cell_index, load_word};
            tag_reg <= issue_reg;
            issue_reg <= issue_reg + 6'd1;
          end
          if (rsp_valid_reg) begin
            if (rsp_tag_reg == TAG_BWP) begin
              bwp_valid_reg <= rsp_data_reg[31];
              mu_reg <= rsp_data_reg[2:0];
            end else if (rsp_tag_reg == TAG_CELL) begin
              cell_id_reg <= rsp_data_reg[9:0];
            end else if (rsp_tag_reg < TAG_RNTI) begin
              size_reg[rsp_tag_reg[1:0]-2'd2] <= rsp_data_reg[23:0];
            end else if (rsp_tag_reg < TAG_CORESET) begin
              img_en <= 1'b1;
              img_we <= 1'b1;
              img_addr <= {cell_index, `KPD_SW_RNTI + (rsp_tag_reg - TAG_RNTI)};
              img_wdata <= rsp_data_reg;
              if (!crnti_found_reg && rsp_data_reg[31] && rsp_data_reg[18:16] == `KPD_RNTI_C) begin
                crnti_found_reg <= 1'b1;
                crnti_reg <= rsp_data_reg[15:0];
              end
            end
            if (rsp_tag_reg == LOAD_READS - 6'd1) begin
              step_reg  <= 3'd0;
              state_reg <= S_HDR;
            end
          end
        end

        // header, sizes and the slot count
        S_HDR: begin
          step_reg <= step_reg + 3'd1;
          img_en   <= 1'b1;
          img_we   <= 1'b1;
          case (step_reg)
            3'd0: begin
              img_addr <= {cell_index, `KPD_SW_HEADER};
              img_wdata <= {10'd0, mu_reg, cur_bwp, cur_slot, cur_frame};
              frame10_reg <= {1'b0, cur_frame, 3'd0} + {3'd0, cur_frame, 1'b0};
              size_drop_reg <= (size_reg[0][7:0] != 8'd0) && !size_reg[0][8] &&
                  (size_reg[1][7:0] != 8'd0) && !size_reg[1][8] &&
                  (size_reg[2][7:0] != 8'd0) && !size_reg[2][8] &&
                  (size_reg[3][7:0] != 8'd0) && !size_reg[3][8];
            end
            3'd1: begin
              img_addr <= {cell_index, `KPD_SW_CRNTI};
              img_wdata <= {16'd0, crnti_reg};
              nabs_reg <= ({7'd0, frame10_reg} << mu_reg) + {14'd0, cur_slot};
              modulus_reg <= 22'd10240 << mu_reg;
            end
            default: begin
              img_addr <= {cell_index, `KPD_SW_SIZE + {3'd0, step_reg - 3'd2}};
              img_wdata <= (step_reg == 3'd5 && size_drop_reg) ? 32'd0 :
                  {8'd0, size_reg[step_reg[1:0]-2'd2]};
            end
          endcase
          if (step_reg == 3'd5) begin
            cell_slot[cell_index*`KPD_SLOT_W+:`KPD_SLOT_W] <= cur_slot;
            cell_bwp[cell_index*`KPD_BWP_W+:`KPD_BWP_W] <= cur_bwp;
            cell_mu[cell_index*`KPD_MU_W+:`KPD_MU_W] <= mu_reg;
            cell_size_drop[cell_index] <= size_drop_reg & bwp_valid_reg;
            cs_usable[cell_index*3+:3] <= 3'd0;
            if (bwp_valid_reg) begin
              err_add[`KPD_E_SIZE_BUDGET*2+:2] <= {1'b0, size_drop_reg};
              cs_reg <= 2'd0;
              state_reg <= S_CS_A;
            end else begin
              state_reg <= S_IDLE;
            end
          end
        end

        // CORESET geometry
        S_CS_A: begin
          groups_reg <= cs_group_count;
          high_group_reg <= cs_group_high;
          state_reg <= S_CS_B;
        end

        S_CS_B: begin
          nce_reg <= groups_reg * {6'd0, cs_duration};
          nreg_reg <= ({2'd0, groups_reg * {6'd0, cs_duration}} << 2) +
              ({2'd0, groups_reg * {6'd0, cs_duration}} << 1);
          bundles_reg <= {1'b0, groups_reg * {6'd0, cs_duration}};
          columns_reg <= 9'd0;
          shift_reg <= 9'd0;
          step_reg <= 3'd0;
          if (cs_basic_ok && cs_interleaved && cs_bundle_ok && cs_ilv_code != 2'd3) begin
            state_reg <= S_CS_D1;
          end else begin
            usable_reg <= cs_basic_ok && !cs_interleaved;
            state_reg  <= S_CS_W;
          end
        end

        S_CS_D1: begin
          if (!div_wait_reg) begin
            div_start <= 1'b1;
            div_size <= DIV_SIZE_10;
            div_dividend <= {24'd0, nreg_reg};
            div_divisor <= {14'd0, cs_bundle};
            div_wait_reg <= 1'b1;
          end else if (div_done) begin
            div_wait_reg <= 1'b0;
            bundles_reg <= div_quotient[8:0];
            state_reg <= S_CS_D2;
          end
        end

        S_CS_D2: begin
          if (!div_wait_reg) begin
            div_start <= 1'b1;
            div_size <= DIV_SIZE_10;
            div_dividend <= {25'd0, bundles_reg};
            div_divisor <= {14'd0, cs_rows};
            div_wait_reg <= 1'b1;
          end else if (div_done) begin
            div_wait_reg <= 1'b0;
            columns_reg  <= div_quotient[8:0];
            if (div_remainder != 17'd0) begin
              usable_reg <= 1'b0;
              state_reg  <= S_CS_W;
            end else begin
              state_reg <= S_CS_D3;
            end
          end
        end

        S_CS_D3: begin
          if (!div_wait_reg) begin
            div_start <= 1'b1;
            div_size <= DIV_SIZE_10;
            div_dividend <= {25'd0, cs_shift};
            div_divisor <= {8'd0, bundles_reg};
            div_wait_reg <= 1'b1;
          end else if (div_done) begin
            div_wait_reg <= 1'b0;
            shift_reg <= div_remainder[8:0];
            usable_reg <= 1'b1;
            state_reg <= S_CS_W;
          end
        end

        S_CS_W: begin
          step_reg <= step_reg + 3'd1;
          img_en   <= 1'b1;
          img_we   <= 1'b1;
          img_addr <= {cell_index, `KPD_SW_CORESET + {2'd0, cs_reg, step_reg[1:0]}};
          if (!usable_reg) begin
            img_wdata <= 32'd0;
          end else begin
            case (step_reg[1:0])
              2'd0: img_wdata <= cw0;
              2'd1: img_wdata <= cw1 & 32'h1dff1fff;
              2'd2:
              img_wdata <= cs_interleaved ?
                  {1'b0, cs_ilv_code, cs_bundle_code, columns_reg, bundles_reg, shift_reg} :
                  {1'b0, 2'd0, 2'd2, 9'd0, bundles_reg, 9'd0};
              default: img_wdata <= {8'd0, nce_reg, cs_nid};
            endcase
          end
          if (step_reg == 3'd0) begin
            cs_usable[cs_slot] <= usable_reg;
            cs_nce[cs_slot*8+:8] <= nce_reg;
            cs_dur[cs_slot*2+:2] <= cs_duration;
            cs_scr[cs_slot] <= cs_scrambled;
            cs_qcl[cs_slot*4+:4] <= cur_qcl;
          end
          if (step_reg == 3'd3) begin
            if (cs_reg == 2'd2) begin
              set_reg   <= 4'd0;
              issue_reg <= 6'd0;
              state_reg <= S_SET_RD;
            end else begin
              cs_reg <= cs_reg + 2'd1;
              state_reg <= S_CS_A;
            end
          end
        end

        // search-space sets
        S_SET_RD: begin
          if (issue_reg != 6'd3) begin
            rd_en <= 1'b1;
            rd_addr <= {
              cell_index, set_base + {3'd0, set_reg, 1'b0} + {4'd0, set_reg} + {2'd0, issue_reg}
            };
            tag_reg <= issue_reg;
            issue_reg <= issue_reg + 6'd1;
          end
          if (rsp_valid_reg) begin
            set_word_reg[rsp_tag_reg[1:0]] <= rsp_data_reg;
            if (rsp_tag_reg == 6'd2) state_reg <= S_SET_EVAL;
          end
        end

        S_SET_EVAL: begin
          img_en <= 1'b1;
          img_we <= 1'b1;
          img_addr <= {cell_index, `KPD_SW_SET + {2'd0, set_reg}};
          img_wdata <= {23'd0, set_is_css, set_rnti_mask};
          diff_reg <= diff_raw[21] ? diff_raw + modulus_reg : diff_raw;
          set_css[set_slot] <= set_is_css;
          set_cs[set_slot*2+:2] <= set_coreset;
          if (set_live) begin
            state_reg <= S_SET_DIV;
          end else begin
            state_reg <= S_SET_RD;
            issue_reg <= 6'd0;
            set_reg   <= set_reg + 4'd1;
            if (set_reg == 4'd9) state_reg <= S_IDLE;
          end
        end

        S_SET_DIV: begin
          if (!div_wait_reg) begin
            div_start <= 1'b1;
            div_size <= DIV_SIZE_22;
            div_dividend <= {12'd0, diff_reg};
            div_divisor <= {5'd0, set_period};
            div_wait_reg <= 1'b1;
          end else if (div_done) begin
            div_wait_reg <= 1'b0;
            if (set_in_window) begin
              if (!set_cs_ok) begin
                err_add[`KPD_E_CFG_GEOMETRY*2+:2] <= 2'd1;
              end else begin
                err_add[`KPD_E_CFG_GEOMETRY*2+:2] <=
                    {1'b0, set_symbols[13] & (set_cs_dur >= 2'd2)} +
                    {1'b0, set_symbols[12] & (set_cs_dur == 2'd3)};
              end
            end
            state_reg <= S_SET_RD;
            issue_reg <= 6'd0;
            set_reg   <= set_reg + 4'd1;
            if (set_reg == 4'd9) state_reg <= S_IDLE;
          end
        end

        default: state_reg <= S_IDLE;
      endcase
    end
  end

endmodule
