Register port and statistics
============================

The register port (``sgt_ctrl``) decodes one APB4 access in three cycles: capture, decode and
response. The decode is one registered step, and counter reads go through the registered read port of
``sgt_stats``, whose data arrives in the response cycle. The source and condition registers sit in
``sgt_ctrl_decision`` and the throttle and special registers in ``sgt_ctrl_rt``, both behind the same
decode.

Settings
--------

Every decision setting has a shadow and an active copy. We keep three apply strobes:

============== ===============================================================================
Strobe         Moves shadow to active for
============== ===============================================================================
realtime       throttle, emulator and special settings, RECORD_MARKS
decision       source settings, conditions, prescalers, LATENCY, SPACING
apply all      both, for a COMMIT while stopped and for a run stop with a commit unfinished
============== ===============================================================================

The realtime strobe fires at a spill start with a commit pending, and it opens the boundary with
B = now. While the boundary is open the merge holds every reference with T >= {B, 0}, and the decision
strobe fires when the merge reports that its frontier has reached {B, 0} and no reference has started in
the last four cycles (merge start to admission is four cycles, with no stall after the merge). While
every enabled source is late, the merge moves its frontier up to {B, 0} once no earlier reference is
waiting, so the report also comes then (see the merge note). The
merge sees the new decision set one cycle after the switch (see the merge note) and recomputes the
bounds of the held reference before it starts it.

The boundary time output (``ctrl_merge_boundary_time_o``) carries {B, 0} while the boundary is
open. In the spill-start cycle that opens it, the output carries the present time, which becomes B.
In every other cycle it carries the time of the next cycle (the preset in the cycle of run start),
which would be B if the spill started then. The merge registers the output and forms its boundary
compares a cycle ahead of use, so it needs B two cycles before the boundary opens and a steady value
while the boundary is open.

The maximum half-width per source (the larger of the shadow and active HALF_WIDTH) is a register.
It is loaded from the next values of both copies, so it equals the maximum of the two registers in
every cycle and no compare sits between the register port and the merge.

The spill start and stop come from the special trigger generator (``sgt_special``), or in the Local
build from its spill state alone (``sgt_special_spill``).

Local build
-----------

``LOCAL_BUILD`` removes what the Local build leaves unmapped, flops included:

- LATENCY, SPACING and RECORD_MARKS. Their active values are the reset values, which nothing reads.
- The throttle and special registers except SPILL_MODE, SPILL_PERIOD and SPILL_LENGTH, which
  ``sgt_ctrl_rt`` keeps in a set of their own.
- The strobe and record counters and the dead counters of the scheduler causes, in the outcome and
  condition counters alike. Only inhibit and full remain.
- The special trigger counters. They stay mapped as in the Central build and read 0.

The sources 8 to 15 drop out with ``NUM_SOURCES``. The Local statistics unit keeps 175 counters
(about 11k flops) where the Central build keeps 482.

Statistics
----------

Each counter is a ``sgt_stats_counter``: a live and a bank register. The outcome and condition
counters give each register its own saturating adder, so one outcome per cycle, a release outcome and
the flush counts are all taken in the same cycle. Both sets are flops (about 480 pairs of 32-bit
registers). A latch copies live to bank in one cycle, which a single-port RAM could not do.

The flush counters (the global one and one per condition) take their flush step on a port of their
own (``FLUSH_STEPS`` of ``sgt_stats_counter``). The step is not the flush count itself but the open
count of ``sgt_sched_flush`` (a register) with the arrival and outcome bits of the cycle, all of
candidates of the live epoch:

=====================================  =================================================================
Port of ``sgt_stats``                  Meaning
=====================================  =================================================================
``sched_stats_flush_i``                run start in the Central build, 0 in the Local build
``sched_stats_flush_open_i[c]``        open candidates accepted by c (12 bits, register)
``sched_stats_flush_up_i[c]``          a candidate accepted by c leaves the condition stage
``sched_stats_flush_down_i[c]``        an outcome event of a candidate accepted by c
``sched_stats_flush_open_all_i``       open candidates, in all (12 bits, register)
``sched_stats_flush_up_all_i``         a candidate leaves the condition stage
``sched_stats_flush_down_all_i``       an outcome event
=====================================  =================================================================

