// Eight-entry job FIFO in flops, entry 0 at the head
//
// The entries shift towards the head on a pop, so every entry's tag can be
// shown to the job unit without a rotation. A push and a pop in the same
// cycle both take effect, and fullness is judged before the pop.
`include "kpd_ldpc_defs.vh"

module kpd_ldpc_cfg_fifo (
    input  wire                                      clk,
    input  wire                                      rst_n,
    input  wire                                      push,
    input  wire [              `KPD_LDPC_DESC_W-1:0] push_desc,
    output wire                                      full,
    input  wire                                      pop,
    output wire [              `KPD_LDPC_DESC_W-1:0] head_desc,
    output wire [         `KPD_LDPC_JOB_LEVEL_W-1:0] level,
    output wire [                `KPD_LDPC_JOBS-1:0] queue_valid,
    output wire [`KPD_LDPC_JOBS*`KPD_LDPC_TAG_W-1:0] queue_tags
);

  localparam DEPTH = `KPD_LDPC_JOBS;
  localparam DESC_W = `KPD_LDPC_DESC_W;
  localparam TAG_W = `KPD_LDPC_TAG_W;
  localparam LEVEL_W = `KPD_LDPC_JOB_LEVEL_W;
  localparam [LEVEL_W-1:0] LEVEL_FULL = DEPTH;

  reg  [DEPTH*DESC_W-1:0] entries_reg;
  reg  [     LEVEL_W-1:0] level_reg;
  wire [     LEVEL_W-1:0] level_after_pop;
  wire                    do_push;
  wire                    do_pop;

  assign full            = level_reg == LEVEL_FULL;
  assign do_push         = push && !full;
  assign do_pop          = pop && level_reg != {LEVEL_W{1'b0}};
  assign level_after_pop = level_reg - {{(LEVEL_W - 1) {1'b0}}, do_pop};

  always @(posedge clk) begin
    if (!rst_n) begin
      level_reg <= {LEVEL_W{1'b0}};
    end else begin
      level_reg <= level_after_pop + {{(LEVEL_W - 1) {1'b0}}, do_push};
    end
  end

  // each entry holds, takes its upper neighbour on a pop, or takes the push
  genvar entry;
  generate
    for (entry = 0; entry < DEPTH; entry = entry + 1) begin : g_entry
      localparam [LEVEL_W-1:0] INDEX = entry;
      wire [DESC_W-1:0] above;

      if (entry == DEPTH - 1) begin : g_top
        assign above = {DESC_W{1'b0}};
      end else begin : g_below
        assign above = entries_reg[(entry+1)*DESC_W+:DESC_W];
      end

      always @(posedge clk) begin
        if (!rst_n) begin
          entries_reg[entry*DESC_W+:DESC_W] <= {DESC_W{1'b0}};
        end else if (do_push && level_after_pop == INDEX) begin
          entries_reg[entry*DESC_W+:DESC_W] <= push_desc;
        end else if (do_pop) begin
          entries_reg[entry*DESC_W+:DESC_W] <= above;
        end
      end

      assign queue_valid[entry] = level_reg > INDEX;
      assign queue_tags[entry*TAG_W+:TAG_W] = entries_reg[entry*DESC_W+:TAG_W];
    end
  endgenerate

  assign head_desc = entries_reg[DESC_W-1:0];
  assign level     = level_reg;

endmodule
