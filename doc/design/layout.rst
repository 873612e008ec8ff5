Layout
======

The Central build is about 1.4 million cells after synthesis, and this machine routes about 30,000
cells in an hour, so a whole-build layout would take days. We lay the design out unit by unit
instead. Each unit is taken alone through the stock OpenROAD flow on IHP SG13G2 (synthesis,
floorplan, placement, clock tree, global and detailed routing, extraction and the final report),
with the same settings and the same constraints as the build synthesis.

Method
------

``make pnr`` runs ``syn/pnr.sh``, which reads ``syn/pnr_units.txt``. Each line names a unit (its
module), the build whose file list it comes from, its floorplan and its placement density, and
whether it holds SRAM macros. A sixth column may give top parameters, such as ``NUM_SOURCES=2``
(several joined by commas, ``-`` for none), which ``syn/pnr.sh`` passes to the flow as
``VERILOG_TOP_PARAMS``. A module too large for one layout is thus synthesized at fewer sources with
the same configuration and constraints. The rest of the line says how the unit is taken. Two flows
run at a time with two threads each, at ``nice -n 10``, and ``NUM_CORES=4 bash syn/pnr.sh --one
<unit>`` runs one row alone with four threads.

Each row has a hash of what the flow synthesizes for it, which ``bash syn/pnr.sh --hash <unit>``
prints. It covers the row's build, floorplan, density, macro flag and parameters, every source file
that slang elaborates for the unit with those parameters (path and content), the text of
``syn/constraint.sdc``, and the values that the project's configuration gives the flow's synthesis
variables (``DESIGN_NAME``, ``VERILOG_DEFINES``, ``SYNTH_HDL_FRONTEND``, ``SYNTH_ARGS``,
``SYNTH_MEMORY_MAX_BITS``, ``SYNTH_HIERARCHICAL``, ``SYNTH_MINIMUM_KEEP_SIZE``, ``ABC_AREA`` and
``ADDITIONAL_LIBS``). Paths are taken relative to the tree and to the PDK, so two clones of one
commit give one hash. Layout-stage settings (the hold and power grid scripts, pin placement and the
setup reserve) are not in the hash. A layout writes ``build/pnr/<unit>/result`` with its verdict and
hash, and removes the flow's stages of a layout of another hash first, since the flow decides what to
run again by file dates alone.

``make pnr`` lays out every row without a passing result at its present hash, and counts a row that
has one as passed without laying it out again. ``make pnr PNR_UNITS="sgt_dist sgt_cond"`` lays out
the rows named. Every row line gives the row's present hash, and a result of another hash counts as
not run. A row whose build is ``parts`` is not laid out itself. Its third column names the rows it is
made of, joined by commas, and a part may be a parts row too. Such a row passes when every part has
passed at its present hash, in this run or an earlier one, and fails when any part fails. Otherwise
it is printed as ``NOT RUN`` with the parts that were not run. The run ends with a count of rows
passed, failed and not run, and it fails while any row fails or is not run. A row without a known
build or a list of parts, a part that is not a row of the file, and a row that contains itself stop
the script before any layout.

``syn/config_pnr.mk`` includes ``syn/config.mk`` and sets the unit as ``DESIGN_NAME``. A unit is
synthesized flat. The floorplan is either a core utilization (``util:40``) or, for a unit too
small for the power ring, a square core of the given side (``core:100``). There are 20 um between
die and core for the ring. Units with macros use ``syn/pnr_pdn.tcl``, which adds a macro grid to
the platform's grid: horizontal Metal5 pairs every 10 um over each macro join its VDD!, VDDARRAY!
and VSS! bars on Metal4 and reach the TopMetal1 stripes. In ``sgt_record_buffer`` the macros are
placed by ``syn/pnr_record_buffer.tcl`` (``MACRO_PLACEMENT_TCL``) instead of the macro placer, and
``PLACE_PINS_ARGS`` keeps the ports to the ends of its two channels on the left and right edges.
In ``sgt_skew_fifo`` and ``sgt_sched``, ``syn/pnr_skew_fifo.tcl`` and ``syn/pnr_sched.tcl`` fix
the two macros against the left edge with their pins facing the channel between them, where the
macro placer put them, and ``PLACE_PINS_ARGS`` keeps the ports off the edge spans behind the macros
and their halos. Units gives the reasons.

The flow's ``repair_timing`` stops with an error once its hold buffers pass 20% of the instances,
and the flow has no variable for that limit. ``syn/pnr_hold.tcl`` is sourced before the clock tree
and global route steps (``PRE_CTS_TCL`` and ``PRE_GLOBAL_ROUTE_TCL``). It wraps the flow's
``repair_timing_helper`` and adds ``-max_buffer_percent 60``, leaving the hold margin and the
constraints as they are. A unit that stays below 20% is repaired as before.

The same script gives repair a hold reserve at the SRAM macros. The slow-corner hold time of a
macro data input is 0.88 to 1.22 ns in the 512x64 Liberty, depending on the clock and data
transitions, and macro inputs that met hold after the global route missed it by up to 0.34 ns
once routed, in the first layouts of the source FIFO and the scheduler. We did not isolate whether
the clock or the data side of those paths moved. The script sets a hold uncertainty of 0.6 ns in place of the
clock's 0.2 ns on the clock pins of every macro, so that the clock tree and global route repair pad
the macro inputs by 0.4 ns more than other endpoints. ``syn/pnr_hold_end.tcl``
(``POST_GLOBAL_ROUTE_TCL``) takes it off before the global route writes its constraints, so
detailed routing and the final report use ``syn/constraint.sdc`` as written. Units without macros
are unchanged by it.

Every unit is timed with ``syn/constraint.sdc``: the 10.417 ns clock on ``clk_i`` with 0.2 ns of
uncertainty, and separate minimum (0.5 ns) and maximum (2.0 ns) delays on every other input and
output. The reset and the asynchronous inputs (choke, error, spill and release) are false paths
when the unit has them. The flow runs with the slow and fast corners and a hold margin of 0.2 ns.

At the end of the final report the flow sources ``syn/pnr_report.tcl``, which writes
``6_pnr_check.rpt`` next to the flow's reports. A unit passes when:

- every port except the clock has a minimum and a maximum delay,
- every signal net with two or more pins has a routed wire,
- the detailed router reports no DRC violation (``detailedroute__route__drc_errors``),
- the worst setup and hold slacks, with extracted parasitics, are at least 0 at both corners.

A missing report or a line that cannot be read fails the unit.

Gate-level reset check
----------------------

``bash syn/gate_sim.sh <unit> [netlist]`` simulates a synthesized netlist (by default the flow's
``1_2_yosys.v`` of that unit) in Icarus with the IHP cell models and ``-gno-specify``, and with the
SRAM models when the netlist holds macros. Every flop starts at X. The inputs are X for the first
four of eight reset cycles and 0 from then on. For 64 cycles after reset the bench checks each
output. One-bit outputs and outputs whose names end in valid, ready, req, strobe, lane, error,
enable, mask, flags, busy, full or pulse are control outputs and must never carry an X or Z bit.
Other outputs are data and are only listed when unknown.

Gate-level test of the Central build
------------------------------------

The whole Central build is too large to simulate at gate level, so we synthesize it at two
sources and run one top-level test on that netlist. ``sgt_central`` has a parameter
``NUM_SOURCES`` (16 by default), and the links above it are left open. ``syn/config_reduced.mk``
includes ``syn/config.mk`` and sets ``NUM_SOURCES = 2`` through the flow's ``VERILOG_TOP_PARAMS``,
so the netlist comes from the same flow, cells and settings as the build synthesis, with the SRAM
macros black-boxed. yosys-slang keeps the module name of a top whose parameter is changed and names
only the modules below it after their instance paths, as a trial synthesis of a small
parameterized module through the flow showed, so the top of the netlist is still ``sgt_central``.
The nickname ``sgt_central_reduced`` keeps the
results of the reduced build apart from those of the full build.

``make gate_top`` (``syn/gate_top.sh``) takes four steps:

- The flow synthesizes the reduced build with ``NUM_CORES=2`` at ``nice -n 5``.
- The top bench runs ``gate_latency_192`` on the RTL. Two sources send Poisson traffic at 10 MHz,
  one accept-all condition is enabled and L is 192. The test checks the RTL against the model as
  ``latency_192`` does. With ``+gate_files=<prefix>`` it writes every input port and PREADY of each
  cycle up to the end of the drain to ``<prefix>.ports``, and the strobe cycle and lane frame of
  each of the model's reservations to ``<prefix>.strobes``. The test fails when an admission was
  left to the observed strobe, so the strobe list is the model's alone.
- Icarus replays the port trace on ``1_2_yosys.v`` (``syn/gate_top_bench.sv``) with the IHP cell
  models, ``-gno-specify`` and the functional view of the SRAM models. Every flop and SRAM word
  starts at X. In each cycle ``strobe_o`` must be 1 exactly at the model's strobe cycles (T + L),
  the lanes must carry the model's frame in the five cycles from each strobe and be 0 elsewhere,
  and the strobe, lanes, calibration pulse, PREADY, PSLVERR and TVALID must be known from the
  second cycle of reset on. PREADY must also come in the cycles of the traced transfers, since only
  then does the trace stay in step with the bench's APB master.
- ``syn/gate_sim.sh`` runs the reset check on the same netlist.

Records are not compared on the netlist. The test runs outside ``make check``, since it takes
14 to 18 minutes. Icarus needs 4 GB of memory or more for this netlist, and the kernel stopped it
when less was free.

