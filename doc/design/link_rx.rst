Link receiver
=============

The link receiver (``sgt_link_rx``, one per source) takes one link word per cycle, checks the framing,
the CRC, the times and the sequence number, and writes each good primitive into the source FIFO as soon
as it has passed its checks. The frame is committed at a good trailer or rolled back at the first
failure. The unit never stalls and accepts a header in the cycle after a trailer. The time offset of the
source is added here, so the FIFO only ever sees compensated times.

Pipeline
--------

A word on the link inputs in cycle a moves through four register stages, and its decision is made in
cycle a + 4. All cycles below count from a.

=======  =======  ==================================================================================
Stage    Cycle    Work
=======  =======  ==================================================================================
s0       a + 1    input register, word decode, frame grammar, CRC update and trailer compare
s1       a + 2    48-bit add of the sign-extended offset to a primitive time or heartbeat watermark
s2       a + 3    range, order and heartbeat compares, each a 48-bit modular difference
s3       a + 4    decision, FIFO write, commit or abort, error and commit events
=======  =======  ==================================================================================

The parser in s0 turns the words of a frame into items: a header, a primitive (at its word B), a
heartbeat (at its data word), a trailer and a malformed marker. Word A of a primitive and the heartbeat
control word only update parser registers. The CRC is advanced over every word from the header through
the heartbeat data word by ``sgt_crc32``, an unrolled XOR network for 32 bits, and the trailer is
compared with the inverted running value in the same cycle.

The outputs to the FIFO and the event outputs are combinational from the s3 registers, from
``fifo_rx_full_i`` and from ``run_start_i``. The write of a primitive therefore sees the full flag of
the cycle in which it is made.

Checks and their cycles
-----------------------

============================  ==========  ===================================================================
Check                         Made in     Against
============================  ==========  ===================================================================
framing, source ID, reserved  a + 1       the frame grammar of the parser
CRC                           a + 1       the running CRC up to the heartbeat data word
range                         a + 3       bounds formed in a + 2 from ``now_i`` of cycle a + 2
order                         a + 3       previous primitive of the frame, committed watermark of a + 3
overflow                      a + 4       ``fifo_rx_full_i`` of cycle a + 4
sequence                      a + 4       expected sequence number
============================  ==========  ===================================================================

