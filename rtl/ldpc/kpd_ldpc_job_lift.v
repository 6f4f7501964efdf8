// Smallest lifting size with Kb·Zc >= K', by a parallel compare
//
// K' is compared with Kb·Z for all 51 lifting sizes at once. The sizes are
// in ascending order, so the compare bits form a thermometer code and the
// first set bit picks Zc and its set index iLS. Both steps are registered,
// so Zc and iLS follow a change of K' or Kb two cycles later.
`include "kpd_ldpc_defs.vh"

module kpd_ldpc_job_lift (
    input  wire                       clk,
    input  wire                       rst_n,
    input  wire [                2:0] kb_code,
    input  wire [  `KPD_LDPC_K_W-1:0] kprime,
    output wire [ `KPD_LDPC_ZC_W-1:0] zc,
    output wire [`KPD_LDPC_ILS_W-1:0] ils
);

  localparam SIZES = 51;
  localparam K_W = `KPD_LDPC_K_W;
  localparam ZC_W = `KPD_LDPC_ZC_W;
  localparam ILS_W = `KPD_LDPC_ILS_W;
  localparam ENTRY_W = ILS_W + ZC_W;

  // Kb codes
  localparam [2:0] KB_22 = 3'd0;
  localparam [2:0] KB_10 = 3'd1;
  localparam [2:0] KB_9 = 3'd2;
  localparam [2:0] KB_8 = 3'd3;

  // {iLS, Z} of TS 38.212 table 5.3.2-1, ascending in Z
`include "kpd_ldpc_lift_table.vh"

  reg     [        SIZES-1:0] fits_reg;
  wire    [        SIZES-1:0] fits;
  wire    [        SIZES-1:0] first;
  wire    [SIZES*ENTRY_W-1:0] terms;
  reg     [      ENTRY_W-1:0] pick;
  reg     [         ZC_W-1:0] zc_reg;
  reg     [        ILS_W-1:0] ils_reg;
  integer                     index;

  // compare against the Kb·Z constants of the selected Kb
  genvar s;
  generate
    for (s = 0; s < SIZES; s = s + 1) begin : g_size
      localparam [ENTRY_W-1:0] ENTRY = lift_entry(s);
      localparam [K_W-1:0] SIZE = {{(K_W - ZC_W) {1'b0}}, ENTRY[ZC_W-1:0]};
      localparam [K_W-1:0] LIMIT_22 = 22 * SIZE;
      localparam [K_W-1:0] LIMIT_10 = 10 * SIZE;
      localparam [K_W-1:0] LIMIT_9 = 9 * SIZE;
      localparam [K_W-1:0] LIMIT_8 = 8 * SIZE;
      localparam [K_W-1:0] LIMIT_6 = 6 * SIZE;
      reg [K_W-1:0] limit;

      always @* begin
        case (kb_code)
          KB_22: limit = LIMIT_22;
          KB_10: limit = LIMIT_10;
          KB_9: limit = LIMIT_9;
          KB_8: limit = LIMIT_8;
          default: limit = LIMIT_6;
        endcase
      end

      assign fits[s] = kprime <= limit;

      if (s == 0) begin : g_lowest
        assign first[s] = fits_reg[s];
      end else begin : g_above
        assign first[s] = fits_reg[s] & ~fits_reg[s-1];
      end

      assign terms[s*ENTRY_W+:ENTRY_W] = {ENTRY_W{first[s]}} & ENTRY;
    end
  endgenerate

  // one-hot select of the first fitting size
  always @* begin
    pick = {ENTRY_W{1'b0}};
    for (index = 0; index < SIZES; index = index + 1) begin
      pick = pick | terms[index*ENTRY_W+:ENTRY_W];
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      fits_reg <= {SIZES{1'b0}};
      zc_reg   <= {ZC_W{1'b0}};
      ils_reg  <= {ILS_W{1'b0}};
    end else begin
      fits_reg <= fits;
      zc_reg   <= pick[ZC_W-1:0];
      ils_reg  <= pick[ENTRY_W-1:ZC_W];
    end
  end

  assign zc  = zc_reg;
  assign ils = ils_reg;

endmodule