The figures below come from ``make gate_top`` with seed 1 on the present RTL, beside six layout
flows and two whole-build syntheses on the 8-core machine. Runs on earlier RTL (495,530 cells before
the discard counts handed over at a run start, 491,966 before the catch-up's own cutoff for the entries behind a late period's end, 491,525 before the late
source's cutoff and
the full window's wait, 487,577 before the special, statistics, horizon and merge window repairs,
473,032 before the source FIFO's registered fetch terms) gave the same strobes and the same reset
check.

==================================  =============================================================
Figure                              Measured
==================================  =============================================================
Cells of the reduced build          496,093 with 14 SRAM macros (ten 1024x64, four 512x64)
Cell and macro area                 9.81 mm2
Synthesis wall time                 9 min (532 s)
Cycles replayed                     5,680 (reset, configuration, 4,000 cycles of traffic, drain)
References and strobes              410 references, 230 strobes, 180 dead with cause spacing
Strobes and lane frames checked     230 of 230 at T + L as the model, no other strobe
Control outputs                     known from the second reset cycle on, and in the reset check
                                    (7 control outputs on each of 64 cycles)
Replay and reset check wall time    6 min (367 s) and 1 min (67 s)
==================================  =============================================================

Results
-------

The figures below were measured with ``make pnr`` (``syn/pnr.sh``). Cells are the placed instances
without fill and decap cells. The slacks are the worst setup and hold slacks after detailed routing
and extraction. The wall time is that of the run that gave the row. The rows of earlier hashes ran
two to four flows at a time with a load of 10 to 25 on 8 cores, and the rows of the present tree as
given below the table.

====================  ======  ===============  ======  ==========  ===============  ===============  =======  ============
Unit                  Cells   Core (um)        Routed  Router DRC  Setup slow/fast  Hold slow/fast   Wall     Hash
====================  ======  ===============  ======  ==========  ===============  ===============  =======  ============
sgt_dist              144     99.8 x 94.5      yes     0           7.157 / 7.807    0.253 / 0.232    4 min    99fc014e05a2
sgt_special           5,272   359.5 x 355.3    yes     0           0.848 / 5.349    0.241 / 0.173    23 min   9d30531c49d9
sgt_link_rx           7,929   453.1 x 449.8    yes     0           2.726 / 5.500    0.268 / 0.155    26 min   44716fd9aa72
sgt_record_output     10,650  529.0 x 525.4    yes     0           2.439 / 5.261    0.374 / 0.136    34 min   52d2ce3581a6
sgt_ctrl_rt           6,382   447.4 x 442.3    yes     0           2.263 / 4.665    0.329 / 0.241    32 min   0c15407b29c1
sgt_record_buffer     6,005   1699.7 x 1697.2  yes     0           0.201 / 4.117    0.867 / 0.216    22 min   be411c6c46a3
sgt_link_tx_track     3,184   295.7 x 291.1    yes     0           4.991 / 6.928    0.245 / 0.202    11 min   c0950f45cf56
sgt_coinc_compare     5,842   352.8 x 347.8    yes     0           1.090 / 4.178    1.076 / 0.919    27 min   3e92bae04d21
sgt_record_capture    25,542  816.5 x 812.7    yes     0           1.432 / 5.496    0.653 / 0.170    96 min   5c7469348e3a
sgt_horizon           16,309  662.9 x 657.7    yes     0           1.839 / 5.324    0.451 / 0.146    60 min   47c353f4ea54
sgt_stats_conditions  23,474  803.0 x 797.6    yes     0           0.616 / 4.010    0.434 / 0.130    184 min  4ec0ec5babc3
sgt_cond              19,374  808.8 x 805.1    yes     0           1.920 / 5.811    0.547 / 0.173    126 min  d1075921cdac
sgt_coinc             16,190  599.5 x 593.5    yes     0           1.334 / 5.531    0.198 / 0.198    178 min  fa874fe1e716
sgt_skew_fifo         24,221  1319.5 x 1315.4  yes     0           0.817 / 4.541    0.405 / 0.073    140 min  24e171a2dc44
sgt_stats_sources     25,643  830.9 x 827.8    yes     0           0.685 / 4.014    0.493 / 0.154    111 min  c7a37defabf9
sgt_sched             25,432  1609.4 x 1606.5  yes     0           0.744 / 4.152    0.480 / 0.113    372 min  d8aac3ae41fa
sgt_stats             29,881  892.3 x 888.3    yes     0           0.508 / 4.526    0.667 / 0.169    138 min  9b48a29bcc7c
sgt_ctrl              38,517  1120.3 x 1115.1  yes     0           0.399 / 4.451    0.498 / 0.112    233 min  96614021386a
sgt_throttle          28,464  969.6 x 963.9    yes     0           0.727 / 5.285    0.469 / 0.156    395 min  cd71727f3cb5
sgt_merge_window      20,613  722.9 x 718.2    yes     0           0.489 / 3.961    0.407 / 0.168    179 min  4e3010c0865c
sgt_stats_specials    35,128  1009.0 x 1005.5  yes     0           0.009 / 3.732    0.659 / 0.165    358 min  0ce1413ad14d
sgt_record_assembler  21,609  706.1 x 703.1    yes     0           0.463 / 4.815    0.490 / 0.165    169 min  5ae1d66854e3
sgt_record_log        39,248  1051.7 x 1047.1  yes     0           0.403 / 3.975    0.531 / 0.124    344 min  e7fd50bdd1f1
sgt_link_tx           37,916  1015.2 x 1013.0  yes     0           0.794 / 5.274    0.621 / 0.176    380 min  6347196ed55c
sgt_merge_pins        34,744  1066.6 x 1062.2  yes     0           1.448 / 5.445    0.705 / 0.194    383 min  9428342532fa
sgt_merge             35,322  1021.4 x 1016.8  yes     0           0.471 / 4.012    0.512 / 0.150    242 min  075c40ca7d75
====================  ======  ===============  ======  ==========  ===============  ===============  =======  ============

Every row of the table passes. ``sgt_ctrl_rt`` passed at its second attempt. Its first (4,161
cells) stopped in the clock tree step, where 1,004 endpoints, nearly all of them active settings
loaded straight from their shadow registers, failed hold by the 0.2 ns margin once the clock tree was
built, and ``repair_timing`` stopped at its limit of 20% of the instances after inserting 990 hold
buffers. The second ran with the raised limit of Method and inserted 1,433 hold buffers, which is
why the unit has 6,382 cells after layout against 4,033 after synthesis. ``sgt_record_buffer``
passed at its second attempt, with its macros placed in facing pairs (Units). ``sgt_record_capture``
had 25,383 placed cells in its first layout against 15,799 after synthesis, and it has 25,542 in
the layout that the table gives.

The worst setup paths are port paths in most units. In ``sgt_special`` it runs from
``cfg_spill_period_i`` into the spill position counter of ``sgt_special_spill``, in ``sgt_ctrl_rt``
from ``rt_addr_i`` to ``rt_rdata_o``, in ``sgt_horizon`` from ``now_i`` into the committed watermark
register, in ``sgt_stats_conditions`` from ``read_condition_i`` through the read multiplexer to
``read_bank_o``, in the earlier layouts of ``sgt_skew_fifo`` from ``now_i`` into the gap window start of
``sgt_skew_fifo_gaps``, and in the first layout of ``sgt_stats`` from ``run_start_i`` into a bank
register of the global counters (0.472 ns). In ``sgt_link_rx`` it runs from the registered link word into the CRC
register.

``sgt_cond`` passes at its first full run, with the lower placement density of Units. ``sgt_coinc``
at two sources passes at its first, with a hold slack of 0.198 ns at both corners, on the flop
inputs that the 0.2 ns uncertainty leaves closest.

``sgt_merge_window`` passes at its second attempt. The first failed and has no routed result. Its
clock tree step found 753 endpoints below the hold margin and inserted 977 hold buffers. Timed on
``4_cts.odb`` with placement parasitics (a scratch OpenROAD script), the worst setup path ran from
the cutoff port of that RTL (``cutoff_i[3]``) through two chains of about 20 single buffers into
``next_seq_q[5]`` (-1.28 ns). The global route repair took the worst setup slack from -2.209 ns to
-1.557 ns, with 816 endpoints still failing (the worst at ``fifo_pop_o[0]``), and the incremental
global route after it overflowed (GRT-0116). The run took 18 minutes. The window then got its own
copy of the cutoff register, a registered entry cutoff and a shorter pop path (``merge.rst``), which
took it from +0.887 to +3.393 ns in ``make unit_sta``. In the second attempt the global route repair
left -0.018 ns on ``fifo_pop_o[1]``, and the routed unit met setup with 0.268 ns at the slow corner.

``sgt_ctrl`` at two sources passes, with 38,430 placed cells against 23,636 after synthesis in its
latest layout. Its clock tree step found 6,664 endpoints below the hold margin, most of them the
register-file loops of the table above, and inserted 8,656 hold buffers under the raised limit of
Method. Its detailed router needed 50 minutes for the first pass and ran a second pass after it.
``sgt_throttle`` passes at its first attempt.

``sgt_record_assembler`` is taken at eight sources (Units). At sixteen sources its first full run
reached the detailed router after 20 minutes and had 41,898, 29,774 and 27,829 open violations after
the first three iterations, about 25 minutes each, nearly all Metal2 shorts and spacing violations
(14,225 and 12,321 after the third). The global route had shown no overflow (Metal2 36.7% and Metal3
42.4% used). The unit has 1,825 port bits at sixteen sources, which the pin placer puts on Metal2
and Metal3 at the edges, and the run was stopped after 100 minutes. At eight sources it passes at its
first run. The routed worst path of that run ran from register to register, at 0.403 ns at the
slow corner, and the report that named its ends was not kept. Its layout at the present hash has
0.463 ns.

``sgt_stats_specials`` passes at its first run, with 9 ps of slow setup slack on a port path.
``sgt_record_log`` and ``sgt_link_tx`` pass at their first complete runs, with their worst paths
from ``sched_record_release_type_i`` into the release log and from ``merge_tx_frontier_i`` into
the bound decision stage. Their detailed routers began with about 22,000 and 24,000 violations and
ended with none after 65 and 68 minutes. These two ran with four threads each beside other builds.

``sgt_merge_pins`` passes at its first run, on the present RTL, with its worst path from the head
pointer to ``head_range_o``. ``sgt_merge`` at one source was first started after the window's second
attempt. Its clock tree step inserted hold buffers for 14.3% of the area, and after the global route
repair its worst setup slack was -0.262 ns (on ``merge_fifo_pop_o[0]``), and it had not ended when
that work stopped. The second run, on the RTL with the registered queue empty flag (``merge.rst``),
had -0.02 ns after the global route repair and passes once routed, with 0.198 ns at the slow corner
from ``fifo_merge_head_i`` into a window entry. Its worst register path runs from the window's entry
cutoff into a window entry (0.373 ns).

The statistics counters then took the flush count on a port of their own (``ctrl.rst``), which
changes ``sgt_stats``, ``sgt_stats_sources``, ``sgt_stats_conditions`` and ``sgt_stats_specials``,
and the emulators' registered release check and split admission answer (``throttle.rst``) changed
``sgt_throttle`` and ``sgt_sched``, which also writes its death queue without the admission and
selects its spaced last slot with an AND-OR (``sched.rst``). ``sgt_stats_sources`` and
``sgt_stats_specials`` only tie the new flush inputs to 0. ``sgt_sched`` and ``sgt_stats`` were laid
out again on that RTL and passed at the first run, the scheduler with its worst path from
``cond_sched_cand_i`` into ``slot_spaced_s1`` (0.530 ns, against 0.851 ns before) and the statistics
unit from ``rx_stats_commit_prims_i`` into a source counter (1.004 ns, against 0.472 ns from
``run_start_i`` into a bank before). ``sgt_throttle`` passes again on that RTL, with its worst path
from ``cfg_emu_readout_i`` into an emulator's limit register and its worst register path from
``readout_change_q`` into the same register (1.397 ns). The netlist of ``sgt_stats_specials`` from
the present RTL equals the one of its layout apart from the source line attributes (``1_2_yosys.v``
of ``make pnr_mapped`` against that of the layout), and its second layout gives the figures of the
first.

The second attempt at the margin (Whole-build timing) changed the flush step of the statistics
counters, which the scheduler's flush unit now gives as open counts with arrival and outcome bits,
and the capture port of the source FIFO, the record assembler and the record capture queue
(``record.rst``). ``sgt_sched``, ``sgt_skew_fifo`` and ``sgt_stats`` were laid out on that RTL and
pass at the first run. The scheduler's worst path still runs from ``cond_sched_cand_i`` into ``slot_spaced_s1``
(0.801 ns) and its worst register path from the calibration claim into the last spaced slot (1.453
ns). The source FIFO's worst path now runs from ``rx_fifo_commit_watermark_i`` into the watermark
output (0.613 ns, against 0.141 ns from ``now_i`` before), and its worst register path from the last
stamp into the same output (1.975 ns). The statistics unit's worst path runs from
``rx_stats_commit_prims_i`` into a source counter (0.557 ns) and its worst register path from the
spill end time into a global counter (2.586 ns). ``sgt_stats_sources`` passes again with the
figures of its earlier layout, and its worst register path runs into a source counter (3.435 ns).

The Hash column gives the row's hash (Method) in the tree it was laid out from, and every row has
passed at the hash of the present tree. The rows of ``sgt_merge``, ``sgt_merge_window``,
``sgt_stats``, ``sgt_stats_sources`` and ``sgt_ctrl`` were laid out last, with ``NUM_CORES=2 bash
syn/pnr.sh --one <unit>``, five or six at a time beside two whole-build syntheses, ``make gate_top``
and test runs, with the load at 10 to 25 on 8 cores. The other rows ran four to eight at a time
beside other builds, with the load at 10 to 28, which is why their wall times are long.

The discard counts that a run start hands over to the statistics (``merge.rst``, ``ctrl.rst``)
changed ``sgt_merge``, ``sgt_merge_window``, ``sgt_stats`` and ``sgt_stats_sources``:

- ``sgt_merge`` keeps 0.5 ns of setup slack in reserve in repair (``syn/config_pnr.mk``). A layout
  at an earlier hash (ff766aa406aa) failed with -0.138 ns at the slow corner on the port path from
  ``fifo_merge_head_i`` through the head compare and the load select into the window's entries,
  which met setup after the clock tree and lost 0.14 ns to routing. With the reserve it had +0.37 ns
  after global routing, and its detailed router began with 40,945 violations and reached none in its
  sixth iteration.
- ``sgt_merge_window`` keeps 0.3 ns, after its pop path was left at -0.00 ns by the global route at
  an earlier hash. It had +0.31 ns after global routing.
- ``sgt_ctrl`` keeps 0.3 ns. Without the reserve the global route left -0.001 ns on the path from
  ``special_ctrl_spill_start_i`` through a hold delay cell into the shadow registers, as in the two
  earlier attempts at this hash, and that run was stopped in the second iteration of its detailed
  router (50,290 violations after the first). With the reserve it had +0.31 ns after global routing,
  and its detailed router began with 50,238 violations and reached none in its seventh iteration.
- ``sgt_stats`` first took the handed-over count through the counter's bank adder, and its global
  route left 0.028 ns from ``run_start_i`` into the bank of a discard counter. With the count on the
  flush port it had 0.109 ns after global routing.

Every setting flop of ``sgt_ctrl_rt`` keeps its value through a gate from its own output back to
its input. With an ideal clock at the fast corner that loop has a hold slack of -0.024 ns, because
the 0.2 ns of uncertainty exceeds the delay of the flop and the gate, so each flop needs about
0.224 ns of padding to meet the 0.2 ns margin. Launch and capture are the same flop, so no clock
tree, floorplan or placement setting shortens these paths, and each flop needs at least one hold
buffer. The table counts the flops and the flop inputs below the margin in the flow's synthesized
netlists, timed in OpenROAD with ``syn/constraint.sdc``, both corners and an ideal clock.

==========================  ======  =====  ============  ==============
Unit                        Cells   Flops  Below margin  Share of cells
==========================  ======  =====  ============  ==============
sgt_ctrl_rt                 4,033   1,004  1,004         25%
sgt_ctrl at two sources     23,636  6,674  6,646         28%
sgt_horizon at eight        18,953  1,178  321           2%
sgt_merge at one            37,994  2,354  2,225         6%
==========================  ======  =====  ============  ==============

Laying out ``sgt_ctrl`` in place of ``sgt_ctrl_rt`` would not help under the 20% limit, since its
register files give it a larger share of such flops. The raised limit covers both units.

Macro units
~~~~~~~~~~~

The scheduler and the source FIFO are laid out with their macros, the macro grid of
``syn/pnr_pdn.tcl`` and the macro placement of Units. Their runs so far:

==========================  ======  ===============  ==========  ===============  =================  ======
Run                         Cells   Core (um)        Router DRC  Setup slow/fast  Hold slow/fast     Wall
==========================  ======  ===============  ==========  ===============  =================  ======
sgt_sched, first            25,924  1607.0 x 1602.7  0           -0.563 / 3.799   -0.336 / -0.211    45 min
sgt_sched, second           -       -                -           not routed       not routed         10 min
sgt_sched, third            25,025  1606.6 x 1602.7  0           0.851 / 4.008    0.604 / 0.137      43 min
sgt_skew_fifo, first        22,980  1304.6 x 1300.3  0           0.990 / 4.805    -0.252 / -0.147    37 min
sgt_skew_fifo, second       22,943  1304.6 x 1300.3  0           0.107 / 4.547    -0.262 / -0.156    38 min
sgt_skew_fifo, third        23,172  1304.6 x 1300.3  0           0.141 / 4.072    0.445 / 0.097      35 min
==========================  ======  ===============  ==========  ===============  =================  ======

The first runs of both units routed every net with no router DRC violation and failed hold at the
macro pins after routing, while the global route had shown no hold violation there. Both kept 1 ns
of setup slack in reserve during repair (``SETUP_SLACK_MARGIN``), as the record buffer does. In the
source FIFO the clock tree step then found 1,740 endpoints below the hold margin and inserted only
373 hold buffers, and after routing the data pins of the even macro missed hold by up to 0.252 ns at
the slow corner (``combine_q[3]`` into ``A_DIN[3]``, where the macro's hold time is 0.90 ns). The
second run of the source FIFO left the reserve out. Its clock tree step inserted 2,784 hold buffers,
yet the same pins missed hold by 0.262 ns, so the reserve was not the cause. A run with a hold margin
of 0.6 ns for every endpoint in place of 0.2 ns inserted 1,329 hold buffers and stopped in global
routing with an overflow of 134 (GRT-0116), so it is not counted as an attempt.

The third run of the source FIFO used the macro hold reserve of Method, which pads only the macro
inputs. Its clock tree step found 1,742 endpoints below the margin and inserted 2,982 hold buffers,
and the global route repair 11 more. It passes, and its worst hold paths no longer end at a macro.
The constraints written after the global route and read by the final report hold only the clock's
0.2 ns of uncertainty.

The scheduler also failed setup at the slow corner in its first run, by 0.563 ns from ``now_i`` into
the calibration slot register of ``sgt_sched_special``, a port path that starts 2 ns into the cycle.
The free-slot checks now take the distance of a slot from ``now + 1`` and compare it with the
spacing in one carry chain, and the late check and the emulator lead use ``~now`` in place of
``-now - 1``. eqy proved the scheduler equivalent to its earlier RTL with a pending queue of 8
entries (the configuration was not kept). Mapped alone (``make unit_sta UNIT=sgt_sched``), the worst
slack from ``now_i`` rose from 2.370 ns to 3.480 ns and the path into ``calib_slot_q`` from 4.18 ns
to 5.28 ns. The second run, with this RTL and the macro hold reserve, stopped in global routing with
an overflow of 10,643 (6,510 on Metal2), after the pin placer put 561 of the 1,366 ports on the edge
spans behind the two macros, as in the first source FIFO layout. The third run fixes the macros
where the placer put them and keeps the ports off those spans (``syn/pnr_sched.tcl``).
Global routing then ends without overflow, and the layout passes. Its clock tree step found 2,221
endpoints below the hold margin and inserted 56 hold buffers, and the global route repair 7 more.
Its worst setup path ran from ``run_start_i`` to the flush count output that the flush unit had
then, and its worst hold paths do not end at a macro.

The gate-level reset check passes on the synthesized netlists of ``sgt_dist``, ``sgt_special`` and
``sgt_link_rx`` and on the routed netlists (``6_final.v``) of ``sgt_special`` and ``sgt_link_rx``.
In ``sgt_link_rx`` the primitive, the two commit times and the commit count stay unknown after reset
with idle inputs, while the write, commit and abort strobes beside them are known.

Units
-----

The table lists the units of ``syn/pnr_units.txt``, smallest first, with their cells after the
flow's synthesis (``synth_stat.txt`` of each unit synthesized alone through the flow, with the
buffers that ABC inserts) and how each stands for its module.

The Floorplan column gives the cells of ``2_floorplan.odb`` for the two rows whose floorplan we ran
alone with the flow's ``floorplan`` target and the settings of ``syn/pnr.sh``, where it finished
without errors. In this flow the floorplan
keeps the buffers of ABC, because ``REMOVE_ABC_BUFFERS`` is off by default, and its setup repair only
removes, sizes and swaps cells on failing paths. The buffers are removed at the start of global
placement (``GPL_TIMING_DRIVEN``), so a count without them is given below where it matters. It
comes from ``remove_buffers`` in OpenROAD on the same database.

The first layout of ``sgt_record_buffer`` left its eight macros to the macro placer, which put
them in two columns of four. A 1024x64 macro has all its signal pins on one long edge, and the
placer turned only the two middle rows towards the 231 um channel between them. The outer rows
faced the 40 um gaps that their halos fill, so their pins had no room for cells nearby, and their
nets crossed the macros of the middle rows, where the macro obstructs Metal1 to Metal4 and the
macro grid blocks much of Metal5. Global routing had not converged after more than an hour, with
about 7,000 overflowing gcells over the macros, most of them without any capacity.
``syn/pnr_record_buffer.tcl`` now places the macros in pairs that face each other across two
channels of 162 um, with their backs to the core edges and to each other. The even macros hold
the low half of every row and lie around the lower channel, the odd ones around the upper, so a
half's write data, read mux and ports stay in one channel. Global routing then ends without
overflow in 9 seconds, and ``check_power_grid`` finds every shape of VDD and VSS connected, with
the macro grid on all eight macros.

The first routed layout with this floorplan had no router DRC but missed setup at the slow corner
by 0.231 ns, from ``output_buffer_row_i[0]`` through the bank arbitration and hold buffers into the
address of the farthest macro. The global route estimate had given 0.573 ns. The unit is therefore
repaired with ``SETUP_SLACK_MARGIN = 1.0``, so that repair keeps 1 ns of setup slack while it
inserts hold buffers. The constraints and the pass criteria stay as they are. The layout with that
margin passes with the figures of Results.

=====================  ======  ==========  =======================================================  ==========
Unit                   Cells   Floorplan   Taken as                                                 Layout
=====================  ======  ==========  =======================================================  ==========
sgt_dist               93                  the whole module                                         passes
sgt_record_buffer      1,714               part of ``sgt_record``, eight 1024x64 macros in a        passes
                                           1,700 um core with the macro grid
sgt_link_tx_track      2,187               the whole module, from the Local build                   passes
sgt_special            3,975               the whole module                                         passes
sgt_ctrl_rt            4,033               part of ``sgt_ctrl``, with the raised hold buffer limit  passes
sgt_coinc_compare      5,067               one of the sixteen compares of ``sgt_coinc``             passes
sgt_link_rx            5,842               one of the sixteen per-source links                      passes
sgt_record_output      7,182               part of ``sgt_record``                                   passes
sgt_coinc              13,689  13,996      the module at two sources, with two compares             passes
sgt_cond               15,286              the whole module at 25% utilization (3,292 ports)        passes
sgt_record_capture     15,799              part of ``sgt_record``                                   passes
sgt_merge_window       16,123              one of the sixteen windows of ``sgt_merge``              passes
sgt_skew_fifo          17,139              one of the sixteen source FIFOs, two 512x64 macros       passes
sgt_sched              17,292              the whole module, two 1024x64 macros                     passes
sgt_record_assembler   17,499              part of ``sgt_record`` at eight sources                  passes
sgt_horizon            18,953              the module at eight sources                              passes
sgt_stats_sources      19,679              a counter group of ``sgt_stats``                         passes
sgt_stats_conditions   19,798              one of the eight condition groups of ``sgt_stats``,      passes
                                           two conditions
sgt_stats              23,537  23,537      the module at two sources, one sources group and no      passes
                                           condition or special counters
sgt_ctrl               23,636              the module at two sources, with ``sgt_ctrl_rt``          passes
sgt_merge_pins         25,432              part of ``sgt_merge``                                    passes
sgt_link_tx            26,556              the whole module, from the Local build                   passes
sgt_record_log         26,845              part of ``sgt_record``                                   passes
sgt_merge              27,587              the module at one source, with its window and the pins   passes
sgt_stats_specials     27,710              a counter group of ``sgt_stats``                         passes
sgt_throttle           32,794              the whole module                                         passes
=====================  ======  ==========  =======================================================  ==========

The last three rows of ``syn/pnr_units.txt`` are taken as their parts. ``sgt_record`` names its
five units, since the record builder has no logic beside them. ``sgt_central`` and ``sgt_local``
name, for every module of their build, a row that lays it out whole, inside a larger unit, at fewer
sources or as ``sgt_record``. Six rows are reduced: ``sgt_merge`` at one source, ``sgt_coinc``,
``sgt_ctrl`` and ``sgt_stats`` at two (``sgt_stats`` without its condition and special counter
groups), and ``sgt_horizon`` and ``sgt_record_assembler`` at eight, against sixteen sources in the
Central build and eight in the Local build. ``sgt_central`` thus stands on all six, ``sgt_local`` on
``sgt_merge``, ``sgt_coinc``, ``sgt_ctrl`` and ``sgt_stats``, and ``sgt_record`` on
``sgt_record_assembler``. The verdict line of a parts row names the parts below it that carry top
parameters. The parts rows leave out:

================  =====  ====================================================================
Module            Cells  Left out
================  =====  ====================================================================
sgt_rst_sync             the whole module, in both builds
sgt_core                 its own logic: the commit delay register and gap flag of each source,
                         the scheduler's copy of ``now`` (Central), the outcome select into the
                         statistics and the tied-off outputs (Local)
sgt_central       269    the top, whose source holds only the link wiring
sgt_local                the top, whose source holds only the link wiring
================  =====  ====================================================================

The synthesis keeps a module only above 500 gates of its own, so Synthesized size has no line for
``sgt_core``, ``sgt_rst_sync`` or ``sgt_dist``, and the 269 cells given for ``sgt_central`` hold
all three. The Local build has no per-module figures. In that build ``sgt_ctrl``, ``sgt_ctrl_rt``
and ``sgt_stats`` have ``LOCAL_BUILD`` set, which also maps fewer counters in each condition group,
while their rows and ``sgt_stats_conditions`` lay out the Central form, with more registers and
counters. The Local spill state (``sgt_special_spill``) is laid out only inside ``sgt_special``.

A group of four conditions mapped to 44,054 cells with ``make unit_sta``, so the condition counters
now sit in eight groups of two (``ctrl.rst``, Area of the bank). The flow's synthesis of a group of
two gives 19,798 cells (19,590 with ``make unit_sta``).

``sgt_horizon`` is taken at eight sources, two full groups of four, so both levels of its minimum
tree remain. ``sgt_ctrl`` at two sources keeps the whole condition, throttle and special register
file, which does not depend on the number of sources.

``sgt_cond`` has 3,292 ports, which need a die edge of 3,160 um at the pin spacing of the flow, so
its floorplan is taken at 25% utilization instead of 40%. Its first run stopped at pin placement at
40%, and a run at 25% and a density of 0.60 was stopped in the detailed router with 19,544 open
violations after its second iteration. The row now has a density of 0.40 (see the global route table below) and passes.

``sgt_link_tx`` (28,674 placed instances) was first taken to detailed routing on a machine short of
memory and stopped in its second iteration with about 20,000 open violations. Its next run passed
(Results).

``sgt_coinc`` is taken at two sources. Its compares are laid out alone as ``sgt_coinc_compare``.
The rest of the module (about 19,000 cells at sixteen sources) is the reference stage and, for each
source, the same stage registers, hit count, first-entry search and flags, so two sources keep all
of its kinds of logic, beside two compares. The row has 13,689 cells after the flow's synthesis and
13,996 after its floorplan, which adds 307 tie cells. ``UNIT_PARAMS=NUM_SOURCES=2 bash
syn/unit_sta.sh sgt_coinc`` maps it to 13,189 cells with +5.084 ns of slow setup slack.

``sgt_stats`` is taken at two sources with ``COUNTED_CONDITIONS = 0`` and ``SPECIAL_COUNTERS = 0``
(``ctrl.rst``, Area of the bank). The row keeps everything beside the counter groups: the latch
alignment, the epochs and pending counts, the bank flags, the event decode, the outcome, skipped,
strobe and record counters and the read port, whose condition and special inputs then read 0. Two
sources leave one sources group of two. The row has 23,537 cells after the flow's synthesis and
after its floorplan, 2,357 of them buffers (21,180 without). We would have kept one group of each
kind, but no group beside the sources fits below 40,000 cells. The sizes at two sources from
``UNIT_PARAMS=NUM_SOURCES=2,COUNTED_CONDITIONS=<n>,SPECIAL_COUNTERS=<0|1> bash syn/unit_sta.sh
sgt_stats`` are:

======================================  =======  ===============  ===========  ==========
Counter groups kept                     Cells    Without buffers  Setup, slow  Wire load
======================================  =======  ===============  ===========  ==========
sources                                 23,608   21,138           +3.135 ns    30k
sources, one condition group            49,528   38,588           +3.070 ns    50k
sources, specials                       98,203   45,101           +3.211 ns    100k
sources, one condition group, specials  133,177  62,180           +2.523 ns    100k
======================================  =======  ===============  ===========  ==========

Inside the unit a condition group adds about 26,000 cells, against 19,590 alone, and the specials
about 75,000, against 27,710 alone. ABC picks its wire load model from the mapped area (the last
column), and a heavier model makes it buffer far more nets. Only the sources group stays below
40,000 cells as synthesized, so the condition and special groups are left to their own rows. With
``COUNTED_CONDITIONS=2`` the unit would be below the limit once its buffers are removed.

``sgt_merge`` is taken at one source, since two do not fit one layout even without ABC's buffers.
At two sources the flow's synthesis gives 103,485 cells, 52,280 of them buffers. Its floorplan has
103,486 cells with the buffers still in, and a worst setup slack of -1.633 ns into
``merge_fifo_pop_o[3]`` (2,077 failing endpoints) that its repair did not close. Without the buffers
51,040 cells remain. Mapped with the hierarchy kept (Yosys ``stat`` per module after the same ABC
script), two sources come to 57,580 cells, 5,340 of them buffers:

==================  =========  ======  =======
Module              Instances  Cells   Buffers
==================  =========  ======  =======
sgt_merge_window    2          21,070  1,901
sgt_merge_pins      1          4,013   399
sgt_merge           1          11,427  1,139
==================  =========  ======  =======

The two windows alone have 38,338 cells without buffers. The 47,000 buffers that the flat synthesis
adds do not sit on a few signals. Mapped flat, two sources give ABC 397,746 um2 of logic, above the
317,520 um2 at which the Liberty's wire load selection moves from 50k to 100k (one source maps to
226,193 um2, with 50k). ABC's delay estimate then grows to 1,564 ns against the 10.417 ns target,
and its buffering step puts a single buffer on each of about 31,000 nets across the unit. The
largest tree has 434 buffers. The top level mapped alone buffers only its fanout trees: 367 buffers
on 35 unnamed nets of 50 to 245 loads, 450 on 399 smaller unnamed nets, 48 on the frontier, 46 each
on the queue head select, the horizon time and the boundary time, 34 on the reference stamp, 20 on
the reference source select, 24 on the window copy of that select and 18 on ``run_start_i``.

