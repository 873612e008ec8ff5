Time-ordered merge
==================

Design
------

The merge (``sgt_merge``) keeps an 8-entry window per source and starts at most one reference
per cycle, in time order. Every entry that the reference source loads into its window is a
reference. Loaded references wait in an 8-entry reference queue, and the oldest one sits in the
next-reference register together with its precomputed bounds per source: ``T + hw``, ``T - hw``
and the discard cutoff (see Discard and frontier). The bounds are added in the cycle the register is
loaded, so every compare in the window logic is a single 48-bit compare against a register.

Each window (``sgt_merge_window``) stores its entries in order, oldest at index 0. In one cycle a
window drops every entry older than the cutoff and appends up to two FIFO heads, or evicts its
oldest entry from a full window with nothing to drop and appends one head. Heads older than the
cutoff are popped without loading (discarded). Other heads are loaded while the window has room,
also beyond ``T + hw``, so that the next references are already loaded when a backlog drains. The
threshold flags are computed when an entry is loaded and recomputed for the whole window when the
source's thresholds change.

Window entries are in time order, because the receiver checks the order of every committed
primitive against the previous one and the committed watermark (a source keeps that promise while its
watermark is invalid). Some entry therefore lies beyond ``T + hw`` exactly when the newest one does,
and the window compares only the newest stamp with ``T + hw``. The newest stamp has its own register,
loaded with the last entry of every load. It is correct whenever the window holds an entry, because
drops and evictions remove the oldest entries first.

A source is ready for the next reference T when any of the following holds:

- the source is disabled;
- it is late and its watermark is invalid or ``T + hw >= W``;
- ``W > T + hw`` and the entries up to ``T + hw`` are loaded (a loaded entry or the first FIFO head
  lies beyond ``T + hw``, the FIFO holds no committed entry, or its first head has not yet shown
  since the FIFO drained at a watermark beyond ``T + hw``);
- the window is full and every entry lies inside ``[T - hw, T + hw]``, unless ``W > T + hw`` and
  the first FIFO head is not valid.

A frame that commits into a drained FIFO clears the empty flag at once, but its first head shows a
few cycles later. Every entry of such a frame lies at or after the watermark at which the FIFO
drained, so the window registers that watermark (``floor_q``) in every cycle whose pops take the
last committed entry and keeps it until the first head shows. A source that was complete for T
therefore stays complete while a later frame settles, and a full window in range is not marked
truncated in those cycles. The drain test compares the commit pointer less the pop pointer, taken
from flops, with the pop count, and the watermark compare starts at two registers. The window
checker asserts in every test that a source stays complete for an unchanged reference while its
watermark is valid, and the merge checker takes the drained watermark into its own rule.

A full window in range decides the source at once while the watermark is invalid or ``W <= T + hw``.
Once ``W > T + hw``, the entry after the window decides whether the source is complete, so the full
window decides only when that entry shows at the first FIFO head. Without a head the source is still
ready when it is complete, that is when the FIFO holds no committed entry or drained at a watermark
beyond ``T + hw``. Otherwise the entry is on its way to the head, and the window waits the few
cycles until it shows. A reference decided in those cycles would set the truncated bit of a source
that turns out to be complete. The window checker asserts in every test that a full window in range
is not ready while ``W > T + hw``, no head is valid, the FIFO is not empty and the source is not
complete.

Readiness is combined over all sources in the cycle it is computed. When all sources are ready,
the pin queue has room, and no setting changed, the reference moves to the start register. The
next cycle drives the coincidence engine directly from the start register and the window
registers, so the window contents seen by the engine are the snapshot for that reference.

Ports
-----