Here a is the cycle of the last word of the element, which is word B for a primitive and the data word
for a heartbeat. The range check therefore uses ``now`` two cycles after that word is on the link
inputs. A compensated time t is out of range when t - ({now, 8'h00} - ARRIVAL_WINDOW x 256) or
({now, 8'h00} + 64 x 256) - t is negative as a signed 48-bit number, so both bounds are inside the range.

A primitive is out of order when it is older than the previous primitive of its frame or older than the
committed watermark while that is valid. A heartbeat is out of order when its watermark is below a valid
committed watermark. A heartbeat below the frame's own primitives is accepted.

The committed watermark comes from the FIFO. After a commit pulse in cycle x the receiver uses its own
copy of the new watermark, with valid set, in cycles x + 1 to x + 3. The first element of a frame that
follows the trailer directly is compared in x + 2 at the earliest, so it sees the new watermark whether
or not the FIFO output has caught up. The copy is the later of the heartbeat watermark and the last
primitive of the frame. Every element of a committed frame has passed the order check against a valid
watermark, so this equals the FIFO's three-way maximum.

A run start clears the copy, and the FIFO holds {preset, 8'h00} as a valid watermark from the next
cycle, whatever the watermark was before. The first frame of a run is therefore compared with the
preset, and a time below it that is still in range is an order error (front-end test
``run_start_watermark``).

Error precedence
----------------

The first failing check of a frame decides its fate, and later words of a failed frame are ignored until
the next header. Within one element the order is malformed, range, order, overflow. Across a frame the
first element to fail wins, and the CRC and the sequence number are only looked at for a frame that has
passed everything else.

=========  =============================================================================================
Error      Raised by
=========  =============================================================================================
malformed  a header with nonzero reserved bits or a foreign source ID, a header or an unknown or
           nonzero-reserved control word inside a frame, a heartbeat after word A, a control word where
           the heartbeat data word is expected, a data word in the trailer slot, word A of a 15th
           primitive
range      a primitive time or heartbeat watermark outside the bounds above
order      as above
overflow   a primitive that passed its time checks while ``fifo_rx_full_i`` is high
crc        a trailer that does not match
sequence   a good frame whose number is not the last committed number plus one, modulo 2^16
=========  =============================================================================================

Every error but sequence pulses ``rx_fifo_abort_o`` together with its error bit. This includes a bad
header seen while hunting, which has no primitives to roll back but still opens a gap. A header inside
a frame aborts the frame, and the header itself is not used. In the trailer slot every control word is
the trailer, whatever its kind bits. A sequence error commits the frame and raises
``rx_fifo_commit_seq_gap_o``. The first frame committed after reset, run start or link-down sets the
expected number without an error.

Hunting behind a late failure
-----------------------------

The parser does not wait for the results of s2 and s3 and never learns of them. After a frame has
failed there, the parser reads the rest of it under the frame grammar, while the decision stage, which
alone records whether a frame is open, ignores every item until a header opens the next frame. Header
words are the only words whose meaning differs between hunting and the frame grammar, so the parser
passes every header word on. A header-kind word in the trailer slot goes as a trailer marked as a
possible header. The decision stage takes it as a header when no frame is open and as the trailer when
one is, and a header inside an open frame aborts that frame. The result is the same as hunting from
the failing element onwards, and no signal runs back from s3 to the parser.

Events
------

=============================  =========================================================================
Output                         Meaning
=============================  =========================================================================
``rx_fifo_write_o``            one compensated primitive for the open frame, never while full is high
``rx_fifo_commit_o``           good trailer, with ``rx_fifo_commit_watermark_o`` (compensated heartbeat
                               watermark), ``rx_fifo_commit_first_o`` (first primitive, or the
                               heartbeat watermark when there is none) and ``rx_fifo_commit_seq_gap_o``
``rx_fifo_abort_o``            the open frame is rolled back, or a bad header was seen while hunting
``rx_fifo_link_down_o``        link-down declared
``rx_ctrl_error_o``            one bit per pulse at most, numbered by ``link_err_e``
``rx_ctrl_commit_o``           same cycle as ``rx_fifo_commit_o``, with the primitive count of the frame
``rx_ctrl_link_down_o``        link-down state, set with the declaration and cleared by the next commit
=============================  =========================================================================

A commit and an abort never share a cycle, and a write never shares a cycle with either. Each counted
error is a single pulse of one bit of ``rx_ctrl_error_o``.

Link-down
---------

A saturating counter of CYCLES_W bits counts the cycles since the last commit pulse. A commit or run
start in cycle x clears it, and link-down is declared in cycle x + LINK_TIMEOUT + 1, the first cycle in
which more than LINK_TIMEOUT cycles have passed without a commit. After reset the count starts at 0 in
the first cycle out of reset. The declaration pulses ``rx_fifo_link_down_o`` and bit LINK_ERR_DOWN, sets
``rx_ctrl_link_down_o`` and clears the expected sequence number. It is made once and is cleared only by
the next commit. When a frame error is pulsed in the cycle in which link-down becomes due, the
declaration moves to the next cycle without one, so the error output never carries two bits.

The compare with ``cfg_link_timeout_i`` is made one cycle ahead, on the count of the next cycle, and
registered as a due flag, so no path runs from the setting through the compare to
``rx_fifo_link_down_o`` and on into the source FIFO and the statistics. The flag is set at a commit or
run start when LINK_TIMEOUT is 0 and otherwise when the next count reaches LINK_TIMEOUT, which keeps the
declaration in cycle x + LINK_TIMEOUT + 1. Two cases differ from a compare in the same cycle:

- LINK_TIMEOUT is static and changes only while the run is stopped. A new value reaches the compare
  one cycle after it appears on ``cfg_link_timeout_i``.
- The flag resets to 0, so with LINK_TIMEOUT = 0 in the first cycle out of reset the declaration
  would come one cycle later. The register resets to 4096, so this cannot happen in a build.

==========================================  ============  ============  ============
Version                                     Cells         Area (um2)    Slack (ns)
==========================================  ============  ============  ============
compare in the declaration cycle            5,725         81,399        +4.618
compare registered a cycle ahead            5,845         82,314        +5.181
==========================================  ============  ============  ============

Both were measured with ``make unit_sta UNIT=sgt_link_rx`` (the unit mapped and timed alone at the slow
corner with 2 ns port delays). The due flag adds one register, and the compare now reads the
incremented count. In the earlier netlist the path from ``cfg_link_timeout_i`` to
``rx_fifo_link_down_o`` was the worst of the unit, and it no longer exists.

Run start
---------

``run_start_i`` clears the input register, the parser, every pipeline stage, the open frame, the sequence
expectation, link-down, the idle counter and the watermark copy, as a reset does. No output pulses in
the cycle of run start. The word on the link inputs in that cycle is dropped, and the word of the next
cycle is the first one parsed, in hunting. Frames stamped in the previous time base then fail the
range check.

Burst lag
---------

A burst of 64 primitives on top of the 10 MHz load holds its source's watermark back for as long as the
link needs to carry it. We measured each step of that lag for the three burst shapes of the tests, with
the source sending full frames back to back while primitives wait. The link floor is 2 x 64 data words
plus 4 framing words for each of the 5 frames, 148 cycles. The link figures are over 24 isolated bursts
(mean and worst), and the decision steps are fixed pipeline figures from the unit benches.

.. list-table::
   :header-rows: 1
   :widths: 40 14 14 14 18

   * - Step (cycles)
     - Link rate
     - One per cycle
     - One time stamp
     - Measured by
   * - First burst primitive to the trailer of its last frame
     - 192 / 204
     - 182 / 197
     - 158 / 161
     - ``frontend burst_lag``
   * - Good trailer on the link to the committed watermark
     - 5
     - 5
     - 5
     - ``frontend burst_lag``
   * - Coarse time of a burst primitive to the watermark passing it
     - 68 / 81
     - 129 / 145
     - 163 / 166
     - ``frontend burst_lag``
   * - Watermark to horizon (frontier and discard only)
     - 3
     - 3
     - 3
     - horizon stages
   * - Commit pulse to the reference's decision at the condition output
     - 7
     - 7
     - 7
     - ``decision backlog``
   * - References queued ahead of the last one, one start per cycle
     - up to 14
     - up to 14
     - 63
     - merge start rate
   * - Decision to admission
     - 1
     - 1
     - 1
     - scheduler stages

A reference at L = 192 must be admitted by coarse time + 183, since admission sees a slot within 8
cycles as late. The link-rate and one-per-cycle shapes fit, with about 80 and 17 cycles to spare. The
burst that shares one time stamp does not fit. Its watermark lag of 166 cycles is 13 above the link
floor plus the receiver (153), and its 64 references then start one per cycle, so the last is admitted
about 236 cycles after its coarse time. Even a link that carried the burst at its floor would leave the last
reference at about 223 cycles. Two bursts that overlap on one source add their carrying times, about
296 cycles for 128 primitives at the floor, which no design can hide at L = 192. In ``top bursts`` 3 of
59 bursts start before the previous burst of their source has left the link. With the same seed and
those three bursts left out (``top bursts_apart``) no reference dies late.

We keep the limit of 14 primitives per frame. A 64-word frame of 30 primitives carries 64 primitives in
140 cycles instead of 148, but a primitive at the start of a frame waits for the whole frame, so the lag
of the one-per-cycle shape rises from about 92 to 98 cycles of link time, and the FIFO rollback and the
late-timeout bound grow with the frame.