At one source the row keeps the reference queue, the next and started reference, the frontier, the
boundary hold, the discard cutoffs, one window in both roles (the reference source is a setting)
and the pins with one range per entry. It leaves out what crosses sources: the reference source
view (late flag, head, empty flag, watermark, loads, load entries and discards), which becomes one
select bit, the AND of the window ready flags, the all-late test of the boundary, and the fanout of
the reference take and recompute to the bounds and cutoffs of every source. The selection path
that the whole-build timing found critical, from the reference queue into the FIFO heads through
the window load decision, is therefore laid out only in its one-source form. With
``UNIT_PARAMS=NUM_SOURCES=<n> bash syn/unit_sta.sh sgt_merge``, one source mapped to 37,954 cells
(8,482 buffers removed for timing, +1.540 ns) and two to 107,345 (55,826 removed, +1.392 ns)
before the registered window cutoff and boundary compares, and one source maps to 27,661 cells
(+3.111 ns) with them. Two sources were not mapped again.

We then took ``sgt_sched``, ``sgt_skew_fifo``, ``sgt_link_tx`` and ``sgt_cond`` through the flow to
global routing only. Each ran with the flow's own make target ``grt`` (the flow's Makefile called as ``syn/pnr.sh``
calls it, with ``grt`` in place of the default target, outside ``make pnr``) and with the
settings of its row as ``syn/pnr.sh`` passes them, one flow at a time beside other layout flows.
Detailed routing was not run, so none of the four has a layout result, and the table says only how
the global route looked. Cells are the instances after the floorplan step (2_1), with macros and tie
cells. Usage is the global router's final congestion report in ``5_1_grt.log``. The worst gcell is
the highest usage of one gcell outside the macros, read from the gcell grid after a second global
route of ``5_1_grt.odb`` without pin access, and the next column gives the share of those gcells
at 90% or more on Metal2 and Metal3. Setup is the worst slack at the slow corner after
detailed placement and after the global route with its repair. The wall time runs from synthesis
for ``sgt_sched``, ``sgt_link_tx`` and the first ``sgt_cond``, from macro placement for
``sgt_skew_fifo`` and from global placement for the second ``sgt_cond``.

