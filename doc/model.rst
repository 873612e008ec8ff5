Watermark protocol model
========================

The watermark protocol between the receivers, the horizon and the merge is model-checked with Rumur
(``dv/formal/watermark.m``). The model has three sources, the reference source and two others. Each
source sends whole frames, and every word of a frame passes the receiver state machine in order. A word
that the receiver does not expect in its current state is an error of the model. A good trailer commits
the frame and moves the committed watermark, and a bad trailer or a full FIFO aborts it and rolls its
primitives back. Late declaration, watermark invalidation, rejoin, discard and the start of a reference
are separate rules, so the checker tries every order in which they can meet a commit.

``make model`` runs ``dv/formal/run_model.sh``. The script generates C with Rumur, compiles it with
``cc -O2 -mcx16``, runs it with two threads under a limit of 300 s and fails when the checker reports an
error, does not finish or cannot be built.

Sizes
-----

==========================  ==========================================================================
Item                        Value
==========================  ==========================================================================
Sources                     3, all enabled, source 0 is the reference source
Half-width                  1 time unit for every source, the maximum half-width is the same
Primitive times             0 to 1
Watermarks                  0 to 3, no wrap
Frame                       header, 0 or 1 primitive, heartbeat, good or bad trailer
FIFO and window             2 entries for the reference source, 1 for the others
Timeouts                    late declaration and invalidation may fire at any time
==========================  ==========================================================================

The model also has a clock (``CLOCK``), which limits every sent time to ``now`` + 1 and lets a source
time out only when ``now`` - W > 1. It covers fewer runs than the unclocked model and at the sizes above
it does not finish within five minutes, so the delivered run keeps it off.

Rules
-----

A source sends a frame whose primitive and heartbeat are not below its committed watermark. The merge
starts the oldest committed reference T when, for every source, the source is seen as late (late, and
its watermark invalid or T + hw >= W) or its watermark is valid and W > T + hw. Every source discards its
oldest entry when that entry is older than the frontier minus hw. A late source rejoins when it has
committed a frame since the declaration and its watermark is valid and within its timeout, which
without the clock it may be at any such time. The frontier takes no part in the rule, so a source can
rejoin behind it. A source that meets the rule is not invalidated before it rejoins, because in
hardware it rejoins within a few cycles of its commit. Left late and invalid, it would only be seen as
late by more references, which the same source left valid and late already covers.

The frontier is the time of the oldest committed reference that has not started. Without one, it is the
horizon when the reference source is late and min(W_ref, horizon) otherwise. When every source is late
and no reference is committed there is no horizon, and the frontier keeps its value. The frontier never
moves back: a new value below the current one is ignored.

Checks
------

=======================================  ===================================================================
Check                                    Fails when
=======================================  ===================================================================
Start before the window is covered       an in-time source has an invalid watermark or W <= T + hw at start
Discarded entry needed                   an entry of another source discarded at or after T - hw while one
                                         of them is in time for T
Reference lost                           a committed reference is discarded before it starts
Time order                               a reference starts before the previous one
Watermark monotonic                      a commit lowers the committed watermark
Horizon membership                       a source in the horizon has an invalid watermark
Unexpected word                          the receiver gets a word its state does not allow
Decided                                  a state from which no state with every committed reference
                                         started or skipped is reachable (Rumur liveness)
Rejoin                                   a state from which no state without a late source that meets the
                                         rejoin rule is reachable (Rumur liveness)
=======================================  ===================================================================

A source can always send a frame, so no state is without a successor, and deadlock shows up as a
failure of the liveness check.

A primitive committed after a reference started cannot fall into that reference's window for a source
that was in time, because the source then had W > T + hw and sends nothing below W. The watermark check
above is what keeps this true in the model.

The two other sources share one record of the latest discarded time. The discard check is therefore
stricter than the rule needs, because it also fails on a discard of a source that is seen as late for
the reference, and it holds all the same. A source that rejoined can hold discarded entries of its
own, and the shared record covers them as well. A record per source would be exact, and the shared
one is kept because it keeps the state small.

Results
-------

The delivered model explores 2,306,942 states in about three minutes on two threads (173 s) and finds
no error. The script also runs two variants that must fail. With the frontier guard removed
(``FRONTIER_GUARD`` false) the checker finds the discard error after 243,408 states. With the rejoin
rule as first written, a watermark later than the frontier (``FRONTIER_REJOIN`` true), it finds the
rejoin liveness failure after 1,162,357 states in 218 s: a late source that has committed a watermark
within its timeout while the frontier is already at the latest watermark never rejoins.

Two counterexamples were found while the model was written.

Frontier moving back (with the frontier as first specified, the time of the next committed reference):

#. Source 1 commits a heartbeat W = 2. Source 2 commits a primitive at 0 and W = 2.
#. The reference source (W = 0) is declared late. The frontier becomes the horizon, 2.
#. Source 2 discards its entry at 0, which is older than 2 - hw.
#. The late reference source commits a reference at 0 with W = 0. The frontier falls back to 0.
#. The reference at 0 starts. Source 2 is in time (W = 2 > 1), and its entry at 0 is missing.

Skipped in-time reference (with the frontier kept monotonic but references below it still loaded):

#. The reference source holds an uncommitted primitive at 0 and is declared late.
#. Source 1 commits W = 2, source 2 is late. The frontier becomes the horizon, 2.
#. The reference source commits the primitive at 0 with W = 3 and rejoins, since 3 > 2.
#. The reference at 0 is older than the frontier minus hw and is discarded although its source is in
   time. Had it been loaded instead, it would have started against windows already discarded.

Both become tests of the merge: a reference source that is late while the others advance, and which
then commits references below the frontier, with and without a rejoin.

Decisions
---------

The following were decided for the model. The interface states them, the third as the rule that an
invalid watermark is never compared.

- A reference committed below the current frontier is never started. It is discarded as a skipped
  reference once the frontier minus hw has passed it. The frontier never moves back. This replaces the
  behaviour in which such references still start with incomplete windows.
- When every enabled source is late and no reference is committed, the horizon is empty and the frontier
  and the discard cutoff keep their values.
- A source whose watermark becomes invalid counts as late from that moment for the horizon and for the
  merge. In hardware the declaration follows a cycle later, and the merge must not treat the stale
  watermark as a promise in that cycle.
- A source keeps its watermark promise across an invalid period, although the receiver no longer checks
  order against it. The merge cannot detect a source that breaks this.

What it leaves out
------------------

Gaps and the incomplete bit, sequence errors and link-down, the eight-entry window and truncation, the
FIFO pins and hold, per-source half-widths, disabled sources, settings changes, run start and the 48-bit
wrap are not modelled. Range, order, CRC and overflow errors appear only as an aborted frame. Pipeline
delays (the horizon tree, the registered frontier, the late declaration a cycle after its condition,
the settle cycles of a rejoin) are left out, as are frames with two primitives, which made the state
space too large for the five-minute limit.
