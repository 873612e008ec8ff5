Horizon
=======

``sgt_horizon`` tracks the late state of every source and forms the decision horizon, the modular
minimum of the committed watermarks of the enabled sources that are not late and have a valid
watermark. It reads the same committed watermarks and validity bits that the source FIFOs give the
receivers and the merge.

Horizon tree
------------

Watermarks are compared through their age against the current time, age = {now, 8'h00} - W as a signed
48-bit number, and the largest age gives the minimum watermark. All ages share one time base, so the
tree needs no modular compare of two watermarks.

======  ===========================================================================
Stage   Work
======  ===========================================================================
s0      age and watermark of every source, membership of every source
s1      oldest of each group of four, six parallel compares per group
s2      oldest of the four groups, registered onto ``horizon_merge_time_o``
======  ===========================================================================

The output therefore reflects the watermarks of three cycles before. A watermark only rises while it
stays valid, so a delayed minimum is never ahead of the true one for sources that stayed in the tree.
Each stage also carries a mask of the sources that have been members in every cycle since s0, and
``horizon_merge_valid_o`` is high only when at least one source is enabled, valid and not late, and
every such source is in that mask. A source that enters the merge's view without passing through the
tree (a newly enabled source, or the sources at run start) keeps the horizon invalid for up to three
cycles. The merge must treat an invalid horizon as no permission to discard by it.

Late sources
------------

An enabled source that is not late is declared late when its watermark is invalid or
{now, 8'h00} - W > ``cfg_late_timeout_i`` x 256. The limit {now + 1 - timeout, 8'h00} is registered
one cycle ahead, so the compare against the current watermark is exact and ``horizon_merge_late_o``
rises in the cycle after the condition holds, together with a one-cycle pulse on
``horizon_ctrl_late_declared_o``. No source is declared in the first cycle after reset or run start,
while that limit is not yet formed.

A late source remembers a pulse of ``fifo_horizon_commit_i`` that comes after its declaration. Once it
has seen one and its watermark is valid and later than ``merge_horizon_frontier_i``, it enters the tree
in the next cycle and leaves the late state three cycles after that, when its watermark has reached the
horizon output. ``horizon_ctrl_rejoined_o`` pulses in the cycle ``horizon_merge_late_o`` falls. If the
rejoin condition fails during those three cycles, the source stays late and waits for it again. A late source may thus
lower the horizon shortly before it rejoins, which is safe.

==========================================  ===============================================
Condition in cycle t                        Result
==========================================  ===============================================
enabled, not late, invalid or too old       late from t + 1, declared pulse in t + 1
late, commit seen, valid, W > frontier      in the tree from t + 1, not late from t + 4,
                                            rejoined pulse in t + 4 (condition held in
                                            t + 1 .. t + 3)
disabled                                    not late from t + 1, commit memory cleared
==========================================  ===============================================

Run start clears the late states, the commit memories and the tree pipeline.
