// Bound assertions for the decision horizon and the late states.
module sgt_horizon_checker
  import sgt_pkg::*;
#(
    parameter int unsigned NUM_SOURCES = 16
) (
    input logic                        clk_i,
    input logic                        rst_ni,
    input logic                        run_start_i,
    input logic      [NUM_SOURCES-1:0] cfg_enable_i,
    input sgt_time_t                   fifo_horizon_watermark_i      [NUM_SOURCES],
    input logic      [NUM_SOURCES-1:0] fifo_horizon_watermark_valid_i,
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

  logic [NUM_SOURCES-1:0] included;

  assign included = cfg_enable_i & fifo_horizon_watermark_valid_i & ~horizon_merge_late_o;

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

    a_pulses_apart :
    assert property (!(horizon_ctrl_late_declared_o[s] && horizon_ctrl_rejoined_o[s]));

    c_declared :
    cover property (horizon_ctrl_late_declared_o[s]);

    c_rejoined :
    cover property (horizon_ctrl_rejoined_o[s]);
  end

endmodule

bind sgt_horizon sgt_horizon_checker #(
    .NUM_SOURCES(NUM_SOURCES)
) u_horizon_checker (
    .clk_i                         (clk_i),
    .rst_ni                        (rst_ni),
    .run_start_i                   (run_start_i),
    .cfg_enable_i                  (cfg_enable_i),
    .fifo_horizon_watermark_i      (fifo_horizon_watermark_i),
    .fifo_horizon_watermark_valid_i(fifo_horizon_watermark_valid_i),
    .horizon_merge_time_o          (horizon_merge_time_o),
    .horizon_merge_valid_o         (horizon_merge_valid_o),
    .horizon_merge_late_o          (horizon_merge_late_o),
    .horizon_ctrl_late_declared_o  (horizon_ctrl_late_declared_o),
    .horizon_ctrl_rejoined_o       (horizon_ctrl_rejoined_o)
);
