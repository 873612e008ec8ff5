Distribution encoder
====================

The distribution encoder (``sgt_dist``) registers the scheduler's fire into ``strobe_o`` and starts the
lane frame in the same cycle. The fire comes one cycle ahead of the slot, so the strobe is high in the
cycle whose coarse time is the slot.

The 20-bit frame is built from the type and the low 14 bits of the event number, with the fields stored
bit-reversed so that frame bit 0 leaves first and each field goes out most significant bit first.

=======  =======================================
Bits     Content
=======  =======================================
0        start bit, 1
1 - 4    trigger type, bit 3 first
5 - 18   event number bits 13 to 0, bit 13 first
19       even parity over bits 0 to 18
=======  =======================================

In frame cycle k (0 to 4, cycle 0 being the strobe cycle) lane j carries frame bit 4k + j. The first four
bits are loaded into the lane register with the strobe and the remaining sixteen into a shift register,
which moves four bits per cycle and fills with zeros, so the lanes are 0 once the frame is out.

The scheduler keeps strobes at least 6 cycles apart, so a frame always ends before the next one starts.
A fire that arrives earlier replaces the frame in progress.

``sgt_dist_checker`` checks that the strobe is the fire of the previous cycle, that no fire comes within
the five frame cycles of the previous one, and that the frame read back from the lanes has its start
bit, the fired type and event bits, and even parity, with the lanes at 0 outside frames.
