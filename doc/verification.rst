Verification
============

We check the block against one transaction-level C++ model written from ``doc/interface.rst`` alone,
without reference to the RTL. The model lives in ``dv/model/``: the link source model
(``link_phy``), the receiver and FIFO (``frontend_model``), the references and their outcomes
(``decision_model``), the timeline, lanes and records (``sched_model``, ``record_model``), the
throttle and emulators (``throttle_model``), the special triggers (``special_model``), the banked
statistics (``stats_model``) and the Local build's outbound link (``link_tx_model``).
Expected values come from the model or from zlib for the CRC, never from the design.

Eight Verilator benches drive the RTL from C++. Every bench compiles with ``--assert``, so the bound
checkers in ``dv/checkers/`` run in every test, and starts from random initial state
(``+verilator+rand+reset+2``). Verilator sees no edge at its first evaluation, so a reset synchronizer
whose random value is already low would leave the flops behind it at their random values up to the
first clock edge, where silicon holds them in reset by level. The benches of the builds therefore
start each synchronizer released (``dv/tb/common/reset_sync.h``), and the first fall of ``rst_ni``
resets every flop before the first clock edge. Each test ends with ``PASS`` or with the first mismatch as stimulus,
expected and observed, and has a cycle watchdog.

Benches
-------

.. list-table::
   :header-rows: 1
   :widths: 14 30 56

   * - Bench
     - Design under test
     - What it drives and checks
   * - ``frontend``
     - one ``sgt_link_rx`` and its ``sgt_skew_fifo``
     - Link words from the source model with every error kind, the FIFO read side and capture port.
       Every entry, commit, error pulse, watermark and gap is compared with the model.
   * - ``decision``
     - sixteen ``sgt_skew_fifo``, ``sgt_horizon``, ``sgt_merge``, ``sgt_coinc``, ``sgt_cond``
     - Frames written straight into the FIFOs. Every reference's time, order, flags, masks, ranges and
       outcome and the per-condition counts are compared with the model.
   * - ``top``
     - ``sgt_central``
     - Sixteen links, an APB master through ``sw/sgt_regs.h``, a DAQ sink with backpressure, choke,
       error, event-builder release and spill drivers, strobe, lane, record and calibration pulse
       monitors. Strobe cycles, lane frames, records field by field and live and banked counters are
       compared with the model, and the targets are measured.
   * - ``emu``
     - one ``sgt_throttle_emu``
     - Admissions, releases, drops and specials at random depth and readout, compared with the
       emulator model cycle by cycle.
   * - ``special``
     - ``sgt_special``
     - Spill inputs, commands, settings and a stand-in scheduler that grants and claims in chosen
       cycles, compared with a small reference of the generator's rules.
   * - ``link_tx``
     - ``sgt_link_tx``
     - Candidates, frontier and in-flight minimum driven directly. An independent decoder checks
       framing, CRC, sequence, heartbeat spacing and the watermark rule.
   * - ``local_regs``
     - ``sgt_local``
     - The Local build's register map and spill registers against the specification's tables.
   * - ``chain``
     - ``sgt_local`` feeding one source of ``sgt_central``
     - Both builds under load. Every coincidence the Local build accepts is followed to the Central
       build and compared with the outbound-link model.

Tests
-----

.. list-table::
   :header-rows: 1
   :widths: 14 86

   * - Bench
     - Tests
   * - ``frontend``
     - ``worked_example``, ``clean_random``, ``clean_burst``, ``err_crc``, ``err_malformed``,
       ``err_order``, ``err_range``, ``err_overflow``, ``err_overflow_hold``, ``err_sequence``,
       ``err_mixed``, ``rollback``, ``link_down``, ``offset_limits``, ``run_start_old``,
       ``reset_midframe``, ``random_init``, ``wm_invalid``, ``gap_queue``, ``range_edge``,
       ``burst_lag``, ``run_start_watermark``
   * - ``decision``
     - ``burst9_ref``, ``burst64_ref``, ``burst9_other``, ``burst64_other``, ``hw_pending``,
       ``quiet_ref``, ``backlog``, ``edge_hw0``, ``edge_hw1``, ``edge_hw768``, ``wrap``, ``gaps``,
       ``late``, ``late_invalid``, ``dead_ref``, ``random``, ``random_all``, ``random_inhibit``,
       ``ref_late_catchup``, ``ref_late_rejoin``, ``boundary_late``, ``boundary_late_last``,
       ``boundary_late_wait``, ``boundary_none``, ``eight_in_range``, ``eight_in_range_covered``
   * - ``top``
     - ``latency_192``, ``latency_9600``, ``latency_9600_arrival``, ``bursts``, ``bursts_late``, ``min_latency``,
       ``reset``, ``run_start``, ``run_start_open``, ``run_start_range``, ``accept_all_free``,
       ``accept_all_choke``, ``latency_change``,
       ``record_close``, ``apb``, ``counters``, ``efficiency``, ``bursts_9600``, ``bursts_equal``,
       ``bursts_equal_late``, ``inhibit``, ``apb_limits``, ``bursts_link_rate``, ``bursts_apart``, ``ctrl_registers``,
       ``global_registers``, ``ctrl_commit``, ``ctrl_bank``, ``spill_start_at_run_start``, ``linkfail_192``, ``linkfail_9600``, ``efficiency_late``,
       ``spill_commit``, ``spill_commit_held``, ``spill_write_refused``, ``spill_edges``, ``spill_bank``,
       ``spill_reset``, ``flush_bank_epoch``, ``bank_replaced_spills``, ``stats_random``, ``counter_latency``,
       ``commit_all_late``, ``reconcile_192``, ``reconcile_9600``, ``choke_edges``, ``emu_depth1``, ``emu_drop_worked``,
       ``emu_drop_after_empty``, ``settings_pending``, ``emu_over_full``,
       ``lock_slot``, ``reset_choke``, ``special_each``, ``random_rate``, ``calib_limits``,
       ``specials_load_192``, ``specials_load_9600``, ``special_cycles``, ``periodic_spill_edges``,
       ``spill_toggle_fast``, ``calib_race``, ``calib_spacing``, ``calib_drop_spacing``,
       ``calib_drop_choke``, ``calib_drop_error``, ``calib_drop_emulator``,
       ``special_reserved_gap``,
       ``lock_specials``, ``autochoke_leak``, ``autochoke_tick``, ``lock_disable``,
       ``bursts_accept_all``, ``bursts_accept_all_9600``, ``capture_full``, ``gate_latency_192``,
       ``late_discard_both_sides``, ``late_discard_run_start``, ``late_discard_run_start_sweep``,
       ``late_discard_disable``,
       ``late_discard_second_rejoin``, ``late_discard_raise``, ``late_discard_raise_while_late``,
       ``late_rejoin_wider_commit``, ``late_discard_waiting``,
       ``late_discard_third_declaration``, ``late_rejoin_lag``, ``late_discard_after_rejoin``,
       ``late_random_silences``, ``special_choke_same_cycle``, ``announce_run_start``,
       ``truncated_eight_commit``, ``truncated_eight_beyond``, ``late_lag_mix``, ``run_start_release``, ``calib_run_start_gap``, ``calib_offset_switch``,
       ``flush_bank_ahead``, ``bank_unmapped_read``, ``skip_count_spill_ends``, ``skip_count_run_start``, ``late_discard_run_start_burst``, ``link_down_error_boundary``, ``late_rejoin_boundary``, ``late_catch_up_shadow``, and in ``make long`` ``efficiency_late_768`` and
       ``random_rate_long``
   * - ``emu``
     - ``random``, ``depth1``, ``drop_alone``, ``settings_change``, ``reset_traffic``, ``run_start``,
       ``readout_change``, ``drop_worked``, ``drop_random``
   * - ``special``
     - ``each_type``, ``periodic_inputs``, ``periodic_internal``, ``spill_toggle``, ``random_rate``,
       ``merge_suppress``, ``priority_all``, ``calib_offset``, ``calib_merge``, ``announce_collapse``,
       ``reset_mid``, ``run_start_mid``, ``blocked_same_cycle``
   * - ``link_tx``
     - ``worked_example``, ``random``, ``full``, ``watermark_inflight``, ``reset_midframe``,
       ``run_start``, ``candidate_at_word_b``
   * - ``local_regs``
     - ``local_map``, ``local_spill``
   * - ``chain``
     - ``chain_load``, ``chain_watermark``, ``local_reset``, ``local_queue_full``, ``local_late``

``dv/tests.list`` gives the seed of every run, and ``dv/known_issues.list`` names the tests that fail
for a listed reason. ``dv/tests_long.list`` holds the runs too long for the check (``make long``), each
with a shorter run of the same check in ``dv/tests.list``. The top bench's ``random_rate`` counts the
random stream over 100,000 cycles in the check and ``random_rate_long`` over 400,000 in ``make long``,
each against five standard deviations of its own length. The README gives the measured figures.

The top bench judges a candidate near a claimed calibration slot C by the cycle of its admission. A
calibration that strobes at C is the last slot from C - 1. One without a strobe was dropped at its
release checks in C - 1, after the admission of that cycle, so its claim counts for admissions up to
C - 1 and not from C on. The bench places each admission by the rule of the interface's Admission
cycle. From the trailer cycles of the frames it sends it takes the earliest merge start of every
reference, and the admission lies between 4 cycles after that start and 4 cycles after a start 32
cycles later, with the stall cycles of a change of HALF_WIDTH or a threshold added. Where that range
holds C it takes a strobe at the slot as the evidence.

Every admission check whose outcome is the same over the whole range is decided by the model and must
match the design. The reconciliation tests count the admissions left open, by check, as figures with a
target of none. A strobe whose slot leaves no admission at or after the earliest cycle before the late
guard fails the test, and so does a death counted in the record of a strobe more than 4 cycles before
that cycle. The stall while the merge holds a reference at a spill boundary is not seen at the ports,
so the latest cycle leaves it out. The latest start follows the earliest start of the bench's own
chain, which takes the previous reference's earliest start for its actual one, and, in the tests
that follow the record copies, the pins below.

Capture queue and pins
~~~~~~~~~~~~~~~~~~~~~~

The top bench follows the capture queue, the record copies and the pins by the interface's rules
(Pins, Capture queue and copy), with every cycle kept as a lower and an upper bound. The lower bound
takes only the copies that certainly happened and lets none lose a cycle, which gives E for a copy
without a loss. The upper bound takes every copy that may have happened, with the lost cycles derived
below, and releases the pin of an admitted record at E + 12. That release is the latest measured and
not derived, and the bench assumes it.

