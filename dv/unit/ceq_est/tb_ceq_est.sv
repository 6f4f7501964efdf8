// Unit testbench of kpd_ceq_est: drives est_model.py streams and logs outputs
`timescale 1ns / 1ps
`include "kpd_ceq_defs.vh"

module tb_ceq_est;

  localparam MAX_TOKENS = 32768;
  localparam LATENCY = `KPD_CEQ_DMRS_LATENCY;
  localparam DRAIN = 200;
  localparam WATCHDOG = 2000000;
  localparam FLAGS_W = 38;
  localparam FLAG_MARKER = 37;

  reg clk = 1'b0;
  reg rst_n = 1'b0;

  always #1.111 clk = ~clk;

  // DUT inputs
  reg                              grp_valid = 1'b0;
  reg                              grp_marker = 1'b0;
  reg                              grp_zero_valid = 1'b0;
  reg  [      `KPD_CEQ_CELL_W-1:0] grp_cell = 0;
  reg  [      `KPD_CEQ_SLOT_W-1:0] grp_slot = 0;
  reg  [       `KPD_CEQ_SYM_W-1:0] grp_symbol = 0;
  reg  [       `KPD_CEQ_PRB_W-1:0] grp_prb = 0;
  reg  [     `KPD_CEQ_GROUP_W-1:0] grp_group = 0;
  reg  [  `KPD_CEQ_RE_TDATA_W-1:0] grp_data = 0;
  reg                              grp_run_start = 1'b0;
  reg                              grp_unit_start = 1'b0;
  reg                              grp_unit_end = 1'b0;
  reg                              grp_run_end = 1'b0;
  reg                              grp_adjacent = 1'b0;
  reg                              grp_tlast = 1'b0;
  reg  [                      1:0] grp_antennas = 0;
  reg  [                      1:0] grp_width = 0;
  reg  [    `KPD_CEQ_CREDIT_W-1:0] grp_credit = 0;
  reg  [     `KPD_CEQ_SCALE_W-1:0] grp_scale_mant = 0;
  reg  [     `KPD_CEQ_SHIFT_W-1:0] grp_scale_shift = 0;
  wire                             ref_valid;
  wire [    `KPD_CEQ_REF_BITS-1:0] ref_bits;

  // DUT outputs
  wire                             est_valid;
  wire                             est_marker;
  wire                             est_zero_valid;
  wire [      `KPD_CEQ_CELL_W-1:0] est_cell;
  wire [      `KPD_CEQ_SLOT_W-1:0] est_slot;
  wire [       `KPD_CEQ_SYM_W-1:0] est_symbol;
  wire [       `KPD_CEQ_PRB_W-1:0] est_prb;
  wire [     `KPD_CEQ_GROUP_W-1:0] est_group;
  wire                             est_run_start;
  wire                             est_run_end;
  wire                             est_adjacent;
  wire                             est_tlast;
  wire [                      1:0] est_antennas;
  wire [    `KPD_CEQ_CREDIT_W-1:0] est_credit;
  wire [     `KPD_CEQ_SCALE_W-1:0] est_scale_mant;
  wire [     `KPD_CEQ_SHIFT_W-1:0] est_scale_shift;
  wire [   `KPD_CEQ_PAYLOAD_W-1:0] est_payload;
  wire [   `KPD_CEQ_PAYLOAD_W-1:0] est_channel;
  wire                             noise_valid;
  wire [      `KPD_CEQ_CELL_W-1:0] noise_cell;
  wire [  `KPD_CEQ_GROUP_SQ_W-1:0] noise_sum;
  wire [                      2:0] noise_count;
  wire                             noise_close;

  kpd_ceq_est dut (
      .clk           (clk),
      .rst_n         (rst_n),
      .grp_valid     (grp_valid),
      .grp_marker    (grp_marker),
      .grp_zero_valid(grp_zero_valid),
      .grp_cell      (grp_cell),
      .grp_slot      (grp_slot),
      .grp_symbol    (grp_symbol),
      .grp_prb       (grp_prb),
      .grp_group     (grp_group),
      .grp_data      (grp_data),
      .grp_run_start (grp_run_start),
      .grp_unit_start(grp_unit_start),
      .grp_unit_end  (grp_unit_end),
      .grp_run_end   (grp_run_end),
      .grp_adjacent  (grp_adjacent),
      .grp_tlast     (grp_tlast),
      .grp_antennas  (grp_antennas),
      .grp_width     (grp_width),
      .grp_credit    (grp_credit),
      .grp_scale_mant (grp_scale_mant),
      .grp_scale_shift(grp_scale_shift),
      .ref_valid     (ref_valid),
      .ref_bits      (ref_bits),
      .est_valid     (est_valid),
      .est_marker    (est_marker),
      .est_zero_valid(est_zero_valid),
      .est_cell      (est_cell),
      .est_slot      (est_slot),
      .est_symbol    (est_symbol),
      .est_prb       (est_prb),
      .est_group     (est_group),
      .est_run_start (est_run_start),
      .est_run_end   (est_run_end),
      .est_adjacent  (est_adjacent),
      .est_tlast     (est_tlast),
      .est_antennas  (est_antennas),
      .est_credit    (est_credit),
      .est_scale_mant (est_scale_mant),
      .est_scale_shift(est_scale_shift),
      .est_payload   (est_payload),
      .est_channel   (est_channel),
      .noise_valid   (noise_valid),
      .noise_cell    (noise_cell),
      .noise_sum     (noise_sum),
      .noise_count   (noise_count),
      .noise_close   (noise_close)
  );

  // stimulus, one token a line
  reg [15:0] tok_gap[0:MAX_TOKENS-1];
  reg [FLAGS_W-1:0] tok_flags[0:MAX_TOKENS-1];
  reg [`KPD_CEQ_REF_BITS-1:0] tok_ref[0:MAX_TOKENS-1];
  reg [`KPD_CEQ_SCALE_W+`KPD_CEQ_SHIFT_W-1:0] tok_scale[0:MAX_TOKENS-1];
  reg [`KPD_CEQ_RE_TDATA_W-1:0] tok_data[0:MAX_TOKENS-1];
  integer tok_count;

  string stim_path, log_path;
  integer fd, log_fd, got;
  reg [31:0] f[0:19];
  reg [`KPD_CEQ_RE_TDATA_W-1:0] f_data;

  initial begin
    if (!$value$plusargs("stim=%s", stim_path)) stim_path = "stim.txt";
    if (!$value$plusargs("log=%s", log_path)) log_path = "out.log";
    fd = $fopen(stim_path, "r");
    if (fd == 0) $fatal(1, "cannot open %s", stim_path);
    tok_count = 0;
    got = $fscanf(fd, "%h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h", f[0],
                  f[1], f[2], f[3], f[4], f[5], f[6], f[7], f[8], f[9], f[10], f[11], f[12],
                  f[13], f[14], f[15], f[16], f[17], f[18], f[19], f_data);
    while (got == 21 && tok_count < MAX_TOKENS) begin
      tok_gap[tok_count] = f[0][15:0];
      // marker zero_valid cell slot symbol prb group run_start unit_start unit_end
      // run_end adjacent tlast antennas width credit, then the scale
      tok_flags[tok_count] = {f[1][0], f[2][0], f[3][1:0], f[4][6:0], f[5][3:0], f[6][8:0],
                              f[7][1:0], f[8][0], f[9][0], f[10][0], f[11][0], f[12][0],
                              f[13][0], f[14][1:0], f[15][1:0], f[16][1:0]};
      tok_scale[tok_count] = {f[17][`KPD_CEQ_SCALE_W-1:0], f[18][`KPD_CEQ_SHIFT_W-1:0]};
      tok_ref[tok_count] = f[19][`KPD_CEQ_REF_BITS-1:0];
      tok_data[tok_count] = f_data;
      tok_count = tok_count + 1;
      got = $fscanf(fd, "%h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h",
                    f[0], f[1], f[2], f[3], f[4], f[5], f[6], f[7], f[8], f[9], f[10], f[11],
                    f[12], f[13], f[14], f[15], f[16], f[17], f[18], f[19], f_data);
    end
    $fclose(fd);
    if (tok_count == 0) $fatal(1, "no tokens in %s", stim_path);
    log_fd = $fopen(log_path, "w");
    if (log_fd == 0) $fatal(1, "cannot open %s", log_path);
    $fdisplay(log_fd, "L %0d", LATENCY);
  end

  // ref bits answer group 0 of each PRB exactly LATENCY cycles later
  reg [LATENCY:0] ref_pipe_valid = 0;
  reg [`KPD_CEQ_REF_BITS-1:0] ref_pipe_bits[0:LATENCY];
  integer stage;

  assign ref_valid = ref_pipe_valid[LATENCY];
  assign ref_bits  = ref_pipe_bits[LATENCY];

  integer cycle = 0;
  integer sent = 0;
  integer received = 0;
  integer gap_left = -1;
  integer idle_after = 0;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle == 4) rst_n <= 1'b1;
    grp_valid <= 1'b0;
    ref_pipe_valid <= {ref_pipe_valid[LATENCY-1:0], 1'b0};
    for (stage = LATENCY; stage > 0; stage = stage - 1)
      ref_pipe_bits[stage] <= ref_pipe_bits[stage-1];
    if (rst_n && sent < tok_count) begin
      if (gap_left < 0) gap_left = tok_gap[sent];
      if (gap_left > 0) begin
        gap_left = gap_left - 1;
      end else begin
        grp_valid <= 1'b1;
        {grp_marker, grp_zero_valid, grp_cell, grp_slot, grp_symbol, grp_prb, grp_group,
         grp_run_start, grp_unit_start, grp_unit_end, grp_run_end, grp_adjacent, grp_tlast,
         grp_antennas, grp_width, grp_credit} <= tok_flags[sent];
        {grp_scale_mant, grp_scale_shift} <= tok_scale[sent];
        grp_data <= tok_data[sent];
        if (!tok_flags[sent][FLAG_MARKER] && tok_flags[sent][13:12] == 2'd0) begin
          ref_pipe_valid[0] <= 1'b1;
          ref_pipe_bits[0]  <= tok_ref[sent];
        end
        $fdisplay(log_fd, "I %0d", cycle);
        sent <= sent + 1;
        gap_left = -1;
      end
    end
  end

  // record every output
  always @(posedge clk) begin
    if (rst_n && est_valid) begin
      $fdisplay(log_fd, "T %0d %0h %0h %0h %0h %0h %0h %0h %0h %0h %0h %0h %0h %0h %0h %0h %h %h",
                cycle, est_marker, est_zero_valid, est_cell, est_slot, est_symbol, est_prb,
                est_group, est_run_start, est_run_end, est_adjacent, est_tlast, est_antennas,
                est_credit, est_scale_mant, est_scale_shift, est_payload, est_channel);
      received <= received + 1;
    end
    if (rst_n && (noise_valid || noise_close)) begin
      $fdisplay(log_fd, "N %0d %0h %0h %0h %h %0h", cycle, noise_valid, noise_cell, noise_count,
                noise_sum, noise_close);
    end
    if (sent == tok_count && tok_count > 0) idle_after <= idle_after + 1;
    if (idle_after == DRAIN || cycle > WATCHDOG) begin
      $display("tb_ceq_est: %0d tokens sent, %0d received, %0d cycles", sent, received, cycle);
      $fclose(log_fd);
      if (cycle > WATCHDOG) $fatal(1, "tb_ceq_est: watchdog");
      $finish;
    end
  end

endmodule