==================  ======  ===============  ========  =================  ===============  ===========  ===============  ======
Unit                Cells   Core (um)        Overflow  Usage M2-M5 (%)    Worst gcell (%)  At 90% (%)   Setup place/GRT  Wall
==================  ======  ===============  ========  =================  ===============  ===========  ===============  ======
sgt_sched           19,410  1607.0 x 1602.7  0         13.2/13.6/2.4/1.3  100/100/100/100  1.1 / 1.5    -0.135 / -0.162  21 min
sgt_skew_fifo       18,649  1304.6 x 1300.3  0         14.6/17.9/0.3/0.5  100/100/87/46    0.4 / 1.1    2.157 / 0.046    11 min
sgt_link_tx         31,068  1014.2 x 1009.3  0         26.6/28.7/0.7/1.0  100/100/87/62    1.2 / 1.1    2.542 / 1.188    13 min
sgt_cond, 0.60      15,288  808.8 x 805.1    0         34.7/37.2/4.6/4.1  100/100/100/100  4.7 / 5.7    0.321 / 0.333    8 min
sgt_cond, 0.40      15,288  808.8 x 805.1    0         37.9/36.4/3.5/3.3  100/100/87/69    4.0 / 3.6    1.168 / 1.319    7 min
==================  ======  ===============  ========  =================  ===============  ===========  ===============  ======

