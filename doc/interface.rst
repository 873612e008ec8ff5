Suir-GT interface specification
===============================

Suir-GT is one synchronous block clocked by the experiment's 96 MHz timing reference. Sixteen sources
(eight in the Local build) send time-stamped primitives on framed links. The block corrects each source
for its time-stamp offset, waits until every enabled source has covered a reference primitive's
coincidence window, evaluates sixteen trigger conditions on the window contents and reserves a strobe
at reference coarse time + L. The strobe, a serial frame on four distribution lanes and a record on
AXI4-Stream follow from each reservation. This document gives what is seen at the ports and registers.
The unit notes in ``doc/design/`` describe how it is built.

Throughout, a cycle is one period of ``clk_i`` (10.417 ns) and a fine step is 1/256 of a cycle
(40.69 ps).

Ports
-----

Central build (``sgt_central``)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

=========================  =====  =========  ==========================================================
Port                       Dir    Width      Meaning
=========================  =====  =========  ==========================================================
``clk_i``                  in     1          96 MHz timing reference
``rst_ni``                 in     1          asynchronous reset, active low
``run_start_i``            in     1          run start from the timing system, synchronous to ``clk_i``
``link_valid_i``           in     16         per source, word valid
``link_ctrl_i``            in     16         per source, control flag of the word
``link_data_i``            in     16 x 32    per source, word
``choke_i``                in     16         detector choke, asynchronous
``error_i``                in     16         detector error, asynchronous
``spill_start_i``          in     1          spill start from the accelerator, asynchronous pulse
``spill_stop_i``           in     1          spill stop from the accelerator, asynchronous pulse
``eb_release_i``           in     1          event-builder lock release, asynchronous pulse
``psel_i``                 in     1          APB4 select
``penable_i``              in     1          APB4 enable
``pwrite_i``               in     1          APB4 write
``paddr_i``                in     16         APB4 byte address
``pwdata_i``               in     32         APB4 write data
``pstrb_i``                in     4          APB4 write strobes
``pprot_i``                in     3          APB4 protection (ignored)
``prdata_o``               out    32         APB4 read data
``pready_o``               out    1          APB4 ready
``pslverr_o``              out    1          APB4 error
``m_axis_tvalid_o``        out    1          record stream valid
``m_axis_tready_i``        in     1          record stream ready
``m_axis_tdata_o``         out    64         record stream data
``m_axis_tlast_o``         out    1          last beat of a record
``strobe_o``               out    1          trigger strobe, one cycle
``lane_o``                 out    4          distribution lanes
``calib_pulse_o``          out    1          calibration pre-pulse, one cycle
=========================  =====  =========  ==========================================================

Asynchronous inputs pass through two-flop synchronizers, so a level or pulse is seen two cycles after
it settles. Pulses on asynchronous inputs must be at least two cycles long.

Local build (``sgt_local``)
~~~~~~~~~~~~~~~~~~~~~~~~~~~

The Local build has the clock, reset, run start, APB4, spill inputs and eight links of the Central
build, and in place of the strobe, lanes, record stream, choke, error and lock inputs it has one
outbound link.

=========================  =====  =========  ==========================================================
Port                       Dir    Width      Meaning
=========================  =====  =========  ==========================================================
``tx_valid_o``             out    1          outbound word valid
``tx_ctrl_o``              out    1          outbound control flag
``tx_data_o``              out    32         outbound word
=========================  =====  =========  ==========================================================

The Local build sends its accepted coincidences to the Central build as primitives on the outbound
link. It has the front end, merge, coincidence engine and conditions of the Central build, and no
scheduler, throttle, special trigger generator, distribution or record stream.

- The primitive of a candidate has time T, the compensated reference time, and payload the 16-bit
  vector of its accepted conditions.
- The framing is that of the inbound links (see Link framing). The header carries TX_SOURCE_ID and a
  16-bit sequence number, which is 0 in the first frame after reset or run start and then counts
  frames. A frame is sent without idle words and holds at most 14 primitives.
- A frame starts as soon as the queue holds a primitive. It takes primitives while the queue has
  one and there is room, and then closes with its heartbeat and trailer. With the queue empty a
  heartbeat frame follows 32 idle cycles, so the link is never idle for more than 32 cycles. The
  first cycle after reset or run start counts as the first idle cycle.
- The outbound watermark W is the minimum of the merge frontier, the oldest reference between merge
  start and its condition outcome, and the oldest primitive in the queue, and it never moves back.
  A heartbeat carries the larger of W and the last primitive sent. It therefore never passes a
  coincidence still to be sent, and never falls below a frame the Central build has committed.
- After reset or run start W is {preset, 0} and holds until the merge frontier has been loaded.

The outbound queue holds 64 primitives in flops. At most 14 primitives leave in 32 cycles, so a run
of candidates at one per cycle fills the queue after about 113 cycles, and a burst of 64 references
leaves it at most about 36 deep. A primitive counts as queued from the cycle after its candidate
was offered up to the cycle before its word A is on the link.

=============  ===================================================================
Outcome        Condition
=============  ===================================================================
accepted       the candidate was taken into the queue
full           64 primitives were queued in the cycle the candidate was offered
=============  ===================================================================

The condition-stage outcomes (no match, prescaled, inhibit) are those of the Central build, and the
scheduler outcomes do not occur. A candidate started in cycle m is offered to the queue in cycle m + 3,
the cycle of its condition-stage outcome and one cycle before the Central build would admit it. It gets
its outcome in that cycle, and both are counted in the outcome and condition counters, so nothing is lost
without a count. A candidate that meets a run start belongs to the run that ended and gets no outcome. A
run start empties the queue and cuts the frame in progress, and the Central build drops that frame as its
receiver hunts after its own run start. The primitives emptied from the queue had been counted as
accepted in the run that ended and are not sent.

In the Local build BUILD reads 0x108 (eight sources, bit 8 set). TX_SOURCE_ID is used as the
header's source ID and must equal the index of the Central link the Local build drives. It is not
latched at run start. Every header carries the value in force in the cycle before it is sent, and
heartbeat frames go on while the run is stopped, so a write while stopped shows in the next header. The
registers of sources 8 to 15 are unmapped, and so are LATENCY, SPACING, RECORD_MARKS, the throttle
and special registers other than the spill registers, the strobe and record counters (0x1844 and
0x1848), and the dead counters of causes late, spacing, emulator, lock, error, choke, autochoke,
backpressure and flush. The other registers and counters are those of the Central build.

Reset
-----

There is one clock domain, so a reset resets the whole block. ``rst_ni`` is asserted asynchronously and
released through a synchronizer, and the logic leaves reset two cycles after ``rst_ni`` rises. While in
reset the block accepts nothing: ``pready_o``, ``pslverr_o``, ``m_axis_tvalid_o``, ``strobe_o``,
``lane_o``, ``calib_pulse_o`` and ``tx_valid_o`` are low and link words are ignored. Every register
returns to its reset value, the coarse counter restarts at 0, the run is stopped and every queue, FIFO
and record is emptied. In the first cycle after reset every port is ready: a link header, an APB access
and a stream beat offered in that cycle are taken as usual.

Time
----

