// Decision path bench top: source FIFOs, horizon, merge, coincidence and condition stages.
module tb_decision
  import sgt_pkg::*;
#(
    parameter int unsigned NUM_SOURCES = 16
) (
    input  logic    clk_i,
    input  logic    rst_ni,
    input  logic    run_start_i,
    input  coarse_t preset_i,
    output coarse_t now_o,

    // SOURCE STIMULUS
    input  logic [                NUM_SOURCES-1:0] rx_write_i,
    input  logic [  NUM_SOURCES*$bits(prim_t)-1:0] rx_prim_i,
    input  logic [                NUM_SOURCES-1:0] rx_commit_i,
    input  logic [         NUM_SOURCES*TIME_W-1:0] rx_commit_watermark_i,
    input  logic [         NUM_SOURCES*TIME_W-1:0] rx_commit_first_i,
    input  logic [                NUM_SOURCES-1:0] rx_commit_seq_gap_i,
    input  logic [                NUM_SOURCES-1:0] rx_abort_i,
    input  logic [                NUM_SOURCES-1:0] rx_link_down_i,
    output logic [                NUM_SOURCES-1:0] fifo_full_o,
    output logic [                NUM_SOURCES-1:0] fifo_watermark_valid_o,
    output logic [         NUM_SOURCES*TIME_W-1:0] fifo_watermark_o,
    output logic [NUM_SOURCES*(FIFO_ADDR_W+1)-1:0] fifo_level_o,

    // SETTINGS
    input logic [                  CYCLES_W-1:0] cfg_arrival_window_i,
    input logic [                  SOURCE_W-1:0] cfg_ref_source_i,
    input logic [               NUM_SOURCES-1:0] cfg_enable_i,
    input logic [  NUM_SOURCES*HALF_WIDTH_W-1:0] cfg_half_width_i,
    input logic [  NUM_SOURCES*HALF_WIDTH_W-1:0] cfg_half_width_max_i,
    input logic [     NUM_SOURCES*PAYLOAD_W-1:0] cfg_thresh0_i,
    input logic [     NUM_SOURCES*PAYLOAD_W-1:0] cfg_thresh1_i,
    input logic [       NUM_SOURCES*COUNT_W-1:0] cfg_mult_i,
    input logic [      NUM_SOURCES*CYCLES_W-1:0] cfg_late_timeout_i,
    input logic                                  cfg_trigger_enable_i,
    input logic [            NUM_CONDITIONS-1:0] cfg_cond_enable_i,
    input logic [ NUM_CONDITIONS*PRESCALE_W-1:0] cfg_prescale_i,
    input logic [            NUM_CONDITIONS-1:0] cfg_prescale_clear_i,
    input logic [NUM_CONDITIONS*2*NUM_FLAGS-1:0] cfg_codes_i,

    // CANDIDATE RESOLVES
    input logic     sched_resolve_i,
    input pin_tag_t sched_resolve_tag_i,

    // SPILL BOUNDARY
    input  logic      boundary_valid_i,
    input  sgt_time_t boundary_time_i,
    output logic      boundary_reached_o,

    // OBSERVATION
    output sgt_time_t                                  frontier_o,
    output logic      [               NUM_SOURCES-1:0] late_o,
    output logic      [               NUM_SOURCES-1:0] late_declared_o,
    output logic      [               NUM_SOURCES-1:0] rejoined_o,
    output logic                                       ref_skipped_o,
    output logic                                       merge_valid_o,
    output logic                                       coinc_valid_o,
    output sgt_time_t                                  coinc_ref_time_o,
    output pin_tag_t                                   coinc_tag_o,
    output logic      [                 NUM_FLAGS-1:0] coinc_flags_o,
    output logic      [               MAX_SOURCES-1:0] coinc_late_o,
    output logic      [               MAX_SOURCES-1:0] coinc_incomplete_o,
    output logic      [               MAX_SOURCES-1:0] coinc_truncated_o,
    output logic      [MAX_SOURCES*$bits(range_t)-1:0] coinc_ranges_o,
    output logic                                       cand_valid_o,
    output logic      [        $bits(candidate_t)-1:0] cand_o,
    output logic                                       cond_resolve_o,
    output pin_tag_t                                   cond_resolve_tag_o,
    output logic                                       outcome_valid_o,
    output logic      [                           3:0] outcome_o,
    output logic      [            NUM_CONDITIONS-1:0] outcome_matched_o,
    output logic      [            NUM_CONDITIONS-1:0] outcome_accepted_o
);

  // COARSE COUNTER
  coarse_t now_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      now_q <= '0;
    end else if (run_start_i) begin
      now_q <= preset_i;
    end else begin
      now_q <= now_q + coarse_t'(1);
    end
  end

  assign now_o = now_q;

  // UNPACKED VIEWS
  logic        [   HALF_WIDTH_W-1:0] half_width            [   NUM_SOURCES];
  logic        [   HALF_WIDTH_W-1:0] half_width_max        [   NUM_SOURCES];
  logic        [      PAYLOAD_W-1:0] thresh0               [   NUM_SOURCES];
  logic        [      PAYLOAD_W-1:0] thresh1               [   NUM_SOURCES];
  logic        [        COUNT_W-1:0] mult                  [   NUM_SOURCES];
  logic        [       CYCLES_W-1:0] late_timeout          [   NUM_SOURCES];
  logic        [     PRESCALE_W-1:0] prescale              [NUM_CONDITIONS];
  logic        [    2*NUM_FLAGS-1:0] codes                 [NUM_CONDITIONS];

  fifo_entry_t [                1:0] fifo_merge_head       [   NUM_SOURCES];
  logic        [                1:0] fifo_merge_head_valid [   NUM_SOURCES];
  logic        [    NUM_SOURCES-1:0] fifo_merge_empty;
  fifo_seq_t                         fifo_merge_commit_seq [NUM_SOURCES];
  sgt_time_t                         fifo_watermark        [   NUM_SOURCES];
  logic        [    NUM_SOURCES-1:0] fifo_watermark_valid;
  logic        [                1:0] merge_fifo_pop        [   NUM_SOURCES];
  fifo_seq_t                         merge_fifo_hold       [   NUM_SOURCES];
  logic        [    NUM_SOURCES-1:0] merge_fifo_hold_valid;
  sgt_time_t                         merge_fifo_retire;
  gap_t        [GAP_QUEUE_DEPTH-1:0] fifo_coinc_gaps       [   NUM_SOURCES];
  logic        [    NUM_SOURCES-1:0] rx_commit_q;

  for (genvar s = 0; s < NUM_SOURCES; s++) begin : g_views
    assign half_width[s] = cfg_half_width_i[s*HALF_WIDTH_W+:HALF_WIDTH_W];
    assign half_width_max[s] = cfg_half_width_max_i[s*HALF_WIDTH_W+:HALF_WIDTH_W];
    assign thresh0[s] = cfg_thresh0_i[s*PAYLOAD_W+:PAYLOAD_W];
    assign thresh1[s] = cfg_thresh1_i[s*PAYLOAD_W+:PAYLOAD_W];
    assign mult[s] = cfg_mult_i[s*COUNT_W+:COUNT_W];
    assign late_timeout[s] = cfg_late_timeout_i[s*CYCLES_W+:CYCLES_W];
  end

  for (genvar c = 0; c < NUM_CONDITIONS; c++) begin : g_cond_views
    assign prescale[c] = cfg_prescale_i[c*PRESCALE_W+:PRESCALE_W];
    assign codes[c] = cfg_codes_i[c*2*NUM_FLAGS+:2*NUM_FLAGS];
  end

  // The horizon sees the commit pulse one cycle late, together with the updated watermark.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rx_commit_q <= '0;
    end else begin
      rx_commit_q <= rx_commit_i;
    end
  end

  // SOURCE FIFOS
  for (genvar s = 0; s < NUM_SOURCES; s++) begin : g_fifo
    logic                  full;
    /* verilator lint_off UNUSEDSIGNAL */  // capture port idle in this bench
    logic                  record_gnt;
    logic                  record_valid;
    prim_t                 record_prim;
    /* verilator lint_on UNUSEDSIGNAL */
    logic  [FIFO_ADDR_W:0] level;

    sgt_skew_fifo u_fifo (
        .clk_i                     (clk_i),
        .rst_ni                    (rst_ni),
        .run_start_i               (run_start_i),
        .now_i                     (now_q),
        .cfg_preset_i              (preset_i),
        .cfg_arrival_window_i      (cfg_arrival_window_i),
        .rx_fifo_write_i           (rx_write_i[s]),
        .rx_fifo_prim_i            (rx_prim_i[s*$bits(prim_t)+:$bits(prim_t)]),
        .rx_fifo_commit_i          (rx_commit_i[s]),
        .rx_fifo_commit_watermark_i(rx_commit_watermark_i[s*TIME_W+:TIME_W]),
        .rx_fifo_commit_first_i    (rx_commit_first_i[s*TIME_W+:TIME_W]),
        .rx_fifo_commit_seq_gap_i  (rx_commit_seq_gap_i[s]),
        .rx_fifo_abort_i           (rx_abort_i[s]),
        .rx_fifo_link_down_i       (rx_link_down_i[s]),
        .fifo_rx_watermark_o       (fifo_watermark[s]),
        .fifo_rx_watermark_valid_o (fifo_watermark_valid[s]),
        .fifo_rx_full_o            (full),
        .fifo_merge_head_o         (fifo_merge_head[s]),
        .fifo_merge_head_valid_o   (fifo_merge_head_valid[s]),
        .fifo_merge_empty_o        (fifo_merge_empty[s]),
        .fifo_merge_commit_seq_o   (fifo_merge_commit_seq[s]),
        .merge_fifo_pop_i          (merge_fifo_pop[s]),
        .merge_fifo_hold_i         (merge_fifo_hold[s]),
        .merge_fifo_hold_valid_i   (merge_fifo_hold_valid[s]),
        .merge_fifo_retire_i       (merge_fifo_retire),
        .fifo_coinc_gaps_o         (fifo_coinc_gaps[s]),
        .record_fifo_req_i         (1'b0),
        .record_fifo_seq_i         ('0),
        .fifo_record_gnt_o         (record_gnt),
        .fifo_record_valid_o       (record_valid),
        .fifo_record_prim_o        (record_prim),
        .fifo_ctrl_level_o         (level)
    );

    assign fifo_full_o[s] = full;
    assign fifo_watermark_valid_o[s] = fifo_watermark_valid[s];
    assign fifo_watermark_o[s*TIME_W+:TIME_W] = fifo_watermark[s];
    assign fifo_level_o[s*(FIFO_ADDR_W+1)+:(FIFO_ADDR_W+1)] = level;
  end

  // HORIZON
  sgt_time_t                   horizon_time;
  logic                        horizon_valid;
  logic      [NUM_SOURCES-1:0] horizon_late;
  sgt_time_t                   frontier;

  sgt_horizon #(
      .NUM_SOURCES(NUM_SOURCES)
  ) u_horizon (
      .clk_i                         (clk_i),
      .rst_ni                        (rst_ni),
      .run_start_i                   (run_start_i),
      .now_i                         (now_q),
      .cfg_enable_i                  (cfg_enable_i),
      .cfg_late_timeout_i            (late_timeout),
      .fifo_horizon_watermark_i      (fifo_watermark),
      .fifo_horizon_watermark_valid_i(fifo_watermark_valid),
      .fifo_horizon_commit_i         (rx_commit_q),
      .horizon_merge_time_o          (horizon_time),
      .horizon_merge_valid_o         (horizon_valid),
      .horizon_merge_late_o          (horizon_late),
      .horizon_ctrl_late_declared_o  (late_declared_o),
      .horizon_ctrl_rejoined_o       (rejoined_o)
  );

  assign late_o = horizon_late;
  assign frontier_o = frontier;

  // MERGE
  logic                          cond_merge_resolve;
  pin_tag_t                      cond_merge_resolve_tag;
  logic                          merge_coinc_valid;
  sgt_time_t                     merge_coinc_ref_time;
  pin_tag_t                      merge_coinc_tag;
  win_entry_t [WINDOW_DEPTH-1:0] merge_coinc_window     [NUM_SOURCES];
  logic       [ NUM_SOURCES-1:0] merge_coinc_late;
  logic       [ NUM_SOURCES-1:0] merge_coinc_truncated;
  /* verilator lint_off UNUSEDSIGNAL */  // discard counts belong to the statistics unit
  logic       [             1:0] merge_discard          [NUM_SOURCES];
  /* verilator lint_on UNUSEDSIGNAL */

  sgt_merge #(
      .NUM_SOURCES(NUM_SOURCES)
  ) u_merge (
      .clk_i                        (clk_i),
      .rst_ni                       (rst_ni),
      .run_start_i                  (run_start_i),
      .cfg_ref_source_i             (cfg_ref_source_i),
      .cfg_enable_i                 (cfg_enable_i),
      .cfg_half_width_i             (half_width),
      .cfg_half_width_max_i         (half_width_max),
      .cfg_thresh0_i                (thresh0),
      .cfg_thresh1_i                (thresh1),
      .fifo_merge_head_i            (fifo_merge_head),
      .fifo_merge_head_valid_i      (fifo_merge_head_valid),
      .fifo_merge_empty_i           (fifo_merge_empty),
      .fifo_merge_watermark_i       (fifo_watermark),
      .fifo_merge_watermark_valid_i (fifo_watermark_valid),
      .fifo_merge_commit_seq_i      (fifo_merge_commit_seq),
      .merge_fifo_pop_o             (merge_fifo_pop),
      .merge_fifo_hold_o            (merge_fifo_hold),
      .merge_fifo_hold_valid_o      (merge_fifo_hold_valid),
      .merge_fifo_retire_o          (merge_fifo_retire),
      .horizon_merge_time_i         (horizon_time),
      .horizon_merge_valid_i        (horizon_valid),
      .horizon_merge_late_i         (horizon_late),
      .horizon_merge_rejoined_i     (rejoined_o),
      .merge_horizon_frontier_o     (frontier),
      .cond_merge_resolve_i         (cond_merge_resolve),
      .cond_merge_resolve_tag_i     (cond_merge_resolve_tag),
      .sched_merge_resolve_i        (sched_resolve_i),
      .sched_merge_resolve_tag_i    (sched_resolve_tag_i),
      .record_merge_resolve_i       (1'b0),
      .record_merge_resolve_tag_i   ('0),
      .merge_coinc_valid_o          (merge_coinc_valid),
      .merge_coinc_ref_time_o       (merge_coinc_ref_time),
      .merge_coinc_tag_o            (merge_coinc_tag),
      .merge_coinc_window_o         (merge_coinc_window),
      .merge_coinc_late_o           (merge_coinc_late),
      .merge_coinc_truncated_o      (merge_coinc_truncated),
      .merge_ctrl_discard_o         (merge_discard),
      .merge_ctrl_ref_skipped_o     (ref_skipped_o),
      .ctrl_merge_boundary_valid_i  (boundary_valid_i),
      .ctrl_merge_boundary_time_i   (boundary_time_i),
      .merge_ctrl_boundary_reached_o(boundary_reached_o)
  );

  assign merge_valid_o = merge_coinc_valid;

  // COINCIDENCE
  range_t [MAX_SOURCES-1:0] coinc_ranges;

  sgt_coinc #(
      .NUM_SOURCES(NUM_SOURCES)
  ) u_coinc (
      .clk_i                  (clk_i),
      .rst_ni                 (rst_ni),
      .cfg_enable_i           (cfg_enable_i),
      .cfg_half_width_i       (half_width),
      .cfg_mult_i             (mult),
      .merge_coinc_valid_i    (merge_coinc_valid),
      .merge_coinc_ref_time_i (merge_coinc_ref_time),
      .merge_coinc_tag_i      (merge_coinc_tag),
      .merge_coinc_window_i   (merge_coinc_window),
      .merge_coinc_late_i     (merge_coinc_late),
      .merge_coinc_truncated_i(merge_coinc_truncated),
      .fifo_coinc_gaps_i      (fifo_coinc_gaps),
      .coinc_cond_valid_o     (coinc_valid_o),
      .coinc_cond_ref_time_o  (coinc_ref_time_o),
      .coinc_cond_tag_o       (coinc_tag_o),
      .coinc_cond_flags_o     (coinc_flags_o),
      .coinc_cond_late_o      (coinc_late_o),
      .coinc_cond_incomplete_o(coinc_incomplete_o),
      .coinc_cond_truncated_o (coinc_truncated_o),
      .coinc_cond_ranges_o    (coinc_ranges)
  );

  assign coinc_ranges_o = coinc_ranges;

  // CONDITIONS
  candidate_t cand;
  outcome_e   outcome;

  sgt_cond u_cond (
      .clk_i                    (clk_i),
      .rst_ni                   (rst_ni),
      .run_start_i              (run_start_i),
      .cfg_trigger_enable_i     (cfg_trigger_enable_i),
      .cfg_cond_enable_i        (cfg_cond_enable_i),
      .cfg_prescale_i           (prescale),
      .cfg_prescale_clear_i     (cfg_prescale_clear_i),
      .cfg_codes_i              (codes),
      .coinc_cond_valid_i       (coinc_valid_o),
      .coinc_cond_ref_time_i    (coinc_ref_time_o),
      .coinc_cond_tag_i         (coinc_tag_o),
      .coinc_cond_flags_i       (coinc_flags_o),
      .coinc_cond_late_i        (coinc_late_o),
      .coinc_cond_incomplete_i  (coinc_incomplete_o),
      .coinc_cond_truncated_i   (coinc_truncated_o),
      .coinc_cond_ranges_i      (coinc_ranges),
      .cond_sched_valid_o       (cand_valid_o),
      .cond_sched_cand_o        (cand),
      .cond_merge_resolve_o     (cond_merge_resolve),
      .cond_merge_resolve_tag_o (cond_merge_resolve_tag),
      .cond_ctrl_outcome_valid_o(outcome_valid_o),
      .cond_ctrl_outcome_o      (outcome),
      .cond_ctrl_matched_o      (outcome_matched_o),
      .cond_ctrl_accepted_o     (outcome_accepted_o)
  );

  assign cand_o = cand;
  assign outcome_o = outcome;
  assign cond_resolve_o = cond_merge_resolve;
  assign cond_resolve_tag_o = cond_merge_resolve_tag;

endmodule
