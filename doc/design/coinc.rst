Coincidence engine
==================

The coincidence engine (``sgt_coinc``) compares every window entry of every source with the reference
time T in parallel and reduces the result to four flags, a late, incomplete and truncated bit and an
in-window range per source. It accepts one reference per cycle and never stalls. The result leaves two
cycles after the reference arrives from the merge.

=======  ================  ================================================================================
Stage    Cycle             Work
=======  ================  ================================================================================
compare  input             128 entry differences t - T against the half-width, 64 gap edges against the
                           window, sequence neighbours of each entry, all registered
reduce   input + 1         per-source count, flags, first sequence and gap overlap, registered to the ports
=======  ================  ================================================================================

Settings (``cfg_half_width_i``, ``cfg_mult_i``) are sampled in the input cycle together with the
reference, so one reference always sees one set of settings.

Window compare
--------------

An entry of source s at time t is in the window of reference T when it is valid and
-hw_s <= t - T <= +hw_s, where t - T is the 48-bit modular difference read as a signed number and hw_s is
``cfg_half_width_i[s]``. Both edges are included.

We compute t - T once per entry with one 48-bit subtractor and decide both edges from that difference
alone. For a half-width below 1024, a difference inside the window has bits [47:10] either all zero (0
to +hw) or all one (-hw to -1), so the edges reduce to a zero or ones detect of the upper bits and a
10-bit compare of the low bits. This keeps one carry chain in the stage and stays exact over the
whole 48-bit range, including a coarse wrap inside the window. Values of ``cfg_half_width_i`` above 768
are outside the specification, but the compare stays exact up to 1023.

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
loaded, so the payload itself is not compared here.

The in-window entries of a source are contiguous in FIFO sequence, because the window is time ordered.
The window may be stored as a ring, so the first entry is found by sequence and not by slot. Stage 1
records, for each entry, which other entries hold the sequence number one below its own. In stage 2 the
first entry is the one in-window entry with no in-window predecessor, and its sequence number is
selected by a one-hot OR.

Late sources and gaps
---------------------

A source seen as late gives four zero flags, a count of 0 and a first sequence of 0, and its late bit is
set. Its incomplete and truncated bits are still reported.

A gap [start, stop] of source s overlaps the window when it is valid, start - T <= +hw_s and, unless the
gap is open, stop - T >= -hw_s. An open gap has no known stop and is treated as reaching to infinity.
Both compares use the same upper-bit method as the entries.

Sources from ``NUM_SOURCES`` to 15 give zero flags, masks and ranges. The engine has no source enable.
A disabled source gives zero flags only when the merge presents its window empty or marks it late.

Ports
-----

===========================  =====  ===================  ==================================================
Port                         Dir    Type                 Meaning
===========================  =====  ===================  ==================================================
``cfg_half_width_i``         in     10 bits per source   half-width hw_s in fine steps
``cfg_mult_i``               in     4 bits per source    multiplicity threshold (0 acts as 1)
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

Assertions
----------

``sgt_coinc_checker`` is bound to the engine. It recomputes every result directly from the inputs with
signed 48-bit comparisons, finds the first entry by modular order of sequence numbers, delays the
result by two cycles and checks the ports against it. It also checks that the output valid follows the
input valid by exactly two cycles, that presence equals a nonzero count, that no flag is set without
presence, that a late source gives zero flags and an empty range, and that sources above ``NUM_SOURCES``
stay at zero.
