// kpd_ldpc_core against the bit-true model, CB by CB
`timescale 1ns / 1ps
`include "kpd_ldpc_defs.vh"

module tb_ldpc_core_model;

  localparam int WordBits = `KPD_LDPC_LLR_W * `KPD_LDPC_BEAT_LLRS;
  localparam int LoadWords = `KPD_LDPC_LOAD_WORDS;
  localparam int BufferWords = (1 << `KPD_LDPC_WORD_W) + LoadWords;
  localparam int HdBits = `KPD_LDPC_HD_W;
  localparam int MaxGroups = 64;
  localparam int ReportBits = 8;
  localparam int KprimeMax = 8448;

  // hold modes of the vectors
  localparam int HoldQuick = 0;
  localparam int HoldOverlap = 1;
  localparam int HoldSlow = 2;

  // cycles allowed for the next CB's take and last load during an overlap hold
  localparam int TakeLimit = 5000;
  localparam int LoadLimit = 20000;

  // A CB counts towards the cycle figures when the previous result was released at most this
  // many cycles after its first load, which is less than any decode takes.
  localparam int FreeMargin = 100;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #1 clk = ~clk;

  logic                            cb_valid;
  wire                             cb_ready;
  logic [   `KPD_LDPC_CBP_W-1:0]   cb_params;
  wire                             ld_en;
  wire  [  `KPD_LDPC_WORD_W-1:0]   ld_word;
  logic [  `KPD_LDPC_LOAD_W-1:0]   ld_data;
  wire                             ld_done;
  wire                             hd_valid;
  wire  [   `KPD_LDPC_SEQ_W-1:0]   hd_seq;
  wire  [  `KPD_LDPC_ITER_W-1:0]   hd_iters;
  logic                            hd_rd_en;
  logic [`KPD_LDPC_HD_ADDR_W-1:0]  hd_rd_addr;
  wire  [    `KPD_LDPC_HD_W-1:0]   hd_rd_data;
  logic                            hd_release;

  kpd_ldpc_core u_core (
      .clk       (clk),
      .rst_n     (rst_n),
      .cb_valid  (cb_valid),
      .cb_ready  (cb_ready),
      .cb_params (cb_params),
      .ld_en     (ld_en),
      .ld_word   (ld_word),
      .ld_data   (ld_data),
      .ld_done   (ld_done),
      .hd_valid  (hd_valid),
      .hd_seq    (hd_seq),
      .hd_iters  (hd_iters),
      .hd_rd_en  (hd_rd_en),
      .hd_rd_addr(hd_rd_addr),
      .hd_rd_data(hd_rd_data),
      .hd_release(hd_release)
  );

  // vectors
  int                         group_total;
  int                         cb_total;
  string                      group_name       [MaxGroups];
  int                         group_first      [MaxGroups];
  int                         group_size       [MaxGroups];
  logic [`KPD_LDPC_CBP_W-1:0] cb_param         [];
  int                         cb_words         [];
  int                         cb_iters         [];
  int                         cb_gap           [];
  int                         cb_hold          [];
  int                         cb_hold_cycles   [];
  int                         cb_limit         [];
  int                         cb_group         [];
  int                         cb_image_at      [];
  int                         cb_hd_at         [];
  logic [       WordBits-1:0] image            [];
  logic [         HdBits-1:0] hd_expected      [];

  // Every field is read into a plain variable first, because the simulator's $fscanf leaves
  // elements of dynamic arrays unchanged.
  task automatic read_vectors(input string path);
    int fd;
    int fields;
    int image_total;
    int hd_total;
    int image_at;
    int hd_at;
    int index;
    int count;
    string name;
    logic [`KPD_LDPC_CBP_W-1:0] param;
    int value[6];
    logic [WordBits-1:0] word;
    logic [HdBits-1:0] line;

    fd = $fopen(path, "r");
    if (fd == 0) $fatal(1, "FAIL vectors: cannot open %s", path);
    fields = $fscanf(fd, "%d %d %d %d", group_total, cb_total, image_total, hd_total);
    if (fields != 4 || group_total > MaxGroups) $fatal(1, "FAIL vectors: bad header in %s", path);
    cb_param = new[cb_total];
    cb_words = new[cb_total];
    cb_iters = new[cb_total];
    cb_gap = new[cb_total];
    cb_hold = new[cb_total];
    cb_hold_cycles = new[cb_total];
    cb_limit = new[cb_total];
    cb_group = new[cb_total];
    cb_image_at = new[cb_total];
    cb_hd_at = new[cb_total];
    image = new[image_total];
    hd_expected = new[hd_total];

    image_at = 0;
    hd_at = 0;
    index = 0;
    for (int g = 0; g < group_total; g++) begin
      fields = $fscanf(fd, " group %s %d", name, count);
      if (fields != 2) $fatal(1, "FAIL vectors: bad group line %0d", g);
      group_name[g] = name;
      group_first[g] = index;
      group_size[g] = count;
      for (int c = 0; c < count; c++) begin
        fields = $fscanf(fd, " cb %h %d %d %d %d %d %d", param, value[0], value[1], value[2], value[3], value[4],
                         value[5]);
        if (fields != 7 || index >= cb_total) $fatal(1, "FAIL vectors: bad CB line, CB %0d", index);
        cb_param[index] = param;
        cb_words[index] = value[0];
        cb_iters[index] = value[1];
        cb_gap[index] = value[2];
        cb_hold[index] = value[3];
        cb_hold_cycles[index] = value[4];
        cb_limit[index] = value[5];
        cb_group[index] = g;
        cb_image_at[index] = image_at;
        cb_hd_at[index] = hd_at;
        if (image_at + cb_words[index] > image_total || hd_at + hd_lines(index) > hd_total)
          $fatal(1, "FAIL vectors: CB %0d runs past the header's counts", index);
        for (int w = 0; w < cb_words[index]; w++) begin
          if ($fscanf(fd, "%h", word) != 1) $fatal(1, "FAIL vectors: short image, CB %0d", index);
          image[image_at] = word;
          image_at++;
        end
        for (int a = 0; a < hd_lines(index); a++) begin
          if ($fscanf(fd, "%h", line) != 1) $fatal(1, "FAIL vectors: short result, CB %0d", index);
          hd_expected[hd_at] = line;
          hd_at++;
        end
        index++;
      end
    end
    if (index != cb_total || image_at != image_total || hd_at != hd_total || $fscanf(fd, "%h", line) == 1)
      $fatal(1, "FAIL vectors: counts differ from the header");
    $fclose(fd);
  endtask

  // CB parameter fields
  function automatic int param_kprime(input int index);
    return int'(cb_param[index][`KPD_LDPC_P_KPRIME]);
  endfunction

  function automatic int hd_lines(input int index);
    return (param_kprime(index) + HdBits - 1) / HdBits;
  endfunction

  function automatic logic [`KPD_LDPC_SEQ_W-1:0] param_seq(input int index);
    return cb_param[index][`KPD_LDPC_P_SEQ];
  endfunction

  function automatic string describe(input int index);
    logic [`KPD_LDPC_CBP_W-1:0] p;
    p = cb_param[index];
    return $sformatf("bg=%0d zc=%0d ils=%0d kp=%0d f=%0d ncbc=%0d lc=%0d w=%0d r=%0d max_iter=%0d et=%0d seq=%0d",
                     p[`KPD_LDPC_P_BG] ? 2 : 1, p[`KPD_LDPC_P_ZC], p[`KPD_LDPC_P_ILS], p[`KPD_LDPC_P_KPRIME],
                     p[`KPD_LDPC_P_FILLER], p[`KPD_LDPC_P_NCBC], p[`KPD_LDPC_P_COMB_LEN], cb_words[index],
                     p[`KPD_LDPC_P_ROWS], p[`KPD_LDPC_P_MAX_ITER], p[`KPD_LDPC_P_ET], p[`KPD_LDPC_P_SEQ]);
  endfunction

  function automatic logic [WordBits-1:0] garbage_word();
    logic [WordBits-1:0] word;
    for (int k = 0; k < WordBits / 32; k++) word[32*k+:32] = $urandom;
    return word;
  endfunction

  // run state
  int   cycle = 0;
  int   offer_index;
  int   taken_count;
  int   loaded_count;
  int   loading_cb;
  logic loading;
  int   first_load     [];
  int   take_cycle     [];
  int   release_cycle  [];
  int   bit_errors     [];
  int   first_bad_bit  [];
  logic [ReportBits-1:0] bad_expected [];
  logic [ReportBits-1:0] bad_seen [];
  int   protocol_errors;
  int   reread_changes [];
  logic [KprimeMax-1:0] first_seen [];
  int   cb_failed      [];
  string cb_reason     [];

  always @(posedge clk) cycle <= cycle + 1;

  // +trace prints every interface event
  bit   trace;
  logic hd_valid_last;

  initial trace = $test$plusargs("trace");

  always @(posedge clk) begin
    if (trace && rst_n) begin
      if (cb_valid && cb_ready) $display("TRACE %0d take CB %0d", cycle, offer_index);
      if (ld_en) $display("TRACE %0d ld_en word %0d", cycle, ld_word);
      if (ld_done) $display("TRACE %0d ld_done", cycle);
      if (hd_release) $display("TRACE %0d hd_release", cycle);
      if (hd_valid && !hd_valid_last) $display("TRACE %0d hd_valid seq %0d iters %0d", cycle, hd_seq, hd_iters);
    end
    hd_valid_last <= hd_valid;
  end

  task automatic protocol_error(input string text);
    protocol_errors++;
    $display("ERROR cycle %0d: %s", cycle, text);
  endtask

  // CB buffer
  // The buffer is filled at the take. Words at and past W hold garbage, and so does ld_data in
  // every cycle that returns no request, so a load sampled at the wrong time cannot pass.
  logic [WordBits-1:0] buffer_word[BufferWords];
  logic [`KPD_LDPC_LOAD_W-1:0] load_stage;
  logic [`KPD_LDPC_LOAD_W-1:0] load_data;

  always @(posedge clk) begin
    if (!rst_n) begin
      loading <= 1'b0;
    end else begin
      if (cb_valid && cb_ready) begin
        if (loading) protocol_error($sformatf("CB %0d taken before ld_done of CB %0d", offer_index, loading_cb));
        loading <= 1'b1;
        loading_cb = offer_index;
        take_cycle[offer_index] = cycle;
        for (int w = 0; w < BufferWords; w++)
          buffer_word[w] = (w < cb_words[offer_index]) ? image[cb_image_at[offer_index]+w] : garbage_word();
      end
      if (ld_en) begin
        if (!loading) protocol_error("ld_en outside a CB load");
        else if (first_load[loading_cb] < 0) first_load[loading_cb] = cycle;
      end
      if (ld_done) begin
        if (!loading) protocol_error("ld_done outside a CB load");
        if (ld_en) protocol_error("ld_en with ld_done");
        loading <= 1'b0;
        loaded_count++;
      end
    end
    for (int k = 0; k < LoadWords; k++)
      load_stage[WordBits*k+:WordBits] <= ld_en ? buffer_word[int'(ld_word)+k] : garbage_word();
    load_data <= load_stage;
    if (ld_done) for (int w = 0; w < BufferWords; w++) buffer_word[w] = garbage_word();
  end

  assign ld_data = load_data;

  // hard-decision reads, compared one cycle after the request
  logic                           read_pending;
  logic [`KPD_LDPC_HD_ADDR_W-1:0] read_addr;
  int                             read_cb;
  int                             reading_cb;
  bit                             read_again;
  bit                             reading_again;

  always @(posedge clk) begin
    read_pending <= rst_n && hd_rd_en;
    read_addr <= hd_rd_addr;
    read_cb <= reading_cb;
    read_again <= reading_again;
    if (hd_rd_en && !hd_valid) protocol_error("testbench reads without hd_valid");
    if (read_pending) compare_line(read_cb, int'(read_addr), hd_rd_data, read_again);
  end

  task automatic compare_line(input int index, input int addr, input logic [HdBits-1:0] seen, input bit again);
    logic [HdBits-1:0] expected;
    int bit_index;
    expected = hd_expected[cb_hd_at[index]+addr];
    for (int b = 0; b < HdBits; b++) begin
      bit_index = HdBits * addr + b;
      if (again) begin
        if (bit_index < param_kprime(index) && seen[b] !== first_seen[index][bit_index]) reread_changes[index]++;
      end else if (bit_index < param_kprime(index)) begin
        first_seen[index][bit_index] = seen[b];
      end
      if (!again && bit_index < param_kprime(index) && seen[b] !== expected[b]) begin
        if (bit_errors[index] == 0 || bit_index < first_bad_bit[index]) begin
          first_bad_bit[index] = bit_index;
          for (int k = 0; k < ReportBits; k++) begin
            bad_expected[index][k] = (b + k < HdBits) ? expected[b+k] : 1'bx;
            bad_seen[index][k] = (b + k < HdBits) ? seen[b+k] : 1'bx;
          end
        end
        bit_errors[index]++;
      end
    end
  endtask

  // result held: stable hd_valid, hd_seq and hd_iters until the release
  logic                          holding;
  logic [ `KPD_LDPC_SEQ_W-1:0]   held_seq;
  logic [`KPD_LDPC_ITER_W-1:0]   held_iters;
  int                            held_cb;
  logic                          held_changed;

  always @(posedge clk) begin
    if (rst_n && holding && !held_changed && !(hd_valid && hd_seq == held_seq && hd_iters == held_iters)) begin
      held_changed = 1'b1;
      fail_cb(held_cb, $sformatf("held result changed at cycle %0d (hd_valid %0b, hd_seq %0d, hd_iters %0d)",
                                 cycle, hd_valid, hd_seq, hd_iters));
    end
  end

  task automatic fail_cb(input int index, input string reason);
    if (cb_failed[index] == 0) cb_reason[index] = reason;
    else cb_reason[index] = {cb_reason[index], "\n  ", reason};
    cb_failed[index]++;
  endtask

  // feeder
  // The testbench drives and samples at the falling edge, so every value it reads has settled
  // and every value it drives is stable at the rising edge. A watchdog reset moves feed_next to
  // the next group and bumps the generation, which drops an offer in progress.
  int feed_next;
  int generation;

  task automatic feed();
    int i;
    int offered;
    forever begin
      while (!rst_n || feed_next >= cb_total) @(negedge clk);
      i = feed_next;
      offered = generation;
      repeat (cb_gap[i]) @(negedge clk);
      if (offered == generation && rst_n) begin
        offer_index = i;
        cb_valid = 1'b1;
        cb_params = cb_param[i];
        if (trace) $display("TRACE %0d offer CB %0d", cycle, i);
        while (!cb_ready && offered == generation) @(negedge clk);
        @(negedge clk);
        cb_valid = 1'b0;
        cb_params = {$urandom, $urandom, $urandom};
        if (offered == generation) begin
          taken_count = i + 1;
          feed_next = i + 1;
        end else if (trace) begin
          $display("TRACE %0d offer of CB %0d dropped", cycle, i);
        end
      end
    end
  endtask

  // one read pass over the result, with gaps between requests when slow
  task automatic read_result(input int index, input bit slow, input bit again);
    reading_cb = index;
    reading_again = again;
    for (int a = 0; a < hd_lines(index); a++) begin
      hd_rd_en = 1'b1;
      hd_rd_addr = a[`KPD_LDPC_HD_ADDR_W-1:0];
      @(negedge clk);
      if (slow && $urandom_range(3) == 0) begin
        hd_rd_en = 1'b0;
        repeat ($urandom_range(4, 1)) @(negedge clk);
      end
    end
    hd_rd_en = 1'b0;
    hd_rd_addr = $urandom;
    repeat (2) @(negedge clk);
  endtask

  task automatic wait_cycles(input int count);
    repeat (count) @(negedge clk);
  endtask

  // collector
  int  unobstructed[MaxGroups][$];
  int  after_release[$];
  bit  group_failed[MaxGroups];

  task automatic collect();
    int start;
    int seen_iters;
    int cycles;
    int hold;
    int waited;
    bit clear_start;
    int g;
    string note;
    string verdict;

    for (int i = 0; i < cb_total; i++) begin
      g = cb_group[i];

      // result of CB i, timed from the later of its take and the previous release
      @(negedge clk);
      waited = 0;
      while (!(hd_valid && hd_seq == param_seq(i))) begin
        if (taken_count > i) begin
          start = take_cycle[i];
          if (i > 0 && release_cycle[i-1] > start) start = release_cycle[i-1];
          if (cycle - start > cb_limit[i]) begin
            fail_cb(i, $sformatf("watchdog: no result %0d cycles after the take or the previous release",
                                 cb_limit[i]));
            break;
          end
        end else if (++waited > cb_limit[i]) begin
          fail_cb(i, $sformatf("watchdog: CB not taken within %0d cycles", cb_limit[i]));
          break;
        end
        @(negedge clk);
      end
      if (cb_failed[i] != 0) begin
        stop_group(i);
        i = group_first[g] + group_size[g] - 1;
        continue;
      end
      cycles = cycle - first_load[i];
      clear_start = (i == 0) || (release_cycle[i-1] <= first_load[i] + FreeMargin);
      if (i > 0 && cb_hold[i-1] == HoldOverlap) after_release.push_back(cycle - release_cycle[i-1]);
      seen_iters = int'(hd_iters);
      if (seen_iters != cb_iters[i])
        fail_cb(i, $sformatf("hd_iters %0d, model %0d", seen_iters, cb_iters[i]));

      held_changed = 1'b0;
      holding = 1'b1;
      held_seq = hd_seq;
      held_iters = hd_iters;
      held_cb = i;
      hold = cb_hold[i];
      read_result(i, hold == HoldSlow, 1'b0);

      if (hold == HoldOverlap) begin
        waited = 0;
        while (taken_count <= i + 1 && waited < TakeLimit) begin
          @(negedge clk);
          waited++;
        end
        if (taken_count <= i + 1) begin
          fail_cb(i, $sformatf("core takes no CB within %0d cycles while its result is held", TakeLimit));
        end else begin
          waited = 0;
          while (loaded_count <= i + 1 && waited < LoadLimit) begin
            @(negedge clk);
            waited++;
          end
          if (loaded_count <= i + 1)
            fail_cb(i, $sformatf("next CB not loaded within %0d cycles while the result is held", LoadLimit));
        end
        wait_cycles(cb_hold_cycles[i]);
        read_result(i, 1'b0, 1'b1);
      end else if (hold == HoldSlow) begin
        wait_cycles(cb_hold_cycles[i]);
        read_result(i, 1'b1, 1'b1);
      end else begin
        wait_cycles($urandom_range(3));
      end

      holding = 1'b0;
      hd_release = 1'b1;
      @(negedge clk);
      hd_release = 1'b0;
      release_cycle[i] = cycle;

      if (reread_changes[i] != 0)
        fail_cb(i, $sformatf("%0d bits changed between the first read and the read before the release",
                             reread_changes[i]));
      if (bit_errors[i] != 0)
        fail_cb(i, $sformatf("%0d of %0d bits differ, first at bit %0d: model %b, core %b (bits %0d upwards, lsb first)",
                             bit_errors[i], param_kprime(i), first_bad_bit[i], reverse_bits(bad_expected[i]),
                             reverse_bits(bad_seen[i]), first_bad_bit[i]));
      if (clear_start) note = "";
      else note = " (previous result held)";
      if (cb_failed[i] != 0) verdict = "MISMATCH";
      else verdict = "ok";
      $display("CB %s %0d %s iters %0d/%0d cycles %0d%s %s", group_name[g], i - group_first[g], describe(i),
               seen_iters, cb_iters[i], cycles, note, verdict);
      if (cb_failed[i] != 0) begin
        $display("  %s", cb_reason[i]);
        group_failed[g] = 1;
      end else if (clear_start) begin
        unobstructed[g].push_back(cycles);
      end
      if (i == group_first[g] + group_size[g] - 1) report_group(g);
    end
  endtask

  // The core is reset after a watchdog, and the run goes on with the next group.
  task automatic stop_group(input int index);
    int g;
    int next;
    g = cb_group[index];
    $display("CB %s %0d %s MISMATCH\n  %s", group_name[g], index - group_first[g], describe(index),
             cb_reason[index]);
    $display("  %0d CBs of the group not run, core reset", group_first[g] + group_size[g] - 1 - index);
    group_failed[g] = 1;
    generation++;
    feed_next = cb_total;
    holding = 1'b0;
    rst_n = 1'b0;
    hd_rd_en = 1'b0;
    hd_release = 1'b0;
    repeat (8) @(negedge clk);
    rst_n = 1'b1;

    // The feeder starts an edge after the reset ends, so that it never reads a cb_ready that
    // has not yet seen rst_n rise.
    @(negedge clk);
    next = group_first[g] + group_size[g];
    taken_count = next;
    loaded_count = next;
    if (next > 0) release_cycle[next-1] = cycle;
    feed_next = next;
    repeat (4) @(negedge clk);
    report_group(g);
  endtask

  function automatic logic [ReportBits-1:0] reverse_bits(input logic [ReportBits-1:0] value);
    for (int k = 0; k < ReportBits; k++) reverse_bits[k] = value[ReportBits-1-k];
  endfunction

  task automatic report_group(input int g);
    int low;
    int high;
    longint sum;
    if (unobstructed[g].size() != 0) begin
      low = unobstructed[g][0];
      high = low;
      sum = 0;
      foreach (unobstructed[g][k]) begin
        if (unobstructed[g][k] < low) low = unobstructed[g][k];
        if (unobstructed[g][k] > high) high = unobstructed[g][k];
        sum += unobstructed[g][k];
      end
      $display("CYCLES %s: %0d CBs not held up by the previous result, first ld_en to hd_valid min %0d mean %0d max %0d",
               group_name[g], unobstructed[g].size(), low, sum / unobstructed[g].size(), high);
    end
    $display("%s %s", group_failed[g] ? "FAIL" : "PASS", group_name[g]);
  endtask

  initial begin
    string path;
    int failed;

    if (!$value$plusargs("vectors=%s", path)) $fatal(1, "FAIL vectors: no +vectors=FILE");
    read_vectors(path);
    first_load = new[cb_total];
    take_cycle = new[cb_total];
    release_cycle = new[cb_total];
    bit_errors = new[cb_total];
    first_bad_bit = new[cb_total];
    bad_expected = new[cb_total];
    bad_seen = new[cb_total];
    cb_failed = new[cb_total];
    cb_reason = new[cb_total];
    reread_changes = new[cb_total];
    first_seen = new[cb_total];
    foreach (first_load[i]) begin
      first_load[i] = -1;
      take_cycle[i] = 0;
      release_cycle[i] = 0;
    end
    taken_count = 0;
    loaded_count = 0;
    loading_cb = 0;
    offer_index = 0;
    protocol_errors = 0;
    holding = 1'b0;
    reading_cb = 0;
    reading_again = 1'b0;
    feed_next = 0;
    generation = 0;

    cb_valid = 1'b0;
    cb_params = '0;
    hd_rd_en = 1'b0;
    hd_rd_addr = '0;
    hd_release = 1'b0;
    repeat (8) @(negedge clk);
    rst_n = 1'b1;
    repeat (4) @(negedge clk);

    fork
      feed();
    join_none
    collect();

    if (after_release.size() != 0) begin
      int low;
      int high;
      low = after_release[0];
      high = low;
      foreach (after_release[k]) begin
        if (after_release[k] < low) low = after_release[k];
        if (after_release[k] > high) high = after_release[k];
      end
      $display("OVERLAP %0d held results, next hd_valid %0d to %0d cycles after the release",
               after_release.size(), low, high);
    end
    if (protocol_errors != 0) $display("FAIL protocol: %0d interface errors", protocol_errors);
    failed = protocol_errors;
    for (int g = 0; g < group_total; g++) failed += group_failed[g];
    if (failed != 0) $fatal(1, "FAIL tb_ldpc_core_model: %0d failures", failed);
    $display("PASS tb_ldpc_core_model: %0d CBs in %0d groups", cb_total, group_total);
    $finish;
  end

endmodule
