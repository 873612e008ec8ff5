Record builder
==============

The record builder (``sgt_record``) turns every admitted candidate into a record in the record
buffer and sends one record per strobe on the AXI4-Stream output, in strobe order. The record format
is given in the interface specification (section Records). The unit has five blocks:

==========================  ===================================================================
Module                      Job
==========================  ===================================================================
``sgt_record_capture``      capture queue of admitted candidates, buffer allocation
``sgt_record_assembler``    header beats 1 to 3, primitive copy from the source FIFOs
``sgt_record_buffer``       8192 x 64 record buffer in eight 1024x64 macros
``sgt_record_log``          release log, one entry per release from the scheduler
``sgt_record_output``       log walk, buffer reads, stream output, unsent count
==========================  ===================================================================

Types shared by these blocks are in ``sgt_record_pkg``.

Capture and allocation
----------------------

The scheduler admits a candidate by pulsing ``sched_record_capture_i`` with the candidate, its
address and its length. The address must equal ``record_sched_alloc_addr_o`` of that cycle and the
length must be 4 plus the sum of the sixteen range counts. The candidate's header fields, ranges, pin
tag and address go into the capture queue (8 entries of flops), and the allocation pointer moves on by
the length. ``record_sched_capture_ready_o`` is registered from the next queue count, so a capture in
any cycle in which it is high always fits. ``record_sched_free_beats_o`` is registered from the next
values of the allocation and free pointers, so it already counts a capture made in the previous cycle.

An entry leaves the queue when the assembler loads it, at the start of its copy. The queue therefore
holds the records still waiting and not the one being copied, and the ready of a cycle counts an entry
that the assembler loads in that cycle, because the pop takes effect at the clock edge.

The allocation, free and release pointers are 14 bits wide (address plus wrap bit), so a full buffer
(8192 beats) and an empty one are told apart. Space is given back when a record has left on the
stream or when a dropped record is skipped.

Every captured record also gets a 12-bit record number in capture order. Numbers are handed out like
buffer space, so no more than 2048 are live and a modular compare orders them.

Assembler
---------

The assembler takes capture entries in order. For each record it writes header beats 1, 2 and 3 and
then, for every source with a nonzero count in source order, requests sequence numbers first to
first + count - 1 on that source's capture port. The request is held until ``fifo_record_gnt_i``. The
next source and its range are chosen from a register of sources still to do, so there is no gap
between sources or between records.

Every header beat and every granted request takes one slot of an 8-entry ring in beat order. Returned
data fills the oldest waiting slot of its source, because each source returns in grant order. Returns
of different sources may arrive in the same cycle and in any order between sources. The ring drains
in order into a write-combining register that holds one 128-bit row. A row is written when both
halves are in, when the record ends there, or when the next beat belongs to another row. Partial rows
are written with only the macro of the filled half enabled. Beat 0 of a physics record is never
written, because the output stage builds it from the log entry.

The next entry is loaded in the cycle of the last request of the current record, so there is no gap
between records, and an entry that finds the assembler idle is loaded in the cycle after its capture.
With grants in every cycle the assembler moves one beat per cycle. The source FIFO serves its
single-port macros in the order row write, fetch for the merge heads, capture read, so a request is
refused in a cycle in which the FIFO writes a row from its link or fetches a row for the merge. A
granted request returns its data 3 cycles later.

The grant comes late in the cycle from the source FIFO. The load of the next entry, the pop of the
capture queue and the next beat address are formed for both values of the grant from registers, and
the grant only selects between them. The capture queue forms its next count and ready flag for both
values of the pop in the same way. The free slot at the ring tail takes the new slot in every cycle,
so the grant reaches only the valid and waiting bits of the ring. A slot that is not valid is never
read.

A record is copied when the row holding its last beat has been written. Then
``record_merge_resolve_o`` pulses one cycle later with the record's pin tag, and the copy-done record
number advances. For a last request granted in cycle E, the data returns in E + 3, enters the
write-combining register in E + 4, the row is written in E + 5 and the resolve pulses in E + 6. The
merge releases the pin in E + 7 when it is the head pin. A bank conflict with the output stage holds a
row write for one cycle, which stops the drain of the ring for that cycle, and when the ring is full
the requests stop as well.

We measured the copies in simulation traces of six top tests, counting the cycles a copy lost against
3 + n and the resolve cycle against E:

==============================  ======  ==============  ================  ==============
Test and seed                   Copies  Without a loss  Most lost cycles  Latest resolve
==============================  ======  ==============  ================  ==============
``bursts_accept_all 1``         1,214   371             21                E + 11
``bursts_accept_all 2``         1,214   345             25                E + 10
``bursts_accept_all_9600 1``    1,199   371             28                E + 10
``bursts 1``                    5,599   3,291           16                E + 11
``accept_all_free 1``           3,525   2,151           5                 E + 9
``latency_192 1``               5,490   3,373           6                 E + 9
==============================  ======  ==============  ================  ==============

In ``bursts_accept_all 1`` the 2,341 refused requests split into 1,007 row writes and 1,334 fetches,
mostly on the two sources that carry the bursts, and the ring was full in 31 cycles. The refusals
follow the link and merge traffic of the sources being read, so the lost cycles are not bounded by
the record builder alone.

Record buffer
-------------

