// Bound assertions for the statistics epochs and the bank ready flag.
module sgt_stats_checker
  import sgt_pkg::*;
#(
    parameter logic        LOCAL_BUILD = 1'b0,
    parameter int unsigned NUM_SOURCES = 16
) (
    input logic clk_i,
    input logic rst_ni,
    input logic run_start_i,
    input logic sched_stats_flush_i,
    input coarse_t now_i,
    input logic latch,
    input logic latch_decided,
    input logic [5:0] merge_stats_discard_flush_i[NUM_SOURCES],
    input logic spill_end,
    input logic drained,
    input logic waiting_q,
    input sgt_time_t cond_stats_ref_time_i,
    input epoch_class_t cond_epoch,
    input logic cond_stats_valid_i,
    input logic cond_stats_candidate_i,
    input logic sched_stats_valid_i,
    input epoch_class_t sched_stats_epoch_i,
    input logic sched_stats_bank_open_i,
    input logic bank_ready_q,
    input logic bank_valid_q,
    input logic overwritten_q
);

  localparam int unsigned OPEN_W = 13;
  localparam int unsigned CLASSES = 3;
  localparam int unsigned CLASS_LIVE = 0;
  localparam int unsigned CLASS_BANK = 1;
  localparam int unsigned CLASS_LOST = 2;

  function automatic int unsigned class_index(epoch_class_t epoch);
    return epoch.lost ? CLASS_LOST : epoch.ended ? CLASS_BANK : CLASS_LIVE;
  endfunction

  default clocking cb @(posedge clk_i);
  endclocking

  /* verilator lint_off SYNCASYNCNET */  // assertions sample the asynchronous reset as a disable
  default disable iff (!rst_ni);
  /* verilator lint_on SYNCASYNCNET */

  // DISCARD HAND-OVER
  // The counter takes the discard counts handed over at a run start only in its latch cycle.
  for (genvar s = 0; s < NUM_SOURCES; s++) begin : g_flush
    a_discard_flush_at_latch :
    assert property (merge_stats_discard_flush_i[s] != '0 |-> latch_decided);
  end

  // EPOCH OF A REFERENCE
  // The epoch is rebuilt from the reference time against every spill end of the run: live from the
  // last one on, bank from the one before, lost before that.
  sgt_time_t last_end_q;
  sgt_time_t prev_end_q;
  int unsigned ends_q;
  logic after_drain_q;
  epoch_class_t expected_epoch;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ends_q <= 0;
      after_drain_q <= 1'b0;
      last_end_q <= '0;
      prev_end_q <= '0;
    end else if (run_start_i) begin
      ends_q <= 0;
      after_drain_q <= 1'b0;
    end else if (spill_end) begin
      ends_q <= ends_q + 1;
      after_drain_q <= 1'b0;
      last_end_q <= coarse_to_time(now_i);
      prev_end_q <= last_end_q;
    end else if (drained) begin
      after_drain_q <= 1'b1;
    end
  end

  always_comb begin
    expected_epoch = EPOCH_LIVE;
    if (ends_q >= 1 && time_after(last_end_q, cond_stats_ref_time_i)) begin
      expected_epoch = EPOCH_BANK;
      if (ends_q >= 2 && time_after(prev_end_q, cond_stats_ref_time_i)) begin
        expected_epoch.lost = 1'b1;
      end
    end
  end

  assert_condition_epoch :
  assert property (cond_stats_valid_i |-> cond_epoch == expected_epoch)
  else
    $error(
        "reference at %h of epoch %0d, expected %0d",
        cond_stats_ref_time_i,
        class_index(
            cond_epoch
        ),
        class_index(
            expected_epoch
        )
    );

  assert_no_old_reference_after_drain :
  assert property (after_drain_q && cond_stats_valid_i |-> expected_epoch == EPOCH_LIVE)
  else $error("reference at %h older than the spill end after the drain", cond_stats_ref_time_i);

  // OPEN CANDIDATES PER EPOCH
  // A candidate opens at its condition outcome and closes at its admission or release outcome. A
  // spill end makes every open candidate one epoch older after the events of its cycle.
  logic [OPEN_W-1:0] open_q[CLASSES];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int k = 0; k < CLASSES; k++) begin
        open_q[k] <= '0;
      end
    end else if (run_start_i) begin
      for (int k = 0; k < CLASSES; k++) begin
        open_q[k] <= '0;
      end
    end else begin
      automatic logic [OPEN_W-1:0] open[CLASSES] = open_q;
      if (cond_stats_candidate_i) begin
        open[class_index(cond_epoch)] += 1'b1;
      end
      if (sched_stats_valid_i) begin
        open[class_index(sched_stats_epoch_i)] -= 1'b1;
      end
      if (spill_end) begin
        open[CLASS_LOST] += open[CLASS_BANK];
        open[CLASS_BANK] = open[CLASS_LIVE];
        open[CLASS_LIVE] = '0;
      end
      open_q <= open;
    end
  end

  assert_close_after_open :
  assert property (sched_stats_valid_i && !run_start_i |-> open_q[class_index(
      sched_stats_epoch_i
  )] != '0 || (cond_stats_candidate_i && cond_epoch == sched_stats_epoch_i))
  else
    $error("outcome of epoch %0d with no candidate of it open", class_index(sched_stats_epoch_i));

  assert_bank_open :
  assert property (!$past(run_start_i) |-> sched_stats_bank_open_i == (open_q[CLASS_BANK] != '0))
  else
    $error(
        "bank open flag %0b with %0d candidates of the bank epoch open",
        sched_stats_bank_open_i,
        open_q[CLASS_BANK]
    );

  // FLUSH
  // A flush counter takes its flush count only in a latch cycle, so the flag must be the run start.
  // The Local build has no scheduler and never flushes.
  assert_flush_is_run_start :
  assert property (sched_stats_flush_i == (run_start_i && !LOCAL_BUILD))
  else $error("flush flag %0b with run start %0b", sched_stats_flush_i, run_start_i);

  // BANK READY
  assert_ready_with_closed_epoch :
  assert property ($rose(bank_ready_q) && !$past(run_start_i) |-> open_q[CLASS_BANK] == '0)
  else $error("bank ready with %0d candidates of its epoch open", open_q[CLASS_BANK]);

  assert_no_condition_outcome_into_ready_bank :
  assert property (bank_ready_q && !latch |-> !(cond_stats_valid_i && cond_epoch == EPOCH_BANK))
  else $error("condition outcome of the bank epoch after the bank was ready");

  assert_no_admission_into_ready_bank :
  assert property (bank_ready_q && !latch |->
                   !(sched_stats_valid_i && sched_stats_epoch_i == EPOCH_BANK))
  else $error("admission or release outcome of the bank epoch after the bank was ready");

  assert_bank_epoch_while_waiting :
  assert property (cond_stats_valid_i && cond_epoch == EPOCH_BANK |-> waiting_q)
  else $error("reference of the bank epoch with no bank collecting");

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
    .LOCAL_BUILD(LOCAL_BUILD),
    .NUM_SOURCES(NUM_SOURCES)
) u_stats_checker (
    .clk_i                  (clk_i),
    .rst_ni                 (rst_ni),
    .run_start_i            (run_start_i),
    .sched_stats_flush_i    (sched_stats_flush_i),
    .now_i                  (now_i),
    .latch                  (latch),
    .latch_decided          (latch_decided),
    .merge_stats_discard_flush_i(merge_stats_discard_flush_i),
    .spill_end              (spill_end),
    .drained                (drained),
    .waiting_q              (waiting_q),
    .cond_stats_ref_time_i  (cond_stats_ref_time_i),
    .cond_epoch             (cond_epoch),
    .cond_stats_valid_i     (cond_stats_valid_i),
    .cond_stats_candidate_i (cond_stats_candidate_i),
    .sched_stats_valid_i    (sched_stats_valid_i),
    .sched_stats_epoch_i    (sched_stats_epoch_i),
    .sched_stats_bank_open_i(sched_stats_bank_open_i),
    .bank_ready_q           (bank_ready_q),
    .bank_valid_q           (bank_valid_q),
    .overwritten_q          (overwritten_q)
);
