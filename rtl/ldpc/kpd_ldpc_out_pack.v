// TB beats, CRC checks and status entries of kpd_ldpc_out
//
// Tokens run through a fixed pipeline that never stalls. Read words feed the
// CRC24B check and the gearbox, and the packed TB words feed both TB CRC
// checks and, while TBS bits remain, leave as byte beats. An end token
// flushes the gearbox and two stages later leaves a status entry with the TB
// CRC result, the CB CRC failures and the iteration sum, at the same stage as
// a status token's entry, so entries keep command order.
`include "kpd_ldpc_defs.vh"

module kpd_ldpc_out_pack (
    input  wire                            clk,
    input  wire                            rst_n,
    // tokens
    input  wire                            tok_valid,
    input  wire [                     1:0] tok_type,
    input  wire [      `KPD_LDPC_HD_W-1:0] tok_crc_word,
    input  wire [      `KPD_LDPC_HD_W-1:0] tok_gear_word,
    input  wire [                     7:0] tok_gear_bits,
    input  wire                            tok_cb_last,
    input  wire                            tok_cb_check,
    input  wire                            tok_job_first,
    input  wire [    `KPD_LDPC_ITER_W-1:0] tok_iters,
    input  wire [                     1:0] tok_kind,
    input  wire [     `KPD_LDPC_TAG_W-1:0] tok_tag,
    input  wire [     `KPD_LDPC_TBS_W-1:0] tok_tbs,
    input  wire [       `KPD_LDPC_C_W-1:0] tok_cbs,
    input  wire                            tok_crc24a,
    input  wire [    `KPD_LDPC_WORD_W-1:0] tok_stored_len,
    // beats
    output wire                            beat_valid,
    output wire [`KPD_LDPC_TB_TDATA_W-1:0] beat_data,
    output wire [`KPD_LDPC_TB_TKEEP_W-1:0] beat_keep,
    output wire                            beat_last,
    output wire [     `KPD_LDPC_TAG_W-1:0] beat_tag,
    output wire                            beat_skip,
    // status entries
    output wire                            entry_valid,
    output wire [                     1:0] entry_kind,
    output wire [     `KPD_LDPC_TAG_W-1:0] entry_tag,
    output wire                            entry_tb_fail,
    output wire [       `KPD_LDPC_C_W-1:0] entry_cbs,
    output wire [       `KPD_LDPC_C_W-1:0] entry_cb_fails,
    output wire [    `KPD_LDPC_WORD_W-1:0] entry_stored_len,
    output wire [   `KPD_LDPC_ITERS_W-1:0] entry_iters
);

  localparam WORD = `KPD_LDPC_HD_W;
  localparam KEEP_W = `KPD_LDPC_TB_TKEEP_W;
  localparam ITER_W = `KPD_LDPC_ITER_W;
  localparam ITERS_W = `KPD_LDPC_ITERS_W;
  localparam TAG_W = `KPD_LDPC_TAG_W;
  localparam TBS_W = `KPD_LDPC_TBS_W;
  localparam C_W = `KPD_LDPC_C_W;
  localparam LEN_W = `KPD_LDPC_WORD_W;

  localparam [1:0] TOKEN_WORD = 2'd0;
  localparam [1:0] TOKEN_END = 2'd1;
  localparam [1:0] TOKEN_STATUS = 2'd2;

  localparam [TBS_W-1:0] WORD_BITS = WORD;

  // polynomial codes of kpd_ldpc_out_crc
  localparam POLY_24A = 0;
  localparam POLY_24B = 1;
  localparam POLY_16 = 2;

  // token classes at the input
  wire               word_token;
  wire               end_token;

  // CB CRC and gearbox
  wire               cb_check_valid;
  wire               cb_check_fail;
  wire               gear_valid;
  wire [   WORD-1:0] gear_word;

  // stage 1, packed TB words
  reg                t1_valid_reg;
  reg  [        1:0] t1_type_reg;
  reg                t1_job_first_reg;
  reg  [ ITER_W-1:0] t1_iters_reg;
  reg  [        1:0] t1_kind_reg;
  reg  [  TAG_W-1:0] t1_tag_reg;
  reg  [  TBS_W-1:0] t1_tbs_reg;
  reg  [    C_W-1:0] t1_cbs_reg;
  reg                t1_crc24a_reg;
  reg  [  LEN_W-1:0] t1_stored_len_reg;
  reg  [  TBS_W-1:0] tb_left_reg;
  wire [  TBS_W-1:0] tb_left;
  wire               send;
  wire               send_last;
  wire [ KEEP_W-1:0] send_keep;
  wire [   WORD-1:0] send_mask;
  wire [   WORD-1:0] send_bytes;

  // stage 2, beats and job sums
  reg                t2_valid_reg;
  reg  [        1:0] t2_type_reg;
  reg                t2_job_first_reg;
  reg  [ ITER_W-1:0] t2_iters_reg;
  reg  [        1:0] t2_kind_reg;
  reg  [  TAG_W-1:0] t2_tag_reg;
  reg  [    C_W-1:0] t2_cbs_reg;
  reg                t2_crc24a_reg;
  reg  [  LEN_W-1:0] t2_stored_len_reg;
  reg                beat_valid_reg;
  reg  [   WORD-1:0] beat_data_reg;
  reg  [ KEEP_W-1:0] beat_keep_reg;
  reg                beat_last_reg;
  reg  [  TAG_W-1:0] beat_tag_reg;
  reg  [    C_W-1:0] cb_fails_reg;
  reg  [ITERS_W-1:0] iters_reg;

  // stage 3, TB CRC results and status entries
  reg                t3_valid_reg;
  reg  [        1:0] t3_type_reg;
  reg  [        1:0] t3_kind_reg;
  reg  [  TAG_W-1:0] t3_tag_reg;
  reg  [    C_W-1:0] t3_cbs_reg;
  reg                t3_crc24a_reg;
  reg  [  LEN_W-1:0] t3_stored_len_reg;
  wire               crc24a_fail;
  wire               crc16_fail;
  // read only by the bound checker
  /* verilator lint_off UNUSEDSIGNAL */
  wire               crc24a_valid;
  wire               crc16_valid;
  /* verilator lint_on UNUSEDSIGNAL */

  genvar byte_index;
  genvar bit_index;

  assign word_token = tok_valid & (tok_type == TOKEN_WORD);
  assign end_token  = tok_valid & (tok_type == TOKEN_END);

  // CB CRC and gearbox
  kpd_ldpc_out_crc #(
      .POLY(POLY_24B)
  ) u_crc24b (
      .clk        (clk),
      .rst_n      (rst_n),
      .in_valid   (word_token & tok_cb_check),
      .in_word    (tok_crc_word),
      .in_last    (word_token & tok_cb_check & tok_cb_last),
      .check_valid(cb_check_valid),
      .check_fail (cb_check_fail)
  );

  kpd_ldpc_out_gear u_gear (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (word_token),
      .in_word  (tok_gear_word),
      .in_bits  (tok_gear_bits),
      .in_flush (end_token),
      .out_valid(gear_valid),
      .out_word (gear_word)
  );

  // stage 1
  always @(posedge clk) begin
    if (!rst_n) begin
      t1_valid_reg <= 1'b0;
    end else begin
      t1_valid_reg <= tok_valid;
    end
  end

  always @(posedge clk) begin
    if (tok_valid) begin
      t1_type_reg       <= tok_type;
      t1_job_first_reg  <= tok_job_first;
      t1_iters_reg      <= tok_iters;
      t1_kind_reg       <= tok_kind;
      t1_tag_reg        <= tok_tag;
      t1_tbs_reg        <= tok_tbs;
      t1_cbs_reg        <= tok_cbs;
      t1_crc24a_reg     <= tok_crc24a;
      t1_stored_len_reg <= tok_stored_len;
    end
  end

  // TB CRCs, both polynomials run and the end token picks one
  kpd_ldpc_out_crc #(
      .POLY(POLY_24A)
  ) u_crc24a (
      .clk        (clk),
      .rst_n      (rst_n),
      .in_valid   (gear_valid),
      .in_word    (gear_word),
      .in_last    (t1_valid_reg & (t1_type_reg == TOKEN_END)),
      .check_valid(crc24a_valid),
      .check_fail (crc24a_fail)
  );

  kpd_ldpc_out_crc #(
      .POLY(POLY_16)
  ) u_crc16 (
      .clk        (clk),
      .rst_n      (rst_n),
      .in_valid   (gear_valid),
      .in_word    (gear_word),
      .in_last    (t1_valid_reg & (t1_type_reg == TOKEN_END)),
      .check_valid(crc16_valid),
      .check_fail (crc16_fail)
  );

  // TBS bits left to send, a multiple of 8
  assign tb_left   = t1_job_first_reg ? t1_tbs_reg : tb_left_reg;
  assign send      = t1_valid_reg & gear_valid & (tb_left != {TBS_W{1'b0}});
  assign send_last = tb_left <= WORD_BITS;
  assign send_keep = (tb_left >= WORD_BITS) ? {KEEP_W{1'b1}} : ~({KEEP_W{1'b1}} << tb_left[6:3]);

  // TB bit 8k goes to bit 7 of its byte
  generate
    for (byte_index = 0; byte_index < KEEP_W; byte_index = byte_index + 1) begin : g_byte
      assign send_mask[8*byte_index+:8] = {8{send_keep[byte_index]}};
      for (bit_index = 0; bit_index < 8; bit_index = bit_index + 1) begin : g_bit
        assign send_bytes[8*byte_index+7-bit_index] = gear_word[8*byte_index+bit_index];
      end
    end
  endgenerate

  always @(posedge clk) begin
    if (!rst_n) begin
      tb_left_reg <= {TBS_W{1'b0}};
    end else if (t1_valid_reg) begin
      if (send) tb_left_reg <= send_last ? {TBS_W{1'b0}} : (tb_left - WORD_BITS);
      else tb_left_reg <= tb_left;
    end
  end

  // stage 2
  always @(posedge clk) begin
    if (!rst_n) begin
      t2_valid_reg   <= 1'b0;
      beat_valid_reg <= 1'b0;
    end else begin
      t2_valid_reg   <= t1_valid_reg;
      beat_valid_reg <= send;
    end
  end

  always @(posedge clk) begin
    if (t1_valid_reg) begin
      t2_type_reg       <= t1_type_reg;
      t2_job_first_reg  <= t1_job_first_reg;
      t2_iters_reg      <= t1_iters_reg;
      t2_kind_reg       <= t1_kind_reg;
      t2_tag_reg        <= t1_tag_reg;
      t2_cbs_reg        <= t1_cbs_reg;
      t2_crc24a_reg     <= t1_crc24a_reg;
      t2_stored_len_reg <= t1_stored_len_reg;
    end
  end

  always @(posedge clk) begin
    if (send) begin
      beat_data_reg <= send_bytes & send_mask;
      beat_keep_reg <= send_keep;
      beat_last_reg <= send_last;
      beat_tag_reg  <= t1_tag_reg;
    end
  end

  assign beat_valid = beat_valid_reg;
  assign beat_data  = beat_data_reg;
  assign beat_keep  = beat_keep_reg;
  assign beat_last  = beat_last_reg;
  assign beat_tag   = beat_tag_reg;
  assign beat_skip  = t2_valid_reg & (t2_type_reg != TOKEN_STATUS) & ~beat_valid_reg;

  // job sums, the CB CRC result arrives with its CB's last word
  always @(posedge clk) begin
    if (!rst_n) begin
      cb_fails_reg <= {C_W{1'b0}};
      iters_reg    <= {ITERS_W{1'b0}};
    end else if (t2_valid_reg & (t2_type_reg == TOKEN_WORD)) begin
      cb_fails_reg <= (t2_job_first_reg ? {C_W{1'b0}} : cb_fails_reg) +
          {{(C_W - 1) {1'b0}}, cb_check_valid & cb_check_fail};
      iters_reg <= (t2_job_first_reg ? {ITERS_W{1'b0}} : iters_reg) +
          {{(ITERS_W - ITER_W) {1'b0}}, t2_iters_reg};
    end
  end

  // stage 3
  always @(posedge clk) begin
    if (!rst_n) begin
      t3_valid_reg <= 1'b0;
    end else begin
      t3_valid_reg <= t2_valid_reg;
    end
  end

  always @(posedge clk) begin
    if (t2_valid_reg) begin
      t3_type_reg       <= t2_type_reg;
      t3_kind_reg       <= t2_kind_reg;
      t3_tag_reg        <= t2_tag_reg;
      t3_cbs_reg        <= t2_cbs_reg;
      t3_crc24a_reg     <= t2_crc24a_reg;
      t3_stored_len_reg <= t2_stored_len_reg;
    end
  end

  // an end token meets its TB CRC results here, a status token never needs them
  assign entry_valid      = t3_valid_reg & (t3_type_reg != TOKEN_WORD);
  assign entry_kind       = t3_kind_reg;
  assign entry_tag        = t3_tag_reg;
  assign entry_tb_fail    = t3_crc24a_reg ? crc24a_fail : crc16_fail;
  assign entry_cbs        = t3_cbs_reg;
  assign entry_cb_fails   = cb_fails_reg;
  assign entry_stored_len = t3_stored_len_reg;
  assign entry_iters      = iters_reg;

endmodule
