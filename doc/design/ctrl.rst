Register port and statistics
============================

The register port (``sgt_ctrl``) decodes one APB4 access in three cycles: capture, decode and
response. The decode is one registered step, and counter reads go through the registered read port of
``sgt_stats``, whose data arrives in the response cycle. The throttle and special registers sit in
``sgt_ctrl_rt`` behind the same decode.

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
the last four cycles (merge start to admission is four cycles, with no stall after the merge). The
merge sees the new half-widths and thresholds in the next cycle and recomputes the bounds of the held
reference before it starts it.

Until the special trigger generator is built, the spill start and stop come from ``spill_start_i``
and ``spill_stop_i`` through ``sgt_sync`` and a rising-edge detector in ``sgt_core``.

Statistics
----------

Each counter is a ``sgt_stats_counter``: a live and a bank register, each with its own saturating
adder, so one outcome per cycle, a release outcome and the flush counts are all taken in the same cycle.
Both sets are flops (about 480 pairs of 32-bit registers). A latch copies live to bank in one cycle,
which a single-port RAM could not do.

The statistics epoch is one bit that turns over at every spill end. The condition stage output takes
the epoch by comparing T with the spill-end time, and the candidate carries it through the scheduler.
An outcome of the current epoch adds to the live counter, and one of the previous epoch to the bank.
Two counters of pending candidates per epoch (condition-stage candidates in, scheduler outcomes out)
tell when the ended epoch is empty.

==================  =========================================================================
Limit               Reason
==================  =========================================================================
two epochs          a spill end before the previous bank is ready ends that bank's collection
drain of 8 cycles   frontier past the spill end to the last old reference at the condition stage
==================  =========================================================================