- A reference that reaches no admission releases its pin at m + 4. A death at admission is reported
  one per cycle in order and never in S - 1 of a slot that may be reserved. An admitted record's copy
  starts at max(a + 1, E') and makes its last request at C + 3 + n or later.
- Pins are released in start order. A start needs the release of the reference 32 starts back, so
  the earliest start is raised to 2 cycles after its lower bound. The latest start is raised to 2
  cycles after its upper bound, or one cycle after the previous latest start. The windows go on
  loading during the stall, as the interface states, so the 32-cycle excess is not extended by it.
- The full check counts the entries whose copy starts in or after the admission cycle. It is
  decided as full when 8 certain entries start at or after the latest admission cycle, and as not
  full when fewer than 8 possible ones may start at or after the earliest. Otherwise it is open, and a
  strobe at the slot decides it. Without a strobe the records decide it. The candidate died with cause
  full unless the record after its slot carries the cause of a possible release drop and no record
  that may count the loss carries full. With both causes present either stays open, and the record's
  space counts only for the upper bounds of the record buffer.
- Later evidence lowers the upper bounds. An admitted candidate found fewer than 8 entries, so the copy
  8 certain entries back had started. A copy ends before the next certain one starts and 5 cycles
  before its record's last beat leaves. A strobe whose record carries the reference time shows that
  its reference started by S - 13, every earlier reference one cycle earlier per reference, and the
  pin of the reference 32 starts back released by then. A start bound that these leave below the
  lower bound fails the test.

Lost cycles of a copy
~~~~~~~~~~~~~~~~~~~~~

The bench bounds the lost cycles of each copy from the link traffic it drives and the start bounds of
the references. The bound holds for every start between the copy's lower and upper start bound, so a
copy that starts earlier than the upper bound also ends no later than the upper bound of its E. The
queue order then carries it along the copies.

- The sources are read in record order. While source s is read, a request is refused only in a cycle
  in which the FIFO of s writes a row from its link or reads one for the merge. The bench counts, for
  each source of the copy in turn, the most rows of s that can fall in a span of its own requests,
  over every start the copy allows, and lengthens the span by that count until it no longer grows.
  When the start bounds lie more than 64 cycles apart, it counts the rows of the whole range instead.
- A frame's primitives are written in rows of two, so a frame of p primitives writes (p + 1) / 2 rows.
  Each row is counted anywhere from the frame's header to 3 cycles after its commit, and an aborted
  frame counts as 7 rows up to 36 cycles before its error.
- An entry is read for the merge once it is committed and before the reference whose window reaches
  it starts. At the start of a span the bench takes every entry up to the window edge of the last
  reference that has certainly started as read, and by its end every committed entry up to the window
  edge of the last reference that may have started, plus 8 more, as readable. The difference, in rows
  of two plus one, bounds the reads. The reference source counts twice, because its entries are also
  read as references.
- Every beat of the copy (3 + n) may wait once for a read of the output stage, and the output stage
  reads no more beats than the stream takes in the cycles of the copy plus 8 it may hold.

The interface states the row sizes, the refusals and the one-cycle wait of a row write. It does not
give the cycle in which a row is written, whether the rows of a FIFO follow the frames, whether the
merge reads an entry only once (twice on the reference source), how far a window loads past the
references that may have started, or how many beats the output stage holds. The bench takes the values
above for these and names them with its constants (kRowWriteLag, kRowWriteLead, kWindowAhead,
kOutputHeld). With them the bound allowed one copy up to 1,637 lost cycles in ``bursts_accept_all``
seed 1 and 29,013 in ``bursts_accept_all_9600``, where the interface measured 28. The reads and the
wide start ranges dominate, because every entry between the references that certainly and possibly
started counts, and the start ranges of queued copies grow with the bounds of the copies before them.
The ports give only an upper bound of a copy's end, so the bench cannot show that a copy lost more
than 28 cycles, and the measured figure is no longer used.

The derived bound is followed only by the accept-all burst tests (``bursts_accept_all`` and
``bursts_accept_all_9600``) and ``capture_full``, where the queue and the pins decide the outcome, and
by ``late_discard_after_rejoin`` and ``late_random_silences``, where the references that a late
declaration releases can fill the capture queue. Elsewhere the chain of
copy upper bounds falls behind the admissions even at 10 MHz, because each copy is allowed many times
its own length, and checks that the bench decides without the capture queue would be left open. In a
scratch build that followed the bound in every test, ``gate_latency_192`` left 147 admissions to the
strobe and ``emu_over_full`` lost its certainly full record buffer, so both failed. Seed 1 of
``accept_all_free`` left 3,515 full checks to the strobe, and seed 1 of ``reconcile_192`` left 2,493
full, 3,094 emulator and 1,101 late checks open. The other tests therefore take the capture queue as
full only when it certainly is and leave the pin stalls out of the latest start, as before. They
still raise the earliest start by the pins.

We planted three faults in a scratch copy of the bench. Counting one entry fewer in the capture
queue made ``top bursts_accept_all`` seed 2 fail at cycle 14,511, where the design killed a candidate
with cause full that the changed model admitted. Leaving out the pins made seeds 1 and 2 fail at
deaths with cause late (cycles 1,898 and 4,220), and copies without a lost cycle made all three
accept-all burst runs fail at a strobe the changed model expected (cycles 1,302, 1,611 and 10,710).
With the derived bound in place, copies without a lost cycle again made seeds 1 and 2 fail at the
strobes of cycles 1,302 and 1,611. Leaving out the merge reads and keeping the row writes and the
waits let both seeds pass, so these runs do not show that the reads are needed.
In ``top bursts_accept_all`` seed 1 the pins raise the earliest start of 137 references and the
latest start of 1,558. No admission is certainly full, and the capture queue leaves 779 full checks
to the strobe.

``top capture_full`` makes the capture queue decide deaths of cause full while the record buffer has
room. Fifteen sources send 20 bursts of 120 primitives, one per cycle and 2,500 cycles apart, at
hw = 768 under one accept-all condition, with L = 640 and SPACING 6. Reference source 14 sends 14
references 7 cycles apart in each burst, held back and sent in one frame 250 cycles after the first.
They start about one per cycle, and each copy of about a hundred primitives takes about a hundred
cycles, so the tenth admission of a burst finds 8 entries. The test follows the copies and the pins. It
fails when fewer than 20 admissions certainly find the queue full with the record buffer certainly not
full, and when the design's full-death counter differs from the model's. Each decided candidate must
also die with cause full, as every decided check must match the design. At seeds 1 and 2 the model
decided 100 admissions as full, all 5 deaths of each burst, and left 20 checks to the strobe, which
showed them admitted. Model and design counted 100 full deaths, and ``cover_death_full_capture`` was
hit 100 times and ``cover_death_full_buffer`` never. The test fails with the required count raised to
10,000. With a capture queue of 7 entries in a scratch copy of the model it failed at cycle 52,128, at
a strobe of a candidate that the changed model killed, and with 9 entries no admission was certainly
full and it failed on the count.

The same range decides the truncated bit of a source with exactly eight primitives in the window. The
bench expects the bit set when the whole start range lies before the earliest start of the source's
covering frame and clear when it lies at or after it. Otherwise either value is accepted, and the
references left open are counted in a figure with a target of none. The decision and chain benches
take the range from the decision model, which uses the same leads without stall cycles. Inside the
merge, ``a_full_truncated`` checks every start whose window holds eight entries in range. The bit must
be set when the entry popped just before the oldest one lies in range, or when the source is not yet
complete (its watermark not past T + hw, or an entry up to T + hw still in its FIFO), and clear
otherwise. In ``decision eight_in_range`` the three such references have the bit set and in
``eight_in_range_covered`` clear. In ``top bursts_accept_all`` the 242 (seed 1) and 283 (seed 2) such
references all had it clear, with none left open. These counts were taken before the bench followed
the pins, which widen the start ranges, and were not taken again. In ``top truncated_eight_commit`` the
reference source sends each reference 2 cycles ahead, alone in its frame, and covers it only with a
heartbeat frame 32 idle cycles later. Source 1 (HALF_WIDTH 300 on both, L = 500) sends n primitives at
T - 250 + 50 i fine steps (n from 1 to 9, eight in half the references) in one frame that covers T,
and its frame for the next reference commits before T can start. Every reference with eight then has a
start range after the covering frame of source 1, so the bit must be clear, and the test requires the
model to decide every such reference.

``top truncated_eight_beyond`` puts the eight in the covering frame together with primitives beyond the
window. The reference source sends each reference at T (fine phase 0x80) 2 cycles ahead, alone in its
frame, and covers it with a heartbeat frame 4 idle cycles later. From 12 cycles before to 12 cycles
after that frame, source 1 (HALF_WIDTH 300 on both, L = 500) sends one frame with none to three
primitives just below T - 300, eight at T - 250 + 70 i and one to five at T + 301 + 30 j, and the
frame's watermark passes T + 300. The start range of each of the 150 references then lies at or after
the start that this frame allows, so the bit must be clear, and the test requires the model to decide
every reference. A merge that lets a full window decide the source while the entry after it is still on
its way to the FIFO head sets the bit, and the test then fails at the first such record (truncated mask
0x0002 in event 1 at seed 1 and in event 100 at seed 2).

A source with more than eight primitives in the window may use any eight consecutive ones, and on the
reference source they must hold the reference. The threshold flags follow the eight used. Without a
given choice the decision model takes the oldest legal eight. It marks the threshold flags and the
matched conditions that another legal choice would change as open, and it lists each other match
such a choice gives, with the passes and the outcome that match would have.

The top bench takes the eights from the records and decides each recorded reference with them. Each
record is first given to the first reference at its time that may be a candidate and whose eight on the
reference source can hold it, and the run is decided with those eights. When the check of the run then
gives a strobe to another reference, the run is checked again with the eights moved. A run is checked at
most four times in all, and it fails when the strobes still move after the fourth. Each check builds its
own state from the run and from what the checks of the earlier runs left, and only the last one is kept.
The check fails a record whose eights are not consecutive entries of the window, or whose eight on the
reference source leaves out the reference, so prescaler counts, candidates, admissions and lost counts
follow every choice the records show.

A reference whose eights no record shows keeps its other matches as alternatives:

- Each counter that an alternative can move is checked within the model's count, less the references
  that can lower it and plus those that can raise it. These are the no match and prescaled counts,
  the dead counts and their sum, and per condition the raw, prescaled, accepted and dead counts. Each
  such reference moves each count by one at most.
- A candidate that an alternative takes away, or one that only an alternative gives, is a loss that
  the lost counts of the records may or may not hold.
- The bench follows such a candidacy only where it reserves nothing either way, that is where the
  candidate dies at admission with cause late or spacing. A run fails as not followed when an open
  candidacy may hold its slot, when a reference with an open match is judged before a run start, or
  when an open match falls on a condition with PRESCALE above 1, because that count would be open for
  every later reference.

In ``top bursts_equal`` 5 records of seed 3 carry eights other than the oldest (none of seed 1). Of
the references that no record shows, 676 of seed 3 and 80 of seed 1 have an open match, on condition 7
(THRESHOLD1 of the reference source, prescale 1) alone, and both seeds pass. The burst runs give both
numbers as figures. With the eight after the reference taken from each record of a truncated
reference source, as a design that drops the reference would show it, both seeds fail the check of
the eights. With the model made to take the eight after the reference on its own, seed 3 fails its
record check on the matched conditions and seed 1 passes. The counts of unrecorded references are
bounded around the model's own choice, so a wrong default shows only where it leaves those bounds,
and the bounds are wide where many references are open (condition 7 raw 735 to 1,411 at seed 3).
Without the alternatives, and with the records still followed, both seeds fail their lost counts
(seed 3: record 90, 71 against 72).

The merge checker and the start checker (``sgt_merge_checker``, ``sgt_merge_start_checker``) take
the popped heads from one record per source (``sgt_merge_popped_record``), indexed by FIFO sequence
number, with 16 slots for the merge checker and 128 for the start checker. A run start empties the
record. The FIFO numbers its entries from 0 again after a run start, so an entry of the run that
ended is never the one just before a window entry, and an empty slot means that the oldest window
entry is the first of the run. Keeping the old entries would be wrong for a window that begins at
entry 0, because the slot before it can still hold an old entry with the same number. The record
asserts the numbering it relies on (``a_pop_in_sequence``): every popped head carries the next
sequence number, counted from 0 after reset and after each run start. With the count stepped one too
far on a double pop in a copy of the record, ``decision random`` fails this assertion. The fault was
not kept.

At the end of a test the start checker prints how many starts it checked and the largest lateness
outside stalls among them, with that start's reference time. This is a report only, and
``a_start_excess`` keeps its bound of 32 cycles. With the shared record and the report, every
decision, top and chain test of ``dv/tests.list`` was run at its listed seed. All passed except the
five known issues listed then (``top bursts``, ``bursts_equal``, ``bursts_accept_all`` at seeds 1 and
2 and ``bursts_accept_all_9600``). The run came before the bench followed the capture queue and the
pins and before the registered window cutoffs and boundary compares of the merge. The largest
lateness was 20 cycles in the decision tests (``hw_pending`` and ``random_all``), 17 in the top tests
and 12 in the chain tests. The other benches and the proofs do not use these checkers and were not
run for this change.

The top bench follows the emulator projection as a set of alternatives, one for each admission history
that the ports allow. An alternative holds F_proj and F_res of every emulator, the reservations still
pending and the last reserved slot. Each candidate is tried in every cycle of its range from the cycle
after the previous admission, with the specials and the drops of the alternative's own pending
reservations applied in cycle order, and the cycles that give the same outcome and state are kept as
one. An alternative is dropped when the candidate's own evidence disagrees with it:

- a strobe at the slot whose record carries the reference time rules out a death at admission,
- a reservation without a strobe needs a release check that can fail at S - 1, and the cause of that
  check in a record that may count the drop,
- a death at admission needs its cause in a record that may count a loss made in its admission
  cycles, within the 4 cycles either side of a record boundary that the loss checks allow,
- records within 4 cycles of the end of the run or after it are not used.

An alternative that allows the next admission from an earlier cycle and reaches the same state covers
the later one. A check is decided when every live alternative gives the same outcome. Otherwise it is
open, and it is resolved for the bookkeeping of losses by the candidate's own evidence as before.

A candidate admitted in the cycle of a drop is added after the correction and is not a later
reservation of that drop (interface, Emulator and Requests that meet). The alternatives still take
all three orders: the correction before the update without the candidate, and with it counted as
later either before or after its update, so the two orders the interface rules out only keep checks
open and never decide one. The two bounds of F_proj that the bench kept before are still
used where no alternative is followed, which is for a candidate that dies for a reason all alternatives
share (a full record buffer) and after the following has ended in a run. Their settled bound is not a
lower bound, because a drop takes the newest reservation as later even when that reservation may have
been admitted after the drop. The alternatives therefore decide wherever they are followed, and 16
checks of each ``reconcile_192`` run that the bounds alone would decide stay open. A candidate the bench
knows was never reserved (a special placed after its admission within SPACING of its slot) is judged by
the alternatives too, and fails the test when every alternative reserves it. We ran both tests with the
drop of an alternative taken as having no later reservation. Each failed at a strobe the changed model
did not expect (``reconcile_192`` seed 1 at cycle 1,442, ``reconcile_9600`` seed 2 at cycle 20,203), so
the decided checks can fail. More than 2,048 alternatives would end the following for the rest of the
run. No run came near, with at most 62 at L = 192 and 720 at L = 9,600.

Emulator checks left open by the reconciliation tests, with the earlier bounds and with the
alternatives:

==================  ====  ======  =====  ==================  ===========  ==========
Test                Seed  Before  After  Split by the cycle  Time before  Time after
==================  ====  ======  =====  ==================  ===========  ==========
``reconcile_192``   1     4,115   640    122                 40 s         41 s
``reconcile_192``   2     4,418   573    100                 38 s         38 s
``reconcile_9600``  1     3,480   117    82                  40 s         64 s
``reconcile_9600``  2     1,355   56     44                  42 s         43 s
==================  ====  ======  =====  ==================  ===========  ==========

No run leaves a full, spacing or late check open, and none ends without an alternative. The
reconciliation tests do not follow the upper bounds of the copies and pins, and seed 1 of both gave
the figures above again after the capture queue and the pins were added. Seed 2 was not run again.
A check split by the cycle changes outcome with the admission cycle inside one alternative,
because a drop or a special falls inside its range. The others differ between alternatives. These come from an earlier candidate
without a strobe that may have died at admission or been reserved and dropped at release, or from an
earlier admission that may have come before or after a drop. Cause emulator is given for a death and for
a drop alike, and a record counts deaths and drops together, so the records tell the two apart only when
the cause or the record that counts the loss differs. A record field that counted the deaths at
admission apart from the drops at release would tell the first kind apart, and the admission cycle of
each candidate at the ports would decide the second kind and those split by the cycle. Seed 1 of
``reconcile_9600`` holds up to 720 alternatives with about a hundred pending reservations each, which
makes it 1.6 times slower. The times were taken on a machine shared with other jobs. With the
alternatives, every top line of ``dv/tests.list`` as it stood then was run with its seed and arguments,
and all passed except ``bursts`` and ``bursts_equal``, which were known issues then. The
accept-all burst tests (``bursts_accept_all`` and ``bursts_accept_all_9600``) were added later and pass
with the capture queue and the pins. With the derived copy bound, every top line of ``dv/tests.list``
was run with its seed and arguments, and all passed except ``bursts`` and ``bursts_equal``, which were
known issues then. The loss counts of the
records are not used yet. They could rule out more alternatives, but a record's count also takes the
deaths of candidates admitted after the one being judged, so the judgement would have to wait for them.

A candidate that finds the record buffer full is judged by the two bounds. It dies with cause emulator
where both bounds fail it, because the emulator check comes before full in the outcome table. Where they
disagree, it dies with cause full when no record that may count the loss carries cause emulator, and
otherwise the counters and records accept either cause. ``emu_over_full`` fills the buffer with dropped
records behind a stalled stream and then raises the projection with a special, so that 300 candidates
at seed 1 fail the emulator with the buffer certainly full. It fails when none does, and it failed with
the earlier rule, which gave such a candidate cause full.

``calib_drop_spacing`` pins the cycle itself. Its SCALER trials measure the delay from window coverage
to admission, which the interface gives under Admission cycle, because a special placed in P - 1 is
seen by the admission of that cycle and an earlier reservation keeps it out of P. The delay is one value over all
trials (15 cycles). Its calibration trials then expect the candidate admitted in C - 1 (slot C + 15)
to die with cause spacing and the one admitted in C (slot C + 16) to strobe, and candidates before C
to die with cause spacing rather than be dropped under the lock. We ran the test against three changed
models, with the claim kept after the drop and with its end one cycle earlier or later, and each
failed. The trials drop the calibration under the lock, not with a choke input. A choke input also
raises choke on and off announcements, which the placement rules put in the first free slot after C,
where they would keep the candidates out themselves.

``calib_drop_choke``, ``calib_drop_error`` and ``calib_drop_emulator`` drop the claim at C with an
enabled choke input, an enabled error input and the exact state of emulator 0 at release. Each trial
has two candidates admitted before C and one admitted from C on, all inside the claim's spacing, and
the test replays the trial cycle by cycle with the model's timeline, emulator bank and special
arbiter. Every candidate's outcome is computed at both ends of its admission range, and the two must
agree. The choke and error trials place the input early, from C - 2, from C - 1 and from C, so that
the announcements that follow are placed at C + 1 or after the late candidate, and the last trial
lets the calibration pass. The emulator trials put the finish time 320, 300 and 301 cycles past C
(depth 2, readout 300), the last with a SCALER pending. The tests check the pre-pulses, the strobes
with their types, lane frames and first record beats, each candidate's outcome and slot, the special
counters of every type and every dead-cause counter. We ran them against seven changed models (the
claim kept after the drop, its end a cycle early or late, the check at C instead of C - 1, the drop
counted as a dead candidate, the claim guard one cycle short, the emulator compare made strict and
placement blind to pending reservations), and every change failed at least one of the three tests.
The interface counts a dropped calibration only in its special counter, with no cause, so the cause
of the drop is not seen at the ports.

``special_choke_same_cycle`` toggles choke input 0 (error input 0 with seed 2) every 3 to 22 cycles
with SPACING 6 and RANDOM_THRESHOLD 0xFFFFFFFE, so a random request is pending in nearly every cycle.
Seed 3 adds both periodic streams from a spill start, calibration ticks every 701 cycles and CALIBRATE
commands between them. The input is high across the run start, so no special is placed near it, and
at the end it stays high while the streams are switched off by a COMMIT with the run stopped, so the
counters are read after the last request. The same replay as in the calibration trials, with the
random generator, the periodic streams, the ticks and the spill inputs added, holds a pending
periodic, random or calibration request in every cycle whose release checks see the input and
suppresses a new one whose firing, tick or command falls in such a cycle. The test compares every
strobe with its type and cycle, the lane frames, the first record beats, the pre-pulses and the sent,
merged, suppressed and dropped counters of every type with the replay.

The links go on while the top bench reads the source counters, so each counter is judged at its own
read. The events of its link up to 16 cycles before the read must show in it, and an event within those
16 cycles or during the read fails the test as a stimulus without one expected value. When the expected
values of a source were taken before its eleven reads, a reference source script left on the old time
base across a run start, whose frames failed the range check every 20 cycles, read 159 range errors
against the bench's 158. The extra count was a frame sent during the reads.

The top bench compares the discard counter of every source (0x28 of its counters) for equality, live
and banked. The model lists the primitives of each late period that lie below the highest cutoff C of
the period. While a source other than the reference source is late, its cutoff takes its HALF_WIDTH in
force, and in the first two cycles of the period the larger of that and the one in the shadow set. The
lower bound of C takes the larger half-width up to the second cycle after the declaration, and the
upper bound the one in force from the declaration on. A change of either half-width within the period splits it, and each part
gives its cutoff at its last cycle. The rejoining commit is the one that meets the rejoin rule of the interface, and the bench
rejoins the model 9 or 10 cycles after its trailer, as the interface gives. The model declares a source
late by the committed watermark that counts in the cycle, which a frame moves 5 cycles after its
trailer. A frame still on its way at a declaration therefore counts after it, belongs to the new
period and can rejoin the source. A commit within 4 cycles of a declaration by an invalid watermark,
or a watermark whose age comes within 4 cycles of LATE_TIMEOUT, fails the test as a stimulus the model
cannot decide. C is known only between two bounds: the frontier floor at the
rejoining commit, and a ceiling given by the first committed reference that a source not late still
holds back 16 cycles after that commit (or, with none waiting, the smaller of the watermarks then).
While the reference source may be late, the ceiling is the upper bound of the frontier. A primitive is
counted when it lies below both bounds, and a primitive between them fails the test as a stimulus the
model cannot decide. A period that a disable or a run start ends takes its floor 64 cycles before that
end, and a primitive below the ceiling that it commits in those 64 cycles fails the test in the same
way. Each count carries the range of cycles in which it can be made. It starts at the commit, or at the
later cycle in which the upper frontier bound passes the primitive but no later than the rejoining
commit, and it ends 64 cycles after that commit or after the lower bound passes the primitive,
whichever is earlier (at the end of a period without a rejoin). The counts
of a source are then queued in period order, at three a cycle from the earliest of these cycles and at
one a cycle from the latest, because the interface gives no slowest pace for a catch-up. A period
declared before the queued counts of the earlier periods have ended waits behind them, and when it has
rejoined and the source is declared late again before that end, it counts nothing. When the declaration
after a rejoined period lies between the bounds of that end, with 4 cycles added on either side, the
test fails as a stimulus the model cannot decide. So does a fourth declaration within one catch-up,
which the interface leaves open. A count whose range holds a spill end may fall in either bank, and
only such counts widen the expected value. The reference source's counter equals its skipped
references.

Three tests compare the discard counts at a boundary without the model. In ``skip_count_spill_ends``
and ``skip_count_run_start`` the reference source is late and skips a backlog of old primitives in
bursts of 14, one burst per frame, while another source keeps the frontier near ``now``. Sixteen spill
ends 302 cycles apart fall at every even phase of the bursts, and eight run start pulses fall 8 to 22
cycles after a trailer of the reference source. Every bank must hold the same count at 0x1840 and at
0x28 of the reference source. ``late_discard_run_start_burst`` lets ten late-period primitives of
another source wait just above its cutoff, eight in its window and two at its FIFO heads, and then
moves the cutoff past all ten in one cycle. A run start pulse follows the reference frame that moves
it by 24 down to 4 cycles, one pulse per run, and the bank latched at each run start must hold 0 or 10.
All three pass. The burst test reads 10 with the pulse 10 to 24 cycles after the reference trailer
and 0 from 9 cycles down.

``late_discard_run_start_sweep`` holds ten primitives of a late source at one time above its cutoff
and ends the period by a run start pulse 0 to 20, 24, 32, 48, 64, 96, 160 and 200 cycles after the
reference frame that moves the cutoff past them, one run per delay. Sixteen cycles after each run
start it reads the discard counter in the bank and in the live set and compares both with the model.
The model counts each group of primitives of one time and one commit cycle whole or not at all where
it cannot place the discard cycle, so from 5 to 96 cycles it accepts 0 or 10, and the check cannot
tell a design that drops the counts in that range. On the present RTL the bank holds 0 up to 11
cycles and 10 from 12.

``link_down_error_boundary`` lets a disabled source fall silent after a good frame with LINK_TIMEOUT
300, so that its link-down falls due in cycle D, and sends a header with a foreign source ID on its
link in cycle D - 1, D or D + 1, one run each, with D + 1 as the spill-end cycle. A header in cycle D
moves the declaration to D + 1, so the bank must hold the declaration in the first and last runs and
the live set in the middle one, and the bank must hold the malformed header in the first two runs.

A late source is seen late by a reference only while its watermark has not passed T + hw, so a source
that sends a backlog can take part in references while it is still late. The decision model finds the
first commit of the late period whose watermark passes T + hw, and it takes the source as taking part
when that commit counts for the merge (5 cycles after its trailer), or the source rejoins, by the
earliest start of the reference. It takes the source as seen late when neither comes by the cycle after
the latest start. Between the two the late bit is left open, and the decision and chain benches fail
the reference as a stimulus the model cannot decide. The top bench does not use the open mark, and the
top tests that need it check it themselves.

``late_catch_up_shadow`` lets such a backlog catch up while the frontier runs behind ``now``. Sources 0
(the reference source), 1 and 2 send at 4, 5 and 4 % a cycle, 2, 4 and 600 cycles after their times with
watermarks as far behind, with HALF_WIDTH 100, LATE_TIMEOUT 4,096, 192 and 1,000, LINK_TIMEOUT 5,000,
L = 700 and one accept-all condition. HALF_WIDTH 768 of source 1 is written to the shadow set in cycle
2,000 of the run without a COMMIT. Source 1 falls silent from cycle 2,100 to 2,810 with its primitives
held back, among them 24 at one time t_b queued in cycle 2,600 and then one a cycle for 200 cycles, and
the reference source sends a reference at t_b + 384. Source 1 then sends its backlog at the link's rate,
and its watermark stays at the end of the backlog until its next primitive at coarse time 3,600. Its
watermark passes the window of the reference at t_b + 384 while it is still late, and its 24 entries at
t_b lie between the cutoff of HALF_WIDTH 768 and that window. The reference source sends no reference
where a start range could hold the first catch-up frame, the frontier passing the backlog's watermark
or the heartbeat after the hold, and the test fails when the model leaves a late bit open. The
reference must start within the bound, every strobe, record and counter must be as the model gives,
and the model must count the 24 entries at t_b below C. At seed 1 the reference started 9
cycles after its earliest start, 7 references took source 1 while it was late, and the discard counter
read 248 as the model. A merge that cuts the late source at the larger half-width keeps the 24 entries
in its window until the rejoin, so the reference starts 250 cycles after its earliest start and
``a_start_excess`` fires. With the checkers' stop left out, the bench then misses the strobe of a later
reference, whose record counts 18 candidates lost with causes late and spacing.

``late_discard_raise_while_late`` repeats ``late_discard_raise`` with HALF_WIDTH 768 written to the
shadow set at coarse time 2,000, while source 1 is late and about 1,100 cycles before its rejoin. C is
then that of HALF_WIDTH 512, the twelve primitives between H2 - 768 and R2 - 512 count, and the
counter must read 612. With the cutoff at the larger half-width, the counter reads 600.

``late_rejoin_wider_commit`` commits an entry after a rejoin below the period's cutoff C. Source 1 has
HALF_WIDTH 768 in its shadow set, written before its silence or while it is late, and sends a backlog of
500 to 650 primitives above the cutoff. The reference source then moves its watermark to H2 without a
reference, so C = H2 - 512 and the cutoff passes the backlog at once. About 94 cycles later source 1
rejoins with its watermark three cycles behind H2. Some 50 to 65 cycles after that, while the backlog is
still being counted, it sends t between H2 - 768 and C and one primitive above C. A COMMIT while stopped
then puts HALF_WIDTH 768 in force, and a reference T just above H2 follows, whose window holds both.
Since t was committed after the rejoin and lies above the cutoff of HALF_WIDTH 768, the record of T must
carry both primitives, and the counter must equal the backlog. At seeds 1 and 4 (the shadow write while
late and before the silence) the counter reads 628 and 631, as the model.

``late_rejoin_boundary`` reads the heartbeat watermark W of a source's last frame from its link, so
that its late condition first holds in the cycle in which ``now`` equals W plus LATE_TIMEOUT plus one
cycle, and takes the rejoin 9 cycles after the trailer of the first frame after the silence. Both
events take the cycle after their decision. In six runs the spill-end cycle is the decision cycle or
one or two cycles after it, and the bank must hold the event in the last case and the live set in the
first two.

Two tests build a first late period of 841 counts whose catch-up runs past a second rejoin.
``late_discard_waiting`` reads the counter 68 cycles after that rejoin, whose period has six counts of
its own, while the first count still runs. The read gave 473, inside the model's range of 110 to 759,
and the final count equals the model (847). ``late_discard_third_declaration`` declares the source late
a third time 88 cycles before the earliest end of that catch-up, and the counter equals the model (841,
the six of the second period dropped). With the drop left out of the model the test expects 847 and
fails, and with the old count ranges the waiting test expects 847 at the read and fails. The 473 counts
in the 252 cycles from the earliest possible first count show a catch-up pace below two a cycle in the
design.

``late_random_silences`` enables four to eight sources at random indices, one of them the reference
source, each with its own arrival lag, OFFSET, HALF_WIDTH and LATE_TIMEOUT. The reference source arrives
2 cycles after its times and the others 10 to 309 cycles after theirs, and every timeout is at least the
source's lag plus 250 cycles (for the reference source, the largest lag plus 300). Four conditions
require or veto the presence and THRESHOLD0 flags of the other sources, one of them prescaled by 2, and a
fifth, prescaled by 3, vetoes the THRESHOLD1 flag of the reference source. Over 100,000 cycles, groups of
one to three other sources fall silent with overlapping silences, some shorter than the timeout less the
lag and 200 cycles and some longer than the timeout by 200 cycles or more. In one of the second to fourth
groups, and in about one of eight later ones, the reference source falls silent alone for longer than its
own timeout. A silence either loses its primitives or sends them when it ends. A late backlog is sent in
full frames whose watermarks lie more than the timeout plus 150 cycles behind (and at least the largest
lag plus 350), up to the frame that rejoins the source, and the rest of the backlog follows the rejoin
below the cutoff. The primitives between the two parts are lost, and so is a backlog too short to fill
one frame before the rejoin. The test reads SOURCE_STATUS 16 cycles after every declaration and 2 cycles
after every rejoin of the model, and compares every record, strobe, outcome, condition and source counter
with the model, the discard counter of every source included.

The bench bounds C by the frontier floor and ceiling at the rejoining commit, as above. For the first
reference that sees a rejoined source it takes one value, the reference source's watermark in the rejoin
cycle (the upper frontier bound while the reference source is late, and its own watermark for the
reference source). A reference between the frontier and that value is not failed as undecided, so the
stimulus keeps clear of both. The reference source sends nothing from the largest lag plus 400 cycles
before a return to 300 cycles after the rejoin. No rejoin comes while another source of its group is
silent and not yet surely late, or from 550 cycles before to 600 cycles after the return of another long
silence, because the frontier floor then takes that source's old watermark. No primitive is due in the 40
cycles before a silence, so that a frame still on the link when the silence starts holds back nothing of
it.

``late_lag_mix`` mixes late periods with a lagging frontier and full windows. It enables five to seven
sources. The reference source arrives 2 cycles after its times, one source 600 to 1,399 cycles after its
own, within a LATE_TIMEOUT 200 to 399 cycles larger, and the others 10 to 209 cycles after theirs. The
lagging source never falls silent, so the frontier trails ``now`` by its lag. About half of the other
timeouts, and always that of the first silent source, lie at least 100 cycles below that lag, so such a
source is declared late while its watermark is still ahead of the frontier. Silences come in groups as in
``late_random_silences`` over 60,000 cycles. A long silence lasts at least the largest lag plus 600
cycles, its old frames lie at least the largest lag plus 350 cycles behind, and a held-back one carries a
burst of 6 to 40 primitives at one time stamp among them. The frame that rejoins the source starts at
least 150 cycles above the cutoff of the rejoin, so every primitive of a period lies clear of it. In four
of five late periods of the sources other than the reference source, the HALF_WIDTH of the late source is
written wider or narrower: to the shadow set alone, by a COMMIT while stopped, or to the shadow set first
and committed later in the same period. The reference source sends nothing from the largest lag plus 300
cycles before such a COMMIT to 300 cycles after it. Every 300 to 599 cycles, away from these spans and
from the silences of its source, a reference gets seven, eight or nine primitives of one source in its
window (eight in three of four), at least three in four of them on the lagging source, whose frame is the
last that the reference waits for. Primitives just beyond the upper edge, and in half of the cases one
just below the lower edge, go in the same frame, which covers the window. In one of four the primitives
beyond follow 40 to 69 cycles later instead, so that the eight can decide the source. The run is checked
against the model as in ``late_random_silences``. It fails when no declaration lies ahead of the
frontier, when no reference has exactly eight in a covering frame with the truncated bit decided clear,
or when a HALF_WIDTH write falls outside a late period.

The random stimulus cannot place a primitive of a late period within a few fine steps of its cutoff with
the model certain of the side, because the frontier bounds are 64 cycles wide, so this test does not tell
the HALF_WIDTH in force from the larger of the two sets in the count of 0x28. It does check the start
checker's bound, which a late source that held the starts would break, and the records and counters under
writes of both kinds. Seeds 1 to 8 pass in 42 to 51 s each with three runs at once. Each seed has 8 to 20
declarations ahead of the frontier, 24 to 33 references with an eight in the covering frame and the
truncated bit clear, and 1 to 12 with the bit set by an eight that came first. On the RTL from before a
full window waited for the entry after it, seeds 1, 2, 4 and 6 fail at a record that sets the truncated
bit of a source with exactly eight in its covering frame, where the model expects it clear.

``run_start_open`` checks the flush counts. It starts four new runs in traffic at L of 2,400 to 4,000,
while the slots of the old run are still pending, and raises the reference source to 0.3 primitives a
cycle for the 300 cycles before each run start, so that candidates are in the decision path when it
comes. The bank of each ended run is read right after its run start, before the next one latches it
again. The model bounds the total flush count and that of each condition from below by the candidates
certainly admitted with their slot after the run start, and from above by every candidate covered before
it. A flushed candidate counts under each condition that matched and passed its prescaler. The flush
count plus the admission deaths beyond the judged ones must also lie between the candidates whose latest
admission came before the run start and the same upper bound. At seeds 1 and 2 the eight totals (160 to
178) lie 1 to 5 above their lower bounds, and the sums with the admission deaths fall inside ranges 9 to
24 wide. A total one too high or too low stays inside these bounds. We ran seed 1 with two errors put in
for the run and taken out again, and it failed with each: with the lower bound of each condition raised by
one in the model (condition 1 at the first run start, 19 against 20 to 40), and with the total of the
previous run start added to the bank's total, as a count that does not restart would give (335 against at
most 328 at the second run start).