The flush count is open + up - down, modulo 2^12. The counter forms the open count plus one and
minus one (12 bits, wrapping as the register of the flush unit does) and three saturated sums of the
live count with the open count and with each of them. All of them start from registers. The up and
down bits and the flush flag then only select among settled sums, and in a latch cycle with a flush
the bank takes the selected sum in place of the live count plus the bank step. The result is the
saturated sum of the live count and the flush count in every case, which the
``stats_counter_saturation_flush`` proof checks against a plain 33-bit reference. A first version
added the -1 through a carry-save stage into a 33-bit ripple, which was slower than the 12-bit
increments ahead of the existing saturating adder (+1.905 against +4.493 ns of slow slack in
``make unit_sta UNIT=sgt_stats_conditions``, both from the open count port with its 2 ns delay). The present form maps to 20,475 cells.

Before this, the flush unit added up and down itself. Down depends on run start inside the
scheduler, so run start (93 loads at the control flop) and the 12-bit add sat in front of every flush
carry chain (3.151 ns of slow slack in the whole-build report, 3.208 ns for the global counter).
An earlier version had the flush count replace the bank step ahead of a single adder on the
latch-selected base, which put run start in front of the carry chain as well.

With ``make unit_sta``, that earlier change took ``sgt_stats_conditions`` from 19,590 to 20,149 cells
and from +4.503 to +4.980 ns of slow setup slack, and ``sgt_stats`` at the parameters of its layout
row from 23,608 to 24,199 cells and from +3.135 to +3.930 ns. Timed again with a scratch OpenROAD
script that is not in the repository, the worst path from ``run_start_i`` into a bank register of
``sgt_stats`` went from +4.646 to +6.557 ns.

A reference is of the live epoch from the last spill end on, of the bank epoch before it, and lost
before the spill end ahead of that (``epoch_class_t``, bits ended and lost). The condition stage
output compares T with both spill-end times, and only while a reference older than the last end can
still arrive, that is until the drain after the frontier has passed it. So the modular compares never
see times further apart than the merge lag. The live steps take only the first compare, and the
second reaches only the bank steps, so the path from ``cond_stats_ref_time_i`` keeps one compare.

The scheduler keeps the epochs in ``sgt_sched_flush`` without carrying them in the candidate or the
pending entry. The admission stage holds the epoch of its candidate. The release queue and the death
queue keep their candidates in reference order, so each holds its lost candidates first, then those
of the bank, then the live ones. Each queue keeps three counts from its head (all, ended, lost), and a
spill end copies all into ended and ended into lost. The epoch of an outcome is then two zero tests
of registers, and the bank is ready once no candidate of the bank epoch is left in the stage or the
queues. This is exact for any number of spill ends in the life of a candidate, at six 12-bit counters
and two bits, and ``sched_flush_epochs`` proves it against a ghost of every candidate's epoch. A wider tag would need an open count per value and would still run out when spill ends
come closer together than L. The open counts of the flush unit count only the live epoch and restart
at every spill end, so a run start adds to its bank exactly the flushes of its own references.

=====================  ======================================================================
Limit                  Reason
=====================  ======================================================================
reference order        the outcome queues class candidates by position (asserted by the
                       scheduler checker)
drain of 8 cycles      frontier past the spill end to the last old reference at the condition stage
=====================  ======================================================================

The live arrival bit of the flush unit comes from the first epoch compare and selects the flush sums
of the 17 flush counters at run start, next to the live steps it already drove. This path has not
been timed.

Area of the bank
----------------

The 482 counters of the Central build cost about 31k flops, and most of the logic is per counter. We
keep it small in three ways:

- A step is added in its own low bits (one bit for most counters, four for the committed primitives,
  two for the discards and twelve for a flush count), and the carry ripples through the rest of the
  32 bits. A carry out of the top sets the counter to 2^32 - 1. An add operator maps to a prefix adder
  for every counter, while the ripple fits in the cycle with room to spare.
- Only the outcome and condition counters (239) and the discard counters (one per source) keep a
  second adder. A discard counter takes the counts that a run start hands over from the merge windows
  (six bits) on its flush port, whose sum starts from the live register and is selected by the latch.
  The other source counters and the skipped, strobe, record and special counters are built with
  ``BANK_STEPS = 0``, and their bank is a plain register loaded at the latch.
- The counters sit in groups of their own modules: ``sgt_stats_sources`` (eleven counters for each
  of four sources), ``sgt_stats_conditions`` (fourteen counters for each of two conditions) and
  ``sgt_stats_specials`` (64 counters). Each group selects the addressed counter from the low
  offset bits, and the read port of ``sgt_stats`` selects among the group outputs. The event
  decode, the epochs, the bank flags and the outcome, skipped, strobe and record counters stay in
  ``sgt_stats``.

