// Scheduler harness: two live contexts, release, issue order, CRC queue and busy
`include "kpd_defs.vh"

module kpd_sched_props (
    input wire                   clk,
    input wire                   rst_n,
    input wire                   desc_wr_en,
    input wire                   snap_wr_en,
    input wire                   s_commit_valid,
    input wire                   commit_pick,
    input wire [            1:0] commit_c,
    input wire [            1:0] commit_s,
    input wire                   prog_valid,
    input wire                   prog_pick,
    input wire                   prog_bound,
    input wire [ `KPD_BUF_W-1:0] prog_buf,
    input wire [ `KPD_SYM_W-1:0] prog_sym,
    input wire                   prog_closed,
    input wire                   m_job_ready,
    input wire                   crcq_full,
    input wire                   verdict_valid,
    input wire                   verdict_pick
);

  // The environment commits only contexts 0 and 1 of cell 0, with up to
  // three decodes in each list. The other 30 contexts stay in reset.
  localparam N_W = 3;

  wire                        s_commit_ready;
  wire                        cancel_valid;
  wire [     `KPD_CELL_W-1:0] cancel_cell;
  wire [      `KPD_CTX_W-1:0] cancel_ctx;
  wire                        m_job_valid;
  wire [     `KPD_DESC_W-1:0] m_job_desc;
  wire [     `KPD_GEOM_W-1:0] m_job_geom;
  wire [     `KPD_CELL_W-1:0] m_job_cell;
  wire [      `KPD_CTX_W-1:0] m_job_ctx;
  wire                        m_job_buf_valid;
  wire [      `KPD_BUF_W-1:0] m_job_buf;
  wire [      `KPD_SEQ_W-1:0] m_job_seq;
  wire                        m_job_last;
  wire                        ctx_release_valid;
  wire [   `KPD_CTX_ID_W-1:0] ctx_release_id;
  wire                        busy;

  kpd_sched u_sched (
      .clk              (clk),
      .rst_n            (rst_n),
      .desc_wr_en       (desc_wr_en),
      .desc_wr_addr     ({`KPD_DESC_ADDR_W{1'b0}}),
      .desc_wr_data     ({`KPD_DESC_W{1'b0}}),
      .snap_wr_en       (snap_wr_en),
      .snap_wr_addr     ({`KPD_SNAP_ADDR_W{1'b0}}),
      .snap_wr_data     (32'd0),
      .s_commit_valid   (s_commit_valid),
      .s_commit_ready   (s_commit_ready),
      .s_commit_cell    ({`KPD_CELL_W{1'b0}}),
      .s_commit_ctx     ({{(`KPD_CTX_W - 1) {1'b0}}, commit_pick}),
      .s_commit_c_count ({5'd0, commit_c}),
      .s_commit_s_count ({5'd0, commit_s}),
      .prog_valid       (prog_valid),
      .prog_cell        ({`KPD_CELL_W{1'b0}}),
      .prog_ctx         ({{(`KPD_CTX_W - 1) {1'b0}}, prog_pick}),
      .prog_bound       (prog_bound),
      .prog_buf         (prog_buf),
      .prog_sym         (prog_sym),
      .prog_closed      (prog_closed),
      .cancel_valid     (cancel_valid),
      .cancel_cell      (cancel_cell),
      .cancel_ctx       (cancel_ctx),
      .m_job_valid      (m_job_valid),
      .m_job_ready      (m_job_ready),
      .m_job_desc       (m_job_desc),
      .m_job_geom       (m_job_geom),
      .m_job_cell       (m_job_cell),
      .m_job_ctx        (m_job_ctx),
      .m_job_buf_valid  (m_job_buf_valid),
      .m_job_buf        (m_job_buf),
      .m_job_seq        (m_job_seq),
      .m_job_last       (m_job_last),
      .crcq_full        (crcq_full),
      .verdict_valid    (verdict_valid),
      .verdict_cell     ({`KPD_CELL_W{1'b0}}),
      .verdict_ctx      ({{(`KPD_CTX_W - 1) {1'b0}}, verdict_pick}),
      .ctx_release_valid(ctx_release_valid),
      .ctx_release_id   (ctx_release_id),
      .busy             (busy)
  );

  // descriptor read of a job
  wire       job_read = u_sched.desc_fire & (u_sched.state_reg == 4'd3);
  wire [5:0] job_entry = u_sched.desc_rd_addr[5:0];
  wire [4:0] job_read_id = u_sched.desc_rd_addr[10:6];

  wire       job_fire = m_job_valid & m_job_ready;
  wire       commit_zero = (commit_c == 2'd0) & (commit_s == 2'd0);
  wire [4:0] job_id = {m_job_cell, m_job_ctx};

  // context life, counted by the harness
  reg [1:0] live;
  reg [1:0] zero;
  reg [1:0] closed_seen;
  reg [N_W-1:0] c_total[0:1];
  reg [N_W-1:0] total[0:1];
  reg [N_W-1:0] issued[0:1];
  reg [N_W-1:0] verdicts[0:1];
  reg [1:0] wait_count[0:1];
  wire [1:0] due;
  wire [1:0] releasing;

  genvar id;
  generate
    for (id = 0; id < 2; id = id + 1) begin : g_ctx
      assign due[id] = live[id] & (zero[id] | (closed_seen[id] & (verdicts[id] == total[id])));
      assign releasing[id] = ctx_release_valid & (ctx_release_id == id);

      always @(posedge clk) begin
        if (!rst_n) begin
          live[id] <= 1'b0;
          zero[id] <= 1'b0;
          closed_seen[id] <= 1'b0;
          issued[id] <= '0;
          verdicts[id] <= '0;
          wait_count[id] <= 2'd0;
        end else begin
          if (releasing[id]) begin
            live[id] <= 1'b0;
            closed_seen[id] <= 1'b0;
          end else begin
            if (s_commit_valid & (commit_pick == id)) begin
              live[id] <= 1'b1;
              zero[id] <= commit_zero;
              c_total[id] <= commit_c;
              total[id] <= commit_c + commit_s;
              issued[id] <= '0;
              verdicts[id] <= '0;
            end
            if (prog_valid & (prog_pick == id) & prog_closed) closed_seen[id] <= 1'b1;
            if (job_fire & (job_id == id)) issued[id] <= issued[id] + 1'b1;
            if (verdict_valid & (verdict_pick == id)) verdicts[id] <= verdicts[id] + 1'b1;
          end
          wait_count[id] <= (due[id] & ~releasing[id]) ? wait_count[id] + 1'b1 : 2'd0;
        end
      end
    end
  endgenerate

  // decodes in flight
  wire [N_W:0] outstanding = (issued[0] - verdicts[0]) + (issued[1] - verdicts[1]);

  // expected entry of the next job: C list upward from 0, then the special list down from 63
  wire [N_W-1:0] read_issued = issued[job_read_id[0]];
  wire [N_W-1:0] read_c_total = c_total[job_read_id[0]];
  wire [5:0] expect_entry = (read_issued < read_c_total) ? {3'd0, read_issued} :
      ~{3'd0, read_issued - read_c_total};

  // the same counts picked by id, for the assertions
  wire verdict_open = issued[verdict_pick] != verdicts[verdict_pick];
  wire release_short = (wait_count[0] == 2'd3) | (wait_count[1] == 2'd3);
  wire job_in_range = issued[job_id[0]] < total[job_id[0]];
  wire release_all_issued = issued[ctx_release_id[0]] == total[ctx_release_id[0]];

  // scheduler state that the helper invariants tie to the harness
  wire [31:0] committed = u_sched.committed_reg;
  wire [31:0] closed = u_sched.closed_reg;
  wire        release_pulse = u_sched.release_valid_reg;
  wire [ 4:0] release_pulse_id = u_sched.release_id_reg;
  wire [ 8:0] rtl_outstanding = u_sched.outstanding_reg;
  wire [ 7:0] rtl_issued_0 = u_sched.issued_reg[0];
  wire [ 7:0] rtl_issued_1 = u_sched.issued_reg[1];
  wire [ 7:0] rtl_c_issued_0 = u_sched.c_issued_reg[0];
  wire [ 7:0] rtl_c_issued_1 = u_sched.c_issued_reg[1];
  wire [ 7:0] rtl_s_issued_0 = u_sched.s_issued_reg[0];
  wire [ 7:0] rtl_s_issued_1 = u_sched.s_issued_reg[1];
  wire [ 7:0] rtl_verdicts_0 = u_sched.verdicts_reg[0];
  wire [ 7:0] rtl_verdicts_1 = u_sched.verdicts_reg[1];
  wire [ 7:0] rtl_total_0 = u_sched.total_reg[0];
  wire [ 7:0] rtl_total_1 = u_sched.total_reg[1];
  wire [ 7:0] rtl_c_count_0 = u_sched.c_count_reg[0];
  wire [ 7:0] rtl_c_count_1 = u_sched.c_count_reg[1];
  wire [ 3:0] rtl_state = u_sched.state_reg;
  wire [ 4:0] rtl_sel = u_sched.sel_reg;
  wire        in_job = (rtl_state >= 4'd3) && (rtl_state <= 4'd11);
  wire [1:0] tracked;
  generate
    for (id = 0; id < 2; id = id + 1) begin : g_match
      wire [7:0] rtl_issued = id ? rtl_issued_1 : rtl_issued_0;
      wire [7:0] rtl_c_issued = id ? rtl_c_issued_1 : rtl_c_issued_0;
      wire [7:0] rtl_s_issued = id ? rtl_s_issued_1 : rtl_s_issued_0;
      wire [7:0] rtl_verdicts = id ? rtl_verdicts_1 : rtl_verdicts_0;
      wire [7:0] rtl_total = id ? rtl_total_1 : rtl_total_0;
      wire [7:0] rtl_c_count = id ? rtl_c_count_1 : rtl_c_count_0;
      wire pulse_here = release_pulse & (release_pulse_id == id);
      assign tracked[id] =
          (committed[id] ? live[id] && !pulse_here : (!live[id] || pulse_here)) &&
          (!committed[id] || (rtl_issued == issued[id] && rtl_verdicts == verdicts[id] &&
           rtl_total == total[id] && rtl_c_count == c_total[id] &&
           rtl_c_issued + rtl_s_issued == rtl_issued &&
           rtl_c_issued == ((issued[id] < c_total[id]) ? issued[id] : c_total[id]) &&
           verdicts[id] <= issued[id] && issued[id] <= total[id] &&
           zero[id] == (total[id] == 0) && closed[id] == closed_seen[id]));
    end
  endgenerate
  wire tracked_rest = committed[31:2] == 30'd0 && (!release_pulse || release_pulse_id < 2) &&
      rtl_outstanding == outstanding && (!in_job || (rtl_sel < 2 && committed[rtl_sel[0]]));

  // previous cycle, for the restricted form
  reg started = 1'b0;
  reg prev_rst_n;
  reg prev_job_fire;
  reg prev_crcq_full;
  reg prev_commit;
  reg prev_commit_zero;
  reg prev_commit_pick;
  always @(posedge clk) begin
    started <= 1'b1;
    prev_rst_n <= rst_n;
    prev_job_fire <= job_fire;
    prev_crcq_full <= crcq_full;
    prev_commit <= s_commit_valid;
    prev_commit_zero <= commit_zero;
    prev_commit_pick <= commit_pick;
  end

`ifdef FORMAL
  // planner, LLR buffers, CRC queue and decoders
  assume property (@(posedge clk) started || !rst_n);
  assume property (@(posedge clk) !(rst_n && s_commit_valid) || !live[commit_pick]);
  assume property (@(posedge clk)
      !(rst_n && prog_valid) || (!closed_seen[prog_pick] && !(live[prog_pick] && zero[prog_pick])));
  assume property (@(posedge clk)
      !(rst_n && verdict_valid) || verdict_open);
  assume property (@(posedge clk)
      !(rst_n && prev_rst_n && crcq_full && !prev_crcq_full) || prev_job_fire);

  a_release_live : assert property (@(posedge clk)
      !(rst_n && ctx_release_valid) || (ctx_release_id < 2 && live[ctx_release_id[0]]));
  a_release_verdicts : assert property (@(posedge clk)
      !(rst_n && ctx_release_valid && ctx_release_id < 2) || due[ctx_release_id[0]]);
  a_release_prompt : assert property (@(posedge clk)
      !rst_n || !release_short);
  a_cancel_zero : assert property (@(posedge clk)
      !(rst_n && prev_rst_n) || (cancel_valid == (prev_commit && prev_commit_zero) &&
      (!cancel_valid || {cancel_cell, cancel_ctx} == {4'd0, prev_commit_pick})));
  a_issue_bound : assert property (@(posedge clk)
      !(rst_n && job_fire) || (job_id < 2 && live[job_id[0]] && job_in_range));
  a_issue_order : assert property (@(posedge clk)
      !(rst_n && job_read) || (job_read_id < 2 && job_entry == expect_entry));
  a_release_issued : assert property (@(posedge clk)
      !(rst_n && ctx_release_valid && ctx_release_id < 2) ||
      release_all_issued);
  a_offer_crcq : assert property (@(posedge clk) !(rst_n && m_job_valid) || !crcq_full);
  a_busy : assert property (@(posedge clk) !rst_n || busy == (outstanding != 0));
  h_tracked : assert property (@(posedge clk) !rst_n || (tracked == 2'b11 && tracked_rest));
`else
  m_commit_free : assume property (@(posedge clk) disable iff (!rst_n)
      s_commit_valid |-> !live[commit_pick]);
  m_prog_open : assume property (@(posedge clk) disable iff (!rst_n)
      prog_valid |-> !closed_seen[prog_pick] && !(live[prog_pick] && zero[prog_pick]));
  m_verdict_issued : assume property (@(posedge clk) disable iff (!rst_n)
      verdict_valid |-> verdict_open);
  m_crcq_rise : assume property (@(posedge clk) disable iff (!rst_n)
      !crcq_full ##1 crcq_full |-> $past(job_fire));

  a_release_live : assert property (@(posedge clk) disable iff (!rst_n)
      ctx_release_valid |-> ctx_release_id < 2 && live[ctx_release_id[0]]);
  a_release_verdicts : assert property (@(posedge clk) disable iff (!rst_n)
      ctx_release_valid && ctx_release_id < 2 |-> due[ctx_release_id[0]]);
  a_release_prompt : assert property (@(posedge clk) disable iff (!rst_n)
      !release_short);
  a_cancel_zero : assert property (@(posedge clk) disable iff (!rst_n)
      ##1 cancel_valid == $past(s_commit_valid && commit_zero) &&
      (!cancel_valid || {cancel_cell, cancel_ctx} == {4'd0, $past(commit_pick)}));
  a_issue_bound : assert property (@(posedge clk) disable iff (!rst_n)
      job_fire |-> job_id < 2 && live[job_id[0]] && job_in_range);
  a_issue_order : assert property (@(posedge clk) disable iff (!rst_n)
      job_read |-> job_read_id < 2 && job_entry == expect_entry);
  a_release_issued : assert property (@(posedge clk) disable iff (!rst_n)
      ctx_release_valid && ctx_release_id < 2 |-> release_all_issued);
  a_offer_crcq : assert property (@(posedge clk) disable iff (!rst_n) m_job_valid |-> !crcq_full);
  a_busy : assert property (@(posedge clk) disable iff (!rst_n) busy == (outstanding != 0));
  h_tracked : assert property (@(posedge clk) disable iff (!rst_n) tracked == 2'b11 && tracked_rest);
`endif

endmodule
