Outbound link
=============

The outbound link (``sgt_link_tx``) turns the candidates of the Local build into primitives on a
framed link with the grammar of the inbound links. Primitives are framed from a one-entry next
register, which is fed by a 64-entry flop store. A candidate from the condition stage goes straight
into the next register when the store is empty and the next register is free or being popped, and
into the store otherwise. The framer produces one word per cycle into the output register and runs
the CRC-32 (``sgt_crc32``) over the same word, so the trailer is the complement of the CRC register
when its turn comes.

Framer
------

The framer state is the kind of the word on the output: idle, header, word A, word B, heartbeat,
heartbeat data or trailer. After a header or word B it sends word A when the next register holds a
primitive and fewer than 14 are in the frame, and the heartbeat otherwise. After a trailer or an idle
word it starts a header when the queue is not empty or 32 idle cycles have passed. A full frame is
1 + 28 + 3 = 32 words.

Because of the direct load, the next register holds a primitive in exactly the cycles in which the
queue level is not zero. A candidate offered in cycle a is counted from a + 1 and can be framed in
a + 1, so a candidate offered while word A of the one before is on the link still joins its frame.
The direct load adds one 2:1 mux in front of the next register and leaves the path from the store to
the link word as it was. The store is written at every accept, and its write pointer moves only when
the entry stays there, so the pop does not reach the write enables of the store.

- A primitive is popped in the cycle its word A is chosen, and its low word is kept for word B.
- The heartbeat word takes bits 47:32 of the heartbeat value and keeps bits 31:0 for the data word, so
  both halves come from one value.
- The queue level counts the store and the next register, and a candidate is refused when it is 64.

Watermark
---------

Three pipeline stages compute W. The first takes the minimum of the frontier and the oldest reference
in flight, and separately the oldest queued primitive. The second takes the minimum of the two. The
third moves W forward when that bound is later. Every bound is sampled in one cycle, and each input
only moves forward, so a bound that is two cycles old is still a lower bound of every primitive to
come. A reference moves from the in-flight tracker to the queue, and a primitive from the queue to
the frame, at one clock edge, so it is never in neither.

The in-flight tracker (``sgt_link_tx_track``) is an eight-entry FIFO of reference times, written at
merge start and read at the condition outcome. At a run start it is emptied and the reference started
in that cycle is not written, because the condition stage drops the references of the old run without
an outcome. At most four references are between merge start and the condition output.

The merge clears its frontier to zero at run start and loads it a few cycles later. W holds at the
preset until the frontier has been nonzero. The heartbeat value is the larger of W and the last
primitive sent, one compare in its own stage.

Verification
------------

The unit bench ``dv/tb/link_tx`` drives the unit directly and decodes the link with its own decoder
and the zlib CRC. In every test the kind of each word on the link is compared with the word order
that ``TxSchedule`` of ``dv/model/link_tx_model`` derives from the framing rules of the interface.
The reference stream has a frontier, references in flight with random delays and candidates among
them, and the bench checks each heartbeat against the oldest pending time it knows.

====================  ==========================================================================
Test                  Stimulus and checks
====================  ==========================================================================
worked_example        one candidate, the six words of the worked example of the specification
random                eight load phases up to 0.9 references per cycle, all framing, CRC,
                      sequence, spacing, watermark and full checks, W equal to the frontier at rest
full                  bursts of one candidate per cycle, the full outcome exact to the cycle
watermark_inflight    an old reference in flight for 150 to 250 cycles while the frontier runs ahead
reset_midframe        resets under load, tx_valid_o low at once, a candidate in the first cycle
run_start             run starts under load, queue emptied, sequence and W restarted at the preset
candidate_at_word_b   a second candidate offered with word A of the first, then 400 bursts of up to 16
                      candidates with gaps of 1 to 4 cycles after idle periods of 0 to 71 cycles
====================  ==========================================================================

The bound checker asserts the frame length, contiguous frames, the idle spacing, the monotonic
heartbeat and W, the queue level against its pointers, and one outcome per candidate. The framing
proof of ``dv/formal/link_tx.sby`` also proves that a heartbeat follows a header or word B only when
nothing was queued in the cycle before or the frame holds 14 primitives, with the queue count taken
from the ports.