.. list-table::
   :header-rows: 1

   * - Port
     - Meaning
   * - ``merge_fifo_pop_o[s]``
     - Entries popped this cycle (0 to 2), never more than the valid heads
   * - ``merge_fifo_hold_o[s]``, ``merge_fifo_hold_valid_o[s]``
     - Oldest sequence number the FIFO must keep
   * - ``merge_fifo_retire_o``
     - Frontier minus 768 fine steps, for gap retirement
   * - ``merge_horizon_frontier_o``
     - Time of the next reference to be started, never moving back
   * - ``merge_coinc_valid_o``, ``merge_coinc_ref_time_o``, ``merge_coinc_tag_o``
     - Started reference, one cycle after the start decision
   * - ``merge_coinc_window_o[s]``
     - Window entries, valid entries first, in time order and contiguous in sequence
   * - ``merge_coinc_late_o``, ``merge_coinc_truncated_o``
     - Per-source late view and truncation of the started reference
   * - ``fifo_merge_commit_seq_i[s]``
     - Sequence number of the next entry the FIFO will commit
   * - ``horizon_merge_rejoined_i[s]``
     - Rejoin of the source, in the cycle its late state has cleared
   * - ``merge_ctrl_discard_o[s]``
     - Counted discards of late-period entries (0 to 3), and for the reference source its skipped
       references in the cycle of ``merge_ctrl_ref_skipped_o``
   * - ``merge_ctrl_ref_skipped_o``
     - One reference-source entry discarded (a skipped reference) in the previous cycle

The FIFO read side is expected to show the oldest committed unpopped entries on its heads in every
cycle (valid bits as a prefix), and its committed watermark and empty flag must describe the same
commit. A pop takes effect at the clock edge where it is driven.

Pins and hold
-------------

A started reference takes the tail slot of the 32-entry pin queue, and its tag is the slot
number. The slot stores, per source, the sequence number of the oldest window entry at start, or
the next sequence number to pop when the window is empty. Sequence numbers are counted by the
merge from 0 at run start. The three resolve ports set a resolved bit in any order. The queue pops
one resolved slot per cycle at its head, and resolves for slots not in use are ignored.

Each started reference must be resolved exactly once, on one of the three ports. The queue
releases a resolved head slot in the cycle it sees it, so when every reference is resolved within R
cycles of its start, every pin is released within R + 1 cycles. The merge checker asserts the single
resolve and the immediate release in every test. The pin queue's proof of the bound assumes that
every reference resolves within 40 cycles, which the resolving units do not guarantee, so the bound
holds only for such runs. The tag rules are proved with no limit (see the verification notes).

The start decision compares the occupied slots plus the reference in the start register with the 32
slots. A pop takes effect at the clock edge, so a slot popped in cycle r can take a start decided in
cycle r + 1, which reaches the start register and the coincidence ports in cycle r + 2. The interface
counts a start from the start register and states this as fewer than 32 pins held in the cycle before
the start. The condition stage resolves three cycles after the start register, the scheduler when it
reports a death, and the record builder 6 cycles after the last request of a copy at the earliest.
Only the start waits for ``pin_room``, so the windows and the reference queue go on loading while no
slot is free.

The hold is the head slot's range start while the queue is not empty, and otherwise the range start
of the window. Entries already loaded into a window have left the FIFO read pointer, and a later
reference pins them, so the hold must cover them as well. The hold therefore never moves backwards,
and ``merge_fifo_hold_valid_o[s]`` is asserted while the queue or the window of s is not empty.

Truncation and deadlock
-----------------------

A window that is full, has nothing to drop, and needs its next FIFO head (the head is at or before
``T + hw``) evicts its oldest entry. The time of the last evicted entry is kept, and a reference
whose ``T - hw`` is at or before it gets the truncated flag for that source. A start caused by a full
in-range window also sets truncated unless the source is complete without it. The reference
source never evicts the next reference itself. When no reference is loaded, it evicts to load the
next one, so nine or more references inside one half-width start one per cycle.

Discard and frontier
--------------------

The frontier is a register that only moves forward in the modular order of time. While the
next-reference register or the reference queue holds a reference, the frontier takes the time of the
oldest one. Otherwise a candidate is registered from the table below, and one cycle later it replaces
the frontier only if it is later. In a cycle in which the reference-source FIFO shows a valid head,
the frontier keeps its value, because that head is loaded or skipped in the same cycle.

.. list-table::
   :header-rows: 1

   * - Condition, first match
     - Frontier candidate
   * - Reference source late
     - Horizon, none while the horizon is invalid
   * - Reference-source FIFO empty
     - min(reference watermark, horizon)
   * - Otherwise
     - None

When every enabled source is late the horizon is invalid, so the frontier keeps its value.

Spill boundary
--------------

While ``ctrl_merge_boundary_valid_i`` is asserted, the merge holds the first reference at or after
the boundary time B and reports ``merge_ctrl_boundary_reached_o`` when the frontier is at or after B
and no reference started in the previous cycle. ``sgt_ctrl`` switches the decision set when the
report comes and no reference has started in the four cycles before (the coincidence, condition and
admission stages).

