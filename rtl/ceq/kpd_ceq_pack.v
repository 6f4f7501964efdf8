// LLR packer, output FIFO and credit return of kpd_ceq
//
// Each group token adds three payload REs to the beat being filled. A full
// beat, and the partial beat at a PRB whose run does not go on to the next
// PRB, are written to a small write buffer, so a token can leave two beats.
// The FIFO keeps its beats in one single-port RAM between the write buffer
// and a small read buffer that drives m_axis_llr, and beats skip the RAM
// whenever it is empty. A close marker is held as one zero-REG entry and only
// split into its two beats at the output.
`include "kpd_ceq_defs.vh"

module kpd_ceq_pack (
    input  wire                             clk,
    input  wire                             rst_n,
    input  wire                             eq_valid,
    input  wire                             eq_marker,
    input  wire                             eq_zero_valid,
    input  wire [      `KPD_CEQ_CELL_W-1:0] eq_cell,
    input  wire [      `KPD_CEQ_SLOT_W-1:0] eq_slot,
    input  wire [       `KPD_CEQ_SYM_W-1:0] eq_symbol,
    input  wire [       `KPD_CEQ_PRB_W-1:0] eq_prb,
    input  wire [     `KPD_CEQ_GROUP_W-1:0] eq_group,
    input  wire                             eq_run_end,
    input  wire                             eq_adjacent,
    input  wire                             eq_tlast,
    input  wire [    `KPD_CEQ_CREDIT_W-1:0] eq_credit,
    input  wire [`KPD_CEQ_GROUP_LLRS_W-1:0] eq_llr,
    output wire                             m_axis_llr_tvalid,
    input  wire                             m_axis_llr_tready,
    output wire [ `KPD_CEQ_LLR_TDATA_W-1:0] m_axis_llr_tdata,
    output wire [ `KPD_CEQ_LLR_TUSER_W-1:0] m_axis_llr_tuser,
    output wire                             m_axis_llr_tlast,
    output wire [`KPD_CEQ_CREDIT_CNT_W-1:0] credit_return
);

  localparam TDATA_W = `KPD_CEQ_LLR_TDATA_W;
  localparam TUSER_W = `KPD_CEQ_LLR_TUSER_W;
  localparam GROUP_W = `KPD_CEQ_GROUP_LLRS_W;
  localparam SLOT_W = 2 * `KPD_CEQ_LLR_W;
  localparam SLOTS = `KPD_CEQ_RES_PER_BEAT;
  localparam PAYLOAD = `KPD_CEQ_PAYLOAD_RES;
  localparam MERGED_W = (SLOTS + 2) * SLOT_W;

  // FIFO entry: beat, tlast and the zero-REG flag in the RAM's spare bit
  localparam ENTRY_W = `KPD_CEQ_FIFO_WIDTH + 1;
  localparam TLAST_BIT = TDATA_W + TUSER_W;
  localparam ZERO_BIT = TLAST_BIT + 1;

  // buffer sizes, see the write buffer bound below
  localparam WRITE_BUFFER_DEPTH = 4;
  localparam READ_BUFFER_DEPTH = 4;
  localparam RAM_DEPTH = 256;
  localparam RAM_ADDR_W = 8;
  localparam PTR_W = `KPD_CEQ_FIFO_ADDR_W;

  localparam [3:0] LAST_RE = `KPD_CEQ_REG_RES - 1;
  localparam [3:0] FULL_NRE = `KPD_CEQ_RES_PER_BEAT;

  // beat being filled, slots past fill_count are zero
  reg  [                      2:0] fill_count_reg;
  reg  [              TDATA_W-1:0] fill_data_reg;
  reg  [       `KPD_CEQ_PRB_W-1:0] fill_prb_reg;
  reg  [                      3:0] fill_re_reg;

  // packing
  wire                             group_token;
  wire                             marker_token;
  wire [                      3:0] group_re;
  wire [                      3:0] fill_count;
  wire [             MERGED_W-1:0] merged;
  wire                             full;
  wire                             flush;
  wire [                      3:0] total;
  wire [                      3:0] rest;
  wire [                      3:0] rest_re;
  wire                             emit_first;
  wire                             emit_second;
  wire                             first_fresh;
  wire [       `KPD_CEQ_PRB_W-1:0] first_prb;
  wire [                      3:0] first_re;
  wire [                      3:0] first_nre;
  wire [              TUSER_W-1:0] first_user;
  wire [              TUSER_W-1:0] second_user;
  wire [              ENTRY_W-1:0] first_entry;
  wire [              ENTRY_W-1:0] second_entry;
  wire [                      1:0] push_count;

  // credits
  wire [                      1:0] started;
  wire [                      1:0] token_return;
  reg  [`KPD_CEQ_CREDIT_CNT_W-1:0] credit_return_reg;

  // write buffer
  reg  [              ENTRY_W-1:0] write_buffer_mem        [0:WRITE_BUFFER_DEPTH-1];
  reg  [                      1:0] write_buffer_rd_ptr_reg;
  reg  [                      1:0] write_buffer_wr_ptr_reg;
  reg  [                      2:0] write_buffer_count_reg;
  wire [              ENTRY_W-1:0] write_buffer_head;
  wire                             write_buffer_pop;

  // RAM section
  reg  [                PTR_W-1:0] ram_rd_ptr_reg;
  reg  [                PTR_W-1:0] ram_wr_ptr_reg;
  reg  [                  PTR_W:0] ram_count_reg;
  reg                              read_inflight_reg;
  wire                             ram_empty;
  wire                             ram_en;
  wire [           RAM_ADDR_W-1:0] ram_addr;
  wire [              ENTRY_W-1:0] ram_rdata;

  // read buffer
  reg  [              ENTRY_W-1:0] read_buffer_mem         [ 0:READ_BUFFER_DEPTH-1];
  reg  [                      1:0] read_buffer_rd_ptr_reg;
  reg  [                      1:0] read_buffer_wr_ptr_reg;
  reg  [                      2:0] read_buffer_count_reg;
  wire                             read_buffer_push;
  wire [              ENTRY_W-1:0] read_buffer_push_data;
  wire                             read_buffer_pop;

  // port arbitration
  wire                             can_skip;
  wire                             do_skip;
  wire                             do_write;
  wire                             do_read;

  // output
  reg                              second_half_reg;
  wire [              ENTRY_W-1:0] head;
  wire                             head_zero;
  wire                             handshake;
  wire [              TUSER_W-1:0] stored_user;
  wire [              TUSER_W-1:0] head_user;

  // packing
  assign group_token = eq_valid & ~eq_marker;
  assign marker_token = eq_valid & eq_marker;
  assign group_re = {1'b0, eq_group, 1'b0} + {2'b00, eq_group};
  assign fill_count = {1'b0, fill_count_reg};

  // the group's REs land right after the slots already filled
  assign merged = {{(MERGED_W - TDATA_W) {1'b0}}, fill_data_reg} |
      ({{(MERGED_W - GROUP_W) {1'b0}}, eq_llr} << (SLOT_W * fill_count_reg));

  assign total = fill_count + PAYLOAD;
  assign full = total >= FULL_NRE;
  assign rest = total - FULL_NRE;
  assign rest_re = group_re + (FULL_NRE - fill_count);
  assign flush = eq_run_end | eq_tlast | ((eq_group == 2'd2) & ~eq_adjacent);

  assign emit_first = marker_token ? eq_zero_valid : (group_token & (full | flush));
  assign emit_second = group_token & full & flush & (rest != 4'd0);
  assign push_count = {1'b0, emit_first} + {1'b0, emit_second};

  assign first_fresh = fill_count_reg == 3'd0;
  assign first_prb = (first_fresh | marker_token) ? eq_prb : fill_prb_reg;
  assign first_re = marker_token ? 4'd0 : (first_fresh ? group_re : fill_re_reg);
  assign first_nre = (full | marker_token) ? FULL_NRE : total;

  assign first_user[`KPD_CEQ_LU_CELL] = eq_cell;
  assign first_user[`KPD_CEQ_LU_SLOT] = eq_slot;
  assign first_user[`KPD_CEQ_LU_SYM] = eq_symbol;
  assign first_user[`KPD_CEQ_LU_REG] = first_prb;
  assign first_user[`KPD_CEQ_LU_RE] = first_re;
  assign first_user[`KPD_CEQ_LU_NRE] = first_nre;

  assign second_user[`KPD_CEQ_LU_CELL] = eq_cell;
  assign second_user[`KPD_CEQ_LU_SLOT] = eq_slot;
  assign second_user[`KPD_CEQ_LU_SYM] = eq_symbol;
  assign second_user[`KPD_CEQ_LU_REG] = eq_prb;
  assign second_user[`KPD_CEQ_LU_RE] = rest_re;
  assign second_user[`KPD_CEQ_LU_NRE] = rest;

  assign first_entry = {
    marker_token,
    group_token & eq_tlast & ~emit_second,
    first_user,
    merged[TDATA_W-1:0] & {TDATA_W{group_token}}
  };
  assign second_entry = {
    1'b0, eq_tlast, second_user, {(TDATA_W - 2 * SLOT_W) {1'b0}}, merged[MERGED_W-1:TDATA_W]
  };

  always @(posedge clk) begin
    if (!rst_n) begin
      fill_count_reg <= 3'd0;
      fill_data_reg  <= {TDATA_W{1'b0}};
      fill_prb_reg   <= {`KPD_CEQ_PRB_W{1'b0}};
      fill_re_reg    <= 4'd0;
    end else if (group_token) begin
      if (flush) begin
        fill_count_reg <= 3'd0;
        fill_data_reg  <= {TDATA_W{1'b0}};
      end else if (full) begin
        fill_count_reg <= rest[2:0];
        fill_data_reg  <= {{(TDATA_W - 2 * SLOT_W) {1'b0}}, merged[MERGED_W-1:TDATA_W]};
        fill_prb_reg   <= eq_prb;
        fill_re_reg    <= rest_re;
      end else begin
        fill_count_reg <= total[2:0];
        fill_data_reg  <= merged[TDATA_W-1:0];
        if (first_fresh) begin
          fill_prb_reg <= eq_prb;
          fill_re_reg  <= group_re;
        end
      end
    end
  end

  // Every token keeps one credit for each beat it starts and returns the
  // rest at once. A run's unused credits must not wait for its end, because
  // a run of more than about 70 PRBs would then use up the 128 credits.
  assign started = group_token ? {1'b0, first_fresh | (rest != 4'd0 && full)} :
      {marker_token & eq_zero_valid, 1'b0};
  assign token_return = (eq_valid && eq_credit >= started) ? eq_credit - started : 2'd0;

  always @(posedge clk) begin
    if (!rst_n) begin
      credit_return_reg <= {`KPD_CEQ_CREDIT_CNT_W{1'b0}};
    end else begin
      credit_return_reg <= {{(`KPD_CEQ_CREDIT_CNT_W - 2) {1'b0}}, token_return} +
          {{(`KPD_CEQ_CREDIT_CNT_W - 1) {1'b0}}, handshake};
    end
  end

  // The write buffer stays at three entries or fewer, which is what the
  // arbitration below relies on. It gives up one entry in every cycle in
  // which it holds two or more, and only a token that follows two tokens
  // without a beat can push two entries.
  always @(posedge clk) begin
    if (emit_first) write_buffer_mem[write_buffer_wr_ptr_reg] <= first_entry;
    if (emit_second) write_buffer_mem[write_buffer_wr_ptr_reg+2'd1] <= second_entry;
  end

  assign write_buffer_head = write_buffer_mem[write_buffer_rd_ptr_reg];
  assign write_buffer_pop  = do_skip | do_write;

  always @(posedge clk) begin
    if (!rst_n) begin
      write_buffer_rd_ptr_reg <= 2'd0;
      write_buffer_wr_ptr_reg <= 2'd0;
      write_buffer_count_reg  <= 3'd0;
    end else begin
      write_buffer_wr_ptr_reg <= write_buffer_wr_ptr_reg + push_count;
      write_buffer_rd_ptr_reg <= write_buffer_rd_ptr_reg + {1'b0, write_buffer_pop};
      write_buffer_count_reg  <= write_buffer_count_reg + {1'b0, push_count} - {2'b00, write_buffer_pop};
    end
  end

  // Port arbitration. An entry skips the RAM when everything older is in
  // the read buffer. The RAM takes a write only when the write buffer holds
  // two entries or more, and otherwise reads for the read buffer.
  assign ram_empty = ram_count_reg == {(PTR_W + 1) {1'b0}};
  assign can_skip = ram_empty & ~read_inflight_reg & (read_buffer_count_reg != READ_BUFFER_DEPTH);
  assign do_skip = (write_buffer_count_reg != 3'd0) & can_skip;
  assign do_write = (write_buffer_count_reg >= 3'd2) & ~can_skip;
  assign do_read = ~do_write & ~ram_empty &
      ({1'b0, read_buffer_count_reg} + {3'd0, read_inflight_reg} < READ_BUFFER_DEPTH);

  assign ram_en = do_write | do_read;
  assign ram_addr = {1'b0, do_write ? ram_wr_ptr_reg : ram_rd_ptr_reg};

  kpd_ram_sp #(
      .DEPTH (RAM_DEPTH),
      .WIDTH (ENTRY_W),
      .ADDR_W(RAM_ADDR_W)
  ) u_ram (
      .clk  (clk),
      .en   (ram_en),
      .we   (do_write),
      .addr (ram_addr),
      .wdata(write_buffer_head),
      .rdata(ram_rdata)
  );

  always @(posedge clk) begin
    if (!rst_n) begin
      ram_rd_ptr_reg    <= {PTR_W{1'b0}};
      ram_wr_ptr_reg    <= {PTR_W{1'b0}};
      ram_count_reg     <= {(PTR_W + 1) {1'b0}};
      read_inflight_reg <= 1'b0;
    end else begin
      if (do_write) ram_wr_ptr_reg <= ram_wr_ptr_reg + 1'b1;
      if (do_read) ram_rd_ptr_reg <= ram_rd_ptr_reg + 1'b1;
      ram_count_reg     <= ram_count_reg + {{PTR_W{1'b0}}, do_write} - {{PTR_W{1'b0}}, do_read};
      read_inflight_reg <= do_read;
    end
  end

  // read buffer
  assign read_buffer_push = do_skip | read_inflight_reg;
  assign read_buffer_push_data = read_inflight_reg ? ram_rdata : write_buffer_head;

  always @(posedge clk) begin
    if (read_buffer_push) read_buffer_mem[read_buffer_wr_ptr_reg] <= read_buffer_push_data;
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      read_buffer_rd_ptr_reg <= 2'd0;
      read_buffer_wr_ptr_reg <= 2'd0;
      read_buffer_count_reg  <= 3'd0;
    end else begin
      read_buffer_wr_ptr_reg <= read_buffer_wr_ptr_reg + {1'b0, read_buffer_push};
      read_buffer_rd_ptr_reg <= read_buffer_rd_ptr_reg + {1'b0, read_buffer_pop};
      read_buffer_count_reg  <= read_buffer_count_reg + {2'b00, read_buffer_push} - {2'b00, read_buffer_pop};
    end
  end

  // output, a zero-REG entry leaves as two beats
  assign head = read_buffer_mem[read_buffer_rd_ptr_reg];
  assign head_zero = head[ZERO_BIT];
  assign handshake = m_axis_llr_tvalid & m_axis_llr_tready;
  assign read_buffer_pop = handshake & (~head_zero | second_half_reg);

  always @(posedge clk) begin
    if (!rst_n) begin
      second_half_reg <= 1'b0;
    end else if (handshake) begin
      second_half_reg <= head_zero & ~second_half_reg;
    end
  end

  assign stored_user = head[TDATA_W+:TUSER_W];
  assign head_user[`KPD_CEQ_LU_CELL] = stored_user[`KPD_CEQ_LU_CELL];
  assign head_user[`KPD_CEQ_LU_SLOT] = stored_user[`KPD_CEQ_LU_SLOT];
  assign head_user[`KPD_CEQ_LU_SYM] = stored_user[`KPD_CEQ_LU_SYM];
  assign head_user[`KPD_CEQ_LU_REG] = stored_user[`KPD_CEQ_LU_REG];
  assign head_user[`KPD_CEQ_LU_RE] = second_half_reg ? LAST_RE : stored_user[`KPD_CEQ_LU_RE];
  assign head_user[`KPD_CEQ_LU_NRE] = second_half_reg ? 4'd1 : stored_user[`KPD_CEQ_LU_NRE];

  assign m_axis_llr_tvalid = rst_n & (read_buffer_count_reg != 3'd0);
  assign m_axis_llr_tdata = head[TDATA_W-1:0];
  assign m_axis_llr_tuser = head_user;
  // The buffer RAM has no reset, so tlast is gated to stay known when idle
  assign m_axis_llr_tlast = m_axis_llr_tvalid & (head[TLAST_BIT] | second_half_reg);
  assign credit_return = credit_return_reg;

endmodule