The register behaviour is unchanged: the same read data in the same cycle, the same ready and
overwritten flags, and every latch in the same cycle. The proof ``stats_counter`` shows saturation
at 2^32 - 1 without bound at full width for every step width in use.

The sizes below are from ``make unit_sta UNIT=<module>`` (Yosys and ABC with the slow Liberty, timed
after buffering with 2 ns port delays). The cell counts include the buffers that ABC inserts, which
the flow removes at global placement, so the count without them is given as well. The first row is the
unit before the ripple adders and the groups, mapped whole. ``sgt_stats`` alone was mapped the same
way with its three group modules as black boxes, which leaves out its timing.

===========================  =========  =======  ===============  ===========
Module                       Instances  Cells    Without buffers  Worst slack
===========================  =========  =======  ===============  ===========
``sgt_stats`` before, whole  1          560,772  267,066          +3.672 ns
``sgt_stats`` after, whole   1          438,316  203,469          +1.043 ns
``sgt_stats`` alone          1          11,936   11,058           not timed
``sgt_stats_sources``        4          19,739   18,011           +4.831 ns
``sgt_stats_conditions``     4          37,845   29,062           +2.311 ns
``sgt_stats_specials``       1          25,071   22,404           +4.960 ns
===========================  =========  =======  ===============  ===========

The flop count stays at 30,975. Mapped whole, the unit lost a quarter of its logic (267,066 to
203,469 cells without buffers, 5.99 to 5.06 mm2). The four condition groups, whose counters keep two
adders, hold about half of what is left (4 x 29,062 cells without buffers when mapped alone). The
table gives the groups as they were at the end of the area work, with four conditions each.

Selecting the bank increment after both carry chains took a group of four conditions to 44,054
cells, above the 40,000 cells that a unit laid out alone may have. The condition counters are
therefore split into eight groups of two conditions (``COND_GROUP`` of ``sgt_stats`` and the
default of ``GROUP_CONDITIONS``). Condition c sits in group c / 2 at index c mod 2, which are
offset bits 9:7 and bit 6 of its counter address. The read port selects among eight group outputs
instead of four, in the same cycle and ahead of the same output register, so the read data still
comes one cycle after the address.

============================  ==========  ======  ===============  ===========
``sgt_stats_conditions``      Conditions  Cells   Without buffers  Setup, slow
============================  ==========  ======  ===============  ===========
before the split              4           44,054  34,414           +4.494 ns
after the split               2           19,590  17,119           +4.503 ns
============================  ==========  ======  ===============  ===========

Cells and the slow setup slack are from ``make unit_sta UNIT=sgt_stats_conditions``, and the count
without buffers leaves out the buffers that its timing step removes first (9,640 and 2,471). The
fast corner was not timed for these netlists. The logic halves with the conditions, while the buffers of ABC's fanout repair drop
to about a quarter, so a group of two is less than half a group of four.

Mapped whole with ``make unit_sta UNIT=sgt_stats``, the unit has 516,872 cells (242,610 without
buffers) and +2.612 ns of slow setup slack with eight groups, against 518,704 cells (243,203) and
+2.410 ns with four. Its worst path still starts at ``cond_stats_ref_time_i`` and ends after the
carry ripple of a counter stepped at the condition stage. The sources and specials groups map to
19,864 and 26,946 cells on the same RTL, so every counter group of ``sgt_stats`` is below 40,000
cells mapped alone, buffers included.

A corner script kept outside the repository reported -13.4 ns on a path from ``run_start_i`` for
this netlist with 0 ns port delays. We timed the netlist that ``make unit_sta UNIT=sgt_stats``
writes (``build/unit_sta/sgt_stats/netlist.v``) again with scratch
OpenROAD scripts, also kept out of the repository, at the slow corner with the clock, uncertainty
and Liberty files of ``syn/unit_sta.sh``. Slacks are in ns, and the last column is the most loads
on one net of the worst path from ``run_start_i``. Of these figures only the worst slack at 2 ns
(+2.612 ns) comes from a make target, and the others cannot be repeated from the repository.

