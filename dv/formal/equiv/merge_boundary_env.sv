// A merge behind the model of the boundary outputs of the control block.
module merge_boundary_env
  import sgt_pkg::*;
#(
    parameter int unsigned NUM_SOURCES = 2,
    parameter bit          NEXT_TIME   = 1'b1  // send the next cycle's time while no boundary is open
) (
    input  logic                           start_i,
    input  logic                           close_i,
    input  coarse_t                        now_i,
    input  logic                           clk_i,
    input  logic                           rst_ni,
    input  logic                           run_start_i,
    // decision settings
    input  logic        [    SOURCE_W-1:0] cfg_ref_source_i,
    input  logic        [ NUM_SOURCES-1:0] cfg_enable_i,
    input  logic        [HALF_WIDTH_W-1:0] cfg_half_width_i             [NUM_SOURCES],
    input  logic        [HALF_WIDTH_W-1:0] cfg_half_width_max_i         [NUM_SOURCES],
    input  logic        [   PAYLOAD_W-1:0] cfg_thresh0_i                [NUM_SOURCES],
    input  logic        [   PAYLOAD_W-1:0] cfg_thresh1_i                [NUM_SOURCES],
    // source FIFO read sides
    input  fifo_entry_t [             1:0] fifo_merge_head_i            [NUM_SOURCES],
    input  logic        [             1:0] fifo_merge_head_valid_i      [NUM_SOURCES],
    input  logic        [ NUM_SOURCES-1:0] fifo_merge_empty_i,
    input  sgt_time_t                      fifo_merge_watermark_i       [NUM_SOURCES],
    input  logic        [ NUM_SOURCES-1:0] fifo_merge_watermark_valid_i,
    input  fifo_seq_t                      fifo_merge_commit_seq_i      [NUM_SOURCES],
    output logic        [             1:0] merge_fifo_pop_o             [NUM_SOURCES],
    output fifo_seq_t                      merge_fifo_hold_o            [NUM_SOURCES],
    output logic        [ NUM_SOURCES-1:0] merge_fifo_hold_valid_o,
    output sgt_time_t                      merge_fifo_retire_o,
    // horizon
    input  sgt_time_t                      horizon_merge_time_i,
    input  logic                           horizon_merge_valid_i,
    input  logic        [ NUM_SOURCES-1:0] horizon_merge_late_i,
    input  logic        [ NUM_SOURCES-1:0] horizon_merge_rejoined_i,
    output sgt_time_t                      merge_horizon_frontier_o,
    // pin releases, one port per resolving stage
    input  logic                           cond_merge_resolve_i,
    input  pin_tag_t                       cond_merge_resolve_tag_i,
    input  logic                           sched_merge_resolve_i,
    input  pin_tag_t                       sched_merge_resolve_tag_i,
    input  logic                           record_merge_resolve_i,
    input  pin_tag_t                       record_merge_resolve_tag_i,
    // started reference to the coincidence engine
    output logic                           merge_coinc_valid_o,
    output sgt_time_t                      merge_coinc_ref_time_o,
    output pin_tag_t                       merge_coinc_tag_o,
    output win_entry_t  [WINDOW_DEPTH-1:0] merge_coinc_window_o         [NUM_SOURCES],
    output logic        [ NUM_SOURCES-1:0] merge_coinc_late_o,
    output logic        [ NUM_SOURCES-1:0] merge_coinc_truncated_o,
    // counter events
    output logic        [             1:0] merge_ctrl_discard_o         [NUM_SOURCES],
    output logic                           merge_ctrl_ref_skipped_o,
    // decision switch at the spill boundary
    output logic                           merge_ctrl_boundary_reached_o
);
  // CONTROL BLOCK MODEL
  // The time of the next cycle (now_i) is unconstrained.
  coarse_t model_time_q;
  logic model_valid_q;
  coarse_t model_next_time;

  ctrl_boundary_model u_model (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .start_i    (start_i),
      .close_i    (close_i),
      .now_next_i (now_i),
      .now_q      (),
      .time_q     (model_time_q),
      .valid_q    (model_valid_q),
      .closed_q   (),
      .start_o    (),
      .next_time_o(model_next_time)
  );

  // MERGE
  sgt_merge #(
      .NUM_SOURCES(NUM_SOURCES)
  ) u_merge (
      .ctrl_merge_boundary_valid_i(model_valid_q),
      .ctrl_merge_boundary_time_i (coarse_to_time(NEXT_TIME ? model_next_time : model_time_q)),
      .*
  );
endmodule