The table gives the second run of ``sgt_skew_fifo``. In the first, the macro placer put its two
512x64 macros against the left edge, one at the bottom and one at the top, with their pins facing
the 878 um channel between them, and the pin placer put 407 of the 1,031 ports on the edge spans behind the macros and their halos. Global routing
failed (GRT-0116) with a total overflow of 1,471, and 1,357 of the 1,447 overflowing gcells lay over
the macros, where the nets of ports such as ``fifo_merge_head_o`` and ``cfg_preset_i`` crossed gcells
without capacity. That is the fault of the first record buffer layout, and it leaves the detailed
router violations that it cannot remove. ``syn/pnr_skew_fifo.tcl`` now fixes the macros where the
placer put them, and ``PLACE_PINS_ARGS`` excludes the left edge beside the macros and the bottom and
top edges up to 846 um. Global routing then ends without overflow on every layer, and ``check_power_grid`` finds every
shape of VDD and VSS connected.

Setup is the risk that remains in ``sgt_skew_fifo``. Its slack falls from 2.157 ns after placement to
0.046 ns after the global route. The worst path runs from ``now_i`` through eight hold buffers into
``u_gaps.window_start_q``, because the clock tree step inserted 2,784 hold buffers and the port
paths share them. The record buffer lost 0.8 ns between the global route estimate and detailed
routing on paths of this kind, so this unit could have missed setup after routing. Its routed layouts
kept 0.107 to 0.990 ns (Results).

The macro placer put the two 1024x64 macros of ``sgt_sched`` in the same way, against the left edge
with their pins facing an 890 um channel. 346 of its 1,364 ports landed on the edge spans behind the
macros. Their nets reach the core through the halos and the margin between die and core, where the
fullest gcells lie, but global routing ends without overflow, and ``check_power_grid`` finds VDD
and VSS connected. We left its row and its placement as they are. Its setup is negative before
routing. The worst slack after placement is -0.135 ns, from ``now_i`` to
``sched_special_calib_slot_o``, and after the global route -0.162 ns (TNS -0.743 ns), from
``cond_sched_cand_i`` through five hold buffers into ``slot_spaced_s1``. Its first routed layout
failed setup from ``now_i`` (Results), and the layout passes since the scheduler's ``now`` paths were
shortened.

``sgt_link_tx`` routes globally without overflow with its row as it is. The clock tree step inserts
5,411 hold buffers, which take it from 32,001 to 37,993 placed instances and its cell utilization
from 44% to 55%. Metal2 and Metal3 carry nearly all of the wire. The gcells at 90% or more (331 on
Metal2 and 309 on Metal3 of 27,889) are spread over the core rather than gathered in one place, and
``check_power_grid`` finds VDD and VSS connected. We kept the row, since the global route shows no
fault of the floorplan, and the earlier detailed router runs were stopped on a machine short of
memory after two iterations.

``sgt_cond`` has the most wire for its area of the four. At a placement density of 0.60, with
cells on 28% of the core, 4.7% of the open Metal2 gcells and 5.7% of the Metal3
gcells were at 90% or more, many of them on the edges, where its 3,292 ports take 87% of the pin
slots. We lowered its density to 0.40, nearer its utilization, so that the cells spread over more of the
core and their wire spreads with them. The run from global placement on then had 4.0%
and 3.6% of such gcells and none on Metal4 and Metal5, and its setup slack after the global route
rose from 0.333 ns to 1.319 ns. The ports still fill most of every edge, so the edge gcells stay
full. Ports on a second layer per edge (``IO_PLACER_H`` and ``IO_PLACER_V``) have not been tried.

Synthesized size
----------------

The table gives the cells of each module in the Central build (``make synth``, the per-module
statistics of ``synth_stat.txt``, cells with the buffers that ABC inserts), summed over its
instances. The before column is the build before the area work. This run is
the sixth synthesis, of the RTL before the registered window cutoff and boundary compares, with 42 SRAM macros (ten 1024x64, 32 512x64) in the area of
``sgt_sram_1p``. ``sgt_stats_counter`` was a module of its own before and is now below the size that
the flow keeps, so its cells are counted in the statistics groups. The Local build of the same run
has 638,241 cells (58,170 buffers) and 10.36 mm2 with 16 SRAM macros (512x64).

======================  ===========  =========  ===========  ==========
Module                       Before  Instances     This run  Area (mm2)
======================  ===========  =========  ===========  ==========
sgt_stats_counter           437,656                                    
sgt_merge_window            365,280         16      335,056       3.473
sgt_skew_fifo               255,479         16      199,834       2.402
sgt_stats_conditions                         8      155,431       2.000
sgt_link_rx                  88,871         16       89,243       1.277
sgt_coinc_compare                           16       80,816       0.804
sgt_stats_sources                            4       78,450       1.112
sgt_skew_fifo_gaps           76,176         16       76,176       0.935
sgt_horizon                 103,201          1       45,047       0.534
sgt_merge                    48,391          1       39,171       0.525
sgt_ctrl_decision            28,070          1       28,079       0.588
sgt_record_assembler         31,824          1       27,457       0.298
sgt_record_log               26,762          1       26,884       0.444
sgt_stats_specials                           1       26,571       0.406
sgt_throttle_emu             22,209          4       25,939       0.278
sgt_merge_pins               25,576          1       25,462       0.456
sgt_coinc                   532,769          1       19,213       0.268
sgt_record_capture           15,696          1       15,696       0.266
sgt_stats                   119,217          1       15,300       0.182
sgt_cond                     13,865          1       14,260       0.155
sgt_sched                     9,666          1        9,145       0.144
sgt_crc32                     8,848         16        8,848       0.101
sgt_record_output             7,135          1        7,155       0.112
sgt_sched_flush               4,322          1        4,345       0.047
sgt_ctrl_rt                   4,161          1        4,161       0.080
sgt_sram_1p                   2,856         42        2,856       7.575
sgt_sched_special             2,748          1        2,677       0.028
sgt_special_streams           2,557          1        2,594       0.030
sgt_ctrl                      2,559          1        2,554       0.039
sgt_sched_pending             2,482          1        2,482       0.036
sgt_record_buffer             1,193          1        1,193       0.016
sgt_special                   1,104          1        1,104       0.014
sgt_special_spill               815          1          815       0.010
sgt_throttle                    721          1          721       0.010
sgt_central                     229          1          269       0.006
Total                     2,242,438               1,375,004       24.65
======================  ===========  =========  ===========  ==========

