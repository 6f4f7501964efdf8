// Random cells through the pass 2 harness for the concurrent properties
`include "kpd_defs.vh"

module tb_kpd_plan_props;

  localparam CYCLES = 40000;

  reg                    clk = 1'b0;
  reg                    rst_n = 1'b0;
  reg                    start = 1'b0;
  reg [ `KPD_SLOT_W-1:0] in_slot = '0;
  reg [  `KPD_BWP_W-1:0] in_bwp = '0;
  reg [   `KPD_MU_W-1:0] in_mu = '0;
  reg                    in_size_drop = 1'b0;
  reg                    in_primary = 1'b0;
  reg [             3:0] in_set_css = '0;
  reg [             7:0] in_set_cs = '0;
  reg [             7:0] in_set_occ = '0;
  reg [            23:0] in_cs_nce = '0;
  reg [             5:0] in_cs_dur = '0;
  reg [             2:0] in_cs_scr = '0;
  reg [             3:0] in_win_valid = '0;
  reg [            11:0] in_win_ctx = '0;
  reg [            15:0] in_win_first = '0;
  reg [            23:0] in_m_max = '0;
  reg [            31:0] in_c_max = '0;
  reg [             4:0] in_n_cap = '0;
  reg [            15:0] in_n_cells = '0;
  reg [            31:0] rd_data = '0;
  reg                    m_commit_ready = 1'b0;
  wire                   div_start;
  wire [            1:0] div_size;
  wire [           33:0] div_dividend;
  wire [           16:0] div_divisor;
  wire                   div_done;
  wire [           33:0] div_quotient;
  wire [           16:0] div_remainder;
  integer                cycle;
  integer                cells = 0;
  integer                commits = 0;
  integer                rolls = 0;
  integer                index;

  kpd_plan_props u_props (
      .clk           (clk),
      .rst_n         (rst_n),
      .start         (start),
      .in_slot       (in_slot),
      .in_bwp        (in_bwp),
      .in_mu         (in_mu),
      .in_size_drop  (in_size_drop),
      .in_primary    (in_primary),
      .in_set_css    (in_set_css),
      .in_set_cs     (in_set_cs),
      .in_set_occ    (in_set_occ),
      .in_cs_nce     (in_cs_nce),
      .in_cs_dur     (in_cs_dur),
      .in_cs_scr     (in_cs_scr),
      .in_win_valid  (in_win_valid),
      .in_win_ctx    (in_win_ctx),
      .in_win_first  (in_win_first),
      .in_m_max      (in_m_max),
      .in_c_max      (in_c_max),
      .in_n_cap      (in_n_cap),
      .in_n_cells    (in_n_cells),
      .rd_data       (rd_data),
      .div_start     (div_start),
      .div_size      (div_size),
      .div_dividend  (div_dividend),
      .div_divisor   (div_divisor),
      .div_done      (div_done),
      .div_quotient  (div_quotient),
      .div_remainder (div_remainder),
      .m_commit_ready(m_commit_ready)
  );

  kpd_plan_div u_div (
      .clk      (clk),
      .rst_n    (rst_n),
      .start    (div_start),
      .size     (div_size),
      .dividend (div_dividend),
      .divisor  (div_divisor),
      .done     (div_done),
      .quotient (div_quotient),
      .remainder(div_remainder)
  );

  always #5 clk = ~clk;

  // configuration: small limits so that sets are dropped often
  always @(posedge clk) begin
    start <= ($urandom % 32) == 0;
    in_slot <= $urandom;
    in_bwp <= $urandom;
    in_mu <= $urandom % 5;
    in_size_drop <= $urandom;
    in_primary <= $urandom;
    in_set_css <= $urandom;
    in_set_cs <= $urandom;
    in_set_occ <= $urandom;
    for (index = 0; index < 3; index = index + 1) in_cs_nce[index*8+:8] <= 8'(1 + $urandom % 48);
    in_cs_dur <= $urandom;
    in_cs_scr <= $urandom;
    in_win_valid <= $urandom;
    in_win_ctx <= $urandom;
    in_win_first <= {4'($urandom % 3), 4'($urandom % 3), 4'd1, 4'd0};
    for (index = 0; index < 4; index = index + 1) begin
      in_m_max[index*6+:6] <= 6'($urandom % 24);
      in_c_max[index*8+:8] <= 8'($urandom % 64);
      in_n_cells[index*4+:4] <= 4'($urandom % 5);
    end
    in_n_cap <= 5'(1 + $urandom % 8);
    m_commit_ready <= ($urandom % 3) == 0;
  end

  // configuration reads: sizes with nonzero payloads, candidate counts of 0 to 3
  always @(posedge clk) begin
    rd_data <= $urandom;
    rd_data[7:0] <= 8'(1 + $urandom % 60);
    for (index = 0; index < 5; index = index + 1) rd_data[index*4+:4] <= 4'($urandom % 4);
    rd_data[23:16] <= 8'($urandom) | 8'd1;
  end

  always @(posedge clk) begin
    if (rst_n && u_props.cell_start) cells = cells + 1;
    if (rst_n && u_props.m_commit_valid && m_commit_ready) commits = commits + 1;
    if (rst_n && u_props.rolled) rolls = rolls + 1;
  end

  initial begin
    for (cycle = 0; cycle < CYCLES; cycle = cycle + 1) begin
      @(negedge clk);
      rst_n <= (cycle >= 3) && (($urandom % 20000) != 0);
    end
    $display("tb_kpd_plan_props: %0d cycles, %0d cells, %0d commits, %0d rolls", CYCLES, cells,
             commits, rolls);
    $finish;
  end

endmodule
