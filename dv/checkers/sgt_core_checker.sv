// Bound assertions for the fixed latency from merge start to admission in the Central build.
module sgt_core_checker
  import sgt_pkg::*;
(
    input logic      clk_i,
    input logic      rst_ni,
    input logic      run_start_i,
    input logic      merge_coinc_valid_i,
    input sgt_time_t merge_coinc_ref_time_i,
    input logic      cond_sched_valid_i,
    input logic      cond_merge_resolve_i,
    input sgt_time_t cond_ref_time_i,
    input logic      admission_valid_i,
    input sgt_time_t admission_ref_time_i
);

  localparam int unsigned OUTCOME_DELAY = 3;
  localparam int unsigned ADMISSION_DELAY = 4;
  localparam int unsigned RUN_GUARD = 8;

  /* verilator lint_off SYNCASYNCNET */  // assertions sample the asynchronous reset as a disable
  default clocking cb @(posedge clk_i);
  endclocking
  default disable iff (!rst_ni);
  /* verilator lint_on SYNCASYNCNET */

  // STARTS IN FLIGHT
  logic      [ADMISSION_DELAY:1] start_valid_q;
  sgt_time_t                     start_time_q  [1:ADMISSION_DELAY];
  logic      [      RUN_GUARD:1] run_start_q;
  logic                          run_near;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      start_valid_q <= '0;
      run_start_q   <= '0;
      for (int k = 1; k <= ADMISSION_DELAY; k++) begin
        start_time_q[k] <= '0;
      end
    end else begin
      start_valid_q   <= {start_valid_q[ADMISSION_DELAY-1:1], merge_coinc_valid_i};
      run_start_q     <= {run_start_q[RUN_GUARD-1:1], run_start_i};
      start_time_q[1] <= merge_coinc_ref_time_i;
      for (int k = 2; k <= ADMISSION_DELAY; k++) begin
        start_time_q[k] <= start_time_q[k-1];
      end
    end
  end

  // A run start drops the references in flight and those that reach the condition stage in the
  // next cycles, so starts near a run start are left out.
  assign run_near = run_start_i || (run_start_q != '0);

  // OUTCOME AND ADMISSION CYCLES
  a_outcome_from_start :
  assert property (cond_sched_valid_i || cond_merge_resolve_i |->
                   start_valid_q[OUTCOME_DELAY] && cond_ref_time_i == start_time_q[OUTCOME_DELAY])
  else
    $error(
        "condition outcome for %0h without a start %0d cycles earlier",
        cond_ref_time_i,
        OUTCOME_DELAY
    );

  a_outcome_at_three :
  assert property (start_valid_q[OUTCOME_DELAY] && !run_near |->
                   (cond_sched_valid_i != cond_merge_resolve_i))
  else
    $error(
        "start of %0h got no condition outcome %0d cycles later",
        start_time_q[OUTCOME_DELAY],
        OUTCOME_DELAY
    );

  a_admission_from_start :
  assert property (admission_valid_i |->
                   start_valid_q[ADMISSION_DELAY] &&
                   admission_ref_time_i == start_time_q[ADMISSION_DELAY])
  else
    $error(
        "admission of %0h without a start %0d cycles earlier", admission_ref_time_i, ADMISSION_DELAY
    );

  a_admission_at_four :
  assert property ($past(cond_sched_valid_i && !run_near) && !run_start_i |-> admission_valid_i)
  else $error("candidate %0h not admitted in the cycle after its outcome", $past(cond_ref_time_i));

  // COVER POINTS
  cover_admission_back_to_back :
  cover property (admission_valid_i [* 4]);

endmodule

bind sgt_core sgt_core_checker u_core_checker (
    .clk_i                 (clk_i),
    .rst_ni                (rst_n),
    .run_start_i           (run_start),
    .merge_coinc_valid_i   (merge_coinc_valid),
    .merge_coinc_ref_time_i(merge_coinc_ref_time),
    .cond_sched_valid_i    (cond_sched_valid),
    .cond_merge_resolve_i  (cond_merge_resolve),
    .cond_ref_time_i       (cond_sched_cand.ref_time),
    .admission_valid_i     (g_central.u_sched.admit_active),
    .admission_ref_time_i  (g_central.u_sched.cand_s1.ref_time)
);
