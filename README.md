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

## Features in this release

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
  admission and the exact state at release. A reserved trigger is dropped at its slot, never moved,
  and every drop is counted with its cause.
- Special trigger generator: periodic streams A and B, a pseudo-random stream, calibration with its
  pre-pulse, spill start and stop from the inputs or the internal spill generator, scaler readout and
  choke and error announcements, placed in free slots that keep the spacing on both sides.
- APB4 register port. Decision settings are double-buffered and a COMMIT while running applies at the
  next spill start, the real-time settings in that cycle and the decision path at the first reference
  at or after it. Saturating counters latch into a statistics bank at spill end and at run start, with
  ready and overwritten flags, and flushed triggers count into the bank of the run that ended. Link,
  record, strobe and special counters fall on the side of the latch given by the cycle of the event at
  the ports.
- Local build (`sgt_local`) with eight links and one outbound link: a 64-entry queue, the inbound
  framing with CRC-32, heartbeats after at most 32 idle cycles, and a watermark that never passes a
  coincidence still to be sent.

## Running the checks

The test command is

```
make check
```

It runs `lint` (Verilator `-Wall` and slang on both builds), `elab` (Yosys reads each build and
fails on latches, loops, undriven or multiply driven nets) and `formal` (SymbiYosys proofs of the
horizon, the source FIFO, the outbound link and the statistics counter, `dv/formal/`) beside the
bench builds. Then `test` runs every line of `dv/tests.list` in parallel on every core, on benches
built once with Verilator line and user coverage, and `coverage` reports the line and branch coverage
of `rtl/*.sv` from that run (merged with `verilator_coverage`, counted by `lcov`, 90% each, with the
exclusions of `dv/coverage/exclusions.txt`) and the test plan's cover points of
`dv/coverage/cover_points.txt`. The planted faults of the units whose tests pass (`dv/mutants/`) run
from the start at the lowest priority. The check ends with `check: N passed, N failed`, and
`build/check.log` gives the wall time of each phase. `JOBS` limits the cores. The tools are
Verilator 5, slang, Yosys with read_slang, SymbiYosys with yices and bitwuzla, g++, zlib, ccache and
lcov.

Outside the check, `make long` runs `dv/tests_long.list` (the efficiency sweep at hw = 768, about 20
minutes; the same sweep at hw = 64 is in the check), `make synth` (or `make synth SYNTH_BUILD=local`)
synthesizes a build with the IHP macros in the OpenROAD flow and times it at the slow corner,
`make unit_sta UNIT=<module>` maps and times one unit alone, `make pnr` lays the design out unit by
unit (`doc/design/layout.rst`), `bash syn/gate_sim.sh <unit>` runs the gate-level reset check of a
unit's netlist in Icarus, and `make model` runs the Murphi model of the watermark protocol (rumur).

## Measured results

