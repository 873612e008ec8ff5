# Suir-GT

Suir-GT is a global trigger processor for fixed-target experiments, written as synthesizable
SystemVerilog for a trigger-and-timing ASIC on IHP SG13G2. It runs on one 96 MHz clock. Sixteen
sources send time-stamped primitives on framed links. The block removes each source's time-stamp
offset, waits until every enabled source has covered a reference primitive's coincidence window,
evaluates sixteen conditions on the window contents and reserves a strobe at reference coarse time + L.
Each accepted trigger leaves as a strobe exact to the cycle, a frame on four distribution lanes and a
record on AXI4-Stream. Special triggers go out at once in free slots of the same timeline. A Local
build with eight sources sends its accepted coincidences on one outbound link, so that a Central build
takes it as one more source.

```
 Central build (sgt_central)

 link[s] -> sgt_link_rx[s] -> sgt_skew_fifo[s] --watermarks--> sgt_horizon
                                   |                               |
                                   v                               v
                    sgt_merge (windows, references, discard, hold pins)
                                   |
                              sgt_coinc -> sgt_cond -> sgt_sched -> sgt_dist -> strobe, lanes
                                                        ^  |  ^
                     choke, error, eb_release -> sgt_throttle  |
                   spill inputs, commands -> sgt_special ------+-> calib_pulse
                                                           |
                                   source FIFOs --------> sgt_record -> AXI4-Stream
 APB4 <-> sgt_ctrl, sgt_stats (registers, shadow and active sets, coarse counter, run start, bank)

 Local build (sgt_local)

 link[s] -> sgt_link_rx -> sgt_skew_fifo -> sgt_horizon, sgt_merge -> sgt_coinc -> sgt_cond
                                                                                      |
            sgt_link_tx_track (oldest reference in flight) ----------------> sgt_link_tx -> tx link
 spill inputs -> sgt_special_spill;  APB4 <-> sgt_ctrl, sgt_stats
```

The specification of the ports, framing, record format and registers is `doc/interface.rst`. The
unit notes are in `doc/design/`, the design review table in `doc/design_review.rst`, the verification
notes in `doc/verification.rst`, and software sees the block through `sw/sgt_regs.h`.

## Features

- Central build (`sgt_central`) with sixteen links: frame decode, CRC-32, sequence, order, range and
  link-down checks, frame rollback and gap ranges.
- Per-source 1,024-entry FIFOs in two 512x64 macros, committed watermarks with validity, late-source
  detection and rejoin, and the pipelined horizon.
- Time-ordered merge with eight-entry windows, eviction, discard ahead of the merge and hold pins.
- Coincidence engine exact to one fine step with presence, multiplicity, two payload thresholds,
  late, incomplete and truncated masks.
- Sixteen require/veto conditions with 24-bit prescalers and one outcome per reference.
- Fixed-latency scheduler for L from 192 to 9,600 cycles with a 2,048-entry pending queue, the
  distribution encoder and the record builder with its 8,192-beat buffer and AXI4-Stream output.
- Throttle: sixteen choke and error inputs with enables, minimum strobe spacing of 6 to 255 cycles,
  the autochoke bucket, the event-builder lock and four derandomizer emulators with a projection at
  admission and the exact state at release, conservative across a change of the readout time and never below the exact finish time after a drop. A reserved trigger is dropped at its slot, never moved,
  and every drop is counted with its cause.
- Special trigger generator: periodic streams A and B, a pseudo-random stream, calibration with its
  pre-pulse, spill start and stop from the inputs or the internal spill generator, scaler readout and
  choke and error announcements, placed in free slots that keep the spacing on both sides.
- APB4 register port. Decision settings are double-buffered and a COMMIT while running applies at the
  next spill start, the real-time settings from the cycle after it and the decision path at the first reference
  at or after it, or at once when every enabled source is late and no earlier reference is waiting. Saturating counters latch into a statistics bank at spill end and at run start, with
  ready and overwritten flags. Every outcome, a flush at run start among them, counts in the live set
  or the bank by its reference's time against the last two spill ends, except that a reference that
  passed the condition stage by a spill-end cycle stays in the epoch that spill end ends. The outcomes
  of a bank replaced before it is ready are lost. Link,
  record, strobe and special counters fall on the side of the latch given by the cycle of the event at
  the ports.
- Local build (`sgt_local`) with eight links and one outbound link: a 64-entry queue, the inbound
  framing with CRC-32, heartbeats after at most 32 idle cycles, and a watermark that never passes a
  coincidence still to be sent.

## Release status

This is not yet release 1.0. Both builds pass `make synth`, the two-source gate-level top test and
the reset check from X pass (`make gate_top`), and every unit row of `make pnr` passes, on the
present RTL. Still open:

