// Bound assertions for the statistics epochs and the bank ready flag.
module sgt_stats_checker
  import sgt_pkg::*;
#(
    parameter logic LOCAL_BUILD = 1'b0
) (
    input logic clk_i,
    input logic rst_ni,
    input logic run_start_i,
    input logic sched_stats_flush_i,
    input logic latch,
    input logic epoch_q,
    input logic cond_epoch,
    input logic cond_stats_valid_i,
    input logic cond_stats_candidate_i,
    input logic sched_stats_valid_i,
    input logic sched_stats_epoch_i,
    input logic bank_ready_q,
    input logic bank_valid_q,
    input logic overwritten_q
);

  localparam int unsigned OPEN_W = 10;

  default clocking cb @(posedge clk_i);
  endclocking

  /* verilator lint_off SYNCASYNCNET */  // assertions sample the asynchronous reset as a disable
  default disable iff (!rst_ni);
  /* verilator lint_on SYNCASYNCNET */

  // OPEN CANDIDATES PER EPOCH
  // A candidate opens at its condition outcome and closes at its admission or release outcome.
  logic [OPEN_W-1:0] open_q[2];

  for (genvar e = 0; e < 2; e++) begin : g_open
    logic open_up;
    logic open_down;

    assign open_up   = cond_stats_candidate_i && cond_epoch == 1'(e);
    assign open_down = sched_stats_valid_i && sched_stats_epoch_i == 1'(e);

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        open_q[e] <= '0;
      end else if (run_start_i) begin
        open_q[e] <= '0;
      end else begin
        open_q[e] <= open_q[e] + OPEN_W'(open_up) - OPEN_W'(open_down);
      end
    end

    assert_close_after_open :
    assert property (open_down && !run_start_i |-> open_q[e] != '0 || open_up)
    else $error("outcome of epoch %0d with no candidate of it open", e);
  end

  // FLUSH
  // A flush counter takes its flush count only in a latch cycle, so the flag must be the run start.
  // The Local build has no scheduler and never flushes.
  assert_flush_is_run_start :
  assert property (sched_stats_flush_i == (run_start_i && !LOCAL_BUILD))
  else $error("flush flag %0b with run start %0b", sched_stats_flush_i, run_start_i);

  // BANK READY
  assert_ready_with_closed_epoch :
  assert property ($rose(bank_ready_q) && !$past(run_start_i) |-> open_q[!epoch_q] == '0)
  else $error("bank ready with %0d candidates of its epoch open", open_q[!epoch_q]);

  assert_no_condition_outcome_into_ready_bank :
  assert property (bank_ready_q && !latch |-> !(cond_stats_valid_i && cond_epoch != epoch_q))
  else $error("condition outcome of the bank epoch after the bank was ready");

  assert_no_admission_into_ready_bank :
  assert property (bank_ready_q && !latch |-> !(sched_stats_valid_i && sched_stats_epoch_i != epoch_q))
  else $error("admission or release outcome of the bank epoch after the bank was ready");

  assert_ready_after_latch :
  assert property (bank_ready_q |-> bank_valid_q)
  else $error("bank ready before any latch");

  assert_run_start_ready :
  assert property (run_start_i |=> bank_ready_q)
  else $error("bank not ready after a run start");

  assert_spill_end_not_ready :
  assert property (latch && !run_start_i |=> !bank_ready_q)
  else $error("bank ready in the cycle after a spill-end latch");

  assert_overwritten_needs_bank :
  assert property (overwritten_q |-> bank_valid_q)
  else $error("bank overwritten flag without a bank");

  // COVER POINTS
  cover_bank_latch :
  cover property (latch);

  cover_bank_overwritten :
  cover property (latch && bank_ready_q);

endmodule

bind sgt_stats sgt_stats_checker #(
    .LOCAL_BUILD(LOCAL_BUILD)
) u_stats_checker (
    .clk_i                 (clk_i),
    .rst_ni                (rst_ni),
    .run_start_i           (run_start_i),
    .sched_stats_flush_i   (sched_stats_flush_i),
    .latch                 (latch),
    .epoch_q               (epoch_q),
    .cond_epoch            (cond_epoch),
    .cond_stats_valid_i    (cond_stats_valid_i),
    .cond_stats_candidate_i(cond_stats_candidate_i),
    .sched_stats_valid_i   (sched_stats_valid_i),
    .sched_stats_epoch_i   (sched_stats_epoch_i),
    .bank_ready_q          (bank_ready_q),
    .bank_valid_q          (bank_valid_q),
    .overwritten_q         (overwritten_q)
);