The area work changed five units. Their sizes mapped alone (``make unit_sta``, cells with the
buffers that ABC inserts and the flow removes at global placement) are:

=========================  ==========  =========  ================================================
Unit                       Before      After      Change
=========================  ==========  =========  ================================================
``sgt_coinc``, one source  17,151      7,096      block compare of the window edges, narrow first
                                                  entry search
``sgt_horizon``            114,431     44,170     ages saturated to 35 bits, narrow tree, limit
                                                  and frontier compares
``sgt_merge_window``       22,236      19,415     one compare of the newest entry with T + hw
``sgt_stats``              560,772     438,316    ripple steps, plain banks, counter groups
``sgt_stats_counter``      479         469        a one-bit step selects the increment
``sgt_stats_conditions``   37,845      40,125     the same, in a group of four conditions
=========================  ==========  =========  ================================================

A statistics counter holds 64 flops, which are 45% of its area. One incrementer shared by the live
and bank counts took the counter from 479 to 439 cells and ``sgt_stats`` to 430,128, but it put the
outcome step, which arrives late from the scheduler, in front of the carry chain, and the second
whole-build timing below failed on it by 0.200 ns. With the step arriving 7 ns into the cycle, the
counter alone has 1.305 ns of slack as it was, 0.640 ns with the shared incrementer and 1.356 ns as
it is now. Each count now increments from its own flops and the one-bit step selects the increment,
at 469 cells (6,537 um2 against 6,931) alone. In a group of four conditions the change is lost to
ABC's buffering: 40,125 cells and 0.520 mm2 against 37,845 and 0.517 mm2, so the statistics area is
unchanged in effect. Of the 430,128 cells of ``sgt_stats`` mapped alone, about
231,000 are the buffers of ABC's fanout repair on the latch, epoch and read-select nets, which the
flow removes at global placement, so the counter logic itself is not the larger part. The discard
counter of ``sgt_merge_window`` added 1,578 cells to each window (20,993 mapped alone, slack +0.887 ns).

The Local build of the second synthesis has 640,561 cells (57,159 buffers) and 10.33 mm2 with 16
SRAM macros (512x64).

Timing of the synthesized netlist
---------------------------------

``make synth`` ends with ``syn/sta.sh``, which can also be run alone on any synthesized database::

    bash syn/sta.sh <1_synth.odb> [log]

It runs ``syn/sta.tcl`` in OpenROAD and writes the log (by default ``sta.log`` next to the
database) and the ``/usr/bin/time -v`` figures of the run (``<log>.time``). The netlist is timed
as mapped, with the buffers and sizes that ABC chose, before placement and with an ideal clock.
``remove_buffers`` and ``repair_design`` did not finish on the 2.2 million cells of the Central
build in two attempts, so the netlist is not buffered again. The primary figure has no wire
capacitance. A second figure with the library's default wire load model (``1k``) is printed for
slow setup and fast hold, as a rough margin, and is not checked. The database is read once and
timed at both corners:

======  =========================================  =========================================
Corner  Standard cells                             SRAM macros
======  =========================================  =========================================
slow    ``sg13g2_stdcell_slow_1p08V_125C.lib``     ``RM_IHPSG13_1P_*_slow_1p08V_125C.lib``
fast    ``sg13g2_stdcell_fast_1p32V_m40C.lib``     ``RM_IHPSG13_1P_*_fast_1p32V_m55C.lib``
======  =========================================  =========================================

The cell library of the fast corner is characterized at -40 C, since the flow has none at -55 C.
The constraints are those of ``syn/constraint.sdc``. The registers of each unit (the first ``u_``
scope below ``u_core``) form a path group, the outputs form another, and the groups the timer
makes of its own are kept, so the totals cover every endpoint.

The method leaves out the fanout and slew repair of the flow, the wires and the clock tree. The
flow fixes hold after the clock tree is built, so a negative hold slack here lists the paths it
will have to pad, and a setup path that passes here can still fail once its wires are placed.
Recovery and removal are not checked. The reset synchronizer drives every asynchronous reset pin
through one net that only placement buffers (38,462 pins in the Local build, where the first run
that checked them gave -961 ns), so these checks are left to the layout.

Timed as mapped, a wide fanout is only as fast as ABC's buffering of it. In the statistics unit
mapped alone by ``make unit_sta UNIT=sgt_stats``, ABC buffers the latch from ``run_start_i`` as a
chain of 140 buffers and leaves the 8,584 loads of another latch on one gate. The same netlist
gives -795.897 ns at the slow corner as mapped with 0 ns port delays (timed with scratch OpenROAD
scripts that are not in the repository) and +2.612 ns after the repair of ``syn/unit_sta.sh``
(``ctrl.rst``, Area of the bank). The whole build is mapped by the flow's synthesis script with its
own ABC settings, and the ``run_start`` line of its timing gives the worst path and widest net from
the registered run start.

The run fails when:

- a port other than ``clk_i`` lacks a minimum or a maximum delay on either edge,
- ``check_setup`` finds an unclocked register, a combinational loop or a port without a delay,
- OpenROAD stops with an error, or any line of the report below is missing,
- the worst setup slack at the slow or the fast corner is negative.

Hold is printed at both corners and does not fail the run, since the netlist has no clock tree and
the flow repairs hold after it is built.

==================  ===========================================================================
Line                Content
==================  ===========================================================================
``step``            wall time, resident and peak memory after each step
``cells``           cells, buffers, macros and cell area
``ports``           ports with minimum and maximum delays
``unit``            per corner, check and group: worst slack, TNS, failing endpoints, worst path
``total``           per corner and check: the same over every group
``register``        worst slow setup slack from register to register, with its path
``family``          the 12 worst path families of slow setup and of fast hold, with the units
                    that the worst path of each passes
``wireload total``  worst slow setup and fast hold slack with the ``1k`` wire load
==================  ===========================================================================

A path family is a start and end point with bus and generate indices folded, searched among the
2,000 worst endpoints of each group and given with its worst slack and its number of endpoints.

We tried the script on four units synthesized alone through the flow (``syn/config_pnr.mk``),
``sgt_special`` and ``sgt_horizon`` with ``SYNTH_HIERARCHICAL=1`` so that their instance names carry
the hierarchy as the build's do.

===========  ======  =============  =============================  =======  ======  ====
Unit         Cells   Setup (ns)     Hold (ns)                      1k wire  Peak    Wall
===========  ======  =============  =============================  =======  ======  ====
sgt_dist     93      7.115 / 7.764  0.219 / -0.023 (15)            6.893    117 MB  1 s
sgt_special  4,433   3.736 / 6.344  0.088 / -0.077 (157)           1.950    139 MB  4 s
sgt_sched    17,575  1.811 / 4.350  -0.886 (144) / -0.455 (1,646)  0.629    208 MB  15 s
sgt_horizon  44,787  4.510 / 5.866  0.188 / -0.034 (91)            4.076    315 MB  25 s
===========  ======  =============  =============================  =======  ======  ====

Slacks are given as slow / fast, with the count of failing endpoints in parentheses, and the
``1k`` column is slow setup. The four units meet setup and fail on hold. In ``sgt_dist``,
``sgt_special`` and ``sgt_horizon`` every failing path runs between two flops through little or no
logic, such as the stages of a synchronizer. In ``sgt_sched`` the worst run from the write data and
pointer registers of ``u_pending`` into the pins of its 1024x64 macros, whose hold times are long at
the slow corner.

The figure without wires is optimistic. ``sgt_special`` had a worst slow setup slack of 1.176 ns
after routing in its layout of that RTL (0.848 ns in the later layout of Results), against 3.736 ns
as mapped and 1.950 ns with the ``1k`` wire load.
Its layout was synthesized flat, so the netlists differ a little.

The failure paths were tried with scratch copies of the constraints (a 3 ns clock, outputs without
a minimum delay) and of the script (a report section removed, an error before the last step). Each
run failed and named its reason.

Whole-build timing
------------------

The Central build has been synthesized and timed eleven times with this method (``make synth``)
and the Local build eight times (``make synth SYNTH_BUILD=local``), each run after the RTL fixes of
the one before. Slacks are in ns, as mapped, with no wire capacitance, an ideal clock and recovery and
removal left to the layout, with the number of failing endpoints in parentheses. The third Central
run is kept only as its worst setup slack.

==============================  ==================  ==================  ==================  ==================
Run                             Setup slow          Setup fast          Hold slow           Hold fast
==============================  ==================  ==================  ==================  ==================
Central, first                  -0.925 (86)         5.490               -0.927 (3,084)      -0.472 (64,043)
Central, second                 -0.200 (8)          5.825               -0.927 (3,084)      -0.472 (63,706)
Central, third                  -0.455 (1,099)
Central, fourth                 -0.751 (7,014)      5.628               -0.927              -0.472
Central, fifth                  0.353               6.060               -0.927 (3,084)      -0.472 (67,844)
Central, sixth                  0.353               6.060               -0.927 (3,084)      -0.472 (67,858)
Central, seventh                1.049               6.389               -0.927 (3,084)      -0.472 (67,635)
Central, eighth                 2.704               7.004               -0.927 (3,084)      -0.472 (68,265)
Central, ninth                  2.704               7.004               -0.927 (3,084)      -0.472 (68,271)
Central, tenth                  2.741               7.004               -0.927 (3,084)      -0.472 (67,472)
Central, eleventh               2.741               7.074               -0.927 (3,084)      -0.472 (68,066)
Local, first                    0.341               6.046               -0.927 (1,168)      -0.472 (34,956)
Local, second                   0.448               6.104               -0.927 (1,168)      -0.472 (34,870)
Local, third                    1.096               6.382               -0.927 (1,168)      -0.472 (32,738)
Local, fourth                   1.096               6.382               -0.927 (1,168)      -0.472 (32,738)
Local, fifth                    3.040               7.198               -0.927 (1,168)      -0.472 (32,994)
Local, sixth                    3.000               7.189               -0.927 (1,168)      -0.472 (33,165)
Local, seventh                  3.292               7.307               -0.927 (1,168)      -0.472 (32,332)
Local, eighth                   3.072               7.219               -0.927 (1,168)      -0.472 (32,884)
==============================  ==================  ==================  ==================  ==================

