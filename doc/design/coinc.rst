Coincidence engine
==================

The coincidence engine (``sgt_coinc``) compares every window entry of every source with the reference
time T in parallel and reduces the result to four flags, a late, incomplete and truncated bit and an
in-window range per source. It accepts one reference per cycle and never stalls. The result leaves two
cycles after the reference arrives from the merge.

=======  ================  ================================================================================
Stage    Cycle             Work
=======  ================  ================================================================================
compare  input             upper bits of T plus and minus one, window edges per source, 128 entry compares
                           and 64 gap overlaps, threshold and gap results reduced to one bit, registered
reduce   input + 1         sequence neighbours, first entry, count and flags, registered to the ports
=======  ================  ================================================================================

Settings (``cfg_half_width_i``, ``cfg_mult_i``) are sampled in the input cycle together with the
reference, so one reference always sees one set of settings. The terms shared by all sources are formed
from ``merge_coinc_ref_time_i`` in the input cycle, ahead of the compares. A stage of their own would
add a cycle of latency at the ports, so it is not used.

Each source has its own compare module (``sgt_coinc_compare``), which holds the window edges of that
source and its entry and gap compares. The registers, the reductions and the shared terms stay in
``sgt_coinc``.

Window compare
--------------

An entry of source s at time t is in the window of reference T when it is valid and
-hw_s <= t - T <= +hw_s, where t - T is the 48-bit modular difference read as a signed number and hw_s is
``cfg_half_width_i[s]``. Both edges are included.

We split every time into a block number (bits [47:11]) and a position in the block (bits [10:0]). A
block holds 2048 fine steps, more than twice the largest half-width of 1023, so the window of T lies in
the block of T and at most one neighbouring block. The engine forms once per reference the block number
of T plus one and minus one. Each source adds and subtracts its half-width to the position of T:

- top = pos(T) + hw_s, and its carry tells that the window reaches into the next block;
- bottom = pos(T) - hw_s, and its borrow tells that the window reaches into the previous block.

The neighbouring block of a source is the next one when the top carries and the previous one otherwise.
An entry is in the window when it is valid and either of the following holds:

- its block equals the block of T, its position is at most top (or the top carried) and at least bottom
  (or the bottom borrowed);
- its block equals the neighbouring block, and either the top carried and its position is at most the
  low bits of top, or the bottom borrowed and its position is at least the low bits of bottom.

Every entry thus needs two 37-bit equality compares and two 11-bit magnitude compares, with no carry
chain across the full width. The method is exact over the whole 48-bit range, including a coarse wrap
inside the window, because the block numbers are compared modulo 2^37. Values of ``cfg_half_width_i``
above 768 are outside the specification, but the compare stays exact up to 1023.

Gap compare
-----------

A gap [start, stop] of source s overlaps the window when it is valid, start - T <= +hw_s and, unless the
gap is open, stop - T >= -hw_s. An open gap has no known stop and is treated as reaching to infinity.

A gap edge can lie anywhere on the time circle, so each edge is compared in full with T once. This
gives the sign of its difference to T, which decides every edge that is not near T. An edge near T is
decided by the block method of the entries, on one side only:

- the start is in when it lies before T, or in the block of T at a position up to top (or the top
  carried), or in the next block at a position up to the low bits of top when the top carried;
- the stop is in when it does not lie before T, or in the block of T at a position from bottom (or the
  bottom borrowed), or in the previous block at a position from the low bits of bottom when the bottom
  borrowed.

The sign is taken from a 47-bit magnitude compare and the two top bits, so it stays exact when the edge
lies half the time circle away from T.

Per-source results
------------------

A source that is not seen as late gives the results below. The late view comes from the merge on
``merge_coinc_late_i``.

=============  ===================================================================================
Result         Value
=============  ===================================================================================
count          number of in-window entries, 0 to 8
presence       count > 0
multiplicity   count >= ``cfg_mult_i[s]``, where a setting of 0 acts as 1
threshold 0    an in-window entry has its ``thresh0`` bit set
threshold 1    an in-window entry has its ``thresh1`` bit set
range first    sequence number of the first in-window entry, 0 when count is 0
late           ``merge_coinc_late_i[s]``
incomplete     the window [T - hw_s, T + hw_s] overlaps a valid gap of s
truncated      ``merge_coinc_truncated_i[s]``
=============  ===================================================================================

The flags of source s sit at ``coinc_cond_flags_o[4s+3:4s]`` in the order presence, multiplicity,
threshold 0, threshold 1. The threshold bits of an entry were computed by the merge when the entry was
loaded, so the payload itself is not compared here. The compare stage registers one bit per threshold
(an in-window entry has it set) and one bit for the gaps (any gap overlaps), and the reduce stage masks
them with the late view and the enable.

The in-window entries of a source are contiguous in FIFO sequence, because the window is time ordered
and the merge keeps its entries contiguous in sequence. The window may be stored as a ring, so the first
entry is found by sequence and not by slot. In stage 2 the engine records, for each entry, which other
entries hold the sequence number one below its own, and the first entry is the one in-window entry with
no in-window predecessor. Its sequence number is selected by a one-hot OR. In-window entries are at most
seven apart in sequence, so the neighbour test compares only the low four bits of the sequence numbers.

Late sources and gaps
---------------------

A source seen as late gives four zero flags, a count of 0 and a first sequence of 0, and its late bit is
set. Its incomplete and truncated bits are still reported.

