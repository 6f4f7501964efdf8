// kpd_ldpc core: layered normalized min-sum decoder, one circulant a cycle
//
// Load: columns 0 .. Kg+R-1 one a cycle through kpd_ldpc_core_load into the
// APP memory; the decode starts at once and the column scoreboard holds
// every read of a column not yet loaded.
//
// Read pass (one edge a cycle, in the generated read order):
//   F0   sequencer (slot, position, edge index)      -> table look-up
//   F1   V of the CB's iLS                          -> x = V >> j, q = x*M >> S
//   F2   s = V mod Zc = ((x - q*a) << j) | (V mod 2^j)
//   I    scoreboard: issue the APP read, or hold F0..I (stall)
//   S1   forwarding mux, relative shift d = (s - rotation) mod Zc
//   S2,3 cyclic shifter; S3 reads the C2V row state and the edge signs
//   S4   v = sat(a - c_old)
//   S5   V2C store and edge sign writes, mag, row parity
//   S6   min1/min2/position/sign product (ping-pong slot per row)
//   S7   C2V write of the finished row
// Write pass (in the generated write order, once the row's slot is final):
//   W0   V2C store read;  W1 APP = sat(v + c_new);  W2 (WS) APP write
// The last read of a row (I) to its first write (WS) is 8 cycles.
//
// Scoreboard: a 2-bit count of outstanding writes per column (loads and
// read-pass reads add one, writes take one). A read of a column with a
// write outstanding issues only when that write is in WS (this cycle) or
// in the stage before it (next cycle); the data and the rotation are then
// forwarded. Hard-decision reads use the same path with s = 0.
`include "kpd_ldpc_defs.vh"

module kpd_ldpc_core (
    input  wire                           clk,
    input  wire                           rst_n,
    input  wire                           cb_valid,
    output wire                           cb_ready,
    input  wire [    `KPD_LDPC_CBP_W-1:0] cb_params,
    output wire                           ld_en,
    output wire [   `KPD_LDPC_WORD_W-1:0] ld_word,
    input  wire [   `KPD_LDPC_LOAD_W-1:0] ld_data,
    output wire                           ld_done,
    output wire                           hd_valid,
    output wire [    `KPD_LDPC_SEQ_W-1:0] hd_seq,
    output wire [   `KPD_LDPC_ITER_W-1:0] hd_iters,
    input  wire                           hd_rd_en,
    input  wire [`KPD_LDPC_HD_ADDR_W-1:0] hd_rd_addr,
    output wire [     `KPD_LDPC_HD_W-1:0] hd_rd_data,
    input  wire                           hd_release
);

  localparam LANES = `KPD_LDPC_LANES;
  localparam AW    = `KPD_LDPC_APP_W;
  localparam NCOL  = `KPD_LDPC_COLS_BG1;
  localparam NSLOT = `KPD_LDPC_ROWS_BG1;
  localparam V2CW  = 9 + LANES + LANES * AW;
  localparam SLOT_REM = 6;

  // sequencer modes
  localparam M_IDLE = 3'd0, M_EDGE = 3'd1, M_ETWAIT = 3'd2, M_HD = 3'd3, M_DONE = 3'd4;

  // ------------------------------------------------------------ CB params
  wire accept = cb_valid & cb_ready;

  reg        p_bg;
  reg [ 8:0] p_zc;
  reg [ 2:0] p_ils;
  reg [13:0] p_kprime;
  reg [13:0] p_filler;
  reg [15:0] p_lim;
  reg [ 5:0] p_max_iter;
  reg        p_et;
  reg [ 3:0] p_seq;
  reg [ 6:0] p_ncols;
  reg [ 4:0] p_kg;
  reg [ 3:0] p_jz;
  reg [ 3:0] p_a;
  reg [13:0] p_m;
  reg [ 3:0] p_s;
  reg [NSLOT-1:0] p_act;
  reg [LANES-1:0] lanemask;

  // table look-ups
  wire [  5:0] rom_slot_a;
  wire [ 19:0] rom_slot_a_data;
  /* verilator lint_off UNUSEDSIGNAL */
  wire [ 19:0] rom_slot_b_data;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [275:0] rom_slot_rows;
  wire [  8:0] rom_redge;
  wire [ 78:0] rom_redge_data;
  wire [  8:0] rom_wedge_a;
  wire [ 11:0] rom_wedge_a_data;
  wire [  8:0] rom_wedge_b;
  wire [ 11:0] rom_wedge_b_data;
  wire [  6:0] rom_zc_data;
  wire [ 21:0] rom_recip_data;
  wire         rom_bg = accept ? cb_params[`KPD_LDPC_P_BG] : p_bg;

  kpd_ldpc_core_rom u_rom (
      .bg          (rom_bg),
      .slot_a      (rom_slot_a),
      .slot_a_data (rom_slot_a_data),
      .slot_b      (6'd0),
      .slot_b_data (rom_slot_b_data),
      .slot_rows   (rom_slot_rows),
      .redge       (rom_redge),
      .redge_data  (rom_redge_data),
      .wedge_a     (rom_wedge_a),
      .wedge_a_data(rom_wedge_a_data),
      .wedge_b     (rom_wedge_b),
      .wedge_b_data(rom_wedge_b_data),
      .zc          (cb_params[`KPD_LDPC_P_ZC]),
      .zc_data     (rom_zc_data),
      .ils         (rom_zc_data[6:4]),
      .recip_data  (rom_recip_data)
  );

  integer i_act, i_lm, i_ns, i_sb;
  reg [NSLOT-1:0] act_c;
  always @(*) begin
    for (i_act = 0; i_act < NSLOT; i_act = i_act + 1)
      act_c[i_act] = (rom_slot_rows[6*i_act+:6] < cb_params[`KPD_LDPC_P_ROWS]);
  end

  wire [15:0] lim_lc = {1'b0, cb_params[`KPD_LDPC_P_COMB_LEN], 5'd0};
  wire [15:0] lim_nc = {1'b0, cb_params[`KPD_LDPC_P_NCBC]};

  always @(posedge clk) begin
    if (accept) begin
      p_bg       <= cb_params[`KPD_LDPC_P_BG];
      p_zc       <= cb_params[`KPD_LDPC_P_ZC];
      p_ils      <= cb_params[`KPD_LDPC_P_ILS];
      p_kprime   <= cb_params[`KPD_LDPC_P_KPRIME];
      p_filler   <= cb_params[`KPD_LDPC_P_FILLER];
      p_lim      <= (lim_lc < lim_nc) ? lim_lc : lim_nc;
      p_max_iter <= (cb_params[`KPD_LDPC_P_MAX_ITER] == 6'd0) ? 6'd1 : cb_params[`KPD_LDPC_P_MAX_ITER];
      p_et       <= cb_params[`KPD_LDPC_P_ET];
      p_seq      <= cb_params[`KPD_LDPC_P_SEQ];
      p_kg       <= cb_params[`KPD_LDPC_P_BG] ? 5'd10 : 5'd22;
      p_ncols    <= (cb_params[`KPD_LDPC_P_BG] ? 7'd10 : 7'd22) + {1'b0, cb_params[`KPD_LDPC_P_ROWS]};
      p_jz       <= rom_zc_data[3:0];
      p_a        <= rom_recip_data[21:18];
      p_m        <= rom_recip_data[17:4];
      p_s        <= rom_recip_data[3:0];
      p_act      <= act_c;
    end
  end

  always @(posedge clk) begin
    for (i_lm = 0; i_lm < LANES; i_lm = i_lm + 1) lanemask[i_lm] <= (i_lm < p_zc);
  end

  // ----------------------------------------------------------- forward decls
  reg               ws_valid;
  reg  [       6:0] ws_col;
  reg  [       8:0] ws_s;
  reg  [LANES*AW-1:0] ws_data;
  reg  [ LANES-1:0] ws_diff;
  reg               ws_wp;
  wire              pws_valid;
  wire [       6:0] pws_col;
  wire [       8:0] pws_s;

  reg               wp_active;
  reg  [       4:0] wp_rem;
  reg               wp_vpar;
  reg  [       1:0] slot_own0;
  reg  [       1:0] slot_own1;

  wire              load_busy;
  wire              hd_done;
  reg               hd_fin;
  wire              w0_go;
  wire [       5:0] w0_addr;
  wire              l3_valid;
  wire [       6:0] l3_col;
  wire [LANES*AW-1:0] l3_data;

  // ----------------------------------------------------------- sequencer F0
  reg [2:0] mode;
  reg [5:0] s_slot;
  reg [4:0] s_k;
  reg [4:0] s_deg;
  reg [8:0] s_e;
  reg [5:0] s_row;
  reg       s_vpar;
  reg [5:0] iter;
  reg       flag_chg;
  reg       flag_uns;

  // next active slot, then its table entry, two cycles behind s_slot
  reg       ns_found_c;
  reg [5:0] ns_c;
  always @(*) begin
    ns_found_c = 1'b0;
    ns_c       = 6'd0;
    for (i_ns = NSLOT - 1; i_ns >= 0; i_ns = i_ns - 1) begin
      if (p_act[i_ns] && (i_ns > s_slot)) begin
        ns_found_c = 1'b1;
        ns_c       = i_ns[5:0];
      end
    end
  end

  reg       ns_found_q;
  reg [5:0] ns_q;
  reg       nx_found_q;
  reg [5:0] nx_slot_q;
  reg [5:0] nx_row_q;
  reg [4:0] nx_deg_q;
  reg [8:0] nx_base_q;
  assign rom_slot_a = ns_q;

  always @(posedge clk) begin
    ns_found_q <= ns_found_c;
    ns_q       <= ns_c;
    nx_found_q <= ns_found_q;
    nx_slot_q  <= ns_q;
    nx_row_q   <= rom_slot_a_data[19:14];
    nx_deg_q   <= rom_slot_a_data[13:9];
    nx_base_q  <= rom_slot_a_data[8:0];
  end

  // pipeline control
  reg  i_valid;
  wire i_go;
  wire adv = ~i_valid | i_go;
  wire hd_free = ~hd_valid;
  wire f0_out = adv & ((mode == M_EDGE) | ((mode == M_HD) & hd_free));
  wire f0_row_end = (s_k == s_deg - 5'd1);

  // drained: nothing in the read pipeline, no row waiting or writing
  wire drained;

  always @(posedge clk) begin
    if (!rst_n) begin
      mode       <= M_IDLE;
      iter       <= 6'd0;
    end else if (accept) begin
      mode       <= M_EDGE;
      s_slot     <= 6'd0;
      s_k        <= 5'd0;
      s_e        <= 9'd0;
      s_deg      <= rom_slot_b_data[13:9];
      s_row      <= 6'd0;
      s_vpar     <= 1'b0;
      iter       <= 6'd0;
    end else begin
      case (mode)
        M_EDGE: begin
          if (f0_out) begin
            if (f0_row_end) begin
              s_vpar <= ~s_vpar;
              s_k    <= 5'd0;
              if (nx_found_q) begin
                s_slot <= nx_slot_q;
                s_e    <= nx_base_q;
                s_deg  <= nx_deg_q;
                s_row  <= nx_row_q;
              end else begin
                iter   <= iter + 6'd1;
                s_slot <= 6'd0;
                s_e    <= 9'd0;
                s_deg  <= rom_slot_b_data[13:9];
                s_row  <= 6'd0;
                if (p_et) mode <= M_ETWAIT;
                else if (iter + 6'd1 >= p_max_iter) mode <= M_HD;
              end
            end else begin
              s_k <= s_k + 5'd1;
              s_e <= s_e + 9'd1;
            end
          end
        end
        M_ETWAIT: begin
          if (drained) begin
            if ((!flag_chg && !flag_uns) || (iter >= p_max_iter)) mode <= M_HD;
            else mode <= M_EDGE;
          end
        end
        M_HD: begin
          if (f0_out) begin
            if (s_k == p_kg - 5'd1) mode <= M_DONE;
            s_k <= s_k + 5'd1;
          end
        end
        M_DONE: begin
          if (hd_fin && drained) mode <= M_IDLE;
        end
        default: ;
      endcase
    end
  end

  assign cb_ready = rst_n & (mode == M_IDLE);

  // --------------------------------------------------------- F1, F2 stages
  reg       f1_valid, f2_valid;
  reg       f1_hd, f2_hd, i_hd;
  reg [6:0] f1_col, f2_col, i_col;
  reg [8:0] f1_v;
  reg [5:0] f1_row, f2_row, i_row;
  reg [4:0] f1_k, f2_k, i_k;
  reg [8:0] f1_e, f2_e, i_e;
  reg       f1_first, f2_first, i_first;
  reg       f1_last, f2_last, i_last;
  reg       f1_vpar, f2_vpar, i_vpar;
  reg [8:0] f2_x;
  reg [8:0] f2_q;
  reg [8:0] f2_low;
  reg [8:0] i_s;

  assign rom_redge = s_e;
  wire [8:0] f0_v = rom_redge_data[9*p_ils+:9];
  wire [8:0] f1_x = f1_v >> p_jz;
  wire [22:0] f1_prod = f1_x * p_m;
  /* verilator lint_off UNUSEDSIGNAL */
  wire [22:0] f1_prod_sh = f1_prod >> p_s;
  wire [8:0] f1_lowmask = ~(9'h1ff << p_jz);
  wire [12:0] f2_qa = f2_q * p_a;
  wire [8:0] f2_r = f2_x - f2_qa[8:0];
  /* verilator lint_on UNUSEDSIGNAL */

  always @(posedge clk) begin
    if (!rst_n || accept) begin
      f1_valid <= 1'b0;
      f2_valid <= 1'b0;
      i_valid  <= 1'b0;
    end else if (adv) begin
      f1_valid <= f0_out;
      f2_valid <= f1_valid;
      i_valid  <= f2_valid;
    end
    if (adv) begin
      f1_hd    <= (mode == M_HD);
      f1_col   <= (mode == M_HD) ? {2'b00, s_k} : rom_redge_data[78:72];
      f1_v     <= (mode == M_HD) ? 9'd0 : f0_v;
      f1_row   <= s_row;
      f1_k     <= s_k;
      f1_e     <= s_e;
      f1_first <= (s_k == 5'd0);
      f1_last  <= (mode == M_HD) ? (s_k == p_kg - 5'd1) : f0_row_end;
      f1_vpar  <= s_vpar;

      f2_hd    <= f1_hd;
      f2_col   <= f1_col;
      f2_row   <= f1_row;
      f2_k     <= f1_k;
      f2_e     <= f1_e;
      f2_first <= f1_first;
      f2_last  <= f1_last;
      f2_vpar  <= f1_vpar;
      f2_x     <= f1_x;
      f2_q     <= f1_prod_sh[8:0];
      f2_low   <= f1_v & f1_lowmask;

      i_hd    <= f2_hd;
      i_col   <= f2_col;
      i_row   <= f2_row;
      i_k     <= f2_k;
      i_e     <= f2_e;
      i_first <= f2_first;
      i_last  <= f2_last;
      i_vpar  <= f2_vpar;
      i_s     <= (f2_r << p_jz) | f2_low;
    end
  end

  // ------------------------------------------------------------ issue (I)
  reg [1:0] cnt[0:NCOL-1];
  reg [8:0] rot[0:NCOL-1];

  wire [1:0] i_cnt = cnt[i_col];
  wire       fwd_ws  = ws_valid & (ws_col == i_col);
  wire       fwd_pws = pws_valid & (pws_col == i_col);
  wire       col_ok  = (i_cnt == 2'd0) | ((i_cnt == 2'd1) & (fwd_ws | fwd_pws));
  wire [1:0] i_own   = i_vpar ? slot_own1 : slot_own0;
  wire       slot_ok = ~i_first | i_hd | (i_own == 2'd0) |
                       ((i_own == 2'd1) & wp_active & (wp_vpar == i_vpar) & (wp_rem <= SLOT_REM));
  assign i_go = i_valid & col_ok & slot_ok;

  wire [8:0] i_rot = fwd_ws ? ws_s : fwd_pws ? pws_s : rot[i_col];

  // ------------------------------------------------------------ S1 .. S7
  reg       s1_valid, s2_valid, s3_valid, s4_valid, s5_valid, s6_valid, s7_valid;
  reg       s1_hd, s2_hd, s3_hd, s4_hd, s5_hd, s6_hd, s7_hd;
  reg       s1_first, s2_first, s3_first, s4_first, s5_first, s6_first;
  reg       s1_last, s2_last, s3_last, s4_last, s5_last, s6_last, s7_last;
  reg [4:0] s1_k, s2_k, s3_k, s4_k, s5_k, s6_k;
  reg [8:0] s1_e, s2_e, s3_e, s4_e, s5_e;
  reg [5:0] s1_row, s2_row, s3_row, s4_row, s5_row, s6_row, s7_row;
  reg       s1_vpar, s2_vpar, s3_vpar, s4_vpar, s5_vpar, s6_vpar, s7_vpar;
  reg [8:0] s1_s, s2_s, s3_s, s4_s, s5_s;
  reg [8:0] s1_rot;
  reg [1:0] s1_fsel;
  reg [LANES*AW-1:0] fwd_q;
  reg [LANES*AW-1:0] s2_data;
  reg [8:0] s2_d, s2_dz;
  reg       s4_rv;
  reg [NSLOT-1:0] row_valid;

  wire [LANES*AW-1:0] app_rd;

  // S1: forwarding and the relative shift
  wire [LANES*AW-1:0] s1_data = (s1_fsel == 2'd1) ? fwd_q : (s1_fsel == 2'd2) ? ws_data : app_rd;
  wire [9:0] s1_dif = {1'b0, s1_s} - {1'b0, s1_rot};
  wire [8:0] s1_d   = s1_dif[9] ? (s1_dif[8:0] + p_zc) : s1_dif[8:0];

  always @(posedge clk) begin
    fwd_q <= ws_data;
    if (!rst_n || accept) begin
      s1_valid <= 1'b0; s2_valid <= 1'b0; s3_valid <= 1'b0; s4_valid <= 1'b0;
      s5_valid <= 1'b0; s6_valid <= 1'b0; s7_valid <= 1'b0;
    end else begin
      s1_valid <= i_go;     s2_valid <= s1_valid; s3_valid <= s2_valid; s4_valid <= s3_valid;
      s5_valid <= s4_valid; s6_valid <= s5_valid; s7_valid <= s6_valid;
    end
    s1_hd <= i_hd; s1_first <= i_first; s1_last <= i_last; s1_k <= i_k; s1_e <= i_e;
    s1_row <= i_row; s1_vpar <= i_vpar; s1_s <= i_s; s1_rot <= i_rot;
    s1_fsel <= fwd_ws ? 2'd1 : fwd_pws ? 2'd2 : 2'd0;

    s2_hd <= s1_hd; s2_first <= s1_first; s2_last <= s1_last; s2_k <= s1_k; s2_e <= s1_e;
    s2_row <= s1_row; s2_vpar <= s1_vpar; s2_s <= s1_s;
    s2_data <= s1_data;
    s2_d  <= s1_d;
    s2_dz <= p_zc - s1_d;

    s3_hd <= s2_hd; s3_first <= s2_first; s3_last <= s2_last; s3_k <= s2_k; s3_e <= s2_e;
    s3_row <= s2_row; s3_vpar <= s2_vpar; s3_s <= s2_s;

    s4_hd <= s3_hd; s4_first <= s3_first; s4_last <= s3_last; s4_k <= s3_k; s4_e <= s3_e;
    s4_row <= s3_row; s4_vpar <= s3_vpar; s4_s <= s3_s;
    if (s3_valid && s3_first && !s3_hd) s4_rv <= row_valid[s3_row];

    s5_hd <= s4_hd; s5_first <= s4_first; s5_last <= s4_last; s5_k <= s4_k; s5_e <= s4_e;
    s5_row <= s4_row; s5_vpar <= s4_vpar; s5_s <= s4_s;

    s6_hd <= s5_hd; s6_first <= s5_first; s6_last <= s5_last; s6_k <= s5_k;
    s6_row <= s5_row; s6_vpar <= s5_vpar;

    s7_hd <= s6_hd; s7_last <= s6_last; s7_row <= s6_row; s7_vpar <= s6_vpar;
  end

  // S2, S3: cyclic shifter (registers s4_a)
  wire [LANES*AW-1:0] s4_a;
  kpd_ldpc_core_shift #(
      .LANES(LANES),
      .W    (AW)
  ) u_shift (
      .clk     (clk),
      .in_data (s2_data),
      .d       (s2_d),
      .dz      (s2_dz),
      .out_data(s4_a)
  );

  // S3 reads: C2V row state (first edge of a row) and edge signs
  wire [LANES*20-1:0] c2v_rd;
  wire [   LANES-1:0] es_rd;
  wire                c2v_we;
  wire [LANES*20-1:0] c2v_wd;
  wire                s3_rd_row = s3_valid & s3_first & ~s3_hd;

  kpd_ram_1r1w #(
      .DEPTH (NSLOT),
      .WIDTH (LANES * 20),
      .ADDR_W(6)
  ) u_c2v_ram (
      .clk    (clk),
      .rd_en  (s3_rd_row),
      .rd_addr(s3_row),
      .rd_data(c2v_rd),
      .wr_en  (c2v_we),
      .wr_addr(s7_row),
      .wr_data(c2v_wd)
  );

  wire [LANES*AW-1:0] s5_v;
  wire [   LANES-1:0] s5_hda;
  wire [   LANES-1:0] parity;
  wire                s5_edge = s5_valid & ~s5_hd;
  wire [   LANES-1:0] s5_sign;

  genvar g;
  generate
    for (g = 0; g < LANES; g = g + 1) begin : g_sign
      assign s5_sign[g] = s5_v[g*AW+AW-1];
    end
  endgenerate

  kpd_ram_1r1w #(
      .DEPTH (316),
      .WIDTH (LANES),
      .ADDR_W(9)
  ) u_esign_ram (
      .clk    (clk),
      .rd_en  (s3_valid & ~s3_hd),
      .rd_addr(s3_e),
      .rd_data(es_rd),
      .wr_en  (s5_edge),
      .wr_addr(s5_e),
      .wr_data(s5_sign)
  );

  // write pass W1 signals
  reg               w1_valid;
  reg  [       6:0] w1_col;
  reg  [       4:0] w1_k;
  reg               w1_vpar;
  wire [  V2CW-1:0] v2c_rd;
  wire [LANES*AW-1:0] w1_app;
  wire [   LANES-1:0] w1_diff;

  kpd_ldpc_core_cnu #(
      .LANES(LANES)
  ) u_cnu (
      .clk        (clk),
      .s4_a       (s4_a),
      .s4_k       (s4_k),
      .s4_rowvalid(s4_rv),
      .s4_c2v     (c2v_rd),
      .s4_esign   (es_rd),
      .s5_v       (s5_v),
      .s5_hda     (s5_hda),
      .s5_en      (s5_edge),
      .s5_first   (s5_first),
      .parity     (parity),
      .s6_en      (s6_valid & ~s6_hd),
      .s6_first   (s6_first),
      .s6_k       (s6_k),
      .s6_vpar    (s6_vpar),
      .s7_vpar    (s7_vpar),
      .s7_c2v     (c2v_wd),
      .w1_vpar    (w1_vpar),
      .w1_k       (w1_k),
      .w1_v       (v2c_rd[LANES*AW-1:0]),
      .w1_hda     (v2c_rd[LANES*AW+:LANES]),
      .w1_app     (w1_app),
      .w1_diff    (w1_diff)
  );

  assign c2v_we = s7_valid & s7_last & ~s7_hd;

  // S5: V2C store write, row descriptor at the last edge
  reg [5:0] vptr;
  reg [5:0] r_vbase;
  reg [8:0] r_base;
  wire [5:0] s5_vbase = s5_first ? vptr : r_vbase;
  wire [8:0] s5_base  = s5_first ? s5_e : r_base;
  assign rom_wedge_b = s5_base;

  kpd_ram_1r1w #(
      .DEPTH (64),
      .WIDTH (V2CW),
      .ADDR_W(6)
  ) u_v2c_ram (
      .clk    (clk),
      .rd_en  (w0_go),
      .rd_addr(w0_addr),
      .rd_data(v2c_rd),
      .wr_en  (s5_edge),
      .wr_addr(vptr),
      .wr_data({s5_s, s5_hda, s5_v})
  );

  // row queue: rows whose read pass is over, waiting for the write pass
  localparam RQ_W = 6 + 9 + 5 + 6 + 1 + 5 + 7;
  reg  [RQ_W-1:0] rq[0:3];
  reg  [     1:0] rq_rd, rq_wr;
  reg  [     2:0] rq_cnt;
  wire            rq_push = s5_edge & s5_last;
  wire            rq_pop;
  /* verilator lint_off UNUSEDSIGNAL */
  wire [RQ_W-1:0] rq_head = rq[rq_rd];  // row id kept for debug
  /* verilator lint_on UNUSEDSIGNAL */

  always @(posedge clk) begin
    if (!rst_n || accept) begin
      vptr   <= 6'd0;
      rq_rd  <= 2'd0;
      rq_wr  <= 2'd0;
      rq_cnt <= 3'd0;
    end else begin
      if (s5_edge) vptr <= vptr + 6'd1;
      if (rq_push) rq_wr <= rq_wr + 2'd1;
      if (rq_pop) rq_rd <= rq_rd + 2'd1;
      rq_cnt <= rq_cnt + {2'd0, rq_push} - {2'd0, rq_pop};
    end
    if (s5_edge && s5_first) begin
      r_vbase <= vptr;
      r_base  <= s5_e;
    end
    if (rq_push)
      rq[rq_wr] <= {s5_row, s5_base, s5_k + 5'd1, s5_vbase, s5_vpar,
                    rom_wedge_b_data[11:7], rom_wedge_b_data[6:0]};
  end

  // S6: unsatisfied flag; S7: row valid
  wire uns_row = s6_valid & ~s6_hd & s6_last & (|(parity & lanemask));

  always @(posedge clk) begin
    if (!rst_n || accept) row_valid <= {NSLOT{1'b0}};
    else if (c2v_we) row_valid[s7_row] <= 1'b1;
  end

  // ------------------------------------------------------------ write pass
  wire [8:0] h_base  = rq_head[RQ_W-7-:9];
  wire [4:0] h_deg   = rq_head[RQ_W-16-:5];
  wire [5:0] h_vbase = rq_head[RQ_W-21-:6];
  wire       h_vpar  = rq_head[12];
  wire [4:0] h_k0    = rq_head[11:7];
  wire [6:0] h_j0    = rq_head[6:0];

  reg  [5:0] wp_vbase;
  reg  [8:0] wp_idx;
  reg  [4:0] wp_nk;
  reg  [6:0] wp_nj;

  wire       wp_start = ~wp_active & (rq_cnt != 3'd0) & ~load_busy;
  assign     w0_go    = wp_active | wp_start;
  wire [4:0] w0_k     = wp_start ? h_k0 : wp_nk;
  wire [6:0] w0_j     = wp_start ? h_j0 : wp_nj;
  wire       w0_vpar  = wp_start ? h_vpar : wp_vpar;
  wire [4:0] w0_rem   = wp_start ? h_deg : wp_rem;
  assign     w0_addr  = (wp_start ? h_vbase : wp_vbase) + {1'b0, w0_k};
  wire [8:0] w0_idx   = wp_start ? h_base : wp_idx;
  wire       w0_lastw = w0_go & (w0_rem == 5'd1);
  assign rom_wedge_a = w0_idx + 9'd1;
  assign rq_pop = wp_start;

  always @(posedge clk) begin
    if (!rst_n || accept) begin
      wp_active <= 1'b0;
      w1_valid  <= 1'b0;
    end else begin
      w1_valid <= w0_go;
      if (w0_go) wp_active <= ~w0_lastw;
    end
    if (w0_go) begin
      wp_rem  <= w0_rem - 5'd1;
      wp_vpar <= w0_vpar;
      wp_idx  <= w0_idx + 9'd1;
      wp_nk   <= rom_wedge_a_data[11:7];
      wp_nj   <= rom_wedge_a_data[6:0];
    end
    if (wp_start) wp_vbase <= h_vbase;
    w1_col  <= w0_j;
    w1_k    <= w0_k;
    w1_vpar <= w0_vpar;
  end

  // ping-pong slots: owners counted from a row's first issue to its last
  // W0; a row may take a slot whose one owner has at most SLOT_REM W0s left
  wire claim0 = i_go & i_first & ~i_hd & ~i_vpar;
  wire claim1 = i_go & i_first & ~i_hd & i_vpar;
  wire free0  = w0_lastw & ~w0_vpar;
  wire free1  = w0_lastw & w0_vpar;
  always @(posedge clk) begin
    if (!rst_n || accept) begin
      slot_own0 <= 2'd0;
      slot_own1 <= 2'd0;
    end else begin
      slot_own0 <= slot_own0 + {1'b0, claim0} - {1'b0, free0};
      slot_own1 <= slot_own1 + {1'b0, claim1} - {1'b0, free1};
    end
  end

  // ------------------------------------------------------------ loader
  kpd_ldpc_core_load #(
      .LANES(LANES)
  ) u_load (
      .clk     (clk),
      .rst_n   (rst_n),
      .start   (accept),
      .bg      (p_bg),
      .zc      (p_zc),
      .kprime  (p_kprime),
      .filler  (p_filler),
      .lim     (p_lim),
      .ncols   (p_ncols),
      .ld_en   (ld_en),
      .ld_word (ld_word),
      .ld_data (ld_data),
      .ld_done (ld_done),
      .busy    (load_busy),
      .l3_valid(l3_valid),
      .l3_col  (l3_col),
      .l3_data (l3_data)
  );

  // ------------------------------------------------------------ APP write (WS)
  assign pws_valid = l3_valid | w1_valid;
  assign pws_col   = l3_valid ? l3_col : w1_col;
  assign pws_s     = l3_valid ? 9'd0 : v2c_rd[V2CW-1-:9];

  always @(posedge clk) begin
    if (!rst_n) begin
      ws_valid <= 1'b0;
      ws_wp    <= 1'b0;
    end else begin
      ws_valid <= pws_valid;
      ws_wp    <= w1_valid & ~l3_valid;
    end
    ws_col  <= pws_col;
    ws_s    <= pws_s;
    ws_data <= l3_valid ? l3_data : w1_app;
    ws_diff <= w1_diff;
  end

  kpd_ram_1r1w #(
      .DEPTH (NCOL),
      .WIDTH (LANES * AW),
      .ADDR_W(7)
  ) u_app_ram (
      .clk    (clk),
      .rd_en  (i_go),
      .rd_addr(i_col),
      .rd_data(app_rd),
      .wr_en  (ws_valid),
      .wr_addr(ws_col),
      .wr_data(ws_data)
  );

  // scoreboard counts and rotations
  wire [6:0] ncols_acc = (cb_params[`KPD_LDPC_P_BG] ? 7'd10 : 7'd22) + {1'b0, cb_params[`KPD_LDPC_P_ROWS]};
  always @(posedge clk) begin
    for (i_sb = 0; i_sb < NCOL; i_sb = i_sb + 1) begin
      if (!rst_n) cnt[i_sb] <= 2'd0;
      else if (accept) cnt[i_sb] <= (i_sb < ncols_acc) ? 2'd1 : 2'd0;
      else cnt[i_sb] <= cnt[i_sb] + {1'b0, (i_go && !i_hd && i_col == i_sb[6:0])} -
                              {1'b0, (ws_valid && ws_col == i_sb[6:0])};
      if (ws_valid && ws_col == i_sb[6:0]) rot[i_sb] <= ws_s;
    end
  end

  // early-termination flags, cleared when an iteration starts
  wire it_start = f0_out & (mode == M_EDGE) & (s_slot == 6'd0) & (s_k == 5'd0);
  always @(posedge clk) begin
    if (!rst_n || accept) begin
      flag_chg <= 1'b0;
      flag_uns <= 1'b0;
    end else if (it_start) begin
      flag_chg <= 1'b0;
      flag_uns <= 1'b0;
    end else begin
      if (ws_valid && ws_wp && |(ws_diff & lanemask)) flag_chg <= 1'b1;
      if (uns_row) flag_uns <= 1'b1;
    end
  end

  assign drained = ~f1_valid & ~f2_valid & ~i_valid & ~s1_valid & ~s2_valid & ~s3_valid &
                   ~s4_valid & ~s5_valid & ~s6_valid & ~s7_valid & (rq_cnt == 3'd0) &
                   ~wp_active & ~w1_valid & ~ws_valid & ~load_busy;

  // ------------------------------------------------------------ hard decisions
  wire [LANES-1:0] s4_sign;
  generate
    for (g = 0; g < LANES; g = g + 1) begin : g_hd
      assign s4_sign[g] = s4_a[g*AW+AW-1];
    end
  endgenerate

  always @(posedge clk) begin
    if (!rst_n || accept) hd_fin <= 1'b0;
    else if (hd_done) hd_fin <= 1'b1;
  end

  kpd_ldpc_core_hd #(
      .LANES(LANES)
  ) u_hd (
      .clk       (clk),
      .rst_n     (rst_n),
      .zc        (p_zc),
      .lanemask  (lanemask),
      .in_valid  (s4_valid & s4_hd),
      .in_first  (s4_first),
      .in_last   (s4_last),
      .in_bits   (s4_sign),
      .seq       (p_seq),
      .iters     (iter),
      .done      (hd_done),
      .hd_valid  (hd_valid),
      .hd_seq    (hd_seq),
      .hd_iters  (hd_iters),
      .hd_rd_en  (hd_rd_en),
      .hd_rd_addr(hd_rd_addr),
      .hd_rd_data(hd_rd_data),
      .hd_release(hd_release)
  );

endmodule
