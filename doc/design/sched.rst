Scheduler
=========

The scheduler (``sgt_sched``) places every candidate of the condition stage on the strobe timeline at
slot S = coarse(T) + L, keeps the reservations in a pending queue ordered by slot, and releases each one
in its slot. It also places special triggers in free slots and releases the calibration at its claimed
slot. It is built as a short pipeline around one admission stage that owns the timeline state. The
pending queue (``sgt_sched_pending``), the special placement and calibration claim
(``sgt_sched_special``) and the flush counts (``sgt_sched_flush``) sit in their own modules.

================  ==================  ===========================================================
Stage             Cycle               Work
================  ==================  ===========================================================
pre-stage         candidate input     slot S, lead S - now - 1, record length, candidate registered
admission         input + 1           late, spacing, emulator and full checks, capture, push or death
push register     input + 2           entry written to the prefetch or to an SRAM bank
due compare       S - 2               head slot compared with now + 2
release           S - 1               release checks, fire, release-log entry, outcome
strobe            S                   ``strobe_o`` and lane frame cycle 0 (in ``sgt_dist``)
================  ==================  ===========================================================

Admission
---------

The pre-stage adds L (``cfg_latency_i``) to the coarse part of the reference time and sums the sixteen
4-bit range counts in an adder tree. The record length is 4 header beats plus that sum, at most 132
beats, in the ``record_len`` field.

The admission stage checks the candidate in the order below, and the first failing check gives its cause.
All differences are taken modulo 2^40 and read as signed numbers.

=========  ================================================================================
Cause      Condition
=========  ================================================================================
late       S - now <= 8 (the release margin)
spacing    S - last < ``cfg_spacing_i``, with a last slot on the timeline, or S - P < spacing with a
           special placed at P = now + 1 in this cycle, or abs(S - C) < spacing with a claimed
           calibration slot C
emulator   ``throttle_sched_admit_ok_i`` is low (an emulator projection refuses S), or
           ``throttle_sched_admit_special_ok_i`` is low with a special placed or a calibration released
           in this cycle
full       ``record_sched_capture_ready_i`` is low, ``record_sched_free_beats_i`` is below the record
           length, or the pending queue holds 2048 entries (a guard only, see Queue bound)
=========  ================================================================================

The pre-stage also sends the lead S - now - 1 to the throttle on 16 bits, so the emulators register
their thresholds a cycle ahead, and registers S + spacing for the calibration claim. The proximity to a
placed special is a registered compare of the lead with the spacing, so the late placement decision only
selects it. The throttle answers for the emulators with and without a special of the cycle, and that
decision selects between the two answers in the same way.

Last is the slot of the latest reservation or placed special. A special is placed ahead of every pending
reservation, so it becomes the last slot only while the queue is empty. Run start and reset clear it, so
the first candidate of a run never fails spacing. It is stored as a slot plus a 16-bit saturating age
that counts cycles since the slot was stored. A saturated age reads as a slot far in the past, so
spacing passes and a long quiet period never lets the modular difference wrap. Because the check is
one-sided, admitted slots strictly increase. When L is lowered, candidates whose new slot falls at or
before the last reservation die with cause spacing, and the queue stays in slot order.

Last plus the spacing is kept in a register of its own for the calibration claim. Its four candidate
sums (the admitted slot, the placed special, the released calibration and the held last slot) are
each formed from registers and joined by an AND-OR select on the update flags. Written as one mux in
front of a shared adder, synthesis put the adder behind the late admission. A released calibration
takes its slot from the claim register, since it fires only while the claim is held, and the checker
asserts that. The death queue writes the entry at its write pointer in every cycle with a candidate
while it is not full, so a push only moves the pointer and the admission drives no write enable.

An admitted candidate is pushed onto the pending queue and, in the same cycle, ``sched_record_capture_o``
carries the candidate, ``record_sched_alloc_addr_i`` as its record address, and its length. The record
builder advances its allocation pointer on that pulse. ``record_sched_capture_ready_i``,
``record_sched_free_beats_i`` and ``record_sched_alloc_addr_i`` must come from registers that already
include every earlier capture, and must not depend on ``sched_record_capture_o`` in the same cycle.

Pending queue
-------------

Each entry is a ``pending_t`` of 64 bits (low 24 bits of the slot, accepted vector, record address and
length, epoch). The queue holds 2048 entries in two ``sgt_sram_1p`` macros of 1024 x 64, interleaved so
that even positions live in bank 0 and odd positions in bank 1. A head prefetch of four entries in flops
feeds the release logic. The depth is the ``QUEUE_DEPTH`` parameter of ``sgt_sched``, 2048 by default,
and the formal proof runs it at 8.

- A push is registered once and then goes straight into the prefetch when the SRAM holds nothing and no
  read is in flight. Otherwise it is written to the bank of the write pointer.
- The prefetch is refilled from the SRAM whenever its entries plus the reads in flight leave room. A read
  returns two cycles after its request.
- A write has priority over a read of the same bank. The read waits one cycle, by which time the next
  write, if any, goes to the other bank.