A disabled source (``cfg_enable_i[s]`` low) gives zero flags, a zero range and zero late, incomplete and
truncated bits. Sources from ``NUM_SOURCES`` to 15 give zero flags, masks and ranges.

Ports
-----

===========================  =====  ===================  ==================================================
Port                         Dir    Type                 Meaning
===========================  =====  ===================  ==================================================
``cfg_half_width_i``         in     10 bits per source   half-width hw_s in fine steps
``cfg_mult_i``               in     4 bits per source    multiplicity threshold (0 acts as 1)
``cfg_enable_i``             in     1 per source         source enable
``merge_coinc_valid_i``      in     1                    a reference is presented
``merge_coinc_ref_time_i``   in     ``sgt_time_t``       reference time T
``merge_coinc_tag_i``        in     ``pin_tag_t``        pin tag of the reference
``merge_coinc_window_i``     in     8 ``win_entry_t``    window snapshot per source
``merge_coinc_late_i``       in     1 per source         source seen as late by this reference
``merge_coinc_truncated_i``  in     1 per source         window truncated for this reference
``fifo_coinc_gaps_i``        in     4 ``gap_t``          gap queue per source
``coinc_cond_valid_o``       out    1                    result valid, two cycles after the input
``coinc_cond_ref_time_o``    out    ``sgt_time_t``       T
``coinc_cond_tag_o``         out    ``pin_tag_t``        pin tag
``coinc_cond_flags_o``       out    64                   four flags per source
``coinc_cond_late_o``        out    16                   late mask
``coinc_cond_incomplete_o``  out    16                   incomplete mask
``coinc_cond_truncated_o``   out    16                   truncated mask
``coinc_cond_ranges_o``      out    16 ``range_t``       first sequence and count per source
===========================  =====  ===================  ==================================================

Size and timing
---------------

We measured the engine with ``syn/unit_sta.sh``, which maps one module as the flow does and times it on
the slow corner (``make unit_sta UNIT=sgt_coinc`` for 16 sources and ``make unit_sta
UNIT=sgt_coinc_compare``). The one- and two-source figures come from the same script with ``FILELIST``
naming ``sgt_pkg.sv``, the engine files and a wrapper module that sets ``NUM_SOURCES``. Cells are the
count that Yosys reports after ABC, area is in square micrometres, and slack is the worst setup slack
with 2 ns input and output delays. ABC adds chains of small buffers on wide fanouts, which the script
removes before timing, as the flow does at global placement. The cells include them, and their
number is given as buffers.

==========================  ===========  ========  ===========  ==========  ========
Module                      Version      Cells     Buffers      Area        Slack
==========================  ===========  ========  ===========  ==========  ========
``sgt_coinc``, 1 source     before       17,151    725          168,639     5.522
``sgt_coinc``, 1 source     after        7,096     584          77,099      5.201
``sgt_coinc``, 2 sources    before       42,792    10,067       463,248     5.577
``sgt_coinc``, 2 sources    after        13,348    1,115        142,820     4.948
``sgt_coinc``, 16 sources   after        203,583   110,137      1,754,861   4.841
``sgt_coinc_compare``       after        5,084     398          49,992      3.635
==========================  ===========  ========  ===========  ==========  ========

The former engine at 16 sources did not finish mapping alone (ABC stopped with status 9), so it has no
row here. The Central synthesis gave it about 533,000 cells.

Without the buffers, one more source costs about 16,300 cells before and 5,700 cells after the change,
of which the compare module takes 4,700. At 16 sources the engine holds about 93,400 cells, and without
its 16 compare modules about 18,500, so every module laid out alone stays below 40,000 cells. The
critical path runs from ``merge_coinc_ref_time_i`` through the window edges and the compares into
the stage 1 registers.

Assertions and proof
--------------------

``sgt_coinc_checker`` is bound to the engine. It recomputes every result directly from the inputs with
signed 48-bit comparisons, finds the first entry by modular order of sequence numbers, delays the
result by two cycles and checks the ports against it. It also checks that the output valid follows the
input valid by exactly two cycles, that presence equals a nonzero count, that no flag is set without
presence, that a late source gives zero flags and an empty range, and that sources above ``NUM_SOURCES``
stay at zero. One further assertion checks the premise of the first-entry search, that the in-window
entries of every source hold distinct, consecutive sequence numbers.

The proof ``coinc_compare`` (``make formal``) holds ``sgt_coinc_compare`` against the former compare,
one 48-bit subtraction per time followed by a zero or ones detect of the upper difference bits, and
against the signed difference form, for all inputs. The module has no state, so one step covers every
input, and the tasks ``entries`` and ``gaps`` run as a one-step bounded check, which takes half the
solver time of an induction. The tasks run it at four sizes:

=======  ==========  =======  ====  ===============
Task     Time width  Entries  Gaps  Block number
=======  ==========  =======  ====  ===============
entries  13          8        1     2 bits
gaps     13          1        4     2 bits
width16  16          2        2     5 bits
width48  48          2        2     37 bits
=======  ==========  =======  ====  ===============

The block number enters only through equality compares, the plus and minus one and the magnitude
compare of the gap edges. A 5-bit block number already holds every case these meet (same block,
neighbouring block across a wrap, far, and half the time circle away), and the entries and gaps are
independent copies of one loop body, so the four tasks together cover the shipped width and depth.
The neighbours of the block number are formed in the proof wrapper with the same expressions as in
``sgt_coinc``.
