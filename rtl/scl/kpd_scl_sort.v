// Rank-based selection of the best eight of sixteen candidates
//
// The first cycle compares every pair of valid candidates by metric, then
// by index, and registers each candidate's rank (the number of candidates
// that beat it). From the next cycle on, m_select holds one one-hot word per
// rank r < 8 naming the candidate of that rank, until the next load.
`include "kpd_defs.vh"

module kpd_scl_sort (
    input  wire                             clk,
    input  wire                             rst_n,
    input  wire                             load,
    input  wire [2*`KPD_LIST*`KPD_PM_W-1:0] s_metric,
    input  wire [          2*`KPD_LIST-1:0] s_valid,
    output wire [`KPD_LIST*2*`KPD_LIST-1:0] m_select
);

  localparam CANDS = 2 * `KPD_LIST;
  localparam RANK_W = 4;
  localparam PM_W = `KPD_PM_W;

  reg  [CANDS*RANK_W-1:0] rank_reg;
  reg  [       CANDS-1:0] valid_reg;
  wire [CANDS*RANK_W-1:0] rank_next;

  genvar cand;
  genvar other;
  genvar rank;
  generate
    for (cand = 0; cand < CANDS; cand = cand + 1) begin : g_cand
      wire [CANDS-1:0] beaten_by;
      wire [ PM_W-1:0] metric;

      assign metric = s_metric[cand*PM_W+:PM_W];

      for (other = 0; other < CANDS; other = other + 1) begin : g_other
        if (other < cand) begin : g_lower
          assign beaten_by[other] = s_valid[other] & (s_metric[other*PM_W+:PM_W] <= metric);
        end else if (other > cand) begin : g_higher
          assign beaten_by[other] = s_valid[other] & (s_metric[other*PM_W+:PM_W] < metric);
        end else begin : g_self
          assign beaten_by[other] = 1'b0;
        end
      end

      // population count of the beaten_by word
      integer bit_index;
      reg [RANK_W-1:0] count;
      always @* begin
        count = {RANK_W{1'b0}};
        for (bit_index = 0; bit_index < CANDS; bit_index = bit_index + 1) begin
          count = count + {{(RANK_W - 1) {1'b0}}, beaten_by[bit_index]};
        end
      end

      assign rank_next[cand*RANK_W+:RANK_W] = count;
    end
  endgenerate

  always @(posedge clk) begin
    if (!rst_n) begin
      valid_reg <= {CANDS{1'b0}};
    end else if (load) begin
      valid_reg <= s_valid;
    end
  end

  always @(posedge clk) begin
    if (load) begin
      rank_reg <= rank_next;
    end
  end

  // one-hot select per rank
  generate
    for (rank = 0; rank < `KPD_LIST; rank = rank + 1) begin : g_rank
      for (cand = 0; cand < CANDS; cand = cand + 1) begin : g_pick
        assign m_select[rank*CANDS+cand] = valid_reg[cand] &
                                           (rank_reg[cand*RANK_W+:RANK_W] == rank);
      end
    end
  endgenerate

endmodule
