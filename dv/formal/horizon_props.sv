// Proof wrapper of the decision horizon with two sources.
`include "dv/formal/horizon_environment.svh"

module horizon_props
  import sgt_pkg::*;
#(
    parameter int unsigned SOURCES = 2
) (
    input logic                     clk_i,
    input logic                     rst_ni,
    input logic                     run_start_i,
    input coarse_t                  now_i,
    input logic      [ SOURCES-1:0] cfg_enable_i,
    input logic      [CYCLES_W-1:0] cfg_late_timeout_i[SOURCES],
    input sgt_time_t                watermark_i       [SOURCES],
    input logic      [ SOURCES-1:0] watermark_valid_i,
    input logic      [ SOURCES-1:0] commit_i
);

  localparam int unsigned LAG = 3;  // tree latency
  localparam int unsigned SETTLE = 4;  // cycles of the rejoin rule before the late state ends

  sgt_time_t horizon_time;
  logic horizon_valid;
  logic [SOURCES-1:0] late;
  logic [SOURCES-1:0] declared;
  logic [SOURCES-1:0] rejoined;

  sgt_horizon #(
      .NUM_SOURCES(SOURCES)
  ) u_horizon (
      .clk_i                         (clk_i),
      .rst_ni                        (rst_ni),
      .run_start_i                   (run_start_i),
      .now_i                         (now_i),
      .cfg_enable_i                  (cfg_enable_i),
      .cfg_late_timeout_i            (cfg_late_timeout_i),
      .fifo_horizon_watermark_i      (watermark_i),
      .fifo_horizon_watermark_valid_i(watermark_valid_i),
      .fifo_horizon_commit_i         (commit_i),
      .horizon_merge_time_o          (horizon_time),
      .horizon_merge_valid_o         (horizon_valid),
      .horizon_merge_late_o          (late),
      .horizon_ctrl_late_declared_o  (declared),
      .horizon_ctrl_rejoined_o       (rejoined)
  );

  // RESET AND HISTORY
  logic init_q;
  logic run_start_q;
  coarse_t now_q;
  logic [SOURCES-1:0] enable_q;
  logic [SOURCES-1:0] late_q;
  logic [SOURCES-1:0] valid_q;
  sgt_time_t watermark_q[SOURCES];
  logic [SOURCES-1:0] eligible_q[LAG];
  sgt_time_t stamp_q[SOURCES][LAG];
  logic [SOURCES-1:0] committed_q;  // a commit since the declaration
  logic [SOURCES-1:0] committed_prior_q;  // the same a cycle before
  logic [CYCLES_W-1:0] timeout_q[SOURCES];
  logic [SETTLE-2:0] rule_q[SOURCES];  // rejoin rule of the cycles before, newest in bit 0

  horizon_environment #(
      .SOURCES(SOURCES)
  ) u_environment (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .run_start_i      (run_start_i),
      .now_i            (now_i),
      .watermark_i      (watermark_i),
      .watermark_valid_i(watermark_valid_i),
      .init_o           (init_q),
      .run_start_last_o (run_start_q),
      .now_last_o       (now_q)
  );

  // A late source may feed the tree only once it meets the rejoin rule.
  logic [SOURCES-1:0] eligible;
  logic [SOURCES-1:0] rejoin_met;
  logic [SOURCES-1:0] included;
  logic [SOURCES-1:0] over_timeout;
  logic [SOURCES-1:0] rule_held;

  // Late condition and rejoin rule of the cycle before, from the registered inputs
  for (genvar s = 0; s < SOURCES; s++) begin : g_source
    assign over_timeout[s] = time_diff(
        coarse_to_time(now_q), watermark_q[s]
    ) > time_diff_t'({timeout_q[s], 8'h00});
    assign rejoin_met[s] = valid_q[s] && committed_prior_q[s] && !over_timeout[s];
    assign rule_held[s] = rejoin_met[s] && enable_q[s] && !run_start_q;
    assign eligible[s] = cfg_enable_i[s] && watermark_valid_i[s] && (!late[s] || rejoin_met[s]);
  end

  assign included = cfg_enable_i & watermark_valid_i & ~late;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      enable_q    <= '0;
      late_q      <= '0;
      valid_q     <= '0;
      committed_q <= '0;
      committed_prior_q <= '0;
      for (int unsigned s = 0; s < SOURCES; s++) begin
        watermark_q[s] <= '0;
        timeout_q[s]   <= '0;
        rule_q[s]      <= '0;
        for (int unsigned d = 0; d < LAG; d++) begin
          stamp_q[s][d] <= '0;
        end
      end
      for (int unsigned d = 0; d < LAG; d++) begin
        eligible_q[d] <= '0;
      end
    end else begin
      enable_q      <= cfg_enable_i;
      late_q        <= late;
      valid_q       <= watermark_valid_i;
      committed_prior_q <= committed_q;
      eligible_q[0] <= eligible;
      for (int unsigned d = 1; d < LAG; d++) begin
        eligible_q[d] <= eligible_q[d-1];
      end
      for (int unsigned s = 0; s < SOURCES; s++) begin
        watermark_q[s] <= watermark_i[s];
        timeout_q[s]   <= cfg_late_timeout_i[s];
        rule_q[s]      <= {rule_q[s][SETTLE-3:0], rule_held[s]};
        stamp_q[s][0]  <= watermark_i[s];
        for (int unsigned d = 1; d < LAG; d++) begin
          stamp_q[s][d] <= stamp_q[s][d-1];
        end
        if (!late[s]) begin
          committed_q[s] <= 1'b0;
        end else if (commit_i[s]) begin
          committed_q[s] <= 1'b1;
        end
      end
    end
  end

  // ENVIRONMENT
  // Beyond the horizon environment, a valid watermark never moves back and a late timeout holds
  // still within a run.
  for (genvar s = 0; s < SOURCES; s++) begin : g_environment
    assume property (@(posedge clk_i) init_q || run_start_q || !valid_q[s] || !watermark_valid_i[s]
        || !time_after(
        watermark_q[s], watermark_i[s]
    ));
    assume property (@(posedge clk_i) init_q || run_start_q
        || cfg_late_timeout_i[s] == timeout_q[s]);
  end

  // HORIZON NEVER AHEAD
  logic [SOURCES-1:0] never_ahead;
  logic [SOURCES-1:0] source_found;

  for (genvar s = 0; s < SOURCES; s++) begin : g_horizon
    assign never_ahead[s] = !horizon_valid || !included[s] || !time_after(
        horizon_time, watermark_i[s]
    );
    assign source_found[s] = eligible_q[LAG-1][s] && stamp_q[s][LAG-1] == horizon_time;
  end

`ifdef PROOF_HORIZON
  assert property (@(posedge clk_i) !rst_ni || never_ahead == '1);

  // The horizon is the watermark of a source that was in it three cycles before.
  assert property (@(posedge clk_i) !rst_ni || !horizon_valid || source_found != '0);
`endif

  // LATE STATE
  logic [SOURCES-1:0] late_sticky;
  logic [SOURCES-1:0] rejoin_rule;
  logic [SOURCES-1:0] declare_rule;
  logic [SOURCES-1:0] rejoin_due;

  for (genvar s = 0; s < SOURCES; s++) begin : g_late
    assign late_sticky[s] = !late_q[s] || late[s] || rejoined[s] || !enable_q[s] || run_start_q;
    assign rejoin_rule[s] = !rejoined[s]
        || (late_q[s] && rejoin_met[s] && enable_q[s] && !run_start_q);
    assign declare_rule[s] = !declared[s] || (enable_q[s] && !late_q[s] && !run_start_q
        && (!valid_q[s] || over_timeout[s]));
    assign rejoin_due[s] = !(rule_q[s] == '1 && rule_held[s] && late_q[s]) || rejoined[s];
  end

`ifdef PROOF_LATE
  // The settle count follows the cycles in which the rule has held.
  for (genvar s = 0; s < SOURCES; s++) begin : g_settle
    assert property (@(posedge clk_i) !rst_ni || !(late[s] && rule_held[s])
        || u_horizon.rejoin_left_q[s] == 2'(3) - 2'(rule_q[s][0]) - 2'(rule_q[s][0] && rule_q[s][1]));
  end

  assert property (@(posedge clk_i) !rst_ni || late_sticky == '1);
  assert property (@(posedge clk_i) !rst_ni || rejoin_rule == '1);
  assert property (@(posedge clk_i) !rst_ni || declare_rule == '1);
  assert property (@(posedge clk_i) !rst_ni || rejoin_due == '1);
`endif

  // INDUCTION HELPERS
  localparam int unsigned LIMIT_W = CYCLES_W + 4;  // the low bits of the limit that the unit keeps

  assert property (@(posedge clk_i) !rst_ni || !run_start_q || u_horizon.run_settle_q);
  assert property (@(posedge clk_i) !rst_ni || !u_horizon.run_settle_q || late == '0);

  for (genvar s = 0; s < SOURCES; s++) begin : g_helper
    assert property (@(posedge clk_i) !rst_ni || late[s] || u_horizon.rejoin_left_q[s] == '0);
    assert property (@(posedge clk_i) !rst_ni || !late[s]
        || u_horizon.committed_q[s] == committed_q[s]);
    assert property (@(posedge clk_i) !rst_ni || !late[s]
        || u_horizon.limit_q[s] == LIMIT_W'(now_q + coarse_t'(1) - coarse_t'(timeout_q[s])));
    assert property (@(posedge clk_i) !rst_ni || u_horizon.rejoin_left_q[s] == '0
        || (late[s] && committed_q[s]));
    assert property (@(posedge clk_i) !rst_ni || !(u_horizon.committed_q[s] && u_horizon.late_q[s])
        || (late[s] && committed_q[s]));
  end

`ifdef PROOF_HORIZON
  // TREE HELPERS
  // Immediate assertions on the current cycle that tie the tree stages to the wrapper's history, so
  // that the induction closes in one step. A member leaf's key is its age with the sign bit
  // inverted, and a stamp one stage further down the tree has aged by one more cycle, because no run
  // start came in between. Up to four sources fill one group.
  localparam int unsigned AGE_W = CYCLES_W + 2 + FINE_W + 1;
  localparam int unsigned KEY_W = AGE_W + 1;
  localparam int unsigned LEAVES = (SOURCES + 3) / 4 * 4;
  localparam time_diff_t CYCLE = time_diff_t'(1 << FINE_W);

  function automatic logic [KEY_W-1:0] age_key(time_diff_t age);
    return {1'b1, !age[AGE_W-1], age[AGE_W-2:0]};
  endfunction

  function automatic logic age_within(sgt_time_t stamp, time_diff_t stages);
    time_diff_t age;
    age = time_diff(coarse_to_time(now_q), stamp);
    return age <= AGE_LIMIT + CYCLE * stages && age >= -AHEAD_LIMIT + CYCLE * stages;
  endfunction

  logic [LEAVES-1:0] leaf_member;
  logic group_member;

  for (genvar s = 0; s < LEAVES; s++) begin : g_leaf_member
    assign leaf_member[s] = u_horizon.leaf_s0[s].key[KEY_W-1];
  end
  assign group_member = u_horizon.group_s1[0].key[KEY_W-1];

  always_comb if (rst_ni) assert (!run_start_q || (leaf_member == '0
      && !group_member && !u_horizon.horizon_member_s2 && u_horizon.cover_s0 == '0
      && u_horizon.cover_s1 == '0 && u_horizon.cover_s2 == '0));

  always_comb if (rst_ni) assert (!run_start_q || u_horizon.run_settle_q);
  always_comb if (rst_ni) assert (!u_horizon.run_settle_q || late == '0);

  for (genvar s = 0; s < SOURCES; s++) begin : g_tree_helper
    always_comb if (rst_ni) assert (late[s] || u_horizon.rejoin_left_q[s] == '0);
    always_comb if (rst_ni) assert (!late[s] || u_horizon.committed_q[s] == committed_q[s]);
    always_comb if (rst_ni) assert (!late[s]
        || u_horizon.limit_q[s] == LIMIT_W'(now_q + coarse_t'(1) - coarse_t'(timeout_q[s])));
    always_comb if (rst_ni) assert (!valid_q[s] || age_within(watermark_q[s], 0));
    always_comb if (rst_ni) assert (stamp_q[s][0] == watermark_q[s]);
    always_comb if (rst_ni) assert (!eligible_q[0][s] || valid_q[s]);
    always_comb if (rst_ni) assert (u_horizon.rejoin_left_q[s] == '0
        || (late[s] && committed_q[s] && rejoin_met[s]));
    always_comb
      if (rst_ni)
        assert (!(u_horizon.committed_q[s] && u_horizon.late_q[s]) || (late[s] && committed_q[s]));

    // Leaves
    always_comb if (rst_ni) assert (leaf_member[s] == u_horizon.cover_s0[s]);
    always_comb if (rst_ni) assert (!u_horizon.cover_s0[s] || eligible_q[0][s]);
    always_comb if (rst_ni) assert (!leaf_member[s] || (
        u_horizon.leaf_s0[s].stamp == stamp_q[s][0]
        && u_horizon.leaf_s0[s].key == age_key(time_diff(coarse_to_time(now_q), stamp_q[s][0]))));

    // Covered sources
    always_comb if (rst_ni) assert (!u_horizon.cover_s1[s] || (valid_q[s]
        && group_member && !time_after(u_horizon.group_s1[0].stamp, stamp_q[s][1])
        && !time_after(stamp_q[s][1], watermark_q[s]) && age_within(stamp_q[s][1], 1)));
    always_comb if (rst_ni) assert (!u_horizon.cover_s2[s] || (valid_q[s]
        && u_horizon.horizon_member_s2 && !time_after(horizon_time, stamp_q[s][2])
        && !time_after(stamp_q[s][2], watermark_q[s]) && age_within(stamp_q[s][2], 2)));
  end

  for (genvar s = SOURCES; s < LEAVES; s++) begin : g_unused_leaf
    always_comb if (rst_ni) assert (u_horizon.leaf_s0[s] == '0);
  end

  // The two properties above as invariants of the current cycle
  always_comb if (rst_ni) assert (never_ahead == '1);
  always_comb if (rst_ni) assert (!horizon_valid || source_found != '0);

  // Group and output
  logic [SOURCES-1:0] group_found;
  logic [SOURCES-1:0] output_found;

  for (genvar s = 0; s < SOURCES; s++) begin : g_found
    assign group_found[s] = eligible_q[1][s] && stamp_q[s][1] == u_horizon.group_s1[0].stamp;
    assign output_found[s] = eligible_q[2][s] && stamp_q[s][2] == horizon_time;
  end

  always_comb if (rst_ni) assert (!group_member
      || (group_found != '0 && age_within(u_horizon.group_s1[0].stamp, 1)));
  always_comb if (rst_ni) assert (!u_horizon.horizon_member_s2
      || (output_found != '0 && age_within(horizon_time, 2)));
`endif

endmodule
