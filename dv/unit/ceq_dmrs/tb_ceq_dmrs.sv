// Unit testbench of kpd_ceq_dmrs against vectors from dmrs_vectors.py
`timescale 1ns / 1ps
`include "kpd_ceq_defs.vh"

module tb_ceq_dmrs;

  localparam MAX_VECTORS = 4096;
  localparam LATENCY = `KPD_CEQ_DMRS_LATENCY;
  localparam WATCHDOG = 20000;

  reg clk = 1'b0;
  reg rst_n = 1'b0;

  always #1.111 clk = ~clk;

  reg                          req_valid = 1'b0;
  reg  [  `KPD_CEQ_SLOT_W-1:0] req_slot = 0;
  reg  [   `KPD_CEQ_SYM_W-1:0] req_symbol = 0;
  reg  [   `KPD_CEQ_NID_W-1:0] req_nid = 0;
  reg  [    `KPD_CEQ_RB_W-1:0] req_rb = 0;
  wire                         ref_valid;
  wire [`KPD_CEQ_REF_BITS-1:0] ref_bits;

  kpd_ceq_dmrs dut (
      .clk       (clk),
      .rst_n     (rst_n),
      .req_valid (req_valid),
      .req_slot  (req_slot),
      .req_symbol(req_symbol),
      .req_nid   (req_nid),
      .req_rb    (req_rb),
      .ref_valid (ref_valid),
      .ref_bits  (ref_bits)
  );

  // vectors
  reg [`KPD_CEQ_SLOT_W-1:0] vec_slot[0:MAX_VECTORS-1];
  reg [`KPD_CEQ_SYM_W-1:0] vec_symbol[0:MAX_VECTORS-1];
  reg [`KPD_CEQ_NID_W-1:0] vec_nid[0:MAX_VECTORS-1];
  reg [`KPD_CEQ_RB_W-1:0] vec_rb[0:MAX_VECTORS-1];
  reg [`KPD_CEQ_REF_BITS-1:0] vec_bits[0:MAX_VECTORS-1];
  integer vec_count;

  // requests in flight
  integer issue_cycle[0:MAX_VECTORS-1];
  integer issued = 0;
  integer checked = 0;
  integer passed = 0;
  integer failed = 0;
  integer cycle = 0;

  // fixed pseudo-random gaps, the same in every simulator
  reg [15:0] lfsr = 16'hACE1;

  string path;
  integer fd;
  integer got;
  reg [31:0] f_slot, f_symbol, f_nid, f_rb, f_bits;

  initial begin
    if (!$value$plusargs("vectors=%s", path)) path = "vectors.txt";
    fd = $fopen(path, "r");
    if (fd == 0) $fatal(1, "cannot open %s", path);
    vec_count = 0;
    got = $fscanf(fd, "%h %h %h %h %h", f_slot, f_symbol, f_nid, f_rb, f_bits);
    while (got == 5 && vec_count < MAX_VECTORS) begin
      vec_slot[vec_count] = f_slot[`KPD_CEQ_SLOT_W-1:0];
      vec_symbol[vec_count] = f_symbol[`KPD_CEQ_SYM_W-1:0];
      vec_nid[vec_count] = f_nid[`KPD_CEQ_NID_W-1:0];
      vec_rb[vec_count] = f_rb[`KPD_CEQ_RB_W-1:0];
      vec_bits[vec_count] = f_bits[`KPD_CEQ_REF_BITS-1:0];
      vec_count = vec_count + 1;
      got = $fscanf(fd, "%h %h %h %h %h", f_slot, f_symbol, f_nid, f_rb, f_bits);
    end
    $fclose(fd);
    if (vec_count == 0) $fatal(1, "no vectors in %s", path);
    $display("tb_ceq_dmrs: %0d vectors, latency %0d", vec_count, LATENCY);
  end

  // drive: back to back, with a gap about one cycle in eight in the second half
  always @(posedge clk) begin
    cycle <= cycle + 1;
    lfsr  <= {lfsr[14:0], lfsr[15] ^ lfsr[13] ^ lfsr[12] ^ lfsr[10]};
    if (cycle == 4) rst_n <= 1'b1;
    req_valid <= 1'b0;
    if (rst_n && issued < vec_count && !(issued > vec_count / 2 && lfsr[2:0] == 3'd0)) begin
      req_valid <= 1'b1;
      req_slot <= vec_slot[issued];
      req_symbol <= vec_symbol[issued];
      req_nid <= vec_nid[issued];
      req_rb <= vec_rb[issued];
      issue_cycle[issued] <= cycle + 1;
      issued <= issued + 1;
    end
  end

  // check every answer and its latency
  always @(posedge clk) begin
    if (rst_n && ref_valid) begin
      if (checked >= issued) begin
        $display("FAIL cycle %0d: ref_valid with no request in flight", cycle);
        failed <= failed + 1;
      end else if (ref_bits !== vec_bits[checked] || cycle != issue_cycle[checked] + LATENCY) begin
        $display("FAIL vector %0d slot %0d symbol %0d nid %0d rb %0d: bits %02h at cycle %0d, expected %02h at cycle %0d",
                 checked, vec_slot[checked], vec_symbol[checked], vec_nid[checked],
                 vec_rb[checked], ref_bits, cycle, vec_bits[checked],
                 issue_cycle[checked] + LATENCY);
        failed <= failed + 1;
      end else begin
        passed <= passed + 1;
      end
      checked <= checked + 1;
    end
    if (checked == vec_count && vec_count > 0) begin
      $display("ceq_dmrs: %0d passed, %0d failed", passed, failed);
      if (failed != 0) $fatal(1, "FAIL ceq_dmrs: %0d vectors wrong", failed);
      $display("PASS ceq_dmrs");
      $finish;
    end
    if (cycle > WATCHDOG) begin
      $display("ceq_dmrs: %0d passed, %0d failed", passed, failed + vec_count - checked);
      $fatal(1, "FAIL ceq_dmrs: watchdog with %0d of %0d answers", checked, vec_count);
    end
  end

endmodule
