// Interrupt status, error counters and the busy-cycle counter
`include "kpd_defs.vh"

module kpd_cfg_status #(
    parameter CAUSES = `KPD_E_OVERBOOK_PCELL + 1
) (
    input  wire                    clk,
    input  wire                    rst_n,
    // cause bits past the last defined cause are spare
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [`KPD_CAUSE_W-1:0] err_event,
    /* verilator lint_on UNUSEDSIGNAL */
    input  wire                    result_event,
    input  wire                    dp_busy,
    input  wire                    irq_status_wr,
    input  wire                    irq_enable_wr,
    input  wire                    busy_cycles_wr,
    input  wire [      CAUSES-1:0] err_count_clear,
    input  wire [            31:0] wr_data,
    output wire [            31:0] irq_status,
    output wire [            31:0] irq_enable,
    output wire [            31:0] busy_cycles,
    output wire [   16*CAUSES-1:0] err_count,
    output wire                    irq
);

  localparam RESULT_BIT = 16;
  localparam [31:0] IRQ_MASK = (32'd1 << RESULT_BIT) | ((32'd1 << CAUSES) - 32'd1);
  localparam [15:0] COUNT_MAX = 16'hFFFF;

  reg  [         31:0] irq_status_reg;
  reg  [         31:0] irq_enable_reg;
  reg  [         31:0] busy_cycles_reg;
  reg  [16*CAUSES-1:0] err_count_reg;
  reg                  irq_reg;

  wire [         31:0] events;
  wire [         31:0] status_kept;
  wire [         31:0] status_cleared;
  wire [         31:0] enable_written;
  wire [         31:0] irq_status_next;
  wire [         31:0] irq_enable_next;
  wire                 irq_next;

  assign events = ({{(32 - CAUSES) {1'b0}}, err_event[CAUSES-1:0]} |
                   ({31'd0, result_event} << RESULT_BIT)) & IRQ_MASK;

  // a new event beats a clear of the same bit
  assign status_kept = irq_status_reg | events;
  assign status_cleared = (irq_status_reg & ~wr_data) | events;
  assign enable_written = wr_data & IRQ_MASK;
  assign irq_status_next = irq_status_wr ? status_cleared : status_kept;
  assign irq_enable_next = irq_enable_wr ? enable_written : irq_enable_reg;

  // The irq level is reduced for each of the three cases and only then
  // selected, so the write strobes, which carry penable, come last. The
  // strobes never rise together, as they decode different addresses.
  assign irq_next = irq_status_wr ? |(status_cleared & irq_enable_reg) :
      (irq_enable_wr ? |(status_kept & enable_written) : |(status_kept & irq_enable_reg));

  always @(posedge clk) begin
    if (!rst_n) begin
      irq_status_reg <= 32'd0;
      irq_enable_reg <= 32'd0;
      irq_reg        <= 1'b0;
    end else begin
      irq_status_reg <= irq_status_next;
      irq_enable_reg <= irq_enable_next;
      irq_reg        <= irq_next;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      busy_cycles_reg <= 32'd0;
    end else if (busy_cycles_wr) begin
      busy_cycles_reg <= wr_data;
    end else if (dp_busy) begin
      busy_cycles_reg <= busy_cycles_reg + 32'd1;
    end
  end

  // saturating counters, a write of any value clears
  genvar cause;
  generate
    for (cause = 0; cause < CAUSES; cause = cause + 1) begin : g_count
      wire [15:0] count = err_count_reg[16*cause+:16];
      always @(posedge clk) begin
        if (!rst_n || err_count_clear[cause]) begin
          err_count_reg[16*cause+:16] <= 16'd0;
        end else if (err_event[cause] && count != COUNT_MAX) begin
          err_count_reg[16*cause+:16] <= count + 16'd1;
        end
      end
    end
  endgenerate

  assign irq_status  = irq_status_reg;
  assign irq_enable  = irq_enable_reg;
  assign busy_cycles = busy_cycles_reg;
  assign err_count   = err_count_reg;
  assign irq         = irq_reg;

endmodule