``run_start_range`` starts three new runs by the RUN_START command while every link goes on sending. At
each run start the sources take clocks at their own distance from the new ``now``: in step, ahead by 1 to
48 cycles, behind by 100 to 1,500, beyond the lower range limit by 8 to 200, inside it by 200 to 600, and
beyond the upper limit by 196 to 1,936. The frames still in flight carry the old time base, which lies
beyond the upper limit, beyond the lower limit or between it and the preset. The sources out of range or
inside the lower limit return to the run's time base 200 to 1,500 cycles after the run start, and the
reference source is quiet from 600 cycles before the preset write until 300 cycles after the last of them
has returned. As with ``run_start_i``, the bench holds the link words idle from the cycle in which the
command is in force (the cycle before PREADY) until ``now`` equals the preset. Every source counter of
each ended run is read from the bank right after its run start and compared with the model's events
before the first cycle of the next run, and those of the last run are read from the live set. The
records, strobes, outcome counters and flush banks are checked as in ``run_start_open``. The receiver
models drop a frame whose trailer is on the link in the run-start cycle or the three cycles before it, as
the interface states, and at seeds 1 to 3 such frames come at 3 to 5 cycles before the first cycle of the
new run. The models drop only the commit of such a frame, so an error that its trailer decides (CRC,
malformed trailer or sequence) is still expected in the counters, and ``run_start_range`` sends none.
With the drop starting one cycle later, seeds 1 to 3 fail (seed 1: 752 in the bank of source 8 against
754), and with it starting one cycle earlier, seeds 1 and 3 fail (seed 1: 514 against 513 in a later bank
of source 8). The frontend bench does not check this rule. At a run start or reset it drops the model's
events that the design has not yet shown, up to its output latency of 16 cycles, and fails only on a
design event that has no model event.

