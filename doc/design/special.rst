Special trigger generator
=========================

The special trigger generator (``sgt_special``) turns spill edges, periodic and random streams,
commands, period ticks and the choke and error state into requests for special triggers. It keeps one
pending request per type and offers the highest one to the scheduler, which finds the free slot, sends
the strobe and keeps the release log. For calibration it also claims a future slot through the
scheduler and fires the pre-pulse ``calib_pulse_o``. The unit has three files:

- ``sgt_special_spill`` synchronizes the spill inputs, detects their edges, runs the internal spill
  generator and holds the spill state.
- ``sgt_special_streams`` holds the periodic streams A and B, the random generator and the CALIB_PERIOD
  and SCALER_PERIOD tick counters. Each source leaves as a registered one-cycle firing.
- ``sgt_special`` holds the pending set, the merge and suppress counts, the announcements, the priority
  and the calibration in flight.

Ports
-----

=================================  =====  ====================================================================
Port                               Dir    Meaning
=================================  =====  ====================================================================
``spill_start_i``                  in     accelerator spill start pulse, asynchronous
``spill_stop_i``                   in     accelerator spill stop pulse, asynchronous
``cfg_*_i``                        in     active settings from ``sgt_ctrl``
``ctrl_calibrate_i``               in     CALIBRATE command pulse
``ctrl_scaler_i``                  in     SCALER command pulse
``throttle_special_choke_i``       in     OR of the enabled, synchronized detector chokes
``throttle_special_error_i``       in     OR of the enabled, synchronized detector errors
``special_sched_req_o``            out    highest pending non-calibration request that is allowed
``special_sched_type_o``           out    its trigger type
``sched_special_place_i``          in     the offered request was placed in this cycle
``special_sched_calib_req_o``      out    a calibration is pending, allowed and next in priority
``sched_special_calib_claim_i``    in     the scheduler claimed slot C in this cycle
``sched_special_calib_slot_i``     in     slot C, sampled with the claim
``sched_special_calib_busy_i``     in     the claim is not yet released or dropped (high from the next cycle)
``calib_pulse_o``                  out    pre-pulse, one cycle, at now = C - CALIB_OFFSET
``special_ctrl_spill_start_o``     out    spill start pulse for ``sgt_ctrl``
``special_ctrl_spill_stop_o``      out    spill stop pulse for ``sgt_ctrl``
``special_ctrl_spill_active_o``    out    spill state (STATUS[2])
``special_stats_merged_o``         out    merge pulses, bit t for type code t (several bits may be set)
``special_stats_suppressed_o``     out    suppress pulses, bit t for type code t
=================================  =====  ====================================================================

The request outputs come from the pending flops through a priority encoder, and the pending bit of the
offered type clears in the cycle the scheduler places it. A new request of a type in the cycle its
pending request is placed becomes the next pending request.

Pipeline
--------

=========================  ===================================================================
Source                     Cycle at which the request is pending
=========================  ===================================================================
spill input edge at t      spill pulse and STATUS[2] at t + 3, request at t + 4
internal spill position    spill pulse 1 cycle after the position, request 1 cycle later
periodic compare at e      e + 2
random compare at c        c + 2
period tick at c           c + 2
command pulse at c         c + 1
choke or error input at c  c + 1 (registered copy, compared with the announced state)
claim at c                 pulse time computed at c + 2, pulse out at now = C - CALIB_OFFSET
=========================  ===================================================================

Each stage holds about one 32-bit (40-bit for the pulse time) compare or add and a mux:

- The periodic streams compare the elapsed count with a target (START first, then the last firing cycle
  plus PERIOD) and with STOP in parallel, and add PERIOD to the elapsed count beside them. There is no
  division.
- The spill generator wraps its position on a registered SPILL_PERIOD - 1.
- The random generator moves 32 steps per cycle, an XOR network of depth about five, so that the
  states compared in neighbouring cycles share no bits. One step per cycle would make the state after a
  small value most likely smaller still, and the stream would fire in bursts.
- The calibration slot is registered at the claim, and the pulse time is computed as slot + ~offset
  (slot - offset - 1) in the next cycle. The pulse is then registered on the equality with ``now``.

The scheduler claims C at least now + CALIB_OFFSET + 8, and the pulse needs 3 cycles, so the claim
always leaves room. The scheduler sums C with the CALIB_OFFSET of the cycle before the claim, so the
unit keeps a copy of the offset one cycle old and takes it with the slot. A commit that switches the
offset at the claim then moves neither the slot nor the pulse. The checker asserts the room, and that
an armed pulse time never lies behind ``now``.

Hazards
-------

- A spill start commits decision settings in ``sgt_ctrl``. The periodic streams read START, STOP and
  PERIOD when they compare, from the cycle after the spill start pulse, so the new settings apply to
  the new spill.
- In the spill start pulse cycle the elapsed count still holds the value of the previous spill, so the
  periodic compare is held off in that cycle.
- The internal spill generator reads SPILL_PERIOD - 1 from a register, so a change of SPILL_PERIOD
  takes one cycle to reach the wrap. The registers change only while stopped or at a spill start, and a
  run start clears the position.
- The wait of periodic, random and calibration requests and the suppression of a command read
  ``throttle_special_choke_i`` and ``throttle_special_error_i`` directly, so that they follow the release
  checks of the same cycle. This puts three gates between these inputs and the request outputs, behind
  the enable AND and OR tree in ``sgt_throttle``. A stream request arrives one cycle after it fired and
  is judged by the registered copy, which holds the level of the firing cycle.

Verification
------------

The unit bench ``dv/tb/special`` drives ``sgt_special`` with a stub scheduler that grants in chosen
cycles and claims slots at a chosen distance. A cycle reference (``dv/tb/special/special_ref.h``),
written from the specification, predicts every output in every cycle. Each test adds checks of its
own against rules written out in the test (placement times of the periodic streams, the random sequence
and its mean rate within 5 sigma, the priority order, the pulse at C - CALIB_OFFSET). The checker
``sgt_special_checker`` asserts the handshakes, one pending request per type that stays until placed,
one-cycle pulses, the claim distance and the choke and error level that holds or suppresses each request.

=====================  ==========================================================================
Test                   Stimulus
=====================  ==========================================================================
each_type              every type alone, one after the other
periodic_inputs        four spills from the inputs, streams A and B, STOP inside and past a spill
periodic_internal      internal spill generator, inputs ignored, spill times and stream times
spill_toggle           spill pulses every 4 cycles, a grant every 16 cycles, merge counts
random_rate            2^21 cycles at 1/64 per cycle, exact sequence and rate within 5 sigma
merge_suppress         all sources, random grants, choke and error toggling
priority_all           every type pending with choke and error set, one grant per cycle
calib_offset           CALIB_OFFSET 0, 1, 2, 300 and 65535 at the nearest slot and 3 later
calib_merge            calibration period and commands while one is in flight
announce_collapse      choke and error toggling faster than the grants
reset_mid              reset in traffic and a command and a grant in the first cycle after it
run_start_mid          run starts in traffic, with and without choke
blocked_same_cycle     choke and error edges against a waiting request, CALIBRATE at the edges
=====================  ==========================================================================