A time is 48 bits: coarse[39:0], a count of cycles, and fine[7:0]. The coarse counter ``now`` counts
every cycle. A run start loads it with the preset (PRESET_LO and PRESET_HI). When ``run_start_i`` is
high in cycle c, ``now`` equals the preset in cycle c + 2, and every unit has been cleared for the new
run by then. When the APB access that writes the RUN_START command completes in cycle c, ``now`` equals
the preset in cycle c + 1. The time at
the start of a cycle is {``now``, 8'h00}.

Every comparison of two times is made on their 48-bit modular difference taken as a signed number, so
the coarse counter may wrap inside a window. Stored times are never left old enough for this to fail,
as described under watermarks and the scheduler.

Link framing
------------

Each link carries one word per cycle as {valid, ctrl, data[31:0]}. Words with valid low are idle.
Control words (ctrl high) carry a kind in data[31:28].

===================  ======  ==============================================================================
Element              ctrl    data
===================  ======  ==============================================================================
header               1       [31:28] 0x1, [27:24] 0, [23:16] source ID, [15:0] frame sequence number
primitive word A     0       time[47:16]
primitive word B     0       time[15:0], payload[15:0]
heartbeat            1       [31:28] 0x2, [27:16] 0, [15:0] watermark[47:32]
heartbeat data       0       watermark[31:0]
trailer              1       CRC-32
===================  ======  ==============================================================================

A frame is a header, 0 to 14 primitives in non-decreasing time order, a heartbeat with its data word,
and a trailer, at most 32 words. The trailer is the control word that follows the heartbeat data word
and has no kind field.

The CRC is the CRC-32 of Ethernet and zlib (reflected polynomial 0xEDB88320, initial value 0xFFFFFFFF,
final XOR 0xFFFFFFFF). It covers the data of every word from the header through the heartbeat data word,
each word taken least significant byte first. The ctrl flag is not covered.

A source must close a frame within 32 cycles of its header, send a heartbeat frame after at most 32 idle
cycles, and give in each heartbeat its watermark as of the cycle the heartbeat is sent. While primitives
wait, a source fills each frame up to 14 primitives and starts the next frame right after the trailer. The watermark W
promises that every later primitive of that source has time >= W. Equal times may follow, so a primitive
at time t alone promises only W = t.

Worked example (source ID 3, sequence 1, one primitive at time 0x000000123456 with payload 0xBEEF,
watermark 0x000000123456):

=====  ======  ============
Word   ctrl    data
=====  ======  ============
0      1       0x10030001
1      0       0x00000012
2      0       0x3456BEEF
3      1       0x20000000
4      0       0x00123456
5      1       0x72F81301
=====  ======  ============

Receiver
--------

Each primitive time and heartbeat watermark is compensated by adding the source's OFFSET (signed, in
fine steps, limited to +-2,457,600, which is +-100 us). All times below are compensated.

Primitives are written into the source's FIFO as they arrive and become visible to the decision logic
when the frame commits at a good trailer. A frame commits with its primitives and moves the committed
watermark to the largest of the old committed watermark, the heartbeat watermark and the frame's last
primitive time. A heartbeat watermark below the frame's own primitives is legal.

The checks below are made in this order, and the first failure decides the frame and is the only error
counted for it.

===========  ===============================================================================================
Error        Condition
===========  ===============================================================================================
malformed    a header with nonzero reserved bits or a source ID other than the source's index; inside a
             frame, a control word of unknown kind or with nonzero reserved bits, a header, a heartbeat
             after word A of a primitive, a data word where the trailer is expected, a 15th primitive
range        a compensated time t with t < {now, 0} - ARRIVAL_WINDOW x 256 or t > {now, 0} + 64 x 256
order        a primitive older than the previous primitive of the frame or than the valid committed
             watermark, or a heartbeat watermark below the valid committed watermark
overflow     no room in the source FIFO for a primitive
crc          the trailer does not match the CRC
sequence     a good frame whose sequence number is not the previous committed frame's plus one, modulo 2^16
===========  ===============================================================================================

The range check of a primitive or heartbeat uses the value of ``now`` two cycles after the cycle in
which the element's last word is on the link.

A sequence error commits the frame and opens a gap. Every other error aborts the frame: its primitives
are removed from the FIFO, a gap is opened and the receiver hunts, dropping every word without counting
it until the next header. A header inside a frame aborts the frame as malformed and is itself dropped.
The receiver also hunts after reset and run start, so a frame in progress at a run start is dropped
without a count. A frame is in progress when its trailer is on the link in the run-start cycle
(``run_start_i`` high, or the RUN_START write taking effect) or in the three cycles before it. Between frames the receiver hunts as well, so a word after a good trailer that is not a
header is dropped without a count. The first frame after reset, run start or link-down sets the expected sequence number.

A source is link-down when no frame has committed for more than LINK_TIMEOUT cycles. Link-down is
declared once, counted and opens a gap. It ends with the next good frame or a run start. The count of
LINK_TIMEOUT cycles starts again at reset and at run start, as from a commit.

A gap is the range from the committed watermark at the time of the error (or, when the watermark is
invalid, {now, 0} - ARRIVAL_WINDOW x 256) to the first time of the next good frame (its first primitive,
or its watermark if it has none), both inclusive. For a sequence error that frame is the erroring
frame itself, which commits. A gap stays open until that frame arrives. Each source
keeps four gaps, and a fifth extends the last one, which can mark too much but never too little. A
gap is removed once the merge frontier minus 768 fine steps has passed its end.

Watermarks and late sources
---------------------------

Run start sets every committed watermark to {preset, 0} and makes it valid, whatever its state before,
and the count of ARRIVAL_WINDOW cycles starts again from the run start as from a commit. A primitive
time or heartbeat watermark below {preset, 0} in a frame after a run start is therefore an order error,
or a range error when it is also out of range, and data older than the run never enters it. A watermark
becomes invalid when no frame has committed for ARRIVAL_WINDOW cycles and valid again at the next
commit. An invalid watermark is never compared. Every time that a valid watermark can be compared with
therefore lies within ARRIVAL_WINDOW cycles of ``now``, far inside the 2^39-cycle range of the modular
comparison.

An enabled source is declared late when its watermark is invalid or {now, 0} - W > LATE_TIMEOUT x 256.
The state is sticky. A late source is left out of the horizon and flagged. It rejoins when a frame has
committed after the declaration and its watermark is valid and no longer meets the late condition, that
is {now, 0} - W <= LATE_TIMEOUT x 256. The merge frontier plays no part in the rule.

The cycles of the rule are these. The committed watermark of a frame whose trailer is on the link in
cycle c counts for the late condition and the rejoin rule from cycle c + 5, and the frame counts as
committed after the declaration when c + 5 is later than the cycle in which the source was declared
(the first cycle in which its late condition held). The rule holds in cycle t when such a frame has
committed by cycle t - 1, so from cycle c + 6 on, and the watermark of cycle t is valid and within the
timeout with the ``now`` of cycle t. For the first t from which the rule holds in the four cycles t to
t + 3, the rejoin is decided in cycle t + 3 and the source is not late from cycle t + 4 on. A source
whose first frame after the declaration meets the rule, with its trailer in cycle c, is therefore not
late from cycle c + 10 on. When that frame does not meet the rule and a later one with its trailer in
cycle c' does, the source is not late from cycle c' + 9 on. A watermark that falls out of the timeout
in one of the four cycles (its age crosses the limit) leaves the source late until a later frame brings
its watermark back within it.

From the rejoin on the source is in the horizon again, and every reference still to be started waits
for its watermark like that of any source that is not late. A source can rejoin with a watermark behind
the merge frontier (when its arrival lag exceeds that of the sources that set the frontier while it was
late). The frontier never moves back, so it then keeps its value until the horizon has passed it again,
and the references from the frontier on wait for the source until its watermark has caught up. The
wait is bounded by the source's LATE_TIMEOUT, because a watermark that falls further behind declares it
late again. Entries of the source older than its discard cutoff (below) are discarded as they arrive,
also after the rejoin, and the entries from the cutoff on are used by the later references.

LATE_TIMEOUT must cover the source's arrival skew plus the worst watermark lag of a healthy source. A
64-primitive burst on top of a 10 MHz load keeps the watermark up to 145 cycles behind with one primitive
per cycle and up to 166 cycles when the 64 share one time stamp. Values below 192 are refused, which
covers one such burst in flight. A source that can start a second burst before the first has left needs
a larger value, since the carrying times add up.

The merge frontier is the time of the next reference to be started. When the reference source has no
committed reference, it is the smaller of the reference source's watermark and the horizon, and when
the reference source is late it is the horizon. The horizon is the minimum of the watermarks of the
enabled, non-late sources. The frontier never moves back. When every enabled source is late it keeps its
value. A reference primitive that is committed with a time below the frontier (for example by a late
reference source catching up) is never started, because entries of the other sources in its window may
already be discarded. It is discarded and counted as skipped, like the reference primitives that are
discarded while the reference source is late.

A source must keep its watermark promise while its watermark is invalid, because the receiver cannot
check the order of its times then.