The control block sends B two cycles before it opens the boundary and holds it until the boundary
has closed (see the control note). The merge registers B and forms both boundary flags a cycle ahead
into flops: the next reference at or after B, and the frontier at or after B. The reference flag
compares B with the reference that the next-reference register will hold, which is the queue head on
a take. The frontier flag has one compare for each value the frontier can take next (the next
reference, the queue head, the registered candidate and the cleared frontier of run start), and the
frontier update only selects among the results. A jump sets the flag without a compare. The hold,
the report and the jump condition therefore start at flops, and the boundary time input feeds only
its register. The merge checker asserts in every test that, while the boundary is open, the
registered B is stable and both flags equal the direct compares with the next reference and the
frontier.

The frontier also moves up to B when no reference before B can still arrive. That is the case in a
cycle in which the boundary is open, every enabled source is late (in the merge's copy of the
enables), the next-reference register and the reference queue are empty, and the reference-source
FIFO shows no head. With no source enabled the late condition holds trivially. The move loads the
registered B. It takes priority over the candidate of the table above and is made only when B is
after the frontier or the frontier is not yet valid. A head below B that shows up later is skipped
against the frontier. A late source that rejoins with a watermark below B holds the references from B
on until its watermark has passed them, and the frontier stays at B meanwhile. The frontier reaches
B one cycle after the condition, the report follows in that cycle, and with the control block's
four-cycle drain this gives the switch cycle max(s, D, P + 3) + 2 of the specification (spill start
s, last late declaration D, last start P). The decision bench checks that cycle in
``boundary_late``, ``boundary_late_last``, ``boundary_late_wait`` and ``boundary_none``, with the
bench in place of the control block.

The jump moves ``merge_fifo_retire_o``, the outbound watermark of the Local build and the
statistics bank in the same way as any frontier move. The discard cutoff without a loaded reference
follows one cycle later.

With a reference loaded, the discard cutoff of source s is T less its cutoff half-width. Without one,
it is the frontier less that half-width, registered one cycle after the frontier. The cutoff
half-width is ``hwmax_s``, except that a source other than the reference source is cut at its
``hw_s`` while it is late. No reference that can still start lies below the frontier, so no entry
that such a reference needs under the HALF_WIDTH in force is discarded. A reference decided under a
wider HALF_WIDTH after a switch can lack the entries that a late source dropped between
``T - hwmax_s`` and ``T - hw_s``, as the interface states.

The narrower cutoff keeps the window of a late source free of entries older than the window of the
next reference. Those entries are not evicted while the source is late (Late discard count), so with
the cutoff at ``hwmax_s`` they could fill the window and hold every start until the rejoin once the
watermark had passed ``T + hw``.

The cutoff half-width is registered per source (``cut_width_q``) from the late flag and the copies
of the cycle before, and the cutoff is loaded again in the cycle in which the register of any source
changes (``cut_change_q``). The late flag rises in the cycle after the declaration, so a source
declared late is cut at ``hw_s`` from the third cycle after the declaration, and at ``hwmax_s``
again from the second cycle after its late state ends. The next cutoff is formed as three
differences from registers (the queue head, the held reference and the frontier, each less the
cutoff half-width), and the take and the next reference valid flag select among them last, so the
late flag stays off the window compares. The merge checker asserts the cutoff outside the cycles of
a settings change, with its half-width taken from the late flag two cycles before. The window
checker asserts that a late source other than the reference source, from the second cycle of its
late state on, drops every entry older than ``T - hw`` and loads no head below it, in every cycle
with a valid cutoff, a held reference and no catch-up. The task ``merge_cut_late`` checks the cutoff
of both kinds of source at the whole merge for 12 cycles from reset, with free late flags and
settings.

A reference-source head with a time below the frontier is never loaded. This happens when a late
reference source commits primitives older than the horizon, and other sources may already have
discarded entries in their windows. Such a head is discarded and counted as a skipped reference.
Every loaded reference therefore lies at or after the frontier. The reference source discards at
most one entry per cycle, and each discarded entry gives one ``merge_ctrl_ref_skipped_o`` pulse and
also counts as a discard in the same cycle. Entries already in the reference-source window are
dropped with the cutoff of the other sources, because they may lie in the window of the next
reference.

