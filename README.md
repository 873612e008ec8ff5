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
  next spill start, the real-time settings in that cycle and the decision path at the first reference
  at or after it, or at once when every enabled source is late and no earlier reference is waiting. Saturating counters latch into a statistics bank at spill end and at run start, with
  ready and overwritten flags, and flushed triggers count into the bank of the run that ended. Link,
  record, strobe and special counters fall on the side of the latch given by the cycle of the event at
  the ports.
- Local build (`sgt_local`) with eight links and one outbound link: a 64-entry queue, the inbound
  framing with CRC-32, heartbeats after at most 32 idle cycles, and a watermark that never passes a
  coincidence still to be sent.

## Release status

This is not yet release 1.0. Both builds miss the 5.8 ns wire margin of `make synth` (Central +2.741
ns, set by the SRAM macros' read paths, and Local +3.292 ns of slow setup slack as mapped), after the
two attempts at it that the method allows. `make pnr` does not pass on the present RTL. Each of its
26 unit rows has passed, but three of them (`sgt_stats_conditions`, `sgt_record_assembler`,
`sgt_record_capture`) were laid out before RTL changes of this tree and must be laid out again. The
known issues below include missed targets and open verification work, and none of them is a known
data corruption or hang.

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
`dv/coverage/cover_points.txt`. The planted faults of the units whose tests pass (`dv/mutants/`) run
from the start at the lowest priority. The check ends with `check: N passed, N failed`, and
`build/check.log` gives the wall time of each phase. `JOBS` limits the cores. The tools are
Verilator 5, slang, Verible, Yosys with read_slang, SymbiYosys with yices and bitwuzla, g++, zlib,
ccache and lcov.

Outside the check, `make long` runs `dv/tests_long.list` (the efficiency test with two late sources
at hw = 768 and the long random-rate run, with shorter runs of both in the check), `make synth` (or
`make synth SYNTH_BUILD=local`) synthesizes a build with the IHP macros in the OpenROAD flow and times
the netlist as mapped, before placement, at the slow and fast corners,
`make unit_sta UNIT=<module>` maps and times one unit alone (`UNIT_PARAMS=NAME=VALUE,...` sets its
parameters, and each parameter set has its own folder under `build/unit_sta/`), `make pnr` lays
the design out unit by unit, `make gate_top` synthesizes the Central build at two sources and replays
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
| Bursts of 64 at the link's rate, L = 192 | no overflow, no late outcome | 0 overflow, 0 late | `make test` (`top bursts_link_rate`) |
| Bursts of 64 one per cycle, no two in flight on one link, L = 192 | no overflow, no late outcome | 0 overflow, 0 late | `make test` (`top bursts_apart`) |
| Bursts of 64 one per cycle, L = 192, 3 of 59 bursts overlapping on one link | no overflow, no late outcome | 0 overflow, 88 late of 14,577 references | `make test` (`top bursts`, known issue) |
| Bursts of 64 at one time stamp, L = 192 | no overflow, no late outcome | 0 overflow, 208 late of 14,396 references | `make test` (`top bursts_equal`, known issue) |
| Watermark lag of a 64-primitive burst, worst (link rate, one per cycle, one time stamp) | | 81, 145, 166 cycles | `make test` (`frontend burst_lag`) |
| Coincidence efficiency, plateau, sweep in six shards | > 0.999 | 1.000 in every shard | `make test` (`top efficiency +shard=K/6`) |
| Coincidence efficiency, edge width | <= 1 fine step | 1 fine step at each edge | `make test` (`top efficiency +shard=K/6`) |
| The same with two late sources, hw = 64 and hw = 768 | > 0.999, <= 1 fine step | 1.000, 1 fine step | `make test` (`top efficiency_late`), `make long` (`top efficiency_late_768`) |
| Backlog drain after a horizon hold | about 1 reference per cycle | 1.000 per cycle | `make test` (`decision backlog`) |
| Random special stream in the top build, firings in 100,000 and 400,000 cycles | 250 and 1,000, each +- 5 sigma | 258 and 1,032 | `make test` (`top random_rate`), `make long` (`top random_rate_long`) |
| Local outbound watermark lag, worst, under load with input faults | below the Central's LATE_TIMEOUT | 356 cycles | `make test` (`chain chain_load`) |
| Counter reconciliation under choke, errors, autochoke, emulators near overflow, the lock, record stalls and a run start, L = 192 and 9,600 | raw = prescaled + accepted + every dead cause, per condition, as the model | equal for every condition and cause, live and banked | `make test` (`top reconcile_192`, `top reconcile_9600`) |
| Admissions left to the strobes in the reconciliation tests, by check (full, emulator, spacing, late), seed 1, second attempt | none | 0, 640, 0, 0 at L = 192 and 0, 117, 0, 0 at L = 9,600, against 4,115 and 3,480 emulator checks in the first attempt (known issue) | `make test` (`top reconcile_192`, `top reconcile_9600`) |
| Discard counter of late periods: both sides of the cutoff, ended by run start and by disable, a second rejoin during a catch-up, a HALF_WIDTH raise during a catch-up, a third declaration during a catch-up, a read while a period waits | equal to the model | equal in all seven | `make test` (`top late_discard_*`) |
| Decision switch of a COMMIT at a spill start while every enabled source is late | STATUS[1] clear at the specified cycle | as specified, references before the boundary skipped | `make test` (`top commit_all_late`, `decision boundary_late*`) |
| Formal proofs | all pass | 102 of 102 tasks and the 4 invariant group checks pass in 905 s in the clean-clone check of this tree beside two layouts | `make formal` |
| Line coverage of `rtl/*.sv` | >= 90% | 99.7% (3,210 of 3,221) | `make coverage` |
| Branch coverage of `rtl/*.sv` | >= 90% | 97.3% (2,320 of 2,385) | `make coverage` |
| Test-plan cover points, every cover property of the checkers | all hit | 60 of 60 | `make coverage` |
| Central build size after synthesis, before the area work and now (tenth synthesis, of the present RTL) | | 2,242,438 cells, 32.18 mm2 before; 1,316,687 cells (154,613 buffers), 24.20 mm2 now, 42 SRAM macros (10 x 1024x64, 32 x 512x64) | `make synth` |
| Central build timed as mapped before placement, ideal clock, no wire load, tenth synthesis | slow setup at least the 5.8 ns wire margin, fast setup at least 0; hold printed | setup +2.741 ns slow (known issue, the SRAM read paths; +2.991 ns on logic paths), +7.004 fast; hold -0.927 slow (3,084 endpoints) and -0.472 fast (67,472) before the clock tree; the ninth synthesis, before the flush step and capture port changes, gave +2.704 slow and the seventh +1.049 | `make synth` |
| Local build timed the same way, seventh synthesis | slow setup at least the 5.8 ns wire margin, fast setup at least 0; hold printed | setup +3.292 ns slow (known issue), +7.307 fast; hold -0.927 slow (1,168 endpoints) and -0.472 fast (32,332) before the clock tree; the sixth synthesis gave +3.000 slow | `make synth SYNTH_BUILD=local` |
| Unit sizes, mapped alone, before and after the area work (cells with ABC's buffers) | | `sgt_coinc` at 16 sources 203,583 (one source 17,151 before, 7,096 after), `sgt_horizon` 114,431 before, 44,170 after, `sgt_merge_window` 22,236 before, 20,993 after, 15,016 with the registered entry cutoff, `sgt_skew_fifo` 16,909, `sgt_stats` 560,772 before, 438,316 after (before the bank increment), `sgt_stats_counter` 479 before, 546 after (767 with the flush port), `sgt_stats_conditions` 37,845 before, 44,054 after with four conditions, 20,475 as a group of two (20,149 before the flush step of open counts, 19,590 before the flush port), `sgt_stats` with eight groups of two 516,872 (before the flush port) | `make unit_sta UNIT=<module>` |
| Local build size after synthesis, seventh synthesis | | 598,769 cells (64,370 buffers), 10.07 mm2, 16 SRAM macros (512x64) | `make synth SYNTH_BUILD=local` |
| Worst setup slack of each changed unit mapped and timed alone, 2 ns port delays, slow corner | >= 0 ns | `sgt_merge` +1.239 (16 sources, before the registered entry cutoff and boundary compares), +3.289 (two sources) and +3.299 (one source), `sgt_merge_window` +3.393, `sgt_stats` +2.612 (eight condition groups, before the flush port) and +3.930 (two sources without condition and special groups), `sgt_stats_conditions` +4.493 (two conditions, from the open count port; +4.980 before the flush step of open counts), `sgt_record_assembler` +4.836 (eight sources, from `run_start_i`; +4.919 before the capture port change), `sgt_throttle` +3.877, `sgt_throttle_emu` +3.992 (before the registered release check), `sgt_coinc` +4.841, `sgt_horizon` +4.964, `sgt_link_rx` +5.181 | `make unit_sta UNIT=<module>` |
| Layout of the 26 unit rows of `syn/pnr_units.txt` (three more rows are taken as their parts): every net routed, router DRC, setup and hold slack at the slow and fast corners | every row passes on the released RTL | all 26 rows have passed with every net routed, no router DRC and no negative slack, 3 of them on RTL before this tree's changes; the cells, slacks and wall time of each are in `doc/design/layout.rst` | `make pnr PNR_UNITS=<unit>` |
| Two-source Central netlist of the present RTL (`sgt_central` with NUM_SOURCES = 2, 473,032 cells, 14 SRAM macros): strobes and lane frames of a shortened latency test at L = 192, replayed in Icarus from X | every strobe at T + L as the model, control outputs known | 230 of 230 strobes and lane frames, control outputs known | `make gate_top` |
| Control outputs known after reset from X, gate level (Icarus, IHP cell models) | all known | all known in the netlists of `sgt_dist`, `sgt_special`, `sgt_link_rx` and the two-source Central build | `bash syn/gate_sim.sh <unit>` |
| Planted faults in the check (55 rows) | every row killed, at most 2 waived | 53 killed, 2 waived (m07, m38) in the clean-clone check of this tree | `make check` (`make mutants`) |
| Check time in a clean clone on an idle machine with 8 cores and an empty HOME, lint, elab and test, and the whole check | about 10 and 30 minutes | lint 37 s, elab 48 s, test 473 s (benches built in 195 s), formal 700 s, planted faults 966 s, whole check 975 s on an earlier tree on an idle machine; the clean-clone check of this tree beside two layout flows of four threads each took 2,142 s (lint 66 s, elab 92 s, test 1,188 s, formal 905 s, planted faults 2,142 s) and gave 350 passed, 0 failed | `make check` (`build/check.log`) |

## Known issues

- Whole-build timing (`make synth`, tenth Central and seventh Local synthesis) misses the wire
  margin after the two attempts that the method allows. `make synth` requires the slow setup slack
  as mapped to reach 5.8 ns, the largest register-to-register loss between a routed row and its
  netlist as mapped (`make pnr_mapped`, `doc/design/layout.rst`, Wire margin). Central: 1,316,687
  cells, 24.20 mm2, setup +2.741 ns slow and +7.004 ns fast. Local: 598,769 cells, 10.07 mm2, setup
  +3.292 ns slow and +7.307 ns fast. The first attempt (the emulators' registered release check, the
  scheduler's choice between two admission answers, the statistics flush port and the merge's
  registered flags) took the Central figure from +1.049 to +2.704 ns. The second gave the
  statistics their flush step as open counts and arrival and outcome bits, and the source FIFO's
  capture port and the record builder their next states for both grant values. Run start into the
  condition counter banks went from 2.937 to 3.398 ns and the source FIFO into the record assembler
  left the worst families. A registered stale flag for each merge window entry was tried and not
  kept, because it made `sgt_merge` slower (+1.388 against +3.289 ns in `make unit_sta` at two
  sources). Still below 5.8 ns in the tenth Central run, by path group: the record buffer and
  pending queue macro outputs into their read registers (2.741 ns, the macros' own access time,
  which no RTL change shortens at 96 MHz), the merge windows' entry cutoff into the reference queue
  and the source FIFO head queues (2.991 and 3.073 ns), run start into the statistics banks through
  its fanout (3.398 ns), the emulators' reservation state (4.288 ns), the coincidence stage (4.325
  ns), the control unit's decision registers (4.439 ns), the horizon (4.545 ns), the special
  streams (4.594 ns), the link receivers (5.099 ns) and the scheduler's copy of `now` (5.321 ns).
  The Local build's worst are the same merge families (3.292 to 3.431 ns) and the source FIFO
  macro outputs (3.594 ns). Hold before the clock tree is -0.927 ns slow and -0.472 ns fast in both
  builds, a printed figure only, since that netlist has no clock tree and the flow's hold repair
  after the clock tree closes hold in every routed row.
- The burst target is missed at L = 192 for two burst shapes after a second design attempt. A burst
  at the link's own rate, and a burst of one primitive per cycle while no second burst is in flight on
  the same link, pass with no late outcome (`top bursts_link_rate`, `top bursts_apart`). With two
  bursts in flight on one link the 128 primitives need at least 296 cycles of link time, beyond what
  L = 192 allows, and 88 of 14,577 references die late (`top bursts`). With 64 primitives at one time
  stamp the watermark passes them about 166 cycles after their time (153 with the link at its
  floor) and the merge then starts one reference per cycle, so the last is admitted about 236
  cycles after its time and 208 of 14,396 references die late (`top bursts_equal`). No overflow
  occurs, and both pass at L = 9,600. The cycles the design adds beyond the link's own time are listed in
  `doc/design/link_rx.rst`.
- The LATE_TIMEOUT floor of 192 cycles covers one 64-primitive burst in flight (at most 166 cycles of
  watermark lag measured). A source that can have two bursts in flight needs a larger timeout.
- The statistics area is not reduced. They are about 275,000 cells of the Central build (sixth synthesis). A
  statistics counter holds 64 flops. It maps to 546 cells alone (469 before the bank counter got its
  own increment, 479 before the area work), and a group of four conditions mapped to 44,054 cells
  against 40,125 with one increment on the selected base. The second increment keeps the latch
  of run start and spill end out of the carry chain. The flush counters, whose bank takes the
  flushed triggers at run start, add that count on a port of their own (767 cells alone, about 310
  more each). The condition counters sit in eight groups of two conditions, 20,149 cells each
  (`make unit_sta UNIT=sgt_stats_conditions`), so that each group can be laid out alone.
- `make pnr` does not pass on the present RTL. Each of the 26 unit rows of `syn/pnr_units.txt` has
  passed at both corners with every net routed and no router DRC (`doc/design/layout.rst`, Results).
  `sgt_merge` at one source passes at its second run, on the present RTL, with 0.198 ns of slow
  setup slack, after a first run that had -0.262 ns on `merge_fifo_pop_o` after the global route
  repair and did not end. The macro units pass since repair keeps a 0.4 ns hold reserve at the SRAM
  clock pins through the clock tree and global route steps (`syn/pnr_hold.tcl`). `sgt_skew_fifo` and
  `sgt_sched` pass at their third attempts, `sgt_merge_window` at its second and
  `sgt_record_assembler` at eight sources, after a run at sixteen that the detailed router could not
  finish (about 28,000 Metal2 shorts and spacing violations after three iterations). `sgt_sched` and
  `sgt_stats` pass again on the RTL of the first margin attempt, and `sgt_throttle` and
  `sgt_stats_specials` (whose netlist is unchanged) on the present RTL. After the second margin
  attempt `sgt_sched`, `sgt_skew_fifo`, `sgt_stats` and `sgt_stats_sources` pass on the present RTL.
  Three passing rows are of RTL that changed after their layout (`sgt_stats_conditions`,
  `sgt_record_assembler`, `sgt_record_capture`) and must be laid out again. The three rows taken as their parts (`sgt_record`, `sgt_central`,
  `sgt_local`) pass only when every part passes in the same run, and they leave out the reset
  synchronizer and the glue logic of `sgt_core` (`doc/design/layout.rst`, Units).
- The admission target (none left to the strobes) is missed after two attempts. The interface gives
  the earliest admission cycle of a reference exactly, from the link frames, but its latest start
  (32 cycles after the earliest, plus stall cycles) is a bound that the checkers assert in every
  test, not one derived for all traffic. A backlog of skipped references or of entries below the
  discard cutoff can exceed it. The stall while the merge holds a reference at a spill boundary does
  not show at the ports, and the stalls while all 32 pins are in use are followed only in the
  accept-all burst tests. The reconciliation bench places each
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
  `top capture_full` (seeds 1 and 2) follows the copies too. Its references arrive in one frame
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
  period is left undecided by the model. The model assumes a rejoin is decided within 16 cycles of
  the commit the bench sees.
- The top bench decides a dropped calibration claim only with a lock drop (`top calib_drop_spacing`);
  drops by choke, error or an emulator near a candidate inside the claim's spacing are not tested.
- The benches start the reset synchronizers released before the first evaluation, so that the first
  fall of `rst_ni` is an edge for every flop. A simulation start from a synchronizer already in reset
  leaves the flops behind it at their random start values until the first clock edge.
- Counter saturation is proved but no simulation reaches it, because 2^32 events take about 45 s of
  chip time and no register preloads a counter.
- Specials may go out once RUN and TRIGGER_ENABLE are set, before the first run start, as the
  specification allows.
- The planted-fault builds of `make check` compile eight top benches at once, and the check used
  about 17 GB of memory at its peak. A machine with less than 24 GB needs a smaller `MUTANT_JOBS`.