The discard cutoff of a source is the merge frontier minus its half-width, where the half-width is the
larger of the source's HALF_WIDTH in force and the one in its shadow set. For a source other than the
reference source, it is its HALF_WIDTH in force alone from the third cycle after the source is declared
late to the second cycle after it is no longer late. Every entry of a source is discarded once it is
older than the cutoff, and no reference still to be started can need it then, except that a reference
decided under a wider HALF_WIDTH after a switch can lack entries that a late source lost while late. A
late source therefore never holds a start with entries older than the window of the next reference. The
counter of entries discarded (0x28 of the source's counters) counts only the discards that lose data of
a late source, and the reference source's skipped references:

- For a source other than the reference source, a late period runs from the cycle in which the source
  is declared late to the cycle in which it rejoins. Let C be the highest discard cutoff of the source
  in the cycles of the period. The counter counts every primitive of the frames that commit after the
  declaration and before the rejoin (the frame that rejoins the source among them) whose time is below
  C, and no other primitive of those frames.
- A late period that ends without a rejoin, because the source is disabled or a run start comes, counts
  those of its primitives that fell below the discard cutoff before the period ended.
- Primitives committed before the declaration, and primitives of a source that is not late, are never
  counted, although they are discarded in the same way.
- A source that is declared late again before every primitive of its earlier period has been counted
  goes on counting them, and counts those of the new period below that period's own C after them. When
  the new period has rejoined and the source is declared late a third time before the earlier count
  has ended, the new period counts nothing.
- For the reference source the counter counts its skipped references, the same events as 0x1840.

A primitive counts in the cycle in which the block discards it: during the late period, a few cycles
after the cutoff has passed it and its frame has committed, and after a rejoin, in the cycles that
follow the rejoin cycle. At most three counts are made per cycle, and the rest follow within four
cycles. Counts of primitives discarded before a run start that are still to be made at the run start
are all made in the cycle after the one in which ``run_start_i`` is high (or the RUN_START write
takes effect), and they go to the bank latched at that run start although they fall in its boundary
cycle. A primitive of the period with time C or later is kept and is
used by the references after the rejoin like any other entry.

Coincidences
------------

The references are the primitives of the source named by REF_SOURCE, taken in time order. A reference at
time T is decided only when every enabled source s that is not seen as late meets one of two rules.
Either W_s > T + hw_s and every committed primitive of s with time <= T + hw_s is in its window, or,
whatever W_s, its window holds eight primitives of s that lie in the window of T.
Here hw_s is the source's HALF_WIDTH in fine steps (0 to 768). A source is seen as late by a reference
when it is late and its watermark is invalid or T + hw_s >= W_s. Entries of a late source that were
complete before it fell silent are still used.

A primitive of source s at time t is in the window of reference T when -hw_s <= t - T <= +hw_s, both
edges included. The reference itself is in its own source's window. Each source holds at most eight
entries per reference: when more than eight of its primitives fall in one window, eight are used and its
truncated bit is set. The eight are consecutive in time order, and on the reference source they include
the reference. Which eight they are is otherwise not specified.

With exactly eight in the window, the truncated bit is set when the eight decided the source, that is
when the reference is decided before the covering frame of s counts for the merge, and clear when it is
decided later. At the ports the bit follows the start range of the reference (see Admission cycle). It
is set when the whole range lies before the earliest start that the covering frame of s allows, and
clear when the whole range lies at or after it. When the range holds that cycle, either value is
allowed.

For every source the coincidence engine gives four flags:

==========  =====  ===========================================================================
Flag        Index  Set when
==========  =====  ===========================================================================
presence    4s     at least one primitive in the window
multiple    4s+1   the number in the window is at least MULT (1 to 8)
threshold0  4s+2   a primitive in the window has payload >= THRESHOLD0 (unsigned)
threshold1  4s+3   a primitive in the window has payload >= THRESHOLD1 (unsigned)
==========  =====  ===========================================================================

A source that is disabled or seen as late gives four zero flags and no primitives to the record, and a
late one sets its late bit. An enabled source whose window [T - hw_s, T + hw_s] overlaps one of its gaps
sets its incomplete bit, and the incomplete bit of a disabled source is 0.

Conditions and outcomes
-----------------------

Each of the 16 conditions has an enable, a 2-bit code per flag (0 ignore, 1 require, 2 veto, 3 ignore)
and a 24-bit prescale N (0 acts as 1). An enabled condition matches when every required flag is set and
every vetoed flag is clear, so a condition of all ignore codes matches every reference. Each match
advances the condition's prescaler, and the match passes when the count reaches N, after which the count
restarts. A committed PRESCALE write clears the count, and so does a run start. A match in the cycle of
the clear is the first match after it.

Every reference that reaches the condition stage gets exactly one outcome, in this order:

==============  ===========================================================  ================
Outcome         Condition                                                    Decided at
==============  ===========================================================  ================
no match        no condition matched                                         condition stage
prescaled       no matched condition passed its prescaler                    condition stage
inhibit         run not active or triggers disabled (CONTROL)                condition stage
late            slot S <= now + 8 at admission                               admission
spacing         S - last < SPACING, or too near a calibration or a special   admission
emulator        an emulator would overflow at S                              admission, release
full            capture queue or record buffer full (see Records)            admission
lock            event-builder lock set at S - 1                              release
error           an enabled detector error input seen at S - 1                release
choke           an enabled detector choke input seen at S - 1                release
autochoke       autochoke set at S - 1                                       release
backpressure    record output above its high mark or log full at S - 1       release
flush           run start while past the condition stage without an outcome  run start
accepted        strobe sent at S                                             release
==============  ===========================================================  ================

Prescalers advance under inhibit as they do otherwise. Every matched condition counts raw, and every
matched condition whose prescaler passed shares the reference's outcome, so for every condition raw
equals prescaled plus accepted plus the dead counts of all causes. References in flight before the
condition stage at a run start are dropped without an outcome.

Scheduler
---------

A reference that passes its prescalers is a candidate for slot S = coarse(T) + L, with L from LATENCY
(192 to 9,600 cycles). Candidates are admitted in reference order, one per cycle. Admission checks late,
spacing, emulator and full in the order of the outcome table, and the first failing check is the cause.
The spacing check is one-sided and signed against the last slot on the timeline, which is the later of
the latest reservation and the latest placed special, so admitted slots strictly increase, and a
candidate whose slot falls before the last one (for example after L is lowered) dies with cause spacing.
Run start clears the last slot, so the first candidate of a run never fails spacing, while the gap to a
strobe sent before the run start still holds for a special. It also fails when S is less than SPACING
away, in either direction, from a claimed calibration slot, or from a special placed in the same cycle.
An admitted trigger is never moved. A candidate that dies at admission reserves nothing, so a special
placed later may take a slot within SPACING of its slot, and that slot has no release and no
correction of the projection.

Every reserved trigger is released in cycle S - 1, where the release checks are made in the order of
the outcome table: emulator (exact state), lock, error, choke, autochoke, backpressure. Each check uses
the state of cycle S - 1. A trigger that passes sends its strobe at S. One that fails is dropped,
counted with the cause of the first failing check, and its record is skipped.

The strobe of a trigger released at S is high for the one cycle in which ``now`` equals S. No two
strobes are closer than SPACING cycles (6 to 255), physics and special alike.

The event number is the count of strobes since run start, physics and special, the first strobe
carrying 0. A strobe that goes out before the cycle in which ``now`` first equals the new preset was
decided before the run start, so it takes the next number of the run that ended (before the first run
start, of the count since reset), and the first strobe of the new run, which comes later, carries 0.
Records carry all 32 bits and lanes the low 14. Every strobe's record carries the count and
causes of the candidates lost since the previous strobe. A death at admission in cycle a is counted in
the record of the first strobe whose release or placement cycle comes after a, and a drop at release in
the record of the next strobe. A run start clears the count, so the first record of a run carries no
loss of the run before. A dropped calibration is not a candidate, so it
is counted only as a dropped special.

Admission cycle
~~~~~~~~~~~~~~~

We give the admission cycle of a candidate in terms of the link frames, so that a model at the ports
can follow it. Cycles are counted as on the link. A good frame whose trailer is on the link in cycle c
commits in cycle c + 4. Its watermark and primitives count for the merge from cycle c + 5, and for the
horizon output from cycle c + 8.

The merge starts the references one at a time in time order, at most one per cycle. A reference
started in cycle m passes the coincidence engine and the condition stage without a stall. It gets its
condition-stage outcome in cycle m + 3, and a candidate is admitted in cycle m + 4. A run start in one
of the cycles m to m + 4 takes it out of the pipeline as described under the outcomes.

For a reference at time T, the covering frame of an enabled source s is its first frame after which
W_s > T + hw_s. Each event below gives an earliest start, counted from the cycle of the event, and the
reference starts no earlier than the latest of them. Each enabled source gives one term, the earliest
start that one of its events below allows:

- its covering frame,
- its late declaration, counted from the first cycle in which its late condition holds, when the
  source is late,
- the frame that brings its eighth primitive in range, counted in time order from T - hw_s, when eight
  or more of its primitives lie in the window of T, because such a window does not wait for its
  watermark.

The eighth primitive reaches the merge through the FIFO and is loaded into the window like the
entries of a covering frame, so the two frames have the same lead.

===================================================  ===============
Event in cycle 0                                     Earliest start
===================================================  ===============
start of the previous reference of the run           1
trailer of the frame that carries the reference      11
trailer of a covering frame without primitives       6
trailer of a covering frame with primitives          9
trailer of the frame with the eighth in range        9
late declaration of the source                       2
===================================================  ===============

A reference that waits for nothing else starts in exactly that cycle. When the reference arrives last
and its own frame covers every source, it is admitted 15 cycles after that frame's trailer.

The start comes later while the windows still take in the entries the reference needs. A window loads
at most two entries of its FIFO per cycle, the FIFO gives the merge an entry no earlier than three
cycles after its commit and pauses for its own SRAM writes, a full window evicts one entry per cycle,
and the reference source skips one reference below the frontier per cycle. A window that holds eight
entries in range waits, once its source's watermark has passed T + hw, for the entry after them to show
at its FIFO head, since that entry decides whether the window is truncated. These depend on the count
and times of the entries and on the cycles of the SRAM writes, which a model at the ports does not
follow. The checkers require the start to come at most 32 cycles after its earliest cycle, not counting
stall cycles, and the verification notes give the largest lateness measured in the tests. The bound
is checked in every test and not derived for all traffic, and a backlog of skipped references or of
entries below the discard cutoff can exceed it.

Every stall cycle delays the start by one more cycle. The merge stalls

- while all 32 pins are held (see Pins),
- in the two cycles after a change of HALF_WIDTH (in force or in the shadow set), THRESHOLD0 or
  THRESHOLD1 takes effect,
- while it holds the first reference at or after a spill boundary (see Spill boundary),
- in the cycle of a run start.

Within these bounds an admission check whose inputs change between the earliest and the latest
admission cycle stays undecided for the model. This is the case for full (capture queue and record
buffer), for the emulator projection, for spacing against a special placed or a calibration
claimed in that range, and for late when the slot is more than 8 cycles after the earliest admission
and at most 8 cycles after the latest. Spacing against the last reservation does not depend on the
cycle.

Pins
~~~~

A started reference holds one of 32 pins from its start cycle m to its release cycle r, so that the
source FIFOs keep the primitives of its window. The merge starts a reference in cycle m only when fewer
than 32 pins were held in cycle m - 1, where a pin taken or released in that cycle counts as held.
After a stall on all 32 pins the next start comes 2 cycles after the release at the earliest. During
the stall the merge starts nothing, but its windows and its queue of loaded references go on loading
and discarding entries, so the waiting references start one per cycle afterwards unless another stall
or their own earliest start holds them.

Pins are released in start order, at most one per cycle. The pin of a reference is released in cycle
r = max(q, r' + 1), where r' is the release of the reference started before it and q depends on the
outcome:

=========================  ===============================================
Outcome                    q
=========================  ===============================================
condition-stage outcome    m + 4
death at admission         report cycle of the death + 1
admitted                   E + 7, with E from the copy of its record
=========================  ===============================================

Deaths at admission are reported one per cycle in admission order. A death in cycle a is reported in
the first cycle from max(a + 1, previous report + 1) that is not the release cycle S - 1 of a
reserved trigger, so its q is a + 2 unless a release or an earlier report comes first.

For an admitted candidate, E is the cycle of the last request of its copy (see Capture queue and
copy). The last beat reaches the buffer 5 cycles after that request, so q = E + 7, unless row writes
that waited for the output stage have left the buffer writes behind the requests. Such a lag lasts
until the requests pause, and in the tests named under Capture queue and copy q came at most at
E + 12. A record without primitives ends its copy with header beat 3, and its q can then come as
early as E + 4. A run start releases every pin.

Special placement
~~~~~~~~~~~~~~~~~

A special request is placed in the first cycle in which triggers are enabled (RUN and TRIGGER_ENABLE),
its slot P = now + 1 is free and the following hold:

- P is at least SPACING after the last strobe.
- The pending queue is empty, or its earliest reservation is at least SPACING after P. A reservation
  admitted in the previous two cycles may not yet be visible, so the special waits while the queue holds
  reservations none of which is visible.
- No calibration is claimed, or the claimed slot is at least SPACING after P.
- The lock is clear, every enabled emulator's exact state admits a strobe at P, and the release log has
  space.

A placed special takes the next event number, sends its strobe and lane frame at P with its type code,
and writes a four-beat record through the release log. It counts as a strobe, sets the lock and updates
both emulator states. Placement does not check error, choke, autochoke or backpressure.

A calibration request is claimed in a cycle in which triggers are enabled, no special is placed and no
choke or error announcement, spill start, spill stop or scaler request is pending. The claim takes
C = max(now + CALIB_OFFSET + 8, last + SPACING), where last is the later of the last slot on the
timeline, including a candidate admitted in the claim cycle, and the last strobe, also one sent before a
run start. CALIB_OFFSET and SPACING are the values of the cycle before the claim, so a claim in the spill
start cycle s takes the old CALIB_OFFSET for its slot and its pre-pulse. The claim is seen by admission
and placement from the next cycle. At C - 1 the calibration goes through the release checks of a physics
trigger. When it passes it sends its strobe at C and is handled as a placed special; when it fails it is
dropped and counted as a dropped special, with no record and no event number. A dropped claim is seen
by admission and placement up to C - 1 and no longer from C on. It is never moved, and only one is in
flight.

Special triggers
~~~~~~~~~~~~~~~~

Special triggers go out at once, without latency, in a free slot: a cycle whose distance to the last
strobe and to the next reserved or claimed slot is at least SPACING in both directions. A special placed
in a cycle is seen by the admission of that cycle. Each type has one pending request, and a second
request of a pending type is merged and counted. When several are pending the order is choke and error
on/off, spill start/stop, scaler, calibration, periodic A, periodic B, random. Choke and error
announcements follow the state: when the announced state differs from the actual one, the next free
slot carries the actual state, so fast toggling collapses.

A request of a type that is already pending, or a calibration request while one is pending or in flight,
is merged and counted under its type. A choke or error announcement that is withdrawn before it goes out,
because the state returned to the announced one, is counted as merged under the withdrawn type. A
periodic, random or calibration request is suppressed and counted instead when choke or error, as the
release checks see it, is set in the cycle of its firing, tick or command. One that is already pending
waits while either is set, and it can go out in the first cycle whose release checks see both clear,
which is the cycle before the off announcement is pending. A SCALER or CALIBRATE command and the period
tick of the same type in the cycle before it make one request, and a calibration made of both is
suppressed only when both are. The generator does not look at RUN or TRIGGER_ENABLE.

The spill is active between a spill start and the next spill stop. With SPILL_MODE 0 the spill follows
rising edges of ``spill_start_i`` and ``spill_stop_i``, which need at least two cycles low between
pulses. An edge that would not change the spill state is ignored, so a start while the spill is active
and a stop while it is stopped do nothing, and of a start and a stop seen in one cycle the one that
changes the state is taken. Each change is a spill start or spill stop request and switches STATUS[2].
With SPILL_MODE 1 the inputs are ignored and an internal generator counts a position p from 0 to
SPILL_PERIOD - 1. The position is 0 in the first cycle of the run and while SPILL_MODE or SPILL_PERIOD is
0, and it counts from the first cycle in which the generator is on, whether a run is active or not. The
spill starts at p = 0 and stops at p = SPILL_LENGTH, so it lasts SPILL_LENGTH cycles of every
SPILL_PERIOD. SPILL_PERIOD 0 or SPILL_LENGTH 0 gives no spill, and SPILL_LENGTH >= SPILL_PERIOD gives a
spill that never stops. Spill start and stop are seen 3 cycles after the input edge, and 1 cycle after p
reaches its value.

Times below count from the spill start cycle s, the cycle in which STATUS[2] first reads 1 (the cycle of
the spill start pulse inside the block). Periodic stream A (and likewise B) fires at offsets
START + k x PERIOD (k = 0, 1, ...) after s + 1 while the offset is below STOP and the firing cycle is
before the spill stop cycle, and PERIOD 0 disables the stream. A new spill restarts the stream at k = 0.

The random stream uses a 32-bit Galois generator with polynomial x^32 + x^22 + x^2 + x + 1 (state x
shifted right, XOR with 0x80200003 when the bit shifted out is 1). The state is 0x00000001 in the first
cycle of the run (and in the first cycle after reset) and moves 32 generator steps every cycle. The
stream fires in a cycle whose state is at most RANDOM_THRESHOLD, that is when the pseudo-random number
(state - 1) is below RANDOM_THRESHOLD. Over the generator period of 2^32 - 1 cycles the probability per
cycle is exactly RANDOM_THRESHOLD / (2^32 - 1), so the mean rate is RANDOM_THRESHOLD x 96 MHz / 2^32 to
within 2^-32. RANDOM_THRESHOLD 0 disables the stream.

A CALIB_PERIOD or SCALER_PERIOD tick comes PERIOD cycles after the previous one, and the first PERIOD
cycles after the first cycle of the run (now = preset). The count is kept across a change of PERIOD, so
a lowered period that it has already reached ticks at once. PERIOD 0 disables the ticks, and the count
starts again from the cycle after the last one with PERIOD 0, as from a tick. A calibration claims slot
C as given under Special placement, fires ``calib_pulse_o`` for one cycle when ``now`` equals
C - CALIB_OFFSET (so with CALIB_OFFSET 0 in the cycle of its strobe) and its strobe at C. It is never
moved, and the CALIB_OFFSET that gave C applies to the pre-pulse. A calibration is in flight from
its claim through the cycle of its strobe C, so a calibration request in that cycle is merged. A
calibration dropped at release has had its pre-pulse.

A periodic or random firing or a period tick becomes a pending request 2 cycles later. A command, a
change of the choke or error state and a spill change (from cycle s) become one 1 cycle later. The
scheduler places a pending request in a free slot from then on.

A run start clears every pending request, the calibration in flight and its pre-pulse, the spill state
(without a spill stop request), the periodic streams, the period ticks and the internal spill position,
reloads the random generator with 0x00000001 and sets the announced choke and error states to off, so a
run that starts with choke or error set announces it first. Reset does the same. After a run start such an
announcement is pending from the first cycle of the run (``now`` equal to the preset), so its strobe comes
at preset + 1 when that slot is free. A spill start or spill stop that would be seen inside the block in
the cycle before the first cycle of the run or in that first cycle is lost with the spill state. It
switches no setting, opens no spill boundary and is no spill end.

Throttle and emulators
~~~~~~~~~~~~~~~~~~~~~~

Choke and error inputs each have an enable bit. A release check sees the synchronized inputs, so an
input that is high from cycle t on drops the triggers released from cycle t + 2 on (slots from t + 3 on).
The special trigger generator gets the OR of the enabled choke inputs and the OR of the enabled error
inputs on the same cycle.

The autochoke bucket gains one token for each released physics trigger, held from its strobe's cycle S,
and loses one for each leak tick, from the cycle after the tick. A tick comes AUTOCHOKE_PERIOD cycles
after the previous one, and the first AUTOCHOKE_PERIOD cycles after B, where B is the last cycle before
the run (the cycle before ``now`` first equals the preset) or the last cycle in which AUTOCHOKE_PERIOD
was 0, whichever is later. The count is kept across a change of AUTOCHOKE_PERIOD, so a lowered period
that it has already reached ticks at once. A tick in the release cycle S - 1 of a physics trigger cancels
its token. The bucket does not go below 0 and saturates at 511. Autochoke is set when the bucket is above
the high mark and cleared when it is below the low mark, and it follows the bucket in the same cycle.
AUTOCHOKE_PERIOD = 0 disables the autochoke and empties the bucket.

With the lock enabled, every strobe (physics or special) sets the lock from its slot on. The rising edge
of the synchronized ``eb_release_i`` or the LOCK_RELEASE command pulse clears it, and the checks of
that same cycle already see it clear. A strobe and a release in the same cycle leave the lock set for
the following cycles, because the event builder has not yet seen that strobe. While the lock is
disabled it is clear. Physics releases under lock are dropped with cause lock, specials wait until it
clears, and a calibration at its slot is dropped.

Emulator k models a derandomizer of depth D_k events read out in R_k cycles per event. Its state is the
finish time F of the last event's readout, and F follows max(F, now) every cycle. An event at t is
admissible when F - t <= (D_k - 1) x R_k, and admitting it sets F = max(F, t) + R_k. Each emulator keeps
three states:

- The exact state F_rel covers the strobes that went out. It is checked at every release and for every
  special, and it is updated by every strobe.
- The projection F_proj covers every reservation. It is checked at admission at the candidate's slot S,
  and an admitted candidate sets F_proj = max(F_proj, S) + R_k.
- The reservation state F_res covers the reservations alone. An admitted candidate sets
  F_res = max(F_res, S) + R_k, and apart from the drop below nothing else changes it.
- A special strobe at P (placed, or a calibration that passed its checks) sets
  F_proj = max(F_proj, P) + R_k, which adds R_k when reservations are pending. A calibration claim does
  not change the projection.
- A physics trigger dropped at release corrects the projection. With a later reservation still pending
  it becomes max(F_proj - R_k, F_res), and F_res stays. With none pending it becomes F_rel, and F_res
  becomes now. The correction is made in the release cycle S - 1, so an admission in an earlier cycle
  does not see it.

Within one cycle a special comes first, then the admission check, then the correction of a drop, and
last the update of an admitted candidate, so the admission check does not see the correction of its
cycle. A candidate admitted in the cycle of a drop is not a later reservation of that drop: it is added
after the correction. A special and a drop never meet. An emulator with D_k = 0 admits everything. New
depth and readout values apply two cycles after they switch. Run start clears the three states, the
lock and the bucket.

Let X_k be the exact finish time of the pending reservations: F_rel followed through every pending
reservation in slot order with F = max(F, S) + R_k. From run start, and from any cycle with no
reservation pending and F_proj >= F_rel, F_proj >= X_k holds in every cycle for as long as R_k does not
change. A reservation admitted while it holds passes the exact check at its slot, unless a special was
placed ahead of it or a setting changed before its slot. A drop leaves X_k at most the larger of its
old value minus R_k and the finish time of the later reservations alone, which F_res bounds, so the
correction keeps F_proj >= X_k. It is exact, when F_proj was, if F_res <= F_proj - R_k or if a later pending
reservation was admitted with F_res <= S. Otherwise F_proj can lie above X_k:

- by at most R_k for each drop with a later reservation pending and each special placed with
  reservations pending since F_proj last equalled X_k, and
- with D_k >= 1, by at most (D_k - 1) x R_k plus R_k for each special placed since the last admission.

The excess ends at run start, at a drop with no reservation pending after it, at an admission with
F_proj <= S, and once now reaches F_proj.

The finish-time rule counts the buffered events in units of one readout time, so it bounds them to D_k
only while they share one R_k. Both checks therefore use the limit (D_k - 1) x B_k, where B_k is the
bound readout, while specials, admissions, strobes and drops still add R_k:

- Outside a hold, B_k = R_k. In a hold, B_k is the smaller of R_k and B_k of the cycle before.
- A hold begins in the first cycle of a new R_k, the cycle in which it applies. Let E_k be
  max(F_rel, now) in that cycle, before its events. A cycle is in the hold while it is one of the
  first two cycles of the new R_k or while now + 1 < E_k.
- A new R_k during a hold begins a new hold, which starts from the B_k already reached.
- Run start clears neither the hold nor B_k. Reset sets B_k = 1 and ends the hold.

Every event that went out before the change is read out by E_k, and every event in the derandomizer
during a hold has a readout of at least B_k, so the exact check keeps at most D_k events in the
derandomizer across a change of R_k. A smaller R_k lowers the limit at once, and a larger one raises it
only when the hold ends, in the third cycle at the earliest.

Distribution lanes
------------------

A strobe starts a 20-bit frame on the four lanes in the same cycle. Frame bit 0 is the start bit (1),
bits 1 to 4 are the trigger type (most significant bit first), bits 5 to 18 are event number bits 13 to 0
(most significant first), and bit 19 is even parity, so the 20 bits hold an even number of ones. In
frame cycle k (0 to 4, cycle 0 being the strobe cycle) lane j carries frame bit 4k + j. Idle lanes are 0.

============  ======  ============  ======  ============  ======
Type          Code    Type          Code    Type          Code
============  ======  ============  ======  ============  ======
physics       0x1     calibration   0x5     choke on      0x9
periodic A    0x2     spill start   0x6     choke off     0xA
periodic B    0x3     spill stop    0x7     error on      0xB
random        0x4     scaler        0x8     error off     0xC
============  ======  ============  ======  ============  ======

Records
-------

Every strobe has a record, and records leave in strobe order on the 64-bit stream, with TLAST on the last
beat. Data is held stable while TVALID is high and TREADY low.

======  ==========  ===================================================================================
Beat    Bits        Field
======  ==========  ===================================================================================
0       [63:32]     event number
0       [31:28]     trigger type
0       [27]        0
0       [26:16]     causes of the candidates lost since the previous record, bit k for cause k of the
                    outcome table (0 inhibit ... 10 flush)
0       [15:0]      number of candidates lost since the previous record, saturating
1       [63:48]     truncated mask
1       [47:0]      reference time (compensated)
2       [63:48]     matched conditions
2       [47:32]     accepted conditions
2       [31:16]     late mask
2       [15:0]      incomplete mask
3       [4s+3:4s]   number of primitives of source s that follow (0 to 8)
4 ...   [63:16]     primitive time (compensated), grouped by source in source order, in time order
4 ...   [15:0]      primitive payload
======  ==========  ===================================================================================

A candidate is lost when it dies at admission or is dropped at release. A run start can cut the copy of
a record that was released but not yet copied. Such a record is sent with four beats, a truncated mask
of 0xFFFF and a reference time of 0, because its primitives have been flushed. Records of special triggers have
four beats: beat 1 carries the slot as reference time, and the other fields of beats 1 to 3 are 0.

Records are never lost. Admission reserves a record's buffer space, and a release is dropped with cause
backpressure while the released but unsent beats are above the high mark of RECORD_MARKS, until they fall
below the low mark. The buffer is a ring of 8,192 beats. A physics record takes 4 beats plus one per
primitive at admission, and its space returns when the output stage has sent its last beat or, for a
dropped record, has skipped it. The output stage takes records in strobe order, so the space of a dropped
record waits behind the records released before it. A candidate dies with cause full when its record
does not fit or when the 8-entry capture queue is full.

The 2,048-entry pending queue never fills, so it never decides a death. A reference time is at most 64
cycles ahead of ``now`` at the range check of its primitive. The candidate is admitted at least 15
cycles after the trailer of its frame, which comes at least one cycle after the primitive's last word,
so ``now`` has advanced by at least 14 since the value that the check used, and the slot lies at most
L + 50 cycles ahead of ``now`` at admission. A reservation leaves in cycle S - 1 and admitted slots lie
at least SPACING apart, so the queue holds at most floor((L + 48) / SPACING) + 1 reservations with the
largest L and the smallest SPACING, which is 1,609. The design still checks the queue for full at
admission, as a guard only.

Every release, physics or special, dropped or not, also takes an entry of the 32-entry release log. The
output stage takes the entries in order, each when it starts that record or skips it, and the entry
leaves the log then. A dropped physics release that follows a dropped entry still waiting in the log
(not at its head) shares that entry. The log counts as full while fewer than 4 entries are free, and a
physics release that finds it full at S - 1 is dropped with cause backpressure.

Capture queue and copy
~~~~~~~~~~~~~~~~~~~~~~

The record builder copies every admitted record from the source FIFOs into the buffer, one record at
a time and in admission order. A candidate admitted in cycle a enters the capture queue in that cycle
and leaves it when its copy starts, in cycle C = max(a + 1, E'), where E' is the cycle of the last
request of the copy before it. The copy moves at most one beat per cycle. It issues header beats 1 to 3
in cycles C + 1 to C + 3 and then requests the n primitives of the record (the sum of the counts of
beat 3) in record order, one in each cycle from C + 4 on in which the source FIFO grants it. Beat 0 is built by the output stage and is not
copied. A copy that loses no cycle makes its last request in cycle E = C + 3 + n.

A copy loses a cycle when

- the FIFO of the source being read refuses the request, because in that cycle it writes a row of two
  primitives from its link or reads a row of two entries for the merge,
- all 8 places for beats in flight are taken, because row writes waited for reads of the output stage
  in the same buffer bank (each row write waits at most one cycle).

These cycles depend on the FIFO and buffer accesses, which a model at the ports does not follow, so E
is exact for a copy without a loss and otherwise a lower bound. We measured the losses in the top
tests ``bursts_accept_all`` with seeds 1 and 2 and, with seed 1, ``bursts_accept_all_9600``,
``bursts``, ``accept_all_free`` and ``latency_192``. A copy lost at most 28 cycles there, which is a
measured figure and not a derived bound. At the ports a copy may therefore end in any cycle from E on.
A queue that is full with every copy ending at its E is full, and otherwise full is free for an
admission while a copy admitted before it may still run past its E.

Admission reads the queue as it stands in its own cycle. A candidate in cycle a finds the queue full
when 8 candidates admitted before a have not started their copies before a, so an entry whose copy
starts in cycle a still counts. A death takes no entry. Special records are built by the output stage
and use neither the queue nor the buffer, and a record dropped at release is copied like any other. A
run start empties the queue and stops the copy in progress.

Registers
---------

The register port is APB4 with 32-bit registers at word addresses. Every access takes two wait states
(PREADY rises in the third cycle of the access phase), which masters must not rely on. Settings come in three kinds:

- Static settings can be written only while the run is stopped. A write while the run is active is
  refused.
- Decision settings are written to a shadow copy. The COMMIT command applies the whole shadow set at once
  while the run is stopped, and at the next spill start while it is active. A shadow write between that
  spill start and the moment the decision pipeline switches is refused. Reads return the shadow value.
- Status and counters are read-only.

An access gets PSLVERR, and a write changes nothing, when the address is unmapped or not word aligned, a
write has a strobe other than 4'b1111, a read-only register is written, a static setting is written while
the run is active, a decision setting is refused as above, or a value is outside its range. The range of
REF_SOURCE, LATENCY and SPACING applies to the whole written word. OFFSET, SOURCE_CFG, LATE_TIMEOUT,
RECORD_MARKS and the other global, source and condition registers take the bits of their fields and
ignore the rest.

Global registers
~~~~~~~~~~~~~~~~

=======  ==============  ========  ============  ================================================================
Address  Name            Kind      Reset         Fields
=======  ==============  ========  ============  ================================================================
0x000    ID              RO        0x53475401    block identifier
0x004    BUILD           RO        build         [7:0] number of sources, [8] Local build
0x008    CONTROL         RW        0             [0] RUN (run active), [1] TRIGGER_ENABLE
0x00C    COMMAND         WO        0             [0] COMMIT, [1] RUN_START, [2] LOCK_RELEASE, [3] CALIBRATE,
                                                 [4] SCALER; reads 0
0x010    STATUS          RO        0             [0] run active, [1] commit pending, [2] spill active,
                                                 [3] bank ready, [4] bank overwritten before read
0x014    NOW_LO          RO        0             now[31:0]; a read captures now[39:32] for NOW_HI
0x018    NOW_HI          RO        0             [7:0] now[39:32] as captured
0x020    PRESET_LO       static    0             preset[31:0]
0x024    PRESET_HI       static    0             [7:0] preset[39:32]
0x028    REF_SOURCE      static    0             [3:0] reference source, below the number of sources
0x02C    ARRIVAL_WINDOW  static    16384         [23:0] cycles
0x030    LINK_TIMEOUT    static    4096          [23:0] cycles
0x034    TX_SOURCE_ID    static    0             [7:0] source ID of the outbound link (Local build)
0x040    LATENCY         decision  192           [13:0] L, 192 to 9600
0x044    SPACING         decision  8             [7:0] 6 to 255
0x048    RECORD_MARKS    decision  see fields    [13:0] high mark 6144, [29:16] low mark 4096, each <= 8192
=======  ==============  ========  ============  ================================================================

Writing 1 to a COMMAND bit starts the command. RUN_START acts as ``run_start_i``. COMMIT while a commit
is pending is merged with it. STATUS[1] stays set from a COMMIT while running until the decision set
has switched.

Spill boundary
~~~~~~~~~~~~~~

A COMMIT while the run is active waits for the next spill start B (the spill start input, or the
internal generator). We switch the settings in two steps:

- The real-time set (throttle, emulator and special settings and RECORD_MARKS) switches at the spill
  start s and is in force from cycle s + 1, so a release in s still sees the old settings.
- The merge holds the first reference with T >= {B, 0}. When the merge frontier has reached {B, 0} and
  every earlier reference has left the merge, coincidence, condition and admission stages under the old
  settings, the decision set switches (source settings, conditions, prescalers, LATENCY, SPACING), and
  the merge goes on with the held reference.

Shadow writes of decision settings (the throttle and special block included) are refused from the cycle
of B until the decision set has switched.

The decision set also switches when no reference before the boundary can still arrive. This is the
case in a cycle after B in which every enabled source is late, the merge holds no reference that is
waiting to start, and the reference source has no committed primitive waiting to be loaded or
skipped. The merge frontier then moves up to {B, 0} in the first such cycle, which is max(s, D) + 1
at the earliest (s and D as below), and holds {B, 0} from the next cycle. A reference primitive with a
time below {B, 0} that reaches the head of the reference source's FIFO before that cycle is loaded and
started, and one that reaches it later is skipped. The head is reached at least seven cycles after the
trailer of the primitive's frame (commit plus the FIFO's lead). A late source can rejoin with a
watermark below {B, 0}, and the references from {B, 0} on then wait for it as described under
Watermarks and late sources. The switch then follows as above, once every earlier reference has left
the admission stage, so no reference with T < {B, 0} is decided under the new settings. When no source
is enabled, the condition on late sources is met at once, and the case holds as soon as the merge and
the reference source have no reference waiting.

The cycle of this switch is exact. Let s be the cycle of the spill start B, D the cycle in which the
last enabled source is declared late (the first cycle in which its late condition holds), and P the
cycle in which the last reference before the boundary was started (left out when none was). The
decision set switches in cycle max(s, D, P + 3) + 2, and STATUS[1] reads 0 from the next cycle on.
This holds when no committed primitive of the reference source is left to be loaded or skipped from
cycle max(s, D) + 1 on. A primitive of the reference source that is still waiting then is loaded or
skipped first, and can only delay the switch. When no source is enabled, D is left out of the
maximum.

Moving the frontier is not an event of the statistics. It can make the bank of an earlier spill end
ready (STATUS[3]), because the frontier then lies past that spill end. Primitives that fall below the
new discard cutoff and reference primitives skipped against the new frontier are counted by the cycle
in which the block discards or skips them, as any others.

The open rules are settled as follows:

- Clearing RUN while a commit is pending or the boundary is open applies the rest of the commit at once.
  Every decision setting switches in that cycle, so a reference already started may be decided with
  settings of both sets.
- A run start while the boundary is open switches the decision set at once, because the decision
  pipeline is empty after it. A commit still waiting for B stays pending across a run start, also when
  the spill start falls in the two cycles that the run start drops, and it waits for the next spill start.
- A lower L applies to the first candidate after the switch. Candidates whose slot then falls before the
  last reservation die with cause spacing.
- A new SPACING applies to admission and placement from the first cycle after the switch, and to the
  calibration claim one cycle later. Slots already on the timeline keep their gaps, so strobes near the
  switch may be as close as the old SPACING.
- The prescaler of a condition whose PRESCALE was written is cleared in the cycle the decision set
  switches.

Source registers
~~~~~~~~~~~~~~~~

Source s (0 to 15) has four registers at 0x100 + 0x10 x s. The registers of sources the build does not
have are unmapped.

=======  ==============  ========  ======  ============================================================
Offset   Name            Kind      Reset   Fields
=======  ==============  ========  ======  ============================================================
0x0      OFFSET          static    0       [23:0] signed offset in fine steps, +-2,457,600
0x4      SOURCE_CFG      decision  0x10    [0] ENABLE, [7:4] MULT 1 to 8, [25:16] HALF_WIDTH 0 to 768
0x8      THRESHOLDS      decision  0       [15:0] THRESHOLD0, [31:16] THRESHOLD1
0xC      LATE_TIMEOUT    decision  4096    [23:0] cycles, 192 or more
=======  ==============  ========  ======  ============================================================

A write of OFFSET takes bits [23:0] as a signed value, and a read returns it sign-extended to 32 bits.

Condition registers
~~~~~~~~~~~~~~~~~~~

Condition c (0 to 15) has six decision registers at 0x200 + 0x20 x c. Offsets 0x18 and 0x1C are
unmapped.

=======  ==============  ======  ================================================================
Offset   Name            Reset   Fields
=======  ==============  ======  ================================================================
0x00     COND_CFG        0       [0] ENABLE
0x04     PRESCALE        1       [23:0] N
0x08     CODE0           0       code of flag f (0 to 15) in bits [2f+1:2f]
0x0C     CODE1           0       flags 16 to 31
0x10     CODE2           0       flags 32 to 47
0x14     CODE3           0       flags 48 to 63
=======  ==============  ======  ================================================================

Throttle and special registers
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

All are decision settings. Emulator k (0 to 3) has two registers at 0x420 + 8 x k.

=======  ===================  ======  ==========================================================
Address  Name                 Reset   Fields
=======  ===================  ======  ==========================================================
0x400    CHOKE_ENABLE         0       [15:0]
0x404    ERROR_ENABLE         0       [15:0]
0x408    AUTOCHOKE_PERIOD     0       [23:0] leak period in cycles, 0 disables
0x40C    AUTOCHOKE_MARKS      0       [7:0] high mark, [15:8] low mark
0x410    LOCK                 0       [0] lock enable
0x420    EMU_DEPTH            0       [6:0] D, 0 to 64, 0 disables the emulator
0x424    EMU_READOUT          1       [15:0] R, 1 to 65535
0x480    PERIODIC_A_PERIOD    0       [23:0] cycles, 0 disables
0x484    PERIODIC_A_START     0       cycles after spill start
0x488    PERIODIC_A_STOP      0       cycles after spill start
0x490    PERIODIC_B_PERIOD    0       as A
0x494    PERIODIC_B_START     0       as A
0x498    PERIODIC_B_STOP      0       as A
0x4A0    RANDOM_THRESHOLD     0       probability per cycle x 2^32, 0 disables
0x4A4    CALIB_OFFSET         0       [15:0] cycles from pre-pulse to strobe, 0 to 65535
0x4A8    CALIB_PERIOD         0       [23:0] cycles, 0 disables
0x4AC    SPILL_MODE           0       [0] internal spill generator
0x4B0    SPILL_PERIOD         0       cycles
0x4B4    SPILL_LENGTH         0       cycles
0x4B8    SCALER_PERIOD        0       [23:0] cycles, 0 disables
=======  ===================  ======  ==========================================================

The range of EMU_DEPTH, EMU_READOUT and CALIB_OFFSET applies to the whole written word, so a write
with bits set above the field is refused. The other registers of this block take the bits of their
fields and ignore the rest. The COMMAND bits LOCK_RELEASE, CALIBRATE and SCALER act in the cycle after
the end of the COMMAND write, and they are accepted whether the run is active or not.

Status and counters
~~~~~~~~~~~~~~~~~~~

Counters are 32 bits and saturate at 2^32 - 1. SOURCE_STATUS of source s is at 0x800 + 4 x s.

=======  =================  ===============================================================================
Address  Name               Fields
=======  =================  ===============================================================================
0x800    SOURCE_STATUS      [0] late, [1] link-down, [2] watermark valid, [3] gap open, [26:16] FIFO level
=======  =================  ===============================================================================

Source counters of source s are at 0x1000 + 0x40 x s.

=======  ===============================================
Offset   Counter
=======  ===============================================
0x00     primitives committed
0x04     crc errors
0x08     malformed frames
0x0C     order errors
0x10     range errors
0x14     overflow errors
0x18     sequence errors
0x1C     link-down declarations
0x20     late declarations
0x24     rejoins
0x28     entries discarded in late periods
=======  ===============================================

Outcome counters are at 0x1800.

=========  ======================================================
Address    Counter
=========  ======================================================
0x1800     references that reached the condition stage
0x1804     no match
0x1808     prescaled
0x180C     accepted
0x1810+4k  dead by cause k (0 inhibit ... 10 flush)
0x1840     reference primitives skipped (see Watermarks and late sources)
0x1844     strobes
0x1848     records sent
=========  ======================================================

Condition c's counters are at 0x1C00 + 0x40 x c.

=========  ======================================================
Offset     Counter
=========  ======================================================
0x00       raw
0x04       prescaled
0x08       accepted
0x0C+4k    dead by cause k (0 inhibit ... 10 flush)
=========  ======================================================

References skipped while the reference source is late never reach the condition stage and are counted
only at 0x1840.

Statistics bank
~~~~~~~~~~~~~~~

Every counter of the map from 0x1000 to 0x1FFF is a live counter with one latched copy, the bank, read at
the same address plus 0x2000 (0x3000 to 0x3FFF). The addresses 0x2000 to 0x2FFF are unmapped.

- A spill end (spill stop while the run is active) and a run start latch the live set into the bank and
  restart the live counters from 0.
- Counters of link events, late, rejoin, discarded and skipped references, strobes, records and
  specials count by the cycle of the event. An event before the boundary cycle is counted in the bank,
  and one in it or later in the live set. The boundary cycle is the spill-end cycle, in which the spill
  stop is seen inside the block (3 cycles after the input edge, 1 cycle after p reaches SPILL_LENGTH),
  or at a run start the first cycle of the new run (``now`` equal to the preset).
- The cycle of an event is where it shows at the ports. The primitives committed and the error of a
  frame take the cycle in which the word that decides the frame (its trailer, or the word that fails
  it) is on the link. A strobe and a special sent take the cycle of ``strobe_o``, a special dropped
  at release the cycle its strobe would have had, and a record the cycle in which its last beat is
  taken. A link-down declaration takes the cycle LINK_TIMEOUT + 1 cycles after that of the last
  commit, or, when a word that fails a frame is on the link in that cycle, the first later cycle in
  which none is. Late declarations and rejoins take the cycle after the one in which the block decides
  them (the first cycle of the late condition, or cycle t + 3 of the rejoin rule). Discarded and skipped
  references and merged and suppressed requests take the cycle in which the block decides them.
- Outcome and condition counters follow the statistics epoch of the reference, which is decided by its
  time T against the spill ends of the run. The time of a spill end is ``now`` of its spill-end cycle as
  a time (``now`` × 256). The reference, its condition outcome and the admission, release or flush
  outcome of its candidate are each counted in the cycle in which they occur, and each takes the epoch
  of the reference as seen after the spill ends of the run up to and including that cycle:

  =====  ==============================================================  ===========================
  Epoch  Reference time T                                                Counted in
  =====  ==============================================================  ===========================
  live   at or after the last spill end, or no spill end yet in the run  the live set
  bank   before the last spill end and not before the one ahead of it    the bank, while it collects
  lost   before the spill end ahead of the last                          nowhere
  =====  ==============================================================  ===========================

  So an outcome in a spill-end cycle of a reference before that spill end goes to the new bank, and
  references from the spill end on count in the live set. A reference whose condition-stage outcome
  comes in or before a spill-end cycle belongs, with all its outcomes, to the epoch that spill end ends,
  whatever its T.
- The bank latched at a spill end collects from its spill-end cycle until the cycle in which it is ready.
  A spill end or a run start that comes before the bank is ready ends its collection in its own cycle, so
  the remaining outcomes of its epoch, flushes included, are lost, and the bank holds the set of the
  next epoch.
- The bank is ready (STATUS[3]) when the merge frontier has passed the spill end and no candidate of the
  bank epoch is left in the decision pipeline or the pending queue. A bank whose collection ended by
  replacement is never the one read. A run start makes the new bank ready at once.
- The flush counts of a run start (see Requests that meet) count only the candidates of the live epoch
  as given above, or all of them if the ended run had no spill end. They are added to the bank latched
  at that run start, and the flushed candidates of older epochs are lost with the bank they belong to.
- So references = no match + prescaled + accepted + dead, and raw = prescaled + accepted + dead for every
  condition, hold in every bank once it is ready and in the live set once the decision pipeline has
  drained.
- STATUS[4] is set when a latch replaces a bank that was not read, and a read of a ready bank clears it.
  The bank counts as read after any of its counters is read while STATUS[3] is set.

Special trigger counters are kept by trigger type code t (0 to 15). Code 1 (physics) is not a special
type, and its counters stay 0 with those of the codes without a type. In the
Local build they are mapped and read 0.

=========  ======================================================
Address    Counter
=========  ======================================================
0x1900+4t  specials sent (strobes)
0x1940+4t  requests merged into a pending request of the same type
0x1980+4t  requests suppressed while choke or error was set
0x19C0+4t  specials dropped at release (calibration)
=========  ======================================================

Counter read cycle
~~~~~~~~~~~~~~~~~~

A counter read takes the counter as it stands in the middle cycle of its access phase. A read whose
access phase takes cycles a to a + 2 (PREADY in a + 2) therefore shows an event of cycle e exactly when
e <= a - k, with e and k of its counter from the table. This holds in the live set and in the bank alike.

=============================================  =====================================================  ==
Counters                                       Cycle e of the event                                   k
=============================================  =====================================================  ==
link events of a source (0x00 to 0x1C)         the word that decides the frame is on the link, or     4
                                               the link-down declaration as above
late declarations and rejoins (0x20, 0x24)     the first cycle of the late condition, or cycle        1
                                               t + 3 of the rejoin rule
discarded, skipped, merged and suppressed      the cycle in which the block discards the entry,       1
                                               skips the reference or merges or suppresses the
                                               special request
references, no match, prescaled, raw, inhibit  the condition-stage outcome (m + 3, see Admission      0
                                               cycle)
deaths at admission                            the report of the death (see Pins)                     0
accepted, deaths at release                    the slot S, in which ``strobe_o`` of an accepted       -1
                                               trigger is high
strobes, specials sent and dropped             ``strobe_o``, or the slot of a dropped calibration     0
records sent                                   the last beat is taken                                 1
the bank of a spill end                        the first cycle of a ``spill_stop_i`` pulse            3
the bank of a run start                        ``run_start_i`` high, or the RUN_START write taking    1
                                               effect
=============================================  =====================================================  ==

The outcome rows hold for the outcome counters and for those of each condition. For the two bank rows
the read shows the new bank, and the live set restarted, exactly when e <= a - k. With the internal spill
generator the read shows the bank from a equal to the spill-end cycle on. Each counter of a new bank then
follows its own row, so an event of the ended set shows in the bank only once e <= a - k (a frame whose
trailer is on the link in the cycle before the spill end shows from a = spill-end cycle + 3). Note that a
read whose access phase starts in S - 1 shows a trigger as accepted but not yet as a strobe.

Requests that meet
------------------

The outcome where two requests meet on one resource in one cycle:

- Special placement and admission: the special is placed first and the admission sees it.
- Release and admission: both take effect. The admission compares with the last reserved slot, which a
  release does not change.
- A dropped release and an admission: the admission checks the emulator projection before the
  correction of the drop, and the admitted candidate is added after the correction, so it is not a
  later reservation of that drop.
- A calibration claim and an admission: the claim comes after the admission and counts its slot. A
  calibration claim and a special placement: the special is placed and the claim waits a cycle.
- A strobe and a lock release: the lock stays set.
- A shadow write and a commit: a commit while stopped is in force from the cycle in which PREADY of the
  COMMAND write is high, so no other access can meet it. A write takes effect, and is judged, in the
  cycle before its access completes (the cycle before PREADY). A shadow write taking effect in the cycle
  of a spill start that applies a commit is refused, and one taking effect in the cycle before is
  accepted and belongs to the applied set.
- Run start and a frame on a link: the frame is dropped and the receiver hunts for the next header.
- Run start and an APB write: the write takes effect. Run start does not change registers.
- Run start and a record on the stream: records already released are delivered. A trigger released in
  the run-start cycle (``run_start_i`` high, or the RUN_START write taking effect) or earlier goes out,
  and one released in the run-start cycle sends its strobe in the next cycle. Admitted triggers whose
  release cycle comes after the run-start cycle count as flush and their records are discarded. So do
  the candidates that leave the condition stage in the run-start cycle or in the cycle after it and
  admission deaths still waiting for their outcome, because none of them gets another outcome. A
  claimed calibration is forgotten.
- COMMIT and RUN_START in one write: the run start happens first.
- A second calibration request while one is in flight is merged and counted.