Late discard count
------------------

The counter of entries discarded counts the entries of a late period below the highest cutoff of
that period (see the interface). Each window keeps this count with the following parts.

- Entries leave a window of another source from the front, in sequence order, by drops, discards and
  evictions. At the declaration the window takes the number of entries in front of the first entry
  of the period, the FIFO's commit pointer of the cycle before minus the front sequence number, and
  counts removals off it. Every later removal is an entry of the period.
- While the source is late, and in the rejoin cycle, every drop and discard of a period entry is
  counted. The window also registers the highest valid cutoff of these cycles. The frontier only
  moves forward, so with fixed half-widths that is the cutoff of the rejoin cycle, and every entry
  removed while late lies below it.
- An entry of the period is not evicted while the source is late, because its count is decided only
  at the end of the period. The source is cut at ``T - hw`` meanwhile, so a full window holds only
  entries from the window of the next reference on. It either lies in range or reaches beyond
  ``T + hw``, and in both cases decides the source without an eviction. The hold therefore lasts at
  most until the third cycle after the declaration, when the narrower cutoff applies.
- From the cycle after the rejoin on, the window drops and discards against the highest cutoff of
  the period in place of its own cutoff, and counts every period entry it removes, until a cycle
  with that cutoff applied shows a head at or above it, or no committed head, or every entry of the
  period has left. In the rejoin cycle the window takes the number of entries in front of the end of
  the period (the commit pointer of the cycle before minus the front sequence number) and counts
  removals off it as well, so an entry committed after the rejoin is removed without a count. The
  catch-up cutoff can lie above the merge's cutoff at ``hwmax`` after the rejoin, by at most
  ``hwmax - hw``, and a half-width raised after the rejoin lowers the merge's cutoff but not the
  catch-up cutoff, because the count keeps the cutoff C of the period. The window checker therefore
  bounds the catch-up cutoff by the highest cutoff since the declaration. Entries behind the end of
  the period (window positions and heads at or past that count) drop against the lower of C and the
  merge's cutoff, so that an entry committed after the rejoin stays for the references decided
  under the wider half-width, and the window checker asserts that such an entry leaves only below
  the merge's cutoff. Entries are in time order, so the drops remain a run from the front
  and the counts stay in sequence order. The select of each position and head is made from
  registers alone, with no cutoff compare and no late flag of the cycle, and a head keeps one select
  after its two compares, with one gate on its data inputs. From the cycle after a later period is
  declared, while it is late and while it waits, every entry keeps C, since the entries behind the
  first period's end are then the later period's. The catch-up ends after the entries below it have left, which takes
  a cycle or two unless a backlog of old entries waits in the FIFO.
- The reference source counts each skipped reference instead, and its loaded entries, which are
  references, are never counted. A skip goes straight to the count output without the registered
  bounds and the backlog, so that 0x28 and 0x1840 take it in the same cycle and a spill end or a run
  start never splits the two.

The count of a cycle can reach ten (eight drops and two discards). The catch-up and the late period
each register the removals in front of their entries and in front of their end, and the next cycle
forms the count from the differences, so the removal compares end at flops and the adds start at
them. The count is then added to a small backlog that drains three per cycle, so each count reaches the statistics within a few
cycles. At most two entries are popped per cycle, so the backlog stays at twelve or less, which the
window checker asserts. A run start clears the backlog and the period, and in its cycle the window
hands the backlog and the count formed from the removals of the cycle before to the statistics as
one count (``discard_flush_o``, at most 22). The merge registers it beside the drained count, and
the discard counter adds it to its bank in the latch cycle. The bank therefore holds every discard
made before the run start from the cycle after the latch on.

Each window keeps its own copy of the merge's cutoff register (``cutoff_q``), loaded from the same
next value through ``cutoff_load_i`` and ``cutoff_next_i``. A second register (``window_cutoff_q``)
holds the cutoff that applies to the entries, with the catch-up select already made. The entry
compares and the drop count therefore start at flops, and the rejoin pulse, the reference select
and the cutoff select of the merge stay off them. The heads are compared with both the head cutoff
of the merge and the entry cutoff, and the registered catch-up flag selects the result. The window
checker asserts in every cycle that the entry cutoff register holds the catch-up cutoff during a
catch-up and the copy otherwise.