===========================================  ===========  ====================  ======  ======
Setup                                        Worst        From ``run_start_i``  Stages  Loads
===========================================  ===========  ====================  ======  ======
as mapped, ABC's buffers, 0 ns               -795.897     -5.221                143     6
as mapped, 0 ns, ``1k`` wire load            -1,408.731   -7.495                143     6
ABC's buffers removed, no repair, 0 ns       -10,367.881  -10,367.881           5       12,055
ABC's buffers kept, ``repair_design``, 0 ns  -5.101       -5.101                143     6
the same with the ``1k`` wire load           -9.913       -9.913                143     6
as ``make unit_sta``, 2 ns                   +2.612       +3.480                39      8
as ``make unit_sta``, 0 ns                   +4.196       +5.480                39      8
===========================================  ===========  ====================  ======  ======

None of these setups gives -13.4 ns exactly, but every negative figure from ``run_start_i`` comes
from the buffering of ``latch``, the OR of ``run_start_i`` and ``ctrl_stats_spill_stop_i`` that
latches the outcome and condition counters. Its inverted net has 12,055 loads once ABC's buffers
are removed, and ABC buffers it as a chain of 140 buffers with two loads each, which takes about
15 ns. The chain is the worst path of the unit once the nets that ABC left on one gate are repaired
(the as-mapped worst is a nor2 cell that drives the 8,584 loads of the source counters' link latch).
With the buffer tree of ``make unit_sta``, the path from ``run_start_i`` has no net above 8 loads
and meets setup with 5.480 ns to spare at 0 ns port delays, so we take the -13.4 ns to be a figure
of the same kind, an artefact of how the mapped netlist was buffered and not a logic path of the
unit. At the fast corner (the Liberty files of ``syn/sta.tcl``) the as-mapped path from
``run_start_i`` meets setup (+3.621 ns), and the ``make unit_sta`` netlist has +7.691 ns at 0 ns
port delays.

The whole build does not have the path. In the fifth Central synthesis (``make synth``, timed as
mapped with the flow's own buffering) the worst path from the registered run start has +5.838 ns at
the slow corner, and the widest net on it drives 92 loads. The Local build gives +6.156 ns and 45
loads.

The layout of the statistics unit at two sources without condition and special counters
(``make pnr PNR_UNITS=sgt_stats``) has its worst slow setup path from ``run_start_i`` into a bank
register of the global counters, at +0.472 ns after routing, with the 2 ns input delay of the port.

The ripple costs slack. The worst path of the whole unit now starts at ``cond_stats_ref_time_i``,
goes through the 48-bit epoch compare and the fanout of its result to the counters stepped at the
condition stage, and ends after the carry ripple of one of them, at +1.043 ns against +3.672 ns
before.

Two parameters of ``sgt_stats`` leave counter groups out, so that the unit can be laid out alone
at a size below 40,000 cells (``layout.rst``, Units). Both builds keep them at their defaults.

========================  ==================  ================================================
Parameter                 Default             Counters kept
========================  ==================  ================================================
``COUNTED_CONDITIONS``    ``NUM_CONDITIONS``  the condition groups of the first conditions,
                                              0 to 16 in steps of two (``COND_GROUP``)
``SPECIAL_COUNTERS``      1                   the special trigger counters when 1
========================  ==================  ================================================

A counter that is left out keeps its address, sets the hit flag and reads 0, as the special
counters of the Local build do. Elaboration stops with an error for a count of conditions that is
odd or above ``NUM_CONDITIONS``.

We looked at a ping-pong organisation, with two register sets per counter and a select bit that
flips at the latch. It saves the copy from live to bank, but not an adder: an outcome of the ended
epoch and one of the current epoch can arrive in the same cycle, so each set still needs its own
adder. The idle set must also be cleared before its first step, which needs either a clear in the
latch cycle (the mux we have now) or a valid bit per counter. The flop count stays the same, so we
keep the copy. A real saving would need the late outcomes of the ended epoch in narrow side counters
that are folded into the bank by one shared adder before the bank is ready.

We also tried one adder shared by the live and the bank register of a counter, with a mux that picks
the base. Mapped alone, before the later changes to the increments, a counter with bank steps took
496 cells that way against 477 with two adders, because the mux costs as much as the adder it saves.
A later shared incrementer, which relied on a counter stepping only one of its counts outside the
latch, saved cells but put the late outcome step in front of the carry chain (``layout.rst``,
Synthesized size), so it was taken out again. Each register keeps its own increment, and the bank's
increment is selected after both carry chains, at 546 cells per counter mapped alone. Side counters
folded in by a shared adder would move the cycle in which the bank becomes ready, which the
interface specification fixes, so we did not build them.
