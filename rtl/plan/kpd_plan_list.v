// Decode lists of one cell in pass 2: merge, add, roll back and commit
//
// A decode from pass 2 is looked up in the CAM. A hit widens the stored
// decode's masks in place, while a miss is checked against the decode limit
// and the CCE occupancy maps and then appended to its context's list. When a
// limit is crossed we restore every entry the set widened and every count to
// the checkpoint taken at the start of the set.
`include "kpd_defs.vh"

module kpd_plan_list (
    input wire clk,
    input wire rst_n,

    input wire                   clear,
    input wire                   checkpoint,
    input wire                   add,
    input wire                   commit,
    input wire [`KPD_CELL_W-1:0] cell_index,
    input wire [           11:0] cell_win_ctx,
    input wire [            3:0] cell_win_valid,
    input wire [            5:0] m_limit,
    input wire [            7:0] c_limit,

    input  wire [25:0] key,
    input  wire [52:0] desc,
    input  wire [ 1:0] win,
    input  wire [15:0] al_mask,
    output wire        add_done,
    output wire        rolled,
    output wire        commit_done,

    output reg                    m_commit_valid,
    input  wire                   m_commit_ready,
    output reg  [`KPD_CELL_W-1:0] m_commit_cell,
    output reg  [ `KPD_CTX_W-1:0] m_commit_ctx,
    output reg  [            6:0] m_commit_c_count,
    output reg  [            6:0] m_commit_s_count,

    output reg                        desc_wr_en,
    output reg [`KPD_DESC_ADDR_W-1:0] desc_wr_addr,
    output reg [     `KPD_DESC_W-1:0] desc_wr_data
);

  // states
  localparam L_IDLE = 3'd0;
  localparam L_LOOKUP = 3'd1;
  localparam L_MERGE = 3'd2;
  localparam L_NEW = 3'd3;
  localparam L_MAP_CLR = 3'd4;
  localparam L_MAP_RD = 3'd5;
  localparam L_NEW_WR = 3'd6;
  localparam L_ROLL = 3'd7;

  localparam DATA_W = 83;
  localparam MAP_WORDS = 4'd9;

  reg [2:0] state_reg;
  reg commit_busy_reg;
  reg [1:0] commit_reg;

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
  reg [5:0] entry_reg;
  reg [4:0] new_cce_reg;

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
      .lookup_key  (key),
      .insert      (cam_insert_reg),
      .insert_index(cam_insert_index_reg),
      .insert_key  (key),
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

  // fields of the decode in flight
  wire [1:0] coreset = desc[1:0];
  wire [3:0] sym = desc[5:2];
  wire [3:0] cce_word = desc[17:14];
  wire decode_class = desc[34];
  wire [5:0] occasion = {coreset, sym};

  wire [2:0] ctx = cell_win_ctx[win*3+:3];
  wire [6:0] c_count = c_count_reg[win*7+:7];
  wire [6:0] s_count = s_count_reg[win*7+:7];

  // decode data word: descriptor, window, entry and the masks saved for rollback
  wire [52:0] data_desc = data_rdata[52:0];
  wire [1:0] data_win = data_rdata[54:53];
  wire [5:0] data_entry = data_rdata[60:55];
  wire [21:0] data_saved = data_rdata[82:61];
  wire [2:0] data_ctx = cell_win_ctx[data_win*3+:3];
  wire [52:0] merged_desc = {
    data_desc[52:35] | desc[52:35],
    data_desc[34:33],
    data_desc[32:29] | desc[32:29],
    data_desc[28:0]
  };
  wire [52:0] restored_desc = {
    data_saved[21:12], data_saved[11:4], data_desc[34:33], data_saved[3:0], data_desc[28:0]
  };
  wire entry_old = (cam_index_reg < save_dec_reg[5:0]);
  wire first_widen = entry_old && !dirty_reg[cam_index_reg];
  wire [15:0] new_bits = al_mask & ~map_rdata;
  wire [5:0] new_entry = decode_class ? (6'd63 - s_count[5:0]) : c_count[5:0];

  // The handshakes back to pass 2 are taken from the state, so pass 2 moves on
  // in the same cycle in which the last write of a step is issued.
  assign add_done = ((state_reg == L_MERGE) && !data_wait_reg) || (state_reg == L_NEW_WR);
  assign rolled = (state_reg == L_ROLL) && !data_wait_reg && (dirty_reg == 64'd0);
  assign commit_done = commit_busy_reg && (commit_reg == 2'd3) &&
      (m_commit_valid ? m_commit_ready : !cell_win_valid[commit_reg]);

  always @(posedge clk) begin
    if (!rst_n) begin
      state_reg <= L_IDLE;
      commit_busy_reg <= 1'b0;
      commit_reg <= 2'd0;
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
      entry_reg <= 6'd0;
      new_cce_reg <= 5'd0;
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
      m_commit_valid <= 1'b0;
      m_commit_cell <= {`KPD_CELL_W{1'b0}};
      m_commit_ctx <= {`KPD_CTX_W{1'b0}};
      m_commit_c_count <= 7'd0;
      m_commit_s_count <= 7'd0;
      desc_wr_en <= 1'b0;
      desc_wr_addr <= {`KPD_DESC_ADDR_W{1'b0}};
      desc_wr_data <= {`KPD_DESC_W{1'b0}};
    end else begin
      cam_clear_reg <= 1'b0;
      cam_lookup_reg <= 1'b0;
      cam_insert_reg <= 1'b0;
      data_en_reg <= 1'b0;
      data_we_reg <= 1'b0;
      map_en_reg <= 1'b0;
      map_we_reg <= 1'b0;
      desc_wr_en <= 1'b0;

      // new cell
      if (clear) begin
        cam_clear_reg <= 1'b1;
        dec_count_reg <= 7'd0;
        cce_count_reg <= 9'd0;
        c_count_reg <= 28'd0;
        s_count_reg <= 28'd0;
        dirty_reg <= 64'd0;
        map_init_reg <= 64'd0;
      end

      // start of a set
      if (checkpoint) begin
        save_dec_reg <= dec_count_reg;
        save_cce_reg <= cce_count_reg;
        save_c_reg <= c_count_reg;
        save_s_reg <= s_count_reg;
        dirty_reg <= 64'd0;
      end

      case (state_reg)
        L_IDLE: begin
          if (add) begin
            cam_lookup_reg <= 1'b1;
            state_reg <= L_LOOKUP;
          end
        end

        L_LOOKUP: begin
          if (cam_valid) begin
            cam_index_reg <= cam_index;
            if (cam_hit) begin
              data_en_reg <= 1'b1;
              data_addr_reg <= {2'd0, cam_index};
              data_wait_reg <= 1'b1;
              state_reg <= L_MERGE;
            end else begin
              state_reg <= L_NEW;
            end
          end
        end

        // widen an existing decode
        L_MERGE: begin
          data_wait_reg <= 1'b0;
          if (!data_wait_reg) begin
            if (first_widen) dirty_reg[cam_index_reg] <= 1'b1;
            data_en_reg <= 1'b1;
            data_we_reg <= 1'b1;
            data_addr_reg <= {2'd0, cam_index_reg};
            data_wdata_reg <= {
              first_widen ? {data_desc[52:43], data_desc[42:35], data_desc[32:29]} : data_saved,
              data_entry,
              data_win,
              merged_desc
            };
            desc_wr_en <= 1'b1;
            desc_wr_addr <= {cell_index, data_ctx, data_entry};
            desc_wr_data <= {11'd0, merged_desc};
            state_reg <= L_IDLE;
          end
        end

        // a new decode: occupancy, limits, then the list
        L_NEW: begin
          if (dec_count_reg == {1'b0, m_limit}) begin
            state_reg <= L_ROLL;
          end else if (!map_init_reg[occasion]) begin
            clear_reg <= 4'd0;
            state_reg <= L_MAP_CLR;
          end else begin
            map_en_reg <= 1'b1;
            map_addr_reg <= {occasion, cce_word};
            map_wait_reg <= 1'b1;
            state_reg <= L_MAP_RD;
          end
        end

        L_MAP_CLR: begin
          map_en_reg <= 1'b1;
          map_we_reg <= 1'b1;
          map_addr_reg <= {occasion, clear_reg};
          map_wdata_reg <= 16'd0;
          clear_reg <= clear_reg + 4'd1;
          if (clear_reg == MAP_WORDS - 4'd1) begin
            map_init_reg[occasion] <= 1'b1;
            state_reg <= L_NEW;
          end
        end

        L_MAP_RD: begin
          map_wait_reg <= 1'b0;
          if (!map_wait_reg) begin
            new_cce_reg <= popcount16(new_bits);
            map_wdata_reg <= map_rdata | al_mask;
            entry_reg <= new_entry;
            if ({4'd0, cce_count_reg} + {8'd0, popcount16(new_bits)} > {5'd0, c_limit}) begin
              state_reg <= L_ROLL;
            end else begin
              state_reg <= L_NEW_WR;
            end
          end
        end

        L_NEW_WR: begin
          map_en_reg <= 1'b1;
          map_we_reg <= 1'b1;
          cam_insert_reg <= 1'b1;
          cam_insert_index_reg <= dec_count_reg[5:0];
          data_en_reg <= 1'b1;
          data_we_reg <= 1'b1;
          data_addr_reg <= {1'b0, dec_count_reg};
          data_wdata_reg <= {22'd0, entry_reg, win, desc};
          desc_wr_en <= 1'b1;
          desc_wr_addr <= {cell_index, ctx, entry_reg};
          desc_wr_data <= {11'd0, desc};
          dec_count_reg <= dec_count_reg + 7'd1;
          cce_count_reg <= cce_count_reg + {4'd0, new_cce_reg};
          if (decode_class) s_count_reg[win*7+:7] <= s_count + 7'd1;
          else c_count_reg[win*7+:7] <= c_count + 7'd1;
          state_reg <= L_IDLE;
        end

        // undo the set: restore every widened entry and the counts
        L_ROLL: begin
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
              desc_wr_addr <= {cell_index, data_ctx, data_entry};
              desc_wr_data <= {11'd0, restored_desc};
            end
          end else if (dirty_reg != 64'd0) begin
            data_en_reg <= 1'b1;
            data_addr_reg <= {2'd0, lowest64(dirty_reg)};
            dirty_reg[lowest64(dirty_reg)] <= 1'b0;
            data_wait_reg <= 1'b1;
          end else begin
            state_reg <= L_IDLE;
          end
        end

        default: state_reg <= L_IDLE;
      endcase

      // commit every context of the cell in window order
      if (commit) begin
        commit_busy_reg <= 1'b1;
        commit_reg <= 2'd0;
      end else if (commit_busy_reg) begin
        if (m_commit_valid) begin
          if (m_commit_ready) begin
            m_commit_valid <= 1'b0;
            commit_reg <= commit_reg + 2'd1;
            if (commit_reg == 2'd3) commit_busy_reg <= 1'b0;
          end
        end else if (cell_win_valid[commit_reg]) begin
          m_commit_valid <= 1'b1;
          m_commit_cell <= cell_index;
          m_commit_ctx <= cell_win_ctx[commit_reg*3+:3];
          m_commit_c_count <= c_count_reg[commit_reg*7+:7];
          m_commit_s_count <= s_count_reg[commit_reg*7+:7];
        end else begin
          commit_reg <= commit_reg + 2'd1;
          if (commit_reg == 2'd3) commit_busy_reg <= 1'b0;
        end
      end
    end
  end

endmodule
