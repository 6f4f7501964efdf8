// Reset from an unknown state: every control output of kpd_ceq_top must be known during and after rst_n
`include "kpd_ceq_defs.vh"

`ifndef GLS_RESET_HOLD
`define GLS_RESET_HOLD 16
`endif
`ifndef GLS_RESET_RUN
`define GLS_RESET_RUN 400
`endif

module tb_ceq_gls_reset;

  localparam int HoldCycles = `GLS_RESET_HOLD;
  localparam int RunCycles = `GLS_RESET_RUN;
  localparam int SettleCycles = 2;
  localparam int ReportLimit = 10;

  // global registers
  localparam logic [11:0] AddressId = 12'h000;
  localparam logic [11:0] AddressVersion = 12'h004;
  localparam logic [11:0] AddressCtrl = 12'h008;
  localparam logic [11:0] AddressStatus = 12'h00C;
  localparam logic [11:0] AddressIrqStatus = 12'h010;
  localparam logic [11:0] AddressIrqEnable = 12'h014;
  localparam logic [11:0] AddressCommit = 12'h018;
  localparam logic [11:0] AddressNoiseFloor = 12'h01C;
  localparam logic [11:0] AddressUnmapped = 12'h020;

  // registers of cell c at CellBase + CellStride * c
  localparam logic [11:0] CellBase = 12'h100;
  localparam logic [11:0] CellStride = 12'h040;
  localparam logic [11:0] OffsetCellCfg = 12'h00;
  localparam logic [11:0] OffsetLlrScale = 12'h04;
  localparam logic [11:0] OffsetNoiseInit = 12'h08;
  localparam logic [11:0] OffsetDroppedRuns = 12'h14;
  localparam logic [11:0] OffsetFraming = 12'h18;
  localparam logic [11:0] OffsetOverlap = 12'h1C;
  localparam logic [11:0] OffsetSaturated = 12'h20;
  localparam logic [11:0] DescriptorFirst = 12'h400;
  localparam logic [11:0] DescriptorLast = 12'h6FC;

  // reset values of the register map
  localparam logic [31:0] IdValue = 32'h4B43_4551;
  localparam logic [31:0] VersionValue = 32'h0100_0000;
  localparam logic [31:0] NoiseFloorReset = 32'h0000_0001;
  localparam logic [31:0] LlrScaleReset = 32'h0000_0800;
  localparam logic [31:0] NoiseInitReset = 32'h0001_0000;
  localparam logic [31:0] CtrlEnable = 32'h1;
  localparam logic [31:0] IrqAll = 32'h1F;

  logic                            clk = 1'b0;
  logic                            rst_n = 1'b0;
  logic                            s_apb_psel = 1'b0;
  logic                            s_apb_penable = 1'b0;
  logic                            s_apb_pwrite = 1'b0;
  logic [     `KPD_CEQ_ADDR_W-1:0] s_apb_paddr = '0;
  logic [                    31:0] s_apb_pwdata = '0;
  wire                             s_apb_pready;
  wire  [                    31:0] s_apb_prdata;
  wire                             s_apb_pslverr;
  logic                            s_axis_re_tvalid = 1'b0;
  wire                             s_axis_re_tready;
  logic [ `KPD_CEQ_RE_TDATA_W-1:0] s_axis_re_tdata = '0;
  logic [ `KPD_CEQ_RE_TUSER_W-1:0] s_axis_re_tuser = '0;
  logic                            s_axis_re_tlast = 1'b0;
  wire                             m_axis_llr_tvalid;
  logic                            m_axis_llr_tready = 1'b1;
  wire  [`KPD_CEQ_LLR_TDATA_W-1:0] m_axis_llr_tdata;
  wire  [`KPD_CEQ_LLR_TUSER_W-1:0] m_axis_llr_tuser;
  wire                             m_axis_llr_tlast;
  wire                             irq;

  kpd_ceq_top u_dut (
      .clk              (clk),
      .rst_n            (rst_n),
      .s_apb_psel       (s_apb_psel),
      .s_apb_penable    (s_apb_penable),
      .s_apb_pwrite     (s_apb_pwrite),
      .s_apb_paddr      (s_apb_paddr),
      .s_apb_pwdata     (s_apb_pwdata),
      .s_apb_pstrb      (4'hF),
      .s_apb_pprot      (3'd0),
      .s_apb_pready     (s_apb_pready),
      .s_apb_prdata     (s_apb_prdata),
      .s_apb_pslverr    (s_apb_pslverr),
      .s_axis_re_tvalid (s_axis_re_tvalid),
      .s_axis_re_tready (s_axis_re_tready),
      .s_axis_re_tdata  (s_axis_re_tdata),
      .s_axis_re_tuser  (s_axis_re_tuser),
      .s_axis_re_tlast  (s_axis_re_tlast),
      .m_axis_llr_tvalid(m_axis_llr_tvalid),
      .m_axis_llr_tready(m_axis_llr_tready),
      .m_axis_llr_tdata (m_axis_llr_tdata),
      .m_axis_llr_tuser (m_axis_llr_tuser),
      .m_axis_llr_tlast (m_axis_llr_tlast),
      .irq              (irq)
  );

  always #5 clk = ~clk;

  // control outputs, checked 1 ns before every rising edge once watching starts
  localparam int Outputs = 7;
  localparam int PrdataIndex = 6;

  wire [Outputs-2:0] flags = {
    s_apb_pready, s_apb_pslverr, s_axis_re_tready, m_axis_llr_tvalid, m_axis_llr_tlast, irq
  };
  string output_names[Outputs] = '{
      "irq",
      "m_axis_llr_tlast",
      "m_axis_llr_tvalid",
      "s_axis_re_tready",
      "s_apb_pslverr",
      "s_apb_pready",
      "s_apb_prdata"
  };

  bit watching = 1'b0;
  bit in_reset = 1'b1;
  int cycle = 0;
  int watched = 0;
  int reset_watched = 0;
  int unknown_cycles = 0;
  int unknown_count[Outputs];
  int first_unknown[Outputs];
  string first_phase[Outputs];
  int active_in_reset = 0;
  int failures = 0;
  int reads = 0;
  string phase = "reset";

  always @(posedge clk) cycle <= cycle + 1;

  function automatic bit output_unknown(input int index);
    if (index == PrdataIndex) return $isunknown(s_apb_prdata);
    return $isunknown(flags[index]);
  endfunction

  // The interface keeps tready, tvalid, pready and irq low while rst_n is low.
  always @(negedge clk) begin
    #4;
    if (watching) begin
      watched++;
      if (in_reset) reset_watched++;
      if ($isunknown({flags, s_apb_prdata})) begin
        unknown_cycles++;
        for (int i = 0; i < Outputs; i++) begin
          if (output_unknown(i)) begin
            if (unknown_count[i] == 0) begin
              first_unknown[i] = cycle;
              first_phase[i]   = phase;
            end
            unknown_count[i]++;
          end
        end
        if (unknown_cycles <= ReportLimit)
          $display(
              "gls_ceq_reset: cycle %0d (%s): pready %b pslverr %b prdata %h",
              cycle,
              phase,
              s_apb_pready,
              s_apb_pslverr,
              s_apb_prdata,
              " tready %b tvalid %b tlast %b irq %b",
              s_axis_re_tready,
              m_axis_llr_tvalid,
              m_axis_llr_tlast,
              irq
          );
      end
      if (in_reset && (s_axis_re_tready !== 1'b0 || m_axis_llr_tvalid !== 1'b0 ||
                       s_apb_pready !== 1'b0 || irq !== 1'b0)) begin
        active_in_reset++;
        if (active_in_reset <= ReportLimit)
          $display(
              "gls_ceq_reset: cycle %0d (%s): tready %b tvalid %b pready %b irq %b with rst_n low",
              cycle,
              phase,
              s_axis_re_tready,
              m_axis_llr_tvalid,
              s_apb_pready,
              irq
          );
      end
    end
  end

  task automatic fail(input string text);
    failures++;
    $display("gls_ceq_reset: cycle %0d (%s): %s", cycle, phase, text);
  endtask

  task automatic idle(input int cycles);
    repeat (cycles) @(negedge clk);
  endtask

  // One APB transfer from the falling edge, with no wait state allowed.
  task automatic apb(input bit write, input logic [11:0] address, input logic [31:0] data,
                     input bit error, output logic [31:0] read_data);
    @(negedge clk);
    s_apb_psel = 1'b1;
    s_apb_penable = 1'b0;
    s_apb_pwrite = write;
    s_apb_paddr = address;
    s_apb_pwdata = data;
    @(negedge clk);
    s_apb_penable = 1'b1;
    #4;
    if (s_apb_pready !== 1'b1)
      fail($sformatf("PREADY %b in the access phase of 0x%03h", s_apb_pready, address));
    if (s_apb_pslverr !== error)
      fail($sformatf(
           "PSLVERR %b on the access of 0x%03h, expected %b", s_apb_pslverr, address, error));
    read_data = s_apb_prdata;
    @(negedge clk);
    s_apb_psel = 1'b0;
    s_apb_penable = 1'b0;
    s_apb_pwrite = 1'b0;
  endtask

  task automatic expect_read(input logic [11:0] address, input logic [31:0] expected,
                             input string name);
    logic [31:0] value;
    apb(1'b0, address, '0, address == AddressUnmapped, value);
    reads++;
    if (value !== expected)
      fail($sformatf("%s (0x%03h) reads %h, expected %h", name, address, value, expected));
  endtask

  task automatic apb_write(input logic [11:0] address, input logic [31:0] data);
    logic [31:0] value;
    apb(1'b1, address, data, 1'b0, value);
  endtask

  task automatic check_reset_values();
    logic [11:0] base;
    expect_read(AddressVersion, VersionValue, "VERSION");
    expect_read(AddressStatus, '0, "STATUS");
    expect_read(AddressId, IdValue, "ID");
    expect_read(AddressCtrl, '0, "CTRL");
    expect_read(AddressIrqStatus, '0, "IRQ_STATUS");
    expect_read(AddressIrqEnable, '0, "IRQ_ENABLE");
    expect_read(AddressCommit, '0, "COMMIT");
    expect_read(AddressNoiseFloor, NoiseFloorReset, "NOISE_FLOOR");
    expect_read(AddressUnmapped, '0, "an unmapped address");
    for (int index = 0; index < `KPD_CEQ_CELLS; index++) begin
      base = CellBase + CellStride * index;
      expect_read(base + OffsetCellCfg, '0, $sformatf("cell %0d CELL_CFG", index));
      expect_read(base + OffsetLlrScale, LlrScaleReset, $sformatf("cell %0d LLR_SCALE", index));
      expect_read(base + OffsetNoiseInit, NoiseInitReset, $sformatf("cell %0d NOISE_INIT", index));
      expect_read(base + OffsetDroppedRuns, '0, $sformatf("cell %0d DROPPED_RUNS", index));
      expect_read(base + OffsetFraming, '0, $sformatf("cell %0d FRAMING", index));
      expect_read(base + OffsetOverlap, '0, $sformatf("cell %0d OVERLAP", index));
      expect_read(base + OffsetSaturated, '0, $sformatf("cell %0d SATURATED_LLRS", index));
    end
    expect_read(DescriptorFirst, '0, "the first descriptor word");
    expect_read(DescriptorLast, '0, "the last descriptor word");
  endtask

  initial begin
    int expected_watch;

    // reset from X with idle inputs, watched from the third edge on
    rst_n = 1'b0;
    repeat (SettleCycles) @(posedge clk);
    @(negedge clk);
    watching = 1'b1;
    repeat (HoldCycles - SettleCycles) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;
    in_reset = 1'b0;
    phase = "after rst_n";

    // reset values, read at once
    check_reset_values();
    idle(RunCycles);

    // enabled with every interrupt, and no traffic
    phase = "enabled";
    apb_write(AddressIrqEnable, IrqAll);
    apb_write(AddressCtrl, CtrlEnable);
    expect_read(AddressCtrl, CtrlEnable, "CTRL");
    expect_read(AddressStatus, '0, "STATUS");
    idle(RunCycles);
    if (irq !== 1'b0) fail($sformatf("irq %b with no event", irq));

    // a second reset while enabled
    phase = "second reset";
    @(negedge clk);
    rst_n = 1'b0;
    @(posedge clk);
    in_reset = 1'b1;
    idle(HoldCycles);
    rst_n = 1'b1;
    in_reset = 1'b0;
    phase = "after the second rst_n";
    check_reset_values();
    idle(RunCycles);

    expected_watch = 3 * RunCycles + 2 * HoldCycles - SettleCycles;
    if (watched < expected_watch)
      fail($sformatf("only %0d cycles were watched, expected %0d", watched, expected_watch));
    for (int i = 0; i < Outputs; i++) begin
      if (unknown_count[i] > 0)
        fail($sformatf(
             "%s unknown in %0d of %0d cycles, first in cycle %0d (%s)",
             output_names[i],
             unknown_count[i],
             watched,
             first_unknown[i],
             first_phase[i]
             ));
    end
    if (active_in_reset > 0)
      fail($sformatf("handshake outputs or irq not low in %0d cycles of reset", active_in_reset));
    if (failures == 0) begin
      $display(
          "PASS gls_ceq_reset: reset held %0d cycles, %0d cycles watched (%0d in reset), %0d reads",
          HoldCycles, watched, reset_watched, reads);
    end else begin
      $display("FAIL gls_ceq_reset: %0d failures", failures);
      $error("gls_ceq_reset failed");
    end
    $finish;
  end

endmodule
