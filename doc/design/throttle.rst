Throttle
========

The throttle (``sgt_throttle``) holds the state behind the release checks that do not belong to the
scheduler: the synchronized choke and error inputs, the autochoke bucket, the event-builder lock and
four buffer emulators (``sgt_throttle_emu``). The scheduler asks it one question per release cycle
and tells it about every admission, strobe and drop.

Checks and state
----------------

``choke_i``, ``error_i`` and ``eb_release_i`` pass through ``sgt_sync``. The enabled choke and error
inputs are ORed after the synchronizers and feed both the release check and the special trigger
generator. The lock is a flop set by ``sched_throttle_strobe_i`` and cleared by the rising edge of the
synchronized release or by ``ctrl_lock_release_i``, with the strobe winning. The checks see the lock
flop gated by the release of the same cycle, which is one gate on flop outputs. The autochoke bucket is 9
bits, its leak counter 24 bits, and the autochoke flag is registered from the next bucket value, so the
release check reads flops only.

``throttle_sched_drop_o`` and ``throttle_sched_cause_o`` give the first failing check for a strobe at
now + 1 in the order emulator, lock, error, choke, autochoke. ``throttle_sched_special_ok_o`` is the lock
clear and every exact emulator state admitting a strobe at now + 1. ``throttle_sched_admit_ok_o`` is the
AND of the four projections, and ``throttle_sched_admit_special_ok_o`` the AND of the four projections
after a special at now + 1. The scheduler picks one with its own special of the cycle.

``sgt_throttle_checker`` keeps its own lock, synchronizer delay and bucket and checks the cause order.
``sgt_throttle_emu_checker`` keeps the finish times of the strobes of its emulator as a derandomizer and
checks at every strobe that fewer than D events are still being read out, across changes of R as
well, and that the exact backlog equals its own. It also keeps a reference derandomizer as a count of held events and the cycles left of
the oldest readout. While the settings have held since both were last empty, the exact backlog must
match it and a strobe that the exact state passes must find room. From a cycle that begins with no
reservation pending and the projection at or above the exact state, with the settings held and no
special placed over a pending reservation since, every reservation that the projection admitted must
pass the exact state at its release, drops or not. From such a cycle, while R holds, the projected
backlog must be at least the exact finish time of the pending reservations, which the checker takes
from its own ring of reserved slots.

Buffer emulator
---------------

Each emulator keeps the finish times of the interface specification as backlogs, the finish time
minus ``now``. A backlog is never negative, because F follows max(F, now), and it loses one every
cycle down to 0. No absolute time is stored, so no modular compare can fail however long the block
stays idle. The backlogs are 26 bits wide. The projection can run ahead of the exact state by the
readouts of the pending reservations and of specials placed ahead of them, which stays below 2^24
cycles. The reservation backlog never exceeds the projected one.

================================  =====  ================  =============================================
Port                              Dir    Width             Meaning
================================  =====  ================  =============================================
``clk_i``, ``rst_ni``             in     1                 clock, asynchronous reset
``run_start_i``                   in     1                 clears the three backlogs
``cfg_depth_i``                   in     7                 D, 0 disables, 1 to 64
``cfg_readout_i``                 in     16                R, 1 to 65535
``sched_emu_lead_i``              in     16                S - now - 1 of the candidate that is at
                                                           admission in the next cycle
``sched_emu_admit_i``             in     1                 the candidate at admission is admitted
``emu_sched_admit_ok_o``          out    1                 the projection admits the candidate at
                                                           admission
``emu_sched_admit_special_ok_o``  out    1                 the same after a special at now + 1
``sched_emu_special_i``           in     1                 a special strobe with slot now + 1 is
                                                           placed or a calibration is released
``sched_emu_strobe_i``            in     1                 a strobe with slot now + 1 goes out
``sched_emu_drop_i``              in     1                 a physics trigger with slot now + 1 is
                                                           dropped at release
