// Unit testbench of kpd_ceq_cfg with a cycle model of the register map
`include "kpd_ceq_defs.vh"

module tb_kpd_ceq_cfg;

  // ---------------------------------------------------------------------
  // DUT
  // ---------------------------------------------------------------------
  logic          clk = 1'b0;
  logic          rst_n;
  logic          psel;
  logic          penable;
  logic          pwrite;
  logic [  11:0] paddr;
  logic [  31:0] pwdata;
  logic [   3:0] pstrb;
  logic [   2:0] pprot;
  wire           pready;
  wire  [  31:0] prdata;
  wire           pslverr;
  wire           ctrl_enable;
  wire  [  31:0] noise_floor;
  wire  [ 219:0] cell_active;
  wire  [4367:0] desc_active;
  wire  [   3:0] commit_pending;
  logic [   3:0] commit_take;
  logic [   3:0] run_open;
  logic [   3:0] update_pending;
  logic [   3:0] ev_dropped;
  logic [   3:0] ev_framing;
  logic [   3:0] ev_overlap;
  logic [   3:0] ev_floor;
  logic [   2:0] ev_saturated;
  logic [   1:0] ev_saturated_cell;
  logic [ 127:0] noise_est;
  logic [  63:0] scale_mant;
  logic [  23:0] scale_shift;
  wire           irq;

  always #5 clk = ~clk;

  kpd_ceq_cfg dut (
      .clk              (clk),
      .rst_n            (rst_n),
      .s_apb_psel       (psel),
      .s_apb_penable    (penable),
      .s_apb_pwrite     (pwrite),
      .s_apb_paddr      (paddr),
      .s_apb_pwdata     (pwdata),
      .s_apb_pstrb      (pstrb),
      .s_apb_pprot      (pprot),
      .s_apb_pready     (pready),
      .s_apb_prdata     (prdata),
      .s_apb_pslverr    (pslverr),
      .ctrl_enable      (ctrl_enable),
      .noise_floor      (noise_floor),
      .cell_active      (cell_active),
      .desc_active      (desc_active),
      .commit_pending   (commit_pending),
      .commit_take      (commit_take),
      .run_open         (run_open),
      .update_pending   (update_pending),
      .ev_dropped       (ev_dropped),
      .ev_framing       (ev_framing),
      .ev_overlap       (ev_overlap),
      .ev_floor         (ev_floor),
      .ev_saturated     (ev_saturated),
      .ev_saturated_cell(ev_saturated_cell),
      .noise_est        (noise_est),
      .scale_mant       (scale_mant),
      .scale_shift      (scale_shift),
      .irq              (irq)
  );

  // ---------------------------------------------------------------------
  // bookkeeping
  // ---------------------------------------------------------------------
  int passed = 0;
  int failed = 0;
  int errors = 0;
  string first_error;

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

  int unsigned rng_state = 32'h2545_F491;

  function automatic int unsigned rnd();
    rng_state ^= rng_state << 13;
    rng_state ^= rng_state >> 17;
    rng_state ^= rng_state << 5;
    return rng_state;
  endfunction

  function automatic int below(int limit);
    return int'(rnd() % limit);
  endfunction

  // ---------------------------------------------------------------------
  // register model, written from the register tables
  // ---------------------------------------------------------------------
  typedef enum {
    K_UNMAPPED,
    K_ID,
    K_VERSION,
    K_CTRL,
    K_STATUS,
    K_IRQ_STATUS,
    K_IRQ_ENABLE,
    K_COMMIT,
    K_NOISE_FLOOR,
    K_CELL_CFG,
    K_LLR_SCALE,
    K_NOISE_INIT,
    K_NOISE_EST,
    K_NOISE_SCALE,
    K_DROPPED,
    K_FRAMING,
    K_OVERLAP,
    K_SATURATED,
    K_DESC
  } kind_e;

  // descriptor word masks: the fields of each word
  localparam logic [31:0] DESC_MASK[4] = '{32'hFFFF_01FF, 32'h01FF_0FFF, 32'hFFFF_FFFF, 32'h0000_1FFF};

  bit   [ 0:0] m_ctrl;
  bit   [ 4:0] m_irq_status;
  bit   [ 4:0] m_irq_enable;
  bit   [ 3:0] m_commit;
  bit   [31:0] m_floor;
  bit          m_irq;
  bit   [31:0] m_cell_shadow [4][3];  // CELL_CFG, LLR_SCALE, NOISE_INIT as read back
  bit   [31:0] m_cell_active [4][3];
  bit   [31:0] m_desc_shadow [48][4];
  bit   [31:0] m_desc_active [48][4];
  bit   [31:0] m_count       [4][4];  // DROPPED_RUNS, FRAMING, OVERLAP, SATURATED_LLRS

  function automatic void model_reset();
    m_ctrl = '0;
    m_irq_status = '0;
    m_irq_enable = '0;
    m_commit = '0;
    m_floor = 32'h0000_0001;
    m_irq = 1'b0;
    for (int c = 0; c < 4; c++) begin
      m_cell_shadow[c] = '{32'h0, 32'h0000_0800, 32'h0001_0000};
      m_cell_active[c] = m_cell_shadow[c];
      for (int k = 0; k < 4; k++) m_count[c][k] = '0;
    end
    for (int d = 0; d < 48; d++) begin
      for (int w = 0; w < 4; w++) begin
        m_desc_shadow[d][w] = '0;
        m_desc_active[d][w] = '0;
      end
    end
  endfunction

  function automatic kind_e kind_of(logic [11:0] addr, output int cell_id, output int index);
    int a = int'({addr[11:2], 2'b00});
    cell_id = 0;
    index = 0;
    if (a >= 'h400 && a <= 'h6FC) begin
      index = (a - 'h400) / 4;
      return K_DESC;
    end
    if (a >= 'h100 && a <= 'h1FC) begin
      cell_id = (a - 'h100) / 'h40;
      case ((a - 'h100) % 'h40)
        'h00: return K_CELL_CFG;
        'h04: return K_LLR_SCALE;
        'h08: return K_NOISE_INIT;
        'h0C: return K_NOISE_EST;
        'h10: return K_NOISE_SCALE;
        'h14: return K_DROPPED;
        'h18: return K_FRAMING;
        'h1C: return K_OVERLAP;
        'h20: return K_SATURATED;
        default: return K_UNMAPPED;
      endcase
    end
    case (a)
      'h000: return K_ID;
      'h004: return K_VERSION;
      'h008: return K_CTRL;
      'h00C: return K_STATUS;
      'h010: return K_IRQ_STATUS;
      'h014: return K_IRQ_ENABLE;
      'h018: return K_COMMIT;
      'h01C: return K_NOISE_FLOOR;
      default: return K_UNMAPPED;
    endcase
  endfunction

  function automatic bit model_error(logic [11:0] addr, bit write);
    int cell_id, index;
    case (kind_of(addr, cell_id, index))
      K_UNMAPPED: return 1'b1;
      K_ID, K_VERSION, K_STATUS, K_NOISE_EST, K_NOISE_SCALE: return write;
      default: return 1'b0;
    endcase
  endfunction

  function automatic bit [31:0] model_read(logic [11:0] addr);
    int cell_id, index;
    case (kind_of(addr, cell_id, index))
      K_ID: return 32'h4B43_4551;
      K_VERSION: return 32'h0100_0000;
      K_CTRL: return {31'd0, m_ctrl};
      K_STATUS: return {20'd0, m_commit, update_pending, run_open};
      K_IRQ_STATUS: return {27'd0, m_irq_status};
      K_IRQ_ENABLE: return {27'd0, m_irq_enable};
      K_COMMIT: return {28'd0, m_commit};
      K_NOISE_FLOOR: return m_floor;
      K_CELL_CFG: return m_cell_shadow[cell_id][0];
      K_LLR_SCALE: return m_cell_shadow[cell_id][1];
      K_NOISE_INIT: return m_cell_shadow[cell_id][2];
      K_NOISE_EST: return noise_est[32*cell_id+:32];
      K_NOISE_SCALE: return {10'd0, scale_shift[6*cell_id+:6], scale_mant[16*cell_id+:16]};
      K_DROPPED: return m_count[cell_id][0];
      K_FRAMING: return m_count[cell_id][1];
      K_OVERLAP: return m_count[cell_id][2];
      K_SATURATED: return m_count[cell_id][3];
      K_DESC: return m_desc_shadow[index/4][index%4];
      default: return 32'd0;
    endcase
  endfunction

  // One cycle of the model with this cycle's inputs; writes and copies take
  // effect at its end, and a copy takes the shadow bank as it was before it.
  function automatic void model_step(bit access);
    int cell_id, index;
    kind_e kind;
    bit [4:0] w1c = '0;
    bit [3:0] w1s = '0;
    bit [3:0] clear[4];
    bit [4:0] events;
    bit [31:0] next_cell_shadow[4][3] = m_cell_shadow;
    bit [31:0] next_desc_shadow[48][4] = m_desc_shadow;

    for (int c = 0; c < 4; c++) clear[c] = '0;
    if (access && pwrite && !model_error(paddr, 1'b1)) begin
      kind = kind_of(paddr, cell_id, index);
      case (kind)
        K_CTRL: m_ctrl = pwdata[0];
        K_IRQ_STATUS: w1c = pwdata[4:0];
        K_IRQ_ENABLE: m_irq_enable = pwdata[4:0];
        K_COMMIT: w1s = pwdata[3:0];
        K_NOISE_FLOOR: m_floor = pwdata;
        K_CELL_CFG: next_cell_shadow[cell_id][0] = pwdata & 32'h7F;
        K_LLR_SCALE: next_cell_shadow[cell_id][1] = pwdata & 32'hFFFF;
        K_NOISE_INIT: next_cell_shadow[cell_id][2] = pwdata;
        K_DROPPED: clear[cell_id][0] = 1'b1;
        K_FRAMING: clear[cell_id][1] = 1'b1;
        K_OVERLAP: clear[cell_id][2] = 1'b1;
        K_SATURATED: clear[cell_id][3] = 1'b1;
        K_DESC: next_desc_shadow[index/4][index%4] = pwdata & DESC_MASK[index%4];
        default: ;
      endcase
    end

    for (int c = 0; c < 4; c++) begin
      if (commit_take[c]) begin
        m_cell_active[c] = m_cell_shadow[c];
        for (int k = 0; k < 12; k++) m_desc_active[12*c+k] = m_desc_shadow[12*c+k];
      end
    end
    m_cell_shadow = next_cell_shadow;
    m_desc_shadow = next_desc_shadow;
    m_commit = (m_commit & ~commit_take) | w1s;

    events = {|commit_take, |ev_floor, |ev_overlap, |ev_framing, |ev_dropped};
    m_irq_status = (m_irq_status & ~w1c) | events;
    m_irq = |(m_irq_status & m_irq_enable);

    for (int c = 0; c < 4; c++) begin
      bit [3:0] hit = {1'b0, ev_overlap[c], ev_framing[c], ev_dropped[c]};
      for (int k = 0; k < 3; k++) begin
        if (clear[c][k]) m_count[c][k] = '0;
        else if (hit[k] && m_count[c][k] != 32'hFFFF) m_count[c][k]++;
      end
      if (clear[c][3]) begin
        m_count[c][3] = '0;
      end else if (ev_saturated_cell == c) begin
        longint sum = longint'(m_count[c][3]) + longint'(ev_saturated);
        m_count[c][3] = (sum > 64'hFFFF_FFFF) ? 32'hFFFF_FFFF : 32'(sum);
      end
    end
  endfunction

  // active banks as the defs header packs them
  function automatic bit [54:0] pack_cell(int c);
    bit [54:0] v = '0;
    v[`KPD_CEQ_C_ENABLE] = m_cell_active[c][0][0];
    v[`KPD_CEQ_C_ANTENNAS] = m_cell_active[c][0][2:1];
    v[`KPD_CEQ_C_ALPHA] = m_cell_active[c][0][6:3];
    v[`KPD_CEQ_C_LLR_SCALE] = m_cell_active[c][1][15:0];
    v[`KPD_CEQ_C_NOISE_INIT] = m_cell_active[c][2];
    return v;
  endfunction

  function automatic bit [90:0] pack_desc(int d);
    bit [90:0] v = '0;
    v[`KPD_CEQ_D_VALID] = m_desc_active[d][0][0];
    v[`KPD_CEQ_D_REF] = m_desc_active[d][0][1];
    v[`KPD_CEQ_D_GRAN] = m_desc_active[d][0][2];
    v[`KPD_CEQ_D_WIDTH] = m_desc_active[d][0][4:3];
    v[`KPD_CEQ_D_DUR] = m_desc_active[d][0][6:5];
    v[`KPD_CEQ_D_BUNDLE] = m_desc_active[d][0][8:7];
    v[`KPD_CEQ_D_NID] = m_desc_active[d][0][31:16];
    v[`KPD_CEQ_D_BWP_START] = m_desc_active[d][1][11:0];
    v[`KPD_CEQ_D_FIRST_PRB] = m_desc_active[d][1][24:16];
    v[`KPD_CEQ_D_BITMAP] = {m_desc_active[d][3][12:0], m_desc_active[d][2]};
    return v;
  endfunction

  // ---------------------------------------------------------------------
  // one cycle: inputs are set at the falling edge, the response is checked
  // before the rising edge and the registered outputs after it
  // ---------------------------------------------------------------------
  longint cycle = 0;
  int     reads_checked = 0;

  function automatic void clear_events();
    commit_take       = '0;
    ev_dropped        = '0;
    ev_framing        = '0;
    ev_overlap        = '0;
    ev_floor          = '0;
    ev_saturated      = '0;
    ev_saturated_cell = '0;
  endfunction

  task automatic check_outputs();
    check(ctrl_enable == m_ctrl, "ctrl_enable");
    check(noise_floor == ((m_floor == 0) ? 32'd1 : m_floor),
          $sformatf("noise_floor %h, NOISE_FLOOR %h", noise_floor, m_floor));
    check(commit_pending == m_commit, $sformatf("commit_pending %h, expected %h", commit_pending,
                                                m_commit));
    check(irq == m_irq, $sformatf("irq %0d, expected %0d", irq, m_irq));
    for (int c = 0; c < 4; c++) begin
      check(cell_active[55*c+:55] == pack_cell(c), $sformatf("cell_active of cell %0d", c));
    end
    for (int d = 0; d < 48; d++) begin
      check(desc_active[91*d+:91] == pack_desc(d), $sformatf("desc_active of descriptor %0d", d));
    end
  endtask

  // the cycle's inputs must already be set, at the falling edge
  task automatic finish_cycle();
    bit access = psel && penable;
    #1;
    if (access) begin
      check(pready, $sformatf("no pready in the access phase to %h", paddr));
      check(pslverr == model_error(paddr, pwrite),
            $sformatf("pslverr %0d on %s of %h", pslverr, pwrite ? "write" : "read", paddr));
      if (!pwrite) begin
        reads_checked++;
        check(prdata == (model_error(paddr, 1'b0) ? 32'd0 : model_read(paddr)),
              $sformatf("read of %h gave %h, expected %h", paddr, prdata, model_read(paddr)));
      end
    end else begin
      check(!pready, "pready outside an access phase");
    end
    model_step(access);
    @(posedge clk);
    #1;
    cycle++;
    check_outputs();
    @(negedge clk);
  endtask

  // APB transfer with events given for its access cycle
  task automatic apb(bit write, logic [11:0] addr, logic [31:0] data, output logic [31:0] rdata,
                     input bit [3:0] take = '0, input bit [3:0] dropped = '0);
    psel    = 1'b1;
    penable = 1'b0;
    pwrite  = write;
    paddr   = addr;
    pwdata  = data;
    pstrb   = 4'(rnd());
    pprot   = 3'(rnd());
    clear_events();
    finish_cycle();
    penable     = 1'b1;
    commit_take = take;
    ev_dropped  = dropped;
    #1;
    rdata = prdata;
    #1;
    finish_cycle();
    psel    = 1'b0;
    penable = 1'b0;
    clear_events();
  endtask

  task automatic wr(logic [11:0] addr, logic [31:0] data);
    logic [31:0] unused;
    apb(1'b1, addr, data, unused);
  endtask

  task automatic rd(logic [11:0] addr, output logic [31:0] data);
    apb(1'b0, addr, 32'd0, data);
  endtask

  task automatic idle(int cycles);
    repeat (cycles) begin
      clear_events();
      finish_cycle();
    end
  endtask

  task automatic reset_dut();
    rst_n = 1'b0;
    psel = 1'b0;
    penable = 1'b0;
    clear_events();
    repeat (3) begin
      @(posedge clk);
      #1;
      check(!pready && !irq, "pready or irq high in reset");
      @(negedge clk);
    end
    rst_n = 1'b1;
    model_reset();
  endtask

  function automatic logic [11:0] desc_addr(int cell_id, int coreset, int word);
    return 12'('h400 + 'h10 * (12 * cell_id + coreset) + 4 * word);
  endfunction

  function automatic logic [11:0] cell_addr(int cell_id, int offset);
    return 12'('h100 + 'h40 * cell_id + offset);
  endfunction

  // ---------------------------------------------------------------------
  // tests
  // ---------------------------------------------------------------------
  task automatic t_reset_values();
    logic [31:0] value;
    reset_dut();
    // every word address: value and error from the model
    for (int a = 0; a < 'h1000; a += 4) rd(12'(a), value);
    rd(12'h000, value);
    check(value == 32'h4B43_4551, "ID");
    rd(12'h004, value);
    check(value == 32'h0100_0000, "VERSION");
    rd(12'h01C, value);
    check(value == 32'h1, "NOISE_FLOOR reset");
    rd(cell_addr(2, 'h04), value);
    check(value == 32'h800, "LLR_SCALE reset");
    rd(cell_addr(3, 'h08), value);
    check(value == 32'h0001_0000, "NOISE_INIT reset");
    check(noise_floor == 32'd1 && !ctrl_enable && commit_pending == 0, "reset outputs");
    finish_test("reset_values");
  endtask

  task automatic t_access_types();
    logic [31:0] value;
    reset_dut();
    for (int a = 0; a < 'h1000; a += 4) begin
      wr(12'(a) | 12'(below(4)), 32'hFFFF_FFFF);
      rd(12'(a), value);
    end
    for (int a = 0; a < 'h1000; a += 4) begin
      wr(12'(a), rnd());
      rd(12'(a) | 12'(below(4)), value);
    end
    // read-only registers keep their value
    wr(12'h000, 32'h0);
    rd(12'h000, value);
    check(value == 32'h4B43_4551, "ID written");
    wr(12'h004, 32'h0);
    rd(12'h004, value);
    check(value == 32'h0100_0000, "VERSION written");
    finish_test("access_types_and_errors");
  endtask

  task automatic t_w1c_rw1s();
    logic [31:0] value;
    reset_dut();
    // events set sticky bits
    clear_events();
    ev_dropped = 4'b0100;
    ev_floor = 4'b0001;
    finish_cycle();
    clear_events();
    idle(2);
    rd(12'h010, value);
    check(value == 32'h09, $sformatf("IRQ_STATUS %h after DROPPED and FLOOR", value));
    // write-one-to-clear leaves other bits
    wr(12'h010, 32'h01);
    rd(12'h010, value);
    check(value == 32'h08, "W1C of DROPPED");
    wr(12'h010, 32'h0);
    rd(12'h010, value);
    check(value == 32'h08, "W1C of 0 cleared a bit");
    // a new event in the clear cycle keeps the bit
    apb(1'b1, 12'h010, 32'h1F, value, 4'd0, 4'b0010);
    rd(12'h010, value);
    check(value == 32'h01, "DROPPED event in the clear cycle lost");
    apb(1'b1, 12'h010, 32'h1F, value, 4'b1000, 4'd0);
    rd(12'h010, value);
    check(value == 32'h10, "COMMIT event in the clear cycle lost");
    // COMMIT: write one to set, a zero leaves it, the copy clears it
    wr(12'h018, 32'h5);
    wr(12'h018, 32'h2);
    wr(12'h018, 32'h0);
    rd(12'h018, value);
    check(value == 32'h7, "COMMIT set bits");
    rd(12'h00C, value);
    check(value[11:8] == 4'h7, "STATUS COMMIT pending");
    clear_events();
    commit_take = 4'b0010;
    finish_cycle();
    clear_events();
    rd(12'h018, value);
    check(value == 32'h5, "COMMIT after the copy of cell 1");
    // a set in the cycle of the copy stays
    apb(1'b1, 12'h018, 32'h1, value, 4'b0001);
    rd(12'h018, value);
    check(value == 32'h5, "COMMIT set in the copy cycle lost");
    // writes of 1 to other IRQ_STATUS bits, all read-write registers
    wr(12'h014, 32'hFFFF_FFFF);
    rd(12'h014, value);
    check(value == 32'h1F, "IRQ_ENABLE mask");
    wr(12'h008, 32'hFFFF_FFFF);
    rd(12'h008, value);
    check(value == 32'h1 && ctrl_enable, "CTRL mask");
    wr(12'h01C, 32'h0);
    check(noise_floor == 32'd1, "NOISE_FLOOR of 0 not taken as 1");
    rd(12'h01C, value);
    check(value == 32'h0, "NOISE_FLOOR reads back as written");
    finish_test("w1c_and_rw1s");
  endtask

  task automatic t_counters();
    logic [31:0] value;
    reset_dut();
    // the 16-bit counters saturate
    clear_events();
    ev_dropped = 4'hF;
    ev_framing = 4'hF;
    ev_overlap = 4'hF;
    repeat (65540) finish_cycle();
    clear_events();
    for (int c = 0; c < 4; c++) begin
      rd(cell_addr(c, 'h14), value);
      check(value == 32'hFFFF, $sformatf("DROPPED_RUNS of cell %0d at %h", c, value));
      rd(cell_addr(c, 'h1C), value);
      check(value == 32'hFFFF, $sformatf("OVERLAP of cell %0d at %h", c, value));
    end
    // a write clears, and wins over an event in its cycle
    apb(1'b1, cell_addr(1, 'h14), 32'h1234, value, 4'd0, 4'b0010);
    rd(cell_addr(1, 'h14), value);
    check(value == 0, "DROPPED_RUNS written in an event cycle");
    apb(1'b1, cell_addr(1, 'h14), 32'h0, value, 4'd0, 4'b0000);
    apb(1'b1, cell_addr(2, 'h14), 32'h0, value, 4'd0, 4'b0010);
    rd(cell_addr(2, 'h14), value);
    check(value == 0, "write of cell 2 in an event of cell 1");
    rd(cell_addr(1, 'h14), value);
    check(value == 1, "event of cell 1 lost in a write of cell 2");
    // SATURATED_LLRS adds up to six a cycle for the selected cell
    for (int i = 0; i < 200; i++) begin
      clear_events();
      ev_saturated = 3'(below(7));
      ev_saturated_cell = 2'(below(4));
      finish_cycle();
    end
    clear_events();
    // loaded next to its limit through the hierarchy, then saturating
    dut.g_cell[2].saturated_reg = 32'hFFFF_FFF0;
    m_count[2][3] = 32'hFFFF_FFF0;
    for (int i = 0; i < 6; i++) begin
      clear_events();
      ev_saturated = 3'd6;
      ev_saturated_cell = 2'd2;
      finish_cycle();
    end
    clear_events();
    rd(cell_addr(2, 'h20), value);
    check(value == 32'hFFFF_FFFF, $sformatf("SATURATED_LLRS at %h", value));
    // a write in the cycle of a saturation event leaves 0
    psel = 1'b1;
    penable = 1'b0;
    pwrite = 1'b1;
    paddr = cell_addr(2, 'h20);
    pwdata = 32'h5;
    finish_cycle();
    penable = 1'b1;
    ev_saturated = 3'd4;
    ev_saturated_cell = 2'd2;
    finish_cycle();
    psel = 1'b0;
    penable = 1'b0;
    clear_events();
    rd(cell_addr(2, 'h20), value);
    check(value == 0, "SATURATED_LLRS written in an event cycle");
    finish_test("counters");
  endtask

  // The copy takes what was written in earlier cycles and not what is
  // written in its own cycle.
  task automatic t_commit_copy();
    logic [31:0] value;
    reset_dut();
    for (int k = 0; k < 12; k++) begin
      for (int w = 0; w < 4; w++) wr(desc_addr(1, k, w), rnd());
    end
    wr(cell_addr(1, 'h00), 32'h55);
    wr(cell_addr(1, 'h04), 32'h1234);
    wr(cell_addr(1, 'h08), 32'hCAFE_0001);
    wr(12'h018, 32'h2);
    // copy in the access cycle of a shadow write
    apb(1'b1, desc_addr(1, 3, 2), 32'hDEAD_BEEF, value, 4'b0010);
    check(desc_active[91*15+46+:32] != 32'hDEAD_BEEF, "same-cycle write in the copy");
    apb(1'b1, cell_addr(1, 'h04), 32'h0777, value, 4'b0010);
    check(cell_active[55+7+:16] == 16'h1234, "same-cycle LLR_SCALE write in the copy");
    idle(1);
    clear_events();
    commit_take = 4'b0010;
    finish_cycle();
    clear_events();
    check(desc_active[91*15+46+:32] == 32'hDEAD_BEEF, "earlier write missing from the copy");
    check(cell_active[55+7+:16] == 16'h0777, "earlier LLR_SCALE write missing from the copy");
    // other cells untouched, all cells at once
    for (int d = 0; d < 48; d++) wr(desc_addr(d / 12, d % 12, 0), rnd());
    clear_events();
    commit_take = 4'b1001;
    finish_cycle();
    clear_events();
    idle(2);
    clear_events();
    commit_take = 4'b1111;
    finish_cycle();
    clear_events();
    finish_test("commit_copy");
  endtask

  task automatic t_irq();
    logic [31:0] value;
    reset_dut();
    clear_events();
    ev_overlap = 4'b1000;
    finish_cycle();
    clear_events();
    check(!irq, "irq with IRQ_ENABLE clear");
    wr(12'h014, 32'h04);
    check(irq, "irq after enabling OVERLAP");
    wr(12'h014, 32'h1B);
    check(!irq, "irq after disabling OVERLAP");
    wr(12'h014, 32'h1F);
    wr(12'h010, 32'h04);
    check(!irq, "irq after clearing OVERLAP");
    clear_events();
    commit_take = 4'b0100;
    finish_cycle();
    clear_events();
    check(irq, "irq after a copy");
    finish_test("irq");
  endtask

  task automatic t_reset_access();
    logic [31:0] value;
    reset_dut();
    wr(12'h01C, 32'h77);
    wr(12'h014, 32'h1F);
    clear_events();
    ev_framing = 4'b0001;
    finish_cycle();
    clear_events();
    check(irq, "irq before reset");
    // setup phase in reset, access phase in the first cycle after it
    rst_n = 1'b0;
    psel = 1'b1;
    penable = 1'b0;
    pwrite = 1'b0;
    paddr = 12'h01C;
    #1;
    check(!irq && !pready, "irq or pready high in reset");
    @(negedge clk);
    penable = 1'b1;
    #1;
    check(!pready, "pready in an access phase in reset");
    @(negedge clk);
    rst_n = 1'b1;
    model_reset();
    finish_cycle();
    psel = 1'b0;
    penable = 1'b0;
    rd(12'h01C, value);
    check(value == 32'h1, "NOISE_FLOOR after reset");
    // a write in the first cycle after reset
    rst_n = 1'b0;
    psel = 1'b1;
    penable = 1'b0;
    pwrite = 1'b1;
    paddr = cell_addr(0, 'h04);
    pwdata = 32'hBEEF;
    @(negedge clk);
    rst_n = 1'b1;
    model_reset();
    penable = 1'b1;
    finish_cycle();
    psel = 1'b0;
    penable = 1'b0;
    rd(cell_addr(0, 'h04), value);
    check(value == 32'hBEEF, "write in the first cycle after reset");
    finish_test("reset_and_first_access");
  endtask

  // random transfers and events against the model
  task automatic t_random(int cycles, int event_percent);
    logic [31:0] value;
    int a;
    reset_dut();
    for (int i = 0; i < cycles; i++) begin
      run_open = 4'(rnd());
      update_pending = 4'(rnd());
      noise_est = {rnd(), rnd(), rnd(), rnd()};
      scale_mant = {rnd(), rnd()};
      scale_shift = 24'(rnd());
      case (below(8))
        0: a = below('h1000);
        1, 2: a = 'h000 + below('h20);
        3, 4: a = 'h100 + below('h100);
        default: a = 'h400 + below('h300);
      endcase
      psel = 1'b1;
      penable = 1'b0;
      pwrite = below(2);
      paddr = 12'(a);
      pwdata = (below(4) == 0) ? 32'h1F : rnd();
      clear_events();
      finish_cycle();
      penable = 1'b1;
      if (below(100) < event_percent) begin
        ev_dropped = 4'(rnd());
        ev_framing = 4'(rnd());
        ev_overlap = 4'(rnd());
        ev_floor = 4'(rnd());
        ev_saturated = 3'(below(7));
        ev_saturated_cell = 2'(below(4));
        commit_take = (below(4) == 0) ? 4'(rnd()) : 4'd0;
      end
      finish_cycle();
      psel = 1'b0;
      penable = 1'b0;
      clear_events();
      if (below(3) == 0) finish_cycle();
    end
    finish_test($sformatf("random_%0d_percent_events", event_percent));
  endtask

  initial begin
    int seed = 1;
    void'($value$plusargs("seed=%d", seed));
    rng_state = 32'h2545_F491 ^ (32'(seed) * 32'h9E37_79B9);
    if (rng_state == 0) rng_state = 1;
    rst_n = 1'b0;
    psel = 1'b0;
    penable = 1'b0;
    pwrite = 1'b0;
    paddr = '0;
    pwdata = '0;
    pstrb = '0;
    pprot = '0;
    run_open = 4'h3;
    update_pending = 4'h9;
    noise_est = {32'h4444_4444, 32'h3333_3333, 32'h2222_2222, 32'h1111_1111};
    scale_mant = 64'h8888_7777_6666_5555;
    scale_shift = 24'hABCDEF;
    clear_events();
    model_reset();
    @(negedge clk);

    t_reset_values();
    t_access_types();
    t_w1c_rw1s();
    t_counters();
    t_commit_copy();
    t_irq();
    t_reset_access();
    t_random(20000, 30);
    t_random(20000, 90);

    $display("%0d reads checked", reads_checked);
    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "kpd_ceq_cfg unit tests failed");
    $finish;
  end

endmodule
