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
  ready and overwritten flags, and flushed triggers count into the bank of the run that ended.
- Local build (`sgt_local`) with eight links and one outbound link: a 64-entry queue, the inbound
  framing with CRC-32, heartbeats after at most 32 idle cycles, and a watermark that never passes a
  coincidence still to be sent.

## Running the checks

The test command is

```
make check
```

It runs `lint` (Verilator `-Wall` and slang on both builds), `elab` (Yosys reads each build and
fails on latches, loops, undriven or multiply driven nets), `formal` (SymbiYosys proofs of the
horizon, the source FIFO and the outbound link, `dv/formal/`), `test` (every line of `dv/tests.list`,
benches built once and tests run in parallel on every core) and, beside them, the planted faults of
the units whose tests pass (`dv/mutants/`). It ends with `check: N passed, N failed`. `JOBS` limits
the cores. The tools are Verilator 5, slang, Yosys with read_slang, SymbiYosys with yices and
bitwuzla, g++, zlib and ccache.

Outside the check, `make long` runs `dv/tests_long.list` (the efficiency sweep at hw = 768, about 20
minutes; the same sweep at hw = 64 is in the check), `make synth` (or `make synth SYNTH_BUILD=local`)
synthesizes a build with the IHP macros in the OpenROAD flow and times it at the slow corner, and
`make model` runs the Murphi model of the watermark protocol (rumur).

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
| Formal proofs | all pass | 9 of 9 (5 unbounded, 2 bounded at 12 cycles, 2 covers) | `make formal` |
| Central build size after synthesis, RTL before the throttle was merged | | 2,215,835 cells, 31.96 mm2, 42 SRAM macros (10 x 1024x64, 32 x 512x64) | `make synth` |
| Worst setup slack of the same netlist at the slow corner, after buffering, zero wire load, ideal clock | >= 0 ns | -1.661 ns (tns -8,536 ns), 12 of 14 units met | `make synth` (timing step `syn/sta.sh`) |
| Planted faults in the check (55 drawn, 4 throttle rows not yet in the check) | every row killed, at most 2 waived | 49 killed, 2 waived of 51 | `make mutants` |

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
- Counter reconciliation under choke and backpressure, the proof of the throttle, does not pass yet.
  `top reconcile_192` runs to its end and raw equals the sum of outcomes for every condition, but one
  condition shows 20 spacing deaths where the bench allows 9 to 18. `top reconcile_9600` and
  `top settings_pending` see a candidate that the bench's emulator bounds admit get no strobe. Earlier
  mismatches of these tests were traced to the bench and corrected; these three are not yet decided.
- `top specials_load_192` (every special type at once under load) reads 3,185 committed primitives on
  one source where the model counts 3,183 since the last spill end: two commits within ten cycles of
  the spill end are counted on different sides of the latch. Not yet decided.
- The slow-corner timing of the synthesized Central build is not met: -1.661 ns after buffering with
  zero wire load (`make synth`, run on the RTL before the throttle was merged; the throttle, special
  generator and outbound link were timed alone with `syn/unit_sta.sh` and have positive slack). Every failing path starts at the combinational
  `cfg_half_width_max` select of `sgt_ctrl` and ends in the merge or the source FIFO heads. Registering
  it is the planned fix and has not been made. With the library's default wire load the merge and the
  source FIFO are 3.5 and 5.7 ns short, and the record builder has 0.19 ns left. Hold, the fast corner
  and `make pnr` have not been run, and the Local build has not been synthesized.
- The Central build is large: the coincidence engine is about a quarter of the 2.2 million cells, and
  the statistics bank costs about 31,000 flops (a live and a bank copy of each counter with its own
  saturating adder).
- No coverage run exists. The formal proofs of the FIFO entries and of the outbound heartbeat bounds
  are bounded at 12 cycles, and the scheduler's last-strobe age is not proved (`doc/verification.rst`).
- Counter saturation is specified and built but not tested, because 2^32 events take about 45 s of
  chip time and no register preloads a counter.
- The settings switch at a spill boundary waits for the merge frontier, so it never happens while every
  enabled source is silent and late.
- Specials may go out once RUN and TRIGGER_ENABLE are set, before the first run start, as the
  specification allows. The emulator depth bound holds only while the buffered events share one
  readout time.
- `rtl/sgt_ctrl.sv` has about 745 lines and is not yet split at the 600-line guideline.
- The four planted faults of the throttle (m51 to m54) are not in the check yet. One of them names
  `top reconcile_192`, which fails on the unchanged RTL, so its kill would not count.
- `make check` took 24 minutes on 8 cores in a clean clone. Lint, elab, formal and test took about 22
  of them, past the 10-minute aim, because the planted-fault builds share the cores from the start.