The buffer is 4096 rows of two beats. Row bit 0 selects one of two banks and the top row bit one of
two macro pairs in the bank, so each bank has two pairs of 1024x64 macros (even beat, odd beat).

=================  ======================================================
Beat address bits  Use
=================  ======================================================
[0]                half of the row (macro of the pair)
[1]                bank
[11:2]             macro address
[12]               macro pair inside the bank
=================  ======================================================

The assembler write port and the output read port each ask for one row per cycle at most, and at
the rate of one beat per cycle each needs a row every other cycle. They meet only when both want the
same bank in the same cycle. The winner of such a conflict then alternates, so neither port waits
more than one cycle. Read data is registered in the SRAM wrapper and once more after the 4:1 row
select, so it is available three cycles after the read is granted.

Release log
-----------

Every release from the scheduler, physics or special, dropped or not, is written into a 32-entry log
of flops. The entry keeps the beat 0 fields, the slot (for specials), the length, the first and last
rows of the record and its record number. ``record_sched_log_full_o`` is high while fewer than 4
entries are free. A dropped physics release that follows a dropped entry still in the log (and not at
its head) is merged into it, adding its length and taking its record number. A run of drops under
backpressure therefore takes one entry, and drops never overflow the log.

The log also counts released space and released record numbers. Run start uses them to reclaim the
space of every record that was captured but not released.

Output stage
------------

The output stage takes log entries in order.

================================  ===========================================================
Entry                             Action
================================  ===========================================================
physics, not dropped              wait for its copy, send beat 0 from the entry, then read the
                                  record's rows from the buffer
physics, dropped                  wait for its copy (or its abandonment), then skip it and
                                  give its space back
special                           send four beats: beat 0 from the entry, beat 1 with
                                  reference time {slot, 8'h00}, beats 2 and 3 zero
physics, copy cut by run start    send four beats: beat 0 from the entry, beat 1 with truncated
                                  mask 0xFFFF and reference time 0, beats 2 and 3 zero
================================  ===========================================================

The wait compares the entry's record number with the copy-done number. A dropped record waits as
well, so its space is never reused while the assembler may still write into it.

Beats leave through a three-stage pipeline that matches the buffer read latency, so beats built from
the entry keep their place between beats read from the buffer. An 8-beat FIFO with credits takes the
pipeline output, and the stream register is loaded from it. ``m_axis_tdata_o`` and ``m_axis_tlast_o``
are held while ``m_axis_tvalid_o`` is high and ``m_axis_tready_i`` low, and ``m_axis_tvalid_o`` is low
during reset. ``record_ctrl_record_o`` pulses one cycle after the last beat of each record is taken.

Backpressure
------------

The unsent count adds the length of every physics release that is not dropped and subtracts it when
the record's last beat leaves (or when the four-beat form of a record whose copy was cut short
leaves). Special records are not counted, because they hold no buffer space.
``record_sched_backpressure_o`` is set when the count is above ``cfg_high_mark_i`` and cleared when it
is below ``cfg_low_mark_i``. It is registered from the count, so it follows one cycle late.

Run start
---------

Run start clears the capture queue and the assembler ring, drops the row being combined and resolves
no pin. The allocation pointer goes back to the end of the last released record, and capture numbers
restart at the next release number, so the reclaimed space and numbers are handed out again. Log
entries and the record being sent are kept. A released physics record whose copy had not finished is
marked in the log and leaves in the four-beat form above. The strobe went out, so the record is kept,
but its primitives are gone from the source FIFOs.

For 15 cycles after run start the assembler makes no capture request. Returns of requests granted
before run start can still arrive and find no waiting slot. The source FIFO capture read latency must
therefore stay below 15 cycles.

Port rules
----------

=====================================  ===========================================================
Rule                                   Reason
=====================================  ===========================================================
no capture in the run start cycle      the capture queue is being cleared
capture address is the allocation      the release entry's address must point at the record
address of the same cycle
capture length is 4 + sum of counts    the assembler walks the counts, the output stage the length
releases of physics records come in    the output stage and the reclaim at run start follow the
capture order                          allocation order
FIFO capture read latency below 15     see Run start
=====================================  ===========================================================

``sched_record_release_slot_i`` carries the coarse slot of a release. Only special records use it.

Checks
------

The bound checker ``sgt_record_checker`` holds these properties:

- the stream holds data and TLAST while TVALID is high and TREADY low, and TVALID is low in reset;
- a capture happens only while ready, never in a run start cycle, at the allocation address, with a
  length of 4 plus the counts and no more than the free beats;
- the capture queue never holds more than 8 entries, and the free beats never exceed 8192;
- every release finds room in the log, a release under the full flag is a dropped physics release,
  and the log holds at most 30 entries;
- the output beat FIFO is never written beyond its 8 entries;
- pin resolutions come in capture order with the captured tags;
- records leave in release order (beat 0 equal to the release), every physics record only after its
  copy (or in the four-beat form after its copy was cut short), with TLAST on the beat that the
  counts of beat 3 give.

The capture queue and allocation, the release log, the stream handshake and the record order of
the output stage are also proved with SymbiYosys (see the verification notes). The log depth and
margin are parameters of ``sgt_record_log`` (32 and 4) so that the proof can run at 8 entries.

Lint (Verilator ``-Wall`` with the project waivers, and slang) is clean. The unit has no bench of
its own and is checked through the top bench, its bound checker and the proofs above.
