Horizon
=======

``sgt_horizon`` tracks the late state of every source and forms the decision horizon, the modular
minimum of the committed watermarks of the enabled sources that are not late and have a valid
watermark. It reads the same committed watermarks and validity bits that the source FIFOs give the
receivers and the merge.

Horizon tree
------------

Watermarks are compared through their age against the current time, age = {now, 8'h00} - W, and the
largest age gives the minimum watermark. All ages share one time base, so the tree needs no modular
compare of two watermarks. The age is saturated to 35 signed bits, the range [-2^34, 2^34 - 1] fine
steps, as explained below. Each leaf carries a 36-bit key and the watermark. The key of a member is a
one over the age with its sign bit inverted, so that an unsigned compare orders it, and the key of a
source outside the tree is zero.

The age is subtracted on the low 36 bits only. The high 13 bits of the full difference are the high
part of {now, 8'h00} minus that of W minus the borrow out of bit 34, and the age is in range when they
are all zeros with a positive 35-bit age or all ones with a negative one. Both cases come down to an
equality of the high part of W with the high part of now minus 1, plus 0 or plus 1, which are formed
once for all sources. Outside the range a 13-bit subtract of the high parts gives the direction of the
clamp.

======  ===========================================================================
Stage   Work
======  ===========================================================================
s0      saturated age and watermark of every source, membership of every source
s1      oldest of each group of four, six parallel 36-bit compares per group
s2      oldest of the four groups, registered onto ``horizon_merge_time_o``
======  ===========================================================================

Each group makes one compare per pair of leaves, key(a) >= key(b) for a < b, and a leaf wins when it
holds against every later leaf and no earlier leaf holds against it. Ties go to the lower index. A
group without members gives its first leaf, as the full-width tree did, so the output is the same
watermark in every cycle, including those in which the horizon is invalid.

The output therefore reflects the watermarks of three cycles before. A watermark only rises while it
stays valid, so a delayed minimum is never ahead of the true one for sources that stayed in the tree.
Each stage also carries a mask of the sources that have been members in every cycle since s0, and
``horizon_merge_valid_o`` is high only when at least one source is enabled, valid and not late, and
every such source is in that mask. A source that enters the merge's view without passing through the
tree (a newly enabled source, or the sources at run start) keeps the horizon invalid for up to three
cycles. The merge must treat an invalid horizon as no permission to discard by it.

Age range
---------

The saturation must never change which member wins while the inputs follow the interface. We take
the bound from the watermark validity rule, not from the late timeout:

- Only a source with a valid watermark enters the tree. The source FIFO proof shows that a valid
  watermark is at most 2 x (2^24 - 1) + 64 cycles old and at most 128 cycles ahead of ``now``. A
  commit can set a watermark that is ARRIVAL_WINDOW cycles old (plus the 64 cycles from the range
  check to the commit), and the watermark then stays valid for ARRIVAL_WINDOW more cycles. With
  ARRIVAL_WINDOW up to 2^24 - 1, the ages of members lie in [-32,768, 8,589,950,464] fine steps.
- The late timeout does not bound the ages in the tree. A source that is enabled at a decision
  switch enters the tree in that cycle and is declared late only in the next. It stays in the minimum
  of that cycle, which reaches the output three cycles later while the other sources keep the horizon
  valid. So the ages of two such sources must still be ordered exactly. A late source that meets the
  rejoin rule is within its timeout and needs no more range than that.
- The horizon uses the age only to choose the winner, and the output is the winner's watermark. A
  saturated age therefore changes the output only when two members saturate in one cycle, which needs
  an age outside the range above.

The largest member age is just above 2^33 (by 62 cycles), so the age needs 34 magnitude bits and a
sign. 35 bits hold [-2^34, 2^34 - 1], about 0.7 s either way at 96 MHz, the smallest two's-complement
range that holds every member age. Ages outside it are clamped to its ends, so a watermark that is
older than the range still orders as the oldest and one that is ahead of it as the newest, and the
horizon is never ahead of a member whose age is in range.

Late sources
------------

An enabled source that is not late is declared late when its watermark is invalid or
{now, 8'h00} - W > ``cfg_late_timeout_i`` x 256. The limit {now + 1 - timeout, 8'h00} is registered
one cycle ahead, so the compare against the current watermark is exact and ``horizon_merge_late_o``
rises in the cycle after the condition holds, together with a one-cycle pulse on
``horizon_ctrl_late_declared_o``. No source is declared in the first cycle after reset or run start,
while that limit is not yet formed.

Only the low 28 bits of the limit are kept, and the compare is a 36-bit subtract of the limit and the
low bits of the watermark. For an age inside the saturation range, the age minus a timeout of at most
2^24 - 1 cycles lies within [-2^35, 2^35 - 1], so the sign and the zero test of the narrow difference
are those of the full one. A watermark older than the range is over every limit and is declared, and
one ahead of it is never declared, as the full compare gives them.

A late source remembers a pulse of ``fifo_horizon_commit_i`` that comes after its declaration. Once it
has seen one and its watermark is valid and no longer over the limit (the same compare as the
declaration), it enters the tree in the next cycle and leaves the late state three cycles after that,
when its watermark has reached the horizon output. ``horizon_ctrl_rejoined_o`` pulses in the cycle
``horizon_merge_late_o`` falls. If the rejoin condition fails during those three cycles, the source
stays late and waits for it again. A late source may thus lower the horizon shortly before it
rejoins, which is safe.

The merge frontier takes no part in the rule. The frontier is set by the other sources while a source
is late, and it runs ahead of that source by the difference of their arrival lags, so a compare with
it would keep out for good a source that lags more than the others. A source that rejoins behind the
frontier lowers the horizon below the frontier. The merge keeps its frontier, which never moves back,
and the references from the frontier on wait for the source's watermark, as for any source that is not
late. The wait is bounded by the source's timeout, because a watermark that falls further behind is
declared late again.

==========================================  ===============================================
Condition in cycle t                        Result
==========================================  ===============================================
enabled, not late, invalid or too old       late from t + 1, declared pulse in t + 1
late, commit seen, valid, not too old       in the tree from t + 1, not late from t + 4,
                                            rejoined pulse in t + 4 (condition held in
                                            t + 1 .. t + 3)
disabled                                    not late from t + 1, commit memory kept (a
                                            declaration clears it)
==========================================  ===============================================

With the commit pulse in cycle c (five cycles after the trailer on the link), the commit memory is set
from c + 1, so a source whose first frame after the declaration meets the rule is not late from c + 5.

Run start clears the late states, the commit memories and the tree pipeline.

Size and timing
---------------

The unit was mapped and timed alone with ``make unit_sta UNIT=sgt_horizon`` (slow corner, 2 ns port
delays) before and after the narrow compares, and once in between with the age still subtracted at
48 bits.

==============================================  ============  ============  ============
Version                                         Cells         Area (um2)    Slack (ns)
==============================================  ============  ============  ============
48-bit ages, limits and frontier compares       114,431       1,461,739     +4.889
saturated ages subtracted at 48 bits            48,236        571,576       +4.965
saturated ages subtracted at 36 bits            44,170        534,991       +4.964
==============================================  ============  ============  ============

The saving comes from the tree, whose 60 compares of 48 bits became 30 compares of 36 bits, from the
age, limit and frontier subtracts, which shrank from 48 to 36 bits, and from the buffers that the wide
fanouts needed. All three versions still held the frontier compare of the earlier rejoin rule (16
subtracts of 36 bits and their selects), which the unit no longer has, and the unit has not been
mapped alone since, so the last row is an upper bound.

An equivalence proof (``horizon_equiv_sources8``) runs the unit beside the full-width design it
replaced, with the watermark ages of the source FIFO proof as the only bound on the inputs, and shows by k-induction that every output is equal in every cycle. It runs with eight
sources (about 33 s of CPU time), because sixteen take 147 s, too close to the 240 s limit of a proof
on a loaded machine. The same proof with sixteen sources passed outside ``make formal``. Eight carry
to sixteen:

- The age, the saturation, the limit compare and the late state are one copy of the
  same logic per source, so each copy is proved.
- The tree applies the same four-leaf reduction to the leaves and to the group winners, and the key
  of a group winner is the key of one of its leaves. With eight sources both groups are full, so the
  reduction is proved with four arbitrary leaves, which is what the final stage sees with sixteen.