| Figure | Target | Measured | Make target |
|---|---|---|---|
| Strobes at reference time + L, L = 192, 16 sources at 10 MHz, time-stamp skews to +-50 us | every strobe | every strobe, no late outcome | `make test` (`top latency_192`) |
| The same at L = 9,600, and with arrival skews to 50 us | every strobe | every strobe, no late outcome | `make test` (`top latency_9600`, `top latency_9600_arrival`) |
| Smallest L with no late outcome at zero arrival skew | <= 192 cycles | 74 cycles | `make test` (`top min_latency`) |
| Bursts of 64 on top of the load, L = 9,600 | no overflow, no late outcome | 0 overflow, 0 late | `make test` (`top bursts_9600`) |
| Bursts of 64 at the link's rate, L = 192 | no overflow, no late outcome | 0 overflow, 0 late of 14,372 references | `make test` (`top bursts_link_rate`) |
| Bursts of 64 one per cycle, no two in flight on one link, L = 192 | no overflow, no late outcome | 0 overflow, 0 late of 14,369 references | `make test` (`top bursts_apart`) |
| Bursts of 64 one per cycle, L = 192, 3 of 59 bursts overlapping on one link | no overflow, no late outcome | 0 overflow, 88 late of 14,577 references | `make test` (`top bursts`, known issue) |
| Bursts of 64 at one time stamp, L = 192 | no overflow, no late outcome | 0 overflow, 208 late of 14,396 references | `make test` (`top bursts_equal`, known issue) |
| Watermark lag of a 64-primitive burst, worst (link rate, one per cycle, one time stamp) | | 81, 145, 166 cycles | `make test` (`frontend burst_lag`) |
| Coincidence efficiency, plateau | > 0.999 | 1.000 | `make test` (`top efficiency`) |
| Coincidence efficiency, edge width | <= 1 fine step | 1 fine step | `make test` (`top efficiency`) |
| The same with two late sources, hw = 64 and hw = 768 | > 0.999, <= 1 fine step | 1.000, 1 fine step | `make test` (`top efficiency_late`), `make long` (`top efficiency_late_768`) |
| Backlog drain after a horizon hold | about 1 reference per cycle | 1.000 per cycle | `make test` (`decision backlog`) |
| Random special stream, firings in 2^21 cycles at RANDOM_THRESHOLD = 2^26 | 32,768 +- 5 sigma | 32,806 | `make test` (`special random_rate`) |
| Local outbound watermark lag, worst, under load with input faults | below the Central's LATE_TIMEOUT | 356 cycles | `make test` (`chain chain_load`) |
| Counter reconciliation under choke, errors, autochoke, emulators near overflow, the lock, record stalls and a run start, L = 192 and 9,600 | raw = prescaled + accepted + every dead cause, per condition, as the model | equal for every condition and cause, live and banked | `make test` (`top reconcile_192`, `top reconcile_9600`) |
| Formal proofs | all pass | 10 of 10 (6 unbounded, 2 bounded at 12 cycles, 2 covers) | `make formal` |
| Statistics counter saturation at 2^32 - 1 | never wraps | proved unbounded at full width | `make formal` (`stats_counter_saturation`) |
| Line coverage of `rtl/*.sv` | >= 90% | 99.7% (2,854 of 2,863) | `make check` (coverage phase) |
| Branch coverage of `rtl/*.sv` | >= 90% | 96.8% (1,875 of 1,937) | `make check` (coverage phase) |
| Test-plan cover points | all hit | 46 of 46 | `make check` (coverage phase) |
| Central build size after synthesis, this RTL | | 2,242,438 cells, 32.18 mm2, 42 SRAM macros (10 x 1024x64, 32 x 512x64) | `make synth` |
| Central build size after synthesis, RTL before the merge's registered settings | | 2,248,210 cells, 32.15 mm2, 42 SRAM macros | `make synth` |
| Worst setup slack of the same netlist at the slow corner, after buffering, zero wire load, ideal clock | >= 0 ns | -1.646 ns (tns -8,419 ns), 13 of 15 units met | `make synth` (timing step `syn/sta.sh`) |
| Worst setup slack of each unit mapped and timed alone, 2 ns port delays, slow corner | >= 0 ns | every unit met, tightest `sgt_merge` +0.495 ns, `sgt_sched` +2.464, `sgt_record` +2.741, `sgt_stats` +3.023, `sgt_special` +3.276, `sgt_skew_fifo` +3.594 | `make unit_sta UNIT=<module>` |
| Layout of `sgt_dist`, `sgt_special`, `sgt_link_rx` (144, 5,106 and 7,821 cells): routed, router DRC, setup and hold slack at slow and fast corners | all routed, 0, >= 0 ns | all routed, 0; setup 7.157 / 7.807, 1.176 / 5.479, 3.242 / 5.327 ns; hold 0.253 / 0.232, 0.257 / 0.165, 0.266 / 0.148 ns | `make pnr PNR_UNITS=<unit>` |
| Control outputs known after reset from X, gate level (Icarus, IHP cell models) | all known | all known in the synthesized netlists of `sgt_dist`, `sgt_special`, `sgt_link_rx` and the routed netlists of the last two | `bash syn/gate_sim.sh <unit>` |
| Planted faults in the check (55 rows) | every row killed, at most 2 waived | 53 killed, 2 waived | `make check` (`make mutants`) |

