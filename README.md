# Suir-GT

Suir-GT is a global trigger processor for fixed-target experiments, written as synthesizable
SystemVerilog for a trigger-and-timing ASIC on IHP SG13G2. It runs on one 96 MHz clock. Sixteen
sources send time-stamped primitives on framed links. The block removes each source's time-stamp
offset, waits until every enabled source has covered a reference primitive's coincidence window,
evaluates sixteen conditions on the window contents and reserves a strobe at reference coarse time + L.
Each accepted trigger leaves as a strobe exact to the cycle, a frame on four distribution lanes and a
record on AXI4-Stream.

```
 link[s] -> sgt_link_rx[s] -> sgt_skew_fifo[s] --watermarks--> sgt_horizon
                                   |                               |
                                   v                               v
                    sgt_merge (windows, references, discard, hold pins)
                                   |
                              sgt_coinc -> sgt_cond -> sgt_sched -> sgt_dist -> strobe, lanes
                                                           |
                                   source FIFOs --------> sgt_record -> AXI4-Stream
 APB4 <-> sgt_ctrl, sgt_stats (registers, coarse counter, run start, counters)
```

The specification of the ports, framing, record format and registers is `doc/interface.rst`. The
unit notes are in `doc/design/`, the design review table in `doc/design_review.rst`, and software
sees the block through `sw/sgt_regs.h`.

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
- APB4 register port with static and decision settings and live counters.

## Running the checks

The test command is

```
make check
```

It runs `lint` (Verilator `-Wall` and slang on the Central build), `elab` (Yosys reads the whole
design and fails on latches, loops, undriven or multiply driven nets), `test` (every line of
`dv/tests.list`) and the planted faults of the units whose tests pass (`dv/mutants/`), and ends with
`check: N passed, N failed`. The tools are Verilator 5, slang, Yosys with read_slang, g++ and zlib.
`make synth` synthesizes the Central build with the IHP macros in the OpenROAD flow and times it at
the slow corner. `make model` runs the Murphi model of the watermark protocol (rumur, outside CI).

## Measured results

| Figure | Target | Measured | Make target |
|---|---|---|---|
| Strobes at reference time + L, L = 192, 16 sources at 10 MHz, time-stamp skews to +-50 us | every strobe | every strobe, no late outcome | `make test` (`top latency_192`) |
| The same at L = 9,600, and with arrival skews to 50 us | every strobe | every strobe, no late outcome | `make test` (`top latency_9600`, `top latency_9600_arrival`) |
| Smallest L with no late outcome at zero arrival skew | <= 192 cycles | 71 cycles | `make test` (`top min_latency`) |
| Bursts of 64 on top of the load, L = 9,600 | no overflow, no late outcome | 0 overflow, 0 late | `make test` (`top bursts_9600`) |
| Bursts of 64 on top of the load, L = 192, one per cycle | no overflow, no late outcome | 0 overflow, 48 late of 14,489 references | `make test` (`top bursts`, known issue) |
| Bursts of 64 on top of the load, L = 192, one time stamp | no overflow, no late outcome | 0 overflow, 160 late of 14,387 references | `make test` (`top bursts_equal`, known issue) |
| Coincidence efficiency, plateau | > 0.999 | 1.000 | `make test` (`top efficiency`) |
| Coincidence efficiency, edge width | <= 1 fine step | 1 fine step | `make test` (`top efficiency`) |
| Backlog drain after a horizon hold | about 1 reference per cycle | 1.000 per cycle | `make test` (`decision backlog`) |
| Planted faults killed | 30 drawn, at most 2 waived | 29 killed, 1 waived | `make mutants` |

## Known issues

- The throttle (choke and error inputs, autochoke, emulators, event-builder lock) is not built. Its
  release checks are tied off, and `choke_i`, `error_i` and `eb_release_i` are unused.
- The special trigger generator (periodic, random, calibration, spill, scaler, choke and error
  announcements) is not built. `calib_pulse_o` is tied low and the spill inputs are unused.
- The LATE_TIMEOUT floor of 192 cycles is below the watermark lag of up to 237 cycles measured with
  64-primitive bursts on top of the 10 MHz load (`top bursts`), so a source that sends such bursts
  needs a larger timeout than the floor.
- A COMMIT while the run is active stays pending, because the spill-boundary switch is not built.
  Settings change only with the run stopped.
- Statistics banks, their ready flag and the latched spill counters are not built. Counters are live
  and clear at run start.
- Admitted triggers flushed by a run start are not counted as cause flush, so the per-condition sums
  miss them after a run start with reservations pending.
- The Local build and its outbound link are not built.
- The burst target is missed at L = 192 (`top bursts`, `top bursts_equal`). A link carries at most 14
  primitives in a 32-word frame, so a 64-primitive burst on top of the 10 MHz load holds its source's
  watermark back by up to 226 cycles (237 when the 64 share one time stamp). References near a burst
  then die late. The same load passes at L = 9,600. Only one design attempt was made at this target.
- `make synth` has not produced a netlist yet, so there is no timing figure for the full-size Central
  build. With flat mapping ABC ran for more than 45 minutes without finishing. With units mapped one
  by one (the setting in `syn/config.mk` now) each merge window instance took about 12 minutes, and
  the run was stopped after about an hour. The stage budgets of the units are argued in their notes,
  not measured.
- No formal proofs and no coverage run exist yet.
