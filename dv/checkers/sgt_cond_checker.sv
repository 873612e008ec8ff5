// Bound assertions for the condition evaluator.
module sgt_cond_checker
  import sgt_pkg::*;
(
    input logic                            clk_i,
    input logic                            rst_ni,
    input logic                            run_start_i,
    input logic                            cfg_trigger_enable_i,
    input logic       [NUM_CONDITIONS-1:0] cfg_cond_enable_i,
    input logic       [   2*NUM_FLAGS-1:0] cfg_codes_i              [NUM_CONDITIONS],
    input logic                            coinc_cond_valid_i,
    input sgt_time_t                       coinc_cond_ref_time_i,
    input pin_tag_t                        coinc_cond_tag_i,
    input logic       [     NUM_FLAGS-1:0] coinc_cond_flags_i,
    input logic       [   MAX_SOURCES-1:0] coinc_cond_late_i,
    input logic       [   MAX_SOURCES-1:0] coinc_cond_incomplete_i,
    input logic       [   MAX_SOURCES-1:0] coinc_cond_truncated_i,
    input range_t     [   MAX_SOURCES-1:0] coinc_cond_ranges_i,
    input logic                            cond_sched_valid_o,
    input candidate_t                      cond_sched_cand_o,
    input logic                            cond_merge_resolve_o,
    input pin_tag_t                        cond_merge_resolve_tag_o,
    input logic                            cond_ctrl_outcome_valid_o,
    input outcome_e                        cond_ctrl_outcome_o,
    input logic       [NUM_CONDITIONS-1:0] cond_ctrl_matched_o,
    input logic       [NUM_CONDITIONS-1:0] cond_ctrl_accepted_o
);

  localparam int unsigned RUN_START_DROP_CYCLES = 4;

  default clocking cb @(posedge clk_i);
  endclocking

  /* verilator lint_off SYNCASYNCNET */  // assertions sample the asynchronous reset as a disable
  default disable iff (!rst_ni);
  /* verilator lint_on SYNCASYNCNET */

  // REFERENCE RESULT
  logic [NUM_CONDITIONS-1:0] expected_matched;

  always_comb begin
    for (int c = 0; c < NUM_CONDITIONS; c++) begin
      expected_matched[c] = cfg_cond_enable_i[c];
      for (int f = 0; f < NUM_FLAGS; f++) begin
        case (cond_code_e'(cfg_codes_i[c][2*f+:2]))
          CODE_REQUIRE: if (!coinc_cond_flags_i[f]) expected_matched[c] = 1'b0;
          CODE_VETO:    if (coinc_cond_flags_i[f]) expected_matched[c] = 1'b0;
          default:      ;
        endcase
      end
    end
  end

  // REFERENCES THAT MUST LEAVE
  logic [RUN_START_DROP_CYCLES-2:0] run_start_history_q;
  logic                             counted;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      run_start_history_q <= '0;
    end else begin
      run_start_history_q <= {run_start_history_q[RUN_START_DROP_CYCLES-3:0], run_start_i};
    end
  end

  assign counted = coinc_cond_valid_i && !run_start_i && run_start_history_q == '0;

  logic                           counted_q;
  logic      [NUM_CONDITIONS-1:0] expected_matched_q;
  logic                           trigger_enable_q;
  sgt_time_t                      ref_time_q;
  pin_tag_t                       tag_q;
  logic      [   MAX_SOURCES-1:0] late_q;
  logic      [   MAX_SOURCES-1:0] incomplete_q;
  logic      [   MAX_SOURCES-1:0] truncated_q;
  range_t    [   MAX_SOURCES-1:0] ranges_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      counted_q <= 1'b0;
      expected_matched_q <= '0;
      trigger_enable_q <= 1'b0;
      ref_time_q <= '0;
      tag_q <= '0;
      late_q <= '0;
      incomplete_q <= '0;
      truncated_q <= '0;
      ranges_q <= '0;
    end else begin
      counted_q <= counted;
      expected_matched_q <= expected_matched;
      trigger_enable_q <= cfg_trigger_enable_i;
      ref_time_q <= coinc_cond_ref_time_i;
      tag_q <= coinc_cond_tag_i;
      late_q <= coinc_cond_late_i;
      incomplete_q <= coinc_cond_incomplete_i;
      truncated_q <= coinc_cond_truncated_i;
      ranges_q <= coinc_cond_ranges_i;
    end
  end

  // ONE RESULT PER REFERENCE
  assert_one_result :
  assert property (counted_q == (cond_sched_valid_o || cond_merge_resolve_o));

  assert_not_both :
  assert property (!(cond_sched_valid_o && cond_merge_resolve_o));

  assert_outcome_with_resolve :
  assert property (cond_ctrl_outcome_valid_o == cond_merge_resolve_o);

  assert_resolve_tag :
  assert property (cond_merge_resolve_o |-> cond_merge_resolve_tag_o == tag_q);

  // MATCHED AND ACCEPTED
  assert_matched :
  assert property (cond_ctrl_outcome_valid_o |-> cond_ctrl_matched_o == expected_matched_q);

  assert_candidate_matched :
  assert property (cond_sched_valid_o |-> cond_sched_cand_o.matched == expected_matched_q);

  assert_accepted_subset :
  assert property (cond_ctrl_outcome_valid_o |-> (cond_ctrl_accepted_o & ~cond_ctrl_matched_o) == '0);

  assert_candidate_accepted_subset :
  assert property (cond_sched_valid_o |->
                   (cond_sched_cand_o.accepted & ~cond_sched_cand_o.matched) == '0);

  assert_candidate_accepted :
  assert property (cond_sched_valid_o |-> cond_sched_cand_o.accepted != '0);

  // OUTCOME CODES
  assert_nomatch :
  assert property (cond_ctrl_outcome_valid_o |->
                   (cond_ctrl_outcome_o == OUT_NOMATCH) == (cond_ctrl_matched_o == '0));

  assert_prescaled :
  assert property (cond_ctrl_outcome_valid_o |->
                   (cond_ctrl_outcome_o == OUT_PRESCALED) ==
                   (cond_ctrl_matched_o != '0 && cond_ctrl_accepted_o == '0));

  assert_inhibit :
  assert property (cond_ctrl_outcome_valid_o |->
                   (cond_ctrl_outcome_o == OUT_INHIBIT) == (cond_ctrl_accepted_o != '0));

  assert_inhibit_when_disabled :
  assert property (cond_ctrl_outcome_valid_o && cond_ctrl_outcome_o == OUT_INHIBIT |->
                   !trigger_enable_q);

  assert_candidate_when_enabled :
  assert property (cond_sched_valid_o |-> trigger_enable_q);

  // CANDIDATE CONTENT
  assert_candidate_fields :
  assert property (cond_sched_valid_o |->
                   cond_sched_cand_o.ref_time == ref_time_q && cond_sched_cand_o.tag == tag_q &&
                   cond_sched_cand_o.spare == 1'b0 && cond_sched_cand_o.late == late_q &&
                   cond_sched_cand_o.incomplete == incomplete_q &&
                   cond_sched_cand_o.truncated == truncated_q && cond_sched_cand_o.ranges == ranges_q);

endmodule

bind sgt_cond sgt_cond_checker u_sgt_cond_checker (
    .clk_i(clk_i),
    .rst_ni(rst_ni),
    .run_start_i(run_start_i),
    .cfg_trigger_enable_i(cfg_trigger_enable_i),
    .cfg_cond_enable_i(cfg_cond_enable_i),
    .cfg_codes_i(cfg_codes_i),
    .coinc_cond_valid_i(coinc_cond_valid_i),
    .coinc_cond_ref_time_i(coinc_cond_ref_time_i),
    .coinc_cond_tag_i(coinc_cond_tag_i),
    .coinc_cond_flags_i(coinc_cond_flags_i),
    .coinc_cond_late_i(coinc_cond_late_i),
    .coinc_cond_incomplete_i(coinc_cond_incomplete_i),
    .coinc_cond_truncated_i(coinc_cond_truncated_i),
    .coinc_cond_ranges_i(coinc_cond_ranges_i),
    .cond_sched_valid_o(cond_sched_valid_o),
    .cond_sched_cand_o(cond_sched_cand_o),
    .cond_merge_resolve_o(cond_merge_resolve_o),
    .cond_merge_resolve_tag_o(cond_merge_resolve_tag_o),
    .cond_ctrl_outcome_valid_o(cond_ctrl_outcome_valid_o),
    .cond_ctrl_outcome_o(cond_ctrl_outcome_o),
    .cond_ctrl_matched_o(cond_ctrl_matched_o),
    .cond_ctrl_accepted_o(cond_ctrl_accepted_o)
);
