Design review
=============

Each row is a concrete case in which the specification or the design failed, with its severity,
the change made and the tests or proofs that check it. Where the check is partial, bounded or fails,
the row says so.

Cases 1 to 15 were worked through the specification before design work, and case 16 came from the
Murphi model of the watermark protocol. Cases 17 to 28 were found later in the throttle and the Local
build, the rules of the spill boundary, the complete block, the top bench, the checkers, the proofs
and the burst tests, case 29 by a decision test with exactly eight primitives in a window, cases
30 and 31 by a reading of the scheduler's full cause against its limits and cover points, case 32
by a run at the top ports with a source that lags the others, cases 33 to 38 by directed runs at
the top ports of the Central build, and cases 39 and 40 by a review of the repair of case 38.

.. list-table::
   :header-rows: 1
   :widths: 4 30 8 30 28

   * - #
     - Failing case
     - Severity
     - Fix
     - Checked by
   * - 1
     - Nine or more reference primitives inside one half-width fill the window, the ninth never loads
       and the merge stops.
     - high
     - A full window that needs an unloaded entry evicts its oldest entry and sets truncated. Windows
       are compare caches and never wait for room.
     - decision bench: ``burst9_ref``, ``burst64_ref``, ``burst9_other``, ``burst64_other``,
       ``hw_pending``
   * - 2
     - A reference admitted a few cycles after it started asks for an entry that the next reference
       already dropped from the window, so its record misses the primitive that fired it.
     - high
     - The record builder reads the source FIFO by sequence range. Each FIFO keeps a hold pointer at the
       range start of the oldest unresolved reference, pinned from the cycle the merge starts it.
     - top bench: ``record_close``
   * - 3
     - Pinning captured entries in the windows holds the merge to the assembler's speed, so a backlog
       of 500 references drains in about 30,000 cycles.
     - high
     - Windows drop entries freely, the assembler uses spare FIFO cycles and a full capture queue kills
       the candidate with cause full.
     - decision bench: ``backlog`` (1.000 references per cycle), top bench: ``capture_full``
   * - 4
     - At L = 9600 and 5.5 MHz of accepted triggers the reserved record space stays above the high mark
       and every release is dropped as backpressure while the stream idles.
     - high
     - Backpressure counts released but unsent beats only. Record buffer of 8192 beats, pending queue of
       2048 entries.
     - top bench: ``accept_all_free`` (no sink stalls) and ``accept_all_choke`` (long sink stalls, choke
       and recovery, no record lost)
   * - 5
     - Lowering L at a commit queues a new slot behind an older, later one, the head slot passes and the
       queue freezes.
     - high
     - The spacing check is one-sided and signed, so admitted slots strictly increase and a candidate
       before the last reservation dies with cause spacing.
     - top bench: ``latency_change``
   * - 6
     - After a run start, frames of the old run commit, a watermark reads as far in the future and the
       old last-strobe and emulator times block the new run.
     - high
     - Run start resets every stored time, and compensated times outside the arrival window abort the
       frame as range errors.
     - frontend bench: ``run_start_old``; top bench: ``run_start``
   * - 7
     - A source silent for more than 2^39 cycles, or a run without strobes as long, makes stored times
       compare the wrong way.
     - high
     - Late and link-down are sticky, a watermark is invalid after ARRIVAL_WINDOW cycles without a
       commit and is never compared again, the last strobe is kept with a saturating age.
     - frontend bench: ``wm_invalid``; ``make formal``: ``skew_fifo_watermark``,
       ``horizon_never_ahead``, ``horizon_late_state``; the last-slot age by assertions in the
       scheduler checker in every top test (not proved)
   * - 8
     - A source silent near spill end lets the statistics bank be flagged ready before the last outcome
       of that spill is counted.
     - medium
     - Ready only when the merge frontier has passed spill end and no candidate of that spill remains.
     - top bench: ``spill_bank`` (a source silent across the spill end, the bank read while the next
       spill counts); the statistics checker asserts that no outcome of a ready bank's epoch follows
   * - 9
     - The Local build's heartbeat passes an accepted candidate still in the decision pipeline, and the
       Central build aborts the next frame as an order error.
     - high
     - The outbound watermark is the minimum of the merge frontier, the oldest reference in the decision
       pipeline and the head of the outbound FIFO.
     - chain bench: ``chain_watermark``, ``chain_load``; link_tx bench: ``watermark_inflight``;
       ``make formal``: ``link_tx_queue`` (bounded, 12 cycles)
   * - 10
     - The tail of a 64-primitive burst is discarded one entry per cycle after the next reference starts,
       which then dies late at L = 192.
     - medium
     - Discard runs ahead against the next committed reference and reads two entries per cycle.
     - top bench: ``bursts_link_rate``, ``bursts_apart``, ``bursts_9600``; ``bursts_late`` (two bursts in
       flight on one source) and ``bursts_equal_late`` still lose references at L = 192 and are listed
       known issues
   * - 11
     - The record header fields need more than four beats.
     - medium
     - The reference payload is left out of the header and the lost-candidate count is 16 bits.
     - every top bench test parses records field by field
   * - 12
     - A source silent for more than 1.6 hours is shown as healthy and every frame it sends on return
       is aborted as an order error.
     - high
     - The watermark becomes invalid after ARRIVAL_WINDOW cycles without a commit. An invalid watermark
       is never compared, the source counts as late, and the next frame inside the arrival window loads
       a new one.
     - frontend bench: ``wm_invalid``; decision bench: ``late_invalid``
   * - 13
     - A dead reference source freezes the discard limit, the other FIFOs fill and every healthy source
       is declared late. The frontier never passes spill end.
     - high
     - With the reference source late, the frontier is the horizon, and discard, gap retirement and the
       settings switch use it. Reference primitives discarded while late are counted.
     - decision bench: ``dead_ref``
   * - 14
     - The minimum late timeout lets a healthy source with an open frame after 31 idle cycles be
       declared late, so a true coincidence is lost.
     - medium
     - LATE_TIMEOUT below 192 cycles is refused. The bound covers idle time, frame time and the backlog
       of a 64-primitive burst.
     - top bench: ``apb``
   * - 15
     - A trigger dropped at release with no later reservation leaves the emulator projection high, so
       candidates die with cause emulator although the derandomizer is empty.
     - medium
     - After a drop with nothing pending the projection takes the exact state.
     - emu bench: ``drop_alone``, ``depth1``, ``random``; top bench: ``emu_depth1``
   * - 16
     - The Murphi model of the watermark protocol: the reference source goes late, the frontier becomes
       the horizon and the other sources discard below it. The reference source then commits old
       references, the frontier falls back and a reference starts without the discarded entries.
     - high
     - The frontier never moves back, and a reference committed below it is skipped and counted.
     - decision bench: ``ref_late_catchup``, ``ref_late_rejoin``; ``make model``
   * - 17
     - The Local build's outbound watermark (the minimum of the frontier, the oldest reference in flight
       and the queue head) falls below a primitive it has already sent, and the Central build aborts the
       frame as an order error.
     - high
     - A heartbeat carries the larger of the outbound watermark and the last primitive sent.
     - chain bench: ``chain_load``, ``chain_watermark``; ``make formal``: ``link_tx_queue`` (bounded,
       12 cycles)
   * - 18
     - A run start counts only the reservations in the pending queue as flush. A candidate at admission
       or a death still waiting to be reported then has no outcome, and raw no longer equals the sum
       of outcomes for its conditions.
     - medium
     - Flush counts every candidate past the condition stage that has no outcome yet, per condition,
       into the bank of the run that ended.
     - top bench: ``reconcile_192``, ``reconcile_9600``; the scheduler checker
       compares the flush counts with its own outstanding set
   * - 19
     - A new EMU_READOUT reaches the exact emulator state one cycle before the projection, so a strobe
       in that cycle is checked against a finish time built with the other R.
     - medium
     - Every emulator path takes a new depth or readout two cycles after the switch.
     - emu bench: ``settings_change``, ``reset_traffic``
   * - 20
     - Every link is dead and the user commits new settings to recover. The spill start opens the
       boundary, but the frontier never reaches it while every enabled source is late, so the decision
       set never switches and STATUS[1] stays set.
     - high
     - While every enabled source is late and no reference before the boundary is waiting, the merge
       moves its frontier up to the boundary, and the switch follows once the pipeline has drained.
       References below the boundary that come later are skipped.
     - decision bench: ``boundary_late``, ``boundary_late_last``, ``boundary_late_wait``,
       ``boundary_none``
   * - 21
     - One emulator with R = 10 and reservations at slots 0, 6 and 13. The first is dropped at
       release, and the correction max(F_proj - R, last reservation + R) gives 23 against an exact
       finish time of 26 for the two that remain. An admission then passes the projection and is
       dropped by the exact check at its slot, so it takes a slot and blocks the spacing around it.
     - medium
     - Each emulator keeps the finish time F_res of the reservations alone, and a drop with a later
       reservation pending sets F_proj = max(F_proj - R, F_res), which is never below the exact
       finish time. A candidate admitted in the cycle of a drop is added after the correction. The
       interface gives the bound of the overestimate and when it ends.
     - emu bench: ``drop_worked``, ``drop_random``; top bench: ``emu_drop_worked`` (every time
       doubled), ``emu_drop_after_empty``;
       ``make formal``: ``throttle_emu_drop`` (k-induction at depth 4, D and R up to 4, three
       pending reservations)
   * - 22
     - The per-source counter of discarded entries counted every FIFO head popped below the cutoff,
       healthy sources between references among them. The number depended on how full a window was
       and on races between a head and the cutoff, so no model could predict it, and the tests
       checked it only from below.
     - medium
     - The counter counts only what a late period loses: the primitives committed during the period
       below its highest discard cutoff, counted after the rejoin, and for the reference source its
       skipped references. Late-period entries are not evicted while their count is open.
     - top bench: the counter compared for equality with the model in every test that reads the
       source counters (``efficiency_late``, ``linkfail_192``, ``spill_bank`` and others), and the
       late periods of ``late_discard_both_sides``, ``late_discard_run_start``,
       ``late_discard_disable``, ``late_discard_second_rejoin``, ``late_discard_raise``,
       ``late_discard_waiting`` and ``late_discard_third_declaration``; the window checker's period
       count
   * - 23
     - A calibration claimed at C is dropped under the lock at C - 1, and a candidate whose slot lies
       inside the claim's spacing is admitted in cycle C. The interface admits it, but the top bench
       kept every candidate out of a claimed calibration's spacing, so it would have failed a correct
       design and passed one that keeps a dropped claim too long.
     - low
     - The interface states that a dropped claim is seen by admission and placement up to C - 1, and
       the bench's run model follows it. The design was right.
     - top bench: ``calib_drop_spacing`` (candidates from 39 cycles before to 42 after C, the claim
       seen up to C - 1 only)
   * - 24
     - A frame whose heartbeat lay below {preset, 0} just after a run start was once seen counted as
       an order error while the front-end model expected none. The case did not reproduce in 60
       seeds, but the interface left the validity of the run-start watermark to the next commit, so
       such a heartbeat could be read as unchecked.
     - low
     - The interface states that run start makes the watermark {preset, 0} valid and restarts the
       arrival window, so a time below the preset after a run start is an order error (or a range
       error). The design and the front-end model already did so.
     - frontend bench: ``run_start_watermark`` (valid and expired old watermarks, heartbeats below
       and at the preset, a time base moved back)
   * - 25
     - A candidate fails the emulator projection at admission while the record buffer is full. The
       interface takes the first failing check as the cause, which is emulator, but the top bench
       expected full. It would have failed a correct design and passed one that checks full first, and
       it also expected full where it could not decide the emulator check.
     - low
     - The bench gives cause emulator wherever the emulator check certainly fails, full or not. With the
       buffer full and the emulator check undecided it gives full only when no record that may count
       the loss carries cause emulator, and otherwise the counters and records accept either cause. The
       design was right.
     - top bench: ``emu_over_full`` (300 candidates that fail the emulator with the buffer certainly
       full at seed 1, counted per condition as the model; the test fails when none does)
   * - 26
     - A cover property of the core, horizon, merge, window or FIFO checker that is not in the list of
       cover points is never checked for being hit, so a cover property that no test reaches passes
       the coverage check.
     - low
     - Every cover property is listed or, where it repeats a listed point, removed. The cover point
       check fails on a cover property in the coverage data that the list does not hold.
     - ``make coverage`` (a scratch cover property and a point taken off the list each fail it)
   * - 27
     - A proof task assumes every invariant group that it does not assert, which is sound only while
       every group is asserted in some task. Nothing checked that, and the scheduler's groups kept
       their own switches outside the shared include.
     - medium
     - The scheduler's groups use the shared include, and ``make formal`` fails when a group of a
       proof is asserted in no proving task.
     - ``make formal`` (a group taken out of every task fails it)
   * - 28
     - A reference waits for a source whose watermark stays below T + hw until its window holds eight
       entries in range. It starts 11 cycles after the merge sees the frame that brings them, but the
       window is then truncated, and the earliest-start rule gives a truncated source no term, so the
       start checker counts from before that frame and finds the start 37 cycles late.
     - low
     - A truncated source now gives the earlier of its covering frame and the frame that brings its
       eighth primitive in range, which counts 9 cycles like a covering frame with primitives. The
       start checker finds that primitive among the entries the merge has popped, the window's
       evicted ones included, and the top bench among the committed primitives. The start is then 8
       cycles after its earliest.
     - top bench: ``bursts_accept_all`` with seed 2, which passes
   * - 29
     - The interface's truncated rule was inconsistent for exactly eight primitives in the window. It
       set the bit only for more than eight, but let a window that holds eight in range decide its
       source without the watermark, and the design sets the bit exactly when the eight decided the
       source. With the watermark held below T + hw the reference started with the bit set, and with
       the watermark past by the time the eighth reached the merge the bit was clear.
     - low
     - The interface keeps the bit for more than eight and, with exactly eight, sets it when the
       reference is decided before the covering frame of the source counts for the merge. At the
       ports the bit follows the reference's start range against the earliest start of that frame,
       and either value is allowed when the range holds it. The decision model, the decision and top
       benches and the merge checker (``a_full_truncated``, which also requires a clear bit for a
       complete source) follow it. The design was not changed.
     - decision bench: ``eight_in_range`` (bit set) and ``eight_in_range_covered`` (bit clear), both
       pass. The merge checker holds in the top bench's ``bursts_accept_all`` (seeds 1 and 2) and
       ``bursts_accept_all_9600``, which pass.
   * - 30
     - The interface and the scheduler note gave a full pending queue as a cause of death, but the
       queue can never fill. Admitted slots lie at least SPACING apart, after now and at most L + 50
       cycles ahead at admission, so at most 1,609 reservations are pending against 2,048 places,
       and no test or proof could ever show that death.
     - low
     - The interface gives cause full for the capture queue and the record buffer only and states the
       bound with its derivation, and the scheduler note derives it again. The RTL keeps the full
       check of the pending queue as a guard against a corrupted count or a later change of the
       limits, and its term of the full cause cannot be true. The checker's reference lead was one
       cycle larger than the interface allows (51), which gave the same bound, and is now 50.
     - ``sgt_sched_checker`` assertion ``waiting_q <= PENDING_BOUND`` (1,609) in every top test, and
       the proof ``sched_bound_timeline`` (k-induction, k = 1, eight entries with the limits reduced
       so that the bound is 7, never more than 7 held and the full flag never set), with
       ``sched_bound_timeline_cover`` reaching 7
   * - 31
     - The cover point of a death with cause full did not say which resource was full, and no test
       decided a death by a full capture queue, so that cause was never compared with the model.
     - medium
     - The cover point is split by resource, and a directed top test fills the capture queue.
     - ``sgt_sched_checker``: ``cover_death_full_capture`` and ``cover_death_full_buffer`` in the
       cover point list; top bench: ``capture_full``
   * - 32
     - Central build, sources 0 (reference) and 1 enabled with LATE_TIMEOUT 400, HALF_WIDTH 100,
       L = 1,500. Source 0 sends 2 cycles after its times and source 1 60 cycles after, with
       heartbeats after at most 32 idle cycles. After 3,000 cycles source 1 is silent for 900
       cycles and is declared late, then resumes as before. The rejoin rule asked for a watermark
       later than the merge frontier, which source 0 now sets and which runs ahead of source 1 by
       the difference of their lags, so source 1 never rejoined and every later reference saw it
       as late.
     - high
     - A late source rejoins when a frame has committed after the declaration and its watermark is
       valid and within its timeout again. It rejoins 10 cycles after that frame's trailer, and a
       source that rejoins behind the frontier holds the later references until its watermark has
       caught up, which its timeout bounds. The horizon no longer reads the frontier.
     - top bench: ``late_rejoin_lag``; decision bench: ``late``, ``late_invalid``, ``dead_ref``,
       ``ref_late_catchup``, ``ref_late_rejoin``, ``boundary_late``, ``boundary_late_last``,
       ``boundary_late_wait`` (seeds 1 and 2), ``boundary_none``; ``sgt_horizon_checker``
       ``a_rejoin_rule`` and ``a_rejoin_due``; ``make formal``: ``horizon_late_state``,
       ``horizon_never_ahead``, ``horizon_equiv_sources8``; ``make model``: the liveness check
       ``a late source in time rejoins``, which the model with the frontier rule
       (``watermark_frontier_rejoin``) fails
   * - 33
     - CHOKE_ENABLE = 1, RANDOM_THRESHOLD = 0xFFFFFFFE, SPACING 6, no physics, ``choke_i[0]``
       toggling every 3 to 22 cycles. The special generator took choke and error from a register
       copy, so 11 of 82 random specials were placed in the first cycle in which a physics release
       is dropped for choke, and a waiting request went out a cycle later than the release checks
       allow.
     - medium
     - A waiting periodic, random or calibration request and a command read the choke and error
       levels that the release checks see in the same cycle. A stream request is judged by the
       level of its firing cycle.
     - top bench: ``special_choke_same_cycle`` (seeds 1 to 3); special bench:
       ``blocked_same_cycle``; ``sgt_special_checker``
   * - 34
     - Sources 0 and 1 with HALF_WIDTH 300, a reference alone in its frame that waits for its own
       heartbeat frame, and exactly eight primitives of source 1 in its window in a frame that covers
       it. When the next frame of source 1 committed into its drained FIFO while the reference
       waited, the window lost its completeness for a few cycles, and the record was marked
       truncated for source 1.
     - medium
     - The window keeps the watermark at which its FIFO drained until the next head shows, and that
       watermark covers the window end meanwhile.
     - top bench: ``truncated_eight_commit`` (seeds 1 and 2); ``sgt_merge_window_checker``
       ``a_complete_holds``. Not proved, because the window proof has no model of the FIFO commit.
   * - 35
     - L = 9,600, one accept-all condition, a spill whose end comes while its reservations are
       pending, then 800 cycles and a run start. The run start added every open candidate to its
       bank as flush, including those of the spill before, which the bank of the spill end had
       counted, so the run-start bank read 19 references against 111 dead.
     - high
     - Every outcome is classed live, bank or lost by its reference time against the last two
       spill ends. The run start ends the collection of an unready bank like a spill end, and its
       bank takes only the flushes of references after the last spill end.
     - top bench: ``flush_bank_epoch`` (seeds 1 and 2); ``make formal``: ``sched_flush_epochs``
   * - 36
     - Six spills of 500 to 1,500 cycles with gaps of 100 to 500 cycles at L from 3,000 to 9,600.
       The one-bit statistics epoch turned over at every spill end, so outcomes of a spill whose bank
       had been replaced counted in the live set and the new bank, and neither kept raw = prescaled
       + accepted + dead.
     - high
     - As case 35. The release queue and the death queue keep counts of lost, bank and live
       candidates from their heads, which a spill end moves one class older.
     - top bench: ``bank_replaced_spills`` (seeds 1 to 3); ``sgt_stats_checker``,
       ``sgt_sched_checker``; ``make formal``: ``sched_flush_epochs``
   * - 37
     - Sources 0, 1 and 2, LATE_TIMEOUT 300, source 2 silent three times and its primitives sent
       when it resumes. The catch-up after a rejoin counted every entry below the period's cutoff,
       also entries of frames committed after the rejoin (141 counts for a period of 140 entries).
     - medium
     - The window takes the number of entries in front of the period's end in the rejoin cycle and
       counts removals off it, so later entries are discarded without a count.
     - top bench: ``late_discard_after_rejoin`` (seeds 1 and 2) and ``late_discard_*``;
       ``sgt_merge_window_checker`` ``a_period_count``
   * - 38
     - Sources 0 and 1, ten primitives of late source 1 discarded in one cycle, then a run start
       pulse 13 or 14 cycles after the reference frame that moved the cutoff past them. The run start
       cleared the counts still queued in the merge window, so the bank latched at the run start read
       9 of 10, or the window checker's ``a_pending_drains`` failed.
     - medium
     - In the run-start cycle the window hands its backlog and the count of the removals of the cycle
       before to the statistics as one count, which the discard counter adds to the bank in the latch
       cycle.
     - top bench: ``late_discard_run_start_sweep``, ``late_discard_run_start_burst``;
       ``sgt_merge_window_checker`` ``a_run_start_count``; ``sgt_stats_checker``
       ``a_discard_flush_at_latch``
   * - 39
     - A first repair let the queued counts drain after the run start with a flag for the bank. A
       bank read in the cycles after the run start, with the bank already ready, read 3, 6 or 9 of
       10 and 10 later, and a second run start or a spill end during the drain put counts of the ended
       run into the next bank.
     - medium
     - Replaced by the one-step hand-over of case 38. The interface gives the handed-over counts the
       cycle after the run-start pulse, so a read shows them from two cycles after the pulse.
     - top bench: ``late_discard_run_start_burst`` (reads from two cycles after the pulse)
   * - 40
     - The one-step hand-over first added its count to the bank through the counter's bank adder,
       whose base is selected by the latch ahead of the 32-bit carry chain. The spill-end input
       reached that chain, and the statistics layout kept 0.028 ns of setup slack after global
       routing.
     - low
     - The discard counter takes the count on its flush port, whose sum starts from the live register
       and is selected by the latch after the chain (0.109 ns after global routing).
     - ``make pnr PNR_UNITS=sgt_stats``; ``make formal``: ``stats_counter_saturation_discard``