A candidate that the model leaves open at admission may hold its slot, so it raises the upper emulator
projection, takes its record space and keeps the slots less than SPACING after it open, as a judged one
does. A later candidate counts as certainly flushed only when it is admitted under these bounds as well.
Without this, ``reconcile_9600`` seed 1 failed at the first run start with a flush count of 5 for condition
0 against a lower bound of 7. An open candidate 24 cycles ahead of a candidate counted as certain, if
admitted, leaves emulator 1 (depth 1, readout 25) refusing the later slot, and the bank shows that every
one of the 34 candidates of condition 0 was flushed or died at admission. Because emulator 0 (depth 4,
readout 90) keeps such an open candidate in reach of the next ones, the lower bounds of that run start
are now 0, and the upper bound of 688 and the sum with the admission deaths (684 to 688) still apply. The
bounds of ``run_start_open``, which has no emulator, stay as given above.

The top bench gives a reference, with all its outcomes, the epoch of its time T, or the epoch that an
earlier spill end ends when its condition-stage outcome comes in or before that spill-end cycle. The
model takes the condition-stage outcome one cycle before the admission, so its cycle lies between the
earliest admission less one and the latest start plus 3. The latest start here counts every pin stall
besides the 32 cycles and the stalls of the start rule. When that range holds a spill end that comes
before T, the model leaves the reference's epoch open. Each count of such a reference then raises only
the upper bound of every set it may belong to, a death under each cause it may have. A reference whose
epoch and match are both open fails the test as a stimulus the model cannot decide. While the links are
in step with ``now``, the range of a reference at or after a spill end starts after the spill-end cycle,
so only references that lead ``now`` can belong to an earlier epoch than that of T.

Two tests check the statistics epochs at long L, with source 0 as reference and source 1 both at 5 %
primitives a cycle, SPACING 6 and an accept-all condition. In ``flush_bank_epoch`` (L = 9,600) the spill
ends while its reservations are pending, traffic goes on for 500 cycles, and the run start comes after
300 quiet cycles. The run start replaces the bank of the spill before it is ready, so the flushes of the
spill's candidates are lost. The bank it latches must hold the references after the spill end with their
outcomes and flushes, and every counter of it and of the live set of the new run must equal the model.
Two seeds in three draw the lengths and add a second accept-all condition with PRESCALE 2 or 3, seed 2
among them. ``bank_replaced_spills`` draws L from 3,000 to 9,600 and runs six spills of 500 to 1,500
cycles with gaps of 100 to 500, so that every spill end replaces a bank that is not ready. After L + 500
quiet cycles the bank of the last spill must hold every outcome of its references and none of the
earlier spills', and the live set those after its end. STATUS[3] and STATUS[4] are read at every spill
end and after the wait. In every counter set they read, both tests also check that the references
equal no match plus prescaled plus accepted plus dead, and the raw count of each condition its
prescaled, accepted and dead counts together.

``flush_bank_ahead`` runs the links of ``flush_bank_epoch`` 52 cycles ahead of ``now`` at 20 % primitives a
cycle each, so that references at or after the spill end can reach the condition stage before it. The
run start again replaces the bank of the spill before it is ready, and the bank it latches must equal the
model, widened by the references whose epoch is open, and keep the identity. The test fails when no
reference at or after the spill end may reach the condition stage before its cycle. At seed 1 five
references may, and the model leaves all five open, because the 32 cycles of the start rule put the
spill end inside each of their ranges. The bank reads 125 references, 67 spacing deaths and 58 flushes.
We ran the model with the epoch of T alone, and it expected 130, 71 and 59. With the five taken in the
spill's epoch, as a start at most 6 cycles after the earliest (the largest lateness the start checker
reports in the run) would place them, the model equalled the bank in every counter.

