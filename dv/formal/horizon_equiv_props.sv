// Equivalence of the saturated horizon against the full-width age tree.
`include "dv/formal/horizon_environment.svh"

module horizon_equiv_props
  import sgt_pkg::*;
#(
    parameter int unsigned SOURCES = 16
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

  sgt_time_t time_new;
  sgt_time_t time_old;
  logic valid_new;
  logic valid_old;
  logic [SOURCES-1:0] late_new;
  logic [SOURCES-1:0] late_old;
  logic [SOURCES-1:0] declared_new;
  logic [SOURCES-1:0] declared_old;
  logic [SOURCES-1:0] rejoined_new;
  logic [SOURCES-1:0] rejoined_old;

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
      .horizon_merge_time_o          (time_new),
      .horizon_merge_valid_o         (valid_new),
      .horizon_merge_late_o          (late_new),
      .horizon_ctrl_late_declared_o  (declared_new),
      .horizon_ctrl_rejoined_o       (rejoined_new)
  );

  horizon_reference #(
      .NUM_SOURCES(SOURCES)
  ) u_reference (
      .clk_i                         (clk_i),
      .rst_ni                        (rst_ni),
      .run_start_i                   (run_start_i),
      .now_i                         (now_i),
      .cfg_enable_i                  (cfg_enable_i),
      .cfg_late_timeout_i            (cfg_late_timeout_i),
      .fifo_horizon_watermark_i      (watermark_i),
      .fifo_horizon_watermark_valid_i(watermark_valid_i),
      .fifo_horizon_commit_i         (commit_i),
      .horizon_merge_time_o          (time_old),
      .horizon_merge_valid_o         (valid_old),
      .horizon_merge_late_o          (late_old),
      .horizon_ctrl_late_declared_o  (declared_old),
      .horizon_ctrl_rejoined_o       (rejoined_old)
  );

  // ENVIRONMENT
  logic run_start_q;
  coarse_t now_q;

  /* verilator lint_off PINCONNECTEMPTY */  // the equivalence has no use for the first cycle
  horizon_environment #(
      .SOURCES(SOURCES)
  ) u_environment (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .run_start_i      (run_start_i),
      .now_i            (now_i),
      .watermark_i      (watermark_i),
      .watermark_valid_i(watermark_valid_i),
      .init_o           (),
      .run_start_last_o (run_start_q),
      .now_last_o       (now_q)
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // PORTS EQUAL
  assert property (@(posedge clk_i) !rst_ni || time_new == time_old);
  assert property (@(posedge clk_i) !rst_ni || valid_new == valid_old);
  assert property (@(posedge clk_i) !rst_ni || late_new == late_old);
  assert property (@(posedge clk_i) !rst_ni || declared_new == declared_old);
  assert property (@(posedge clk_i) !rst_ni || rejoined_new == rejoined_old);

  // INDUCTION HELPERS
  assert property (@(posedge clk_i) !rst_ni || u_horizon.run_settle_q == u_reference.run_settle_q);
  assert property (@(posedge clk_i) !rst_ni || !u_horizon.run_settle_q || u_horizon.late_q == '0);
  // the commit flag matters only while late, and a disabled source keeps it
  assert property (@(posedge clk_i) !rst_ni ||
                   (u_horizon.committed_q & u_horizon.late_q) ==
                   (u_reference.committed_q & u_reference.late_q));
  assert property (@(posedge clk_i) !rst_ni || u_horizon.cover_s2 == u_reference.cover_s2);

  for (genvar s = 0; s < SOURCES; s++) begin : g_helper
    assert property (@(posedge clk_i) !rst_ni
        || u_horizon.rejoin_left_q[s] == u_reference.rejoin_left_q[s]);
  end

  // The helpers below make the induction close in one step, which is depth 2 for these clocked
  // assertions. A member leaf's key is its age with the sign bit inverted, which orders like the age
  // because a member's age is in range.
  localparam int unsigned AGE_W = CYCLES_W + 2 + FINE_W + 1;
  localparam int unsigned NEAR_W = AGE_W + 1;
  localparam int unsigned LEAVES = (SOURCES + 3) / 4 * 4;
  localparam int unsigned GROUPS = LEAVES / 4;

  function automatic logic [AGE_W:0] age_key(logic member, time_diff_t age);
    return member ? {1'b1, !age[AGE_W-1], age[AGE_W-2:0]} : '0;
  endfunction

  function automatic logic age_bounded(logic member, time_diff_t age);
    return !member || (age <= AGE_LIMIT && age >= -AHEAD_LIMIT);
  endfunction

  assert property (@(posedge clk_i) !rst_ni || !run_start_q || u_horizon.run_settle_q);
  assert property (@(posedge clk_i) !rst_ni || u_horizon.late_q == u_reference.late_q);
  assert property (@(posedge clk_i) !rst_ni || u_horizon.cover_s0 == u_reference.cover_s0);
  assert property (@(posedge clk_i) !rst_ni || u_horizon.cover_s1 == u_reference.cover_s1);
  assert property (@(posedge clk_i) !rst_ni
      || u_horizon.horizon_member_s2 == u_reference.horizon_member_s2);

  // LIMITS
  for (genvar s = 0; s < SOURCES; s++) begin : g_limit
    assert property (@(posedge clk_i) !rst_ni
        || {u_horizon.limit_q[s], FINE_W'(0)} == u_reference.limit_q[s][NEAR_W-1:0]);
    assert property (@(posedge clk_i) !rst_ni || ((now_q + coarse_t'(1)
        - u_reference.limit_q[s][TIME_W-1:FINE_W]) >> CYCLES_W) == '0);
  end

  // LEAVES AND GROUPS
  for (genvar s = 0; s < LEAVES; s++) begin : g_leaf
    assert property (@(posedge clk_i) !rst_ni
        || u_horizon.leaf_s0[s].stamp == u_reference.leaf_s0[s].stamp);
    assert property (@(posedge clk_i) !rst_ni || u_horizon.leaf_s0[s].key == age_key(
        u_reference.leaf_s0[s].member, u_reference.leaf_s0[s].age
    ));
    assert property (@(posedge clk_i) !rst_ni || age_bounded(
        u_reference.leaf_s0[s].member, u_reference.leaf_s0[s].age
    ));
  end

  for (genvar g = 0; g < GROUPS; g++) begin : g_group
    assert property (@(posedge clk_i) !rst_ni
        || u_horizon.group_s1[g].stamp == u_reference.group_s1[g].stamp);
    assert property (@(posedge clk_i) !rst_ni || u_horizon.group_s1[g].key == age_key(
        u_reference.group_s1[g].member, u_reference.group_s1[g].age
    ));
    assert property (@(posedge clk_i) !rst_ni || age_bounded(
        u_reference.group_s1[g].member, u_reference.group_s1[g].age
    ));
  end

endmodule
