// Core harness: no APP read of a column while its write is pending, and the read takes the latest write
`include "kpd_ldpc_defs.vh"

module kpd_ldpc_core_props (
    input wire                           clk,
    input wire                           rst_n,
    // CB picks, taken when a new CB is offered
    input wire                           cb_offer,
    input wire                           bg_pick,
    input wire [                    1:0] zc_pick,
    input wire [                    1:0] rows_pick,
    input wire                           iter_pick,
    input wire                           et_pick,
    // loads and the out side
    input wire [   `KPD_LDPC_LOAD_W-1:0] ld_data,
    input wire                           hd_rd_pick,
    input wire                           hd_release_pick,
    // column followed by the simulator bench, the proof takes the RAM's own
    input wire [                    6:0] track_col_pick
);

  localparam LANES = `KPD_LDPC_LANES;
  localparam AW = `KPD_LDPC_APP_W;
  localparam DATA_W = LANES * AW;

  // CB source. Zc is 2, 3 or 4 (iLS 0, 1, 0), K' = K with no filler and
  // R = 4 to 7, so BG2 loads 14 to 17 columns and BG1 26 to 29. An offer is
  // held until the core takes it.
  reg        offer_valid;
  reg        offer_bg;
  reg  [8:0] offer_zc;
  reg  [2:0] offer_ils;
  reg  [5:0] offer_rows;
  reg  [5:0] offer_iters;
  reg        offer_et;
  reg  [3:0] offer_seq;
  wire       cb_ready;
  wire       accept = offer_valid & cb_ready;
  wire [8:0] new_zc = (zc_pick == 2'd0) ? 9'd2 : (zc_pick == 2'd1) ? 9'd3 : 9'd4;

  always @(posedge clk) begin
    if (!rst_n) begin
      offer_valid <= 1'b0;
      offer_seq   <= 4'd0;
    end else if (!offer_valid || accept) begin
      offer_valid <= cb_offer;
      offer_bg    <= bg_pick;
      offer_zc    <= new_zc;
      offer_ils   <= (new_zc == 9'd3) ? 3'd1 : 3'd0;
      offer_rows  <= {4'd1, rows_pick};
      offer_iters <= {5'd0, iter_pick} + 6'd1;
      offer_et    <= et_pick;
      if (accept) offer_seq <= offer_seq + 4'd1;
    end
  end

  wire [13:0] kprime = offer_bg ? 14'd10 * offer_zc : 14'd22 * offer_zc;
  wire [14:0] ncb = offer_bg ? 15'd48 * offer_zc : 15'd64 * offer_zc;

  reg [`KPD_LDPC_CBP_W-1:0] cb_params;
  always @* begin
    cb_params                       = {`KPD_LDPC_CBP_W{1'b0}};
    cb_params[`KPD_LDPC_P_BG]       = offer_bg;
    cb_params[`KPD_LDPC_P_ZC]       = offer_zc;
    cb_params[`KPD_LDPC_P_ILS]      = offer_ils;
    cb_params[`KPD_LDPC_P_KPRIME]   = kprime;
    cb_params[`KPD_LDPC_P_NCBC]     = ncb;
    cb_params[`KPD_LDPC_P_COMB_LEN] = 10'd31;
    cb_params[`KPD_LDPC_P_ROWS]     = offer_rows;
    cb_params[`KPD_LDPC_P_MAX_ITER] = offer_iters;
    cb_params[`KPD_LDPC_P_ET]       = offer_et;
    cb_params[`KPD_LDPC_P_SEQ]      = offer_seq;
  end

  // out side: reads while the buffer is valid, a release at a free time
  wire                           hd_valid;
  wire [    `KPD_LDPC_SEQ_W-1:0] hd_seq;
  wire [   `KPD_LDPC_ITER_W-1:0] hd_iters;
  wire [     `KPD_LDPC_HD_W-1:0] hd_rd_data;
  wire                           ld_en;
  wire [   `KPD_LDPC_WORD_W-1:0] ld_word;
  wire                           ld_done;

  kpd_ldpc_core u_core (
      .clk       (clk),
      .rst_n     (rst_n),
      .cb_valid  (offer_valid),
      .cb_ready  (cb_ready),
      .cb_params (cb_params),
      .ld_en     (ld_en),
      .ld_word   (ld_word),
      .ld_data   (ld_data),
      .ld_done   (ld_done),
      .hd_valid  (hd_valid),
      .hd_seq    (hd_seq),
      .hd_iters  (hd_iters),
      .hd_rd_en  (hd_rd_pick & hd_valid),
      .hd_rd_addr(7'd0),
      .hd_rd_data(hd_rd_data),
      .hd_release(hd_release_pick & hd_valid)
  );

  // tracked column
  wire [6:0] track_col;
`ifdef FORMAL
  assign track_col = u_core.u_app_ram.keep_addr;
`else
  assign track_col = track_col_pick;
`endif

  // read issue and the write stage, with the stage before it
  wire               read_go = u_core.i_go;
  wire               read_hd = u_core.i_hd;
  wire [        6:0] read_col = u_core.i_col;
  wire               write_now = u_core.ws_valid;
  wire [        6:0] write_col = u_core.ws_col;
  wire [DATA_W-1:0]  write_data = u_core.ws_data;
  wire [        8:0] write_rot = u_core.ws_s;
  wire               write_next = u_core.pws_valid;
  wire [        6:0] write_next_col = u_core.pws_col;
  wire [6:0] ncols = (cb_params[`KPD_LDPC_P_BG] ? 7'd10 : 7'd22) + {1'b0, cb_params[`KPD_LDPC_P_ROWS]};

  wire track_read = read_go & (read_col == track_col);
  wire track_write = write_now & (write_col == track_col);
  wire track_write_next = write_next & (write_next_col == track_col);

  // Writes owed to the tracked column: its load, and one for every read of
  // the read pass, each paid by a write.
  reg [2:0] owed;
  always @(posedge clk) begin
    if (!rst_n) owed <= 3'd0;
    else if (accept) owed <= (track_col < ncols) ? 3'd1 : 3'd0;
    else owed <= owed + {2'd0, track_read & ~read_hd} - {2'd0, track_write};
  end

  // last word and rotation written to the tracked column
  reg              shadow_valid;
  reg [DATA_W-1:0] shadow_data;
  reg [       8:0] shadow_rot;
  always @(posedge clk) begin
    if (!rst_n) begin
      shadow_valid <= 1'b0;
    end else if (track_write) begin
      shadow_valid <= 1'b1;
      shadow_data  <= write_data;
      shadow_rot   <= write_rot;
    end
  end

  // a read of the tracked column one stage on, and whether its write was
  // still one cycle away
  reg read_s1;
  reg read_s1_next;
  always @(posedge clk) begin
    if (!rst_n || accept) begin
      read_s1      <= 1'b0;
      read_s1_next <= 1'b0;
    end else begin
      read_s1      <= track_read & (shadow_valid | track_write | track_write_next);
      read_s1_next <= track_read & track_write_next;
    end
  end

  wire [DATA_W-1:0] want_data = read_s1_next ? write_data : shadow_data;
  wire [       8:0] want_rot = read_s1_next ? write_rot : shadow_rot;

  reg       started = 1'b0;
  reg [6:0] prev_track_col;
  always @(posedge clk) begin
    started        <= 1'b1;
    prev_track_col <= track_col;
  end

  // rules
  wire read_clear = !track_read || owed == 3'd0 ||
      (owed == 3'd1 && (track_write || track_write_next));
  wire owed_bound = owed <= 3'd2;
  wire read_latest = !read_s1 || (u_core.s1_data == want_data && u_core.s1_rot == want_rot);

`ifdef FORMAL
  assume property (@(posedge clk) started || !rst_n);
  m_track_col : assume property (@(posedge clk) !started || track_col == prev_track_col);

  a_read_clear : assert property (@(posedge clk) !rst_n || read_clear);
  a_owed_bound : assert property (@(posedge clk) !rst_n || owed_bound);
  a_read_latest : assert property (@(posedge clk) !rst_n || read_latest);
`else
  a_read_clear : assert property (@(posedge clk) disable iff (!rst_n) track_read |-> read_clear);
  a_owed_bound : assert property (@(posedge clk) disable iff (!rst_n) owed_bound);
  a_read_latest : assert property (@(posedge clk) disable iff (!rst_n) read_s1 |-> read_latest);
`endif

endmodule