## Known issues

- The burst target is missed at L = 192 for two burst shapes after a second design attempt. A burst
  at the link's own rate, and a burst of one primitive per cycle while no second burst is in flight on
  the same link, pass with no late outcome (`top bursts_link_rate`, `top bursts_apart`). With two
  bursts in flight on one link the 128 primitives need at least 296 cycles of link time, beyond what
  L = 192 allows, and 88 of 14,577 references die late (`top bursts`). With 64 primitives at one time
  stamp the watermark passes them about 166 cycles after their time (148 at the link's floor) and the
  merge then starts one reference per cycle, so the last is admitted about 236 cycles after its time
  and 208 of 14,396 references die late (`top bursts_equal`). No overflow occurs, and both pass at
  L = 9,600. The cycles the design adds beyond the link's own time are listed in
  `doc/design/link_rx.rst`.
- The LATE_TIMEOUT floor of 192 cycles covers one 64-primitive burst in flight (at most 166 cycles of
  watermark lag measured). A source that can have two bursts in flight needs a larger timeout.
- The synthesized Central build misses the slow-corner timing on the RTL before the last timing fix:
  -1.646 ns after buffering with zero wire load (`make synth`), every failing path from the
  combinational `cfg_half_width_max` select of `sgt_ctrl` through the merge's settings compare into the
  merge and the source FIFO heads. The select is now a register and the merge works from registered
  copies of its settings, and every unit timed alone has positive slack (`make unit_sta`). The full
  build of this RTL has been synthesized, but its timing step did not finish before this release. With the library's default wire load the merge,
  the source FIFO, the record builder, the scheduler and the throttle were short on the earlier
  netlist (-3.38, -5.69, -1.31, -0.46 and -0.29 ns). Hold and the fast corner of the full build are
  not timed, and the Local build has not been synthesized.
- `make pnr` does not pass. Three units are laid out and pass at both corners. `sgt_skew_fifo`
  (with its two SRAM macros, whose power grid was built) and `sgt_throttle` were started and had not
  left detailed routing, with open router violations, at the time of this release. The other units of
  `syn/pnr_units.txt` have not been run. The coincidence engine, the statistics unit, the horizon and the whole builds are not
  laid out, because at about 30,000 cells an hour they would take hours to days. No synthesized
  netlist has run a top-level test, and the gate-level reset check has run on unit netlists only.
- The Central build is large: the coincidence engine is about a quarter of the 2.2 million cells, and
  the statistics bank costs about 31,000 flops (a live and a bank copy of each counter with its own
  saturating adder).
- The interface gives no bound on the cycles from a reference's window coverage to its admission, so
  the reconciliation bench allows a 64-cycle admission window of its own and leaves the emulator state
  of about 4,000 admissions per run to be decided by the strobes. The formal proofs of the FIFO
  entries and of the outbound heartbeat bounds are bounded at 12 cycles, and the scheduler's last-slot
  age is checked by assertions, not proved (`doc/verification.rst`).
- Counter saturation is proved but no simulation reaches it, because 2^32 events take about 45 s of
  chip time and no register preloads a counter.
- The settings switch at a spill boundary waits for the merge frontier, so it never happens while every
  enabled source is silent and late.
- Specials may go out once RUN and TRIGGER_ENABLE are set, before the first run start, as the
  specification allows. The emulator depth bound holds only while the buffered events share one
  readout time.
- `make check` took 43 min 47 s in a clean clone on 8 cores while a synthesis and two layouts shared
  the machine, past the 30-minute aim. Lint, elab, formal, test and coverage took 14 min 52 s of it,
  past the 10-minute aim: the coverage build runs the tests about 1.5 to 1.9 times slower, and the
  efficiency test alone takes 335 s. The planted faults took the rest, each rebuilding its bench
  with one compiler job, and ccache misses the large generated files that a change in an inlined
  module alters.
