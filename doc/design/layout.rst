Layout
======

The Central build is about 2.2 million cells after synthesis, and this machine routes about 30,000
cells in an hour, so a whole-build layout would take days. We lay the design out unit by unit
instead. Each unit is taken alone through the stock OpenROAD flow on IHP SG13G2 (synthesis,
floorplan, placement, clock tree, global and detailed routing, extraction and the final report),
with the same settings and the same constraints as the build synthesis.

Method
------

``make pnr`` runs ``syn/pnr.sh``, which reads ``syn/pnr_units.txt``. Each line names a unit (its
module), the build whose file list it comes from, its floorplan and its placement density, and
whether it holds SRAM macros. ``make pnr PNR_UNITS="sgt_dist sgt_cond"`` lays out only the units
named. Two flows run at a time with two threads each, at ``nice -n 10``. A unit marked ``skip``
is printed as ``NOT RUN`` with the reason in its line, and the run ends with a count of units
passed, failed and not run. It fails while any unit fails or is not laid out.

``syn/config_pnr.mk`` includes ``syn/config.mk`` and sets the unit as ``DESIGN_NAME``. A unit is
synthesized flat. The floorplan is either a core utilization (``util:40``) or, for a unit too
small for the power ring, a square core of the given side (``core:100``). There are 20 um between
die and core for the ring. Units with macros use ``syn/pnr_pdn.tcl``, which adds a macro grid to
the platform's grid: horizontal Metal5 pairs every 10 um over each macro join its VDD!, VDDARRAY!
and VSS! bars on Metal4 and reach the TopMetal1 stripes.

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
sources and run one top-level test on that netlist. ``syn/sgt_central_reduced.sv`` is a parameter
wrapper only. It has the ports of ``sgt_central`` and instantiates ``sgt_core`` with
``NUM_SOURCES = 2``, and links 2 to 15 are left unconnected. ``syn/config_reduced.mk`` includes
``syn/config.mk`` and changes only the design name and the file list, so the netlist comes from the
same flow, cells and settings as the build synthesis, with the SRAM macros black-boxed.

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

Records are not compared on the netlist. The test runs outside ``make check``, since the synthesis
alone takes about half an hour and the replay ten minutes. Icarus needs 4 GB of memory or more for
this netlist, and the kernel stopped it when less was free.

The figures below come from ``make gate_top`` with seed 1, on a machine whose load stood at about 30
on 8 cores. They were measured on the RTL before the block compare of the coincidence engine and the
calibration fix of the scheduler, and the reduced build has not been synthesized again since. On
the present RTL the test writes the same port trace and strobe list.

==================================  =============================================================
Figure                              Measured
==================================  =============================================================
Cells of the reduced build          646,684 with 14 SRAM macros (ten 1024x64, four 512x64)
Cell and macro area                 11.13 mm2
Synthesis wall time                 29 min
Cycles replayed                     5,680 (reset, configuration, 4,000 cycles of traffic, drain)
References and strobes              410 references, 230 strobes, 180 dead with cause spacing
Strobes and lane frames checked     230 of 230 at T + L as the model, no other strobe
Control outputs                     known from the second reset cycle on, and in the reset check
Replay and reset check wall time    about 9 min and 2 min
==================================  =============================================================

Results
-------

The figures below were measured with ``make pnr`` (``syn/pnr.sh``), with two flows sharing a
machine whose load stood at about 25 on 8 cores, so the wall times are long. Cells are the
placed instances without fill and decap cells. The slacks are the worst setup and hold slacks after
detailed routing and extraction.

=============  ======  ===============  ======  ==========  ===============  ===============  ======
Unit           Cells   Core (um)        Routed  Router DRC  Setup slow/fast  Hold slow/fast   Wall
=============  ======  ===============  ======  ==========  ===============  ===============  ======
sgt_dist       144     99.8 x 94.5      yes     0           7.157 / 7.807    0.253 / 0.232    12 min
sgt_special    5,106   354.7 x 351.5    yes     0           1.176 / 5.479    0.257 / 0.165    85 min
sgt_link_rx    7,821   449.3 x 446.0    yes     0           3.242 / 5.327    0.266 / 0.148    83 min
=============  ======  ===============  ======  ==========  ===============  ===============  ======

All three units pass. The worst setup path of ``sgt_special`` runs from ``cfg_spill_period_i``
into the spill position counter of ``sgt_special_spill``, and that of ``sgt_link_rx`` from the
registered link word into the CRC register. ``sgt_link_rx`` has a path from ``cfg_link_timeout_i``
through logic to ``rx_fifo_link_down_o`` with no flop between. It meets the port delays here, but in
the build it shares one cycle with the logic on both sides.

The gate-level reset check passes on the synthesized netlists of ``sgt_dist``, ``sgt_special`` and
``sgt_link_rx`` and on the routed netlists (``6_final.v``) of ``sgt_special`` and ``sgt_link_rx``.
In ``sgt_link_rx`` the primitive, the two commit times and the commit count stay unknown after reset with idle inputs,
while the write, commit and abort strobes beside them are known.

Not laid out
------------

The units marked ``skip`` in ``syn/pnr_units.txt`` are not laid out:

- ``sgt_coinc`` (533,000 cells), ``sgt_stats`` (119,000) and ``sgt_horizon`` (103,000) would take
  from three hours to days each at 30,000 cells an hour, and no reduced configuration of them
  exists yet.
- ``sgt_merge`` (49,000 cells beside sixteen windows) and ``sgt_ctrl`` (43,000) are listed instead
  as their sub-units ``sgt_merge_window``, ``sgt_merge_pins`` and ``sgt_ctrl_rt``.
- ``sgt_record`` is listed as its capture, assembler, log and output units. ``sgt_record_buffer``
  is its macros with little logic and has no floorplan yet.
- ``sgt_central`` and ``sgt_local`` as a whole.

The remaining units of the list have not been run yet: ``sgt_link_tx``, ``sgt_link_tx_track``,
``sgt_throttle``, ``sgt_cond``, ``sgt_ctrl_rt``, ``sgt_record_output``, ``sgt_record_capture``,
``sgt_merge_pins``, ``sgt_merge_window``, ``sgt_record_assembler`` and ``sgt_record_log``. The macro grid of ``syn/pnr_pdn.tcl`` is not yet exercised, since ``sgt_sched`` and
``sgt_skew_fifo``, the two listed units with macros, have not been run.
