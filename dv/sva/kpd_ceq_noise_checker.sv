// Answers, deadlines and divider use of kpd_ceq_noise
`include "kpd_ceq_defs.vh"

module kpd_ceq_noise_checker (
    input logic                       clk,
    input logic                       rst_n,
    input logic                       noise_close,
    input logic [`KPD_CEQ_CELL_W-1:0] noise_cell,
    input logic [ `KPD_CEQ_CELLS-1:0] commit_take,
    input logic [ `KPD_CEQ_CELLS-1:0] update_done
);

  localparam int CELLS = `KPD_CEQ_CELLS;
  localparam int CLOSE_DEADLINE = 35;
  localparam int TAKE_DEADLINE = 32;
  localparam int DEPTH = 32;

  // requests of each cell not yet answered, oldest first, with their age
  int unsigned             now;
  int unsigned             issued_at   [CELLS] [DEPTH];
  bit                      is_close    [CELLS] [DEPTH];
  int unsigned             head        [CELLS];
  int unsigned             tail        [CELLS];
  bit                      close_open  [CELLS];
  bit          [CELLS-1:0] oldest_late;
  bit          [CELLS-1:0] queue_full;
  bit          [CELLS-1:0] close_twice;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      now <= 0;
      for (int c = 0; c < CELLS; c++) begin
        head[c]       <= 0;
        tail[c]       <= 0;
        close_open[c] <= 1'b0;
      end
    end else begin
      now <= now + 1;
      for (int c = 0; c < CELLS; c++) begin
        automatic int unsigned next_tail = tail[c];
        // a close comes before a copy of the same cycle
        if (noise_close && noise_cell == c) begin
          issued_at[c][next_tail%DEPTH] <= now;
          is_close[c][next_tail%DEPTH]  <= 1'b1;
          next_tail++;
          close_open[c] <= 1'b1;
        end
        if (commit_take[c]) begin
          issued_at[c][next_tail%DEPTH] <= now;
          is_close[c][next_tail%DEPTH]  <= 1'b0;
          next_tail++;
        end
        tail[c] <= next_tail;
        if (update_done[c] && head[c] != tail[c]) begin
          head[c] <= head[c] + 1;
          if (is_close[c][head[c]%DEPTH]) close_open[c] <= 1'b0;
        end
      end
    end
  end

  always_comb begin
    for (int c = 0; c < CELLS; c++) begin
      oldest_late[c] = (head[c] != tail[c]) &&
          (now - issued_at[c][head[c]%DEPTH] >
           (is_close[c][head[c]%DEPTH] ? CLOSE_DEADLINE : TAKE_DEADLINE));
      queue_full[c] = (tail[c] - head[c] >= DEPTH - 2);
      close_twice[c] = noise_close && noise_cell == c && close_open[c];
    end
  end

  generate
    for (genvar c = 0; c < CELLS; c++) begin : g_cell
      a_answer_has_request :
      assert property (@(posedge clk) disable iff (!rst_n) update_done[c] |-> head[c] != tail[c])
      else $error("cell %0d answered a request it never had", c);

      a_deadline :
      assert property (@(posedge clk) disable iff (!rst_n) !oldest_late[c])
      else $error("cell %0d request not answered within its deadline", c);

      a_bounded :
      assert property (@(posedge clk) disable iff (!rst_n) !queue_full[c])
      else $error("cell %0d has too many open requests for the checker", c);

      // The tracker takes one close of a cell at a time, which the input
      // unit ensures by holding a cell's runs while its update is pending.
      a_one_close :
      assert property (@(posedge clk) disable iff (!rst_n) !close_twice[c])
      else $error("cell %0d closed again before its update was answered", c);
    end
  endgenerate

endmodule

bind kpd_ceq_noise kpd_ceq_noise_checker u_kpd_ceq_noise_checker (
    .clk        (clk),
    .rst_n      (rst_n),
    .noise_close(noise_close),
    .noise_cell (noise_cell),
    .commit_take(commit_take),
    .update_done(update_done)
);

// Divider and request counters of one cell's tracker
module kpd_ceq_noise_cell_checker (
    input logic       clk,
    input logic       rst_n,
    input logic       close,
    input logic       close_flight,
    input logic       meas_start,
    input logic       meas_busy,
    input logic       scale_start,
    input logic       scale_busy,
    input logic [4:0] owed,
    input logic [4:0] owed_add,
    input logic [4:0] batch,
    input logic [4:0] ready,
    input logic [4:0] deferred
);

  a_close_overrun :
  assert property (@(posedge clk) disable iff (!rst_n) close |-> !close_flight)
  else $error("a close arrived while the previous one was in the update pipeline");

  a_measure_overrun :
  assert property (@(posedge clk) disable iff (!rst_n) meas_start |-> !meas_busy)
  else $error("the measured-variance divider was started while busy");

  a_scale_overrun :
  assert property (@(posedge clk) disable iff (!rst_n) scale_start |-> !scale_busy)
  else $error("the scale divider was started while busy");

  // the sum of open requests stays inside the counters
  a_counters :
  assert property (@(posedge clk) disable iff (!rst_n)
    6'(owed) + 6'(owed_add) + 6'(batch) + 6'(ready) + 6'(deferred) < 6'd31)
  else $error("request counters about to overflow");

endmodule

bind kpd_ceq_noise_cell kpd_ceq_noise_cell_checker u_kpd_ceq_noise_cell_checker (
    .clk         (clk),
    .rst_n       (rst_n),
    .close       (close),
    .close_flight(close_flight),
    .meas_start  (cap_valid_reg),
    .meas_busy   (div_busy),
    .scale_start (scale_start),
    .scale_busy  (scale_busy),
    .owed        (owed_reg),
    .owed_add    (owed_add),
    .batch       (batch_reg),
    .ready       (ready_reg),
    .deferred    (deferred_reg)
);