An entry admitted into an empty queue with S = now + 9 is in the prefetch two cycles after admission,
five cycles before its due compare. Consecutive slots are at least 6 cycles apart, which leaves time for
an SRAM refill (at most four cycles) between two releases.

Queue bound
~~~~~~~~~~~

The queue never fills. A reference time is at most 64 cycles ahead of now at the range check of its
primitive (``AHEAD_MARGIN_CYCLES``), which uses now of two cycles after the primitive's last word on
the link. The candidate reaches admission at least 15 cycles after the trailer of its frame, so at least
14 cycles after that now, and S - now <= L + 50 at admission. From the next cycle on the reservation
lies at most L + 49 ahead, and it leaves in cycle S - 1, so every pending slot lies between now + 1 and
now + L + 49. Admitted slots are at least ``SPACING_MIN`` (6) apart, so with ``LATENCY_MAX`` (9,600)
at most

    floor((LATENCY_MAX + 48) / SPACING_MIN) + 1 = floor(9648 / 6) + 1 = 1,609

reservations are pending, against 2048 places. A lowered L or a raised spacing only brings the slots
closer to now or further apart.

We keep the full check all the same. It is one compare on the entry count, and it keeps the SRAM from
being overwritten if the count or the pointers are ever corrupted, or if a later change of the latency
or spacing limits, the range margin or ``QUEUE_DEPTH`` breaks the bound. Its term of the full cause
cannot be true, so a death with cause full always comes from the capture queue or the record buffer.
The full flag and the term are continuous assignments with no line or branch of their own in the
coverage data, so they need no coverage exclusion.

The checker asserts the bound on its reservation count in every top test, and that every admitted
reference is at most 50 cycles ahead of now, the premise of the derivation. The proof
``sched_bound_timeline`` (``dv/formal/sched_bound.sby``) shows the bound at the proof's sizes: eight
entries, L at most 32 and the reference at most 11 cycles ahead of now at admission, where the same
formula gives floor((32 + 11 - 2) / 6) + 1 = 7. It asserts that the queue never holds more than 7
reservations and that the full flag never rises. Its helpers bound the lead of the admission stage
and of the last admitted slot, and give every held entry a rank: an entry with n entries behind it
lies at least 6n cycles before the last admitted slot. It is a one-step induction (k = 1) that
assumes the timeline groups of ``sched.sby`` from the cycle before, and it passes in about 55 s on
one core. ``sched_bound_timeline_cover`` reaches 7 held reservations after 10 cycles, so the bound
is met at those sizes. An L of 32 is below the smallest legal L of 192, so the proof checks the
argument at scaled sizes rather than at a legal setting, and the bound at the real limits rests on
the derivation and the checker.

Release
-------

Two cycles before its slot the head entry is compared with now + 2 on the low 24 bits, and the result is
registered. In the release cycle (coarse time S - 1) the release checks run in this order:

1. ``throttle_sched_drop_i`` drops the trigger with the cause on ``throttle_sched_cause_i`` (emulator,
   lock, error, choke, autochoke in that order, decided in ``sgt_throttle``).
2. ``record_sched_backpressure_i`` or ``record_sched_log_full_i`` drops it with cause backpressure.

Both inputs are sampled in the release cycle and apply to the trigger released in that cycle. A trigger
that passes raises ``sched_dist_fire_o`` (type physics, current event number), ``sched_ctrl_strobe_o``,
a release-log entry with dropped = 0 and the outcome accepted. A trigger that fails gives the release-log
entry with dropped = 1, the outcome of its cause, no fire and no event number. The distribution encoder
registers the fire, so the strobe is high in the cycle whose coarse time is S. Reserved triggers are never
moved.

======================================  ==============================================================
Release-log field                       Value
======================================  ==============================================================
``sched_record_release_addr_o``         record address of the reservation
``sched_record_release_len_o``          record length of the reservation
``sched_record_release_type_o``         physics
``sched_record_release_event_o``        event number of the strobe (valid when not dropped)
``sched_record_release_dead_count_o``   candidates lost since the previous strobe, saturating at 65535
``sched_record_release_dead_causes_o``  OR of their causes, bit k for outcome code 3 + k
``sched_record_release_dropped_o``      the trigger failed a release check
======================================  ==============================================================

The event number counts strobes since run start, and the first strobe carries 0. The dead count and dead
causes collect every admission death and every release drop since the previous strobe, go out with the
next strobe's release entry and then clear. A death decided in the same cycle as a strobe counts toward
the following strobe.

Outcomes
--------

The outcome port carries one event per cycle, and a release owns it in its cycle. Admission deaths are
therefore reported from a register one cycle after the admission decision, together with
``sched_merge_resolve_o`` and the tag. A death that meets a release waits in a 32-entry queue and is
reported in the next free cycle, in order. Every waiting death still holds its pin, and the merge starts
no reference without a free pin, so 32 entries cannot overflow.

============================  ===========================  ======================================
Event                         Cycle                        Outcome
============================  ===========================  ======================================
death at admission            admission + 1 or later       late, spacing or full, with the tag
passing release               S - 1                        accepted, with ``sched_ctrl_strobe_o``
dropped release               S - 1                        cause of the failing release check
============================  ===========================  ======================================

