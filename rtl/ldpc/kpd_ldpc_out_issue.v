// Command head, hard-decision reads and token issue of kpd_ldpc_out
//
// We serve the head command one token a cycle: one read token per 128-bit
// word of a CB from the core holding its sequence number, an end token after
// a job's last CB, and one status token for a DROP or MISSING command. Tokens
// never stall once issued, so a token goes out only while the beat FIFO and
// the status FIFO have a slot for what it may leave there. Read data comes
// back one cycle after the request and is masked to the CB's K' bits for the
// CRC and to its TB bits for the gearbox.
`include "kpd_ldpc_defs.vh"

module kpd_ldpc_out_issue #(
    parameter DATA_SLOTS   = 8,
    parameter STATUS_SLOTS = 4
) (
    input  wire                             clk,
    input  wire                             rst_n,
    // command head
    input  wire                             cmd_valid,
    output wire                             cmd_ready,
    input  wire [     `KPD_LDPC_OUTC_W-1:0] cmd_data,
    // cores
    input  wire [                      1:0] hd_valid,
    input  wire [    2*`KPD_LDPC_SEQ_W-1:0] hd_seq,
    input  wire [   2*`KPD_LDPC_ITER_W-1:0] hd_iters,
    output wire [                      1:0] hd_rd_en,
    output wire [2*`KPD_LDPC_HD_ADDR_W-1:0] hd_rd_addr,
    input  wire [     2*`KPD_LDPC_HD_W-1:0] hd_rd_data,
    output wire [                      1:0] hd_release,
    // slots given back
    input  wire                             beat_done,
    input  wire                             beat_skip,
    input  wire                             status_done,
    // tokens
    output wire                             tok_valid,
    output wire [                      1:0] tok_type,
    output wire [       `KPD_LDPC_HD_W-1:0] tok_crc_word,
    output wire [       `KPD_LDPC_HD_W-1:0] tok_gear_word,
    output wire [                      7:0] tok_gear_bits,
    output wire                             tok_cb_last,
    output wire                             tok_cb_check,
    output wire                             tok_job_first,
    output wire [     `KPD_LDPC_ITER_W-1:0] tok_iters,
    output wire [                      1:0] tok_kind,
    output wire [      `KPD_LDPC_TAG_W-1:0] tok_tag,
    output wire [      `KPD_LDPC_TBS_W-1:0] tok_tbs,
    output wire [        `KPD_LDPC_C_W-1:0] tok_cbs,
    output wire                             tok_crc24a,
    output wire [     `KPD_LDPC_WORD_W-1:0] tok_stored_len
);

  localparam WORD = `KPD_LDPC_HD_W;
  localparam ADDR_W = `KPD_LDPC_HD_ADDR_W;
  localparam SEQ_W = `KPD_LDPC_SEQ_W;
  localparam ITER_W = `KPD_LDPC_ITER_W;
  localparam K_W = `KPD_LDPC_K_W;
  localparam TAG_W = `KPD_LDPC_TAG_W;
  localparam TBS_W = `KPD_LDPC_TBS_W;
  localparam C_W = `KPD_LDPC_C_W;
  localparam LEN_W = `KPD_LDPC_WORD_W;
  localparam BITS_W = 8;
  localparam SLOT_W = 4;

  localparam [1:0] TOKEN_WORD = 2'd0;
  localparam [1:0] TOKEN_END = 2'd1;
  localparam [1:0] TOKEN_STATUS = 2'd2;

  localparam [K_W-1:0] CB_CRC_BITS = 24;
  localparam [K_W-1:0] WORD_BITS = WORD;
  localparam [BITS_W-1:0] FULL_WORD = WORD;
  localparam [SLOT_W-1:0] DATA_LIMIT = DATA_SLOTS;
  localparam [SLOT_W-1:0] STATUS_LIMIT = STATUS_SLOTS;

  // command fields
  wire [       1:0] head_kind;
  wire [ TAG_W-1:0] head_tag;
  wire              head_first;
  wire              head_last;
  wire [ SEQ_W-1:0] head_seq;
  wire [   K_W-1:0] head_kprime;
  wire [   C_W-1:0] head_cbs;
  wire [ TBS_W-1:0] head_tbs;
  wire              head_crc24a;
  wire [ LEN_W-1:0] head_stored_len;
  wire              head_cb_check;
  wire [   K_W-1:0] head_tb_bits;

  // core holding the head CB
  wire [       1:0] core_match;
  wire              core_found;
  wire              core_sel;
  wire [ITER_W-1:0] core_iters;

  // read position inside the CB
  reg               cb_started_reg;
  reg  [   K_W-1:0] crc_left_reg;
  reg  [   K_W-1:0] gear_left_reg;
  reg  [ADDR_W-1:0] addr_reg;
  reg               end_pending_reg;
  wire [   K_W-1:0] crc_left;
  wire [   K_W-1:0] gear_left;
  wire [ADDR_W-1:0] addr;
  wire              word_last;
  wire [BITS_W-1:0] crc_bits;
  wire [BITS_W-1:0] gear_bits;

  // slots
  reg  [SLOT_W-1:0] data_used_reg;
  reg  [SLOT_W-1:0] status_used_reg;
  wire              data_room;
  wire              status_room;

  // issue
  wire              issue_word;
  wire              issue_end;
  wire              issue_status;
  wire              issue_any;
  wire              uses_data;
  wire              uses_status;

  // read request, token stage 0
  reg  [       1:0] rd_en_reg;
  reg  [ADDR_W-1:0] rd_addr_reg;
  reg  [       1:0] release_reg;
  reg               s0_valid_reg;
  reg  [       1:0] s0_type_reg;
  reg               s0_core_reg;
  reg  [BITS_W-1:0] s0_crc_bits_reg;
  reg  [BITS_W-1:0] s0_gear_bits_reg;
  reg               s0_cb_last_reg;
  reg               s0_cb_check_reg;
  reg               s0_job_first_reg;
  reg  [ITER_W-1:0] s0_iters_reg;
  reg  [       1:0] s0_kind_reg;
  reg  [ TAG_W-1:0] s0_tag_reg;
  reg  [ TBS_W-1:0] s0_tbs_reg;
  reg  [   C_W-1:0] s0_cbs_reg;
  reg               s0_crc24a_reg;
  reg  [ LEN_W-1:0] s0_stored_len_reg;

  // read data cycle, token stage 1
  reg               s1_valid_reg;
  reg  [       1:0] s1_type_reg;
  reg               s1_core_reg;
  reg  [BITS_W-1:0] s1_crc_bits_reg;
  reg  [BITS_W-1:0] s1_gear_bits_reg;
  reg               s1_cb_last_reg;
  reg               s1_cb_check_reg;
  reg               s1_job_first_reg;
  reg  [ITER_W-1:0] s1_iters_reg;
  reg  [       1:0] s1_kind_reg;
  reg  [ TAG_W-1:0] s1_tag_reg;
  reg  [ TBS_W-1:0] s1_tbs_reg;
  reg  [   C_W-1:0] s1_cbs_reg;
  reg               s1_crc24a_reg;
  reg  [ LEN_W-1:0] s1_stored_len_reg;
  wire [  WORD-1:0] s1_data;
  wire [  WORD-1:0] s1_crc_mask;
  wire [  WORD-1:0] s1_gear_mask;

  // masked words, token output
  reg               s2_valid_reg;
  reg  [       1:0] s2_type_reg;
  reg  [  WORD-1:0] s2_crc_word_reg;
  reg  [  WORD-1:0] s2_gear_word_reg;
  reg  [BITS_W-1:0] s2_gear_bits_reg;
  reg               s2_cb_last_reg;
  reg               s2_cb_check_reg;
  reg               s2_job_first_reg;
  reg  [ITER_W-1:0] s2_iters_reg;
  reg  [       1:0] s2_kind_reg;
  reg  [ TAG_W-1:0] s2_tag_reg;
  reg  [ TBS_W-1:0] s2_tbs_reg;
  reg  [   C_W-1:0] s2_cbs_reg;
  reg               s2_crc24a_reg;
  reg  [ LEN_W-1:0] s2_stored_len_reg;

  // command fields
  assign head_kind = cmd_data[`KPD_LDPC_OUTC_KIND];
  assign head_tag = cmd_data[`KPD_LDPC_OUTC_TAG];
  assign head_first = cmd_data[`KPD_LDPC_OUTC_FIRST];
  assign head_last = cmd_data[`KPD_LDPC_OUTC_LAST];
  assign head_seq = cmd_data[`KPD_LDPC_OUTC_SEQ];
  assign head_kprime = cmd_data[`KPD_LDPC_OUTC_KPRIME];
  assign head_cbs = cmd_data[`KPD_LDPC_OUTC_CBS];
  assign head_tbs = cmd_data[`KPD_LDPC_OUTC_TBS];
  assign head_crc24a = cmd_data[`KPD_LDPC_OUTC_CRC24A];
  assign head_stored_len = cmd_data[`KPD_LDPC_OUTC_STORED_LEN];

  // With C > 1 the last 24 bits of every CB are its CRC24B and not TB bits.
  assign head_cb_check = |head_cbs[C_W-1:1];
  assign head_tb_bits = head_cb_check ? (head_kprime - CB_CRC_BITS) : head_kprime;

  // core holding the head CB
  assign core_match[0] = hd_valid[0] & (hd_seq[SEQ_W-1:0] == head_seq);
  assign core_match[1] = hd_valid[1] & (hd_seq[2*SEQ_W-1:SEQ_W] == head_seq);
  assign core_found = |core_match;
  assign core_sel = ~core_match[0];
  assign core_iters = core_sel ? hd_iters[2*ITER_W-1:ITER_W] : hd_iters[ITER_W-1:0];

  // read position inside the CB
  assign crc_left = cb_started_reg ? crc_left_reg : head_kprime;
  assign gear_left = cb_started_reg ? gear_left_reg : head_tb_bits;
  assign addr = cb_started_reg ? addr_reg : {ADDR_W{1'b0}};
  assign word_last = crc_left <= WORD_BITS;
  assign crc_bits = word_last ? crc_left[BITS_W-1:0] : FULL_WORD;
  assign gear_bits = (gear_left >= WORD_BITS) ? FULL_WORD : gear_left[BITS_W-1:0];

  // slots
  assign data_room = data_used_reg < DATA_LIMIT;
  assign status_room = status_used_reg < STATUS_LIMIT;

  // issue
  assign issue_word      = cmd_valid & (head_kind == `KPD_LDPC_OUT_CB) & ~end_pending_reg &
      core_found & data_room;
  assign issue_end = cmd_valid & end_pending_reg & data_room & status_room;
  assign issue_status = cmd_valid & (head_kind != `KPD_LDPC_OUT_CB) & status_room;
  assign issue_any = issue_word | issue_end | issue_status;
  assign uses_data = issue_word | issue_end;
  assign uses_status = issue_end | issue_status;
  assign cmd_ready = (issue_word & word_last & ~head_last) | issue_end | issue_status;

  // read position
  always @(posedge clk) begin
    if (!rst_n) begin
      cb_started_reg  <= 1'b0;
      crc_left_reg    <= {K_W{1'b0}};
      gear_left_reg   <= {K_W{1'b0}};
      addr_reg        <= {ADDR_W{1'b0}};
      end_pending_reg <= 1'b0;
    end else begin
      if (issue_word) begin
        cb_started_reg <= ~word_last;
        crc_left_reg   <= crc_left - WORD_BITS;
        gear_left_reg  <= (gear_left >= WORD_BITS) ? (gear_left - WORD_BITS) : {K_W{1'b0}};
        addr_reg       <= addr + 1'b1;
        if (word_last & head_last) end_pending_reg <= 1'b1;
      end
      if (issue_end) end_pending_reg <= 1'b0;
    end
  end

  // slots
  always @(posedge clk) begin
    if (!rst_n) begin
      data_used_reg   <= {SLOT_W{1'b0}};
      status_used_reg <= {SLOT_W{1'b0}};
    end else begin
      data_used_reg   <= data_used_reg + {{(SLOT_W - 1) {1'b0}}, uses_data} -
          {{(SLOT_W - 1) {1'b0}}, beat_done} - {{(SLOT_W - 1) {1'b0}}, beat_skip};
      status_used_reg <= status_used_reg + {{(SLOT_W - 1) {1'b0}}, uses_status} -
          {{(SLOT_W - 1) {1'b0}}, status_done};
    end
  end

  // read request and release
  always @(posedge clk) begin
    if (!rst_n) begin
      rd_en_reg   <= 2'b00;
      rd_addr_reg <= {ADDR_W{1'b0}};
      release_reg <= 2'b00;
    end else begin
      rd_en_reg[0] <= issue_word & ~core_sel;
      rd_en_reg[1] <= issue_word & core_sel;
      if (issue_word) rd_addr_reg <= addr;
      release_reg <= rd_en_reg & {2{s0_cb_last_reg}};
    end
  end

  assign hd_rd_en   = rd_en_reg;
  assign hd_rd_addr = {rd_addr_reg, rd_addr_reg};
  assign hd_release = release_reg;

  // token stage 0
  always @(posedge clk) begin
    if (!rst_n) begin
      s0_valid_reg <= 1'b0;
    end else begin
      s0_valid_reg <= issue_any;
    end
  end

  always @(posedge clk) begin
    if (issue_any) begin
      s0_type_reg       <= issue_word ? TOKEN_WORD : (issue_end ? TOKEN_END : TOKEN_STATUS);
      s0_core_reg       <= core_sel;
      s0_crc_bits_reg   <= crc_bits;
      s0_gear_bits_reg  <= gear_bits;
      s0_cb_last_reg    <= issue_word & word_last;
      s0_cb_check_reg   <= head_cb_check;
      s0_job_first_reg  <= issue_word & head_first & ~cb_started_reg;
      s0_iters_reg      <= (issue_word & ~cb_started_reg) ? core_iters : {ITER_W{1'b0}};
      s0_kind_reg       <= head_kind;
      s0_tag_reg        <= head_tag;
      s0_tbs_reg        <= head_tbs;
      s0_cbs_reg        <= head_cbs;
      s0_crc24a_reg     <= head_crc24a;
      s0_stored_len_reg <= head_stored_len;
    end
  end

  // token stage 1, read data arrives
  always @(posedge clk) begin
    if (!rst_n) begin
      s1_valid_reg <= 1'b0;
    end else begin
      s1_valid_reg <= s0_valid_reg;
    end
  end

  always @(posedge clk) begin
    if (s0_valid_reg) begin
      s1_type_reg       <= s0_type_reg;
      s1_core_reg       <= s0_core_reg;
      s1_crc_bits_reg   <= s0_crc_bits_reg;
      s1_gear_bits_reg  <= s0_gear_bits_reg;
      s1_cb_last_reg    <= s0_cb_last_reg;
      s1_cb_check_reg   <= s0_cb_check_reg;
      s1_job_first_reg  <= s0_job_first_reg;
      s1_iters_reg      <= s0_iters_reg;
      s1_kind_reg       <= s0_kind_reg;
      s1_tag_reg        <= s0_tag_reg;
      s1_tbs_reg        <= s0_tbs_reg;
      s1_cbs_reg        <= s0_cbs_reg;
      s1_crc24a_reg     <= s0_crc24a_reg;
      s1_stored_len_reg <= s0_stored_len_reg;
    end
  end

  // bits at and past K' are undefined in the core's last word
  assign s1_data      = s1_core_reg ? hd_rd_data[2*WORD-1:WORD] : hd_rd_data[WORD-1:0];
  assign s1_crc_mask  = ~({WORD{1'b1}} << s1_crc_bits_reg);
  assign s1_gear_mask = ~({WORD{1'b1}} << s1_gear_bits_reg);

  // masked words
  always @(posedge clk) begin
    if (!rst_n) begin
      s2_valid_reg <= 1'b0;
    end else begin
      s2_valid_reg <= s1_valid_reg;
    end
  end

  always @(posedge clk) begin
    if (s1_valid_reg) begin
      s2_type_reg       <= s1_type_reg;
      s2_crc_word_reg   <= s1_data & s1_crc_mask;
      s2_gear_word_reg  <= s1_data & s1_gear_mask;
      s2_gear_bits_reg  <= s1_gear_bits_reg;
      s2_cb_last_reg    <= s1_cb_last_reg;
      s2_cb_check_reg   <= s1_cb_check_reg;
      s2_job_first_reg  <= s1_job_first_reg;
      s2_iters_reg      <= s1_iters_reg;
      s2_kind_reg       <= s1_kind_reg;
      s2_tag_reg        <= s1_tag_reg;
      s2_tbs_reg        <= s1_tbs_reg;
      s2_cbs_reg        <= s1_cbs_reg;
      s2_crc24a_reg     <= s1_crc24a_reg;
      s2_stored_len_reg <= s1_stored_len_reg;
    end
  end

  assign tok_valid      = s2_valid_reg;
  assign tok_type       = s2_type_reg;
  assign tok_crc_word   = s2_crc_word_reg;
  assign tok_gear_word  = s2_gear_word_reg;
  assign tok_gear_bits  = s2_gear_bits_reg;
  assign tok_cb_last    = s2_cb_last_reg;
  assign tok_cb_check   = s2_cb_check_reg;
  assign tok_job_first  = s2_job_first_reg;
  assign tok_iters      = s2_iters_reg;
  assign tok_kind       = s2_kind_reg;
  assign tok_tag        = s2_tag_reg;
  assign tok_tbs        = s2_tbs_reg;
  assign tok_cbs        = s2_cbs_reg;
  assign tok_crc24a     = s2_crc24a_reg;
  assign tok_stored_len = s2_stored_len_reg;

endmodule