``stats_random`` draws L from 192 to 9,600, SPACING from 6 to 255 (log-uniform), three to five sources
and three to six conditions with PRESCALE 1 to 4, and it toggles choke and error inputs 0 to 3, each
high for 300 to 1,800 cycles and low for 1,500 to 7,500. The reference rate is 0.3 / SPACING a cycle
(0.003 to 0.05), so that specials find free slots. Spills of L / 8 to about 2 L, bursts of two to four
spills shorter than L / 2, quiet gaps and up to three run starts (two in three by the RUN_START command,
each after at least 600 quiet cycles) come in random order over 160,000 cycles. Every counter of the live
set or the bank is read at random times, including while the bank is not ready, right before and after
a run start, and with the spill stop placed inside the reads. Each read is checked against the set it
saw in its cycle (both sets when it lies within 2 cycles of a latch). The model counts an event of a
port cycle in a read whose PREADY comes more than 8 cycles later and allows it from 4 cycles before, and
a condition-stage count anywhere between the reference's coverage and its latest admission. These windows
are wider than the read cycles the interface gives, which ``counter_latency`` checks. Merged choke and
error announcements come from the inputs and the placements seen, and a merge within 3 cycles of a
placement of its type is left open. STATUS[3] is checked where the model decides it
(clear while an outcome of the bank's epoch is still to come, set 256 cycles after the last one), and
STATUS[4] follows every possible read state of the bank. The identity is checked in every bank read with
STATUS[3] set before and after it and in every live read with no outcome of its epoch in flight. At seeds 1
to 4 we check 19,280 to 28,438 counter reads, of which all but 45 to 125 have one exact value, the identity
in 9 to 25 images and STATUS[3] in 138 to 235 reads. Between 3 and 16 banks are replaced before they are
ready, and 21 to 1,924 candidates die of choke or error. We ran seeds 1 and 2 with the model's bank of a
spill end taking no outcome after its latch, and both failed at the first bank read while it was not ready
(seed 1 with an accepted and two choke deaths counted after the spill end).

``counter_latency`` checks the read cycles of the interface at both edges, with one read placed where the
event must show (a = e + k) and one a cycle earlier (a = e + k - 1), each from its own event. Source 0 is
the reference source with an accept-all condition, and sources 1 and 2 send heartbeats 40 cycles ahead,
so that a reference waits for nothing else and its condition-stage outcome comes 14 cycles after the
trailer of its frame. The test finds the frames on the link pins and the strobes and records at the
outputs. It places the reads from the first primitive word of a frame, from the slot of the reference,
from the end of a first record after its strobe and from the special of a first spill start after its
edge. Six single references are read at the primitives of source 0 (k 4), REFERENCES and the raw count
of condition 0 (k 0), STROBES (k 0), ACCEPTED and the accepted count of condition 0 (k -1) and RECORDS
(k 1). Two more, whose releases see choke 0, are read at the choke deaths (k -1), and two pairs of
references 3 cycles apart, each reference in its own frame, at the spacing death of the second, from its
report in the cycle after its admission (k 0). Spill pulses follow, with the bank of STROBES read at three spill ends from the stop edge (k 3) and
the spill start specials sent read from their strobes (k 0). At the end sources 1 and 2 fall silent with
LATE_TIMEOUT 192 and 197 and resume, and their late declaration and rejoin counters are read from the
cycles the interface gives for them (k 1). Each read must equal the events of its set up to cycle a - k,
and each must find its event in the cycle it was placed at. We ran the test with each k moved by one in
either direction, and every one of the 16 runs failed at a read of its family. The discard, skip, merge
and suppression counters, the link errors and link-down declarations, the specials dropped and the bank
of a run start are not read by the test.

A trigger released in the run start pulse cycle or earlier goes out with its strobe, and those released
after the pulse cycle are flushed. The pulse is the cycle in which ``run_start_i`` is high, or for the
command the cycle in which its write takes effect, the cycle before PREADY.

The model leaves an outcome out of its epoch's bank when it comes after the latch that replaced the bank.
A test fails as a stimulus the model cannot decide when an outcome of a bank it reads has a cycle range
within 4 cycles of that latch, or when the bank latched at a run start has a candidate that the model
cannot place as admitted, dead at admission or cut by the run start.

A line may end with plusargs for the test. ``+shard=K/N`` runs part K of a sweep cut into N parts of
nearly equal size, and the efficiency sweep runs as six such lines. Each part measures the step before
its own range as well, judges the plateau and the outside of the window on its own steps and counts the
window edges that end on one of its steps, so the six parts together make the checks of the whole sweep.
The reference times of the efficiency sweeps take every fine phase and, through an odd gap between
pairs, every cycle of a compare block of 2,048 fine steps. Each sweep checks from its stimulus that
every step has pairs that reach a neighbouring block, and that the block holds primitives inside the
window and past its edge.
The runner starts the tests longest first by the times of the last run in ``build/test_times.tsv``.
Lines without a time start first, in list order, so the list starts with the longest tests.

Formal proofs
-------------

``make formal`` runs SymbiYosys on the tasks of ``dv/formal/*.sby`` and prints ``PASS formal
<file>_<task>`` or ``FAIL formal <file>_<task>`` for each, then ``formal: N passed, N failed``. A
failed, undecided or timed-out proof (240 s each) or a missing tool is a failure. Proofs start
longest first by the times of the last run (``build/formal_times.tsv``), and in list order where no
time is known. ``dv/formal/run_formal.sh`` with arguments runs only the proofs whose names equal an
argument or start with it and an underscore (``merge_order``, ``merge_order_fate``). A proof named in
``dv/formal/known_issues.list`` prints ``KNOWN`` and does not fail the run. The check that every
invariant group is asserted in some task, described below, adds its own lines to the summary. Each
unit has a proof wrapper (``dv/formal/<unit>_props.sv``) that instantiates it, drives its inputs
under the stated assumptions and keeps the past values the one-expression assertions need. The same
properties are written as concurrent assertions in the unit's bound checker and run in every
Verilator test.

We prove at the unit's real widths. The horizon runs with two sources, which still fills one
four-leaf group of its tree. The equivalence of the horizon against its full-width reference runs
with eight sources, two full groups, because sixteen take 147 s of CPU time, too close to the limit
on a loaded machine (the reason eight carry to sixteen is in the horizon's design note). The source
FIFO and the outbound link have no size parameter, so they run at full size (1,024 entries, 64 queue
entries). The statistics counter
runs at its 32 bits with the 13-bit step of ``sgt_stats``, so the proof covers saturation, which no
test reaches.
The scheduler and its pending queue run with eight pending entries (the ``QUEUE_DEPTH`` parameter of
``sgt_sched``, 2,048 in the product), the smallest depth that sends entries through both SRAM banks
behind the four-entry prefetch. The buffer emulator runs at its real widths with the settings held
small: D and R from 1 to 8 for the exact state, and D and R from 1 to 4 with up to three pending
reservations and leads up to 64 cycles for the projection.

The record builder is proved block by block. The capture queue (8 entries, 8,192 beats of space),
the record buffer (eight 1024x64 macros in the behavioural model) and the output stage (3-cycle read
pipeline, 8-beat FIFO) run at full size. The release log runs at
8 entries with the shipped margin of 4, through the ``DEPTH`` parameter of ``sgt_record_log``
(32 in the design). The pin queue of the merge runs at its 32 slots with one source, since more
sources only widen the stored ranges. One merge window runs at its 8 entries with times below 2^16 fine steps,
so its time compares stay within the plain order of time and the proof finishes in time. The
window proof reads these internal registers of ``sgt_merge_window`` in its auxiliary invariants:
``count_q`` and ``next_seq_q``, the late-period cutoffs ``highest_q`` and ``catch_cutoff_q``, and the
cutoff copy ``cutoff_q`` and entry cutoff ``window_cutoff_q`` with the catch-up flag ``catch_q`` and the
wait flag ``wait_q``.
Everything else goes through the ports.

The whole merge runs with two sources (the ``NUM_SOURCES`` parameter, 16 in the design), with the
reference on source 0, its eight-entry windows and its 32 pin slots, which have no size parameter,
and with times below 2^16 fine steps as in the window proof. Two internal nets of ``sgt_merge`` are
cut into free inputs, the pin room and the window readiness. Both only hold a start back, so the cut
allows every behaviour of the design and more, and it takes the pin queue and the readiness logic
out of the solver. The reference on source 1 is not run. The record assembler runs with two sources
and its eight ring slots.

These proofs are inductive with k = 1: each wrapper keeps a reference model of the unit's contents
(the held tags, the log entries, the expected beats) and asserts, with immediate assertions, that
the unit's registers match the model. Induction then closes in one step.

The whole merge and the assembler need many auxiliary invariants, and one induction query with all of
them did not finish in 20 minutes for the merge (bitwuzla and yices) and took 7 minutes to return each
counterexample for the assembler (yices). Their wrappers therefore sort the invariants into numbered
groups with the ``INVARIANT`` macro of ``dv/formal/invariant.svh``, and each task asserts the groups
of its ``PROVE_GROUPS`` list at k = 1. An invariant of a listed group is asserted, and every other one
is assumed to have held in the cycle before, through a register that copies it. A task so shows that
its groups hold after reset and in every cycle that follows a cycle in which all groups held. As every
group is asserted in some task, all of them hold in every reachable cycle. A group without a task
would be assumed and never proved, so the task lists of ``merge.sby``, ``record_assembler.sby`` and
``sched.sby`` name every group of their wrapper exactly once. A task that defines ``PROVE_ALONE``
asserts its groups and assumes no other group. The queue bound of the merge (group 6) also assumes
groups 5 and 8 in its own cycle, so it is never listed with them, and elaboration stops with an error
if it is.

Before its summary, ``run_formal.sh`` checks that every group is asserted somewhere. For each
wrapper that uses the macro and has a task in the run, it reads the group numbers of the
``INVARIANT`` lines (a number written as base + genvar takes the range of its generate loop) and
the ``PROVE_GROUPS`` lists of the prove tasks of the wrapper's ``.sby`` file. A prove task without a
list asserts every group. Cover tasks are left out, because a cover run checks its assertions only
up to its depth. The check reads the files only and takes about a second. It prints one line per
wrapper and counts it in the summary:

- ``PASS formal groups <wrapper>`` when every group is asserted in some prove task.
- ``FAIL formal groups <wrapper>: group N is asserted in no task of <file>`` for each group left out.
  A group listed in a task but not used by the wrapper, a group number that the check cannot read
  and a file without a prove task fail in the same way.

We took group 15 out of ``sched.sby``, group 9 out of ``merge.sby`` and group 97 out of
``record_assembler.sby`` in a copy of the files and ran ``sched_queue``, ``merge_order_fate`` and
``record_assembler_order_state`` there. The three proofs passed, the check named the three groups,
and the run ended with ``formal: 3 passed, 3 failed``.

Groups share a task where one query is no slower than the separate ones. Before the groups were
joined, a merge task spent about 7 s in Yosys before the solver started (4 to 5 s to read and
elaborate with slang, 2 s in ``prep``, under 1 s to write the SMT-LIB model), and the base case took
about 1 s beside the induction. These 7 s were a quarter of the 1,429 s that the 53 single-group
tasks took on two cores (load average 5 to 7). The queue order of one slot against the others
(groups 100 to 107), the reference entry and window room groups (7 and 8) and group 27 take 43 to
88 s each and stay alone. Four slots of ``g_after_ref`` in one task took 49 s for slots 0 to 3 but
135 s for slots 4 to 7, against 89 s apart, four slots of ``g_before_loaded`` took 49 s against 52 s
apart, and four ring slots of the assembler took 67 s against 60 s apart, so these groups go in
pairs. The assembler spends only 2 to 3 s per task in Yosys, so its pairs save little.

The two horizon proofs close in one or two steps in the same way. Their auxiliary invariants are
asserted, so they are proved together with the properties, and no assumption was added:

- ``horizon_never_ahead`` ties each tree stage to the wrapper's history with immediate assertions. A
  member leaf holds the watermark of its source from one cycle before, with the age against that
  cycle's coarse time as its key (sign bit inverted). A source covered at the group or output stage
  was valid, its stamp one or two cycles old is no older than the stage's winner and no newer than
  the watermark that followed, and every stamp involved lies within the watermark age bounds,
  moved by one cycle per stage. The winner at each stage is the stamp of a source that was
  eligible when it entered the tree. A run start empties every stage, and a source that is settling
  to rejoin meets the rejoin rule. The two properties are also asserted as immediate assertions,
  so that the clocked ones follow from the state one cycle before. The proof runs at depth 1.
- ``horizon_equiv_sources8`` asserts that both trees hold the same stamps and members at every
  stage, that a member's key is the reference's age with the sign bit inverted and that the age lies
  within the watermark bounds, that the narrow limit is the low part of the full limit and lies
  less than 2^24 cycles behind the next coarse time, and that the late, cover and settle registers
  are equal. Its auxiliary invariants are clocked assertions, which check the cycle before, so it
  runs at depth 2.

The scheduler timeline is proved in sixteen tasks of ``dv/formal/sched.sby`` (``sched_timeline_*``),
with auxiliary invariants of the same kind in ``dv/formal/sched_props.sv``. The wrapper computes each
group as one signal (``<name>_ok``) and declares it with the ``INVARIANT`` macro under the number in
the table below. Each of the three properties is a group of its own. A timeline task asserts one group
and assumes every other group as it held one cycle before, as in the merge. The queue counts and
locations and the release and overflow properties (groups 4 and 5) are asserted in ``sched_queue`` at
k = 2, which defines ``PROVE_ALONE`` and so assumes nothing, and are assumed one cycle late in the
timeline tasks. Every timeline task is a one-step induction with bitwuzla, with the SRAM models mapped
to registers (``memory_map``), which took the row order from over 200 s to 70 s on its own. One task
asserting every group did not finish in 240 s with yices, bitwuzla, boolector or ``abc pdr``. The
first induction counterexample of that task was a real fault, a calibration that passed its release
checks did not become the last slot, and the RTL now makes a fired calibration the last slot.

The groups were first switched by defines of their own in the wrapper, with the same assertions and
the same registers for the assumptions. Moving them to the macro left every task's assertions and
assumptions as they were. On two cores beside other jobs (load average about 10), the 19 scheduler
and pending queue tasks took 256 s in all before the move and 232 s after it, and four timeline
tasks run side by side in both forms differed by at most 6 s.

Invariant groups of the scheduler wrapper:

=====  ============  ===========================
Group  Name          Task
=====  ============  ===========================
1      ``spacing``   ``sched_timeline_spacing``
2      ``order``     ``sched_timeline_order``
3      ``release``   ``sched_timeline_release``
4      ``queue``     ``sched_queue``
5      ``view``      ``sched_queue``
6      ``lead``      ``sched_timeline_lead``
7      ``track``     ``sched_timeline_track``
8      ``prefetch``  ``sched_timeline_prefetch``
9      ``reads``     ``sched_timeline_reads``
10     ``rows``      ``sched_timeline_rows``
11     ``chain``     ``sched_timeline_chain``
12     ``first``     ``sched_timeline_first``
13     ``push``      ``sched_timeline_push``
14     ``tail``      ``sched_timeline_tail``
15     ``gap``       ``sched_timeline_gap``
16     ``calib``     ``sched_timeline_calib``
17     ``apart``     ``sched_timeline_apart``
18     ``stored``    ``sched_timeline_stored``
=====  ============  ===========================

The pending queue bound has a wrapper of its own, ``dv/formal/sched_bound_props.sv``, bound into the
scheduler wrapper, with two groups asserted together in ``sched_bound_timeline``: the leads of the
admission stage and the last admitted slot at the reduced limits (101, ``bound_lead``), and the rank
of every held entry with the count bound and the full flag (102, ``bound_rank``). An entry with n
entries behind it lies at least n x SPACING_MIN before the last admitted slot. The rank is kept per
entry because a release leaves every remaining rank as it was, while a span from the head to the tail
would have to add up the whole queue at each release. The task assumes the 18 groups above one cycle
before, so it rests on the tasks of ``sched.sby`` as they rest on each other. Its limits only narrow
their environment, so their proofs hold under it.

Besides the lead bounds of the admission stage and the last slot, the order, lead and position of
every held entry by location (prefetch entry, read stage, SRAM row, push register) and the tie of
the last slot to the queue tail, we assert:

- The near-special flag of the admission stage is the lead of its slot compared with SPACING.
  Without it the induction places a special in the admission cycle less than SPACING before the
  admitted slot.
- A gap of the run below 255 equals the gap across run starts. Otherwise a calibration fires on a
  gap of the run that no strobe produced.
- While that gap is open, the last slot is valid, not aged out, and at or after the last strobe of
  the run (now + 1 minus the gap). Admission spaces a reservation from the last slot only, so this
  carries the spacing to an empty queue.
- The queue head lies at least SPACING after the last strobe of the run, which gives the spacing
  of a physics strobe from the state before it.
- The calibration floor ``early_q`` is now + CALIB_OFFSET + 8. A claimed calibration slot lies 1 to
  2^17 cycles ahead, its due flag is set exactly in the cycle before the slot, and it lies at least
  SPACING after the last strobe of the run.
- Every held entry lies at or before the last admitted slot, less than 2^14 cycles before it.
- The calibration keeps SPACING to the held reservations in two parts. At the claim the wrapper
  copies the last admitted slot of that cycle and counts the reservations then held, one fewer at
  each release. These lie at or before the copy, less than 2^14 cycles before it, and the copy lies
  SPACING to 2^17 cycles before the calibration slot. Each reservation behind them keeps SPACING
  to the calibration slot by the admission's own near test. With every reservation compared with
  the calibration slot directly, the claim step had to add up the whole queue and did not finish
  in 150 s.

Two held entries are compared by the difference of their own slots on the low 24 bits, not by
their leads on now, so the comparison does not change while now counts on, and the lead bounds
keep the difference from wrapping. With the leads compared, the row chain and the order of the
first row took 94 s and 131 s, against 20 s and 22 s now.

Each invariant of this list is also a concurrent assertion of ``sgt_sched_checker``, on its own
ghost gaps, reservation ring and calibration copy, with ``early_q`` reached through the bind (the
due flag through its existing calibration release checks). The tail bound and the calibration
copy and count are checked on the ring and on the checker's own copy and count. The ones that
involve SPACING wait until the setting has been stable, as its spacing checks do. With the tail
bound and the calibration copy added, they were run in ten top tests at seed 1 (``latency_192``,
``calib_spacing``, ``calib_race``, ``calib_limits``, ``special_each``, ``special_reserved_gap``,
``specials_load_192``, ``specials_load_9600``, ``run_start`` and ``latency_change``), which pass.
The rest of the test list was not run with them.

The assumptions are those of the interface:

- The coarse counter counts every cycle and loads the preset at a run start.
- Horizon: a valid watermark never moves back and its age lies within the bounds that the FIFO proof
  shows, at most 2 x (2^24 - 1) + 64 cycles old and 128 cycles ahead. The horizon's saturated ages
  are exact only inside a range that holds these bounds. LATE_TIMEOUT is held.
- FIFO: the receiver ends a frame with one commit or abort, writes below full, and at a commit every
  time of the frame lies between ``now`` - ARRIVAL_WINDOW - 64 cycles and ``now`` + 128 cycles and
  at or above the valid committed watermark. The merge pops valid heads only and its hold follows the
  read pointer.
- Outbound link: candidates come in time order within a run and never below the decision bound (the
  frontier, or the oldest reference in flight when older), which moves only forward once the frontier
  is loaded. Every time lies within 2^46 fine steps of the preset.
- Pin queue: the merge allocates only below 32 held tags. Each started reference is resolved
  exactly once, on one of the three ports, naming a held tag, within RESOLVE_LIMIT cycles of its
  start (40 in the proof, so the queue can fill). Resolves in the cycle after a run start may name
  tags of the previous run.
- Pin queue at any latency (``merge_pins_tags_any_latency``): the same without the resolve limit, so
  a held tag may stay unresolved for any time.
- Whole merge: each FIFO shows its oldest unpopped entries as a prefix, numbered in pop order from
  0 at run start, in time order, with times below 2^16 fine steps. The reference source is a fixed
  setting, and the first cycle after reset is a run start, because the setting changes only while
  the run is stopped and the next run start clears the merge. The other settings, the horizon, the
  watermarks, the resolves and the spill boundary are free.
- Assembler: taken capture entries carry consecutive record numbers from the restart number, as
  ``sgt_record_capture`` numbers them, and at most eight primitives per source. FIFO grants answer
  requests. The FIFO returns and their data, the buffer grant and the restart number are free.
- Merge window: the FIFO shows its oldest unpopped entries as a prefix, numbered in pop order from
  0 at run start, in time order. The reference select is held during a run, and a window other
  than the reference source's gets one cutoff for its heads and its entries, as ``sgt_merge``
  drives it. The head cutoff equals a register of the wrapper loaded through ``cutoff_load_i`` and
  ``cutoff_next_i``, as the merge's own cutoff register is.
- Release log: while ``record_sched_log_full_o`` is high the scheduler releases only dropped
  physics triggers, as ``sgt_sched`` does (the calibration and placed specials wait for log space).
- Capture: the scheduler captures only while ready, never at run start, at the allocation address
  and within the free beats. The release pointer lies between the free and allocation pointers and
  never moves back, and the output stage gives back only released space.
- Output stage and record buffer: none. The log entries, the copy-done number, the buffer grant
  and data, TREADY and the buffer requests, rows and data are free.
- Scheduler: SPACING (at least 6) and CALIB_OFFSET are held, and a candidate's slot lies less than
  2^14 cycles from ``now``. The range counts are zero, which loses nothing because the record space
  input is free. The pending queue alone is admitted only below full and popped only with a visible
  head, as the scheduler does.
- Emulator: D and R are held from reset and nothing happens in the two cycles before they apply. A
  special comes with its strobe and never with a drop, a release strobes or drops, an admission
  follows the projection, and run start empties the derandomizer as it empties the emulator. For the
  exact state every strobe has the exact state passing it. For the projection every reservation is
  released at its slot in admission order, nothing is dropped, and a special is placed only with no
  reservation pending.

The tracked-entry proofs use a token: any value, fixed from the initial state, that one write (one
accepted candidate) of the run carries and no other does. The token must leave once, from its own
place and with its data, and never after its frame was rolled back. Cover tasks show that each
tracked case is reached within the bound.

.. list-table::
   :header-rows: 1
   :widths: 34 12 18 14 10 12

   * - Property
     - Unit
     - Kind
     - Engine
     - Result
     - Proof
   * - The horizon is never above a valid watermark of an enabled, non-late source. It is the
       watermark of a source that was enabled, valid and not late (or met the rejoin rule) three
       cycles before.
     - ``sgt_horizon``
     - unbounded, k-induction (k = 1)
     - smtbmc bitwuzla
     - pass, 67 s CPU
     - ``horizon_never_ahead``
   * - Late stays set until a rejoin, disable or run start. A rejoin follows a commit since the
       declaration with the watermark valid and its age within LATE_TIMEOUT, and it comes once that
       rule has held for four cycles. A declaration needs an invalid watermark or an age above
       LATE_TIMEOUT.
     - ``sgt_horizon``
     - unbounded, k-induction (k = 8)
     - smtbmc yices
     - pass, 7 s CPU
     - ``horizon_late_state``
   * - Every output of the horizon equals that of the full-width age tree it replaced, in every
       cycle, with eight sources.
     - ``sgt_horizon``
     - unbounded, k-induction (k = 2)
     - smtbmc bitwuzla
     - pass, 33 s CPU
     - ``horizon_equiv_sources8``
   * - A watermark is valid exactly until ARRIVAL_WINDOW cycles (at least one) after the last commit
       or run start. A valid watermark is at most 2 x (2^24 - 1) + 64 cycles old and at most 128
       cycles ahead, and it never moves back while it stays valid.
     - ``sgt_skew_fifo``
     - unbounded, k-induction (k = 6)
     - smtbmc yices
     - pass, 17 s
     - ``skew_fifo_watermark``
   * - Every pop is the next committed entry. The token leaves once, in its place and unchanged,
       and never after a rollback of its frame. A capture read of its place returns it, and no other
       capture read does. The empty flag is exact.
     - ``sgt_skew_fifo``, ``sgt_sram_model``
     - bounded, 12 cycles
     - smtbmc bitwuzla
     - pass, 40 s
     - ``skew_fifo_entries``
   * - Frames are at most 32 contiguous words with the control flag in place, and the link is idle
       for at most 32 cycles. Each offered candidate gets one outcome, full exactly when 64
       primitives are queued. A frame closes only when nothing was queued in the cycle before its
       heartbeat or it holds 14 primitives.
     - ``sgt_link_tx``
     - unbounded, k-induction (k = 4)
     - smtbmc yices
     - pass, 1 s
     - ``link_tx_framing``
   * - An accepted token is the next primitive sent after those queued before it, with its time and
       payload, and no other primitive carries it. The framing invariants of ``link_tx_framing``
       are assumed.
     - ``sgt_link_tx``
     - unbounded, k-induction (k = 4)
     - smtbmc bitwuzla
     - pass, 87 s
     - ``link_tx_token``
   * - The same at 12 cycles, and heartbeats never move back, never pass a queued primitive and never
       fall below a primitive sent.
     - ``sgt_link_tx``
     - bounded, 12 cycles
     - smtbmc yices
     - pass, 23 s
     - ``link_tx_queue``
   * - The pending queue never holds more than its depth, a pop always takes an entry, the full,
       empty and several flags are exact, and the tracked entry leaves once, by the pop of its
       number, unchanged, whether it went through the prefetch, an SRAM row or both read stages.
     - ``sgt_sched_pending``, ``sgt_sram_1p``, ``sgt_sram_model``
     - unbounded, k-induction (k = 2)
     - smtbmc yices
     - pass, 14 s
     - ``sched_pending_queue``
   * - The flush unit reports for every outcome the epoch its candidate has in a ghost of the stage
       and both outcome queues, its bank open flag and live open count follow the ghost, and spill
       ends and run starts may come in any cycle. Arrivals in reference order are assumed.
     - ``sgt_sched_flush``
     - unbounded, k-induction (k = 3)
     - smtbmc yices
     - pass, 1 s
     - ``sched_flush_epochs``
   * - A release always takes a reservation and either strobes or drops it, the scheduler never
       admits into a full pending queue, and the queue never holds more than its depth.
     - ``sgt_sched``
     - unbounded, k-induction (k = 2)
     - smtbmc yices
     - pass, 3 s
     - ``sched_queue``
   * - No two strobes of a run are closer than SPACING, physics, specials and calibration
       together, and a special keeps it to a strobe before the run start.
     - ``sgt_sched``
     - unbounded, k-induction (k = 1)
     - smtbmc bitwuzla
     - pass, 8 s
     - ``sched_timeline_spacing``
   * - Admitted slots of a run increase by at least SPACING.
     - ``sgt_sched``
     - unbounded, k-induction (k = 1)
     - smtbmc bitwuzla
     - pass, 10 s
     - ``sched_timeline_order``
   * - The tracked reservation leaves once, as a strobe or a drop, in the cycle before its slot.
     - ``sgt_sched``
     - unbounded, k-induction (k = 1)
     - smtbmc bitwuzla
     - pass, 22 s
     - ``sched_timeline_release``
   * - The timeline invariants, one group per task: the admission stage and last slot (``lead``), the
       tracked entry, tail and head position (``track``), slot order and time of the prefetch, the
       read stages, the SRAM rows, the row chain, the first row and the push register
       (``prefetch``, ``reads``, ``rows``, ``chain``, ``first``, ``push``), every entry behind
       the last admitted slot (``tail``), the strobe gaps (``gap``), the calibration slot
       (``calib``) and the reservations against it at the head and in the rows and push register
       (``apart``, ``stored``).
     - ``sgt_sched``
     - unbounded, k-induction (k = 1)
     - smtbmc bitwuzla
     - pass, 14 s to 66 s
     - ``sched_timeline_<group>``
   * - With L at most 32 and a reference at most 11 cycles ahead of now at admission, the pending
       queue never holds more than 7 reservations, the bound floor((L + A - 2) / SPACING) + 1 with a
       reference lead A of 11 in place of 50, and its full flag never rises. The timeline groups of
       ``sched.sby`` are assumed one cycle before.
     - ``sgt_sched``
     - unbounded, k-induction (k = 1)
     - smtbmc bitwuzla
     - pass, 54 s
     - ``sched_bound_timeline``
   * - The same limits reach 7 held reservations.
     - ``sgt_sched``
     - cover, 16 cycles
     - smtbmc yices
     - reached at step 10, 2 s
     - ``sched_bound_timeline_cover``
   * - A strobe that the exact state passes finds fewer than D events in a reference derandomizer
       that reads one event out every R cycles, and the exact backlog equals that derandomizer's
       last finish time minus ``now``. In this task and the two below, the registered release check
       equals the compare of the exact backlog with the limit plus one of the cycle before, and the
       answer after a special equals the compare of the floored projection.
     - ``sgt_throttle_emu``
     - unbounded, k-induction (k = 4)
     - smtbmc yices
     - pass, 2 s
     - ``throttle_emu_release``
   * - A reservation that the projection admitted passes the exact state at its release and finds
       room in the derandomizer, and the projection equals the finish time over the exact state and
       the pending reservations.
     - ``sgt_throttle_emu``
     - unbounded, k-induction (k = 4)
     - smtbmc yices
     - pass, 13 s
     - ``throttle_emu_projection``
   * - With drops, specials and admissions at any time and R_k fixed, the projection is at least the
       exact finish time of the pending reservations (a reference in the property file follows
       F_rel through them), F_res is at least the finish time of the reservations alone, and the
       projection's excess stays within the interface's two bounds.
     - ``sgt_throttle_emu``
     - unbounded, k-induction (k = 4), D and R up to 4, three pending reservations
     - smtbmc bitwuzla
     - pass, 62 to 98 s
     - ``throttle_emu_drop``
   * - A live or bank count never wraps and stays at 2^32 - 1 once there. Below the maximum a step
       adds exactly, and past it the count stops at the maximum. A latch restarts the live count
       from the step of its cycle and moves the live count of that cycle, plus the bank step, into
       the bank. With a flush in the latch cycle the flush count takes the place of the bank step,
       and a flush outside a latch is ignored. A counter without bank steps copies the live count
       and ignores its bank step.
     - ``sgt_stats_counter``
     - unbounded, k-induction (k = 2)
     - smtbmc yices
     - pass, 7 to 9 s each
     - ``stats_counter_saturation`` (live and bank steps of 13 bits),
       ``stats_counter_saturation_single`` (1 and 1), ``stats_counter_saturation_flush`` (1 and 1,
       flush step of a 12-bit open count with its up and down bits),
       ``stats_counter_saturation_copy`` (live step of 4 bits, no bank steps),
       ``stats_counter_saturation_copy_single`` (1) and ``stats_counter_saturation_discard`` (live
       step of 2 bits, flush step of a 6-bit count)
   * - An allocation takes a tag that is not held. A release frees the head tag, only after it was
       resolved and at most one per cycle, so each held tag is released once. The head range is the
       range given at allocation. A held tag is released within RESOLVE_LIMIT + 1 cycles of its
       allocation, because every older tag was allocated earlier and so resolved no later, and the
       head releases a resolved tag in the cycle it sees it.
     - ``sgt_merge_pins``
     - unbounded, k-induction (k = 1)
     - smtbmc yices
     - pass, 60 s
     - ``merge_pins_tags``
   * - The same tag rules with no resolve limit: a held tag may stay unresolved for any time, and an
       allocation still takes a tag that is not held, a release still frees only a resolved head
       tag, once, and the head range is still the one given at allocation.
     - ``sgt_merge_pins``
     - unbounded, k-induction (k = 1)
     - smtbmc yices
     - pass, 15 s
     - ``merge_pins_tags_any_latency``
   * - In the whole merge every pop is a valid head and each popped head is discarded or loaded,
       discards first, at each source. References start in non-decreasing time within a run. Every
       reference loaded from the reference source starts exactly once unless a run start drops it.
       The waiting references and the next reference never outnumber the entries of the reference
       window, so the reference queue never holds more than eight. The auxiliary invariants tie the queue
       to the newest entries of the reference window and the next reference to the entry below
       them, keep the queue in time order between the last start and the last load, and keep every
       stored time below 2^16.
     - ``sgt_merge``, ``sgt_merge_window``
     - unbounded, k-induction (k = 1) in 52 invariant groups and 23 tasks, reference on source 0
     - smtbmc bitwuzla
     - pass, 19 s to 88 s per task, 1,194 s in all
     - ``merge_order_*``
   * - In the whole merge, a source other than the reference source that has been late for two
       cycles has its entries cut at ``T - hw`` of the held reference, the low edge of its window,
       in every cycle with a valid cutoff and no catch-up. A source that has not been late in the
       two cycles before, and the reference source, are cut at ``T - hwmax``. The late flags, the
       settings and the FIFO heads are free.
     - ``sgt_merge``, ``sgt_merge_window``
     - bounded, 12 cycles, two sources, reference on source 0
     - smtbmc yices
     - pass, 63 s
     - ``merge_cut_late``
   * - A record is taken only when offered. A refused buffer write and a refused FIFO request are
       held unchanged until granted, and no FIFO request comes in the 15 quiet cycles after a run
       start. A ring slot is allocated only when free. Every granted write carries the next beats
       of the oldest record not yet written, from its address plus one to the end of its length, so
       each beat is written once, in order, and none outside the space of its record. A record
       resolves in the cycle after its last beat is written, with its own tag and in the order
       taken, and the done number counts the records written.
     - ``sgt_record_assembler``
     - unbounded, k-induction (k = 1) in 32 invariant groups and 16 tasks
     - smtbmc bitwuzla
     - pass, 8 s to 37 s per task, 478 s in all
     - ``record_assembler_order_*``
   * - Every pop is a valid head, and each popped head is either discarded or loaded, discards
       first. A loaded entry is the newest window entry one cycle later. Loads leave in time order
       (in the reference source's window these are the references, in the order they are queued),
       and the window holds its valid entries first and in time order. The window of a source other
       than the reference source holds a run of consecutive entries ending with the last pop. The
       hold start is the oldest entry, or the next entry to pop when the window is empty.
     - ``sgt_merge_window``
     - unbounded, k-induction (k = 1)
     - smtbmc bitwuzla
     - pass, 68 s
     - ``merge_window_order``
   * - Every release is taken, as a new entry or joined to a dropped tail, and the log stays two
       entries short of its depth. The head always equals the oldest entry of a model of the
       releases, so entries leave once each and in release order with their fields, lengths and
       record numbers.
     - ``sgt_record_log``
     - unbounded, k-induction (k = 1)
     - smtbmc bitwuzla
     - pass, 16 s
     - ``record_log_order``
   * - The allocated beats never exceed the 8,192 of the buffer and the free beats are exact, so no
       record is placed in a full buffer. Every capture is queued, and the queue never holds more
       than 8 entries.
     - ``sgt_record_capture``
     - unbounded, k-induction (k = 1)
     - smtbmc yices
     - pass, 2 s
     - ``record_capture_space``
   * - TVALID stays high until TREADY, TDATA and TLAST hold while TVALID is high and TREADY low, and
       TVALID is low in reset. The beat FIFO is never written beyond its 8 entries.
     - ``sgt_record_output``
     - unbounded, k-induction (k = 1)
     - smtbmc yices
     - pass, 2 s
     - ``record_output_stream``
   * - Each log entry that is sent issues exactly one beat-0 item, with the entry's header fields,
       and then exactly one item with TLAST, before the next entry is taken. A dropped physics entry
       issues nothing.
     - ``sgt_record_output``
     - unbounded, k-induction (k = 1)
     - smtbmc yices
     - pass, 2 s
     - ``record_output_order``
   * - Items leave the read pipeline as issued three cycles earlier, and the stream carries every
       beat once, in issue order, with its data and TLAST.
     - ``sgt_record_output``
     - unbounded, k-induction (k = 1)
     - smtbmc bitwuzla
     - pass, 14 s
     - ``record_output_beats``
   * - A port that asks again after a refusal is granted, so neither port waits more than one cycle.
       The grants of a cycle go to different banks, and a macro is written only in its enabled half.
       A read of any row returns, three cycles after its grant, each half last written to that row.
     - ``sgt_record_buffer``, ``sgt_sram_1p``, ``sgt_sram_model``
     - unbounded, k-induction (k = 1)
     - smtbmc yices
     - pass, 12 s
     - ``record_buffer_rows``

``skew_fifo_entries_cover`` and ``link_tx_queue_cover`` reach the token's read, a pop after its
rollback, a capture read of the token, a primitive sent ahead of the token and a heartbeat while it
is queued. ``merge_pins_tags_cover`` fills all 32 pin slots, ``merge_window_order_cover`` reaches a
discard beside a full window and a discard and a load in one cycle, and ``record_log_order_cover`` a
log two entries short of its depth with a joined drop and a pop in one cycle.
``merge_order_cover`` reaches a start later than the one before with two references queued,
``merge_cut_late_cover`` the late cutoff of a source whose HALF_WIDTH differs from its hwmax, and
``record_assembler_order_cover`` a resolve of a record with primitives and a full ring.
``sched_pending_queue_cover`` reaches a pop of the tracked entry after it sat in an SRAM row and a pop from a full queue. ``throttle_emu_release_cover`` reaches a strobe that fills the
derandomizer to D and a refused strobe, and ``throttle_emu_projection_cover`` a release that fills it
with three reservations pending and a refused admission. ``throttle_emu_drop_cover`` reaches its
three drop cases.

Two equivalence proofs of area changes are left out of the table and described in the unit notes:
``coinc_compare`` (four tasks, ``doc/design/coinc.rst``) and ``merge_window_compare`` (two tasks,
``doc/design/merge.rst``).
The equivalence of the retimed spill boundary of the merge runs outside ``make formal`` with
``dv/formal/equiv/run_boundary_equiv.sh`` and is described in ``doc/design/merge.rst``.

``merge_cut_late`` fails at cycle 5 or 6 when the late source is cut at ``T - hwmax``, when the
cutoff is not loaded again after its half-width changes, and when the reference source is cut at its
HALF_WIDTH while late. With the late cutoff in the merge, ``merge_order_times_a`` took 92 s alone and
221 s beside another merge task at a load average of about 20, and the same task on the RTL before
the late cutoff took 222 s beside it. A first run at a load average of 25 reached the 240 s limit.

The registered window cutoffs added invariants to ``merge_props.sv`` (group 4) and
``merge_window_props.sv`` and changed the window ports in ``merge_window_compare_props.sv``. The
times of the merge and window rows above come from runs before that change. On the present RTL
every merge and window task passed in the clean-clone check of ``make check``, whose formal phase
took 615 s on an otherwise idle machine. Beside four to eight layout flows eight tasks reached their
240 s limit.

The whole run of 58 tasks took 736 s on two cores with ``dv/formal/run_formal.sh``, on a machine
shared with other builds (load average about 10), and every task passed. The slowest were
``link_tx_token`` (162 s) and ``horizon_never_ahead`` (85 s), and the slowest scheduler timeline
task was ``sched_timeline_apart`` (66 s). The scheduler rows of the table give the times of that
run. The other times come from earlier runs on a heavily loaded machine, where ``link_tx_token``
once took 211 s of its 240 s limit.
The tasks ``merge_order_<group>``, ``record_assembler_order_<group>`` and
``merge_pins_tags_any_latency`` were added after that run. The formal phase of a clean-clone
``make check`` then ran all 145 tasks in 2,540 s on two cores and every task passed, on a machine
that also ran two unit layouts (load average about 16), with ``link_tx_token`` at 229 s,
``merge_order_101`` at 159 s and ``horizon_never_ahead`` at 151 s. They were run one at a time, beside
other formal and layout jobs (load average 11 to 15 on 8 cores), which gave the times in the table,
and the whole run was not repeated. Each group task stays below half of the limit in those runs,
and together the 84 group tasks took about 2,400 s.

The groups were later joined into fewer tasks, as described above, and only the changed tasks were
run again. On two cores beside other builds (load average 5 to 7), the 53 merge tasks of one group
each took 1,429 s in all and the 33 assembler tasks 541 s. The 24 merge tasks and 17 assembler tasks
that replace them took 1,204 s and 546 s, 876 s of wall time for the pair of runs with
``run_formal.sh merge_order record_assembler_order``, and every task passed. The merge saves 16%
of its task time, the assembler nothing that the load would not hide. The other proof files were
not changed and not run again. The 18 files of ``dv/formal/`` then held 100 tasks. ``sched_bound.sby``
later brought them to 19 files and 102 tasks, ``sched_flush.sby`` to 20 files and 103 tasks, and
``merge_cut.sby`` to 21 files and 105 tasks.

In a later clean-clone check ``link_tx_token`` reached its 240 s limit, beside the test pool and two
layout flows, and failed. It had asserted the framing invariants as well as the token properties.
Those invariants are proved on their own by ``link_tx_framing``, so they hold in every reachable
state, and the token task now takes them as assumptions (``ASSUME_FRAMING``), which leaves its
induction step only the token properties and their auxiliary invariants. Run alone beside the planted
faults of that check (load average about 10), the task took 87 s, against 149 s for the old task under
the same load.

We checked that the grouped proofs can fail. With the record address of a taken record plus two
instead of plus one as the first beat address, ``record_assembler_order_10`` fails its induction
and a 12-cycle BMC of all invariants fails at cycle 2. With the next reference taken from queue
slot 0 instead of the head slot, a 12-cycle BMC of the merge invariants fails at cycle 5. Both
faults were planted in a copy and not kept.

The new checker assertions (``a_reference_once`` in the merge checker and the ``a_assembler_*``
assertions of the record checker) were run in ``decision random``, ``decision burst64_ref``, ``top
record_close``, ``top run_start`` and ``top accept_all_choke`` at seed 1, which pass. The rest of
the test list was not run with them.

The last three record proofs together give the record order at the stream: the log hands out
releases in order and once each, the output stage issues one record per entry it takes, in the
order taken, and its pipeline and FIFO pass every beat once and in order.

The horizon rows give the CPU time of a task, measured with ``/usr/bin/time -v`` around ``sby`` on a
loaded machine, on which the earlier full-width horizon took 48 s for ``horizon_never_ahead``. Both
engines run with ``--nopresat``. The auxiliary invariants brought the two proofs well inside the limit:

.. list-table::
   :header-rows: 1

   * - Proof
     - Before
     - After
   * - ``horizon_never_ahead``
     - yices, k = 8: 246 s CPU, 655 s wall
     - bitwuzla, k = 1: 51 s to 67 s CPU, 51 s to 68 s wall
   * - ``horizon_equiv_sources8``
     - bitwuzla, k = 5: 87 s CPU, 532 s wall
     - bitwuzla, k = 2: 28 s to 34 s CPU, 29 s to 34 s wall

With the auxiliary invariants, yices had not finished the one-step induction of
``horizon_never_ahead`` after two minutes, nor boolector after 100 s, and ``abc pdr`` had not finished
the proof without them after five minutes.

What is not proved:

- The FIFO entry properties and the heartbeat bounds of the outbound link hold for 12 cycles from
  reset, which covers one or two frames. Pointer wrap and a full FIFO are not reached by these
  proofs. The outbound queue order and the full outcome are proved unbounded.
- No progress bound is proved, so a primitive that stays queued for ever is not caught formally.
- Watermark validity against a changing ARRIVAL_WINDOW is proved for the value of the last commit,
  and the horizon with LATE_TIMEOUT held.
- No cover reaches a saturated counter from reset, which takes at least 2^19 cycles at the largest
  step. The saturation proof rests on the induction step, which starts from any count, and a
  counter planted to wrap fails it.
- The pin hold bound is relative to RESOLVE_LIMIT, and the 40 cycles of the proof cannot be derived
  from the resolving units, because the record builder has no such bound. A captured reference is
  resolved when the assembler has written the last beat of its record. Up to seven records may wait
  ahead of it in the capture queue and one more may be in copy, each with up to 3 + 16 x 8 = 131
  beats that the assembler issues at most one per cycle, so with a full capture queue the last one
  resolves more than 1,000 cycles after capture even when every grant comes at once. Every primitive
  beat also needs a capture grant of its source FIFO, which ``sgt_skew_fifo`` refuses while it writes
  a row or fetches for the merge, and nothing at the FIFO's ports bounds how often that happens. The
  scheduler's death reports wait behind due releases in its death queue. No finite RESOLVE_LIMIT
  therefore follows from the units' ports. What the pin queue needs does not depend on it:
  ``merge_pins_tags_any_latency`` proves the tag rules with no limit at all, and the merge stops
  starting references at 32 held tags. The hold bound of ``merge_pins_tags`` holds only for runs in
  which every reference resolves within 40 cycles.
- That each started reference gets exactly one outcome across the three resolve ports is proved
  only in parts. The record port resolves every record the assembler takes exactly once and in order
  (``record_assembler_order_*``), and every capture is queued (``record_capture_space``). That the
  condition stage resolves or forwards every reference it is given, and that the scheduler reports
  or captures every candidate, is not proved. The merge checker asserts in every test that each
  resolve names a held tag not yet resolved, and the record checker that the record port resolves
  in capture order. The merge checker also asserts the part of the pin queue that a resolved head
  is released at once.
- The merge window and the whole merge are proved for times below 2^16 fine steps, so a wrap of
  the time counter is not covered. The sequence order of the reference source's window is not
  proved, because a head below the frontier may be discarded while older entries stay in that
  window. The whole merge is proved with two sources and the reference on source 0, with the pin
  room and the window readiness free, so the pin queue inside the merge and the readiness are
  covered by their own proofs only. The start order (``a_start_order``) and the reference count
  (``a_reference_once``) are also asserted by the merge checker in every test.
- The assembler proof follows beat addresses, record numbers and tags, not the beat data. The
  header beats and the primitives returned by the FIFOs rest on the bench's record compare in
  simulation, and the proof does not show that a FIFO return fills the slot that asked for it.
  It runs with two sources, so the walk over sixteen sources is checked in simulation only, by
  the assembler assertions of the record checker. The buffer proof follows one row chosen freely,
  which covers every row.
- The last-slot age of row 7 of the design review is checked by concurrent assertions in the
  scheduler checker in every top test, but not proved.
- The emulator is proved for small D and R and leads, not over the full ranges. The projection
  proof runs without drops and without specials placed while reservations are pending. The drop
  proof (``throttle_emu_drop``) adds drops, specials and admissions at any time, but with D and R
  held, so a drop after a change of R_k is checked only in the tests.
- The top test ``emu_drop_worked`` runs the worked case of the drop correction with every time doubled
  (R = 20, SPACING 12). At R = 10 the candidate would have to be admitted within 10 cycles after the
  drop, which the admission delay of about 15 cycles after window coverage does not allow. At top level
  the candidate that the earlier rule admits still passes the exact check at its release, because
  SPACING keeps it at least 6 cycles after the last reservation, so the test shows a death at admission
  rather than a drop at release.
- The top bench does not know the admission cycle of a candidate, so it follows the emulator
  projection as a set of alternatives and uses the two bounds only where no alternative is followed
  (see above). In the bounds, a candidate less than SPACING after a slot that may never have been
  reserved enters the upper bound as a reservation that may not have been made, but later candidates
  are still spaced from the earlier slot only.

Coverage
--------

The test benches are built once with Verilator's line coverage and user coverage
(``--coverage-line --coverage-user``), and the same builds run the tests. Each test writes its counts to
``build/coverage/tests/<bench>.<test>.<seed>.dat``, where a line with arguments joins them to the test
name. ``dv/coverage/report.sh`` merges them with
``verilator_coverage``, drops the instance path and module copy name of each point so that
``verilator_coverage`` sums the instances of one source point, writes an lcov trace with ``--write-info``, removes the points of
``dv/coverage/exclusions.txt`` from it and lets ``lcov`` count the lines and branches of ``rtl/*.sv``.
Checkers, benches and the C++ are not counted. ``make coverage`` runs the tests and the report, and
``make check`` runs the report after its test run.

Verilator puts a point on every statement block. Line points are the body of each ``always`` block and
function and each ``case`` item, including ``default``. Branch points are the arms of each ``if``, the
``else`` arm counted even where it is not written, and of each ``?:`` operator, in procedural code and in
continuous assignments. The lcov trace counts:

- A line is a source line inside the statements of one or more points. It is executed when any of
  them ran.
- A branch is one branch point, taken when its count is not zero. Case items count as lines only.

Counts are summed over every instance of a module, every bench and every test, so a unit of both builds
counts once. Verilator places points only in elaborated code, so a generate branch that no bench builds
has none, and the report names each ``rtl/*.sv`` file without points (the packages, which hold no
statements).

The check passes when at least 90% of the lines and 90% of the branches of the whole RTL are covered.
The threshold is fixed. Each exclusion is a row of ``dv/coverage/exclusions.txt`` (file, line or range,
``lines``, ``branch=<arm>`` or ``all``, the source text of its first line, reason). A row whose text has
moved is found again by that text when it is unique, and a row that matches nothing fails the check.
We exclude only what no input can reach, such as assertion-only arms and defaults of complete case
statements. Logic that is merely hard to reach is not excluded.

The report prints the figures per file and in total, the longest runs of unexecuted lines, and writes
the annotated sources to ``build/coverage/annotate/`` and every unexecuted line and untaken arm to
``build/coverage/uncovered.txt``.

Cover points
~~~~~~~~~~~~

The cover points name what the test plan must reach. Each is a ``cover property`` in the bound checker
of its unit, listed in ``dv/coverage/cover_points.txt`` (63 points). The check fails when a listed point
is never hit by any instance in the test run, and when the merged data hold a cover property that is not
listed, so every cover property of a checker is a listed point. The counts of all instances and of all
iterations of a generate loop are summed. A cover property that repeats another, or differs from it
only by instance or loop index, is therefore not kept:

- The horizon covers a late declaration and a rejoin over all sources only.
- The FIFO covers the capture grant only. The capture data follow each grant after CAPTURE_LATENCY
  cycles (``a_capture_latency``).

``cover_pins_full`` needs the head record to hold its pin while a burst starts behind it. It is reached
by ``top bursts_accept_all`` and ``top bursts_accept_all_9600``, whose bench follows the stalls it
causes. In ``top bursts_apart`` and ``top record_close`` at most 23 pins were in use.

.. list-table::
   :header-rows: 1
   :widths: 24 30 46

   * - Unit
     - Cover point
     - Reached when
   * - ``sgt_link_rx``
     - ``cover_crc_error``
     - A frame fails its CRC-32
   * - ``sgt_link_rx``
     - ``cover_sequence_gap``
     - A frame commits after a sequence gap
   * - ``sgt_link_rx``
     - ``cover_frame_rollback``
     - A frame is rolled back (any frame error)
   * - ``sgt_link_rx``
     - ``cover_link_down``
     - A link goes down
   * - ``sgt_link_rx``
     - ``cover_run_start_in_frame``
     - A run start meets a frame in progress
   * - ``sgt_skew_fifo``
     - ``cover_fifo_full``
     - A source FIFO is full
   * - ``sgt_skew_fifo``
     - ``cover_capture_read``
     - The record builder reads a primitive from a FIFO
   * - ``sgt_skew_fifo``
     - ``cover_double_pop``
     - The merge pops two entries of a FIFO in one cycle
   * - ``sgt_skew_fifo``
     - ``cover_hold_pinned``
     - The merge hold is behind the read pointer
   * - ``sgt_horizon``
     - ``cover_late_declared``
     - A source is declared late
   * - ``sgt_horizon``
     - ``cover_rejoined``
     - A late source rejoins
   * - ``sgt_merge``
     - ``cover_reference_skipped``
     - A reference is skipped
   * - ``sgt_merge``
     - ``cover_reference_skipped_with_frontier``
     - A reference is skipped while the frontier is loaded
   * - ``sgt_merge``
     - ``cover_window_truncated``
     - A window is truncated
   * - ``sgt_merge``
     - ``cover_late_source_in_window``
     - A reference starts with a late source
   * - ``sgt_merge``
     - ``cover_start_back_to_back``
     - References start in four consecutive cycles
   * - ``sgt_merge``
     - ``cover_pins_full``
     - All 32 pins are in use
   * - ``sgt_merge_window``
     - ``cover_late_discard_counted``
     - A late source counts a discard outside a reference
   * - ``sgt_merge_window``
     - ``cover_run_start_flush``
     - A run start hands over more than three discard counts
   * - ``sgt_merge_window``
     - ``cover_catch_up_counted``
     - A discard is counted during a catch-up
   * - ``sgt_merge_window``
     - ``cover_catch_up_several_cycles``
     - A catch-up lasts three cycles or more
   * - ``sgt_merge_window``
     - ``cover_rejoin_during_catch_up``
     - A source rejoins during a catch-up
   * - ``sgt_merge_window``
     - ``cover_late_cut_drop``
     - A late source other than the reference source drops or discards an entry older than ``T - hw``
       of the held reference
   * - ``sgt_merge_window``
     - ``cover_full_waits_for_next``
     - A full window in range waits for the entry after it, with the watermark beyond ``T + hw``
   * - ``sgt_merge``
     - ``cover_start_at_earliest``
     - A reference starts in the earliest cycle that its reference, windows and late declarations allow
   * - ``sgt_merge``
     - ``cover_start_at_reference_lead``
     - A reference starts in the earliest cycle after its own commit
   * - ``sgt_merge``
     - ``cover_start_at_window_lead``
     - A reference that was committed earlier starts in the earliest cycle its windows allow, not right
       after the previous start
   * - ``sgt_core``
     - ``cover_admission_back_to_back``
     - Candidates are admitted in four consecutive cycles
   * - ``sgt_sched``
     - ``cover_death_late``
     - A candidate dies late at admission
   * - ``sgt_sched``
     - ``cover_death_spacing``
     - A candidate dies for spacing at admission
   * - ``sgt_sched``
     - ``cover_death_emulator``
     - An emulator projection refuses an admission
   * - ``sgt_sched``
     - ``cover_death_full_capture`` and ``cover_death_full_buffer``
     - The capture queue (one point) or the record buffer (the other) refuses an admission
   * - ``sgt_sched``
     - ``cover_drop_choke``
     - A release is dropped for choke at its slot
   * - ``sgt_sched``
     - ``cover_drop_error``
     - A release is dropped for error at its slot
   * - ``sgt_sched``
     - ``cover_drop_autochoke``
     - A release is dropped for autochoke
   * - ``sgt_sched``
     - ``cover_drop_lock``
     - A release is dropped under the event-builder lock
   * - ``sgt_sched``
     - ``cover_drop_emulator``
     - A release is dropped by an emulator's exact state
   * - ``sgt_sched``
     - ``cover_drop_backpressure``
     - A release is dropped for record backpressure
   * - ``sgt_sched``
     - ``cover_special_placed``
     - A special trigger is placed in a free slot
   * - ``sgt_sched``
     - ``cover_calibration_strobe``
     - A calibration strobe goes out
   * - ``sgt_sched``
     - ``cover_calibration_dropped``
     - A calibration is dropped at its slot
   * - ``sgt_sched``
     - ``cover_flush_at_run_start``
     - A run start flushes admitted triggers
   * - ``sgt_throttle``
     - ``cover_lock_release_in_slot``
     - An event-builder release meets a strobe in its slot cycle
   * - ``sgt_throttle``
     - ``cover_lock_release_command``
     - LOCK_RELEASE clears a set lock
   * - ``sgt_throttle``
     - ``cover_autochoke_set``
     - Autochoke alone holds the releases
   * - ``sgt_throttle_emu``
     - ``cover_emulator_full``
     - An emulator's exact state is full
   * - ``sgt_throttle_emu``
     - ``cover_drop_nothing_pending``
     - A drop corrects the projection with nothing pending
   * - ``sgt_throttle_emu``
     - ``cover_drop_meets_admission``
     - A dropped release meets an admission
   * - ``sgt_ctrl``
     - ``cover_commit_at_spill_start``
     - A COMMIT while running applies at a spill start
   * - ``sgt_ctrl``
     - ``cover_decision_switch``
     - The decision set switches at the first reference after it
   * - ``sgt_ctrl``
     - ``cover_write_refused_in_window``
     - A shadow write meets the boundary window
   * - ``sgt_stats``
     - ``cover_bank_latch``
     - Counters latch into the bank
   * - ``sgt_stats``
     - ``cover_bank_overwritten``
     - A bank that was not read is overwritten
   * - ``sgt_record``
     - ``cover_log_full``
     - The record log is full
   * - ``sgt_record``
     - ``cover_stream_stall``
     - The DAQ sink holds back the stream
   * - ``sgt_link_tx``
     - ``cover_queue_full``
     - The outbound queue is full at a candidate
   * - ``sgt_link_tx``
     - ``cover_heartbeat_at_idle_limit``
     - A heartbeat frame follows 32 idle cycles
   * - ``sgt_link_tx``
     - ``cover_run_start_in_frame``
     - A run start cuts an outbound frame
   * - ``sgt_special``
     - ``cover_calibration_pulse``
     - The calibration pulse goes out
   * - ``sgt_special``
     - ``cover_request_merged``
     - A special request merges into a pending one
   * - ``sgt_special``
     - ``cover_request_suppressed``
     - A special request is suppressed under choke or error
   * - ``sgt_special``
     - ``cover_spill_start``
     - A spill starts

Other checks
------------

- ``make model`` runs the Murphi model of the watermark protocol (``doc/model.rst``).
- The planted faults of ``dv/mutants/`` run in ``make check`` (``doc/mutants.rst``).
- ``make formal`` runs the proofs above.

``make check`` starts lint, elab and the proofs beside the test run's bench builds. The test run builds
every bench in one pool of ``JOBS`` processes. Verilator writes each bench's C++ in twice ``JOBS`` files,
and a bench compiles as soon as its own C++ is written, so the small benches and the top bench compile
while the chain bench is still in Verilator. The coverage report follows the
tests. The planted faults start at the same time under ``nice -n 19`` and take only idle cores until
the tests end. Each phase writes ``build/check_<phase>.log``, and ``build/check.log`` gathers them in the
order lint, elab, formal, test, coverage, mutants, followed by the wall time of each phase and the
``check: N passed, N failed`` line. A phase that stops with an error and no verdict line counts as a
failure.