If a source is declared late again while the catch-up of its previous rejoin is still running, the
catch-up goes on with its own cutoff and entry count and the new period starts its own, and a removal
is counted by whichever of the two holds the entry. When the
new period rejoins before that catch-up has ended, its entries lie behind those still being
counted, so it waits. Its entry count and cutoff stay in the registers of the late period, and a
flag starts its catch-up in the cycle after the running one ends. Its entries removed while it waits
are counted against the end taken at its rejoin. A third declaration before then
overwrites those registers, so the waiting period counts nothing, as the interface states. ``top
late_discard_second_rejoin`` covers the wait, and ``top late_discard_third_declaration`` the third
declaration.

Settings and run start
----------------------

The merge works from its own registered copies of the enables, half-widths, maximum half-widths and
thresholds, so it sees every change of the decision set one cycle after ``sgt_ctrl`` applies it. A
change of any copied half-width, maximum half-width or threshold sets a change flag in the cycle the
copies change. Starts are blocked in that cycle and the cycle after, while the window flags and the
bounds of the next reference are recomputed from the copies. Run start clears the windows, the
reference queue, the next-reference and start registers, the pins, the sequence counters and the
frontier. Watermarks and horizon seen in the cycle of run start belong to the previous run and are not
used. Until the frontier is set again, no head is skipped and no source discards. The reference
source select must be stable during a run.

The reference source is selected through a registered one-hot decode of ``cfg_ref_source_i``, so
the select paths start at a flop with an AND-OR and not at the 4-bit port. The decode follows the
setting one cycle late. REF_SOURCE is a static setting, written only while the run is stopped, and a
new source is meant for the next run. The merge still holds references, windows and a frontier of the
old source until the run start clears them. In the run-start cycle every use of the select is
overridden by the clear. In the cycle after it, the FIFOs are empty with invalid watermarks and no
source is late, so every source looks the same to the select. A write in the run-start cycle itself
is decoded by the second cycle of the run, before any source can show a head, so the extra cycle
is never seen at the ports of a run.

The window control has a second register of the same decode (``window_reference_n_q``), loaded from
the same compares in the same cycle. It drives the reference input of each ``sgt_merge_window``, the
head cutoff mux between the frontier and the window cutoff, and the need-head term. The first
register (``ref_select_q``) keeps the wide reference muxes (watermark, load, load entry, discard) with
a few hundred loads, and its buffer tree would otherwise sit in front of the window pop path. The
second register holds the complement, because synthesis merges flops with identical inputs and the
slang front end does not pass a keep attribute on to the flop. The merge checker asserts that the two
registers are complements in every cycle out of reset.

The lag of one cycle is safe for these reasons:

- Every decision in the merge (loads, discards, readiness and the bounds) uses the copies, so the
  merge behaves as if the commit had come one cycle later, and the two blocked cycles follow the
  copies.
- At the spill boundary the hold on references at or after the boundary lasts one cycle past the
  switch of ``ctrl_merge_boundary_valid_i``. The first such reference therefore starts with the new
  set, as before, and one cycle later.
- The maximum half-width from ``sgt_ctrl`` is never below the active half-width, and the copies
  are taken in the same cycle, so the discard cutoff never lies above ``T - hw``. The cutoff
  half-width follows the copies one cycle later, while the settings change still holds the cutoff
  invalid.
- A COMMIT while stopped or a run stop with a commit unfinished switches the set without a
  boundary. A reference started just before such a switch already met the new set in the
  coincidence engine, and the lag moves that case by one cycle.

Timing
------

Every time compare of the window (``stamp_after``) is one magnitude compare of the low 47 bits,
whose direction is chosen by the top bits of the two times. It gives the result of ``time_after``
without the 48-bit difference and its zero test. The entry compares start at the entry registers and
the entry cutoff register, so the drop count and the drop shift come from flops. The room before an
eviction also comes from registers, because an eviction needs a full window without drops and always
makes exactly one place. The cutoff compare of the first head is therefore the last select of the
discard, the load and ``merge_fifo_pop_o``, and the eviction picks between the two shifted windows
at the end of the update. The FIFO should still use the pop count in a short path.

