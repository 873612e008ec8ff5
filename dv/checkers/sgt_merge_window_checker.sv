// Bound assertions for the late discard count of one merge window.
module sgt_merge_window_checker
  import sgt_pkg::*;
(
    input logic            clk_i,
    input logic            rst_ni,
    input logic            clear_i,
    input logic            reference_i,
    input logic            late_i,
    input logic            evict,
    input logic      [1:0] discard,
    input logic      [4:0] counted,
    input logic      [4:0] pending_q,
    input logic            catch_active,
    input logic            catch_q,
    input sgt_time_t       catch_cutoff,
    input logic            cutoff_valid_i,
    input sgt_time_t       cutoff_i,
    input logic            cutoff_hold_i,
    input fifo_seq_t       late_ahead,
    input logic            window_cutoff_valid,
    input logic      [1:0] discard_count_o
);

  localparam int unsigned PENDING_LIMIT = 12;

  default clocking cb @(posedge clk_i);
  endclocking

  /* verilator lint_off SYNCASYNCNET */  // assertions sample the asynchronous reset as a disable
  default disable iff (!rst_ni);
  /* verilator lint_on SYNCASYNCNET */

  // COUNT SOURCES
  // The reference source counts its skipped references, another source only what its late period
  // and the catch-up after its rejoin remove.
  a_reference_counts_skips :
  assert property (reference_i && !clear_i |-> counted == 5'(discard));

  a_count_while_late :
  assert property (!reference_i && counted != '0 |-> late_i || catch_active);

  a_no_late_eviction :
  assert property (!reference_i && late_i && late_ahead == '0 |-> !evict);

  // DRAIN
  // At most two entries are popped per cycle, so three counts per cycle keep the backlog short.
  a_pending_bounded :
  assert property (pending_q <= 5'(PENDING_LIMIT));

  a_pending_drains :
  assert property (pending_q >= 5'd3 |-> discard_count_o == 2'd3);

  // CATCH-UP CUTOFF
  // The catch-up cutoff is never above the cutoff of the merge while the half-widths hold, so it
  // drops nothing that a later reference may need.
  a_catch_below_cutoff :
  assert property (catch_q && cutoff_valid_i && !cutoff_hold_i && $stable(
      cutoff_hold_i
  ) |-> !time_after(
      catch_cutoff, cutoff_i
  ));

  a_catch_applied :
  assert property (catch_active |-> window_cutoff_valid == !cutoff_hold_i);

  // COVER POINTS
  c_late_discard_counted :
  cover property (!reference_i && late_i && counted != '0);

  c_catch_up_counted :
  cover property (catch_q && counted != '0);

  c_catch_up_several_cycles :
  cover property (catch_q [* 3]);

endmodule

bind sgt_merge_window sgt_merge_window_checker u_merge_window_checker (
    .clk_i              (clk_i),
    .rst_ni             (rst_ni),
    .clear_i            (clear_i),
    .reference_i        (reference_i),
    .late_i             (late_i),
    .evict              (evict),
    .discard            (discard),
    .counted            (counted),
    .pending_q          (pending_q),
    .catch_active       (catch_active),
    .catch_q            (catch_q),
    .catch_cutoff       (catch_cutoff),
    .cutoff_valid_i     (cutoff_valid_i),
    .cutoff_i           (cutoff_i),
    .cutoff_hold_i      (cutoff_hold_i),
    .late_ahead         (late_ahead),
    .window_cutoff_valid(window_cutoff_valid),
    .discard_count_o    (discard_count_o)
);
