// Commit-order age matrix and oldest-ready pick over all contexts
`include "kpd_defs.vh"

module kpd_sched_age #(
    parameter CONTEXTS = 32,
    parameter ID_W     = 5
) (
    input  wire                clk,
    input  wire                rst_n,
    input  wire                commit,
    input  wire [    ID_W-1:0] commit_id,
    input  wire [CONTEXTS-1:0] ready,
    output reg                 pick_valid,
    output reg  [    ID_W-1:0] pick_id
);

  // older_reg[i] has bit j set when context j was committed before i
  reg     [CONTEXTS-1:0] older_reg[0:CONTEXTS-1];
  wire    [CONTEXTS-1:0] oldest;
  integer                index;

  genvar ctx;
  generate
    for (ctx = 0; ctx < CONTEXTS; ctx = ctx + 1) begin : g_ctx
      assign oldest[ctx] = ready[ctx] & ~|(ready & older_reg[ctx]);

      always @(posedge clk) begin
        if (!rst_n) begin
          older_reg[ctx] <= {CONTEXTS{1'b0}};
        end else if (commit) begin
          if (commit_id == ctx) begin
            older_reg[ctx] <= ~({{(CONTEXTS - 1) {1'b0}}, 1'b1} << ctx);
          end else begin
            older_reg[ctx][commit_id] <= 1'b0;
          end
        end
      end
    end
  endgenerate

  always @(*) begin
    pick_valid = |oldest;
    pick_id    = {ID_W{1'b0}};
    for (index = CONTEXTS - 1; index >= 0; index = index - 1) begin
      if (oldest[index]) pick_id = index[ID_W-1:0];
    end
  end

endmodule