- The placed whole build fails setup (`make place_top SYNTH_BUILD=local`, -11.455 ns at the slow
  corner on the RTL of 5db6d5a, without setup repair, and not run since), its setup repair has not
  ended, and the Central placement did not end and was stopped in placement repair.
- The design review of every unit found timing risks and review items that are not yet acted on
  (known issues).

The known issues below include missed targets, open verification work and these items. None of
them is a known data corruption.

## Running the checks

The test command is

```
make check
```

It runs `lint` (Verilator `-Wall` and slang on both builds, and Verible's format of every RTL file),
`elab` (Yosys reads each build and fails on latches, loops, undriven or multiply driven nets) and
`formal` (the SymbiYosys proofs of `dv/formal/`, listed in `doc/verification.rst`) beside the bench
builds. Then `test` runs every line of `dv/tests.list` in parallel on every core, longest first, on
benches built once with Verilator line and user coverage, and `coverage` reports the line and branch
coverage of `rtl/*.sv` from that run (merged with `verilator_coverage`, counted by `lcov`, 90% each,
with the exclusions of `dv/coverage/exclusions.txt`) and the test plan's cover points of
`dv/coverage/cover_points.txt`. The planted faults of `dv/mutants/`, each against tests that pass on the
unchanged RTL, run from the start at the lowest priority. The check ends with `check: N passed, N failed`, and
`build/check.log` gives the wall time of each phase. `JOBS` limits the cores. The tools are
Verilator 5, slang, Verible, Yosys with read_slang, SymbiYosys with yices and bitwuzla, g++, zlib,
ccache, lcov and Python 3.

Outside the check, `make long` runs `dv/tests_long.list` (the efficiency test with two late sources
at hw = 768 and the long random-rate run, with shorter runs of both in the check), `make synth` (or
`make synth SYNTH_BUILD=local`) synthesizes a build with the IHP macros in the OpenROAD flow and times
the netlist as mapped, before placement, at the slow and fast corners (it passes when setup is at
least 0 at both), `make place_top` (or `make place_top SYNTH_BUILD=local`) takes that build on
through floorplan, macro placement with the macro power grid, global placement, placement repair and
detailed placement, and times it with placement parasitics and an ideal clock at both corners (it
passes when setup is at least 0 at both, and `PLACE_REPAIR=1` adds the flow's setup repair after
placement),
`make unit_sta UNIT=<module>` maps and times one unit alone (`UNIT_PARAMS=NAME=VALUE,...` sets its
parameters, and each parameter set has its own folder under `build/unit_sta/`), `make pnr` lays
the design out unit by unit and prints each row's hash of the RTL, parameters, synthesis settings
and constraints it synthesizes, `make gate_top` synthesizes the Central build at two sources and replays
a latency test of the top bench on its netlist in Icarus (`doc/design/layout.rst`),
`bash syn/gate_sim.sh <unit>` runs the gate-level reset check of a unit's netlist, and `make model`
runs the Murphi model of the watermark protocol (rumur). `bash dv/formal/equiv/run_boundary_equiv.sh`
proves the registered spill-boundary compares of the merge equivalent to the merge before them
(`doc/design/merge.rst`).

## Measured results

| Figure | Target | Measured | Make target |
|---|---|---|---|
| Strobes at reference time + L, L = 192, 16 sources at 10 MHz, time-stamp skews to +-50 us | every strobe | every strobe, no late outcome | `make test` (`top latency_192`) |
| The same at L = 9,600, and with arrival skews to 50 us | every strobe | every strobe, no late outcome | `make test` (`top latency_9600`, `top latency_9600_arrival`) |
| Smallest L with no late outcome at zero arrival skew | <= 192 cycles | 74 cycles | `make test` (`top min_latency`) |
| Bursts of 64 on top of the load, L = 9,600 | no overflow, no late outcome | 0 overflow, 0 late | `make test` (`top bursts_9600`) |
| Bursts of 64 at the link's rate, L = 192 | no overflow, no late outcome | 0 overflow, 0 late at seed 1; 8 late of 14,549 references at seed 4, where 10 of 66 bursts overlap on one link | `make test` (`top bursts_link_rate`, seed 4 a known issue) |
| Bursts of 64 one per cycle, no two in flight on one link, L = 192 | no overflow, no late outcome | 0 overflow, 0 late | `make test` (`top bursts_apart`) |
| Bursts of 64 one per cycle, L = 192, 3 of 59 bursts overlapping on one link | no overflow, no late outcome | 0 overflow, 88 late of 14,577 references | `make test` (`top bursts` with every other check, `top bursts_late` known issue) |
| Bursts of 64 at one time stamp, L = 192 | no overflow, no late outcome | 0 overflow, 208 late of 14,396 references | `make test` (`top bursts_equal_late` known issue, `top bursts_equal` with every other check) |
| Watermark lag of a 64-primitive burst, worst (link rate, one per cycle, one time stamp) | | 81, 145, 166 cycles | `make test` (`frontend burst_lag`) |
| Coincidence efficiency, plateau, sweep in six shards with reference times at every fine phase and every cycle of a compare block | > 0.999 | 1.000 in the two shards that hold the window, 0.000 outside it in every shard, with 3,244 pairs reaching a neighbouring compare block (every step has some), 124 primitives in the window and 730 past its edge in that block | `make test` (`top efficiency +shard=K/6`) |
| Coincidence efficiency, edge width | <= 1 fine step | 1 fine step at each edge (dt -17 to -16 and +16 to +17) | `make test` (`top efficiency +shard=K/6`) |
| The same with two late sources, hw = 64 and hw = 768 | > 0.999, <= 1 fine step | hw = 64: 1.000, 0.000 outside, both edges of 1 fine step, 50,981 pairs reaching a neighbouring compare block, 2,046 primitives in the window and 12,047 past its edge in that block; hw = 768 not run at every fine phase (known issue) | `make test` (`top efficiency_late`), `make long` (`top efficiency_late_768`) |
| Backlog drain after a horizon hold | about 1 reference per cycle | 1.000 per cycle | `make test` (`decision backlog`) |
| Random special stream in the top build, firings in 100,000 and 400,000 cycles | 250 and 1,000, each +- 5 sigma | 258 and 1,032 | `make test` (`top random_rate`), `make long` (`top random_rate_long`) |
| Local outbound watermark lag, worst, under load with input faults | below the Central's LATE_TIMEOUT | 356 cycles | `make test` (`chain chain_load`) |
| Counter reconciliation under choke, errors, autochoke, emulators near overflow, the lock, record stalls and a run start, L = 192 and 9,600 | raw = prescaled + accepted + every dead cause, per condition, as the model | equal for every condition and cause, live and banked | `make test` (`top reconcile_192`, `top reconcile_9600`) |
| Admissions left to the strobes in the reconciliation tests, by check (full, emulator, spacing, late), seed 1, second attempt | none | 0, 640, 0, 0 at L = 192 and 0, 117, 0, 0 at L = 9,600, against 4,115 and 3,480 emulator checks in the first attempt (known issue) | `make test` (`top reconcile_192`, `top reconcile_9600`) |
| Discard counter of late periods: both sides of the cutoff, ended by run start and by disable, a run start 0 to 200 cycles after ten discards and during their counts, a second rejoin during a catch-up, a HALF_WIDTH raise during a catch-up, a third declaration during a catch-up, a read while a period waits, entries committed after the rejoin below the cutoff | equal to the model | equal in all ten | `make test` (`top late_discard_both_sides`, `top late_discard_run_start`, `top late_discard_run_start_sweep`, `top late_discard_run_start_burst`, `top late_discard_disable`, `top late_discard_second_rejoin`, `top late_discard_raise`, `top late_discard_third_declaration`, `top late_discard_waiting`, `top late_discard_after_rejoin`) |
| Rejoin of a source whose arrival lag exceeds that of the others, after 900 silent cycles | rejoins with its first good frames, later references see its primitives | rejoined in the specified cycle, every record, strobe and counter as the model | `make test` (`top late_rejoin_lag`) |
| Late source catching up at the link's rate with its watermark past the next reference while the frontier lags, with a wider HALF_WIDTH in its shadow set, and a random mix of such sources and eights in covering frames | no start held by the late source, its held-back primitives below the cutoff counted | every start within the checkers' bound, every record, strobe and counter as the model | `make test` (`top late_catch_up_shadow`, `top late_discard_raise_while_late`, `top late_lag_mix` seeds 1 to 8) |
| Entry committed after a rejoin between the cutoff of a wider shadow HALF_WIDTH and the period's cutoff, while 500 to 650 primitives of the period are still counted, then a COMMIT that puts the wider HALF_WIDTH in force | the entry in the record of the next reference, not counted | in the record at both seeds, the discard counter as the model (628 and 631) | `make test` (`top late_rejoin_wider_commit` seeds 1 and 4) |
| Random silences on four to eight sources with their own lags, offsets, half-widths and LATE_TIMEOUT values, in groups of one to three other sources or of the reference source alone, shorter and longer than the timeout, with the held-back primitives sent or lost, over 100,000 cycles | late flags, rejoins, discard and skip counts, every record, strobe and counter as the model | as the model in seeds 1 to 4, with 154 late periods, 4,172 late-period primitives counted, 367 primitives committed after a rejoin below the cutoff, 56 skipped references and 308 SOURCE_STATUS reads | `make test` (`top late_random_silences`) |
| Periodic, random and calibration specials against a choke or error input toggling every 3 to 22 cycles | none placed in a slot whose release checks see choke or error | none, every strobe, lane frame and counter as the model | `make test` (`top special_choke_same_cycle`) |
| Truncated bit with exactly eight primitives of a source in the window, when its next frame commits while the reference waits | clear where every possible start lies at or after the covering frame's earliest start | clear in every such record, every record field as the model | `make test` (`top truncated_eight_commit`, and `top truncated_eight_beyond` with the eight in the covering frame next to primitives beyond the window) |
| Statistics identity with a run start after a spill end with pending reservations, and with six spills shorter than L | raw = prescaled + accepted + every dead cause in the live set and every bank, as the model | equal for every counter | `make test` (`top flush_bank_epoch`, `top bank_replaced_spills`) |
| Statistics reads at random cycles with random L, SPACING, prescales, choke and error toggling, spills, short spills that replace banks not yet ready, and run starts by command and input | every live and bank read as the model, STATUS[3] and STATUS[4] as the model, the identity in every bank read while ready and every drained live read | as the model at seeds 1 to 4 (19,280 to 28,438 counter reads, 3 to 16 replaced banks) | `make test` (`top stats_random`) |
| Cycle from which a counter read shows its event, one cycle early and exactly at the rule, for primitives, late declarations, rejoins, references, raw, accepted, spacing deaths at admission, choke deaths at release, strobes, records, a special sent and the bank of a spill end | shown exactly when e <= a - k of the interface | as the interface in all 27 reads | `make test` (`top counter_latency`) |
| Decision switch of a COMMIT at a spill start while every enabled source is late | STATUS[1] clear at the specified cycle | as specified, references before the boundary skipped | `make test` (`top commit_all_late`, `decision boundary_late*`) |
| Formal proofs | all pass | 105 of 105 tasks and the 4 invariant group checks pass in the clean-clone check of the present tree on an idle machine. The check of the same RTL beside layout flows at a load of 10 to 28 had eight tasks at their 240 s limit | `make formal` |
| Line coverage of `rtl/*.sv` | >= 90% | 99.8% (3,298 of 3,304) | `make coverage` |
| Branch coverage of `rtl/*.sv` | >= 90% | 97.7% (2,374 of 2,431) | `make coverage` |
| Test-plan cover points, every cover property of the checkers | all hit | 63 of 63 | `make coverage` |
| Central build size after synthesis, before the area work and now (fifteenth synthesis, of the present RTL) | | 2,242,438 cells, 32.18 mm2 before; 1,365,392 cells (156,626 buffers), 24.79 mm2 now (1,364,463 before the discard counts handed over at a run start, 1,329,779 before the catch-up's own cutoff for the entries behind a late period's end), 42 SRAM macros (10 x 1024x64, 32 x 512x64) | `make synth` |
| Central build timed as mapped before placement, ideal clock, no wire load, fifteenth synthesis | slow and fast setup at least 0; hold printed | setup +2.741 ns slow (on the SRAM read paths), +7.074 fast; hold -0.927 slow (3,084 endpoints) and -0.472 fast (67,658) before the clock tree | `make synth` |
| Local build timed the same way, twelfth synthesis, present RTL | slow and fast setup at least 0; hold printed | setup +3.309 ns slow (from the merge's reference bounds into a window's entry cutoff register), +7.317 fast; hold -0.927 slow (1,168 endpoints) and -0.472 fast (33,233) before the clock tree | `make synth SYNTH_BUILD=local` |
| Unit sizes, mapped alone, before and after the area work (cells with ABC's buffers) | | `sgt_coinc` at 16 sources 203,583 (one source 17,151 before, 7,096 after), `sgt_horizon` 114,431 before, 44,170 after, `sgt_merge_window` 22,236 before, 20,993 after, 15,016 with the registered entry cutoff, `sgt_skew_fifo` 16,909, `sgt_stats` 560,772 before, 438,316 after (before the bank increment), `sgt_stats_counter` 479 before, 546 after (767 with the flush port), `sgt_stats_conditions` 37,845 before, 44,054 after with four conditions, 20,475 as a group of two (20,149 before the flush step of open counts, 19,590 before the flush port), `sgt_stats` with eight groups of two 516,872 (before the flush port) | `make unit_sta UNIT=<module>` |
| Local build size after synthesis, twelfth synthesis | | 628,425 cells (65,962 buffers), 10.41 mm2, 16 SRAM macros (512x64) | `make synth SYNTH_BUILD=local` |
| Local build placed by the flow (floorplan, macros and power grid, global placement, placement repair, detailed placement), timed with placement parasitics and an ideal clock, RTL of 5db6d5a | slow and fast setup at least 0; hold printed | setup -11.455 ns slow (37,804 endpoints) and +1.288 ns fast, known issue; hold -0.843 slow and -0.439 fast before the clock tree; 616,636 cells | `make place_top SYNTH_BUILD=local` |
| Central build placed and timed the same way | slow and fast setup at least 0; hold printed | not ended: floorplan, macro placement and global placement passed, placement repair still running after 66 minutes at 8.3 GB when stopped (known issue) | `make place_top` |
| Worst setup slack of each changed unit mapped and timed alone, 2 ns port delays, slow corner | >= 0 ns | `sgt_merge_window` +3.461, `sgt_merge` +3.362 (two sources, 89,718 cells) and +3.584 (one source, 32,254 cells), and `sgt_special` +2.43 (from `cfg_spill_period_i`), after the readiness, discard count and special repairs of the RTL of 5db6d5a; earlier: `sgt_merge` +1.239 (16 sources, before the registered entry cutoff and boundary compares), +3.289 (two sources) and +3.299 (one source), `sgt_merge_window` +3.393, `sgt_stats` +2.612 (eight condition groups, before the flush port) and +3.930 (two sources without condition and special groups), `sgt_stats_conditions` +4.493 (two conditions, from the open count port; +4.980 before the flush step of open counts), `sgt_record_assembler` +4.836 (eight sources, from `run_start_i`; +4.919 before the capture port change), `sgt_throttle` +3.877, `sgt_throttle_emu` +3.992 (before the registered release check), `sgt_coinc` +4.841, `sgt_horizon` +4.964, `sgt_link_rx` +5.181 | `make unit_sta UNIT=<module>` |
| Layout of the 26 unit rows of `syn/pnr_units.txt` (three more rows are taken as their parts, and six rows are reduced, see the known issues): every net routed, router DRC, setup and hold slack at the slow and fast corners | every row passes at the hash of the released RTL | All 26 rows passed at the hash of the present tree, with every net routed, no router DRC and no negative slack (worst slow setup 0.009 ns, `sgt_stats_specials`); `sgt_merge`, `sgt_merge_window` and `sgt_ctrl` keep 0.5, 0.3 and 0.3 ns of setup slack in reserve in repair (`syn/config_pnr.mk`), and the macro units 0.4 ns of hold reserve at the SRAM clock pins (`syn/pnr_hold.tcl`); the cells, slacks, wall time and hash of each are in `doc/design/layout.rst` | `make pnr PNR_UNITS=<unit>` |
| Two-source Central netlist of the present RTL (`sgt_central` with NUM_SOURCES = 2, 496,093 cells, 14 SRAM macros): strobes and lane frames of a shortened latency test at L = 192, replayed in Icarus from X | every strobe at T + L as the model, control outputs known | 230 of 230 strobes and lane frames, control outputs known | `make gate_top` |
| Control outputs known after reset from X, gate level (Icarus, IHP cell models) | all known | all known in the netlists of `sgt_dist`, `sgt_special`, `sgt_link_rx` and the two-source Central build | `bash syn/gate_sim.sh <unit>` |
| Planted faults in the check (55 rows) | every row killed, at most 2 waived | 53 killed, 2 waived (m07, m38) in the clean-clone check of the present tree | `make check` (`make mutants`) |
| Check time in a clean clone on an idle machine with 8 cores and an empty HOME, lint, elab and test, and the whole check | about 10 and 30 minutes | 693 s for lint, elab and test (lint 32 s, elab 41 s, test 687 s with the phases overlapping), about 1.5 minutes above the ten-minute aim, and 1,081 s for the whole check (formal 615 s, planted faults 1,081 s), in the clean-clone check of the present tree (empty HOME, default job counts) on an otherwise idle machine with 8 cores; it gave 419 passed, 0 failed, with 245 tests passed and 9 known issues failing as listed | `make check` (`build/check.log`) |

## Known issues

- The top bench cannot decide the discard counter at seed 5 of `top late_discard_after_rejoin`. Source 2
  rejoins in cycle 7,084 with the frame whose trailer is on the link in cycle 7,075. Its watermark
  leaves LATE_TIMEOUT in cycle 7,110, before the next frame (trailer in cycle 7,107) counts, so the
  source is declared late again and rejoins with that frame from cycle 7,117. Three of the frame's 14
  primitives lie between the model's bounds of the period's cutoff C, because the lower bound takes
  the frontier 64 cycles before the rejoining commit. The counter reads 195, within the model's range
  of 193 to 196.
- The burst target is missed at L = 192 for two burst shapes after a second design attempt. A burst
  at the link's own rate, and a burst of one primitive per cycle while no second burst is in flight on
  the same link, pass with no late outcome (`top bursts_link_rate` seed 1, `top bursts_apart`). With two
  bursts in flight on one link the 128 primitives need at least 296 cycles of link time, beyond what
  L = 192 allows, and 88 of 14,577 references die late (`top bursts`). Bursts at the link's rate
  overlap as well, and at seed 4 of `top bursts_link_rate`, with 10 of 66 bursts started before the
  previous one of their source had left, 8 of 14,549 references die late, where the model covers 2
  candidates only within 8 cycles of their slot. Every other check of that run passes. With 64 primitives at one time
  stamp the watermark passes them about 166 cycles after their time (153 with the link at its
  floor) and the merge then starts one reference per cycle, so the last is admitted about 236
  cycles after its time and 208 of 14,396 references die late (`top bursts_equal`). No overflow
  occurs, and both pass at L = 9,600. The cycles the design adds beyond the link's own time are listed in
  `doc/design/link_rx.rst`. The zero late figure of each shape is a listed test of its own
  (`top bursts_late`, `top bursts_equal_late`), and `top bursts` and `top bursts_equal` make every
  other check of the same runs, with the late outcomes checked against the model.
- The top bench bounds a late period's cutoff C and the first reference that sees a rejoined source
  by the watermarks at the rejoin, so `top late_random_silences` keeps its stimulus clear of both
  bounds: no reference primitive near a return or a rejoin, and no rejoin while another source of
  its group is silent and not yet late. A reference between a rejoin's frontier and the reference
  source's watermark then is not failed as undecided, so such references are not checked by a random
  test (`doc/verification.rst`).
- The random statistics test takes a count as certain in a read whose PREADY comes more than 8
  cycles after the event's port cycle and allows it from 4 cycles before (`top stats_random`), which
  is wider than the read cycle the interface gives. A counter that shows its event late within that
  span is found only where `top counter_latency` reads it, one or two counters of each family.
- The interface does not give the cycle of an access whose `now` a NOW_LO read returns. The top
  bench takes the `now` of any cycle from the setup cycle to the PREADY cycle
  (`top global_registers`), so a read that samples another cycle of that span is not found.
- The interface leaves open which eight of more than eight primitives in a window are used. The top
  bench follows the eights that the records show and bounds the counts of references that no record
  shows by one per open reference, so those bounds are wide where many references are open
  (condition 7 raw 735 to 1,411 in `top bursts_equal` seed 3), and a wrong default choice of the
  model shows only where it leaves them (`doc/verification.rst`).
- `top efficiency_late_768` (`make long`) has not been run since the efficiency sweeps take their
  reference times at every fine phase. It simulates about 8.3 million cycles, which this bench
  runs at about 130 cycles a second, so the hw = 768 plateau and edges are not measured on the
  present sweep.
- The LATE_TIMEOUT floor of 192 cycles covers one 64-primitive burst in flight (at most 166 cycles
  of watermark lag measured, `frontend burst_lag`). A source that can have two bursts in flight
  needs a larger timeout.
- The statistics area is not reduced. They are about 275,000 cells of the Central build (`make
  synth`, sixth synthesis). A statistics counter holds 64 flops. It maps to 546 cells alone (`make
  unit_sta UNIT=sgt_stats_counter`, 469 before the bank counter got its own increment, 479 before
  the area work), and a group of four conditions mapped to 44,054 cells (`make unit_sta
  UNIT=sgt_stats_conditions`) against 40,125 with one increment on the selected base. The second
  increment keeps the latch of run start and spill end out of the carry chain. The flush counters,
  whose bank takes the flushed triggers at run start, add that count on a port of their own (767
  cells alone, about 310 more each). The condition counters sit in eight groups of two conditions,
  20,475 cells each (`make unit_sta UNIT=sgt_stats_conditions`), so that each group can be laid out
  alone.
- The placed whole build misses timing. `make place_top SYNTH_BUILD=local` on the RTL of 5db6d5a gives
  -11.455 ns of setup slack at the slow corner on 37,804 endpoints (+1.288 ns at the fast corner),
  on paths from the source FIFOs' queue counts into the merge windows' cutoffs, from the merge
  frontier into the reference queue and the FIFO heads, from the registered register address into
  the prescale and LATE_TIMEOUT settings, and from the registered run start into the condition counter
  banks (`doc/design/layout.rst`, Placed whole build). Placement ran without timing-driven mode and
  without setup repair. The flow's setup repair after placement (`PLACE_REPAIR=1`) has not ended in
  either of its two runs (stopped after 107 minutes on the RTL of 5db6d5a without a progress report, and
  after 38 minutes before), so -11.455 ns is the best figure of the placed build. The Central build has no placed figure: its placement repair was still running after 66
  minutes when the run was stopped, after 23 minutes of synthesis, 10 of floorplan and 48 of global
  placement beside other flows. The RTL stages that these families need (the window cutoff from
  registered FIFO counts, a copy of the frontier near each FIFO, a run start register per counter
  group, a copy of the register address for the settings) are not yet made.
- Six unit rows of `make pnr` lay their module out at a reduced size, against sixteen sources in the
  Central build and eight in the Local build:

  | Row | Laid out at |
  |---|---|
  | `sgt_merge` | one source, with its window and the pins |
  | `sgt_coinc` | two sources, with two compares |
  | `sgt_ctrl` | two sources, with the whole condition, throttle and special register file |
  | `sgt_stats` | two sources, one sources group, no condition and no special counter groups |
  | `sgt_horizon` | eight sources |
  | `sgt_record_assembler` | eight sources, after a run at sixteen that the detailed router could not finish |

  The three rows taken as their parts pass when each part has passed at its present hash, so they
  stand on reduced parts: `sgt_central` on all six, `sgt_local` on `sgt_merge`, `sgt_coinc`,
  `sgt_ctrl` and `sgt_stats`, and `sgt_record` on `sgt_record_assembler`. The verdict line of each
  parts row in `make pnr` names its reduced parts. The parts rows also leave out the reset
  synchronizer and the glue logic of `sgt_core`, whose paths between units are timed on the placed
  whole build instead.
- The admission target (none left to the strobes) is missed after two attempts. The interface gives
  the earliest admission cycle of a reference exactly, from the link frames, but its latest start
  (32 cycles after the earliest, plus stall cycles) is a bound that the checkers assert in every
  test, not one derived for all traffic. A backlog of skipped references or of entries below the
  discard cutoff can exceed it. The stall while the merge holds a reference at a spill boundary does
  not show at the ports, and the stalls while all 32 pins are in use are followed only in the
  tests that follow the record copies (below). The reconciliation bench places each
  admission in that range and follows the emulator projection as a set of alternatives, one per
  admission history the ports allow, pruned by each candidate's strobe and the lost causes of the
  records. With seed 1 it still leaves 640 (L = 192) and 117 (L = 9,600) emulator checks to the
  strobes (4,115 and 3,480 in the first attempt), and none for full, spacing or late. A record
  counts a death at admission and a drop at release with cause emulator together, and the
  admission cycle itself is not seen at the ports. A record field that counted the deaths apart
  from the drops, or the admission cycle at the ports, would decide most of the rest. The
  alternatives rely on the admission range's latest cycle and on a death being counted within 4
  cycles of its range.
- Bursts under one accept-all condition fill all 32 pins and the 8-entry capture queue. The
  interface now gives when a candidate enters and leaves the capture queue, when a pin is released
  and how a record is copied, and the top bench follows both (`doc/verification.rst`). The copy of
  a record can lose cycles to its source FIFO and to the output stage, which the ports do not show,
  so the bench carries each copy's end as a range. Its upper bound is derived from the link traffic
  and rests on five timing facts that the interface does not state (the cycle a FIFO row is written,
  rows following frame boundaries, one merge read per entry, the window's lead of 8 entries, 8 beats
  held by the output stage), so these are assumptions of the bench. The bound is loose: it allowed
  one copy up to 1,637 lost cycles with seed 1 at L = 192 and 29,013 at L = 9,600. `top
  bursts_accept_all` (seeds 1 and 2) and `top bursts_accept_all_9600` pass, but leave 779, 812 and
  1,358 admissions' full checks to the strobes, and no admission is certain to find the queue full.
  `top capture_full` (seeds 1 and 2) follows the copies too, and so do `top late_discard_after_rejoin`
  and `top late_random_silences`, whose late declarations can release enough references to fill the
  capture queue. The references of `top capture_full` arrive in one frame
  and are admitted about one per cycle, and there the model decides all 100 full deaths from the
  capture queue and leaves 20 checks to the strobes. Every other test counts the capture queue as
  full only where it certainly is and leaves pin stalls out of the latest start, as before, because
  the loose bound would leave thousands of their decided checks open. The pin release at E + 12 is a
  measured figure of the interface, not a derived bound.
- The start order of the whole `sgt_merge` is proved with two sources, the reference on source 0
  and times below 2^16 fine steps, with the pin room and window readiness as free inputs. The
  reference on source 1 is not run. The pin-tag hold bound holds only relative to an assumed resolve
  limit of 40 cycles, which cannot be derived because the record builder's resolve latency has no
  bound at its ports. The tag rules themselves are proved with no limit. The record assembler is
  proved for beat addresses, record order, tags and handshakes with two sources, not for beat data.
  The emulator proofs cover small depths and readout times with fixed settings, and the drop proof
  covers depths and readouts up to 4 with three pending reservations. The formal proofs of the FIFO
  entries and of the outbound heartbeat bounds are bounded at 12 cycles.
- The emulator projection can still lie below the exact state after a raise of R_k, which the
  exact check at release covers, and the drop proof holds only while R_k is unchanged.
- The interface bounds the pace of a discard catch-up only from above (three counts a cycle), so the
  model's latest cycle for each count assumes one count a cycle, which the interface does not
  promise. A declaration that falls between the model's earliest and latest end of a running count
  cannot be decided and fails the test, and a fourth declaration within one catch-up after a dropped
  period is left undecided by the model. The model does not call a rejoin whose commit counts within 4
  cycles of a declaration by an invalid watermark or whose watermark age lies within 4 cycles of
  LATE_TIMEOUT, which fails the test.
- The benches start the reset synchronizers released before the first evaluation, so that the first
  fall of `rst_ni` is an edge for every flop. A simulation start from a synchronizer already in reset
  leaves the flops behind it at their random start values until the first clock edge.
- Counter saturation is proved but no simulation reaches it, because 2^32 events take about 45 s of
  chip time and no register preloads a counter.
- Specials may go out once RUN and TRIGGER_ENABLE are set, before the first run start, as the
  specification allows.
- At three more seeds of `top bursts_equal`, at seed 6 of `top bursts` and at seed 3 of
  `top late_rejoin_lag` the bench, not the design, is at fault or cannot decide (known issues). At
  seeds 2 and 4 of `top bursts_equal` the merge start checker's bound of 32 cycles after the
  earliest start, which the interface does not derive for all traffic, is exceeded by one cycle, with
  no stall cycle between at seed 2. At seed 6 of `top bursts_equal`, seed 6 of `top bursts` and
  seed 3 of `top late_rejoin_lag` the bench expects a strobe for a candidate that the capture queue
  may have refused, because outside the tests that follow the record copies it takes a queue that
  may be full as one that fits, where the records' lost causes would decide it. Seeds 4 to 6 of
  `top late_rejoin_lag` and seeds 8 and 10 of `top bursts_equal` failed in a search beyond the test
  list and are not in it; the first three fail in the same way, the last two are not analysed.
- A design review read every RTL unit against the interface. Its faults are repaired or listed
  above. These timing risks were found by reading and have not been timed on the present RTL:
  - The register decode of `sgt_ctrl` feeds the apply strobes of about 4,100 setting flops in one
    cycle (also a family of the placed whole build).
  - The merge's start decision drives about 4,000 flop enables and selects at sixteen sources, after
    47-bit compares, and `sgt_merge` is laid out at one source only.
  - The FIFO grant of the record assembler makes a round trip through sixteen FIFOs into the enable
    of its 398-bit work register, and the assembler is laid out at eight sources only.
  - The admission decision comes ahead of an add, a mux and a 14-bit subtract in
    `sgt_record_capture`, and ahead of six 12-bit adders in `sgt_sched_flush`.
  - The calibration proximity check is a subtract and two compares inside the admission cycle, and
    the claim's new gap bound adds a 17-bit compare and a mux ahead of its 40-bit add.
- Review items of the same reading that are not yet acted on: the dead `spare` bit of
  `candidate_t`, the receiver's watermark bypass (it changes no result for ARRIVAL_WINDOW of 3 or
  more, and its comment gives a FIFO latency the FIFO does not have), field slices written in both
  `sgt_ctrl` and `sgt_ctrl_decision`, one sum formed twice in `sgt_record_output`, pointer widths
  given as literals beside their depths, wide registers loaded every cycle without an enable (the
  record buffer's output stage, the outbound link's bound stages, the merge's settings copies, the
  emulator lead registers) and abbreviated names (`cur_`, `wreg_`, `rt_`). Each changes the RTL of
  units already laid out.
- Verification gaps found by the same review: no bench models the four-beat record of a copy that a
  run start cut, so that form and its buffer space are not checked at the ports; the special
  generator's checker is bound in its own bench only; the model's calibration claim does not take a
  strobe of the ended run into account (no test puts a run start between the two); and `top
  calib_offset_switch` accepts a pre-pulse under either offset.
- The planted-fault builds of `make check` compile eight top benches at once, and the check used
  about 17 GB of memory at its peak. A machine with less than 24 GB needs a smaller `MUTANT_JOBS`.
