// Chain testbench: kpd_ceq feeding the engine, checked against the transmitted DCIs
`include "kpd_defs.vh"
`include "kpd_ceq_defs.vh"

module tb_chain;

  localparam int MaxDcis = 512;
  localparam int PayloadW = 192;
  localparam int BeatTimeout = 200000;
  localparam int ApbTimeout = 100000;
  localparam int DrainQuiet = 6000;
  localparam int DrainTimeout = 2000000;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #1 clk = ~clk;

  // kpd_ceq ports
  logic                               ceq_psel = 1'b0;
  logic                               ceq_penable = 1'b0;
  logic                               ceq_pwrite = 1'b0;
  logic [      `KPD_CEQ_ADDR_W-1:0]   ceq_paddr = '0;
  logic [                     31:0]   ceq_pwdata = '0;
  logic                               ceq_pready;
  logic [                     31:0]   ceq_prdata;
  logic                               ceq_pslverr;
  logic                               re_tvalid = 1'b0;
  logic                               re_tready;
  logic [  `KPD_CEQ_RE_TDATA_W-1:0]   re_tdata = '0;
  logic [  `KPD_CEQ_RE_TUSER_W-1:0]   re_tuser = '0;
  logic                               re_tlast = 1'b0;
  logic                               ceq_irq;

  // the LLR stream between the two blocks
  logic                               llr_tvalid;
  logic                               llr_tready;
  logic [     `KPD_LLR_TDATA_W-1:0]   llr_tdata;
  logic [     `KPD_LLR_TUSER_W-1:0]   llr_tuser;
  logic                               llr_tlast;

  // engine ports
  logic                               engine_psel = 1'b0;
  logic                               engine_penable = 1'b0;
  logic                               engine_pwrite = 1'b0;
  logic [                     15:0]   engine_paddr = '0;
  logic [                     31:0]   engine_pwdata = '0;
  logic                               engine_pready;
  logic [                     31:0]   engine_prdata;
  logic                               engine_pslverr;
  logic [           `KPD_CELLS-1:0]   slot_tick = '0;
  logic [`KPD_CELLS*`KPD_FRAME_W-1:0] slot_frame = '0;
  logic [ `KPD_CELLS*`KPD_SLOT_W-1:0] slot_num = '0;
  logic [  `KPD_CELLS*`KPD_BWP_W-1:0] slot_bwp = '0;
  logic                               dci_tvalid;
  logic                               dci_tready = 1'b1;
  logic [     `KPD_DCI_TDATA_W-1:0]   dci_tdata;
  logic                               dci_tlast;
  logic                               engine_irq;

  kpd_ceq_top u_ceq (
      .clk              (clk),
      .rst_n            (rst_n),
      .s_apb_psel       (ceq_psel),
      .s_apb_penable    (ceq_penable),
      .s_apb_pwrite     (ceq_pwrite),
      .s_apb_paddr      (ceq_paddr),
      .s_apb_pwdata     (ceq_pwdata),
      .s_apb_pstrb      (4'hF),
      .s_apb_pprot      (3'd0),
      .s_apb_pready     (ceq_pready),
      .s_apb_prdata     (ceq_prdata),
      .s_apb_pslverr    (ceq_pslverr),
      .s_axis_re_tvalid (re_tvalid),
      .s_axis_re_tready (re_tready),
      .s_axis_re_tdata  (re_tdata),
      .s_axis_re_tuser  (re_tuser),
      .s_axis_re_tlast  (re_tlast),
      .m_axis_llr_tvalid(llr_tvalid),
      .m_axis_llr_tready(llr_tready),
      .m_axis_llr_tdata (llr_tdata),
      .m_axis_llr_tuser (llr_tuser),
      .m_axis_llr_tlast (llr_tlast),
      .irq              (ceq_irq)
  );

  kpd_top u_engine (
      .clk              (clk),
      .rst_n            (rst_n),
      .s_apb_psel       (engine_psel),
      .s_apb_penable    (engine_penable),
      .s_apb_pwrite     (engine_pwrite),
      .s_apb_paddr      (engine_paddr),
      .s_apb_pwdata     (engine_pwdata),
      .s_apb_pstrb      (4'hF),
      .s_apb_pprot      (3'd0),
      .s_apb_pready     (engine_pready),
      .s_apb_prdata     (engine_prdata),
      .s_apb_pslverr    (engine_pslverr),
      .s_axis_llr_tvalid(llr_tvalid),
      .s_axis_llr_tready(llr_tready),
      .s_axis_llr_tdata (llr_tdata),
      .s_axis_llr_tuser (llr_tuser),
      .s_axis_llr_tlast (llr_tlast),
      .slot_tick        (slot_tick),
      .slot_frame       (slot_frame),
      .slot_num         (slot_num),
      .slot_bwp         (slot_bwp),
      .m_axis_dci_tvalid(dci_tvalid),
      .m_axis_dci_tready(dci_tready),
      .m_axis_dci_tdata (dci_tdata),
      .m_axis_dci_tlast (dci_tlast),
      .irq              (engine_irq)
  );

  // bench state
  string case_name = "?";
  string case_path;
  int errors = 0;
  longint cycle = 0;
  longint watchdog = 20000000;
  longint last_activity = 0;
  longint re_beats = 0;
  longint re_stalls = 0;
  longint llr_beats = 0;
  longint llr_stalls = 0;
  int dump_fd = 0;

  // transmitted DCIs
  int expected_count = 0;
  int expected_cell[MaxDcis];
  int expected_frame[MaxDcis];
  int expected_slot[MaxDcis];
  int expected_symbol[MaxDcis];
  int expected_set[MaxDcis];
  int expected_al[MaxDcis];
  int expected_cce[MaxDcis];
  int expected_rnti[MaxDcis];
  int expected_size[MaxDcis];
  logic [PayloadW-1:0] expected_payload[MaxDcis];

  // results of the engine
  int result_count = 0;
  logic [`KPD_DCI_TDATA_W-1:0] result_header[MaxDcis];
  logic [PayloadW-1:0] result_payload[MaxDcis];
  logic [`KPD_DCI_TDATA_W-1:0] result_beat[4];
  int result_beat_index = 0;

  task automatic fail(input string text);
    errors++;
    if (errors <= 20) $display("ERROR tb_chain %s cycle %0d: %s", case_name, cycle, text);
  endtask

  // monitors at the clock edge
  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle == watchdog) begin
      $display("FAIL tb_chain %s: cycle watchdog at %0d cycles", case_name, watchdog);
      $fatal(1, "cycle watchdog");
    end
    if (rst_n) begin
      if (re_tvalid && re_tready) begin
        re_beats <= re_beats + 1;
        last_activity <= cycle;
      end
      if (re_tvalid && !re_tready) re_stalls <= re_stalls + 1;
      if (llr_tvalid && llr_tready) begin
        llr_beats <= llr_beats + 1;
        last_activity <= cycle;
        if (dump_fd != 0) $fdisplay(dump_fd, "%08x %0d %024x", llr_tuser, llr_tlast, llr_tdata);
      end
      if (llr_tvalid && !llr_tready) llr_stalls <= llr_stalls + 1;
      if (dci_tvalid && dci_tready) begin
        last_activity <= cycle;
        result_beat[result_beat_index] = dci_tdata;
        if (dci_tlast != (result_beat_index == 3)) fail($sformatf("m_axis_dci_tlast on result beat %0d", result_beat_index));
        if (result_beat_index == 3 || dci_tlast) begin
          if (result_count < MaxDcis) begin
            result_header[result_count] = result_beat[0];
            result_payload[result_count] = {result_beat[3], result_beat[2], result_beat[1]};
          end
          result_count++;
          result_beat_index = 0;
        end else begin
          result_beat_index++;
        end
      end
    end
  end

  // AXI4-Stream rule on the LLR stream: an offered beat holds until taken
  logic                        llr_held = 1'b0;
  logic [`KPD_LLR_TDATA_W-1:0] llr_tdata_held;
  logic [`KPD_LLR_TUSER_W-1:0] llr_tuser_held;
  logic                        llr_tlast_held;
  always @(posedge clk) begin
    if (rst_n && llr_held &&
        (!llr_tvalid || llr_tdata != llr_tdata_held || llr_tuser != llr_tuser_held || llr_tlast != llr_tlast_held))
      fail("m_axis_llr beat changed before it was taken");
    llr_held <= rst_n && llr_tvalid && !llr_tready;
    llr_tdata_held <= llr_tdata;
    llr_tuser_held <= llr_tuser;
    llr_tlast_held <= llr_tlast;
  end

  // Every driver task starts and ends just after a falling edge. Inputs change
  // there, and ready signals are sampled half a phase later, so nothing races the
  // rising edge.

  task automatic ceq_apb(input bit write, input logic [31:0] address, input logic [31:0] data,
                         output logic [31:0] read_data, output bit error);
    int waited = 0;
    bit done = 0;
    ceq_psel = 1'b1;
    ceq_penable = 1'b0;
    ceq_pwrite = write;
    ceq_paddr = address[`KPD_CEQ_ADDR_W-1:0];
    ceq_pwdata = data;
    @(negedge clk);
    ceq_penable = 1'b1;
    while (!done) begin
      #0.5;
      if (ceq_pready) begin
        done = 1;
        read_data = ceq_prdata;
        error = ceq_pslverr;
      end
      @(negedge clk);
      if (++waited > ApbTimeout) begin
        fail($sformatf("kpd_ceq APB access to 0x%03x never completed", address));
        break;
      end
    end
    ceq_psel = 1'b0;
    ceq_penable = 1'b0;
  endtask

  task automatic engine_apb(input bit write, input logic [31:0] address, input logic [31:0] data,
                            output logic [31:0] read_data, output bit error);
    int waited = 0;
    bit done = 0;
    engine_psel = 1'b1;
    engine_penable = 1'b0;
    engine_pwrite = write;
    engine_paddr = address[15:0];
    engine_pwdata = data;
    @(negedge clk);
    engine_penable = 1'b1;
    while (!done) begin
      #0.5;
      if (engine_pready) begin
        done = 1;
        read_data = engine_prdata;
        error = engine_pslverr;
      end
      @(negedge clk);
      if (++waited > ApbTimeout) begin
        fail($sformatf("engine APB access to 0x%04x never completed", address));
        break;
      end
    end
    engine_psel = 1'b0;
    engine_penable = 1'b0;
  endtask

  // The beat stays offered after it is taken, so that the next beat follows at
  // once; the command loop lowers tvalid before anything that is not a beat.
  task automatic send_re(input logic [31:0] tuser, input bit tlast, input logic [`KPD_CEQ_RE_TDATA_W-1:0] tdata);
    int waited = 0;
    bit taken = 0;
    re_tvalid = 1'b1;
    re_tuser = tuser[`KPD_CEQ_RE_TUSER_W-1:0];
    re_tlast = tlast;
    re_tdata = tdata;
    while (!taken) begin
      #0.5;
      taken = re_tready;
      @(negedge clk);
      if (!taken && ++waited > BeatTimeout) begin
        fail($sformatf("RE beat 0x%08x not taken for %0d cycles", tuser, BeatTimeout));
        $display("FAIL tb_chain %s: RE stream stuck", case_name);
        $fatal(1, "stuck");
      end
    end
  endtask

  task automatic tick(input logic [3:0] mask, input int frame[4], input int slot[4], input int bwp[4]);
    for (int c = 0; c < `KPD_CELLS; c++) begin
      slot_frame[`KPD_FRAME_W*c+:`KPD_FRAME_W] = frame[c][`KPD_FRAME_W-1:0];
      slot_num[`KPD_SLOT_W*c+:`KPD_SLOT_W] = slot[c][`KPD_SLOT_W-1:0];
      slot_bwp[`KPD_BWP_W*c+:`KPD_BWP_W] = bwp[c][`KPD_BWP_W-1:0];
    end
    slot_tick = mask;
    @(negedge clk);
    slot_tick = '0;
  endtask

  // Quiet means no beat or result for a while, no tick or decode in the engine and
  // nothing open or pending in kpd_ceq.
  task automatic drain();
    logic [31:0] status;
    bit error;
    longint start = cycle;
    longint busy = cycle;
    forever begin
      repeat (64) @(negedge clk);
      engine_apb(0, 32'h000C, 0, status, error);
      if (status[3:0] != 0 || status[8]) busy = cycle;
      ceq_apb(0, `KPD_CEQ_REG_STATUS, 0, status, error);
      if (status[11:0] != 0) busy = cycle;
      if (dci_tvalid || llr_tvalid) busy = cycle;
      if (cycle - busy >= DrainQuiet && cycle - last_activity >= DrainQuiet) break;
      if (cycle - start > DrainTimeout) begin
        fail($sformatf("the chain did not go quiet within %0d cycles", DrainTimeout));
        break;
      end
    end
  endtask

  function automatic bit nested(int a_cce, int a_al, int b_cce, int b_al);
    int a_span = 1 << a_al;
    int b_span = 1 << b_al;
    return (a_cce >= b_cce && a_cce + a_span <= b_cce + b_span) || (b_cce >= a_cce && b_cce + b_span <= a_cce + a_span);
  endfunction

  function automatic string describe(int serving_cell, int frame, int slot, int symbol, int set, int al, int cce,
                                     int rnti, int size);
    return $sformatf("cell %0d frame %0d slot %0d symbol %0d set %0d AL %0d CCE %0d type %0d size %0d",
                     serving_cell, frame, slot, symbol, set, 1 << al, cce, rnti, size);
  endfunction

  // every transmitted DCI found once with its fields, every other result an alias of one
  task automatic check_results(output int found, output int aliases);
    bit used[MaxDcis];
    found = 0;
    aliases = 0;
    if (result_count > MaxDcis) fail($sformatf("%0d results, more than the bench stores", result_count));
    for (int r = 0; r < MaxDcis; r++) used[r] = 0;
    for (int e = 0; e < expected_count; e++) begin
      int hit = -1;
      for (int r = 0; r < result_count && r < MaxDcis && hit < 0; r++) begin
        logic [63:0] h = result_header[r];
        if (!used[r] && h[1:0] == expected_cell[e] && h[11:2] == expected_frame[e] && h[18:12] == expected_slot[e] &&
            h[22:19] == expected_symbol[e] && h[31:29] == expected_al[e] && h[39:32] == expected_cce[e])
          hit = r;
      end
      if (hit < 0) begin
        fail({"missed ", describe(expected_cell[e], expected_frame[e], expected_slot[e], expected_symbol[e],
                                  expected_set[e], expected_al[e], expected_cce[e], expected_rnti[e],
                                  expected_size[e])});
      end else begin
        logic [63:0] h = result_header[hit];
        logic [PayloadW-1:0] mask = (PayloadW'(1) << expected_size[e]) - 1;
        used[hit] = 1;
        found++;
        if (h[28:23] != expected_set[e] || h[42:40] != expected_rnti[e] || h[50:43] != expected_size[e] ||
            result_payload[hit] != (expected_payload[e] & mask))
          fail({"found ", describe(h[1:0], h[11:2], h[18:12], h[22:19], h[28:23], h[31:29], h[39:32], h[42:40],
                                   h[50:43]), $sformatf(" payload %0h, transmitted ", result_payload[hit]),
                describe(expected_cell[e], expected_frame[e], expected_slot[e], expected_symbol[e],
                         expected_set[e], expected_al[e], expected_cce[e], expected_rnti[e], expected_size[e]),
                $sformatf(" payload %0h", expected_payload[e])});
      end
    end

    // A smaller candidate inside a repeated codeword, or a larger one around it,
    // decodes the same DCI, so such a result is no error.
    for (int r = 0; r < result_count && r < MaxDcis; r++) begin
      logic [63:0] h = result_header[r];
      bit alias_hit = 0;
      if (used[r]) continue;
      for (int e = 0; e < expected_count; e++)
        if (h[1:0] == expected_cell[e] && h[11:2] == expected_frame[e] && h[18:12] == expected_slot[e] &&
            h[22:19] == expected_symbol[e] && result_payload[r] == expected_payload[e] &&
            nested(h[39:32], h[31:29], expected_cce[e], expected_al[e]))
          alias_hit = 1;
      if (alias_hit) aliases++;
      else
        fail({"unexpected result ", describe(h[1:0], h[11:2], h[18:12], h[22:19], h[28:23], h[31:29], h[39:32],
                                               h[42:40], h[50:43]), $sformatf(" payload %0h", result_payload[r])});
    end
  endtask

  // command loop
  initial begin
    int fd;
    int code;
    string word;
    string target;
    string operation;
    string dump_path;
    logic [31:0] address;
    logic [31:0] data;
    logic [31:0] mask;
    logic [31:0] read_data;
    logic [31:0] tuser;
    logic [`KPD_CEQ_RE_TDATA_W-1:0] tdata;
    logic [PayloadW-1:0] payload;
    int tlast;
    int count;
    int frame[4];
    int slot[4];
    int bwp[4];
    int fields[9];
    bit error;
    bit ended = 0;
    int found;
    int aliases;

    if (!$value$plusargs("case=%s", case_path)) $fatal(1, "tb_chain needs +case=FILE");
    void'($value$plusargs("watchdog=%d", watchdog));
    if ($value$plusargs("llr_dump=%s", dump_path)) dump_fd = $fopen(dump_path, "w");
    fd = $fopen(case_path, "r");
    if (fd == 0) begin
      $display("FAIL tb_chain %s: cannot open the case file", case_path);
      $fatal(1, "no case file");
    end

    repeat (8) @(negedge clk);
    rst_n = 1'b1;
    @(negedge clk);

    while (!ended) begin
      code = $fscanf(fd, "%s", word);
      if (code != 1) begin
        fail("case file ends without 'end'");
        break;
      end
      if (word != "re") re_tvalid = 1'b0;
      if (word == "case") begin
        code = $fscanf(fd, "%s", case_name);
      end else if (word == "seed") begin
        code = $fscanf(fd, "%d", count);
      end else if (word == "capb" || word == "kapb") begin
        target = word;
        code = $fscanf(fd, "%s %h %h", operation, address, data);
        mask = 32'hFFFFFFFF;
        if (operation == "r") code = $fscanf(fd, "%h", mask);
        if (target == "capb") ceq_apb(operation == "w", address, data, read_data, error);
        else engine_apb(operation == "w", address, data, read_data, error);
        if (error) fail($sformatf("%s %s 0x%0x answered with pslverr", target, operation, address));
        if (operation == "r" && (read_data & mask) != (data & mask))
          fail($sformatf("%s read of 0x%0x gave 0x%08x, expected 0x%08x under mask 0x%08x", target, address,
                         read_data, data, mask));
      end else if (word == "re") begin
        code = $fscanf(fd, "%h %d %h", tuser, tlast, tdata);
        if (code != 3) fail("malformed re line");
        send_re(tuser, tlast != 0, tdata);
      end else if (word == "tick") begin
        code = $fscanf(fd, "%h", mask);
        for (int c = 0; c < 4; c++) code = $fscanf(fd, "%d %d %d", frame[c], slot[c], bwp[c]);
        tick(mask[3:0], frame, slot, bwp);
      end else if (word == "gap") begin
        code = $fscanf(fd, "%d", count);
        repeat (count) @(negedge clk);
      end else if (word == "cidle") begin
        // wait for the copies and scale recomputes of the setup
        do ceq_apb(0, `KPD_CEQ_REG_STATUS, 0, read_data, error); while (read_data[11:4] != 0 && cycle < watchdog);
      end else if (word == "dci") begin
        code = $fscanf(fd, "%d %d %d %d %d %d %d %d %d %h", fields[0], fields[1], fields[2], fields[3], fields[4],
                       fields[5], fields[6], fields[7], fields[8], payload);
        if (code != 10 || expected_count >= MaxDcis) fail("malformed or too many dci lines");
        else begin
          expected_cell[expected_count] = fields[0];
          expected_frame[expected_count] = fields[1];
          expected_slot[expected_count] = fields[2];
          expected_symbol[expected_count] = fields[3];
          expected_set[expected_count] = fields[4];
          expected_al[expected_count] = fields[5];
          expected_cce[expected_count] = fields[6];
          expected_rnti[expected_count] = fields[7];
          expected_size[expected_count] = fields[8];
          expected_payload[expected_count] = payload;
          expected_count++;
        end
      end else if (word == "drain") begin
        drain();
      end else if (word == "end") begin
        ended = 1;
      end else begin
        fail({"unknown case line '", word, "'"});
        break;
      end
    end
    re_tvalid = 1'b0;
    $fclose(fd);
    if (dump_fd != 0) $fclose(dump_fd);

    check_results(found, aliases);
    $display("tb_chain %s: %0d cycles, %0d RE beats (%0d stalled cycles), %0d LLR beats (%0d stalled cycles)",
             case_name, cycle, re_beats, re_stalls, llr_beats, llr_stalls);
    if (expected_count == 0) fail("the case transmits no DCI");
    if (llr_beats == 0) fail("no LLR beat reached the engine");
    if (errors == 0) begin
      $display("PASS tb_chain %s: %0d of %0d DCIs found, %0d aliases, no unexpected result", case_name, found,
               expected_count, aliases);
      $finish;
    end else begin
      $display("FAIL tb_chain %s: %0d errors, %0d of %0d DCIs found, %0d results", case_name, errors, found,
               expected_count, result_count);
      $fatal(1, "tb_chain failed");
    end
  end

endmodule
