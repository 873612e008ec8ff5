// Bound assertions for the decision horizon and the late states.
module sgt_horizon_checker
  import sgt_pkg::*;
#(
    parameter int unsigned NUM_SOURCES = 16
) (
    input logic                        clk_i,
    input logic                        rst_ni,
    input logic                        run_start_i,
    input coarse_t                     now_i,
    input logic      [NUM_SOURCES-1:0] cfg_enable_i,
    input logic      [   CYCLES_W-1:0] cfg_late_timeout_i            [NUM_SOURCES],
    input sgt_time_t                   fifo_horizon_watermark_i      [NUM_SOURCES],
    input logic      [NUM_SOURCES-1:0] fifo_horizon_watermark_valid_i,
    input logic      [NUM_SOURCES-1:0] fifo_horizon_commit_i,
    input sgt_time_t                   horizon_merge_time_o,
    input logic                        horizon_merge_valid_o,
    input logic      [NUM_SOURCES-1:0] horizon_merge_late_o,
    input logic      [NUM_SOURCES-1:0] horizon_ctrl_late_declared_o,
    input logic      [NUM_SOURCES-1:0] horizon_ctrl_rejoined_o
);

  default clocking cb @(posedge clk_i);
  endclocking

  /* verilator lint_off SYNCASYNCNET */  // assertions sample the asynchronous reset as a disable
  default disable iff (!rst_ni);
  /* verilator lint_on SYNCASYNCNET */

  localparam int unsigned TREE_LAG = 3;
  localparam int unsigned SETTLE = 4;  // cycles of the rejoin rule before the late state ends

  logic [NUM_SOURCES-1:0] included;
  logic [NUM_SOURCES-1:0] committed_q;  // a commit since the declaration
  logic [NUM_SOURCES-1:0] eligible;
  logic [NUM_SOURCES-1:0] from_source;
  logic [NUM_SOURCES-1:0] over_timeout;
  logic [CYCLES_W-1:0] timeout_q[NUM_SOURCES];  // the limit is formed a cycle ahead

  always_ff @(posedge clk_i) begin
    timeout_q <= cfg_late_timeout_i;
  end

  assign included = cfg_enable_i & fifo_horizon_watermark_valid_i & ~horizon_merge_late_o;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      committed_q <= '0;
    end else begin
      committed_q <= horizon_merge_late_o & (committed_q | fifo_horizon_commit_i);
    end
  end

  // A late source feeds the tree only once it meets the rejoin rule.
  logic [NUM_SOURCES-1:0] rejoin_met;
  logic [NUM_SOURCES-1:0] rejoin_met_q;
  logic [SETTLE-1:0] rejoin_history_q[NUM_SOURCES];  // rule of the last cycles, newest in bit 0
  logic [NUM_SOURCES-1:0] eligible_q[TREE_LAG];
  sgt_time_t stamp_q[TREE_LAG][NUM_SOURCES];
  logic [TREE_LAG-1:0] run_start_q;

  for (genvar s = 0; s < NUM_SOURCES; s++) begin : g_eligible
    assign over_timeout[s] = time_diff(
        coarse_to_time(now_i), fifo_horizon_watermark_i[s]
    ) > time_diff_t'({timeout_q[s], 8'h00});
    assign rejoin_met[s] = fifo_horizon_watermark_valid_i[s] && committed_q[s] && !over_timeout[s];
    assign eligible[s] = cfg_enable_i[s] && fifo_horizon_watermark_valid_i[s]
        && (!horizon_merge_late_o[s] || rejoin_met_q[s]);
    assign from_source[s] = eligible_q[TREE_LAG-1][s]
        && stamp_q[TREE_LAG-1][s] == horizon_merge_time_o;
  end

  always_ff @(posedge clk_i) begin
    rejoin_met_q   <= rejoin_met;
    eligible_q[0]  <= eligible;
    stamp_q[0]     <= fifo_horizon_watermark_i;
    run_start_q[0] <= run_start_i;
    for (int unsigned d = 1; d < TREE_LAG; d++) begin
      eligible_q[d]  <= eligible_q[d-1];
      stamp_q[d]     <= stamp_q[d-1];
      run_start_q[d] <= run_start_q[d-1];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int unsigned s = 0; s < NUM_SOURCES; s++) begin
        rejoin_history_q[s] <= '0;
      end
    end else begin
      for (int unsigned s = 0; s < NUM_SOURCES; s++) begin
        rejoin_history_q[s] <= {rejoin_history_q[s][SETTLE-2:0],
                                rejoin_met[s] && cfg_enable_i[s] && !run_start_i};
      end
    end
  end

  a_from_eligible_source :
  assert property (horizon_merge_valid_o && !run_start_q[TREE_LAG-1] |-> from_source != '0);

  a_valid_needs_source :
  assert property (horizon_merge_valid_o |-> included != '0);

  for (genvar s = 0; s < NUM_SOURCES; s++) begin : g_source
    // HORIZON
    a_never_above :
    assert property (horizon_merge_valid_o && included[s] |-> !time_after(
        horizon_merge_time_o, fifo_horizon_watermark_i[s]
    ));

    // LATE STATE
    a_disabled_not_late :
    assert property (!cfg_enable_i[s] |=> !horizon_merge_late_o[s]);

    a_declared_raises :
    assert property (horizon_ctrl_late_declared_o[s] |-> horizon_merge_late_o[s] && !$past(
        horizon_merge_late_o[s]
    ));

    a_rise_is_declared :
    assert property (horizon_merge_late_o[s] && !$past(
        horizon_merge_late_o[s]
    ) |-> horizon_ctrl_late_declared_o[s]);

    a_rejoined_clears :
    assert property (horizon_ctrl_rejoined_o[s] |-> !horizon_merge_late_o[s] && $past(
        horizon_merge_late_o[s]
    ));

    a_late_sticky :
    assert property (!horizon_merge_late_o[s] && $past(
        horizon_merge_late_o[s]
    ) |-> horizon_ctrl_rejoined_o[s] || $past(
        !cfg_enable_i[s] || run_start_i
    ));

    a_rejoin_rule :
    assert property (horizon_ctrl_rejoined_o[s] |-> $past(
        horizon_merge_late_o[s] && cfg_enable_i[s] && !run_start_i
    ) && rejoin_met_q[s]);

    // The rule held over the whole settle ends the late state.
    a_rejoin_due :
    assert property (rejoin_history_q[s] == '1 && $past(
        horizon_merge_late_o[s]
    ) |-> horizon_ctrl_rejoined_o[s]);

    a_declare_rule :
    assert property (horizon_ctrl_late_declared_o[s] |-> $past(
        cfg_enable_i[s] && !run_start_i && (!fifo_horizon_watermark_valid_i[s] || over_timeout[s])
    ));

    a_pulses_apart :
    assert property (!(horizon_ctrl_late_declared_o[s] && horizon_ctrl_rejoined_o[s]));
  end

  // COVER POINTS
  cover_late_declared :
  cover property (horizon_ctrl_late_declared_o != '0);

  cover_rejoined :
  cover property (horizon_ctrl_rejoined_o != '0);

endmodule

bind sgt_horizon sgt_horizon_checker #(
    .NUM_SOURCES(NUM_SOURCES)
) u_horizon_checker (
    .clk_i                         (clk_i),
    .rst_ni                        (rst_ni),
    .run_start_i                   (run_start_i),
    .now_i                         (now_i),
    .cfg_enable_i                  (cfg_enable_i),
    .cfg_late_timeout_i            (cfg_late_timeout_i),
    .fifo_horizon_watermark_i      (fifo_horizon_watermark_i),
    .fifo_horizon_watermark_valid_i(fifo_horizon_watermark_valid_i),
    .fifo_horizon_commit_i         (fifo_horizon_commit_i),
    .horizon_merge_time_o          (horizon_merge_time_o),
    .horizon_merge_valid_o         (horizon_merge_valid_o),
    .horizon_merge_late_o          (horizon_merge_late_o),
    .horizon_ctrl_late_declared_o  (horizon_ctrl_late_declared_o),
    .horizon_ctrl_rejoined_o       (horizon_ctrl_rejoined_o)
);