Run start
---------

In the cycle where ``run_start_i`` is high the scheduler flushes the pre-stage, the pending queue and
the death queue, suppresses any admission, placement, claim or release of that cycle, and clears last,
the event number, the dead count and the calibration claim. The flushed candidates and reservations get
no outcome event and are reported as flush counts. Candidates that arrive after run start must carry
references of the new time base.

Specials and calibration
------------------------

``sgt_sched_special`` places specials and claims calibrations only while ``cfg_trigger_enable_i`` is
high. It decides placement from registers only: the strobe gap (now + 1 minus the last
strobe slot, saturating at 255 and kept across run start), the pending head or an empty queue, the
claimed calibration slot, ``throttle_sched_special_ok_i`` and the log full flag. A placed special uses
the release path of the cycle. The release log entry has type, slot now + 1, address 0 and length 4, and
the throttle sees ``sched_throttle_special_o`` and ``sched_throttle_strobe_o``.

The claim slot is max(now + CALIB_OFFSET + 8, last strobe + spacing, last + spacing). The first two
form the early bound, registered a cycle ahead as now plus the larger of CALIB_OFFSET + 9 and
spacing + 1 minus the strobe gap. Both leads come from registers, so the late ``now_i`` meets only the
adder. The gap of that cycle misses a strobe fired in it, but such a strobe belongs to the run and last
holds it. Because the gap is kept across run start, a calibration claimed early in a run keeps the
spacing to a strobe of the ended run, which the cleared last no longer shows. Both compares of the early
bound, with the admitted slot plus spacing and with the stored last plus spacing, are made in parallel
and the admission selects one. The calibration is due when its slot's low 24 bits equal now + 2, like a
pending head, and it is released in the following cycle with the release checks. Admission keeps every
reservation at least the spacing away from C, so a physics release and a calibration release never
meet.

``sched_special_calib_slot_o`` shows the claimed slot from the claim cycle on, and
``sched_special_calib_busy_o`` is high from the cycle after the claim until the release cycle.

Flush counts
------------

``sgt_sched_flush`` keeps, per condition and in all, the number of candidates that have left the
condition stage and have had no outcome event yet (12 bits each, cleared at run start). The flush
count of a run start is that open count, plus a candidate leaving the condition stage in that cycle
and minus an outcome reported in it, modulo 2^12.

The unit does not add the two bits itself. The outcome bit depends on ``run_start_i`` through
``release_active``, so the sum would put run start in front of the statistics carry chains. It
reports the parts on ``sched_stats_flush_*`` instead, and each flush counter selects among sums it
has formed from the open count (``ctrl.rst``).

==================================  ==========================================================
Port                                Meaning
==================================  ==========================================================
``sched_stats_flush_o``             ``run_start_i``
``sched_stats_flush_open_o[c]``     open count of condition c (register)
``sched_stats_flush_up_o[c]``       ``cond_sched_valid_i`` and accepted by c
``sched_stats_flush_down_o[c]``     outcome event and accepted by c
``sched_stats_flush_open_all_o``    open count in all (register)
``sched_stats_flush_up_all_o``      ``cond_sched_valid_i``
``sched_stats_flush_down_all_o``    outcome event
==================================  ==========================================================

Checker
-------

``sgt_sched_checker`` is bound to every instance and keeps its own copy of the timeline.

- Admitted slots lie more than 8 cycles ahead of now and at least the spacing after the previous one.
- The last slot is read only while its age is below saturation, it is never older than its age, a
  saturated age stays saturated until the next reservation or placement, and run start clears it.
- Every reservation is released in the cycle before its slot, in order, with its own address, length,
  accepted vector and epoch, and no slot passes without its release.
- Strobes are at least 6 cycles apart, and at least the spacing once the setting has been stable for
  longer than the latency.
- A special is placed only with its request, the lock clear, the emulators admitting it and log space,
  and at least the spacing before the earliest reservation and the claimed calibration.
- A calibration is claimed only when none is in flight, at least CALIB_OFFSET + 8 ahead and at least
  the spacing after the last strobe, also one before a run start, released in the cycle before its
  slot, and no admitted slot lies within the spacing of it.
- At run start the flush counts equal the reservations, the candidates without an outcome and the
  arrival of that cycle, per condition and in all.
- The pending queue never holds more reservations than the queue bound, the death queue never
  overflows, and a release never pops an empty prefetch.
- Every candidate leaves exactly once, by admission or by a death report with its tag, and every
  admission gets exactly one release outcome.
- Event numbers count strobes from 0 after run start, and the dead count and causes match the deaths and
  drops since the previous strobe.
- The record length is 4 plus the sum of the range counts.
- Concurrent assertions on ghost state of the run repeat the formal properties: strobes of a run at
  least the spacing apart and a special or calibration at least the spacing after any strobe,
  admitted slots increasing, each reservation leaving in the cycle before its slot as a strobe or a
  drop, and no admission into a full queue.
