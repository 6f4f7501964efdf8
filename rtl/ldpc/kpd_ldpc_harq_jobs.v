// Job table of kpd_ldpc_harq
//
// A job takes one of four slots at its first command and keeps it until its
// completion report is taken. The slot counts the write words of the job
// still unanswered and its read bursts still outstanding. Three sequence
// numbers walk the slots in job order: allocation, write retirement (the
// oldest job with unanswered words) and completion. A job may read once the
// write retirement has reached it, so every earlier job is fully answered.
module kpd_ldpc_harq_jobs #(
    parameter SLOT_W  = 2,
    parameter WORDS_W = 19,
    parameter BURST_W = 5,
    parameter READS_W = 4
) (
    input  wire               clk,
    input  wire               rst_n,
    // allocation at a job's first command
    input  wire               alloc_valid,
    input  wire [WORDS_W-1:0] alloc_words,
    output wire               alloc_ready,
    output wire [   SLOT_W:0] alloc_seq,
    // read bursts
    input  wire               read_issue,
    input  wire [ SLOT_W-1:0] read_issue_slot,
    input  wire               read_complete,
    input  wire [ SLOT_W-1:0] read_complete_slot,
    input  wire               read_complete_error,
    input  wire               read_final,
    input  wire [ SLOT_W-1:0] read_final_slot,
    // write responses
    input  wire               write_answer,
    input  wire [ SLOT_W-1:0] write_answer_slot,
    input  wire [BURST_W-1:0] write_answer_words,
    input  wire               write_answer_error,
    output wire [   SLOT_W:0] retire_seq,
    // completion reports
    output wire               done_valid,
    input  wire               done_ready,
    output wire               done_read_error,
    output wire               done_write_error
);

  localparam SLOTS = 1 << SLOT_W;
  localparam SEQ_W = SLOT_W + 1;

  // sequence numbers, one bit wider than a slot index
  reg  [  SEQ_W-1:0] alloc_seq_reg;
  reg  [  SEQ_W-1:0] retire_seq_reg;
  reg  [  SEQ_W-1:0] done_seq_reg;
  wire [  SEQ_W-1:0] live;
  wire [ SLOT_W-1:0] alloc_slot;
  wire [ SLOT_W-1:0] retire_slot;
  wire [ SLOT_W-1:0] done_slot;
  wire               allocate;
  wire               retire;
  wire               done_take;

  // per-slot state
  reg  [WORDS_W-1:0] write_remaining_reg  [0:SLOTS-1];
  reg  [READS_W-1:0] reads_open_reg       [0:SLOTS-1];
  reg  [  SLOTS-1:0] reads_final_reg;
  reg  [  SLOTS-1:0] read_error_reg;
  reg  [  SLOTS-1:0] write_error_reg;
  wire               retire_clear;
  wire               done_reads_clear;
  wire               done_ready_to_post;

  // completion output
  reg                done_valid_reg;
  reg                done_read_error_reg;
  reg                done_write_error_reg;

  assign live = alloc_seq_reg - done_seq_reg;
  assign alloc_slot = alloc_seq_reg[SLOT_W-1:0];
  assign retire_slot = retire_seq_reg[SLOT_W-1:0];
  assign done_slot = done_seq_reg[SLOT_W-1:0];
  assign alloc_ready = rst_n & (live != SLOTS[SEQ_W-1:0]);
  assign alloc_seq = alloc_seq_reg;
  assign retire_seq = retire_seq_reg;
  assign allocate = alloc_valid & alloc_ready;

  // write retirement, one job a cycle
  assign retire_clear = (write_remaining_reg[retire_slot] == {WORDS_W{1'b0}});
  assign retire = (retire_seq_reg != alloc_seq_reg) & retire_clear;

  // completion in job order
  assign done_reads_clear = reads_final_reg[done_slot] &
      (reads_open_reg[done_slot] == {READS_W{1'b0}});
  assign done_ready_to_post = (done_seq_reg != retire_seq_reg) & done_reads_clear & ~done_valid_reg;
  assign done_take = done_valid_reg & done_ready;

  always @(posedge clk) begin
    if (!rst_n) begin
      alloc_seq_reg  <= {SEQ_W{1'b0}};
      retire_seq_reg <= {SEQ_W{1'b0}};
      done_seq_reg   <= {SEQ_W{1'b0}};
    end else begin
      if (allocate) alloc_seq_reg <= alloc_seq_reg + 1'b1;
      if (retire) retire_seq_reg <= retire_seq_reg + 1'b1;
      if (done_take) done_seq_reg <= done_seq_reg + 1'b1;
    end
  end

  // slot counters and flags
  genvar slot;
  generate
    for (slot = 0; slot < SLOTS; slot = slot + 1) begin : g_slot
      wire               here_alloc;
      wire               here_issue;
      wire               here_complete;
      wire               here_answer;
      wire [WORDS_W-1:0] answered;

      assign here_alloc = allocate & (alloc_slot == slot);
      assign here_issue = read_issue & (read_issue_slot == slot);
      assign here_complete = read_complete & (read_complete_slot == slot);
      assign here_answer = write_answer & (write_answer_slot == slot);
      assign answered = here_answer ? {{(WORDS_W - BURST_W) {1'b0}}, write_answer_words} :
          {WORDS_W{1'b0}};

      always @(posedge clk) begin
        if (!rst_n) begin
          write_remaining_reg[slot] <= {WORDS_W{1'b0}};
          reads_open_reg[slot]      <= {READS_W{1'b0}};
          reads_final_reg[slot]     <= 1'b0;
          read_error_reg[slot]      <= 1'b0;
          write_error_reg[slot]     <= 1'b0;
        end else begin
          if (here_alloc) write_remaining_reg[slot] <= alloc_words;
          else write_remaining_reg[slot] <= write_remaining_reg[slot] - answered;

          if (here_issue & ~here_complete) reads_open_reg[slot] <= reads_open_reg[slot] + 1'b1;
          else if (here_complete & ~here_issue) reads_open_reg[slot] <= reads_open_reg[slot] - 1'b1;

          if (here_alloc) reads_final_reg[slot] <= 1'b0;
          else if (read_final & (read_final_slot == slot)) reads_final_reg[slot] <= 1'b1;

          if (here_alloc) read_error_reg[slot] <= 1'b0;
          else if (here_complete & read_complete_error) read_error_reg[slot] <= 1'b1;

          if (here_alloc) write_error_reg[slot] <= 1'b0;
          else if (here_answer & write_answer_error) write_error_reg[slot] <= 1'b1;
        end
      end
    end
  endgenerate

  // completion report, held until taken
  always @(posedge clk) begin
    if (!rst_n) begin
      done_valid_reg       <= 1'b0;
      done_read_error_reg  <= 1'b0;
      done_write_error_reg <= 1'b0;
    end else if (done_ready_to_post) begin
      done_valid_reg       <= 1'b1;
      done_read_error_reg  <= read_error_reg[done_slot];
      done_write_error_reg <= write_error_reg[done_slot];
    end else if (done_take) begin
      done_valid_reg <= 1'b0;
    end
  end

  assign done_valid       = rst_n & done_valid_reg;
  assign done_read_error  = done_read_error_reg;
  assign done_write_error = done_write_error_reg;

endmodule