``sched_emu_drop_later_i``        in     1                 with the drop, a later physics reservation
                                                           is still pending (one admitted in the same
                                                           cycle is not counted here)
``emu_sched_release_ok_o``        out    1                 the exact state admits a strobe at now + 1
                                                           (a flop)
``emu_proj_backlog_o``            out    26                max(F_proj, now) - now
``emu_rel_backlog_o``             out    26                max(F_rel, now) - now
================================  =====  ================  =============================================

With the emulator disabled (D = 0) both checks pass, and the state is still kept. Depth and readout
go through registers, so a new setting applies two cycles after it switches.

Readout changes
~~~~~~~~~~~~~~~

The limit is (D - 1) x B with the bound readout B of the interface specification, which stays at the
smallest R of a hold until the strobes sent before the change are read out. The multiplier takes B
two cycles ahead of its use, so B is chosen from the setting on ``cfg_readout_i`` and from state that
is known then:

- Two registered compares of successive settings mark the first and second cycle of a new R. Both
  cycles hold whatever the exact state is, because that state is not known when B is chosen for
  them.
- In the first cycle of a new R the hold count is loaded with the exact backlog max(F_rel, now) - now.
  It loses one every cycle down to 0, and B of two cycles later is held while that count is above 3
  (now + 1 below E two cycles on).
- A held B is the smaller of the registered B and ``cfg_readout_i``, one 16-bit compare and a mux
  ahead of the multiplier.

This adds a 26-bit hold count, a 16-bit bound register and two flags per emulator. Run start clears
the three backlogs but not the hold count, so a hold that spans a run start keeps the smaller B to its end.
Mapped alone with ``make unit_sta UNIT=sgt_throttle_emu``, one emulator grew from 5,611 to 5,758 cells
(59,516 to 64,023 um2), and its worst slack went from +4.598 ns to +4.005 ns.

Before this change the limit took R alone, so a larger R applied to events that were still read out
at the smaller one, and the exact check could let more than D events into the derandomizer. The emu
bench shows this in ``readout_change``, where D = 4 and R is raised and lowered with the
derandomizer full. In seeds 1 and 2, 825 and 764 releases that (D - 1) x R would have passed find D
events buffered and are dropped, and the emulator of the earlier RTL fails the test at the first
raise of R.

Drops
~~~~~

A drop removes one event from the chain of reservations, which lowers their exact finish time X by R at
most and never raises it. The exact value after the drop needs the whole pending list: it is the larger
of F_rel plus R for each later reservation and the finish time of the later reservations alone. The
emulator keeps a third backlog, the reservation state F_res, which every admission moves like the
projection and nothing else raises, so it bounds that second term. With a later reservation pending
the projection becomes max(F_proj - R, F_res), and with none it becomes F_rel and F_res is emptied.

- The correction is exact, when the projection was, while a later pending reservation was admitted
  with F_res <= S (the chain after it no longer depends on the dropped event, and F_res equals the
  finish time of the later reservations alone), and when F_res <= F_proj - R (the derandomizer stays
  busy through the drop, so X loses exactly R).
- Elsewhere it is conservative. Each drop with a later reservation pending and each special placed
  with reservations pending adds R to the excess at most, and after an admission the excess stays
  within (D - 1) x R plus R per later special. It ends at run start, at a drop with nothing pending
  after it, at an admission with F_proj <= S, and when now reaches F_proj.
- A drop with nothing pending before an admission of the same cycle is exact as well: the correction
  comes before the admitted candidate, so the projection becomes max(F_rel, S) + R.

The earlier rule took max(F_proj - R, last reserved slot + R), which keeps only the last reservation of
the chain. With R = 10, an empty derandomizer and reservations at slots 0, 6 and 13, dropping the first
gave 23, while the other two finish at 26, so a candidate at 14 or 15 passed the projection with D = 2
and would have been dropped by the exact check at its slot. The new rule gives 30 there.

