// Node decision state of one path
//
// The path keeps its metric, pointers, partial sums and decisions, and the
// node bits of the candidate it is working on. At every split it takes over
// the state of the parent that its rank names, and after the last split it
// appends the node's information bits to its decisions.
`include "kpd_defs.vh"

module kpd_scl_path #(
    parameter PATH_ID = 0
) (
    input  wire                                                   clk,
    input  wire                                                   start,
    input  wire                                                   search_step,
    input  wire                                                   prep_step,
    input  wire                                                   prep2_step,
    input  wire                                                   rank_step,
    input  wire                                                   select_step,
    input  wire                                                   last_split,
    input  wire                                                   is_rate1,
    input  wire                                                   is_rep,
    input  wire                                                   is_spc,
    input  wire                                                   rate0_done,
    input  wire                                                   sum_rate0,
    input  wire                                                   ex_valid,
    input  wire [                                `KPD_NLOG_W-1:0] ex_stage,
    input  wire [                                `KPD_NLOG_W-1:0] look_level,
    input  wire [                          $clog2(`KPD_NMAX)-1:0] pos,
    input  wire [                                   `KPD_K_W-1:0] info_count,
    input  wire [                                            4:0] slice_shift,
    input  wire [                       2*`KPD_LLRS_PER_BEAT-1:0] node_mask,
    input  wire [                                2*`KPD_LIST-1:0] s_pick,
    input  wire [                       2*`KPD_LLRS_PER_BEAT-1:0] s_hard,
    input  wire [               $clog2(2*`KPD_LLRS_PER_BEAT)-1:0] s_first_index,
    input  wire [                              `KPD_CH_LLR_W-2:0] s_first_mag,
    input  wire [                              `KPD_CH_LLR_W-2:0] s_second_mag,
    input  wire [                                  `KPD_PM_W-1:0] s_neg_sum,
    input  wire [                                  `KPD_PM_W-1:0] s_neg_held,
    input  wire [                                  `KPD_PM_W-1:0] s_pos_held,
    input  wire [             `KPD_LIST*2*`KPD_LLRS_PER_BEAT-1:0] s_flip,
    input  wire [                    `KPD_LIST*`KPD_CH_LLR_W-1:0] s_cost_even,
    input  wire [                    `KPD_LIST*`KPD_CH_LLR_W-1:0] s_cost_odd,
    input  wire [`KPD_LIST*($clog2(`KPD_NMAX)-1)*`KPD_PATH_W-1:0] s_ptr,
    input  wire [                    `KPD_LIST*(`KPD_NMAX-1)-1:0] s_psum,
    input  wire [                        `KPD_LIST*`KPD_KMAX-1:0] s_bits,
    input  wire [             `KPD_LIST*2*`KPD_LLRS_PER_BEAT-1:0] s_x,
    input  wire [             `KPD_LIST*2*`KPD_LLRS_PER_BEAT-1:0] s_xflip,
    input  wire [                                  `KPD_LIST-1:0] s_parity,
    input  wire [                      `KPD_LIST*`KPD_PATH_W-1:0] s_src,
    input  wire [                      2*`KPD_LIST*`KPD_PM_W-1:0] s_cand_pm,
    input  wire [                  2*`KPD_LIST*`KPD_CH_LLR_W-1:0] s_cost,
    output wire [                                  `KPD_PM_W-1:0] m_pm,
    output wire [          ($clog2(`KPD_NMAX)-1)*`KPD_PATH_W-1:0] m_ptr,
    output wire [                                  `KPD_NMAX-2:0] m_psum,
    output wire [                                  `KPD_KMAX-1:0] m_bits,
    output wire [                       2*`KPD_LLRS_PER_BEAT-1:0] m_x,
    output wire [                       2*`KPD_LLRS_PER_BEAT-1:0] m_xflip,
    output wire                                                   m_parity,
    output wire [                                `KPD_PATH_W-1:0] m_src,
    output wire [                                2*`KPD_PM_W-1:0] m_cand_pm,
    output wire [                            2*`KPD_CH_LLR_W-1:0] m_cost
);

  localparam LANES = 2 * `KPD_LLRS_PER_BEAT;
  localparam PATHS = `KPD_LIST;
  localparam PATH_W = `KPD_PATH_W;
  localparam LLR_W = `KPD_CH_LLR_W;
  localparam MAG_W = LLR_W - 1;
  localparam COST_W = MAG_W + 1;
  localparam INDEX_W = $clog2(LANES);
  localparam PM_W = `KPD_PM_W;
  localparam PM_MAX = (1 << PM_W) - 1;
  localparam KMAX = `KPD_KMAX;
  localparam LEVELS = $clog2(`KPD_NMAX);
  localparam PS_W = `KPD_NMAX - 1;
  localparam MEM_STAGES = LEVELS - 1;
  localparam STAGE_W = `KPD_NLOG_W;
  localparam CANDS = 2 * PATHS;
  localparam [PATH_W-1:0] PATH_NUMBER = PATH_ID;

  reg [             PM_W-1:0] pm_reg;
  reg [MEM_STAGES*PATH_W-1:0] ptr_reg;
  reg [             PS_W-1:0] psum_reg;
  reg [             KMAX-1:0] bits_reg;
  reg [            LANES-1:0] x_reg;
  reg [            LANES-1:0] xflip_reg;
  reg                         parity_reg;
  reg [           PATH_W-1:0] src_reg;
  reg [           2*PM_W-1:0] cand_pm_reg;
  reg [         2*COST_W-1:0] cost_reg;


  // saturating metric sum
  function [PM_W-1:0] add_metric;
    input [PM_W-1:0] metric;
    input [PM_W-1:0] increment;
    reg [PM_W:0] sum;
    begin
      sum = {1'b0, metric} + {1'b0, increment};
      add_metric = sum[PM_W] ? PM_MAX[PM_W-1:0] : sum[PM_W-1:0];
    end
  endfunction

  function [LANES-1:0] lane_bit;
    input [INDEX_W-1:0] index;
    begin
      lane_bit = {{(LANES - 1) {1'b0}}, 1'b1} << index;
    end
  endfunction

  // u = x G_32, which is x G_s in the low s lanes when x is zero above them
  function [LANES-1:0] polar_transform;
    input [LANES-1:0] x;
    integer step;
    integer lane;
    begin
      polar_transform = x;
      for (step = 1; step < LANES; step = step * 2) begin
        for (lane = 0; lane < LANES; lane = lane + 1) begin
          if ((lane & step) == 0) begin
            polar_transform[lane] = polar_transform[lane] ^ polar_transform[lane+step];
          end
        end
      end
    end
  endfunction

  reg     [             PM_W-1:0] metric;
  reg     [           COST_W-1:0] cost;
  reg     [MEM_STAGES*PATH_W-1:0] ptr_copy;
  reg     [             PS_W-1:0] psum_copy;
  reg     [             KMAX-1:0] bits_copy;
  reg     [            LANES-1:0] x_copy;
  reg                             parity_copy;
  reg     [           PATH_W-1:0] src_copy;
  reg     [            LANES-1:0] flip_own;
  reg     [           COST_W-1:0] even_own;
  reg     [           COST_W-1:0] odd_own;
  wire    [             PS_W-1:0] psum_in;
  wire    [            LANES-1:0] x_in;
  wire    [             PS_W-1:0] psum_out;
  wire    [            LANES-1:0] slice;
  wire    [             KMAX-1:0] slice_wide;
  wire    [             PM_W-1:0] pm;
  wire    [            LANES-1:0] x_own;
  wire    [           PATH_W-1:0] src_own;
  wire                            parity;
  wire    [             PM_W-1:0] rep_pos;
  wire    [             PM_W-1:0] rep_neg;
  wire                            prefer_one;
  wire    [           COST_W-1:0] spc_cost;
  integer                         parent_index;
  integer                         stage_index;
  integer                         slot;

  assign pm = pm_reg;
  assign x_own = x_reg;
  assign src_own = src_reg;
  assign parity = ^x_own;
  assign prefer_one = (s_pos_held < s_neg_held);
  assign rep_pos = add_metric(pm, s_pos_held);
  assign rep_neg = add_metric(pm, s_neg_held);
  assign spc_cost = parity_reg ? ({1'b0, s_second_mag} - {1'b0, s_first_mag}) :
                                       ({1'b0, s_second_mag} + {1'b0, s_first_mag});

  // flip pattern and costs of the slot this path's node LLRs came from
  always @* begin
    flip_own = {LANES{1'b0}};
    even_own = {COST_W{1'b0}};
    odd_own  = {COST_W{1'b0}};
    for (slot = 0; slot < PATHS; slot = slot + 1) begin
      if (src_own == slot[PATH_W-1:0]) begin
        flip_own = s_flip[slot*LANES+:LANES];
        even_own = s_cost_even[slot*COST_W+:COST_W];
        odd_own  = s_cost_odd[slot*COST_W+:COST_W];
      end
    end
  end

  // survivor of rank path: its parent's state and candidate
  always @* begin
    metric = {PM_W{1'b0}};
    cost = {COST_W{1'b0}};
    ptr_copy = {(MEM_STAGES * PATH_W) {1'b0}};
    psum_copy = {PS_W{1'b0}};
    bits_copy = {KMAX{1'b0}};
    x_copy = {LANES{1'b0}};
    parity_copy = 1'b0;
    src_copy = {PATH_W{1'b0}};
    for (parent_index = 0; parent_index < PATHS; parent_index = parent_index + 1) begin
      if (s_pick[2*parent_index] | s_pick[2*parent_index+1]) begin
        ptr_copy  = ptr_copy | s_ptr[parent_index*MEM_STAGES*PATH_W+:MEM_STAGES*PATH_W];
        psum_copy = psum_copy | s_psum[parent_index*PS_W+:PS_W];
        bits_copy = bits_copy | s_bits[parent_index*KMAX+:KMAX];
        src_copy  = src_copy | s_src[parent_index*PATH_W+:PATH_W];
      end
      if (s_pick[2*parent_index]) begin
        x_copy = x_copy | s_x[parent_index*LANES+:LANES];
        parity_copy = parity_copy | s_parity[parent_index];
      end
      if (s_pick[2*parent_index+1]) begin
        x_copy = x_copy | s_xflip[parent_index*LANES+:LANES];
        parity_copy = parity_copy | (s_parity[parent_index] ^ is_spc);
      end
    end
    for (parent_index = 0; parent_index < CANDS; parent_index = parent_index + 1) begin
      if (s_pick[parent_index]) begin
        metric = metric | s_cand_pm[parent_index*PM_W+:PM_W];
        cost   = cost | s_cost[parent_index*COST_W+:COST_W];
      end
    end
  end

  // partial sums: the survivor's node bits, or a rate-0 node's zeros
  assign psum_in = select_step ? psum_copy : psum_reg;
  assign x_in = select_step ? x_copy : {LANES{1'b0}};

  kpd_scl_ps #(
      .LEVELS(LEVELS),
      .LANES (LANES)
  ) u_ps (
      .s_psum (psum_in),
      .s_x    (x_in),
      .s_level(look_level),
      .s_pos  (pos),
      .m_psum (psum_out)
  );

  // information bits appended after the last split
  assign slice = polar_transform(x_copy) >> slice_shift;
  assign slice_wide = {{(KMAX - LANES) {1'b0}}, slice} << info_count;

  always @(posedge clk) begin
    // node preparation
    if (search_step) begin
      x_reg <= s_hard;
      parity_reg <= 1'b0;
      src_reg <= PATH_NUMBER;
    end else if (prep_step & is_spc) begin
      x_reg <= parity ? x_own ^ lane_bit(s_first_index) : x_own;
      parity_reg <= parity;
    end else if (prep2_step & is_rep) begin
      x_reg <= prefer_one ? node_mask : {LANES{1'b0}};
    end else if (select_step & (|s_pick)) begin
      x_reg <= x_copy;
      parity_reg <= parity_copy;
      src_reg <= src_copy;
    end

    // flipped node bits and next costs of both candidates
    if (rank_step) begin
      xflip_reg <= x_own ^ flip_own;
      cost_reg[0+:COST_W] <= parity_reg ? odd_own : even_own;
      cost_reg[COST_W+:COST_W] <= (parity_reg ^ is_spc) ? odd_own : even_own;
    end

    // candidates 2l and 2l + 1
    if (prep_step & is_rate1) begin
      cand_pm_reg[0+:PM_W] <= pm;
      cand_pm_reg[PM_W+:PM_W] <= add_metric(pm, {{(PM_W - MAG_W) {1'b0}}, s_first_mag});
    end else if (prep2_step & is_rep) begin
      cand_pm_reg[0+:PM_W] <= prefer_one ? rep_pos : rep_neg;
      cand_pm_reg[PM_W+:PM_W] <= prefer_one ? rep_neg : rep_pos;
    end else if (prep2_step) begin
      cand_pm_reg[0+:PM_W] <= pm;
      cand_pm_reg[PM_W+:PM_W] <= add_metric(pm, {{(PM_W - COST_W) {1'b0}}, spc_cost});
    end else if (select_step & ~last_split) begin
      cand_pm_reg[0+:PM_W] <= metric;
      cand_pm_reg[PM_W+:PM_W] <= add_metric(metric, {{(PM_W - COST_W) {1'b0}}, cost});
    end

    // path metric
    if (start) begin
      pm_reg <= {PM_W{1'b0}};
    end else if (sum_rate0) begin
      pm_reg <= add_metric(pm, s_neg_sum);
    end else if (prep_step & is_spc & parity) begin
      pm_reg <= add_metric(pm, {{(PM_W - MAG_W) {1'b0}}, s_first_mag});
    end else if (select_step & (|s_pick)) begin
      pm_reg <= metric;
    end

    // pointers
    if (start) begin
      ptr_reg <= {MEM_STAGES{PATH_NUMBER}};
    end else if (select_step & (|s_pick)) begin
      ptr_reg <= ptr_copy;
    end else if (ex_valid) begin
      for (stage_index = 1; stage_index <= MEM_STAGES; stage_index = stage_index + 1) begin
        if (ex_stage == stage_index[STAGE_W-1:0]) begin
          ptr_reg[(stage_index-1)*PATH_W+:PATH_W] <= PATH_NUMBER;
        end
      end
    end

    // partial sums
    if (rate0_done | (select_step & (|s_pick))) begin
      psum_reg <= psum_out;
    end

    // decisions
    if (start) begin
      bits_reg <= {KMAX{1'b0}};
    end else if (select_step & (|s_pick)) begin
      bits_reg <= last_split ? bits_copy | slice_wide : bits_copy;
    end
  end

  assign m_pm = pm_reg;
  assign m_ptr = ptr_reg;
  assign m_psum = psum_reg;
  assign m_bits = bits_reg;
  assign m_x = x_reg;
  assign m_xflip = xflip_reg;
  assign m_parity = parity_reg;
  assign m_src = src_reg;
  assign m_cand_pm = cand_pm_reg;
  assign m_cost = cost_reg;

endmodule