The reference queue keeps its empty flag in a register (``queue_empty_q``) next to the two pointers.
A load always leaves an entry behind, because a take needs an entry that was already there, so the
queue becomes empty only in a cycle without a load that found it empty or took its single entry. The
pointer difference now feeds only that single-entry term, and the queue pointers no longer reach the
take, the frontier, the window control, the pops or the queue writes behind them. The cutoff valid
flag of the windows is a register too (``window_cutoff_valid_q``), loaded from the next values of
its terms: the settings change, the next reference valid flag and, without a reference, the
frontier flag and the next empty flag. It replaces the registered frontier flag of the previous
form. Every control input of a window that feeds the discard and the pop is then a flop or one gate
after flops. The merge checker asserts in every test that the empty flag equals a zero pointer
difference and that the cutoff valid flag equals its terms of the present cycle. Group 3 of
``merge_props.sv`` holds the same two invariants for the induction of ``merge.sby``.

We first also gave the queue writes a one-hot copy of the write slot. It removed no further path,
because the registered empty flag already takes the write pointer out of the load cone, and its
stamp and sequence writes added about 3,000 square micrometres to the logic that ABC maps. At two
sources that moved the mapped area over 317,520, the step of the Liberty wire-load table from the
50k to the 100k model, and ABC then buffered the whole unit (86,481 cells against 52,740), so the
binary write slot was kept.

The settings inputs only feed the copies and the change flags, so they stay off the paths to the
discard, the pops and the start. The boundary flags start at flops (Spill boundary). The minimum of
the reference watermark and the horizon is taken from registered copies of both, so its compare
starts at flops and the candidate still sees the values of the cycle before. The frontier register
is fed by one compare of the registered candidate against the frontier and a mux, and loaded
references take it without a compare.

With ``make unit_sta UNIT=sgt_merge UNIT_PARAMS=NUM_SOURCES=1`` the worst path of the merge at one
source runs from the entry cutoff register of the window to ``merge_fifo_pop_o``, at +3.584 ns,
and at two sources from ``fifo_merge_head_i`` into the entry cutoff register of a window, at
+3.362 ns. The registered empty flag and cutoff valid flag moved these paths
(reported with ``find_timing_paths`` on the netlist and constraints of each run, at two sources and
one source):

==========================================================  ===================  ===================
Worst path, two sources / one source                        Before               After
==========================================================  ===================  ===================
queue write pointer into the queue stamps                   +5.666 / +5.622 ns   +8.455 / +8.314 ns
queue pointers into ``merge_fifo_pop_o``                    +4.934 / +4.851 ns   no path
any start into ``merge_fifo_pop_o``                         +3.393 / +3.357 ns   +3.428 / +3.549 ns
==========================================================  ===================  ===================

The pop now starts at the entry cutoff register of the window (through the drop count and the room)
or at ``fifo_merge_head_i`` (through the head compare).

The registered boundary compares and the registered copies of the watermark and the horizon moved
these port paths:

=================================================  ==========  ==========
Worst path at one source                           Before      After
=================================================  ==========  ==========
from ``ctrl_merge_boundary_time_i``                +1.540 ns   +8.030 ns
into ``merge_ctrl_boundary_reached_o``             +1.540 ns   +6.076 ns
from ``horizon_merge_time_i``                      +2.678 ns   +7.740 ns
=================================================  ==========  ==========

Before the change, the first two rows were one path from the boundary time input through the
frontier compare to the report. The boundary time input now ends at its register, the report path
starts at ``ctrl_merge_boundary_valid_i``, and the horizon path ends at the candidate register. The
after figures were reported from and to these ports with ``report_checks`` on the netlist and
constraints of that run. The merge at 16 sources has not been timed since the registered cutoffs
and boundary compares.

We proved the registered boundary compares and the registered low watermark equivalent to the
previous merge with ``dv/formal/equiv/run_boundary_equiv.sh``. The script takes both versions of
``sgt_merge`` and ``sgt_ctrl`` from fixed commits of git, and the retimed merge there still has the
window before its registered entry cutoff. The present merge, which has both changes, is therefore
not itself compared, and each change was proved against its own parent. In ``merge_boundary.sby``
both merges sit behind one model of the boundary outputs of the control block, the previous merge
fed with the held boundary time and the retimed one with the next-cycle time. Every input is free,
reset included, both start in the reset state, and no assumption is made. Every output and every
register of the same name in both designs is asserted equal, and k-induction at depth 4 proves this
with one source (100 s) and with two (297 s), on a machine shared with two layouts (load average 10
to 12). Sixteen sources were not run. ``ctrl_boundary.sby`` binds the same model into the real
``sgt_ctrl`` (two sources), driven by its boundary start, decision switch and next time, and proves
at depth 4 that the model's state and the boundary outputs match those of the block, for the
previous and for the retimed output. Three tasks are expected to fail and do: the retimed merge
behind the previous control timing, the retimed merge with the reference flag not reloaded on a
queue take, and the retimed control block against the previous output. The proofs stay out of ``make
formal`` because they hold only against that one previous version.

