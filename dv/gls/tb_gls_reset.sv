// Reset from an unknown state: every control output of kpd_top must be known after rst_n and after CTRL.DP_RESET
`include "kpd_defs.vh"

`ifndef GLS_RESET_HOLD
`define GLS_RESET_HOLD 16
`endif
`ifndef GLS_RESET_RUN
`define GLS_RESET_RUN 400
`endif

module tb_gls_reset;

  localparam int HoldCycles = `GLS_RESET_HOLD;
  localparam int RunCycles = `GLS_RESET_RUN;
  localparam int DpResetCycles = 16;
  localparam int ApbTimeout = 16;
  localparam int ReportLimit = 10;
  localparam logic [15:0] AddressId = 16'h0000;
  localparam logic [15:0] AddressCtrl = 16'h0008;
  localparam logic [15:0] AddressStatus = 16'h000C;
  localparam logic [31:0] IdValue = 32'h4B50_4443;
  localparam logic [31:0] CtrlEnable = 32'h1;
  localparam logic [31:0] CtrlDpReset = 32'h2;

  logic                               clk = 1'b0;
  logic                               rst_n = 1'b0;
  logic                               s_apb_psel = 1'b0;
  logic                               s_apb_penable = 1'b0;
  logic                               s_apb_pwrite = 1'b0;
  logic [                       15:0] s_apb_paddr = '0;
  logic [                       31:0] s_apb_pwdata = '0;
  logic [                        3:0] s_apb_pstrb = 4'hF;
  logic [                        2:0] s_apb_pprot = '0;
  wire                                s_apb_pready;
  wire  [                       31:0] s_apb_prdata;
  wire                                s_apb_pslverr;
  logic                               s_axis_llr_tvalid = 1'b0;
  wire                                s_axis_llr_tready;
  logic [       `KPD_LLR_TDATA_W-1:0] s_axis_llr_tdata = '0;
  logic [       `KPD_LLR_TUSER_W-1:0] s_axis_llr_tuser = '0;
  logic                               s_axis_llr_tlast = 1'b0;
  logic [             `KPD_CELLS-1:0] slot_tick = '0;
  logic [`KPD_CELLS*`KPD_FRAME_W-1:0] slot_frame = '0;
  logic [ `KPD_CELLS*`KPD_SLOT_W-1:0] slot_num = '0;
  logic [  `KPD_CELLS*`KPD_BWP_W-1:0] slot_bwp = '0;
  wire                                m_axis_dci_tvalid;
  logic                               m_axis_dci_tready = 1'b1;
  wire  [       `KPD_DCI_TDATA_W-1:0] m_axis_dci_tdata;
  wire                                m_axis_dci_tlast;
  wire                                irq;

  kpd_top u_dut (
      .clk              (clk),
      .rst_n            (rst_n),
      .s_apb_psel       (s_apb_psel),
      .s_apb_penable    (s_apb_penable),
      .s_apb_pwrite     (s_apb_pwrite),
      .s_apb_paddr      (s_apb_paddr),
      .s_apb_pwdata     (s_apb_pwdata),
      .s_apb_pstrb      (s_apb_pstrb),
      .s_apb_pprot      (s_apb_pprot),
      .s_apb_pready     (s_apb_pready),
      .s_apb_prdata     (s_apb_prdata),
      .s_apb_pslverr    (s_apb_pslverr),
      .s_axis_llr_tvalid(s_axis_llr_tvalid),
      .s_axis_llr_tready(s_axis_llr_tready),
      .s_axis_llr_tdata (s_axis_llr_tdata),
      .s_axis_llr_tuser (s_axis_llr_tuser),
      .s_axis_llr_tlast (s_axis_llr_tlast),
      .slot_tick        (slot_tick),
      .slot_frame       (slot_frame),
      .slot_num         (slot_num),
      .slot_bwp         (slot_bwp),
      .m_axis_dci_tvalid(m_axis_dci_tvalid),
      .m_axis_dci_tready(m_axis_dci_tready),
      .m_axis_dci_tdata (m_axis_dci_tdata),
      .m_axis_dci_tlast (m_axis_dci_tlast),
      .irq              (irq)
  );

  always #5 clk = ~clk;

  // control outputs, checked 1 ns before every rising edge once watching starts
  wire [5:0] controls = {
    s_apb_pready, s_apb_pslverr, s_axis_llr_tready, m_axis_dci_tvalid, m_axis_dci_tlast, irq
  };
  string control_names[6] = '{
      "irq",
      "m_axis_dci_tlast",
      "m_axis_dci_tvalid",
      "s_axis_llr_tready",
      "s_apb_pslverr",
      "s_apb_pready"
  };

  bit watching = 1'b0;
  int cycle = 0;
  int watched = 0;
  int unknown_cycles = 0;
  int failures = 0;
  string phase = "reset";

  always @(posedge clk) cycle <= cycle + 1;

  always @(negedge clk) begin
    #4;
    if (watching) begin
      watched++;
      if ($isunknown(controls)) begin
        unknown_cycles++;
        for (int i = 0; i < 6; i++) begin
          if ($isunknown(controls[i]) && unknown_cycles <= ReportLimit)
            $display(
                "gls_reset: cycle %0d (%s): %s is %b", cycle, phase, control_names[i], controls[i]
            );
        end
      end
    end
  end

  task automatic fail(input string text);
    failures++;
    $display("gls_reset: cycle %0d (%s): %s", cycle, phase, text);
  endtask

  task automatic idle(input int cycles);
    repeat (cycles) @(negedge clk);
  endtask

  // One APB transfer from the falling edge; returns the read data.
  task automatic apb(input bit write, input logic [15:0] address, input logic [31:0] data,
                     output logic [31:0] read_data);
    int waited;
    @(negedge clk);
    s_apb_psel = 1'b1;
    s_apb_penable = 1'b0;
    s_apb_pwrite = write;
    s_apb_paddr = address;
    s_apb_pwdata = data;
    @(negedge clk);
    s_apb_penable = 1'b1;
    waited = 0;
    #4;
    while (s_apb_pready !== 1'b1 && waited < ApbTimeout) begin
      @(negedge clk);
      #4;
      waited++;
    end
    if (s_apb_pready !== 1'b1) fail($sformatf("no PREADY on the access of 0x%04h", address));
    if (s_apb_pslverr !== 1'b0)
      fail($sformatf("PSLVERR %b on the access of 0x%04h", s_apb_pslverr, address));
    read_data = s_apb_prdata;
    @(negedge clk);
    s_apb_psel = 1'b0;
    s_apb_penable = 1'b0;
    s_apb_pwrite = 1'b0;
  endtask

  task automatic check_status();
    logic [31:0] value;
    apb(1'b0, AddressStatus, '0, value);
    if ($isunknown(value)) fail($sformatf("STATUS reads %h", value));
  endtask

  initial begin
    logic [31:0] value;

    // reset from X
    rst_n = 1'b0;
    repeat (HoldCycles) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;
    watching = 1'b1;
    phase = "after rst_n";

    idle(4);
    apb(1'b0, AddressId, '0, value);
    if (value !== IdValue) fail($sformatf("ID reads %h", value));
    apb(1'b1, AddressCtrl, CtrlEnable, value);
    check_status();
    idle(RunCycles - 20);

    // datapath reset, cleared after a while, and a second watch
    phase = "during DP_RESET";
    apb(1'b1, AddressCtrl, CtrlEnable | CtrlDpReset, value);
    idle(DpResetCycles);
    apb(1'b1, AddressCtrl, CtrlEnable, value);
    phase = "after DP_RESET";
    check_status();
    idle(RunCycles);

    if (watched < 2 * RunCycles) fail($sformatf("only %0d cycles were watched", watched));
    if (unknown_cycles > 0)
      fail($sformatf("control outputs unknown in %0d of %0d cycles", unknown_cycles, watched));
    if (failures == 0) begin
      $display(
          "PASS gls_reset: reset held %0d cycles, %0d cycles watched after rst_n and CTRL.DP_RESET",
          HoldCycles, watched);
    end else begin
      $display("FAIL gls_reset: %0d failures", failures);
      $error("gls_reset failed");
    end
    $finish;
  end

endmodule