The sixth Central run and the fourth Local run follow the scheduler's shorter ``now`` paths and
come before the merge window's registered entry cutoff and the merge's registered boundary
compares (``merge.rst``), which have not been synthesized in the whole builds. The Local build has no scheduler, so its fourth run
gives the same netlist and figures as the third. The Central netlist has 1,375,004 cells (139,267 of
them buffers) and 24.65 mm2. Its synthesis took 25 minutes with four threads, beside the Local
synthesis with four (11 minutes), and the timing took 7.3 minutes and 6.7 GB. The Local netlist has
638,241 cells (58,170 buffers), and its timing took 3 minutes and 3.1 GB. Setup passes at both
corners in both builds. The worst Central paths at the slow corner are:

=====================================================================  ======  =========
Family                                                                 Slack   Endpoints
=====================================================================  ======  =========
merge window entries into the window cutoff register                   0.353   768
emulator release backlog into the scheduler's last spaced slot         1.050   40
merge reference queue write slot into the source FIFO head queue       1.252   2,000
merge reference queue write slot into the queue stamp and sequence     1.393   472
merge window entries into the reference range registers                1.647   563
=====================================================================  ======  =========

The seventh Central and fifth Local runs are of the RTL with the registered window cutoff and
boundary compares, and the eighth and sixth of the RTL with the emulators' registered release check
and the scheduler's choice between their two admission answers (``throttle.rst``), the statistics
flush port (``ctrl.rst``) and the merge's registered queue empty and cutoff valid flags
(``merge.rst``). The death queue's write gate (``sched.rst``) came after them. The eighth Central
netlist has 1,313,504 cells (154,831 buffers) and 24.15 mm2, its synthesis took 21 minutes beside
two layout flows and its timing 7.3 minutes and 6.7 GB. The sixth Local netlist has 600,507 cells
(65,148 buffers) and 10.06 mm2, its synthesis took 8 minutes and its timing 3 minutes, and its worst
families are the same merge window families (3.000 to 3.042 ns). The Central build's worst families
at the slow corner, all below the margin that ``make synth`` then required, are:

====================================================================  ======  =========
Family                                                                Slack   Endpoints
====================================================================  ======  =========
merge window entry cutoff into the reference queue stamp              2.704   384
record buffer and pending queue macro outputs into their read data    2.741   640
merge window entry cutoff into the reference queue sequence           2.742   88
merge window entry cutoff into the source FIFO head queue             2.835   1,805
merge window entry cutoff into the source FIFO head output            2.942   195
source FIFO commit sequence into the record assembler beat address    3.018   13
run start into the condition counter banks                            3.151   512
====================================================================  ======  =========

In the seventh run the emulator release backlog into the scheduler's last spaced slot had 1.049 ns
(40 endpoints), into the record capture 1.622 to 2.087 ns and into the emulator projections 2.058
ns, and run start into the statistics banks 2.242 ns. None of these families is among the worst
of the eighth run. The macro read paths are the access time of the SRAM macros into the flop beside
them, which no RTL change shortens, so the margin of 5.8 ns that ``make synth`` then required
cannot be met by them at 96 MHz.

The ninth Central run is of the RTL with the death queue's write gate, and its figures and families
are those of the eighth, apart from run start into the condition counter banks (2.937 ns). The
Local build has no scheduler, and its timing of that RTL gave the sixth run's figures again. The
tenth Central and seventh Local runs are the second attempt at the margin. They are of the RTL in
which the flush unit gives the statistics its open counts with the arrival and outcome bits
(``ctrl.rst``), and the source FIFO keeps its capture fetch terms in registers while the record
assembler and capture queue form their next states for both grant values (``record.rst``). A
registered stale flag for each window entry was tried for the merge families and not kept, since
``make unit_sta UNIT=sgt_merge`` at two sources went from +3.289 to +1.388 ns with it (the next
cutoff then feeds ten 48-bit compares). The tenth Central netlist has 1,316,687 cells (154,613
buffers) and 24.20 mm2, and the seventh Local netlist 598,769 cells (64,370 buffers) and 10.07 mm2.
The worst setup slack of each path group of the tenth Central run at the slow corner is:

==========  ======  =============================================================================
Group       Slack   Worst path
==========  ======  =============================================================================
record      2.741   record buffer macro output into its read data register
sched       2.741   pending queue macro output into its read data register
merge       2.991   window entry cutoff into the reference queue stamp
skew_fifo   3.073   window entry cutoff into the source FIFO head queue
stats       3.398   run start, through its fanout buffers, into a condition flush counter bank
throttle    4.288   scheduler's ``now`` into an emulator's reservation state (``res_q``)
coinc       4.325   reference time into a source's stage register
ctrl        4.439   statistics read address into the decision's half-width registers
horizon     4.545   ``ctrl_now_o`` into the committed watermark
special     4.594   random stream state into itself
link_rx     5.099   link word into the CRC register
core        5.321   ``ctrl_now_o`` into the scheduler's copy of ``now``
cond        5.867   run start into the outcome valid flag
dist        6.065   scheduler's ``now`` into the lane register
==========  ======  =============================================================================

The source FIFO commit sequence no longer reaches the record assembler's beat address or the capture
queue among the worst families, and run start into the condition counter banks went from 2.937 to
3.398 ns. That path now runs through the fanout of run start alone, a serial chain of single
buffers (2.8 ns) before the bank mux, and no adder. The merge families went from 2.704 to 2.991 ns
with no change to the merge. In the Local build they are the worst at 3.292 to 3.431 ns, followed by
the 512x64 macro outputs of the source FIFOs at 3.594 ns. Both builds remain below the margin of 5.8
ns in the groups above it, and this was the second of the two attempts that the method allows.
The margin was then withdrawn, because a row's loss measures its own floorplan and not the paths
between units (Slack as mapped and routed). ``make synth`` now passes when setup is at least 0 at
both corners, and the paths between units are timed on the placed whole build.

The eleventh Central and eighth Local runs are of the RTL in which the source FIFO's fetch takes its
registered fetch terms (``skew_fifo.rst``), and both pass ``make synth``. The Central netlist has
1,326,659 cells (156,332 buffers) and 24.34 mm2, and the Local netlist 602,787 cells (65,516
buffers) and 10.14 mm2. The Central synthesis took 23 minutes (3.2 GB) with six threads beside six
layout flows, and its timing 13.5 minutes (6.7 GB). The Local timing took 4 minutes (3.1 GB). The
Central build's worst families at the slow corner are the record buffer and pending queue macro
outputs into their read registers (2.741 ns), the merge windows' entry cutoff into the reference
queue stamp and sequence (2.784 and 2.821 ns), the merge's reference time into the coincidence
stage registers (2.889 ns) and the entry cutoff into the source FIFO head queues (3.001 ns). The
Local build's worst are the same merge families (3.072 to 3.236 ns).

The first run failed setup at the slow corner in three families:

- ``ctrl_now_o`` into the scheduler's special placement, the emulators' special check and the
  placement's update of the last slot (-0.925 ns, 40 endpoints) and of the record builder's free
  beats (-0.123 ns). The coarse counter drove 85 loads across the unit boundaries, where ABC does
  not buffer, and took 1.755 ns alone. The scheduler now takes ``now`` from a register of its own,
  loaded with the counter's next value, and the checker asserts that the counter follows that
  value.
- The merge's reference queue read pointer into the source FIFO heads through the window load
  decision (-0.097 ns, 41 endpoints). Its low bit selected every stamp and sequence bit of the
  queue head through ten buffers. The head is now selected by a one-hot copy of the read slot.

The second run failed by 0.200 ns on 8 endpoints into the per-condition counters, from the
emulators' exact state through the release checks and the outcome step into the shared incrementer
of the statistics counter. Each count now increments from its own flops, as Synthesized size
describes. The third and fourth runs failed from the merge's registered one-hot reference select,
which picks its source's slice of the wide reference multiplexers and drove a couple of hundred
loads through a serial chain of about 17 of ABC's buffers (3.0 ns) before the windows' pop
decision. The windows now take their own registered copy of the select (``merge.rst``), and no path
of the fifth or sixth run starts at either select register.

