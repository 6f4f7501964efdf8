// Synchronous FIFO in flops with valid/ready on both sides
module kpd_fifo #(
    parameter WIDTH   = 8,
    parameter DEPTH_W = 4
) (
    input  wire             clk,
    input  wire             rst_n,
    input  wire             s_valid,
    output wire             s_ready,
    input  wire [WIDTH-1:0] s_data,
    output wire             m_valid,
    input  wire             m_ready,
    output wire [WIDTH-1:0] m_data,
    output wire [  DEPTH_W:0] level
);

  localparam DEPTH = 1 << DEPTH_W;

  reg  [  WIDTH-1:0] mem       [0:DEPTH-1];
  reg  [DEPTH_W-1:0] rd_ptr_reg;
  reg  [DEPTH_W-1:0] wr_ptr_reg;
  reg  [  DEPTH_W:0] count_reg;
  wire               push;
  wire               pop;

  assign s_ready = (count_reg != DEPTH[DEPTH_W:0]);
  assign m_valid = (count_reg != {(DEPTH_W + 1) {1'b0}});
  assign m_data  = mem[rd_ptr_reg];
  assign level   = count_reg;
  assign push    = s_valid & s_ready;
  assign pop     = m_valid & m_ready;

  always @(posedge clk) begin
    if (push) mem[wr_ptr_reg] <= s_data;
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      rd_ptr_reg <= {DEPTH_W{1'b0}};
      wr_ptr_reg <= {DEPTH_W{1'b0}};
      count_reg  <= {(DEPTH_W + 1) {1'b0}};
    end else begin
      if (push) wr_ptr_reg <= wr_ptr_reg + 1'b1;
      if (pop) rd_ptr_reg <= rd_ptr_reg + 1'b1;
      if (push & ~pop) count_reg <= count_reg + 1'b1;
      else if (pop & ~push) count_reg <= count_reg - 1'b1;
    end
  end

endmodule
