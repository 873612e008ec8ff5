Source FIFO
===========

Each source has one ``sgt_skew_fifo``. It stores the compensated primitives of its link receiver, makes
them visible to the merge when their frame commits, keeps them for the record builder until the merge
releases them, and tracks the committed watermark and the gap ranges of the source. The receiver adds
the time-stamp offset before the write, so every time in this unit is already compensated.

Storage
-------

The FIFO holds 1024 entries (``prim_t``, 64 bits) as 512 rows of two entries in two ``sgt_sram_1p``
macros of 512 x 64. Entry n sits in row n[9:1], in the even macro when n[0] is 0 and in the odd macro
otherwise. An even entry waits in a write-combining register and goes to the macros together with the
odd entry that follows it, so a row is written once per two primitives. Both macros share one request
and one address, and the unit makes at most one row access per cycle, in this order of priority:

1. a row write (a write of an odd entry),
2. a fetch for the head queue,
3. a capture read for the record builder.

The even entry of a committed row whose odd half is not yet written (the committed partial row) is also
kept in a register of its own. Fetches and capture reads of that entry are served from it without a
macro access, and an abort restores the write-combining register from it.

Pointers
--------

Pointers are ``fifo_seq_t`` sequence numbers (10 address bits and a wrap bit) and restart at 0 at run
start. The sequence number of an entry is the value of the write pointer when it was written.

=========  ====================================================================================
Pointer    Meaning
=========  ====================================================================================
write      next entry to be written, uncommitted entries lie between commit and write
commit     end of the committed entries
fetch      next committed entry to be fetched into the head queue
read       next entry to be popped by the merge
hold       ``merge_fifo_hold_i`` while ``merge_fifo_hold_valid_i`` is high, otherwise read
=========  ====================================================================================

A write advances the write pointer, a commit copies it to the commit pointer and an abort returns it to
the commit pointer. The receiver never raises a write in the cycle of a commit or an abort, and never
raises a commit and an abort together.

Full and level
--------------

``fifo_rx_full_o`` is registered. It is computed from the write pointer after the current cycle's write
and the current hold, and it is high when that occupancy has reached the whole depth of 1,024 entries.
A write in any cycle in which full is low therefore always fits. The merge holds every entry it has
loaded into a window, so the hold never moves back and no entries need to be kept free.
``fifo_ctrl_level_o`` is the registered count of entries between
hold and commit.

Read side
---------

A head queue of eight entries feeds ``fifo_merge_head_o``. Entry 0 is the oldest committed entry not
yet popped and carries the read pointer as its sequence number, and entry 1 carries the read pointer
plus one. ``fifo_merge_head_valid_o[1]`` is high only with bit 0. The merge pops 0, 1 or 2 entries in
a cycle through ``merge_fifo_pop_i``, never more than the valid heads. ``fifo_merge_empty_o`` compares
the read and commit pointers, so it counts the entries in the head queue and in flight.

A fetch reads one row and brings in its remaining committed entries, two for an aligned full row and
one when the fetch pointer is odd or the row is the committed partial row. Fetches are issued against
credits of registered queue and in-flight counts, so the merge pop does not reach the macro request.
The loop from a fetch to the freed credit is four cycles, and eight entries of credit carry two pops per
cycle when no row writes intervene.

==================================================  ===============================================
Event                                               Cycles after the event
==================================================  ===============================================
``fifo_merge_empty_o`` falls after a commit         1
first entry of a commit at ``fifo_merge_head_o``    4 (queue with room, no row write in cycle 1)
fetched row at the head after its fetch             3
==================================================  ===============================================

Capture port
------------

The record builder asks for one entry with ``record_fifo_req_i`` and ``record_fifo_seq_i``. The
sequence number lies between hold and the read pointer. ``fifo_record_gnt_o`` accepts the request in
the same cycle when neither a row write nor a fetch needs the macros, or at once when the entry is the
committed partial row. ``fifo_record_valid_o`` and ``fifo_record_prim_o`` follow exactly three cycles
after the grant, in grant order. Run start drops requests in flight.

The grant must reach the record builder early in the cycle, and so must the fetch request. The
fetch terms (entries pending, committed partial row, pair) are therefore kept as registers, and the
fetch and the grant both read them. They are computed from the next commit pointer for a
held and for an advanced fetch pointer, and the fetch issue selects between the two. The grant then
waits only for the partial-row compare of the requested sequence number and the room in the head
queue.

Committed watermark
-------------------

A commit sets the watermark to the latest of the committed watermark (when valid), the heartbeat
watermark ``rx_fifo_commit_watermark_i`` and the time of the last primitive written in the frame,
compared as modular differences. The three pairwise compares run in parallel. The new value appears on
``fifo_rx_watermark_o`` in the cycle after the commit pulse.

Run start loads the watermark with {preset, 8'h00} and marks it valid from the next cycle, when the
coarse counter holds the preset. The load at run start and every commit restart the arrival window. When ``cfg_arrival_window_i`` = N cycles
follow a commit pulse (or the load) without another commit, the watermark turns invalid in the next
cycle, which is N + 1 cycles after the pulse. The next commit makes it valid again. After reset the
watermark is invalid until the first commit or run start.

Gaps
----

The gap queue (``sgt_skew_fifo_gaps``) holds four ``gap_t`` entries in age order, all presented on
``fifo_coinc_gaps_o``.

=====================================  ===================================================================
Event                                  Action
=====================================  ===================================================================
abort or link-down, no gap open        push an open gap with start S
commit with a gap open                 close it with stop = ``rx_fifo_commit_first_i``
commit with a sequence gap, none open  push a closed gap [S, ``rx_fifo_commit_first_i``]
push into a full queue                 the last entry takes the new stop and open flag, its start is kept
=====================================  ===================================================================

S is the committed watermark before the event when it is valid, and otherwise {now, 8'h00} minus the
arrival window in fine steps, formed from the coarse time of the previous cycle (one cycle earlier than
the event, which widens the gap). A commit with a gap open does not push a second gap for a sequence
gap, because the open gap already covers that range.

The oldest entry retires when it is closed and its stop lies strictly before ``merge_fifo_retire_i``.
The compare is registered and applied only when the queue did not change in the same cycle, so an entry
retires two cycles after the retire point passes it, or later while the queue is busy. Open entries
never retire.

Run start
---------

Run start clears the pointers, the head queue, the fetch and capture pipelines, the gap queue, full and
level, and starts the watermark load described above.