The whole-build timing also gives the worst path from the registered run start in ``sgt_ctrl``,
which latches every statistics counter. In the sixth Central run it has +5.838 ns at the slow corner
(into the condition stage's outcome valid, 54 points) and the widest net on it drives 92 loads, and
in the third Local run +6.156 ns with 45 loads. Paths from the run start into the statistics
counters are therefore not near failing in the builds.

Hold fails at both corners in both builds, by the same amounts. At the slow corner the failing
endpoints lie in the three units with SRAM macros (the source FIFOs, the pending queue and the record
buffer, 2,336, 148 and 600 of them in the Central build), and the worst of each is a macro data
input, whose hold time is long. At the fast corner the 0.2 ns clock uncertainty
exceeds the delay of short flop-to-flop paths (synchronizer stages, register copies) with an ideal
clock. The flow pads these paths after the clock tree is built, as the unit layouts above show, so
the netlist is not changed for them.

Placed whole build
------------------

``make place_top`` (``syn/place_top.sh``) takes the build of ``make synth`` on through the stock
flow with ``syn/config.mk`` (or ``syn/config_local.mk``) and ``syn/constraint.sdc``: floorplan at
40% utilization with 20 um for the power ring, placement of every SRAM macro by the macro placer
with a 20 um halo and the macro grid of ``syn/pnr_pdn.tcl``, tap cells and the power grid, global
placement, pin placement, placement repair (``repair_design``) and detailed placement. It stops
before the clock tree. Global placement runs with ``GPL_TIMING_DRIVEN=0`` and
``GPL_ROUTABILITY_DRIVEN=0`` and the flow's metric reports are skipped, since each would time the
million-cell design again. The floorplan step's setup repair leaves recovery and removal out
(``syn/place_floorplan.tcl``), because until placement repair buffers the reset net its recovery
paths fail by about a microsecond and the repair spent its time on them. ``PLACE_REPAIR=1`` then
runs the flow's setup repair (``repair_timing -setup``) and a new detailed placement
(``syn/place_repair.tcl``), without hold repair, which is left to the clock tree step. The result is
timed by ``syn/sta.sh`` with ``PARASITICS=placement``: placement parasitics from the platform's RC
values, an ideal clock, both corners and recovery and removal included. It passes when setup is at
least 0 at both corners, and hold is printed. The stages' wall time and peak memory come from the
flow's step logs.

The Central build was stopped before it ended. It passed floorplan, macro placement, the
power grid and global placement, and its placement repair was still running after 66 minutes at
8.3 GB, in its second pass over the nets, when the run was stopped. It fits in 24 GB so far, but a run
must be given about three hours on this machine. We therefore took the Local build for the
figures below, from its placement of the present RTL with two threads beside three layout flows.
Its setup repair after placement (``PLACE_REPAIR=1``) has not ended on any RTL. On the present RTL
it ran 107 minutes over the 37,804 failing endpoints without reaching its first progress report and
was stopped, and an earlier run was stopped after 38 minutes in its first pass over 30,688.

=====================  ==============  ==============  ==============  ==============
Stage                  Central wall    Central peak    Local wall      Local peak
=====================  ==============  ==============  ==============  ==============
synthesis (Yosys)      23 min          3.2 GB          9 min           1.5 GB
floorplan              10 min          6.1 GB          3.5 min         2.6 GB
macro placement        1 min           2.4 GB          0.5 min         1.0 GB
tap cells, power grid  1 min           3.1 GB          0.5 min         1.3 GB
global placement       48 min          6.4 GB          10 min          2.7 GB
placement repair       not ended       8.3 GB so far   20 min          3.4 GB
detailed placement     not run                         6 min           3.4 GB
timing                 not run                         3 min           4.2 GB
=====================  ==============  ==============  ==============  ==============

The Central die is 7,838 um square (60.8 mm2 of core at 40% utilization) with 1,324,046 instances
after the floorplan, and the Local die holds 616,636 cells after placement repair (101,273
buffers, 10.04 mm2).

The placed Local build has -11.455 ns of setup slack at the slow corner (37,804 endpoints, TNS
-127,285 ns) and +1.288 ns at the fast corner, with hold at -0.843 and -0.439 ns before the clock
tree. Recovery and removal pass (2.668 ns into the spill state). The worst setup slack by unit at
the slow corner is merge -11.455, skew_fifo -8.508, ctrl -8.083, stats -7.865, coinc -5.101, cond
-4.933, horizon -4.535, link_rx -3.463, link_tx -3.203 and core -1.176 ns. The worst families, with
the units each worst path passes (``core`` is the buffers that placement repair put at the top of the
core), are:

===================================================================================  =======  =========  =======================
Family                                                                               Slack    Endpoints  Units
===================================================================================  =======  =========  =======================
source FIFO queue count into the merge windows' entry cutoff                         -11.455  384        skew_fifo, core, merge
source FIFO queue count into the cutoff of each window                               -11.210  384        skew_fifo, core, merge
source FIFO queue count into the merge's own window cutoff                           -11.064  383        skew_fifo, core, merge
merge frontier into the reference queue sequence and stamp                           -9.490   472        merge
merge frontier into the source FIFO head outputs and queues                          -8.508   1,786      merge, skew_fifo
register address into the prescale and LATE_TIMEOUT settings                         -8.083   496        ctrl, core
registered run start into the condition counter banks                                -7.865   1,808      ctrl, core, stats
===================================================================================  =======  =========  =======================

Every family but the settings one crosses the die between a source FIFO, placed beside its macros
at the edge, and the merge, or fans out from one register to every counter bank. The settings
family runs from the registered address (``ctrl_stats_addr_o``), which also drives the statistics
read port, into the setting registers of ``sgt_ctrl``.
Placement ran without timing-driven mode and without setup repair, so these paths keep the drive
strengths of synthesis on their long nets. A setup repair that ends, and RTL stages where the
interface leaves the latency free (the window cutoff from registered FIFO counts, a registered copy
of the frontier near each FIFO, a run start register per counter group, a copy of the register address),
remain to be done.

Slack as mapped and routed
--------------------------

``make pnr_mapped`` (``bash syn/pnr.sh --mapped <unit>``) synthesizes a row of ``syn/pnr_units.txt``
as ``make pnr`` does, with ``syn/config_pnr.mk`` and the row's settings, stops after synthesis and
times ``1_synth.odb`` with ``syn/sta.sh`` under ``build/pnr_mapped/<unit>``. It runs two rows at a
time with ``NUM_CORES=2`` at ``nice -n 10``, and each row took under five minutes. Each mapped
netlist comes from the RTL of its layout. The layout of ``sgt_link_rx`` predates its registered
link-down compare, which is not on its worst path, and three more (``sgt_stats_conditions``,
``sgt_record_assembler`` and ``sgt_record_capture``) predate the changes listed at the end of
Results.

The table gives, for each routed row of Results, the slow setup slack as mapped on all paths and
from register to register, the routed slow setup slack of the layout whose RTL it maps and the loss
on all paths. Slacks are in ns. Thirteen rows have been laid out again since (``sgt_special``,
``sgt_link_rx``, ``sgt_record_buffer``, ``sgt_record_capture``, ``sgt_horizon``,
``sgt_stats_conditions``, ``sgt_skew_fifo``, ``sgt_sched``, ``sgt_stats``, ``sgt_ctrl``,
``sgt_merge_window``, ``sgt_record_assembler`` and ``sgt_link_tx``). Results gives their later
slacks, and these rows were not mapped again. Fifteen of the layouts did not record their routed
register-to-register slack. Of those, the figure is known only where the notes above name the routed
worst path and that path runs from register to register, which is the case in ``sgt_link_rx`` alone
(the registered link word into the CRC register, also its worst register path as mapped). The rows
laid out with the ``register slack`` lines of ``6_pnr_check.rpt`` have a register loss of their own.
``sgt_coinc_compare`` has no registers. Ports is the row's count of port bits, and Edge is the share
of the die edge those ports take at the flow's pin spacing (0.96 um a port, from the 3,292 ports of
``sgt_cond``, which need 3,160 um). The die is set by the ports where they take more than half of
its edge, by the power ring's smallest core in ``sgt_dist``, by the macros in ``sgt_record_buffer``,
and by the cells elsewhere.

====================  =====  ========  ======  =====  =========================  =============  =====  =====  =======
Unit                  All    Register  Routed  Loss   Routed worst path          Register loss  Ports  Edge   Die set
====================  =====  ========  ======  =====  =========================  =============  =====  =====  =======
sgt_dist              7.115  9.594     7.157   -0.04  not named                                 44     8%     ring
sgt_special           3.209  4.660     1.176   2.03   from a port                               471    29%    cells
sgt_link_rx           4.625  5.954     3.242   1.38   register to register       2.71           377    19%    cells
sgt_record_output     4.386  6.858     2.439   1.95   not named                                 441    19%    cells
sgt_ctrl_rt           4.633  9.586     2.263   2.37   from a port                               588    29%    cells
sgt_record_buffer     2.741  2.741     0.406   2.34   not named                                 288    4%     macros
sgt_link_tx_track     6.976  8.694     4.991   1.99   not named                                 102    7%     cells
sgt_coinc_compare     3.651  none      1.090   2.56   no registers                              928    57%    ports
sgt_record_capture    5.701  7.316     1.919   3.78   not named                                 867    24%    cells
sgt_horizon           4.981  7.321     0.965   4.02   from a port                               764    24%    cells
sgt_stats_conditions  4.501  6.339     0.179   4.32   from a port                               133    4%     cells
sgt_cond              5.041  7.195     1.920   3.12   not named                                 3292   93%    ports
sgt_coinc             4.952  7.081     1.334   3.62   not named                                 2528   95%    ports
sgt_skew_fifo         3.594  3.594     0.613   2.98   from a port                1.62           1029   18%    cells
sgt_stats_sources     4.461  7.249     0.662   3.80   from a port                3.81           138    4%     cells
sgt_sched             2.741  2.741     0.801   1.94   from a port                1.29           1399   21%    cells
sgt_stats             4.169  5.837     0.557   3.61   from a port                3.25           565    15%    cells
sgt_ctrl              4.143  5.576     0.592   3.55   not named                                 3640   76%    ports
sgt_throttle          1.509  3.108     0.727   0.78   from a port                1.71           234    6%     cells
sgt_merge_window      2.738  4.208     0.268   2.47   not named                                 1259   43%    cells
sgt_stats_specials    4.620  7.569     0.009   4.61   from a port                3.85           137    3%     cells
sgt_record_assembler  4.313  6.153     0.403   3.91   register to register       5.75           1201   38%    cells
sgt_record_log        4.360  7.757     0.403   3.96   from a port                5.10           327    7%     cells
sgt_link_tx           3.987  5.115     1.641   2.35   from a port                3.26           268    6%     cells
sgt_merge_pins        6.407  7.961     1.448   4.96   to a port                  4.25           386    8%     cells
sgt_merge             2.888  3.936     0.198   2.69   from a port                3.56           1185   30%    cells
====================  =====  ========  ======  =====  =========================  =============  =====  =====  =======

The table is a record and gates nothing. A row is laid out alone on a die sized for it, with its
port registers along the die edge and 2 ns of port delay, so its routed paths cross a floorplan that
the whole build never puts around that logic, and the paths between units do not appear in any
row. The paths between units are timed on the whole build placed by the stock flow instead
(Placed whole build). Note that the largest register losses do not follow the port share.
``sgt_record_assembler`` (5.75 ns) has 38% of its edge in ports, while ``sgt_record_log`` (5.10 ns)
and ``sgt_merge_pins`` (4.25 ns) have 7% and 8%, and the three rows with losses of 1.29 to 1.71 ns
(``sgt_sched``, ``sgt_skew_fifo`` and ``sgt_throttle``) have 6 to 21%. In ``sgt_record_log`` the
routed worst register path runs from the entry count into an entry of the release log (``count_q``
to ``log_q[29]``), a select of every log entry that as mapped has more than 7 ns of slack.
