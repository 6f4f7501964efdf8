// kpd_ldpc_core hard-decision packer and one-CB hard-decision buffer
//
// Columns 0 .. Kg-1 arrive in order (lanes 0 .. Zc-1 valid, unrotated).
// Bit n = c*Zc + l goes to bit n mod 384 of buffer row n / 384; out reads
// 128-bit words, word a = row a/3, part a mod 3, one cycle after the
// request. P1 shifts by o mod 32, P2 by the rest of o, P3 merges with the
// residue and writes a full row; after the last column a flush cycle
// writes the residue and sets hd_valid.
`include "kpd_ldpc_defs.vh"

module kpd_ldpc_core_hd #(
    parameter LANES = 384
) (
    input  wire                         clk,
    input  wire                         rst_n,
    input  wire [                  8:0] zc,
    input  wire [            LANES-1:0] lanemask,
    input  wire                         in_valid,
    input  wire                         in_first,
    input  wire                         in_last,
    input  wire [            LANES-1:0] in_bits,
    input  wire [   `KPD_LDPC_SEQ_W-1:0] seq,
    input  wire [  `KPD_LDPC_ITER_W-1:0] iters,
    output reg                          done,
    output reg                          hd_valid,
    output reg  [   `KPD_LDPC_SEQ_W-1:0] hd_seq,
    output reg  [  `KPD_LDPC_ITER_W-1:0] hd_iters,
    input  wire                         hd_rd_en,
    input  wire [`KPD_LDPC_HD_ADDR_W-1:0] hd_rd_addr,
    output wire [    `KPD_LDPC_HD_W-1:0] hd_rd_data,
    input  wire                         hd_release
);

  localparam RW = 384;

  reg  [8:0] o_q;
  reg  [4:0] r_q;
  wire [8:0] o_cur = in_first ? 9'd0 : o_q;
  wire [4:0] r_cur = in_first ? 5'd0 : r_q;
  wire [9:0] o_sum = {1'b0, o_cur} + {1'b0, zc};
  wire       full  = (o_sum >= RW);
  /* verilator lint_off UNUSEDSIGNAL */
  wire [9:0] o_nxt = full ? o_sum - RW : o_sum;  // below 384
  /* verilator lint_on UNUSEDSIGNAL */

  reg            p2_valid, p3_valid, p4_flush;
  reg            p2_first, p3_first, p2_last, p3_last, p2_full, p3_full;
  reg  [3:0]     p2_ohi;
  reg  [4:0]     p2_r, p3_r, p4_r;
  reg  [8:0]     p4_o;
  reg  [2*RW-1:0] p2_bits, p3_bits;
  reg  [RW-1:0]  res;

  wire [2*RW-1:0] bits_ext = {{(2 * RW - LANES) {1'b0}}, in_bits & lanemask};

  always @(posedge clk) begin
    if (!rst_n) begin
      p2_valid <= 1'b0;
      p3_valid <= 1'b0;
      p4_flush <= 1'b0;
      o_q      <= 9'd0;
      r_q      <= 5'd0;
    end else begin
      p2_valid <= in_valid;
      p3_valid <= p2_valid;
      p4_flush <= p3_valid & p3_last;
      if (in_valid) begin
        o_q <= o_nxt[8:0];
        r_q <= r_cur + {4'd0, full};
      end
    end
    p2_bits  <= bits_ext << o_cur[4:0];
    p2_ohi   <= o_cur[8:5];
    p2_first <= in_first;
    p2_last  <= in_last;
    p2_full  <= full;
    p2_r     <= r_cur;
    p3_bits  <= p2_bits << {p2_ohi, 5'd0};
    p3_first <= p2_first;
    p3_last  <= p2_last;
    p3_full  <= p2_full;
    p3_r     <= p2_r;
    if (p3_valid & p3_last) begin
      p4_o <= o_q;
      p4_r <= r_q;
    end
  end

  wire [2*RW-1:0] win = {{RW{1'b0}}, (p3_first ? {RW{1'b0}} : res)} | p3_bits;

  always @(posedge clk) begin
    if (p3_valid) res <= p3_full ? win[2*RW-1:RW] : win[RW-1:0];
  end

  wire          wr_en   = (p3_valid & p3_full) | (p4_flush & (p4_o != 9'd0));
  wire [4:0]    wr_addr = p4_flush ? p4_r : p3_r;
  wire [RW-1:0] wr_data = p4_flush ? res : win[RW-1:0];

  // read side: row a / 3 by a constant reciprocal, part a mod 3
  /* verilator lint_off UNUSEDSIGNAL */
  wire [13:0] rd_prod = {7'd0, hd_rd_addr} * 14'd171;
  wire [ 4:0] rd_row  = rd_prod[13:9];
  wire [ 6:0] rd_part = hd_rd_addr - {rd_row, 1'b0} - {2'b00, rd_row};
  /* verilator lint_on UNUSEDSIGNAL */
  reg  [ 1:0] part_q;
  wire [RW-1:0] rd_data;

  always @(posedge clk) begin
    if (hd_rd_en) part_q <= rd_part[1:0];
  end

  kpd_ram_1r1w #(
      .DEPTH (32),
      .WIDTH (RW),
      .ADDR_W(5)
  ) u_hd_ram (
      .clk    (clk),
      .rd_en  (hd_rd_en),
      .rd_addr(rd_row),
      .rd_data(rd_data),
      .wr_en  (wr_en),
      .wr_addr(wr_addr),
      .wr_data(wr_data)
  );

  assign hd_rd_data = (part_q == 2'd2) ? rd_data[256+:128] :
                      (part_q == 2'd1) ? rd_data[128+:128] : rd_data[0+:128];

  always @(posedge clk) begin
    if (!rst_n) begin
      hd_valid <= 1'b0;
      done     <= 1'b0;
    end else begin
      done <= p4_flush;
      if (p4_flush) hd_valid <= 1'b1;
      else if (hd_release) hd_valid <= 1'b0;
    end
    if (p4_flush) begin
      hd_seq   <= seq;
      hd_iters <= iters;
    end
  end

endmodule
