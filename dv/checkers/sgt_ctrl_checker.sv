// Bound assertions for the register port, commit and the decision switch at the spill boundary.
module sgt_ctrl_checker
  import sgt_pkg::*;
#(
    parameter  int unsigned NUM_SOURCES  = 16,
    localparam int unsigned SOURCE_CFG_W = 1 + COUNT_W + HALF_WIDTH_W + 2 * PAYLOAD_W + CYCLES_W,
    localparam int unsigned COND_CFG_W   = 1 + PRESCALE_W + 2 * NUM_FLAGS,
    localparam int unsigned GLOBAL_CFG_W = LATENCY_W + SPACING_W + 2 * (RECORD_ADDR_W + 1)
) (
    input logic                         clk_i,
    input logic                         rst_ni,
    // APB4
    input logic                         psel_i,
    input logic                         penable_i,
    input logic                         pready_o,
    input logic                         pslverr_o,
    // register decode inside sgt_ctrl
    input logic    [              15:0] apb_addr_q,
    input logic                         decode_write,
    input logic                         decode_error,
    input logic                         commit_now,
    input logic                         run_q,
    input logic                         commit_pending_q,
    input logic                         boundary_valid_q,
    input logic                         boundary_window,
    input logic                         apply_all,
    input logic                         realtime_apply,
    input logic                         decision_apply,
    input logic    [  SOURCE_CFG_W-1:0] source_shadow_q   [   NUM_SOURCES],
    input logic    [  SOURCE_CFG_W-1:0] source_active_q   [   NUM_SOURCES],
    input logic    [    COND_CFG_W-1:0] cond_shadow_q     [NUM_CONDITIONS],
    input logic    [    COND_CFG_W-1:0] cond_active_q     [NUM_CONDITIONS],
    input logic    [  GLOBAL_CFG_W-1:0] global_shadow_q,
    input logic    [  GLOBAL_CFG_W-1:0] global_active_q,
    // decision pipeline of sgt_core
    input logic                         run_start,
    input coarse_t                      now,
    input coarse_t                      now_next,
    input logic                         merge_coinc_valid,
    input logic                         cond_sched_valid,
    input logic                         cond_merge_resolve,
    input logic    [   NUM_SOURCES-1:0] cfg_enable,
    input logic    [NUM_CONDITIONS-1:0] cfg_cond_enable,
    input logic    [     LATENCY_W-1:0] cfg_latency,
    input logic    [     SPACING_W-1:0] cfg_spacing
);

  localparam int unsigned INFLIGHT_W = 8;

  default clocking cb @(posedge clk_i);
  endclocking

  /* verilator lint_off SYNCASYNCNET */  // assertions sample the asynchronous reset as a disable
  default disable iff (!rst_ni);
  /* verilator lint_on SYNCASYNCNET */

  // COARSE COUNTER
  // Copies of now are registers of its next value, so they equal now in every cycle.
  assert_now_follows_next :
  assert property (1'b1 |=> now == $past(now_next))
  else $error("now %0d is not the next value %0d of the cycle before", now, $past(now_next));

  // APB HANDSHAKE
  logic access_first;

  assign access_first = psel_i && penable_i && !$past(penable_i);

  assert_pready_one_cycle :
  assert property (pready_o |=> !pready_o)
  else $error("PREADY high for more than one cycle");

  assert_pslverr_with_pready :
  assert property (pslverr_o |-> pready_o)
  else $error("PSLVERR without PREADY");

  assert_pready_third_cycle :
  assert property (access_first |-> !pready_o ##1 !pready_o ##1 pready_o)
  else $error("PREADY not in the third cycle of the access phase");

  assert_pready_in_access :
  assert property (pready_o |-> psel_i && penable_i)
  else $error("PREADY outside an access phase");

  // COMMIT WHILE STOPPED
  logic commit_stopped;
  logic sets_equal;

  assign commit_stopped = decode_write && !decode_error && commit_now && !run_q;

  always_comb begin
    sets_equal = global_shadow_q == global_active_q;
    for (int s = 0; s < NUM_SOURCES; s++) begin
      sets_equal &= source_shadow_q[s] == source_active_q[s];
    end
    for (int c = 0; c < NUM_CONDITIONS; c++) begin
      sets_equal &= cond_shadow_q[c] == cond_active_q[c];
    end
  end

  assert_commit_stopped_applies :
  assert property (commit_stopped |-> realtime_apply && decision_apply)
  else $error("COMMIT while stopped did not apply both sets");

  assert_commit_stopped_settles :
  assert property (commit_stopped |=> sets_equal && !commit_pending_q && !boundary_valid_q)
  else $error("active set differs from the shadow set after a COMMIT while stopped");

  // BOUNDARY WINDOW
  // Decision shadows: LATENCY to RECORD_MARKS, source words 1 to 3, conditions, throttle and special.
  logic        decision_address;
  logic [15:0] source_offset;

  assign source_offset = apb_addr_q - 16'h100;
  assign decision_address = (apb_addr_q >= 16'h040 && apb_addr_q <= 16'h048) ||
      (apb_addr_q >= 16'h100 && apb_addr_q < 16'h100 + 16'(16 * NUM_SOURCES) &&
       source_offset[3:2] != 2'd0) ||
      (apb_addr_q >= 16'h200 && apb_addr_q < 16'h400) ||
      (apb_addr_q >= 16'h400 && apb_addr_q < 16'h4C0);

  assert_no_shadow_write_in_window :
  assert property (decode_write && boundary_window && decision_address |-> decode_error)
  else $error("shadow write of %h accepted in the boundary window", apb_addr_q);

  assert_window_only_running :
  assert property (boundary_valid_q |-> run_q || apply_all)
  else $error("boundary open while the run is stopped");

  // DECISION PIPELINE
  // References are counted from merge start to their condition outcome, and a candidate is
  // admitted in the cycle after it. A reference that meets a run start is dropped without outcome.
  logic [INFLIGHT_W-1:0] inflight_q;
  logic                  inflight_up;
  logic                  inflight_down;
  logic                  boundary_switch;

  assign inflight_up = merge_coinc_valid && !run_start;
  assign inflight_down = (cond_sched_valid || cond_merge_resolve) && !run_start;
  assign boundary_switch = decision_apply && !apply_all && !run_start;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      inflight_q <= '0;
    end else if (run_start) begin
      inflight_q <= '0;
    end else begin
      inflight_q <= inflight_q + INFLIGHT_W'(inflight_up) - INFLIGHT_W'(inflight_down);
    end
  end

  assert_outcome_after_start :
  assert property (inflight_down |-> inflight_q != '0 || inflight_up)
  else $error("condition outcome without a reference in flight");

  assert_switch_with_empty_pipeline :
  assert property (boundary_switch |-> inflight_q == '0 && !merge_coinc_valid && !cond_sched_valid)
  else
    $error(
        "decision set switched with %0d references between merge start and admission", inflight_q
    );

  assert_active_stable_in_flight :
  assert property (inflight_q != '0 && !apply_all && !run_start |=> $stable(
      cfg_enable
  ) && $stable(
      cfg_cond_enable
  ) && $stable(
      cfg_latency
  ) && $stable(
      cfg_spacing
  ))
  else $error("active decision setting changed with a reference in flight");

  // COVER POINTS
  cover_commit_at_spill_start :
  cover property (realtime_apply && !apply_all);

  cover_decision_switch :
  cover property (boundary_switch);

  cover_write_refused_in_window :
  cover property (decode_write && boundary_window && decision_address);

endmodule

bind sgt_core sgt_ctrl_checker #(
    .NUM_SOURCES(NUM_SOURCES)
) u_ctrl_checker (
    .clk_i             (clk_i),
    .rst_ni            (rst_n),
    .psel_i            (psel_i),
    .penable_i         (penable_i),
    .pready_o          (pready_o),
    .pslverr_o         (pslverr_o),
    .apb_addr_q        (u_ctrl.apb_addr_q),
    .decode_write      (u_ctrl.decode_write),
    .decode_error      (u_ctrl.decode_error),
    .commit_now        (u_ctrl.commit_now),
    .run_q             (u_ctrl.run_q),
    .commit_pending_q  (u_ctrl.commit_pending_q),
    .boundary_valid_q  (u_ctrl.boundary_valid_q),
    .boundary_window   (u_ctrl.boundary_window),
    .apply_all         (u_ctrl.apply_all),
    .realtime_apply    (u_ctrl.realtime_apply),
    .decision_apply    (u_ctrl.decision_apply),
    .source_shadow_q   (u_ctrl.u_decision.source_shadow_q),
    .source_active_q   (u_ctrl.u_decision.source_active_q),
    .cond_shadow_q     (u_ctrl.u_decision.cond_shadow_q),
    .cond_active_q     (u_ctrl.u_decision.cond_active_q),
    .global_shadow_q   (u_ctrl.global_shadow_q),
    .global_active_q   (u_ctrl.global_active_q),
    .run_start         (run_start),
    .now               (now),
    .now_next          (now_next),
    .merge_coinc_valid (merge_coinc_valid),
    .cond_sched_valid  (cond_sched_valid),
    .cond_merge_resolve(cond_merge_resolve),
    .cfg_enable        (cfg_enable),
    .cfg_cond_enable   (cfg_cond_enable),
    .cfg_latency       (cfg_latency),
    .cfg_spacing       (cfg_spacing)
);
