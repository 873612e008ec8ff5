// Condition evaluator: sixteen require/veto conditions with prescalers.
module sgt_cond
  import sgt_pkg::*;
(
    input  logic                            clk_i,
    input  logic                            rst_ni,
    input  logic                            run_start_i,
    input  logic                            cfg_trigger_enable_i,
    input  logic       [NUM_CONDITIONS-1:0] cfg_cond_enable_i,
    input  logic       [    PRESCALE_W-1:0] cfg_prescale_i           [NUM_CONDITIONS],
    input  logic       [NUM_CONDITIONS-1:0] cfg_prescale_clear_i,
    input  logic       [   2*NUM_FLAGS-1:0] cfg_codes_i              [NUM_CONDITIONS],
    input  logic                            coinc_cond_valid_i,
    input  sgt_time_t                       coinc_cond_ref_time_i,
    input  pin_tag_t                        coinc_cond_tag_i,
    input  logic       [     NUM_FLAGS-1:0] coinc_cond_flags_i,
    input  logic       [   MAX_SOURCES-1:0] coinc_cond_late_i,
    input  logic       [   MAX_SOURCES-1:0] coinc_cond_incomplete_i,
    input  logic       [   MAX_SOURCES-1:0] coinc_cond_truncated_i,
    input  range_t     [   MAX_SOURCES-1:0] coinc_cond_ranges_i,
    // candidates that passed a prescaler
    output logic                            cond_sched_valid_o,
    output candidate_t                      cond_sched_cand_o,
    // references that end here release their pins
    output logic                            cond_merge_resolve_o,
    output pin_tag_t                        cond_merge_resolve_tag_o,
    // outcome of every reference that ends here (no match, prescaled, inhibit)
    output logic                            cond_ctrl_outcome_valid_o,
    output outcome_e                        cond_ctrl_outcome_o,
    output logic       [NUM_CONDITIONS-1:0] cond_ctrl_matched_o,
    output logic       [NUM_CONDITIONS-1:0] cond_ctrl_accepted_o
);

  // References that reach this stage within RUN_START_DROP_CYCLES of a run start (its own cycle
  // included) were started before it, in the merge output register or the two coincidence stages.
  // They are dropped without an outcome because their pins and counters belong to the old run.
  localparam int unsigned RUN_START_DROP_CYCLES = 4;
  localparam int unsigned DROP_COUNT_W = $clog2(RUN_START_DROP_CYCLES + 1);

  typedef logic [PRESCALE_W-1:0] prescale_count_t;

  // RUN START DROP WINDOW
  logic [DROP_COUNT_W-1:0] cond_drop_count_q;
  logic                    cond_drop;
  logic                    cond_valid;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cond_drop_count_q <= '0;
    end else if (run_start_i) begin
      cond_drop_count_q <= DROP_COUNT_W'(RUN_START_DROP_CYCLES - 1);
    end else if (cond_drop_count_q != '0) begin
      cond_drop_count_q <= cond_drop_count_q - DROP_COUNT_W'(1);
    end
  end

  assign cond_drop  = run_start_i | (cond_drop_count_q != '0);
  assign cond_valid = coinc_cond_valid_i & ~cond_drop;

  // REQUIRE AND VETO
  logic [NUM_CONDITIONS-1:0] cond_matched;

  always_comb begin
    for (int c = 0; c < NUM_CONDITIONS; c++) begin
      logic [NUM_FLAGS-1:0] require_mask;
      logic [NUM_FLAGS-1:0] veto_mask;
      for (int f = 0; f < NUM_FLAGS; f++) begin
        require_mask[f] = cfg_codes_i[c][2*f+:2] == CODE_REQUIRE;
        veto_mask[f] = cfg_codes_i[c][2*f+:2] == CODE_VETO;
      end
      cond_matched[c] = cfg_cond_enable_i[c] & ~|(require_mask & ~coinc_cond_flags_i) &
          ~|(veto_mask & coinc_cond_flags_i);
    end
  end

  // PRESCALERS
  prescale_count_t [NUM_CONDITIONS-1:0] cond_prescale_count_q;
  prescale_count_t [NUM_CONDITIONS-1:0] cond_prescale_count_d;
  logic            [NUM_CONDITIONS-1:0] cond_prescale_count_en;
  logic            [NUM_CONDITIONS-1:0] cond_accepted;

  // A clear in the cycle of a match acts first, so the match counts as the first one after it.
  always_comb begin
    for (int c = 0; c < NUM_CONDITIONS; c++) begin
      logic clear;
      logic counted;
      prescale_count_t count_base;
      prescale_count_t count_next;
      prescale_count_t divisor;
      clear = run_start_i | cfg_prescale_clear_i[c];
      counted = cond_valid & cond_matched[c];
      count_base = clear ? '0 : cond_prescale_count_q[c];
      count_next = count_base + prescale_count_t'(1);
      divisor = (cfg_prescale_i[c] == '0) ? prescale_count_t'(1) : cfg_prescale_i[c];

      cond_accepted[c] = counted & (count_next >= divisor);
      cond_prescale_count_en[c] = clear | counted;
      cond_prescale_count_d[c] = cond_accepted[c] ? '0 : (counted ? count_next : count_base);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cond_prescale_count_q <= '0;
    end else begin
      for (int c = 0; c < NUM_CONDITIONS; c++) begin
        if (cond_prescale_count_en[c]) begin
          cond_prescale_count_q[c] <= cond_prescale_count_d[c];
        end
      end
    end
  end

  // OUTCOME
  logic     cond_any_matched;
  logic     cond_any_accepted;
  logic     cond_candidate;
  outcome_e cond_outcome;

  always_comb begin
    cond_any_matched = |cond_matched;
    cond_any_accepted = |cond_accepted;
    cond_candidate = cond_any_accepted & cfg_trigger_enable_i;

    if (!cond_any_matched) begin
      cond_outcome = OUT_NOMATCH;
    end else if (!cond_any_accepted) begin
      cond_outcome = OUT_PRESCALED;
    end else begin
      cond_outcome = OUT_INHIBIT;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cond_sched_valid_o   <= 1'b0;
      cond_merge_resolve_o <= 1'b0;
    end else begin
      cond_sched_valid_o   <= cond_valid & cond_candidate;
      cond_merge_resolve_o <= cond_valid & ~cond_candidate;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cond_sched_cand_o   <= '0;
      cond_ctrl_outcome_o <= OUT_NOMATCH;
    end else if (cond_valid) begin
      cond_sched_cand_o.ref_time <= coinc_cond_ref_time_i;
      cond_sched_cand_o.spare <= 1'b0;
      cond_sched_cand_o.tag <= coinc_cond_tag_i;
      cond_sched_cand_o.matched <= cond_matched;
      cond_sched_cand_o.accepted <= cond_accepted;
      cond_sched_cand_o.late <= coinc_cond_late_i;
      cond_sched_cand_o.incomplete <= coinc_cond_incomplete_i;
      cond_sched_cand_o.truncated <= coinc_cond_truncated_i;
      cond_sched_cand_o.ranges <= coinc_cond_ranges_i;
      cond_ctrl_outcome_o <= cond_outcome;
    end
  end

  assign cond_merge_resolve_tag_o  = cond_sched_cand_o.tag;
  assign cond_ctrl_outcome_valid_o = cond_merge_resolve_o;
  assign cond_ctrl_matched_o       = cond_sched_cand_o.matched;
  assign cond_ctrl_accepted_o      = cond_sched_cand_o.accepted;

endmodule
