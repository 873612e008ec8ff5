// Bound assertions for the readiness and the late discard count of one merge window.
module sgt_merge_window_checker
  import sgt_pkg::*;
(
    input logic              clk_i,
    input logic              rst_ni,
    input logic              clear_i,
    input logic              reference_i,
    input logic              late_i,
    input logic              rejoin_i,
    input fifo_entry_t [1:0] fifo_head_i,
    input logic        [1:0] fifo_pop_o,
    input fifo_seq_t         fifo_commit_seq_i,
    input logic              evict,
    input logic        [1:0] discard,
    input logic        [4:0] counted,
    input logic        [4:0] pending_q,
    input logic              catch_active,
    input logic              catch_q,
    input sgt_time_t         catch_cutoff_q,
    input logic              cutoff_valid_i,
    input sgt_time_t         cutoff_q,
    input sgt_time_t         window_cutoff_q,
    input logic              cutoff_hold_i,
    input fifo_seq_t         late_ahead,
    input logic              window_cutoff_valid,
    input logic        [1:0] discard_count_o,
    input logic        [5:0] discard_flush_o,
    input logic              wait_q,
    input fifo_seq_t         late_left,
    input fifo_seq_t         catch_ahead_q,
    input fifo_seq_t         catch_left_q,
    input logic              complete,
    input logic              fifo_watermark_valid_i,
    input logic              next_valid_i,
    input fifo_seq_t         next_seq_i,
    input sgt_time_t         next_high_i,
    input sgt_time_t         next_low_i,
    input logic              enable_i,
    input logic              ready_o,
    input logic        [1:0] fifo_head_valid_i,
    input logic              fifo_empty_i,
    input sgt_time_t         fifo_watermark_i,
    input win_entry_t  [WINDOW_DEPTH-1:0] entry_q,
    input logic        [3:0] drop_count,
    input logic        [1:0] load,
    input fifo_entry_t [1:0] load_entry
);

  localparam int unsigned PENDING_LIMIT = 12;

  default clocking cb @(posedge clk_i);
  endclocking

  /* verilator lint_off SYNCASYNCNET */  // assertions sample the asynchronous reset as a disable
  default disable iff (!rst_ni);
  /* verilator lint_on SYNCASYNCNET */

  // COMPLETENESS
  // Once the watermark has passed T + hw with every earlier entry loaded, every later entry lies
  // beyond T + hw, so the source stays complete for that reference while its watermark is valid.
  logic      complete_prior_q;
  fifo_seq_t next_seq_prior_q;
  sgt_time_t next_high_prior_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      complete_prior_q  <= 1'b0;
      next_seq_prior_q  <= '0;
      next_high_prior_q <= '0;
    end else begin
      complete_prior_q  <= complete && next_valid_i && !clear_i;
      next_seq_prior_q  <= next_seq_i;
      next_high_prior_q <= next_high_i;
    end
  end

  a_complete_holds :
  assert property (complete_prior_q && next_valid_i && !clear_i && fifo_watermark_valid_i &&
      next_seq_i == next_seq_prior_q && next_high_i == next_high_prior_q |-> complete);

  // FULL WINDOW READINESS
  // Once the watermark has passed T + hw, the entry after a full window in range decides whether the
  // source is complete, so the window is not ready until that entry shows at the head.
  logic full_in_range;
  logic watermark_beyond;
  logic full_waits;

  always_comb begin
    full_in_range = 1'b1;
    for (int i = 0; i < WINDOW_DEPTH; i++) begin
      full_in_range &= entry_q[i].valid && !time_after(next_low_i, entry_q[i].stamp) &&
          !time_after(entry_q[i].stamp, next_high_i);
    end
  end

  assign watermark_beyond = fifo_watermark_valid_i && time_after(fifo_watermark_i, next_high_i);
  assign full_waits = enable_i && next_valid_i && !clear_i && full_in_range && watermark_beyond &&
      !fifo_head_valid_i[0] && !fifo_empty_i && !complete;

  a_full_waits_for_next :
  assert property (full_waits |-> !ready_o);

  // LATE SOURCE CUTOFF
  // While a source other than the reference source is late, its cutoff is T - hw of the held
  // reference, so the window drops every entry older than that edge and loads no head below it.
  // The merge registers the late flag and then the cutoff, so the first two cycles of a late period
  // still have the cutoff of hwmax.
  logic [1:0] late_history_q;
  logic       late_cut;
  int         below_low;
  logic       head_below_low;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      late_history_q <= '0;
    end else begin
      late_history_q <= {late_history_q[0], late_i && !clear_i};
    end
  end

  assign late_cut = !reference_i && !clear_i && late_i && (&late_history_q) && next_valid_i &&
      window_cutoff_valid && !catch_active;

  always_comb begin
    below_low = 0;
    for (int i = 0; i < WINDOW_DEPTH; i++) begin
      below_low += int'(entry_q[i].valid && time_after(next_low_i, entry_q[i].stamp));
    end
  end

  assign head_below_low = fifo_head_valid_i[0] && time_after(next_low_i, fifo_head_i[0].prim.stamp);

  a_late_cut_entries :
  assert property (late_cut |-> int'(drop_count) >= below_low);

  a_late_cut_heads :
  assert property (late_cut && load != 2'd0 |-> !time_after(next_low_i, load_entry[0].prim.stamp));

  // CATCH-UP TAIL
  // An entry committed after the rejoin is not the period's. Unless a later period was late in the
  // cycle before or waits, the catch-up removes such an entry only below the merge's cutoff, so
  // that the references decided under a later raise of the half-width still find it.
  fifo_seq_t commit_seq_prior_q;
  fifo_seq_t period_end_q;
  logic      late_seen_prior_q;
  logic      tail_rule;
  logic      tail_removal_early;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      commit_seq_prior_q <= '0;
      period_end_q <= '0;
      late_seen_prior_q <= 1'b0;
    end else begin
      commit_seq_prior_q <= fifo_commit_seq_i;
      late_seen_prior_q <= late_i && !clear_i;
      if (rejoin_i) begin
        period_end_q <= commit_seq_prior_q;
      end
    end
  end

  function automatic logic behind_end(fifo_seq_t seq, fifo_seq_t period_end);
    fifo_seq_t distance;
    distance = seq - period_end;
    return !distance[FIFO_SEQ_W-1];
  endfunction

  assign tail_rule = !reference_i && !clear_i && catch_active && !late_seen_prior_q && !wait_q;

  always_comb begin
    tail_removal_early = 1'b0;
    for (int i = 0; i < WINDOW_DEPTH; i++) begin
      if ((i < int'(drop_count)) && behind_end(entry_q[i].seq, period_end_q) &&
          !time_after(cutoff_q, entry_q[i].stamp)) begin
        tail_removal_early = 1'b1;
      end
    end
    for (int k = 0; k < 2; k++) begin
      if ((k < int'(discard)) && behind_end(fifo_head_i[k].seq, period_end_q) &&
          !time_after(cutoff_q, fifo_head_i[k].prim.stamp)) begin
        tail_removal_early = 1'b1;
      end
    end
  end

  a_catch_tail_kept :
  assert property (tail_rule |-> !tail_removal_early);

  // COUNT SOURCES
  // The reference source counts its skipped references in the cycle of the skip, another source
  // only what its late period and the catch-up after its rejoin remove. The rejoin cycle is the
  // last cycle of the period. The count of another source is formed in the next cycle from
  // registered bounds.
  logic reference_prior_q;
  logic counting_prior_q;
  logic late_counting_prior_q;
  logic catch_prior_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      reference_prior_q <= 1'b0;
      counting_prior_q <= 1'b0;
      late_counting_prior_q <= 1'b0;
      catch_prior_q <= 1'b0;
    end else begin
      reference_prior_q <= reference_i && !clear_i;
      counting_prior_q <= !reference_i && !clear_i && (late_i || rejoin_i || catch_active);
      late_counting_prior_q <= !reference_i && !clear_i && late_i;
      catch_prior_q <= catch_q && !clear_i;
    end
  end

  a_reference_counts_skips :
  assert property (reference_i && !clear_i |-> discard_count_o == discard);

  a_reference_no_late_count :
  assert property (reference_prior_q |-> counted == '0);

  a_count_while_late :
  assert property (counted != '0 |-> counting_prior_q);

  a_no_late_eviction :
  assert property (!reference_i && late_i && late_ahead == '0 |-> !evict);

  // A rejoined period waits only behind a running catch-up, and the entries in front of a period's
  // start never outnumber those in front of its end.
  a_wait_in_catch :
  assert property (wait_q |-> catch_q);

  a_catch_start_before_end :
  assert property (catch_q |-> catch_ahead_q <= catch_left_q);

  a_wait_start_before_end :
  assert property (wait_q && !late_i |-> late_ahead <= late_left);

  // DRAIN
  // At most two entries are popped per cycle, so three counts per cycle keep the backlog short.
  a_pending_bounded :
  assert property (pending_q <= 5'(PENDING_LIMIT));

  a_pending_drains :
  assert property (pending_q >= 5'd3 && !clear_i |-> discard_count_o == 2'd3);

  // A run start hands over the backlog with the removals of the cycle before, at most ten.
  a_flush_bounded :
  assert property (discard_flush_o <= 6'(PENDING_LIMIT + 10));

  // CATCH-UP CUTOFF
  // The catch-up cutoff is a cutoff of a late period, so it is never above the highest cutoff of
  // the merge since the declaration that began the count. While the half-widths hold, that is the
  // cutoff of the merge itself. After a raise the merge cutoff falls below it, and the catch-up
  // keeps the period's cutoff.
  logic      count_late_prior_q;
  logic      count_high_valid_q;
  sgt_time_t count_high_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      count_late_prior_q <= 1'b0;
      count_high_valid_q <= 1'b0;
      count_high_q <= '0;
    end else if (clear_i) begin
      count_late_prior_q <= 1'b0;
      count_high_valid_q <= 1'b0;
    end else begin
      count_late_prior_q <= late_i;
      if (late_i && !count_late_prior_q && !catch_q) begin
        count_high_valid_q <= cutoff_valid_i;
        count_high_q <= cutoff_q;
      end else if (cutoff_valid_i && (!count_high_valid_q || time_after(
              cutoff_q, count_high_q
          ))) begin
        count_high_valid_q <= 1'b1;
        count_high_q <= cutoff_q;
      end
    end
  end

  a_catch_below_cutoff :
  assert property (catch_q |-> count_high_valid_q && !time_after(catch_cutoff_q, count_high_q));

  a_catch_applied :
  assert property (catch_active |-> window_cutoff_valid == !cutoff_hold_i);

  // The entry cutoff register is loaded a cycle early with the catch-up select already made.
  a_window_cutoff_select :
  assert property (window_cutoff_q == (catch_q ? catch_cutoff_q : cutoff_q));

  // PERIOD COUNT
  // A second count of one late period from the popped heads: the entries committed from the
  // declaration on are numbered from the commit pointer, their times are kept as they are popped,
  // and when the catch-up after the rejoin has drained, the counts must equal the number of those
  // entries committed before the rejoin with a time below the highest cutoff of the period. A
  // period is not checked when a run start, another declaration or a count of an earlier period
  // falls into it, or when it holds more entries than the record. A period that a run start ends
  // must have counted, with the counts handed over, every entry of the period that has left.
  localparam int unsigned RECORD = 1024;

  typedef enum logic [1:0] {
    PERIOD_IDLE,
    PERIOD_LATE,
    PERIOD_CATCH
  } period_e;

  period_e                period_q;
  logic                   late_prior_q;
  fifo_seq_t              commit_prior_q;
  fifo_seq_t              first_q;  // sequence number of the first entry of the period
  int                     members_q;  // entries committed in the period so far
  logic                   highest_valid_q;
  sgt_time_t              highest_q;
  int                     counts_q;
  logic      [RECORD-1:0] seen_q;
  sgt_time_t              times_q                                                      [RECORD];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      period_q <= PERIOD_IDLE;
      late_prior_q <= 1'b0;
      commit_prior_q <= '0;
    end else begin
      late_prior_q   <= late_i && !clear_i;
      commit_prior_q <= clear_i ? '0 : fifo_commit_seq_i;
      if (clear_i && !reference_i && period_q == PERIOD_LATE && late_i) begin
        int removed_members;
        removed_members = 0;
        for (int i = 0; i < RECORD; i++) begin
          if (i < members_q && seen_q[i]) begin
            removed_members++;
          end
        end
        for (int j = 0; j < WINDOW_DEPTH; j++) begin
          if (entry_q[j].valid && int'(fifo_seq_t'(entry_q[j].seq - first_q)) < members_q) begin
            removed_members--;
          end
        end
        a_run_start_count :
        assert (counts_q + int'(discard_flush_o) == removed_members)
        else
          $error(
              "late period ended by a run start: count %0d, entries removed %0d",
              counts_q + int'(discard_flush_o),
              removed_members
          );
      end
      if (clear_i || reference_i) begin
        period_q <= PERIOD_IDLE;
      end else if (late_i && !late_prior_q) begin
        period_q <= (catch_q || pending_q != '0 || counted != '0) ? PERIOD_IDLE : PERIOD_LATE;
        first_q <= commit_prior_q;
        members_q <= int'(fifo_seq_t'(fifo_commit_seq_i - commit_prior_q));
        highest_valid_q <= cutoff_valid_i;
        highest_q <= cutoff_q;
        counts_q <= 0;
        seen_q <= '0;
      end else begin
        counts_q <= counts_q + int'(discard_count_o);
        for (int k = 0; k < 2; k++) begin
          if (2'(k) < fifo_pop_o) begin
            int index;
            index = int'(fifo_seq_t'(fifo_head_i[k].seq - first_q));
            if (index < RECORD) begin
              seen_q[index]  <= 1'b1;
              times_q[index] <= fifo_head_i[k].prim.stamp;
            end
          end
        end
        unique case (period_q)
          PERIOD_LATE: begin
            if (members_q >= RECORD) begin
              period_q <= PERIOD_IDLE;
            end else if (!late_i && !rejoin_i) begin
              period_q <= PERIOD_IDLE;
            end else begin
              // The cutoff of the rejoin cycle belongs to the period, its commits do not.
              if (late_i) begin
                members_q <= members_q + int'(fifo_seq_t'(fifo_commit_seq_i - commit_prior_q));
              end
              if (cutoff_valid_i && (!highest_valid_q || time_after(cutoff_q, highest_q))) begin
                highest_valid_q <= 1'b1;
                highest_q <= cutoff_q;
              end
              if (rejoin_i) begin
                period_q <= (highest_valid_q || cutoff_valid_i) ? PERIOD_CATCH : PERIOD_IDLE;
              end
            end
          end
          PERIOD_CATCH: begin
            // The catch-up discards against the period's cutoff C to its end.
            a_catch_period_cutoff :
            assert (!catch_q || catch_cutoff_q == highest_q)
            else $error("catch-up cutoff %0h, period cutoff %0h", catch_cutoff_q, highest_q);
            if (late_i) begin
              period_q <= PERIOD_IDLE;
            end else if (!catch_active && counted == '0 && pending_q == '0) begin
              int expected;
              expected = 0;
              for (int i = 0; i < RECORD; i++) begin
                if (i < members_q && seen_q[i] && time_after(highest_q, times_q[i])) begin
                  expected++;
                end
              end
              a_period_count :
              assert (counts_q == expected)
              else
                $error(
                    "late period count %0d, expected %0d of %0d entries",
                    counts_q,
                    expected,
                    members_q
                );
              period_q <= PERIOD_IDLE;
            end
          end
          default: begin
          end
        endcase
      end
    end
  end

  // COVER POINTS
  cover_late_discard_counted :
  cover property (late_counting_prior_q && counted != '0);

  cover_run_start_flush :
  cover property (discard_flush_o > 6'd3);

  cover_catch_up_counted :
  cover property (catch_prior_q && counted != '0);

  cover_catch_up_several_cycles :
  cover property (catch_q [* 3]);

  cover_rejoin_during_catch_up :
  cover property (catch_q && rejoin_i);

  cover_late_cut_drop :
  cover property (late_cut && (below_low != 0 || head_below_low));

  cover_full_waits_for_next :
  cover property (full_waits);

endmodule

bind sgt_merge_window sgt_merge_window_checker u_merge_window_checker (
    .clk_i                 (clk_i),
    .rst_ni                (rst_ni),
    .clear_i               (clear_i),
    .reference_i           (reference_i),
    .late_i                (late_i),
    .rejoin_i              (rejoin_i),
    .fifo_head_i           (fifo_head_i),
    .fifo_pop_o            (fifo_pop_o),
    .fifo_commit_seq_i     (fifo_commit_seq_i),
    .evict                 (evict),
    .discard               (discard),
    .counted               (counted),
    .pending_q             (pending_q),
    .catch_active          (catch_active),
    .catch_q               (catch_q),
    .catch_cutoff_q        (catch_cutoff_q),
    .cutoff_valid_i        (cutoff_valid_i),
    .cutoff_q              (cutoff_q),
    .window_cutoff_q       (window_cutoff_q),
    .cutoff_hold_i         (cutoff_hold_i),
    .late_ahead            (late_ahead),
    .window_cutoff_valid   (window_cutoff_valid),
    .discard_count_o       (discard_count_o),
    .discard_flush_o       (discard_flush_o),
    .wait_q                (wait_q),
    .late_left             (late_left),
    .catch_ahead_q         (catch_ahead_q),
    .catch_left_q          (catch_left_q),
    .complete              (complete),
    .fifo_watermark_valid_i(fifo_watermark_valid_i),
    .next_valid_i          (next_valid_i),
    .next_seq_i            (next_seq_i),
    .next_high_i           (next_high_i),
    .next_low_i            (next_low_i),
    .enable_i              (enable_i),
    .ready_o               (ready_o),
    .fifo_head_valid_i     (fifo_head_valid_i),
    .fifo_empty_i          (fifo_empty_i),
    .fifo_watermark_i      (fifo_watermark_i),
    .entry_q               (entry_q),
    .drop_count            (drop_count),
    .load                  (load),
    .load_entry            (load_entry)
);
