// CRC and RNTI check of the eight decoded paths of every decode.
//
// The descriptor at the head of the queue selects a context, and we copy the
// sizes, sets and RNTI table of its snapshot into registers before taking
// paths. Each path is deinterleaved and checked in about 15 cycles, and the
// first passing one becomes the result. The decode ends with a verdict and,
// for a hit, a result pushed into the queue ahead of the output stage.
`include "kpd_defs.vh"

module kpd_crc (
    input  wire                        clk,
    input  wire                        rst_n,
    input  wire                        dp_rst_n,
    input  wire                        crcq_push,
    input  wire [     `KPD_DESC_W-1:0] crcq_desc,
    input  wire [     `KPD_CELL_W-1:0] crcq_cell,
    input  wire [      `KPD_CTX_W-1:0] crcq_ctx,
    input  wire [      `KPD_SEQ_W-1:0] crcq_seq,
    output wire                        crcq_full,
    input  wire                        snap_wr_en,
    input  wire [`KPD_SNAP_ADDR_W-1:0] snap_wr_addr,
    input  wire [                31:0] snap_wr_data,
    input  wire                        s_valid,
    output wire                        s_ready,
    input  wire [       `KPD_KMAX-1:0] s_bits,
    input  wire [       `KPD_PM_W-1:0] s_pm,
    input  wire                        s_last,
    input  wire [      `KPD_SEQ_W-1:0] s_seq,
    input  wire [        `KPD_K_W-1:0] s_k,
    output wire                        verdict_valid,
    output wire [     `KPD_CELL_W-1:0] verdict_cell,
    output wire [      `KPD_CTX_W-1:0] verdict_ctx,
    output wire                        m_axis_dci_tvalid,
    input  wire                        m_axis_dci_tready,
    output wire [`KPD_DCI_TDATA_W-1:0] m_axis_dci_tdata,
    output wire                        m_axis_dci_tlast,
    output wire                        result_event,
    output wire [                 4:0] result_level
);

  `include "kpd_tab_crc.vh"
  `include "kpd_tab_ilv.vh"

  localparam QUEUE_W = 4;
  localparam ENTRY_W = `KPD_DESC_W + `KPD_CELL_W + `KPD_CTX_W + `KPD_SEQ_W;
  localparam RESULT_W = `KPD_DCI_TDATA_W + `KPD_AMAX;
  localparam SIZES = 4;
  localparam SETS = `KPD_SETS_PER_BWP;
  localparam RNTIS = 16;
  localparam RNTI_W = 16;
  localparam TYPE_W = 3;
  localparam TYPES = 8;
  localparam MARGIN_W = 12;

  // snapshot reads: header, four sizes, ten sets, sixteen RNTIs
  localparam READ_W = 5;
  localparam [READ_W-1:0] READ_SIZE = 5'd1;
  localparam [READ_W-1:0] READ_SET = READ_SIZE + SIZES;
  localparam [READ_W-1:0] READ_RNTI = READ_SET + SETS;
  localparam [READ_W-1:0] READ_LAST = READ_RNTI + RNTIS - 1;

  // states
  localparam STATE_W = 4;
  localparam [STATE_W-1:0] S_IDLE = 4'd0;
  localparam [STATE_W-1:0] S_LOAD = 4'd1;
  localparam [STATE_W-1:0] S_PREP = 4'd2;
  localparam [STATE_W-1:0] S_WAIT = 4'd3;
  localparam [STATE_W-1:0] S_PATH = 4'd4;
  localparam [STATE_W-1:0] S_CHECK = 4'd5;
  localparam [STATE_W-1:0] S_DECIDE = 4'd6;
  localparam [STATE_W-1:0] S_FINISH = 4'd7;
  localparam [STATE_W-1:0] S_PUSH = 4'd8;

  // descriptor queue
  wire                        desc_ready;
  wire                        desc_valid;
  wire [         ENTRY_W-1:0] desc_entry;
  wire [           QUEUE_W:0] desc_level;
  wire                        desc_pop;
  wire [     `KPD_DESC_W-1:0] head_desc;
  wire [     `KPD_CELL_W-1:0] head_cell;
  wire [      `KPD_CTX_W-1:0] head_ctx;
  wire [      `KPD_SEQ_W-1:0] head_seq;

  // result queue
  wire                        result_push;
  wire                        result_ready;
  wire [        RESULT_W-1:0] result_entry;
  wire                        result_valid;
  wire                        result_take;
  wire [        RESULT_W-1:0] result_head;

  // snapshot copy
  wire                        ram_en;
  wire [`KPD_SNAP_ADDR_W-1:0] ram_addr;
  wire [                31:0] ram_rdata;
  wire                        read_en;
  wire [                 5:0] read_word;

  // path datapath
  wire                        path_start;
  wire                        path_done;
  wire [                23:0] path_syndrome;
  wire [       `KPD_AMAX-1:0] path_info;

  // control state
  reg  [         STATE_W-1:0] state_reg;
  reg  [          READ_W-1:0] read_index_reg;
  reg                         read_pending_reg;
  reg  [          READ_W-1:0] capture_index_reg;
  reg                         last_reg;
  reg                         winner_reg;
  reg                         verdict_reg;
  reg  [     `KPD_CELL_W-1:0] verdict_cell_reg;
  reg  [      `KPD_CTX_W-1:0] verdict_ctx_reg;

  // snapshot fields of the decode
  reg  [    `KPD_FRAME_W-1:0] frame_reg;
  reg  [     `KPD_SLOT_W-1:0] slot_reg;
  reg  [      `KPD_BWP_W-1:0] bwp_reg;
  reg  [  SIZES*`KPD_A_W-1:0] size_a_reg;
  reg  [     SIZES*TYPES-1:0] size_types_reg;
  reg  [      SETS*TYPES-1:0] set_types_reg;
  reg  [            SETS-1:0] set_css_reg;
  reg  [    RNTIS*RNTI_W-1:0] rnti_value_reg;
  reg  [    RNTIS*TYPE_W-1:0] rnti_type_reg;
  reg  [           RNTIS-1:0] rnti_valid_reg;

  // per-decode constants
  reg  [        `KPD_K_W-1:0] decode_k_reg;
  reg  [       `KPD_KMAX-1:0] select_reg;
  reg  [        `KPD_K_W-1:0] shift_reg;
  reg  [                23:0] ones_reg;
  reg  [           RNTIS-1:0] rnti_usable_reg;
  reg  [           SIZES-1:0] size_usable_reg;
  reg  [       `KPD_AMAX-1:0] info_mask_reg;
  reg  [ SIZES*`KPD_AMAX-1:0] size_mask_reg;

  // per-path results
  reg  [       `KPD_PM_W-1:0] pm_reg;
  reg                         hit_reg;
  reg  [          TYPE_W-1:0] hit_type_reg;
  reg  [           SIZES-1:0] pad_ok_reg;

  // winner
  reg  [       `KPD_PM_W-1:0] win_pm_reg;
  reg  [       `KPD_PM_W-1:0] other_pm_reg;
  reg  [          TYPE_W-1:0] win_type_reg;
  reg  [        `KPD_A_W-1:0] win_size_reg;
  reg  [       `KPD_AMAX-1:0] payload_reg;
  reg  [`KPD_DCI_TDATA_W-1:0] header_reg;

  // rst_n also clears the datapath, whatever drives dp_rst_n
  wire                        datapath_rst_n;

  // descriptor fields
  wire [        `KPD_A_W-1:0] decode_a;
  wire [           SIZES-1:0] desc_sizes;
  wire [           TYPES-1:0] desc_types;
  wire [            SETS-1:0] desc_sets;

  assign datapath_rst_n = rst_n & dp_rst_n;
  assign head_desc      = desc_entry[`KPD_DESC_W-1:0];
  assign head_cell      = desc_entry[`KPD_DESC_W+:`KPD_CELL_W];
  assign head_ctx       = desc_entry[`KPD_DESC_W+`KPD_CELL_W+:`KPD_CTX_W];
  assign head_seq       = desc_entry[ENTRY_W-1-:`KPD_SEQ_W];
  assign decode_a       = decode_k_reg - 8'd24;
  assign desc_sizes     = head_desc[`KPD_D_SIZE_MASK];
  assign desc_types     = head_desc[`KPD_D_RNTI_MASK];
  assign desc_sets      = head_desc[`KPD_D_SET_MASK];

  kpd_fifo #(
      .WIDTH  (ENTRY_W),
      .DEPTH_W(QUEUE_W)
  ) u_desc_queue (
      .clk    (clk),
      .rst_n  (datapath_rst_n),
      .s_valid(crcq_push),
      .s_ready(desc_ready),
      .s_data ({crcq_seq, crcq_ctx, crcq_cell, crcq_desc}),
      .m_valid(desc_valid),
      .m_ready(desc_pop),
      .m_data (desc_entry),
      .level  (desc_level)
  );

  assign crcq_full = ~desc_ready;

  // snapshot copy, writes first
  assign read_en = (state_reg == S_LOAD) & (read_index_reg <= READ_LAST) & ~snap_wr_en;
  assign read_word = (read_index_reg == 5'd0) ? `KPD_SW_HEADER :
                     (read_index_reg < READ_RNTI) ? {1'b0, read_index_reg} + 6'd3 :
                     {1'b0, read_index_reg} + 6'd17;
  assign ram_en = snap_wr_en | read_en;
  assign ram_addr = snap_wr_en ? snap_wr_addr : {head_cell, head_ctx, read_word};

  kpd_ram_sp #(
      .DEPTH (`KPD_CTX_PER_CELL * `KPD_CELLS * `KPD_SNAP_WORDS),
      .WIDTH (32),
      .ADDR_W(`KPD_SNAP_ADDR_W)
  ) u_snapshot (
      .clk  (clk),
      .en   (ram_en),
      .we   (snap_wr_en),
      .addr (ram_addr),
      .wdata(snap_wr_data),
      .rdata(ram_rdata)
  );

  integer item;

  always @(posedge clk) begin
    if (read_pending_reg) begin
      if (capture_index_reg == 5'd0) begin
        frame_reg <= ram_rdata[9:0];
        slot_reg  <= ram_rdata[16:10];
        bwp_reg   <= ram_rdata[18:17];
      end
      for (item = 0; item < SIZES; item = item + 1) begin
        if (capture_index_reg == READ_SIZE + item[READ_W-1:0]) begin
          size_a_reg[item*`KPD_A_W+:`KPD_A_W] <= ram_rdata[7:0];
          size_types_reg[item*TYPES+:TYPES]   <= ram_rdata[23:16];
        end
      end
      for (item = 0; item < SETS; item = item + 1) begin
        if (capture_index_reg == READ_SET + item[READ_W-1:0]) begin
          set_types_reg[item*TYPES+:TYPES] <= ram_rdata[7:0];
          set_css_reg[item]                <= ram_rdata[8];
        end
      end
      for (item = 0; item < RNTIS; item = item + 1) begin
        if (capture_index_reg == READ_RNTI + item[READ_W-1:0]) begin
          rnti_value_reg[item*RNTI_W+:RNTI_W] <= ram_rdata[15:0];
          rnti_type_reg[item*TYPE_W+:TYPE_W]  <= ram_rdata[18:16];
          rnti_valid_reg[item]                <= ram_rdata[31];
        end
      end
    end
  end

  // per-decode constants
  reg [`KPD_A_W-1:0] size_a;
  reg [SIZES*`KPD_AMAX-1:0] size_mask_next;
  reg [SIZES-1:0] size_usable_next;
  integer size;

  always @* begin
    for (size = 0; size < SIZES; size = size + 1) begin
      size_a = size_a_reg[size*`KPD_A_W+:`KPD_A_W];
      size_mask_next[size*`KPD_AMAX+:`KPD_AMAX] = ~({`KPD_AMAX{1'b1}} << size_a);
      size_usable_next[size] = desc_sizes[size] & (size_a != 8'd0) & (size_a <= decode_a);
    end
  end

  // The head of the queue holds still from S_IDLE to S_PUSH, so its K is
  // taken during the copy to keep the queue's read mux off the select compare.
  always @(posedge clk) begin
    if (state_reg == S_LOAD) decode_k_reg <= head_desc[`KPD_D_K];
    if (state_reg == S_PREP) begin
      for (item = 0; item < `KPD_KMAX; item = item + 1) begin
        select_reg[item] <= (kpd_tab_ilv(item[7:0]) >= 8'd164 - decode_k_reg);
      end
      shift_reg     <= 8'd164 - decode_k_reg;
      ones_reg      <= kpd_tab_crc_ones(decode_k_reg);
      info_mask_reg <= ~({`KPD_AMAX{1'b1}} << decode_a);
      for (item = 0; item < RNTIS; item = item + 1) begin
        rnti_usable_reg[item] <= rnti_valid_reg[item] & desc_types[rnti_type_reg[item*TYPE_W+:TYPE_W]];
      end
      size_mask_reg   <= size_mask_next;
      size_usable_reg <= size_usable_next;
    end
  end

  // path check
  assign path_start = (state_reg == S_WAIT) & s_valid & s_ready & ~winner_reg;

  kpd_crc_path u_path (
      .clk     (clk),
      .rst_n   (datapath_rst_n),
      .start   (path_start),
      .bits    (s_bits),
      .select  (select_reg),
      .shift   (shift_reg),
      .ones    (ones_reg),
      .done    (path_done),
      .syndrome(path_syndrome),
      .info    (path_info)
  );

  // RNTI match, lowest index first
  reg                 rnti_hit;
  reg [   TYPE_W-1:0] rnti_type;
  reg [    SIZES-1:0] pad_ok;
  reg [`KPD_AMAX-1:0] pad_mask;

  always @* begin
    rnti_hit  = 1'b0;
    rnti_type = {TYPE_W{1'b0}};
    for (item = RNTIS - 1; item >= 0; item = item - 1) begin
      if (rnti_usable_reg[item] && path_syndrome[23:16] == 8'd0 &&
          path_syndrome[15:0] == rnti_value_reg[item*RNTI_W+:RNTI_W]) begin
        rnti_hit  = 1'b1;
        rnti_type = rnti_type_reg[item*TYPE_W+:TYPE_W];
      end
    end
    for (item = 0; item < SIZES; item = item + 1) begin
      pad_mask = info_mask_reg & ~size_mask_reg[item*`KPD_AMAX+:`KPD_AMAX];
      pad_ok[item] = ~|(path_info & pad_mask);
    end
  end

  // size choice, lowest qualifying index
  reg                 pass;
  reg [ `KPD_A_W-1:0] pass_size;
  reg [`KPD_AMAX-1:0] pass_payload;
  reg [    SIZES-1:0] qualify;
  reg [    TYPES-1:0] size_types;

  always @* begin
    pass = 1'b0;
    pass_size = {`KPD_A_W{1'b0}};
    pass_payload = {`KPD_AMAX{1'b0}};
    for (item = 0; item < SIZES; item = item + 1) begin
      size_types = size_types_reg[item*TYPES+:TYPES];
      qualify[item] = hit_reg & size_usable_reg[item] & pad_ok_reg[item] & size_types[hit_type_reg];
    end
    for (item = SIZES - 1; item >= 0; item = item - 1) begin
      if (qualify[item]) begin
        pass = 1'b1;
        pass_size = size_a_reg[item*`KPD_A_W+:`KPD_A_W];
        pass_payload = path_info & size_mask_reg[item*`KPD_AMAX+:`KPD_AMAX];
      end
    end
  end

  // reported set: CSS before USS, then ascending index
  reg [ SETS-1:0] set_match;
  reg [ SETS-1:0] set_pick;
  reg [      3:0] set_local;
  reg [      5:0] set_index;
  reg [TYPES-1:0] set_types;

  always @* begin
    for (item = 0; item < SETS; item = item + 1) begin
      set_types = set_types_reg[item*TYPES+:TYPES];
      set_match[item] = desc_sets[item] & set_types[win_type_reg];
    end
    set_pick  = (|(set_match & set_css_reg)) ? (set_match & set_css_reg) : set_match;
    set_local = 4'd0;
    for (item = SETS - 1; item >= 0; item = item - 1) begin
      if (set_pick[item]) set_local = item[3:0];
    end
    set_index = {1'b0, bwp_reg, 3'b000} + {3'b000, bwp_reg, 1'b0} + {2'b00, set_local};
  end

  // margin, saturated to 12 bits signed
  wire [ `KPD_PM_W:0] margin_wide;
  wire [MARGIN_W-1:0] margin;

  assign margin_wide = {1'b0, other_pm_reg} - {1'b0, win_pm_reg};
  assign margin = (margin_wide[`KPD_PM_W] & ~margin_wide[`KPD_PM_W-1]) ? 12'h800 :
                  (~margin_wide[`KPD_PM_W] & margin_wide[`KPD_PM_W-1]) ? 12'h7ff :
                  margin_wide[MARGIN_W-1:0];

  // control
  wire path_take;
  wire [`KPD_PM_W-1:0] pm_in;

  assign s_ready     = (state_reg == S_WAIT) & datapath_rst_n;
  assign path_take   = s_valid & s_ready;
  assign pm_in       = (state_reg == S_WAIT) ? s_pm : pm_reg;
  assign desc_pop    = (state_reg == S_PUSH) & (~winner_reg | result_ready);
  assign result_push = (state_reg == S_PUSH) & winner_reg & result_ready;

  always @(posedge clk) begin
    if (!datapath_rst_n) begin
      state_reg         <= S_IDLE;
      read_index_reg    <= {READ_W{1'b0}};
      read_pending_reg  <= 1'b0;
      capture_index_reg <= {READ_W{1'b0}};
      last_reg          <= 1'b0;
      winner_reg        <= 1'b0;
      verdict_reg       <= 1'b0;
      verdict_cell_reg  <= {`KPD_CELL_W{1'b0}};
      verdict_ctx_reg   <= {`KPD_CTX_W{1'b0}};
      other_pm_reg      <= {`KPD_PM_W{1'b1}};
    end else begin
      read_pending_reg  <= read_en;
      capture_index_reg <= read_index_reg;
      verdict_reg       <= desc_pop;
      if (desc_pop) begin
        verdict_cell_reg <= head_cell;
        verdict_ctx_reg  <= head_ctx;
      end
      case (state_reg)
        S_IDLE: begin
          read_index_reg <= {READ_W{1'b0}};
          if (desc_valid) state_reg <= S_LOAD;
        end
        S_LOAD: begin
          if (read_en) read_index_reg <= read_index_reg + 1'b1;
          if (read_pending_reg && capture_index_reg == READ_LAST) state_reg <= S_PREP;
        end
        S_PREP: begin
          winner_reg   <= 1'b0;
          other_pm_reg <= {`KPD_PM_W{1'b1}};
          state_reg    <= S_WAIT;
        end
        S_WAIT: begin
          if (path_take) begin
            last_reg <= s_last;
            if (winner_reg) begin
              if (pm_in < other_pm_reg) other_pm_reg <= pm_in;
              if (s_last) state_reg <= S_FINISH;
            end else begin
              state_reg <= S_PATH;
            end
          end
        end
        S_PATH: begin
          if (path_done) state_reg <= S_CHECK;
        end
        S_CHECK: begin
          state_reg <= S_DECIDE;
        end
        S_DECIDE: begin
          if (pass) winner_reg <= 1'b1;
          else if (pm_in < other_pm_reg) other_pm_reg <= pm_in;
          state_reg <= last_reg ? S_FINISH : S_WAIT;
        end
        S_FINISH: begin
          state_reg <= S_PUSH;
        end
        S_PUSH: begin
          if (desc_pop) state_reg <= S_IDLE;
        end
        default: state_reg <= S_IDLE;
      endcase
    end
  end

  // path data
  always @(posedge clk) begin
    if (path_take) pm_reg <= s_pm;
    if (state_reg == S_CHECK) begin
      hit_reg      <= rnti_hit;
      hit_type_reg <= rnti_type;
      pad_ok_reg   <= pad_ok;
    end
    if (state_reg == S_DECIDE && pass) begin
      win_pm_reg   <= pm_reg;
      win_type_reg <= hit_type_reg;
      win_size_reg <= pass_size;
      payload_reg  <= pass_payload;
    end
    if (state_reg == S_FINISH) begin
      header_reg <= {
        1'b0,
        margin,
        win_size_reg,
        win_type_reg,
        head_desc[`KPD_D_CCE],
        head_desc[`KPD_D_AL],
        set_index,
        head_desc[`KPD_D_FIRST_SYM],
        slot_reg,
        frame_reg,
        head_cell
      };
    end
  end

  // result queue and port
  assign result_entry = {payload_reg, header_reg};

  kpd_fifo #(
      .WIDTH  (RESULT_W),
      .DEPTH_W(QUEUE_W)
  ) u_result_queue (
      .clk    (clk),
      .rst_n  (datapath_rst_n),
      .s_valid(result_push),
      .s_ready(result_ready),
      .s_data (result_entry),
      .m_valid(result_valid),
      .m_ready(result_take),
      .m_data (result_head),
      .level  (result_level)
  );

  kpd_crc_out #(
      .ENTRY_W(RESULT_W)
  ) u_out (
      .clk              (clk),
      .rst_n            (rst_n),
      .dp_rst_n         (dp_rst_n),
      .s_valid          (result_valid),
      .s_ready          (result_take),
      .s_data           (result_head),
      .m_axis_dci_tvalid(m_axis_dci_tvalid),
      .m_axis_dci_tready(m_axis_dci_tready),
      .m_axis_dci_tdata (m_axis_dci_tdata),
      .m_axis_dci_tlast (m_axis_dci_tlast)
  );

  // Path K and sequence number are compared with the descriptor by the bound
  // checker, and the remaining fields are not needed for the check.
  wire unused_fields;

  assign unused_fields = ^{s_seq, s_k, head_seq, desc_level, head_desc[`KPD_DESC_W-1:53],
                           head_desc[`KPD_D_CLASS], head_desc[`KPD_D_SCR_RNTI], head_desc[`KPD_D_LAST_SYM],
                           head_desc[`KPD_D_CORESET], ram_rdata[30:24]};

  // result_level counts the queue only, not the entry held by the output stage
  assign result_event = result_push;
  assign verdict_valid = verdict_reg;
  assign verdict_cell = verdict_cell_reg;
  assign verdict_ctx = verdict_ctx_reg;

endmodule
