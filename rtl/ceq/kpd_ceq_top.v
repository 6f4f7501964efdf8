// kpd_ceq top level: control-region channel estimator and equalizer
//
// REs of the PDCCH CORESETs come in a group (four subcarriers of one PRB for
// every antenna) a beat. kpd_ceq_in checks and releases whole PRBs as a
// token stream, the estimator smooths and interpolates the DMRS LS estimate,
// the equalizer combines the antennas and scales by the tracked noise, and
// the packer sends the engine's LLR beats from the output FIFO.
`include "kpd_ceq_defs.vh"

module kpd_ceq_top (
    input  wire                            clk,
    input  wire                            rst_n,
    input  wire                            s_apb_psel,
    input  wire                            s_apb_penable,
    input  wire                            s_apb_pwrite,
    input  wire [     `KPD_CEQ_ADDR_W-1:0] s_apb_paddr,
    input  wire [                    31:0] s_apb_pwdata,
    input  wire [                     3:0] s_apb_pstrb,
    input  wire [                     2:0] s_apb_pprot,
    output wire                            s_apb_pready,
    output wire [                    31:0] s_apb_prdata,
    output wire                            s_apb_pslverr,
    input  wire                            s_axis_re_tvalid,
    output wire                            s_axis_re_tready,
    input  wire [ `KPD_CEQ_RE_TDATA_W-1:0] s_axis_re_tdata,
    input  wire [ `KPD_CEQ_RE_TUSER_W-1:0] s_axis_re_tuser,
    input  wire                            s_axis_re_tlast,
    output wire                            m_axis_llr_tvalid,
    input  wire                            m_axis_llr_tready,
    output wire [`KPD_CEQ_LLR_TDATA_W-1:0] m_axis_llr_tdata,
    output wire [`KPD_CEQ_LLR_TUSER_W-1:0] m_axis_llr_tuser,
    output wire                            m_axis_llr_tlast,
    output wire                            irq
);

  localparam CELLS = `KPD_CEQ_CELLS;
  localparam CFG_W = `KPD_CEQ_CELL_CFG_W;
  localparam ALPHA_W = `KPD_CEQ_ALPHA_W;

  // configuration
  wire                                      ctrl_enable;
  wire [              `KPD_CEQ_SIGMA_W-1:0] noise_floor;
  wire [     CELLS*`KPD_CEQ_CELL_CFG_W-1:0] cell_active;
  wire [`KPD_CEQ_DESCS*`KPD_CEQ_DESC_W-1:0] desc_active;
  wire [                         CELLS-1:0] commit_pending;
  wire [                         CELLS-1:0] commit_take;

  // status and events
  wire [                         CELLS-1:0] run_open;
  wire [                         CELLS-1:0] update_pending;
  wire [                         CELLS-1:0] update_done;
  wire [                         CELLS-1:0] ev_dropped;
  wire [                         CELLS-1:0] ev_framing;
  wire [                         CELLS-1:0] ev_overlap;
  wire [                         CELLS-1:0] ev_floor;
  wire [                               2:0] ev_saturated;
  wire [               `KPD_CEQ_CELL_W-1:0] ev_saturated_cell;

  // noise tracker state
  wire [        CELLS*`KPD_CEQ_SIGMA_W-1:0] noise_est;
  wire [        CELLS*`KPD_CEQ_SCALE_W-1:0] scale_mant;
  wire [        CELLS*`KPD_CEQ_SHIFT_W-1:0] scale_shift;

  // credit
  wire [         `KPD_CEQ_CREDIT_CNT_W-1:0] credit_return;

  // group tokens from the input
  wire                                      grp_valid;
  wire                                      grp_marker;
  wire                                      grp_zero_valid;
  wire [               `KPD_CEQ_CELL_W-1:0] grp_cell;
  wire [               `KPD_CEQ_SLOT_W-1:0] grp_slot;
  wire [                `KPD_CEQ_SYM_W-1:0] grp_symbol;
  wire [                `KPD_CEQ_PRB_W-1:0] grp_prb;
  wire [              `KPD_CEQ_GROUP_W-1:0] grp_group;
  wire [           `KPD_CEQ_RE_TDATA_W-1:0] grp_data;
  wire                                      grp_run_start;
  wire                                      grp_unit_start;
  wire                                      grp_unit_end;
  wire                                      grp_run_end;
  wire                                      grp_adjacent;
  wire                                      grp_tlast;
  wire [                               1:0] grp_antennas;
  wire [                               1:0] grp_width;
  wire [             `KPD_CEQ_CREDIT_W-1:0] grp_credit;
  wire [              `KPD_CEQ_SCALE_W-1:0] grp_scale_mant;
  wire [              `KPD_CEQ_SHIFT_W-1:0] grp_scale_shift;

  // DMRS requests and reference bits
  wire                                      dmrs_req_valid;
  wire [               `KPD_CEQ_SLOT_W-1:0] dmrs_req_slot;
  wire [                `KPD_CEQ_SYM_W-1:0] dmrs_req_symbol;
  wire [                `KPD_CEQ_NID_W-1:0] dmrs_req_nid;
  wire [                 `KPD_CEQ_RB_W-1:0] dmrs_req_rb;
  wire                                      ref_valid;
  wire [             `KPD_CEQ_REF_BITS-1:0] ref_bits;

  // estimates
  wire                                      est_valid;
  wire                                      est_marker;
  wire                                      est_zero_valid;
  wire [               `KPD_CEQ_CELL_W-1:0] est_cell;
  wire [               `KPD_CEQ_SLOT_W-1:0] est_slot;
  wire [                `KPD_CEQ_SYM_W-1:0] est_symbol;
  wire [                `KPD_CEQ_PRB_W-1:0] est_prb;
  wire [              `KPD_CEQ_GROUP_W-1:0] est_group;
  wire                                      est_run_start;
  wire                                      est_run_end;
  wire                                      est_adjacent;
  wire                                      est_tlast;
  wire [                               1:0] est_antennas;
  wire [             `KPD_CEQ_CREDIT_W-1:0] est_credit;
  wire [              `KPD_CEQ_SCALE_W-1:0] est_scale_mant;
  wire [              `KPD_CEQ_SHIFT_W-1:0] est_scale_shift;
  wire [            `KPD_CEQ_PAYLOAD_W-1:0] est_payload;
  wire [            `KPD_CEQ_PAYLOAD_W-1:0] est_channel;

  // noise samples
  wire [                 CELLS*ALPHA_W-1:0] close_alpha;
  wire [                   CELLS*CFG_W-1:0] noise_settings;
  wire                                      noise_valid;
  wire [               `KPD_CEQ_CELL_W-1:0] noise_cell;
  wire [           `KPD_CEQ_GROUP_SQ_W-1:0] noise_sum;
  wire [                               2:0] noise_count;
  wire                                      noise_close;

  // LLR groups
  wire                                      eq_valid;
  wire                                      eq_marker;
  wire                                      eq_zero_valid;
  wire [               `KPD_CEQ_CELL_W-1:0] eq_cell;
  wire [               `KPD_CEQ_SLOT_W-1:0] eq_slot;
  wire [                `KPD_CEQ_SYM_W-1:0] eq_symbol;
  wire [                `KPD_CEQ_PRB_W-1:0] eq_prb;
  wire [              `KPD_CEQ_GROUP_W-1:0] eq_group;
  wire                                      eq_run_end;
  wire                                      eq_adjacent;
  wire                                      eq_tlast;
  wire [             `KPD_CEQ_CREDIT_W-1:0] eq_credit;
  wire [         `KPD_CEQ_GROUP_LLRS_W-1:0] eq_llr;

  kpd_ceq_cfg u_cfg (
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

  kpd_ceq_in u_in (
      .clk             (clk),
      .rst_n           (rst_n),
      .s_axis_re_tvalid(s_axis_re_tvalid),
      .s_axis_re_tready(s_axis_re_tready),
      .s_axis_re_tdata (s_axis_re_tdata),
      .s_axis_re_tuser (s_axis_re_tuser),
      .s_axis_re_tlast (s_axis_re_tlast),
      .ctrl_enable     (ctrl_enable),
      .cell_active     (cell_active),
      .desc_active     (desc_active),
      .commit_pending  (commit_pending),
      .commit_take     (commit_take),
      .update_done     (update_done),
      .scale_mant      (scale_mant),
      .scale_shift     (scale_shift),
      .credit_return   (credit_return),
      .grp_valid       (grp_valid),
      .grp_marker      (grp_marker),
      .grp_zero_valid  (grp_zero_valid),
      .grp_cell        (grp_cell),
      .grp_slot        (grp_slot),
      .grp_symbol      (grp_symbol),
      .grp_prb         (grp_prb),
      .grp_group       (grp_group),
      .grp_data        (grp_data),
      .grp_run_start   (grp_run_start),
      .grp_unit_start  (grp_unit_start),
      .grp_unit_end    (grp_unit_end),
      .grp_run_end     (grp_run_end),
      .grp_adjacent    (grp_adjacent),
      .grp_tlast       (grp_tlast),
      .grp_antennas    (grp_antennas),
      .grp_width       (grp_width),
      .grp_credit      (grp_credit),
      .grp_scale_mant  (grp_scale_mant),
      .grp_scale_shift (grp_scale_shift),
      .dmrs_req_valid  (dmrs_req_valid),
      .dmrs_req_slot   (dmrs_req_slot),
      .dmrs_req_symbol (dmrs_req_symbol),
      .dmrs_req_nid    (dmrs_req_nid),
      .dmrs_req_rb     (dmrs_req_rb),
      .ev_dropped      (ev_dropped),
      .ev_framing      (ev_framing),
      .ev_overlap      (ev_overlap),
      .run_open        (run_open),
      .update_pending  (update_pending),
      .close_alpha     (close_alpha)
  );

  kpd_ceq_dmrs u_dmrs (
      .clk       (clk),
      .rst_n     (rst_n),
      .req_valid (dmrs_req_valid),
      .req_slot  (dmrs_req_slot),
      .req_symbol(dmrs_req_symbol),
      .req_nid   (dmrs_req_nid),
      .req_rb    (dmrs_req_rb),
      .ref_valid (ref_valid),
      .ref_bits  (ref_bits)
  );

  kpd_ceq_est u_est (
      .clk            (clk),
      .rst_n          (rst_n),
      .grp_valid      (grp_valid),
      .grp_marker     (grp_marker),
      .grp_zero_valid (grp_zero_valid),
      .grp_cell       (grp_cell),
      .grp_slot       (grp_slot),
      .grp_symbol     (grp_symbol),
      .grp_prb        (grp_prb),
      .grp_group      (grp_group),
      .grp_data       (grp_data),
      .grp_run_start  (grp_run_start),
      .grp_unit_start (grp_unit_start),
      .grp_unit_end   (grp_unit_end),
      .grp_run_end    (grp_run_end),
      .grp_adjacent   (grp_adjacent),
      .grp_tlast      (grp_tlast),
      .grp_antennas   (grp_antennas),
      .grp_width      (grp_width),
      .grp_credit     (grp_credit),
      .grp_scale_mant (grp_scale_mant),
      .grp_scale_shift(grp_scale_shift),
      .ref_valid      (ref_valid),
      .ref_bits       (ref_bits),
      .est_valid      (est_valid),
      .est_marker     (est_marker),
      .est_zero_valid (est_zero_valid),
      .est_cell       (est_cell),
      .est_slot       (est_slot),
      .est_symbol     (est_symbol),
      .est_prb        (est_prb),
      .est_group      (est_group),
      .est_run_start  (est_run_start),
      .est_run_end    (est_run_end),
      .est_adjacent   (est_adjacent),
      .est_tlast      (est_tlast),
      .est_antennas   (est_antennas),
      .est_credit     (est_credit),
      .est_scale_mant (est_scale_mant),
      .est_scale_shift(est_scale_shift),
      .est_payload    (est_payload),
      .est_channel    (est_channel),
      .noise_valid    (noise_valid),
      .noise_cell     (noise_cell),
      .noise_sum      (noise_sum),
      .noise_count    (noise_count),
      .noise_close    (noise_close)
  );

  // The tracker sees each cell's alpha as of the cell's last tlast beat.
  genvar cell_index;
  generate
    for (cell_index = 0; cell_index < CELLS; cell_index = cell_index + 1) begin : g_noise_settings
      reg [CFG_W-1:0] settings;

      always @(*) begin
        settings = cell_active[cell_index*CFG_W+:CFG_W];
        settings[`KPD_CEQ_C_ALPHA] = close_alpha[cell_index*ALPHA_W+:ALPHA_W];
      end

      assign noise_settings[cell_index*CFG_W+:CFG_W] = settings;
    end
  endgenerate

  kpd_ceq_noise u_noise (
      .clk        (clk),
      .rst_n      (rst_n),
      .noise_valid(noise_valid),
      .noise_cell (noise_cell),
      .noise_sum  (noise_sum),
      .noise_count(noise_count),
      .noise_close(noise_close),
      .cell_active(noise_settings),
      .noise_floor(noise_floor),
      .commit_take(commit_take),
      .update_done(update_done),
      .scale_mant (scale_mant),
      .scale_shift(scale_shift),
      .noise_est  (noise_est),
      .ev_floor   (ev_floor)
  );

  kpd_ceq_eq u_eq (
      .clk              (clk),
      .rst_n            (rst_n),
      .est_valid        (est_valid),
      .est_marker       (est_marker),
      .est_zero_valid   (est_zero_valid),
      .est_cell         (est_cell),
      .est_slot         (est_slot),
      .est_symbol       (est_symbol),
      .est_prb          (est_prb),
      .est_group        (est_group),
      .est_run_start    (est_run_start),
      .est_run_end      (est_run_end),
      .est_adjacent     (est_adjacent),
      .est_tlast        (est_tlast),
      .est_antennas     (est_antennas),
      .est_credit       (est_credit),
      .est_payload      (est_payload),
      .est_channel      (est_channel),
      .est_scale_mant   (est_scale_mant),
      .est_scale_shift  (est_scale_shift),
      .eq_valid         (eq_valid),
      .eq_marker        (eq_marker),
      .eq_zero_valid    (eq_zero_valid),
      .eq_cell          (eq_cell),
      .eq_slot          (eq_slot),
      .eq_symbol        (eq_symbol),
      .eq_prb           (eq_prb),
      .eq_group         (eq_group),
      .eq_run_end       (eq_run_end),
      .eq_adjacent      (eq_adjacent),
      .eq_tlast         (eq_tlast),
      .eq_credit        (eq_credit),
      .eq_llr           (eq_llr),
      .ev_saturated     (ev_saturated),
      .ev_saturated_cell(ev_saturated_cell)
  );

  kpd_ceq_pack u_pack (
      .clk              (clk),
      .rst_n            (rst_n),
      .eq_valid         (eq_valid),
      .eq_marker        (eq_marker),
      .eq_zero_valid    (eq_zero_valid),
      .eq_cell          (eq_cell),
      .eq_slot          (eq_slot),
      .eq_symbol        (eq_symbol),
      .eq_prb           (eq_prb),
      .eq_group         (eq_group),
      .eq_run_end       (eq_run_end),
      .eq_adjacent      (eq_adjacent),
      .eq_tlast         (eq_tlast),
      .eq_credit        (eq_credit),
      .eq_llr           (eq_llr),
      .m_axis_llr_tvalid(m_axis_llr_tvalid),
      .m_axis_llr_tready(m_axis_llr_tready),
      .m_axis_llr_tdata (m_axis_llr_tdata),
      .m_axis_llr_tuser (m_axis_llr_tuser),
      .m_axis_llr_tlast (m_axis_llr_tlast),
      .credit_return    (credit_return)
  );

endmodule
