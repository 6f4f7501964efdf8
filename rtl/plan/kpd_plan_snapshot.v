// Snapshot image of pass 1 and its copy into a context's snapshot
//
// Pass 1 writes each cell's 64-word image here while it loads the cell. When
// a window takes a context, the image is read word by word and written to the
// context's snapshot a cycle later, with the window word filled in and the
// unused words cleared.
`include "kpd_defs.vh"

module kpd_plan_snapshot (
    input  wire                        clk,
    input  wire                        rst_n,
    input  wire                        img_en,
    input  wire                        img_we,
    input  wire [                 7:0] img_addr,
    input  wire [                31:0] img_wdata,
    input  wire [     `KPD_CELL_W-1:0] cell_index,
    input  wire [      `KPD_CTX_W-1:0] ctx,
    input  wire [      `KPD_SYM_W-1:0] first_sym,
    input  wire [      `KPD_SYM_W-1:0] last_sym,
    output wire                        copy_valid,
    output reg                         snap_wr_en,
    output reg  [`KPD_SNAP_ADDR_W-1:0] snap_wr_addr,
    output reg  [                31:0] snap_wr_data
);

  reg         copy_valid_reg;
  reg  [ 5:0] copy_word_reg;
  wire [31:0] img_rdata;

  // image, 64 words per cell
  kpd_ram_sp #(
      .DEPTH (256),
      .WIDTH (32),
      .ADDR_W(8)
  ) u_image (
      .clk  (clk),
      .en   (img_en),
      .we   (img_we),
      .addr (img_addr),
      .wdata(img_wdata),
      .rdata(img_rdata)
  );

  // snapshot words that are always zero
  wire copy_zero = (copy_word_reg == 6'd3) || (copy_word_reg == 6'd18) ||
      (copy_word_reg == 6'd19) || (copy_word_reg >= 6'd48);

  // copy, image data one cycle after the read
  always @(posedge clk) begin
    if (!rst_n) begin
      copy_valid_reg <= 1'b0;
      copy_word_reg <= 6'd0;
      snap_wr_en <= 1'b0;
      snap_wr_addr <= {`KPD_SNAP_ADDR_W{1'b0}};
      snap_wr_data <= 32'd0;
    end else begin
      snap_wr_en <= 1'b0;
      copy_valid_reg <= img_en & ~img_we;
      copy_word_reg <= img_addr[5:0];
      if (copy_valid_reg) begin
        snap_wr_en   <= 1'b1;
        snap_wr_addr <= {cell_index, ctx, copy_word_reg};
        if (copy_word_reg == `KPD_SW_WINDOW) snap_wr_data <= {24'd0, last_sym, first_sym};
        else if (copy_zero) snap_wr_data <= 32'd0;
        else snap_wr_data <= img_rdata;
      end
    end
  end

  assign copy_valid = copy_valid_reg;

endmodule
