// Decode scheduler
//
// The context table follows each of the 32 contexts from its window's first
// progress event to its release. The next descriptor of every committed
// context is prefetched, so readiness is a compare on flops, and an age
// matrix picks the oldest ready context. A job is then built from the
// descriptor and five snapshot words, read one at a time, and offered to the
// gather. Plan writes always win the RAM ports and our reads wait for them.
`include "kpd_defs.vh"

module kpd_sched (
    input  wire                        clk,
    input  wire                        rst_n,
    input  wire                        desc_wr_en,
    input  wire [`KPD_DESC_ADDR_W-1:0] desc_wr_addr,
    input  wire [     `KPD_DESC_W-1:0] desc_wr_data,
    input  wire                        snap_wr_en,
    input  wire [`KPD_SNAP_ADDR_W-1:0] snap_wr_addr,
    input  wire [                31:0] snap_wr_data,
    input  wire                        s_commit_valid,
    output wire                        s_commit_ready,
    input  wire [     `KPD_CELL_W-1:0] s_commit_cell,
    input  wire [      `KPD_CTX_W-1:0] s_commit_ctx,
    input  wire [                 6:0] s_commit_c_count,
    input  wire [                 6:0] s_commit_s_count,
    input  wire                        prog_valid,
    input  wire [     `KPD_CELL_W-1:0] prog_cell,
    input  wire [      `KPD_CTX_W-1:0] prog_ctx,
    input  wire                        prog_bound,
    input  wire [      `KPD_BUF_W-1:0] prog_buf,
    input  wire [      `KPD_SYM_W-1:0] prog_sym,
    input  wire                        prog_closed,
    output wire                        cancel_valid,
    output wire [     `KPD_CELL_W-1:0] cancel_cell,
    output wire [      `KPD_CTX_W-1:0] cancel_ctx,
    output wire                        m_job_valid,
    input  wire                        m_job_ready,
    output wire [     `KPD_DESC_W-1:0] m_job_desc,
    output wire [     `KPD_GEOM_W-1:0] m_job_geom,
    output wire [     `KPD_CELL_W-1:0] m_job_cell,
    output wire [      `KPD_CTX_W-1:0] m_job_ctx,
    output wire                        m_job_buf_valid,
    output wire [      `KPD_BUF_W-1:0] m_job_buf,
    output wire [      `KPD_SEQ_W-1:0] m_job_seq,
    output wire                        m_job_last,
    input  wire                        crcq_full,
    input  wire                        verdict_valid,
    input  wire [     `KPD_CELL_W-1:0] verdict_cell,
    input  wire [      `KPD_CTX_W-1:0] verdict_ctx,
    output wire                        ctx_release_valid,
    output wire [   `KPD_CTX_ID_W-1:0] ctx_release_id,
    output wire                        busy
);

  localparam CONTEXTS = `KPD_CELLS * `KPD_CTX_PER_CELL;
  localparam ID_W = `KPD_CTX_ID_W;
  localparam COUNT_W = 8;
  localparam ENTRY_W = 6;
  localparam [`KPD_SYM_W-1:0] NO_SYM = {`KPD_SYM_W{1'b1}};

  // states
  localparam [3:0] ST_IDLE = 4'd0;
  localparam [3:0] ST_PF_READ = 4'd1;
  localparam [3:0] ST_PF_CAPTURE = 4'd2;
  localparam [3:0] ST_JOB_DESC = 4'd3;
  localparam [3:0] ST_JOB_CRNTI = 4'd4;
  localparam [3:0] ST_JOB_WINDOW = 4'd5;
  localparam [3:0] ST_JOB_CS0 = 4'd6;
  localparam [3:0] ST_JOB_CS1 = 4'd7;
  localparam [3:0] ST_JOB_CS2 = 4'd8;
  localparam [3:0] ST_JOB_CS3 = 4'd9;
  localparam [3:0] ST_JOB_WAIT = 4'd10;
  localparam [3:0] ST_JOB_OFFER = 4'd11;

  // context table
  reg  [   CONTEXTS-1:0] committed_reg;
  reg  [   CONTEXTS-1:0] bound_reg;
  reg  [   CONTEXTS-1:0] closed_reg;
  reg  [   CONTEXTS-1:0] next_valid_reg;
  reg  [    COUNT_W-1:0] total_reg         [0:CONTEXTS-1];
  reg  [    COUNT_W-1:0] c_count_reg       [0:CONTEXTS-1];
  reg  [    COUNT_W-1:0] c_issued_reg      [0:CONTEXTS-1];
  reg  [    COUNT_W-1:0] s_issued_reg      [0:CONTEXTS-1];
  reg  [    COUNT_W-1:0] issued_reg        [0:CONTEXTS-1];
  reg  [    COUNT_W-1:0] verdicts_reg      [0:CONTEXTS-1];
  reg  [ `KPD_BUF_W-1:0] buf_reg           [0:CONTEXTS-1];
  reg  [ `KPD_SYM_W-1:0] sym_reg           [0:CONTEXTS-1];
  reg  [ `KPD_SYM_W-1:0] next_last_reg     [0:CONTEXTS-1];

  // controller
  reg  [            3:0] state_reg;
  reg  [            3:0] state_next;
  reg  [       ID_W-1:0] sel_reg;
  reg  [ `KPD_SEQ_W-1:0] seq_reg;
  reg  [            8:0] outstanding_reg;

  // job payload
  reg  [`KPD_DESC_W-1:0] job_desc_reg;
  reg  [           15:0] job_crnti_reg;
  reg  [ `KPD_SYM_W-1:0] job_win_sym_reg;
  reg  [           31:0] job_cs0_reg;
  reg  [           24:0] job_cs1_reg;
  reg  [           30:0] job_cs2_reg;
  reg  [           15:0] job_cs3_reg;
  reg                    job_buf_valid_reg;
  reg  [ `KPD_BUF_W-1:0] job_buf_reg;
  reg                    job_last_reg;

  // outputs
  reg                    cancel_valid_reg;
  reg  [`KPD_CELL_W-1:0] cancel_cell_reg;
  reg  [ `KPD_CTX_W-1:0] cancel_ctx_reg;
  reg                    release_valid_reg;
  reg  [       ID_W-1:0] release_id_reg;

  wire                   commit_fire;
  wire [       ID_W-1:0] commit_id;
  wire                   commit_zero;
  wire [       ID_W-1:0] prog_id;
  wire [       ID_W-1:0] verdict_id;
  wire                   job_fire;

  assign s_commit_ready = 1'b1;
  assign commit_fire = s_commit_valid;
  assign commit_id = {s_commit_cell, s_commit_ctx};
  assign commit_zero = (s_commit_c_count == 7'd0) & (s_commit_s_count == 7'd0);
  assign prog_id = {prog_cell, prog_ctx};
  assign verdict_id = {verdict_cell, verdict_ctx};
  assign job_fire = (state_reg == ST_JOB_OFFER) & m_job_ready;

  // readiness, prefetch need and release candidates
  reg     [CONTEXTS-1:0] pending;
  reg     [CONTEXTS-1:0] ready;
  reg     [CONTEXTS-1:0] release_cand;
  reg                    prefetch_any;
  reg     [    ID_W-1:0] prefetch_id;
  reg                    release_any;
  reg     [    ID_W-1:0] release_pick;
  integer                ctx;

  always @(*) begin
    for (ctx = 0; ctx < CONTEXTS; ctx = ctx + 1) begin
      pending[ctx] = committed_reg[ctx] & (issued_reg[ctx] != total_reg[ctx]);
      ready[ctx] = pending[ctx] & next_valid_reg[ctx] &
          (closed_reg[ctx] | ((sym_reg[ctx] != NO_SYM) & (next_last_reg[ctx] <= sym_reg[ctx])));
      release_cand[ctx] = committed_reg[ctx] & ((total_reg[ctx] == {COUNT_W{1'b0}}) |
          (closed_reg[ctx] & (verdicts_reg[ctx] == total_reg[ctx])));
    end
    prefetch_any = |(pending & ~next_valid_reg);
    release_any  = |release_cand;
    prefetch_id  = {ID_W{1'b0}};
    release_pick = {ID_W{1'b0}};
    for (ctx = CONTEXTS - 1; ctx >= 0; ctx = ctx - 1) begin
      if (pending[ctx] & ~next_valid_reg[ctx]) prefetch_id = ctx[ID_W-1:0];
      if (release_cand[ctx]) release_pick = ctx[ID_W-1:0];
    end
  end

  wire            pick_valid;
  wire [ID_W-1:0] pick_id;

  kpd_sched_age #(
      .CONTEXTS(CONTEXTS),
      .ID_W    (ID_W)
  ) u_age (
      .clk       (clk),
      .rst_n     (rst_n),
      .commit    (commit_fire),
      .commit_id (commit_id),
      .ready     (ready),
      .pick_valid(pick_valid),
      .pick_id   (pick_id)
  );

  // entry of the selected context's next descriptor
  wire [ENTRY_W-1:0] sel_entry;
  wire               sel_in_c_list;
  wire               sel_last;

  assign sel_in_c_list = c_issued_reg[sel_reg] < c_count_reg[sel_reg];
  assign sel_entry = sel_in_c_list ? c_issued_reg[sel_reg][ENTRY_W-1:0] :
      ~s_issued_reg[sel_reg][ENTRY_W-1:0];
  assign sel_last = (issued_reg[sel_reg] + 1'b1) == total_reg[sel_reg];

  // descriptor RAM port
  wire                        desc_req;
  wire                        desc_fire;
  wire [`KPD_DESC_ADDR_W-1:0] desc_rd_addr;
  wire [     `KPD_DESC_W-1:0] desc_rdata;
  reg                         desc_capture_reg;

  assign desc_req = (state_reg == ST_PF_READ) | (state_reg == ST_JOB_DESC);
  assign desc_fire = desc_req & ~desc_wr_en;
  assign desc_rd_addr = {sel_reg, sel_entry};

  kpd_ram_sp #(
      .DEPTH (CONTEXTS * `KPD_DESC_PER_CTX),
      .WIDTH (`KPD_DESC_W),
      .ADDR_W(`KPD_DESC_ADDR_W)
  ) u_desc_ram (
      .clk  (clk),
      .en   (desc_wr_en | desc_fire),
      .we   (desc_wr_en),
      .addr (desc_wr_en ? desc_wr_addr : desc_rd_addr),
      .wdata(desc_wr_data),
      .rdata(desc_rdata)
  );

  // snapshot RAM port
  reg         snap_req;
  reg  [ 5:0] snap_word;
  reg  [ 2:0] snap_tag;
  wire        snap_fire;
  wire [31:0] snap_rdata;
  reg         snap_capture_reg;
  reg  [ 2:0] snap_capture_tag_reg;
  wire [ 5:0] coreset_base;

  assign coreset_base = `KPD_SW_CORESET + {2'b00, job_desc_reg[`KPD_D_CORESET], 2'b00};

  always @(*) begin
    snap_req  = 1'b1;
    snap_word = `KPD_SW_CRNTI;
    snap_tag  = 3'd0;
    case (state_reg)
      ST_JOB_CRNTI: begin
        snap_word = `KPD_SW_CRNTI;
        snap_tag  = 3'd0;
      end
      ST_JOB_WINDOW: begin
        snap_word = `KPD_SW_WINDOW;
        snap_tag  = 3'd1;
      end
      ST_JOB_CS0: begin
        snap_word = coreset_base;
        snap_tag  = 3'd2;
      end
      ST_JOB_CS1: begin
        snap_word = coreset_base + 6'd1;
        snap_tag  = 3'd3;
      end
      ST_JOB_CS2: begin
        snap_word = coreset_base + 6'd2;
        snap_tag  = 3'd4;
      end
      ST_JOB_CS3: begin
        snap_word = coreset_base + 6'd3;
        snap_tag  = 3'd5;
      end
      default: snap_req = 1'b0;
    endcase
  end

  assign snap_fire = snap_req & ~snap_wr_en;

  kpd_ram_sp #(
      .DEPTH (CONTEXTS * `KPD_SNAP_WORDS),
      .WIDTH (32),
      .ADDR_W(`KPD_SNAP_ADDR_W)
  ) u_snap_ram (
      .clk  (clk),
      .en   (snap_wr_en | snap_fire),
      .we   (snap_wr_en),
      .addr (snap_wr_en ? snap_wr_addr : {sel_reg, snap_word}),
      .wdata(snap_wr_data),
      .rdata(snap_rdata)
  );

  // controller
  always @(*) begin
    state_next = state_reg;
    case (state_reg)
      ST_IDLE: begin
        if (prefetch_any) state_next = ST_PF_READ;
        else if (pick_valid) state_next = ST_JOB_DESC;
      end
      ST_PF_READ:    if (desc_fire) state_next = ST_PF_CAPTURE;
      ST_PF_CAPTURE: state_next = ST_IDLE;
      ST_JOB_DESC:   if (desc_fire) state_next = ST_JOB_CRNTI;
      ST_JOB_CRNTI:  if (snap_fire) state_next = ST_JOB_WINDOW;
      ST_JOB_WINDOW: if (snap_fire) state_next = ST_JOB_CS0;
      ST_JOB_CS0:    if (snap_fire) state_next = ST_JOB_CS1;
      ST_JOB_CS1:    if (snap_fire) state_next = ST_JOB_CS2;
      ST_JOB_CS2:    if (snap_fire) state_next = ST_JOB_CS3;
      ST_JOB_CS3:    if (snap_fire) state_next = ST_JOB_WAIT;
      ST_JOB_WAIT:   if (!crcq_full) state_next = ST_JOB_OFFER;
      ST_JOB_OFFER:  if (m_job_ready) state_next = ST_IDLE;
      default:       state_next = ST_IDLE;
    endcase
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      state_reg            <= ST_IDLE;
      sel_reg              <= {ID_W{1'b0}};
      seq_reg              <= {`KPD_SEQ_W{1'b0}};
      outstanding_reg      <= 9'd0;
      desc_capture_reg     <= 1'b0;
      snap_capture_reg     <= 1'b0;
      snap_capture_tag_reg <= 3'd0;
    end else begin
      state_reg <= state_next;
      if (state_reg == ST_IDLE) begin
        sel_reg <= prefetch_any ? prefetch_id : pick_id;
      end
      if (job_fire) seq_reg <= seq_reg + 1'b1;
      if (job_fire & ~verdict_valid) outstanding_reg <= outstanding_reg + 1'b1;
      else if (verdict_valid & ~job_fire) outstanding_reg <= outstanding_reg - 1'b1;
      desc_capture_reg     <= desc_fire & (state_reg == ST_JOB_DESC);
      snap_capture_reg     <= snap_fire;
      snap_capture_tag_reg <= snap_tag;
    end
  end

  // job payload capture
  always @(posedge clk) begin
    if (desc_capture_reg) job_desc_reg <= desc_rdata;
    if (snap_capture_reg) begin
      case (snap_capture_tag_reg)
        3'd0:    job_crnti_reg <= snap_rdata[15:0];
        3'd1:    job_win_sym_reg <= snap_rdata[3:0];
        3'd2:    job_cs0_reg <= snap_rdata;
        3'd3:    job_cs1_reg <= {snap_rdata[28:26], snap_rdata[24:16], snap_rdata[12:0]};
        3'd4:    job_cs2_reg <= snap_rdata[30:0];
        default: job_cs3_reg <= snap_rdata[15:0];
      endcase
    end
    if ((state_reg == ST_JOB_WAIT) & ~crcq_full) begin
      job_buf_valid_reg <= bound_reg[sel_reg];
      job_buf_reg       <= buf_reg[sel_reg];
      job_last_reg      <= sel_last;
    end
  end

  // context table updates
  always @(posedge clk) begin
    if (!rst_n) begin
      committed_reg  <= {CONTEXTS{1'b0}};
      bound_reg      <= {CONTEXTS{1'b0}};
      closed_reg     <= {CONTEXTS{1'b0}};
      next_valid_reg <= {CONTEXTS{1'b0}};
      for (ctx = 0; ctx < CONTEXTS; ctx = ctx + 1) begin
        total_reg[ctx]     <= {COUNT_W{1'b0}};
        c_count_reg[ctx]   <= {COUNT_W{1'b0}};
        c_issued_reg[ctx]  <= {COUNT_W{1'b0}};
        s_issued_reg[ctx]  <= {COUNT_W{1'b0}};
        issued_reg[ctx]    <= {COUNT_W{1'b0}};
        verdicts_reg[ctx]  <= {COUNT_W{1'b0}};
        buf_reg[ctx]       <= {`KPD_BUF_W{1'b0}};
        sym_reg[ctx]       <= NO_SYM;
        next_last_reg[ctx] <= {`KPD_SYM_W{1'b0}};
      end
    end else begin
      for (ctx = 0; ctx < CONTEXTS; ctx = ctx + 1) begin
        if (release_any & (release_pick == ctx[ID_W-1:0])) begin
          committed_reg[ctx]  <= 1'b0;
          bound_reg[ctx]      <= 1'b0;
          closed_reg[ctx]     <= 1'b0;
          next_valid_reg[ctx] <= 1'b0;
          sym_reg[ctx]        <= NO_SYM;
        end else begin
          if (commit_fire & (commit_id == ctx[ID_W-1:0])) begin
            committed_reg[ctx]  <= 1'b1;
            next_valid_reg[ctx] <= 1'b0;
            total_reg[ctx]      <= {1'b0, s_commit_c_count} + {1'b0, s_commit_s_count};
            c_count_reg[ctx]    <= {1'b0, s_commit_c_count};
            c_issued_reg[ctx]   <= {COUNT_W{1'b0}};
            s_issued_reg[ctx]   <= {COUNT_W{1'b0}};
            issued_reg[ctx]     <= {COUNT_W{1'b0}};
            verdicts_reg[ctx]   <= {COUNT_W{1'b0}};
          end
          if (prog_valid & (prog_id == ctx[ID_W-1:0])) begin
            bound_reg[ctx]  <= prog_bound;
            buf_reg[ctx]    <= prog_buf;
            sym_reg[ctx]    <= prog_sym;
            closed_reg[ctx] <= prog_closed;
          end
          if ((state_reg == ST_PF_CAPTURE) & (sel_reg == ctx[ID_W-1:0])) begin
            next_valid_reg[ctx] <= 1'b1;
            next_last_reg[ctx]  <= desc_rdata[`KPD_D_LAST_SYM];
          end
          if (job_fire & (sel_reg == ctx[ID_W-1:0])) begin
            next_valid_reg[ctx] <= 1'b0;
            issued_reg[ctx]     <= issued_reg[ctx] + 1'b1;
            if (sel_in_c_list) c_issued_reg[ctx] <= c_issued_reg[ctx] + 1'b1;
            else s_issued_reg[ctx] <= s_issued_reg[ctx] + 1'b1;
          end
          if (verdict_valid & (verdict_id == ctx[ID_W-1:0])) begin
            verdicts_reg[ctx] <= verdicts_reg[ctx] + 1'b1;
          end
        end
      end
    end
  end

  // cancel and release pulses
  always @(posedge clk) begin
    if (!rst_n) begin
      cancel_valid_reg  <= 1'b0;
      cancel_cell_reg   <= {`KPD_CELL_W{1'b0}};
      cancel_ctx_reg    <= {`KPD_CTX_W{1'b0}};
      release_valid_reg <= 1'b0;
      release_id_reg    <= {ID_W{1'b0}};
    end else begin
      cancel_valid_reg  <= commit_fire & commit_zero;
      cancel_cell_reg   <= s_commit_cell;
      cancel_ctx_reg    <= s_commit_ctx;
      release_valid_reg <= release_any;
      release_id_reg    <= release_pick;
    end
  end

  assign cancel_valid      = cancel_valid_reg;
  assign cancel_cell       = cancel_cell_reg;
  assign cancel_ctx        = cancel_ctx_reg;
  assign ctx_release_valid = release_valid_reg;
  assign ctx_release_id    = release_id_reg;
  assign busy              = (outstanding_reg != 9'd0);

  // job port
  assign m_job_valid       = (state_reg == ST_JOB_OFFER);
  assign m_job_desc        = job_desc_reg;
  assign m_job_cell        = sel_reg[ID_W-1:`KPD_CTX_W];
  assign m_job_ctx         = sel_reg[`KPD_CTX_W-1:0];
  assign m_job_buf_valid   = job_buf_valid_reg;
  assign m_job_buf         = job_buf_reg;
  assign m_job_seq         = seq_reg;
  assign m_job_last        = job_last_reg;

  // CORESET geometry
  wire [`KPD_GEOM_W-1:0] geom;

  assign geom[`KPD_G_BITMAP]      = {job_cs1_reg[12:0], job_cs0_reg};
  assign geom[`KPD_G_RB_OFFSET]   = job_cs1_reg[21:13];
  assign geom[`KPD_G_DURATION]    = job_cs1_reg[23:22];
  assign geom[`KPD_G_INTERLEAVED] = job_cs1_reg[24];
  assign geom[`KPD_G_BUNDLE]      = job_cs2_reg[28:27];
  assign geom[`KPD_G_ILV_SIZE]    = job_cs2_reg[30:29];
  assign geom[`KPD_G_SHIFT]       = job_cs2_reg[8:0];
  assign geom[`KPD_G_NBUNDLES]    = job_cs2_reg[17:9];
  assign geom[`KPD_G_ILV_COLS]    = job_cs2_reg[26:18];
  assign geom[`KPD_G_NID]         = job_cs3_reg[15:0];
  assign geom[`KPD_G_CRNTI]       = job_crnti_reg;
  assign geom[`KPD_G_WIN_SYM]     = job_win_sym_reg;
  assign geom[`KPD_GEOM_W-1:124]  = 4'd0;

  assign m_job_geom               = geom;

endmodule
