Condition evaluator
===================

The condition evaluator (``sgt_cond``) matches the 64 flags of a reference against 16 conditions,
advances the prescalers of the matched conditions and decides whether the reference ends here or goes to
the scheduler as a candidate. It takes one reference per cycle in a single register stage, so its
outputs follow the input by one cycle. Matching, prescaling and the outcome all work on the registered
outputs of the coincidence engine, and every setting is sampled in the cycle the reference is at the
input.

Matching
--------

Each condition c has an enable (``cfg_cond_enable_i[c]``) and a 2-bit code per flag f in
``cfg_codes_i[c][2f+1:2f]``.

======  ========  ==================================
Code    Meaning   Requirement on flag f
======  ========  ==================================
0       ignore    none
1       require   flag set
2       veto      flag clear
3       ignore    none
======  ========  ==================================

Condition c matches when it is enabled and every requirement holds. A condition whose codes are all
ignore matches every reference. The decode gives a require mask and a veto mask of 64 bits per
condition, and the match is a 128-input reduction of the masked flags.

Prescalers
----------

Each condition has a 24-bit counter. A match adds one to it, and when the new count reaches N
(``cfg_prescale_i[c]``, where 0 acts as 1) the match passes and the counter restarts at 0. With N = 3 the
third, sixth and later multiples pass, and with N = 1 every match passes. A count at or above N passes,
so lowering N without a clear lets the next match pass.

A pulse on ``cfg_prescale_clear_i[c]`` clears the counter of condition c, and ``run_start_i`` clears all
of them. The clear acts before a match in the same cycle, so that match counts as the first after the
clear. Prescalers advance in the same way when triggers are inhibited.

Outcome
-------

The matched vector holds every matched condition, and the accepted vector holds the matched conditions
whose prescaler passed. Accepted is therefore a subset of matched.

===============  =============================================  ================================
Outcome          Condition                                      Outputs
===============  =============================================  ================================
no match         matched is zero                                resolve and outcome
prescaled        matched is nonzero, accepted is zero           resolve and outcome
inhibit          accepted is nonzero, trigger enable is low     resolve and outcome
candidate        accepted is nonzero, trigger enable is high    ``cond_sched_valid_o``
===============  =============================================  ================================

A reference that ends here pulses ``cond_merge_resolve_o`` with its tag, which releases its pins in the
merge, and ``cond_ctrl_outcome_valid_o`` with the outcome code and the matched and accepted vectors for
the counters. A candidate pulses only ``cond_sched_valid_o``. Its ``candidate_t`` carries the reference
time, tag, matched and accepted vectors, the late, incomplete and truncated masks and the ranges, with
the spare bit 0. The scheduler reports its outcome later. ``cfg_trigger_enable_i`` is expected to be low whenever
the run is not active, since the evaluator has no separate run input.

The matched, accepted and tag outputs for the control and merge ports are taken from the candidate
register, so they hold their last value while the valid bits are low.

Run start
---------

A run start clears every prescaler. References that arrive at the input in the run-start cycle or in the
three cycles after it are dropped with no output at all. These were started before the run start (in
the merge output register or in the two coincidence stages), and their pins and counters belong to the
old run. The first reference of a new run cannot arrive that early, because the source FIFOs are empty
after a run start and a frame takes more than four cycles to commit. The merge must not present a
reference started before a run start later than the cycle after it.

Ports
-----

=============================  =====  ====================  ===============================================
Port                           Dir    Type                  Meaning
=============================  =====  ====================  ===============================================
``run_start_i``                in     1                     run start, clears the prescalers
``cfg_trigger_enable_i``       in     1                     triggers enabled and run active
``cfg_cond_enable_i``          in     16                    condition enables
``cfg_prescale_i``             in     24 bits per cond.     prescale N (0 acts as 1)
``cfg_prescale_clear_i``       in     16                    one-cycle clear per condition
``cfg_codes_i``                in     128 bits per cond.    2-bit code per flag
``coinc_cond_*``               in                           reference and results of the coincidence engine
``cond_sched_valid_o``         out    1                     candidate valid
``cond_sched_cand_o``          out    ``candidate_t``       candidate
``cond_merge_resolve_o``       out    1                     reference ends here, release pins
``cond_merge_resolve_tag_o``   out    ``pin_tag_t``         tag to release
``cond_ctrl_outcome_valid_o``  out    1                     outcome valid (same cycle as resolve)
``cond_ctrl_outcome_o``        out    ``outcome_e``         no match, prescaled or inhibit
``cond_ctrl_matched_o``        out    16                    matched conditions
``cond_ctrl_accepted_o``       out    16                    conditions that passed their prescaler
=============================  =====  ====================  ===============================================

Assertions
----------

``sgt_cond_checker`` is bound to the evaluator. Every reference outside the run-start drop window leaves
exactly one of a candidate or a resolve one cycle later, and nothing else leaves. The outcome valid
equals the resolve, and the tag, time and masks of the result equal those of the input. The matched
vector is recomputed from the flags and codes and compared. Accepted is a subset of matched, a candidate
has a nonzero accepted vector and was made with triggers enabled, and each outcome code agrees with the
matched and accepted vectors and the trigger enable.