Area
----

The window compares the newest stamp with ``T + hw`` in place of one compare per entry, which removes
seven 48-bit compares from every window. The cutoff compares stay one per entry, because a single
cycle can drop any number of entries, and a narrow compare against the cutoff would need a bound on
the distance of an entry from the reference that a long silence of every source can break.

The threshold flags are formed on the eight stored entries and the two heads ahead of the shift,
twenty 16-bit compares per window, so that the shift moves finished entries and adds no compare to
the entry path. Flags formed only for the heads would need the stored entries re-evaluated in the
two blocked cycles after a threshold change, and the stale flags would have to follow entries that
shift in those cycles, so the saving does not pay for the control.

=======================================================  =====================  ===========
``make unit_sta UNIT=sgt_merge_window``                  Cells (area)           Worst slack
=======================================================  =====================  ===========
one compare per entry against ``T + hw``                 22,236 (224,192)       +1.103 ns
newest-stamp compare                                     19,415 (201,319)       +1.112 ns
with the late discard count                              20,993 (219,814)       +0.887 ns
registered entry cutoff and shortened pop path           15,016 (174,223)       +3.393 ns
drained watermark and end of the late period             15,973 (184,214)       +3.461 ns
=======================================================  =====================  ===========

=======================================================  =====================  ===========
``make unit_sta UNIT=sgt_merge``                         Cells (area)           Worst slack
=======================================================  =====================  ===========
16 sources, before the window copy of the select         711,847 (6,919,870)    +1.094 ns
16 sources, with that copy and the late discard count    not recorded           +1.239 ns
two sources, before the registered empty flag            52,740 (657,992)       +3.151 ns
one source, before the registered empty flag             27,661 (341,242)       +3.111 ns
two sources, before the drained watermark                52,490 (647,342)       +3.289 ns
one source, before the drained watermark                 27,534 (345,043)       +3.299 ns
two sources (``UNIT_PARAMS=NUM_SOURCES=2``), present     89,718 (1,147,251)     +3.362 ns
one source (``UNIT_PARAMS=NUM_SOURCES=1``), present      32,254 (400,322)       +3.584 ns
=======================================================  =====================  ===========

The rows marked present, and the last row of the window table, are the present RTL. The drained
watermark and the end counts add about 10,000 square micrometres per window, which moves the merge
at two sources past the step of the wire-load table (see Timing), so its cell count and area grow
far more than the logic does. Area is in
square micrometres at the slow corner.
Every path of the present window from an input port has +3.55 ns or more. With the one-hot
reference select, no reported path of ``sgt_merge`` at 16 sources started at ``cfg_ref_source_i``.

A SymbiYosys miter of ``sgt_merge`` at two sources, before and after the registered entry cutoff,
was proved equal at every port by k-induction. Its configuration is not kept in the repository.
The registered empty flag and cutoff valid flag were proved the same way at one and at two sources,
by k-induction at depth 4 against the merge before the change. Every output, every register of the
same name and the two flags against the terms they replace are asserted equal. The miter assumes
that the reference queue holds at most eight references, which ``merge.sby`` proves (group 6) and
the merge checker asserts, because a wrapped pointer difference is a state the flag does not follow.
Its configuration is not kept in the repository either.
``eqy`` could not prove the change, because the registers move by a cycle.

The newest-stamp compare is proved in two tasks of ``merge_window_compare.sby`` by ``make formal``.
The task ``newest`` proves by induction that the newest-stamp register equals
the stamp of the last valid entry whenever the window holds one, and that valid entries form a prefix
of the count, for any input sequence. The task ``beyond`` proves at the full 48 bits that the OR of
the old per-entry compares equals the newest-entry compare, for valid entries in time order that lie
with ``T + hw`` in one range of 2^47 fine steps. The interface specification keeps every compared
time within that range of the modular comparison, and the checker asserts the time order of the
window entries in every simulation.