The emu bench replays this case in ``drop_worked``, with its expected values from its own reference,
and ``drop_random`` checks the projection against the exact finish time of its pending list every cycle
under random drops and specials (seeds 1 and 2: 5,945 and 5,748 drops with a later reservation pending,
95 and 62 percent of them corrected exactly, and in 1,696 and 1,203 of them the earlier rule falls below
the exact finish time). The ``drop`` task of ``throttle_emu.sby`` proves by k-induction at depth 4 that
the projection never falls below the exact finish time of up to three pending reservations, with drops
and specials at any time and D and R held, together with both bounds on the excess (the second for up
to two specials).
The earlier rule fails that proof in eight cycles.

The reservation backlog takes the place of the backlog of the last reserved slot, and each emulator
gains three 26-bit compares. Mapped alone with ``make unit_sta UNIT=sgt_throttle_emu``, one emulator
grew from 5,758 to 6,514 cells (64,023 to 69,559 um2). Its worst slack stays on the limit multiplier, +3.992 ns against +4.005 ns before, and the
slack into the projection register went from +5.43 ns to +4.94 ns.

Cycle semantics
~~~~~~~~~~~~~~~

All events of cycle c refer to ``now`` of cycle c, and the outputs of cycle c show the state before
those events. The limit is (D - 1) x B, with B as above.

- ``emu_sched_release_ok_o`` is F_rel - (now + 1) <= limit.
- ``sched_emu_strobe_i`` sets F_rel = max(F_rel, now + 1) + R.
- ``sched_emu_special_i`` sets F_proj = max(F_proj, now + 1) + R before the admission of the cycle.
- ``emu_sched_admit_ok_o`` is F_proj - S <= limit, with F_proj before a drop of the same cycle.
  ``emu_sched_admit_special_ok_o`` is the same with F_proj after a special at now + 1. The scheduler
  uses the second in a cycle with ``sched_emu_special_i``.
- ``sched_emu_drop_i`` comes after the admission check and before the update of an admitted candidate.
  With ``sched_emu_drop_later_i`` it sets F_proj = max(F_proj - R, F_res). Without it it sets
  F_proj = F_rel and F_res = now, so the reservation backlog reads 0 in the next cycle.
- ``sched_emu_admit_i`` then sets F_proj = max(F_proj, S) + R and F_res = max(F_res, S) + R.
- A special and a drop never meet, because a special needs a free slot and a drop owns the release
  cycle.

A physics strobe raises ``sched_emu_strobe_i`` only. A special placed at once and a calibration that
passes its release checks raise both ``sched_emu_special_i`` and ``sched_emu_strobe_i``.

Timing
~~~~~~

The lead arrives one cycle early, so the emulator registers the lead plus the limit, the lead plus
R - 1 and the lead minus R. In the admission cycle each outcome of the next projection is then one add
in parallel with one compare, and the checks and events only select among them. A drop with an
admission in the same cycle with a later reservation pending takes max(F_proj, F_res + R, S + R) from
three compares in parallel (F_proj against S + R, F_proj against F_res + R, F_res against S), so no
compare waits for another.

Both admission answers depend on registers only, and the scheduler selects between them with its
placement and calibration release. The release check is a register as well. It is loaded with the
compares of both next exact states (after a strobe and without) against the next limit, and the strobe
selects one. Run start and reset load it high, as the cleared exact state would give. Before this, the
26-bit release compare on F_rel fed the emulator cause, the drop and special checks, the special
placement and, through the admission select in the emulators, the admission of the scheduler in the
same cycle.

Mapped alone with ``make unit_sta UNIT=sgt_throttle``, the throttle grew from 31,941 to 32,370 cells
(354,340 to 361,318 um2). Its worst slack, on an autochoke setting input both times, went from
+3.679 ns to +3.877 ns. In the same netlists, the latest arrival from a register at
``throttle_sched_drop_o`` went from 2.19 ns to 1.15 ns and at ``throttle_sched_special_ok_o`` from
2.30 ns to 0.78 ns. The admission answer took 4.07 ns before, and now takes 2.12 ns without a special
and 3.17 ns with one.
