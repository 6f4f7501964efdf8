// RAM wrapper test: behavioural array against the macro mapping
module tb_ram;

  reg clk = 1'b0;
  always #1 clk = ~clk;

  integer failures = 0;
  integer tests = 0;

  task automatic report(input string name, input integer errors);
    tests = tests + 1;
    if (errors == 0) $display("PASS %s", name);
    else begin
      $display("FAIL %s: %0d mismatches", name, errors);
      failures = failures + 1;
    end
  endtask

  `define RAM_CASE(NAME, DEPTH_V, WIDTH_V, ADDR_V) \
    reg              NAME``_en; \
    reg              NAME``_we; \
    reg [ADDR_V-1:0] NAME``_addr; \
    reg [ WIDTH_V-1:0] NAME``_wdata; \
    wire [WIDTH_V-1:0] NAME``_rdata; \
    reg [ WIDTH_V-1:0] NAME``_ref[0:DEPTH_V-1]; \
    kpd_ram_sp #(.DEPTH(DEPTH_V), .WIDTH(WIDTH_V), .ADDR_W(ADDR_V)) u_``NAME ( \
        .clk  (clk), \
        .en   (NAME``_en), \
        .we   (NAME``_we), \
        .addr (NAME``_addr), \
        .wdata(NAME``_wdata), \
        .rdata(NAME``_rdata) \
    ); \
    task automatic run_``NAME(output integer errors); \
      reg [WIDTH_V-1:0] expected; \
      errors = 0; \
      for (int i = 0; i < DEPTH_V; i++) begin \
        @(negedge clk); \
        NAME``_en = 1'b1; NAME``_we = 1'b1; NAME``_addr = i; \
        NAME``_wdata = {4{$urandom}}; NAME``_ref[i] = NAME``_wdata; \
      end \
      for (int i = 0; i < 4 * DEPTH_V; i++) begin \
        @(negedge clk); \
        NAME``_en = 1'b1; NAME``_we = ($urandom % 4 == 0); NAME``_addr = $urandom % DEPTH_V; \
        NAME``_wdata = {4{$urandom}}; \
        expected = NAME``_ref[NAME``_addr]; \
        if (NAME``_we) NAME``_ref[NAME``_addr] = NAME``_wdata; \
        @(negedge clk); \
        NAME``_en = 1'b0; NAME``_we = 1'b0; \
        if (NAME``_rdata !== expected) errors++; \
      end \
    endtask

  `RAM_CASE(cfg, 1024, 32, 10)
  `RAM_CASE(llr, 1024, 108, 10)
  `RAM_CASE(desc, 2048, 64, 11)
  `RAM_CASE(snap, 2048, 32, 11)

  initial begin
    integer errors;
    run_cfg(errors);
    report("ram_1024x32", errors);
    run_llr(errors);
    report("ram_1024x108", errors);
    run_desc(errors);
    report("ram_2048x64", errors);
    run_snap(errors);
    report("ram_2048x32", errors);
    $display("%0d passed, %0d failed", tests - failures, failures);
    if (failures != 0) $fatal(1, "RAM wrapper test failed");
    $finish;
  end

endmodule
