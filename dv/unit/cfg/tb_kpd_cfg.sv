// Unit testbench of kpd_cfg with its own register, RAM and tick model
`include "kpd_defs.vh"

module tb_kpd_cfg;

  // ---------------------------------------------------------------------
  // DUT
  // ---------------------------------------------------------------------
  logic        clk = 1'b0;
  logic        rst_n;
  logic        psel;
  logic        penable;
  logic        pwrite;
  logic [15:0] paddr;
  logic [31:0] pwdata;
  logic [ 3:0] pstrb;
  logic [ 2:0] pprot;
  wire         pready;
  wire  [31:0] prdata;
  wire         pslverr;
  logic [ 3:0] slot_tick;
  logic [39:0] slot_frame;
  logic [27:0] slot_num;
  logic [ 7:0] slot_bwp;
  wire         plan_req_valid;
  logic        plan_req_ready;
  wire  [ 3:0] plan_req_cells;
  wire  [39:0] plan_req_frame;
  wire  [27:0] plan_req_slot;
  wire  [ 7:0] plan_req_bwp;
  wire  [ 3:0] tick_pending;
  logic [ 3:0] plan_busy;
  logic        act_rd_en;
  logic [ 9:0] act_rd_addr;
  wire  [31:0] act_rd_data;
  wire  [ 3:0] act_copy_cells;
  wire         cfg_dp_reset;
  wire  [ 3:0] cfg_cell_primary;
  wire  [ 7:0] cfg_cell_band;
  wire  [23:0] cfg_m_max;
  wire  [31:0] cfg_c_max;
  wire  [ 4:0] cfg_n_cap;
  wire  [15:0] cfg_n_cells;
  logic [15:0] err_event;
  logic        result_event;
  logic [ 4:0] result_level;
  logic        dp_busy;
  wire         irq;

  always #5 clk = ~clk;

  kpd_cfg dut (
      .clk             (clk),
      .rst_n           (rst_n),
      .s_apb_psel      (psel),
      .s_apb_penable   (penable),
      .s_apb_pwrite    (pwrite),
      .s_apb_paddr     (paddr),
      .s_apb_pwdata    (pwdata),
      .s_apb_pstrb     (pstrb),
      .s_apb_pprot     (pprot),
      .s_apb_pready    (pready),
      .s_apb_prdata    (prdata),
      .s_apb_pslverr   (pslverr),
      .slot_tick       (slot_tick),
      .slot_frame      (slot_frame),
      .slot_num        (slot_num),
      .slot_bwp        (slot_bwp),
      .plan_req_valid  (plan_req_valid),
      .plan_req_ready  (plan_req_ready),
      .plan_req_cells  (plan_req_cells),
      .plan_req_frame  (plan_req_frame),
      .plan_req_slot   (plan_req_slot),
      .plan_req_bwp    (plan_req_bwp),
      .tick_pending    (tick_pending),
      .plan_busy       (plan_busy),
      .act_rd_en       (act_rd_en),
      .act_rd_addr     (act_rd_addr),
      .act_rd_data     (act_rd_data),
      .act_copy_cells  (act_copy_cells),
      .cfg_dp_reset    (cfg_dp_reset),
      .cfg_cell_primary(cfg_cell_primary),
      .cfg_cell_band   (cfg_cell_band),
      .cfg_m_max       (cfg_m_max),
      .cfg_c_max       (cfg_c_max),
      .cfg_n_cap       (cfg_n_cap),
      .cfg_n_cells     (cfg_n_cells),
      .err_event       (err_event),
      .result_event    (result_event),
      .result_level    (result_level),
      .dp_busy         (dp_busy),
      .irq             (irq)
  );

  // ---------------------------------------------------------------------
  // test bookkeeping
  // ---------------------------------------------------------------------
  int    errors = 0;
  int    passed = 0;
  int    failed = 0;
  string first_error;
  longint cycle = 0;

  always @(posedge clk) cycle <= cycle + 1;

  function automatic void fail(string msg);
    if (errors == 0) first_error = msg;
    errors++;
  endfunction

  function automatic void check(bit cond, string msg);
    if (!cond) fail(msg);
  endfunction

  task automatic finish_test(string name);
    if (errors == 0) begin
      $display("PASS %s", name);
      passed++;
    end else begin
      $display("FAIL %s: %s (%0d errors)", name, first_error, errors);
      failed++;
    end
    errors = 0;
  endtask

  // ---------------------------------------------------------------------
  // register model, written from the register map
  // ---------------------------------------------------------------------
  localparam int CAUSES = 12;
  localparam logic [31:0] IRQ_MASK = 32'h0001_0FFF;

  logic [ 1:0] m_ctrl;
  logic [ 5:0] m_cell_cfg      [4];
  logic [ 3:0] m_commit;
  logic [ 5:0] m_m_max         [4];
  logic [ 7:0] m_c_max         [4];
  logic [ 4:0] m_n_cap;
  logic [ 3:0] m_n_cells       [4];
  logic [31:0] m_irq_status;
  logic [31:0] m_irq_enable;
  logic [31:0] m_busy;
  logic [15:0] m_err_count     [CAUSES];

  // configuration RAM model, known marks whether a shadow word was written
  logic [31:0] sh_model        [1024];
  bit          sh_known        [1024];
  logic [31:0] act_model       [1024];
  bit          act_known       [1024];
  logic [31:0] copy_snap       [1024];
  bit          copy_snap_known [1024];

  // copy and tick model
  bit   [ 3:0] m_copy;  // copy started at a tick and not yet seen to end
  longint      copy_tick_cycle [4];
  bit   [ 3:0] m_queued;
  logic [ 9:0] m_frame         [4];
  logic [ 6:0] m_slot          [4];
  logic [ 1:0] m_bwp           [4];
  logic [ 3:0] m_groups        [$];
  bit          m_out_valid;
  logic [ 3:0] m_out_cells;
  logic [39:0] m_out_frame;
  logic [27:0] m_out_slot;
  logic [ 7:0] m_out_bwp;
  int          overrun_expected;

  // requests taken by the planner
  logic [ 3:0] taken_cells     [$];
  logic [39:0] taken_frame     [$];
  logic [27:0] taken_slot      [$];
  logic [ 7:0] taken_bwp       [$];

  function automatic void model_reset();
    m_ctrl = 2'b00;
    m_commit = 4'd0;
    m_n_cap = 5'd4;
    m_irq_status = 32'd0;
    m_irq_enable = 32'd0;
    m_busy = 32'd0;
    for (int i = 0; i < 4; i++) begin
      m_cell_cfg[i] = 6'd0;
      m_n_cells[i] = 4'd0;
    end
    m_m_max[0] = 6'd44;
    m_m_max[1] = 6'd36;
    m_m_max[2] = 6'd22;
    m_m_max[3] = 6'd20;
    m_c_max[0] = 8'd56;
    m_c_max[1] = 8'd56;
    m_c_max[2] = 8'd48;
    m_c_max[3] = 8'd32;
    for (int i = 0; i < CAUSES; i++) m_err_count[i] = 16'd0;
    for (int i = 0; i < 1024; i++) begin
      sh_known[i]  = 1'b0;
      act_known[i] = 1'b0;
    end
    m_copy = 4'd0;
    m_queued = 4'd0;
    m_groups.delete();
    m_out_valid = 1'b0;
  endfunction

  // address classes of the register map
  typedef enum {
    A_UNMAPPED,
    A_RO,
    A_RW,
    A_SHADOW,
    A_ACTIVE
  } addr_class_e;

  function automatic addr_class_e addr_class(logic [15:0] addr);
    logic [15:0] a = {addr[15:2], 2'b00};
    if (a >= 16'h1000 && a <= 16'h1FFC) return A_SHADOW;
    if (a >= 16'h2000 && a <= 16'h2FFC) return A_ACTIVE;
    case (a)
      16'h0000, 16'h0004, 16'h000C, 16'h0088: return A_RO;
      16'h0008, 16'h0020, 16'h0050, 16'h0080, 16'h0084, 16'h008C: return A_RW;
      default: ;
    endcase
    if (a >= 16'h0010 && a <= 16'h001C) return A_RW;
    if (a >= 16'h0030 && a <= 16'h003C) return A_RW;
    if (a >= 16'h0040 && a <= 16'h004C) return A_RW;
    if (a >= 16'h0060 && a <= 16'h006C) return A_RW;
    if (a >= 16'h00C0 && a <= 16'h00EC) return A_RW;
    return A_UNMAPPED;
  endfunction

  // expected read value and the bits that cannot be predicted
  function automatic void model_read(input logic [15:0] addr, output logic [31:0] value,
                                     output logic [31:0] unknown);
    logic [15:0] a = {addr[15:2], 2'b00};
    int word;
    value   = 32'd0;
    unknown = 32'd0;
    case (addr_class(addr))
      A_SHADOW: begin
        word  = (a - 16'h1000) >> 2;
        value = sh_model[word];
        if (!sh_known[word]) unknown = 32'hFFFF_FFFF;
        return;
      end
      A_ACTIVE: begin
        word  = (a - 16'h2000) >> 2;
        value = act_model[word];
        if (!act_known[word] || m_copy[word>>8]) unknown = 32'hFFFF_FFFF;
        return;
      end
      A_UNMAPPED: return;
      default: ;
    endcase
    if (a >= 16'h0010 && a <= 16'h001C) value = {26'd0, m_cell_cfg[(a-16'h10)>>2]};
    else if (a >= 16'h0030 && a <= 16'h003C) value = {26'd0, m_m_max[(a-16'h30)>>2]};
    else if (a >= 16'h0040 && a <= 16'h004C) value = {24'd0, m_c_max[(a-16'h40)>>2]};
    else if (a >= 16'h0060 && a <= 16'h006C) value = {28'd0, m_n_cells[(a-16'h60)>>2]};
    else if (a >= 16'h00C0 && a <= 16'h00EC) value = {16'd0, m_err_count[(a-16'hC0)>>2]};
    else
      case (a)
        16'h0000: value = 32'h4B50_4443;
        16'h0004: value = 32'h0100_0000;
        16'h0008: value = {30'd0, m_ctrl};
        16'h000C: begin
          value   = {23'd0, dp_busy, 4'd0, m_queued | (m_out_valid ? m_out_cells : 4'd0)};
          unknown = {24'd0, m_copy, 4'd0};
        end
        16'h0020: begin
          value   = {28'd0, m_commit};
          unknown = {28'd0, m_copy};
        end
        16'h0050: value = {27'd0, m_n_cap};
        16'h0080: value = m_irq_status;
        16'h0084: value = m_irq_enable;
        16'h0088: value = {27'd0, result_level};
        16'h008C: value = m_busy;
        default: ;
      endcase
  endfunction

  function automatic bit model_error(input logic [15:0] addr, input bit write, input logic [31:0] data,
                                     input logic [3:0] strb);
    logic [15:0] a = {addr[15:2], 2'b00};
    case (addr_class(addr))
      A_UNMAPPED: return 1'b1;
      A_RO: return write;
      A_ACTIVE: return write;
      A_SHADOW: return write && strb != 4'hF;
      default: return write && a >= 16'h0030 && a <= 16'h003C && data > 32'd63;
    endcase
  endfunction

  // ---------------------------------------------------------------------
  // stimulus drivers
  // ---------------------------------------------------------------------
  logic [31:0] last_rdata;
  bit          last_err;
  int          last_waits;

  task automatic apb(input bit write, input logic [15:0] addr, input logic [31:0] data,
                     input logic [3:0] strb = 4'hF);
    @(negedge clk);
    psel    = 1'b1;
    penable = 1'b0;
    pwrite  = write;
    paddr   = addr;
    pwdata  = data;
    pstrb   = strb;
    pprot   = 3'($urandom);
    @(negedge clk);
    penable    = 1'b1;
    last_waits = 0;
    #1;
    while (!pready) begin
      @(negedge clk);
      #1;
      last_waits++;
      if (last_waits > 4000) begin
        fail($sformatf("APB access to %h never completed", addr));
        break;
      end
    end
    last_rdata = prdata;
    last_err   = pslverr;
    @(posedge clk);
    #1;
    psel    = 1'b0;
    penable = 1'b0;
  endtask

  task automatic wr(input logic [15:0] addr, input logic [31:0] data);
    apb(1'b1, addr, data);
  endtask

  task automatic rd(input logic [15:0] addr, output logic [31:0] data);
    apb(1'b0, addr, 32'd0);
    data = last_rdata;
  endtask

  // register write that completes in the same cycle as the given pulses
  task automatic wr_with(input logic [15:0] addr, input logic [31:0] data, input logic [3:0] ticks,
                         input logic [15:0] errs);
    @(negedge clk);
    psel    = 1'b1;
    penable = 1'b0;
    pwrite  = 1'b1;
    paddr   = addr;
    pwdata  = data;
    pstrb   = 4'hF;
    @(negedge clk);
    penable   = 1'b1;
    slot_tick = ticks;
    err_event = errs;
    #1;
    check(pready, "zero-wait write expected for a same-cycle race");
    @(posedge clk);
    #1;
    psel      = 1'b0;
    penable   = 1'b0;
    slot_tick = 4'd0;
    err_event = 16'd0;
  endtask

  task automatic set_fields(input int cell_id, input logic [9:0] frame, input logic [6:0] slot,
                            input logic [1:0] bwp);
    slot_frame[10*cell_id+:10] = frame;
    slot_num[7*cell_id+:7]     = slot;
    slot_bwp[2*cell_id+:2]     = bwp;
  endtask

  task automatic tick(input logic [3:0] cells);
    @(negedge clk);
    for (int c = 0; c < 4; c++) if (cells[c]) set_fields(c, 10'($urandom), 7'($urandom), 2'($urandom));
    slot_tick = cells;
    @(negedge clk);
    slot_tick = 4'd0;
  endtask

  task automatic idle(input int cycles);
    repeat (cycles) @(negedge clk);
  endtask

  task automatic reset_dut();
    @(negedge clk);
    rst_n          = 1'b0;
    psel           = 1'b0;
    penable        = 1'b0;
    slot_tick      = 4'd0;
    err_event      = 16'd0;
    result_event   = 1'b0;
    dp_busy        = 1'b0;
    act_rd_en      = 1'b0;
    plan_req_ready = 1'b1;
    plan_busy      = 4'd0;
    idle(3);
    rst_n = 1'b1;
    taken_cells.delete();
    taken_frame.delete();
    taken_slot.delete();
    taken_bwp.delete();
    overrun_expected = 0;
  endtask

  // fill the shadow bank words of a cell with random data
  task automatic fill_shadow(input int cell_id);
    for (int w = 0; w < 256; w++) wr(16'h1000 + 16'(4 * (256 * cell_id + w)), $urandom);
  endtask

  // the copy of a cell is over: the active words now hold the tick's shadow
  function automatic void resolve_copy(input int cell_id);
    check(cycle - copy_tick_cycle[cell_id] >= 256,
          $sformatf("copy of cell %0d over after %0d cycles", cell_id, cycle - copy_tick_cycle[cell_id]));
    for (int w = 0; w < 256; w++) begin
      act_model[256*cell_id+w] = copy_snap[256*cell_id+w];
      act_known[256*cell_id+w] = copy_snap_known[256*cell_id+w];
    end
    m_copy[cell_id]   = 1'b0;
    m_commit[cell_id] = 1'b0;
  endfunction

  // wait until the cell's copy is seen to end, then settle the model
  task automatic wait_copy(input int cell_id, input int max_cycles);
    logic [31:0] status;
    longint start = copy_tick_cycle[cell_id];
    longint took;
    do begin
      rd(16'h000C, status);
    end while (status[4+cell_id] && cycle - start < max_cycles + 10);
    took = cycle - start;
    check(!status[4+cell_id], $sformatf("copy of cell %0d still running after %0d cycles", cell_id, took));
    check(took >= 256, $sformatf("copy of cell %0d ended after only %0d cycles", cell_id, took));
    check(took <= max_cycles, $sformatf("copy of cell %0d took %0d cycles", cell_id, took));
    if (m_copy[cell_id]) resolve_copy(cell_id);
  endtask

  // ---------------------------------------------------------------------
  // planner reads of the active bank
  // ---------------------------------------------------------------------
  int          plan_read_percent = 0;
  int          plan_reads = 0;
  bit          plan_rd_prev;
  logic [ 9:0] plan_addr_prev;
  bit          plan_rd_copy_prev;
  logic [31:0] plan_old_prev;
  bit          plan_old_known_prev;

  always @(negedge clk) begin
    if ($urandom_range(99) < plan_read_percent) begin
      act_rd_en   = 1'b1;
      act_rd_addr = 10'($urandom);
    end else begin
      act_rd_en = 1'b0;
    end
  end

  // ---------------------------------------------------------------------
  // cycle monitor: compares the DUT with the model, then steps the model
  // ---------------------------------------------------------------------
  bit     in_access;
  int     access_waits;
  bit     access_copy_seen;
  bit     access_plan_seen;

  always begin
    @(negedge clk);
    #3;
    monitor_step();
  end

  task automatic monitor_step();
    logic [31:0] exp_value, unknown, clear_mask, irq_events;
    logic [ 3:0] accepted, new_group, offered, copy_start;
    int          err_clear;
    bit          busy_written;
    bit          dp_reset_now;
    bit          exp_err, completes, taken, overrun;
    int          word;

    if (!rst_n) begin
      check(!pready, "pready high during reset");
      in_access = 1'b0;
      plan_rd_prev = 1'b0;
      model_reset();
      return;
    end

    // outputs that mirror registers
    check(cfg_dp_reset == m_ctrl[1], "cfg_dp_reset differs from CTRL");
    for (int i = 0; i < 4; i++) begin
      check(cfg_cell_primary[i] == m_cell_cfg[i][1], "cfg_cell_primary differs");
      check(cfg_cell_band[2*i+:2] == m_cell_cfg[i][5:4], "cfg_cell_band differs");
      check(cfg_m_max[6*i+:6] == m_m_max[i], "cfg_m_max differs");
      check(cfg_c_max[8*i+:8] == m_c_max[i], "cfg_c_max differs");
      check(cfg_n_cells[4*i+:4] == m_n_cells[i], "cfg_n_cells differs");
    end
    check(cfg_n_cap == m_n_cap, "cfg_n_cap differs");
    check(irq == |(m_irq_status & m_irq_enable), "irq differs from IRQ_STATUS & IRQ_ENABLE");
    check(tick_pending == (m_queued | (m_out_valid ? m_out_cells : 4'd0)),
          $sformatf("tick_pending %b, model %b", tick_pending,
                    m_queued | (m_out_valid ? m_out_cells : 4'd0)));

    for (int c = 0; c < 4; c++)
      check(!act_copy_cells[c] || m_copy[c],
            $sformatf("planner told to wait for cell %0d without a copy", c));

    // planner read data, one cycle after the read
    if (plan_rd_prev) begin
      if (plan_rd_copy_prev) begin
        check(act_rd_data === plan_old_prev || !plan_old_known_prev ||
              act_rd_data === copy_snap[plan_addr_prev] || !copy_snap_known[plan_addr_prev],
              "planner read during a copy returned neither old nor new word");
      end else if (act_known[plan_addr_prev]) begin
        check(act_rd_data === act_model[plan_addr_prev],
              $sformatf("planner read of %h gave %h, model %h", plan_addr_prev, act_rd_data,
                        act_model[plan_addr_prev]));
      end
    end
    plan_rd_prev        = act_rd_en;
    plan_addr_prev      = act_rd_addr;
    plan_rd_copy_prev   = m_copy[act_rd_addr>>8];
    plan_old_prev       = act_model[act_rd_addr];
    plan_old_known_prev = act_known[act_rd_addr];
    if (act_rd_en) plan_reads++;

    // APB access phase
    clear_mask   = 32'd0;
    completes    = 1'b0;
    err_clear    = -1;
    busy_written = 1'b0;
    check(!(pready && !(psel && penable)), "pready outside an access phase");
    if (psel && penable) begin
      if (!in_access) begin
        in_access        = 1'b1;
        access_waits     = 0;
        access_copy_seen = 1'b0;
        access_plan_seen = 1'b0;
      end
      if (m_copy != 4'd0) access_copy_seen = 1'b1;
      if (act_rd_en) access_plan_seen = 1'b1;
      if (pready) begin
        completes = 1'b1;
        in_access = 1'b0;
        exp_err   = model_error(paddr, pwrite, pwdata, pstrb);
        check(pslverr == exp_err,
              $sformatf("%s %h: pslverr %b, expected %b", pwrite ? "write" : "read", paddr, pslverr,
                        exp_err));
        if (!pwrite) begin
          model_read(paddr, exp_value, unknown);
          check((prdata & ~unknown) === (exp_value & ~unknown),
                $sformatf("read %h gave %h, model %h", paddr, prdata, exp_value));
        end
        case (addr_class(paddr))
          A_SHADOW: begin
            if (pwrite && !exp_err) begin
              check(access_waits == 0 || access_copy_seen, "shadow write waited without a copy");
            end else if (!pwrite) begin
              check(access_waits >= 1, "shadow read without a wait state");
              check(access_waits == 1 || access_copy_seen, "shadow read waited without a copy");
            end
            // a completed shadow access proves that every copy has ended
            if (!exp_err) for (int c = 0; c < 4; c++) if (m_copy[c]) resolve_copy(c);
          end
          A_ACTIVE: begin
            if (!pwrite) begin
              check(access_waits >= 1, "active read without a wait state");
              check(access_waits == 1 || access_plan_seen, "active read waited without a planner read");
            end
          end
          default: check(access_waits == 0, $sformatf("register access %h waited", paddr));
        endcase
      end else begin
        access_waits++;
      end
    end

    // ticks see the register values of this cycle, before its writes
    accepted = slot_tick & {4{m_ctrl == 2'b01}};
    for (int c = 0; c < 4; c++) accepted[c] = accepted[c] & m_cell_cfg[c][0];
    copy_start = accepted & m_commit & ~m_copy;
    dp_reset_now = m_ctrl[1];

    // register and RAM writes
    if (completes && pwrite && !model_error(paddr, pwrite, pwdata, pstrb)) begin
      logic [15:0] a = {paddr[15:2], 2'b00};
      if (addr_class(paddr) == A_SHADOW) begin
        word           = (a - 16'h1000) >> 2;
        sh_model[word] = pwdata;
        sh_known[word] = 1'b1;
      end else if (a >= 16'h0010 && a <= 16'h001C) m_cell_cfg[(a-16'h10)>>2] = pwdata[5:0] & 6'h33;
      else if (a >= 16'h0030 && a <= 16'h003C) m_m_max[(a-16'h30)>>2] = pwdata[5:0];
      else if (a >= 16'h0040 && a <= 16'h004C) m_c_max[(a-16'h40)>>2] = pwdata[7:0];
      else if (a >= 16'h0060 && a <= 16'h006C) m_n_cells[(a-16'h60)>>2] = pwdata[3:0];
      else if (a >= 16'h00C0 && a <= 16'h00EC) err_clear = (a - 16'hC0) >> 2;
      else
        case (a)
          16'h0008: m_ctrl = pwdata[1:0];
          16'h0020: m_commit = m_commit | pwdata[3:0];
          16'h0050: m_n_cap = pwdata[4:0];
          16'h0080: clear_mask = pwdata;
          16'h0084: m_irq_enable = pwdata & IRQ_MASK;
          16'h008C: begin
            m_busy       = pwdata;
            busy_written = 1'b1;
          end
          default: ;
        endcase
    end

    // ticks, seen with the register values of this cycle
    taken   = plan_req_valid && plan_req_ready;
    offered = m_out_valid ? m_out_cells : 4'd0;
    if (plan_req_valid && !m_out_valid) begin
      // a new request: the oldest group with its latest fields
      if (m_groups.size() == 0) begin
        fail("request offered with no group queued");
      end else begin
        check(plan_req_cells == m_groups[0],
              $sformatf("request cells %b, model %b", plan_req_cells, m_groups[0]));
        m_out_valid = 1'b1;
        m_out_cells = m_groups[0];
        void'(m_groups.pop_front());
        for (int c = 0; c < 4; c++) begin
          m_out_frame[10*c+:10] = m_out_cells[c] ? m_frame[c] : 10'd0;
          m_out_slot[7*c+:7]    = m_out_cells[c] ? m_slot[c] : 7'd0;
          m_out_bwp[2*c+:2]     = m_out_cells[c] ? m_bwp[c] : 2'd0;
          // a copy may still run, but then the planner is told to wait for it
          if (m_out_cells[c])
            check(act_copy_cells[c] || !m_copy[c] || cycle - copy_tick_cycle[c] > 256,
                  $sformatf("cell %0d offered before its copy ended, and the planner not told", c));
        end
        m_queued = m_queued & ~m_out_cells;
        offered  = m_out_cells;
      end
    end
    if (m_out_valid) begin
      check(plan_req_valid, "request withdrawn before it was taken");
      for (int c = 0; c < 4; c++) begin
        if (m_out_cells[c]) begin
          check(plan_req_frame[10*c+:10] == m_out_frame[10*c+:10], $sformatf("cell %0d frame", c));
          check(plan_req_slot[7*c+:7] == m_out_slot[7*c+:7], $sformatf("cell %0d slot", c));
          check(plan_req_bwp[2*c+:2] == m_out_bwp[2*c+:2], $sformatf("cell %0d BWP", c));
        end
      end
      check(plan_req_cells == m_out_cells, "request cells changed while offered");
    end

    overrun   = |(accepted & (m_queued | (offered & ~{4{taken}})));
    new_group = accepted & ~m_queued;
    for (int c = 0; c < 4; c++) begin
      if (accepted[c]) begin
        m_frame[c] = slot_frame[10*c+:10];
        m_slot[c]  = slot_num[7*c+:7];
        m_bwp[c]   = slot_bwp[2*c+:2];
        // the copy holds every shadow write up to and including this cycle
        if (copy_start[c]) begin
          m_copy[c] = 1'b1;
          copy_tick_cycle[c] = cycle;
          for (int w = 0; w < 256; w++) begin
            copy_snap[256*c+w]       = sh_model[256*c+w];
            copy_snap_known[256*c+w] = sh_known[256*c+w];
          end
        end
      end
    end
    m_queued = m_queued | new_group;
    if (new_group != 4'd0) m_groups.push_back(new_group);
    if (overrun) overrun_expected++;

    if (taken) begin
      taken_cells.push_back(plan_req_cells);
      taken_frame.push_back(plan_req_frame);
      taken_slot.push_back(plan_req_slot);
      taken_bwp.push_back(plan_req_bwp);
      m_out_valid = 1'b0;
    end

    // the datapath reset drops every tick not yet taken
    if (dp_reset_now) begin
      m_queued = 4'd0;
      m_groups.delete();
      m_out_valid = 1'b0;
    end

    // status events
    irq_events = ({16'd0, err_event} & 32'h0000_0FFF) | {15'd0, result_event, 16'd0};
    if (overrun) irq_events[0] = 1'b1;
    m_irq_status = (m_irq_status & ~clear_mask) | irq_events;
    for (int i = 0; i < CAUSES; i++) begin
      if (i == err_clear) m_err_count[i] = 16'd0;
      else if (irq_events[i] && m_err_count[i] != 16'hFFFF) m_err_count[i]++;
    end
    if (dp_busy && !busy_written) m_busy++;
  endtask

  // ---------------------------------------------------------------------
  // tests
  // ---------------------------------------------------------------------
  logic [31:0] value;

  task automatic t_reset_values();
    reset_dut();
    for (int a = 0; a < 16'h100; a += 4) if (addr_class(16'(a)) != A_UNMAPPED) rd(16'(a), value);
    rd(16'h0000, value);
    check(value == 32'h4B50_4443, "ID");
    rd(16'h0004, value);
    check(value == 32'h0100_0000, "VERSION");
    rd(16'h0030, value);
    check(value == 44, "M_MAX[0] reset");
    rd(16'h003C, value);
    check(value == 20, "M_MAX[3] reset");
    rd(16'h0048, value);
    check(value == 48, "C_MAX[2] reset");
    rd(16'h0050, value);
    check(value == 4, "N_CAP reset");
    check(cfg_m_max == {6'd20, 6'd22, 6'd36, 6'd44}, "cfg_m_max reset");
    check(cfg_c_max == {8'd32, 8'd48, 8'd56, 8'd56}, "cfg_c_max reset");
    check(!plan_req_valid && tick_pending == 0 && !irq, "idle outputs after reset");
    finish_test("reset_values");
  endtask

  task automatic t_rw_masks();
    logic [31:0] patterns[3];
    reset_dut();
    for (int p = 0; p < 3; p++) begin
      patterns = '{32'hFFFF_FFFF, 32'h0000_0000, $urandom};
      for (int a = 0; a < 16'h100; a += 4) begin
        if (addr_class(16'(a)) == A_RW && a != 16'h0008 && a != 16'h0080 && a != 16'h0020) begin
          value = patterns[p];
          if (a >= 16'h30 && a <= 16'h3C) value = value & 32'h3F;
          wr(16'(a), value);
          rd(16'(a), value);
        end
      end
    end
    // CTRL with ENABLE only, so no tick gets planned
    wr(16'h0008, 32'hFFFF_FFFD);
    rd(16'h0008, value);
    check(value == 32'h1, "CTRL mask");
    wr(16'h0008, 32'h0);
    wr(16'h0084, 32'hFFFF_FFFF);
    rd(16'h0084, value);
    check(value == 32'h0001_0FFF, "IRQ_ENABLE mask");
    wr(16'h0010, 32'hFFFF_FFFF);
    rd(16'h0010, value);
    check(value == 32'h33, "CELL_CFG mask");
    finish_test("rw_masks");
  endtask

  task automatic t_ro_unmapped();
    logic [15:0] far[6] = '{16'h0100, 16'h0FFC, 16'h3000, 16'h4000, 16'h8000, 16'hFFFC};
    reset_dut();
    // every word of the register page, read, and written where that is refused
    for (int a = 0; a < 16'h1000; a += 4) begin
      rd(16'(a), value);
      if (addr_class(16'(a)) != A_RW) begin
        wr(16'(a), $urandom);
        check(last_err, $sformatf("write to %h not refused", a));
      end
    end
    foreach (far[i]) begin
      rd(far[i], value);
      check(last_err && value == 0, $sformatf("read of %h", far[i]));
      wr(far[i], $urandom);
      check(last_err, $sformatf("write of %h", far[i]));
    end
    // byte address bits are ignored
    rd(16'h0003, value);
    check(value == 32'h4B50_4443 && !last_err, "ID at byte offset 3");
    // the active bank refuses writes
    wr(16'h2000, 32'h1234_5678);
    check(last_err, "active write not refused");
    wr(16'h2FFC, 32'h1234_5678);
    check(last_err, "active write not refused");
    finish_test("ro_unmapped");
  endtask

  task automatic t_ram_strobes();
    reset_dut();
    wr(16'h1010, 32'hCAFE_F00D);
    for (int s = 0; s < 15; s++) begin
      apb(1'b1, 16'h1010, 32'h1111_1111 * s, 4'(s));
      check(last_err, $sformatf("partial write with strobes %b not refused", s[3:0]));
    end
    rd(16'h1010, value);
    check(value == 32'hCAFE_F00D, "partial write changed the word");
    finish_test("ram_strobes");
  endtask

  task automatic t_m_max_range();
    logic [31:0] bad[4] = '{32'd64, 32'd255, 32'h100, 32'h8000_0000};
    reset_dut();
    for (int m = 0; m < 4; m++) begin
      foreach (bad[i]) begin
        wr(16'(16'h30 + 4 * m), bad[i]);
        check(last_err, "M_MAX above 63 not refused");
      end
      rd(16'(16'h30 + 4 * m), value);
      wr(16'(16'h30 + 4 * m), 32'd63);
      check(!last_err, "M_MAX 63 refused");
      rd(16'(16'h30 + 4 * m), value);
      check(value == 63, "M_MAX 63");
    end
    finish_test("m_max_range");
  endtask

  task automatic t_w1c_w1s();
    reset_dut();
    wr(16'h0084, 32'h0001_0FFF);
    for (int i = 0; i < 20; i++) begin
      @(negedge clk);
      err_event    = 16'($urandom);
      result_event = 1'($urandom);
      @(negedge clk);
      err_event    = 16'd0;
      result_event = 1'b0;
      rd(16'h0080, value);
      wr(16'h0080, $urandom);
      rd(16'h0080, value);
    end
    wr(16'h0080, 32'hFFFF_FFFF);
    rd(16'h0080, value);
    check(value == 0 && !irq, "IRQ_STATUS not cleared by all ones");
    // COMMIT is set-only, cells are disabled so nothing clears it
    wr(16'h0020, 32'h5);
    wr(16'h0020, 32'h2);
    wr(16'h0020, 32'h0);
    rd(16'h0020, value);
    check(value == 32'h7, "COMMIT write-one-to-set");
    for (int i = 0; i < CAUSES; i++) rd(16'(16'hC0 + 4 * i), value);
    finish_test("w1c_w1s");
  endtask

  task automatic t_event_clear_same_cycle();
    reset_dut();
    wr(16'h0084, 32'h0000_0028);
    @(negedge clk);
    err_event = 16'h0028;
    @(negedge clk);
    err_event = 16'h0000;
    wr_with(16'h0080, 32'h0000_0028, 4'd0, 16'h0008);
    rd(16'h0080, value);
    check(value == 32'h0000_0008, "W1C racing an event: bit 3 should stay, bit 5 clear");
    check(irq, "irq after the race");
    wr_with(16'h00CC, 32'd0, 4'd0, 16'h0008);
    rd(16'h00CC, value);
    check(value == 0, "ERR_COUNT[3] write racing an event should read 0");
    rd(16'h0080, value);
    check(value[3], "event lost from the count still sets IRQ_STATUS");
    rd(16'h00D4, value);
    check(value == 1, "ERR_COUNT[5]");
    finish_test("event_clear_same_cycle");
  endtask

  task automatic t_counters();
    reset_dut();
    @(negedge clk);
    err_event = 16'h0004;
    idle(65540);
    err_event = 16'h0;
    rd(16'h00C8, value);
    check(value == 16'hFFFF, "ERR_COUNT[2] saturation");
    wr(16'h00C8, 32'h1234);
    rd(16'h00C8, value);
    check(value == 0, "ERR_COUNT write clears");
    @(negedge clk);
    dp_busy = 1'b1;
    idle(100);
    dp_busy = 1'b0;
    rd(16'h008C, value);
    check(value == 100, $sformatf("BUSY_CYCLES %0d after 100 busy cycles", value));
    wr(16'h008C, 32'hFFFF_FFFE);
    @(negedge clk);
    dp_busy = 1'b1;
    idle(3);
    dp_busy = 1'b0;
    rd(16'h008C, value);
    check(value == 32'h1, "BUSY_CYCLES load and wrap");
    dp_busy = 1'b1;
    rd(16'h000C, value);
    check(value[8], "STATUS decode in flight");
    dp_busy = 1'b0;
    result_level = 5'd13;
    rd(16'h0088, value);
    check(value == 13, "RESULT_LEVEL");
    @(negedge clk);
    result_event = 1'b1;
    @(negedge clk);
    result_event = 1'b0;
    wr(16'h0084, 32'h0001_0000);
    check(irq, "result interrupt");
    finish_test("counters");
  endtask

  task automatic t_shadow_active_rw();
    reset_dut();
    for (int c = 0; c < 4; c++) fill_shadow(c);
    for (int w = 0; w < 1024; w++) begin
      rd(16'(16'h1000 + 4 * w), value);
      check(last_waits == 1, "shadow read wait states");
    end
    for (int i = 0; i < 20; i++) rd(16'(16'h2000 + 4 * $urandom_range(1023)), value);
    finish_test("shadow_active_rw");
  endtask

  // one cell committed and ticked, APB traffic around the tick
  task automatic t_copy_at_tick();
    logic [31:0] in_copy, after_copy, old_after;
    reset_dut();
    for (int c = 0; c < 4; c++) fill_shadow(c);
    // give the active bank of cell 1 known contents first
    wr(16'h0008, 32'h1);
    wr(16'h0014, 32'h1);
    wr(16'h0020, 32'h2);
    tick(4'b0010);
    wait_copy(1, 270);
    rd(16'h0020, value);
    check(value == 0, "COMMIT clear after the copy");
    for (int w = 0; w < 256; w++) rd(16'(16'h2000 + 4 * (256 + w)), value);
    // second round: a write completing in the tick cycle is in the copy
    wr(16'h0020, 32'h2);
    in_copy    = $urandom;
    after_copy = $urandom;
    @(negedge clk);
    set_fields(1, 10'd5, 7'd9, 2'd3);
    wr_with(16'(16'h1000 + 4 * (256 + 7)), in_copy, 4'b0010, 16'd0);
    // the next shadow access waits for the whole copy
    wr(16'(16'h1000 + 4 * (256 + 8)), after_copy);
    check(last_waits >= 255, $sformatf("shadow write waited only %0d cycles", last_waits));
    rd(16'h000C, value);
    check(value[7:4] == 0, "copy still running after the waiting write");
    check(m_copy == 0, "model copy not settled by the waiting write");
    rd(16'(16'h2000 + 4 * (256 + 7)), value);
    check(value == in_copy, "write of the tick cycle missing from the copy");
    rd(16'(16'h2000 + 4 * (256 + 8)), old_after);
    check(old_after != after_copy, "write after the tick reached the active bank");
    // the copy leaves the shadow bank as it was, plus the waiting write
    for (int w = 0; w < 256; w++) rd(16'(16'h1000 + 4 * (256 + w)), value);
    idle(5);
    check(taken_cells.size() == 2, $sformatf("%0d requests, expected 2", taken_cells.size()));
    if (taken_cells.size() == 2) begin
      check(taken_cells[1] == 4'b0010 && taken_frame[1][19:10] == 10'd5 &&
            taken_slot[1][13:7] == 7'd9 && taken_bwp[1][3:2] == 2'd3, "request fields");
    end
    // third round over known active words: every word must be replaced
    fill_shadow(1);
    wr(16'h0020, 32'h2);
    tick(4'b0010);
    wait_copy(1, 270);
    for (int w = 0; w < 256; w++) begin
      rd(16'(16'h2000 + 4 * (256 + w)), value);
      check(value == sh_model[256+w], $sformatf("active word %0d of cell 1 not copied", w));
    end
    finish_test("copy_at_tick");
  endtask

  task automatic t_commit_race();
    reset_dut();
    fill_shadow(2);
    wr(16'h0008, 32'h1);
    wr(16'h0018, 32'h1);
    wr_with(16'h0020, 32'h4, 4'b0100, 16'd0);
    rd(16'h000C, value);
    check(value[6] == 0, "COMMIT written in the tick cycle started a copy");
    rd(16'h0020, value);
    check(value == 32'h4, "COMMIT lost");
    idle(3);
    tick(4'b0100);
    wait_copy(2, 270);
    for (int w = 0; w < 256; w += 17) rd(16'(16'h2000 + 4 * (512 + w)), value);
    idle(3);
    check(taken_cells.size() == 2, "two requests expected");
    finish_test("commit_race");
  endtask

  task automatic t_plan_reads_during_copy();
    int reads_before;
    reset_dut();
    for (int c = 0; c < 4; c++) fill_shadow(c);
    wr(16'h0008, 32'h1);
    wr(16'h0018, 32'h1);
    wr(16'h0020, 32'h4);
    tick(4'b0100);
    wait_copy(2, 270);
    wr(16'h001C, 32'h1);
    wr(16'h0020, 32'h8);
    for (int w = 0; w < 256; w += 3) wr(16'(16'h1000 + 4 * (768 + w)), $urandom);
    reads_before = plan_reads;
    plan_read_percent = 40;
    tick(4'b1100);
    wait_copy(3, 1200);
    plan_read_percent = 0;
    check(plan_reads - reads_before > 50, "too few planner reads during the copy");
    for (int w = 0; w < 256; w++) rd(16'(16'h2000 + 4 * (768 + w)), value);
    plan_read_percent = 30;
    for (int w = 0; w < 100; w++) rd(16'(16'h2000 + 4 * $urandom_range(1023)), value);
    plan_read_percent = 0;
    finish_test("plan_reads_during_copy");
  endtask

  // a copy waits while the planner holds a request of its cell, others go on
  task automatic t_copy_waits_for_planner();
    logic [31:0] old_words[16];
    longint      blocked_from;
    reset_dut();
    wr(16'h0008, 32'h1);
    wr(16'h0010, 32'h1);
    wr(16'h0018, 32'h1);
    // known active words of cell 0 first
    fill_shadow(0);
    wr(16'h0020, 32'h1);
    tick(4'b0001);
    wait_copy(0, 270);
    fill_shadow(0);
    fill_shadow(2);
    for (int w = 0; w < 16; w++) rd(16'(16'h2000 + 4 * (17 * w)), old_words[w]);
    plan_busy = 4'b0001;
    wr(16'h0020, 32'h5);
    tick(4'b0101);
    blocked_from = cycle;
    wait_copy(2, 270);
    idle(300);
    rd(16'h000C, value);
    check(value[4] == 1'b1, "copy of cell 0 ended while the planner held the cell");
    check(taken_cells.size() == 1, "request offered before the copy of cell 0");
    for (int w = 0; w < 16; w++) begin
      rd(16'(16'h2000 + 4 * (17 * w)), value);
      check(value == old_words[w], $sformatf("active word %0d of cell 0 written during planning", 17 * w));
    end
    @(negedge clk);
    plan_busy = 4'b0000;
    wait_copy(0, int'(cycle - blocked_from) + 280);
    for (int w = 0; w < 16; w++) begin
      rd(16'(16'h2000 + 4 * (17 * w)), value);
      check(value == sh_model[17 * w], $sformatf("active word %0d of cell 0 not copied", 17 * w));
    end
    idle(5);
    check(taken_cells.size() == 2 && taken_cells[1] == 4'b0101, "a request of cells 0 and 2 expected");
    finish_test("copy_waits_for_planner");
  endtask

  task automatic t_tick_overrun();
    reset_dut();
    plan_req_ready = 1'b0;
    wr(16'h0008, 32'h1);
    for (int c = 0; c < 4; c++) wr(16'(16'h10 + 4 * c), 32'h1);
    tick(4'b0010);
    tick(4'b0001);
    idle(2);
    tick(4'b0001);  // replaces the queued tick of cell 0
    tick(4'b0010);  // cell 1 is on the port: new group
    idle(2);
    rd(16'h00C0, value);
    check(value == 2, $sformatf("ERR_COUNT[0] %0d, expected 2", value));
    rd(16'h0080, value);
    check(value[0], "TICK_OVERRUN not in IRQ_STATUS");
    check(overrun_expected == 2, "model overrun count");
    plan_req_ready = 1'b1;
    idle(10);
    check(taken_cells.size() == 3, $sformatf("%0d requests, expected 3", taken_cells.size()));
    if (taken_cells.size() == 3)
      check(taken_cells[0] == 4'b0010 && taken_cells[1] == 4'b0001 && taken_cells[2] == 4'b0010,
            "request order");
    // a tick in the cycle the planner takes the request is no overrun
    plan_req_ready = 1'b0;
    tick(4'b1000);
    idle(2);
    @(negedge clk);
    plan_req_ready = 1'b1;
    slot_tick = 4'b1000;
    @(negedge clk);
    slot_tick = 4'b0000;
    idle(5);
    rd(16'h00C0, value);
    check(value == 2, "tick in the take cycle counted as overrun");
    // a tick of the queued head in the cycle it could move to the port
    plan_req_ready = 1'b0;
    tick(4'b0010);
    tick(4'b0001);
    idle(2);
    @(negedge clk);
    plan_req_ready = 1'b1;
    set_fields(0, 10'd777, 7'd77, 2'd1);
    slot_tick = 4'b0001;
    @(negedge clk);
    slot_tick = 4'b0000;
    idle(5);
    check(taken_frame[$][9:0] == 10'd777 && taken_slot[$][6:0] == 7'd77,
          "head loaded with the fields its own tick replaced");
    rd(16'h00C0, value);
    check(value == 3, "replacing tick of the head group not counted");
    finish_test("tick_overrun");
  endtask

  task automatic t_grouped_ticks();
    reset_dut();
    fill_shadow(2);
    plan_req_ready = 1'b0;
    wr(16'h0008, 32'h1);
    for (int c = 0; c < 4; c++) wr(16'(16'h10 + 4 * c), 32'h1);
    tick(4'b1101);
    tick(4'b0010);
    tick(4'b1000);  // cell 3 is already on the port: a new group and an overrun
    plan_req_ready = 1'b1;
    idle(5);
    check(taken_cells.size() >= 2 && taken_cells[0] == 4'b1101, "first group");
    // a copy held by an earlier request of its cell holds its group and every later one
    plan_busy = 4'b0100;
    wr(16'h0020, 32'h4);
    plan_req_ready = 1'b1;
    tick(4'b0110);
    tick(4'b0001);
    idle(20);
    check(taken_cells[$] != 4'b0001, "later group passed a group waiting for its copy");
    @(negedge clk);
    plan_busy = 4'b0000;
    wait_copy(2, 320);
    idle(5);
    check(taken_cells.size() >= 2 && taken_cells[$-1] == 4'b0110 && taken_cells[$] == 4'b0001,
          "groups out of order after the copy");
    finish_test("grouped_ticks");
  endtask

  task automatic t_disabled_cells();
    reset_dut();
    wr(16'h0020, 32'hF);
    wr(16'h0010, 32'h1);
    tick(4'b1111);  // CTRL.ENABLE clear
    wr(16'h0008, 32'h1);
    tick(4'b1110);  // cells 1 to 3 disabled
    wr(16'h0008, 32'h3);
    check(cfg_dp_reset, "cfg_dp_reset");
    tick(4'b0001);  // datapath in reset
    idle(3);
    check(taken_cells.size() == 0 && tick_pending == 0, "ignored tick was planned");
    rd(16'h000C, value);
    check(value[7:0] == 0, "ignored tick started a copy");
    rd(16'h0020, value);
    check(value == 32'hF, "ignored tick cleared COMMIT");
    rd(16'h00C0, value);
    check(value == 0, "ignored tick counted as overrun");
    // the datapath reset drops a tick waiting for the planner
    wr(16'h0008, 32'h1);
    wr(16'h0020, 32'h0);
    plan_req_ready = 1'b0;
    fill_shadow(0);
    tick(4'b0001);
    wait_copy(0, 270);
    check(tick_pending == 4'b0001, "tick not pending");
    wr(16'h0008, 32'h3);
    idle(2);
    check(tick_pending == 0 && !plan_req_valid, "datapath reset kept the tick");
    finish_test("disabled_cells");
  endtask

  task automatic t_reset_mid_access();
    reset_dut();
    wr(16'h0050, 32'h11);
    // reset in the wait state of a shadow read
    @(negedge clk);
    psel    = 1'b1;
    penable = 1'b0;
    pwrite  = 1'b0;
    paddr   = 16'h1100;
    @(negedge clk);
    penable = 1'b1;
    rst_n   = 1'b0;
    idle(3);
    // setup phase in the first cycle after reset
    rst_n   = 1'b1;
    penable = 1'b0;
    pwrite  = 1'b1;
    paddr   = 16'h0050;
    pwdata  = 32'h7;
    @(negedge clk);
    penable = 1'b1;
    #1;
    check(pready && !pslverr, "first access after reset");
    @(posedge clk);
    #1;
    psel    = 1'b0;
    penable = 1'b0;
    rd(16'h0050, value);
    check(value == 7, "N_CAP after reset and write");
    rd(16'h0030, value);
    check(value == 44, "M_MAX[0] back to reset");
    // access phase held across the reset, completed right after it
    @(negedge clk);
    psel    = 1'b1;
    penable = 1'b0;
    pwrite  = 1'b0;
    paddr   = 16'h0004;
    rst_n   = 1'b0;
    @(negedge clk);
    penable = 1'b1;
    #1;
    check(!pready, "pready during reset");
    @(negedge clk);
    rst_n = 1'b1;
    #1;
    check(pready && prdata == 32'h0100_0000, "access in the first cycle after reset");
    @(posedge clk);
    #1;
    psel    = 1'b0;
    penable = 1'b0;
    finish_test("reset_mid_access");
  endtask

  initial begin
    rst_n          = 1'b0;
    psel           = 1'b0;
    penable        = 1'b0;
    pwrite         = 1'b0;
    paddr          = 16'd0;
    pwdata         = 32'd0;
    pstrb          = 4'hF;
    pprot          = 3'd0;
    slot_tick      = 4'd0;
    slot_frame     = 40'd0;
    slot_num       = 28'd0;
    slot_bwp       = 8'd0;
    plan_req_ready = 1'b1;
    plan_busy      = 4'd0;
    act_rd_en      = 1'b0;
    act_rd_addr    = 10'd0;
    err_event      = 16'd0;
    result_event   = 1'b0;
    result_level   = 5'd0;
    dp_busy        = 1'b0;
    model_reset();

    t_reset_values();
    t_rw_masks();
    t_ro_unmapped();
    t_ram_strobes();
    t_m_max_range();
    t_w1c_w1s();
    t_event_clear_same_cycle();
    t_counters();
    t_shadow_active_rw();
    t_copy_at_tick();
    t_commit_race();
    t_plan_reads_during_copy();
    t_copy_waits_for_planner();
    t_tick_overrun();
    t_grouped_ticks();
    t_disabled_cells();
    t_reset_mid_access();

    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "kpd_cfg unit tests failed");
    $finish;
  end

endmodule
