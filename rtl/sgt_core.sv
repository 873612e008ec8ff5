// Parameterized trigger core shared by the Central and Local builds.
module sgt_core
  import sgt_pkg::*;
  import sgt_ctrl_pkg::*;
#(
    parameter int unsigned NUM_SOURCES = 16,
    parameter logic        LOCAL_BUILD = 1'b0
) (
    input  logic                   clk_i,
    input  logic                   rst_ni,
    input  logic                   run_start_i,
    // links
    input  logic [NUM_SOURCES-1:0] link_valid_i,
    input  logic [NUM_SOURCES-1:0] link_ctrl_i,
    input  logic [     LINK_W-1:0] link_data_i    [NUM_SOURCES],
    // detector and event-builder inputs
    input  logic [MAX_SOURCES-1:0] choke_i,
    input  logic [MAX_SOURCES-1:0] error_i,
    input  logic                   eb_release_i,
    // accelerator inputs, asynchronous
    input  logic                   spill_start_i,
    input  logic                   spill_stop_i,
    // APB4
    input  logic                   psel_i,
    input  logic                   penable_i,
    input  logic                   pwrite_i,
    input  logic [           15:0] paddr_i,
    input  logic [           31:0] pwdata_i,
    input  logic [            3:0] pstrb_i,
    output logic [           31:0] prdata_o,
    output logic                   pready_o,
    output logic                   pslverr_o,
    // records
    output logic                   m_axis_tvalid_o,
    input  logic                   m_axis_tready_i,
    output logic [           63:0] m_axis_tdata_o,
    output logic                   m_axis_tlast_o,
    // distribution
    output logic                   strobe_o,
    output logic [  NUM_LANES-1:0] lane_o,
    output logic                   calib_pulse_o,
    // outbound link
    output logic                   tx_valid_o,
    output logic                   tx_ctrl_o,
    output logic [     LINK_W-1:0] tx_data_o
);

  // RESET AND RUN CONTROL
  logic    rst_n;
  logic    run_start;
  coarse_t now;
  coarse_t now_next;

  sgt_rst_sync u_rst_sync (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .rst_no(rst_n)
  );

  // SETTINGS
  coarse_t                           cfg_preset;
  logic        [       SOURCE_W-1:0] cfg_ref_source;
  logic        [       CYCLES_W-1:0] cfg_arrival_window;
  logic        [       CYCLES_W-1:0] cfg_link_timeout;
  logic        [      LINK_ID_W-1:0] cfg_tx_source_id;
  logic signed [       OFFSET_W-1:0] cfg_offset              [   NUM_SOURCES];
  logic                              cfg_trigger_enable;
  logic        [    NUM_SOURCES-1:0] cfg_enable;
  logic        [        COUNT_W-1:0] cfg_mult                [   NUM_SOURCES];
  logic        [   HALF_WIDTH_W-1:0] cfg_half_width          [   NUM_SOURCES];
  logic        [   HALF_WIDTH_W-1:0] cfg_half_width_max      [   NUM_SOURCES];
  logic        [      PAYLOAD_W-1:0] cfg_thresh0             [   NUM_SOURCES];
  logic        [      PAYLOAD_W-1:0] cfg_thresh1             [   NUM_SOURCES];
  logic        [       CYCLES_W-1:0] cfg_late_timeout        [   NUM_SOURCES];
  logic        [ NUM_CONDITIONS-1:0] cfg_cond_enable;
  logic        [     PRESCALE_W-1:0] cfg_prescale            [NUM_CONDITIONS];
  logic        [ NUM_CONDITIONS-1:0] cfg_prescale_clear;
  logic        [    2*NUM_FLAGS-1:0] cfg_codes               [NUM_CONDITIONS];
  logic        [      LATENCY_W-1:0] cfg_latency;
  logic        [      SPACING_W-1:0] cfg_spacing;
  logic        [    RECORD_ADDR_W:0] cfg_high_mark;
  logic        [    RECORD_ADDR_W:0] cfg_low_mark;
  logic        [    MAX_SOURCES-1:0] cfg_choke_enable;
  logic        [    MAX_SOURCES-1:0] cfg_error_enable;
  logic        [       PERIOD_W-1:0] cfg_autochoke_period;
  logic        [         MARK_W-1:0] cfg_autochoke_high;
  logic        [         MARK_W-1:0] cfg_autochoke_low;
  logic                              cfg_lock_enable;
  logic        [    EMU_DEPTH_W-1:0] cfg_emu_depth           [ NUM_EMULATORS];
  logic        [  EMU_READOUT_W-1:0] cfg_emu_readout         [ NUM_EMULATORS];
  logic        [       PERIOD_W-1:0] cfg_periodic_period     [  NUM_PERIODIC];
  logic        [               31:0] cfg_periodic_start      [  NUM_PERIODIC];
  logic        [               31:0] cfg_periodic_stop       [  NUM_PERIODIC];
  logic        [               31:0] cfg_random_threshold;
  logic        [ CALIB_OFFSET_W-1:0] cfg_calib_offset;
  logic        [       PERIOD_W-1:0] cfg_calib_period;
  logic                              cfg_spill_mode;
  logic        [               31:0] cfg_spill_period;
  logic        [               31:0] cfg_spill_length;
  logic        [       PERIOD_W-1:0] cfg_scaler_period;
  logic                              ctrl_lock_release;
  logic                              ctrl_calibrate;
  logic                              ctrl_scaler;

  // FRONT END SIGNALS
  logic                              rx_fifo_write           [   NUM_SOURCES];
  prim_t                             rx_fifo_prim            [   NUM_SOURCES];
  logic        [    NUM_SOURCES-1:0] rx_fifo_commit;
  sgt_time_t                         rx_fifo_commit_watermark[   NUM_SOURCES];
  sgt_time_t                         rx_fifo_commit_first    [   NUM_SOURCES];
  logic                              rx_fifo_commit_seq_gap  [   NUM_SOURCES];
  logic                              rx_fifo_abort           [   NUM_SOURCES];
  logic                              rx_fifo_link_down       [   NUM_SOURCES];
  logic        [    NUM_SOURCES-1:0] rx_ctrl_link_down;
  logic        [   NUM_LINK_ERR-1:0] rx_ctrl_error           [   NUM_SOURCES];
  logic        [    NUM_SOURCES-1:0] rx_ctrl_commit;
  logic        [                3:0] rx_ctrl_commit_prims    [   NUM_SOURCES];
  sgt_time_t                         fifo_watermark          [   NUM_SOURCES];
  logic        [    NUM_SOURCES-1:0] fifo_watermark_valid;
  logic                              fifo_rx_full            [   NUM_SOURCES];
  logic        [    NUM_SOURCES-1:0] fifo_commit_q;

  fifo_entry_t [                1:0] fifo_merge_head         [   NUM_SOURCES];
  logic        [                1:0] fifo_merge_head_valid   [   NUM_SOURCES];
  logic        [    NUM_SOURCES-1:0] fifo_merge_empty;
  fifo_seq_t                         fifo_merge_commit_seq   [   NUM_SOURCES];
  logic        [                1:0] merge_fifo_pop          [   NUM_SOURCES];
  fifo_seq_t                         merge_fifo_hold         [   NUM_SOURCES];
  logic        [    NUM_SOURCES-1:0] merge_fifo_hold_valid;
  sgt_time_t                         merge_fifo_retire;
  gap_t        [GAP_QUEUE_DEPTH-1:0] fifo_coinc_gaps         [   NUM_SOURCES];
  logic        [    NUM_SOURCES-1:0] fifo_gap_open;
  logic        [      FIFO_ADDR_W:0] fifo_ctrl_level         [   NUM_SOURCES];

  logic        [    NUM_SOURCES-1:0] record_fifo_req;
  fifo_seq_t                         record_fifo_seq         [   NUM_SOURCES];
  logic        [    NUM_SOURCES-1:0] fifo_record_gnt;
  logic        [    NUM_SOURCES-1:0] fifo_record_valid;
  prim_t                             fifo_record_prim        [   NUM_SOURCES];

  // PER-SOURCE FRONT END
  for (genvar s = 0; s < NUM_SOURCES; s++) begin : g_source
    sgt_link_rx #(
        .SOURCE_ID(LINK_ID_W'(s))
    ) u_link_rx (
        .clk_i                     (clk_i),
        .rst_ni                    (rst_n),
        .run_start_i               (run_start),
        .now_i                     (now),
        .cfg_offset_i              (cfg_offset[s]),
        .cfg_arrival_window_i      (cfg_arrival_window),
        .cfg_link_timeout_i        (cfg_link_timeout),
        .link_valid_i              (link_valid_i[s]),
        .link_ctrl_i               (link_ctrl_i[s]),
        .link_data_i               (link_data_i[s]),
        .fifo_rx_watermark_i       (fifo_watermark[s]),
        .fifo_rx_watermark_valid_i (fifo_watermark_valid[s]),
        .fifo_rx_full_i            (fifo_rx_full[s]),
        .rx_fifo_write_o           (rx_fifo_write[s]),
        .rx_fifo_prim_o            (rx_fifo_prim[s]),
        .rx_fifo_commit_o          (rx_fifo_commit[s]),
        .rx_fifo_commit_watermark_o(rx_fifo_commit_watermark[s]),
        .rx_fifo_commit_first_o    (rx_fifo_commit_first[s]),
        .rx_fifo_commit_seq_gap_o  (rx_fifo_commit_seq_gap[s]),
        .rx_fifo_abort_o           (rx_fifo_abort[s]),
        .rx_fifo_link_down_o       (rx_fifo_link_down[s]),
        .rx_ctrl_link_down_o       (rx_ctrl_link_down[s]),
        .rx_ctrl_error_o           (rx_ctrl_error[s]),
        .rx_ctrl_commit_o          (rx_ctrl_commit[s]),
        .rx_ctrl_commit_prims_o    (rx_ctrl_commit_prims[s])
    );

    sgt_skew_fifo u_skew_fifo (
        .clk_i                     (clk_i),
        .rst_ni                    (rst_n),
        .run_start_i               (run_start),
        .now_i                     (now),
        .cfg_preset_i              (cfg_preset),
        .cfg_arrival_window_i      (cfg_arrival_window),
        .rx_fifo_write_i           (rx_fifo_write[s]),
        .rx_fifo_prim_i            (rx_fifo_prim[s]),
        .rx_fifo_commit_i          (rx_fifo_commit[s]),
        .rx_fifo_commit_watermark_i(rx_fifo_commit_watermark[s]),
        .rx_fifo_commit_first_i    (rx_fifo_commit_first[s]),
        .rx_fifo_commit_seq_gap_i  (rx_fifo_commit_seq_gap[s]),
        .rx_fifo_abort_i           (rx_fifo_abort[s]),
        .rx_fifo_link_down_i       (rx_fifo_link_down[s]),
        .fifo_rx_watermark_o       (fifo_watermark[s]),
        .fifo_rx_watermark_valid_o (fifo_watermark_valid[s]),
        .fifo_rx_full_o            (fifo_rx_full[s]),
        .fifo_merge_head_o         (fifo_merge_head[s]),
        .fifo_merge_head_valid_o   (fifo_merge_head_valid[s]),
        .fifo_merge_empty_o        (fifo_merge_empty[s]),
        .fifo_merge_commit_seq_o   (fifo_merge_commit_seq[s]),
        .merge_fifo_pop_i          (merge_fifo_pop[s]),
        .merge_fifo_hold_i         (merge_fifo_hold[s]),
        .merge_fifo_hold_valid_i   (merge_fifo_hold_valid[s]),
        .merge_fifo_retire_i       (merge_fifo_retire),
        .fifo_coinc_gaps_o         (fifo_coinc_gaps[s]),
        .record_fifo_req_i         (record_fifo_req[s]),
        .record_fifo_seq_i         (record_fifo_seq[s]),
        .fifo_record_gnt_o         (fifo_record_gnt[s]),
        .fifo_record_valid_o       (fifo_record_valid[s]),
        .fifo_record_prim_o        (fifo_record_prim[s]),
        .fifo_ctrl_level_o         (fifo_ctrl_level[s])
    );

    always_comb begin
      fifo_gap_open[s] = 1'b0;
      for (int g = 0; g < GAP_QUEUE_DEPTH; g++) begin
        fifo_gap_open[s] |= fifo_coinc_gaps[s][g].valid && fifo_coinc_gaps[s][g].open;
      end
    end
  end

  // The FIFO takes a commit one cycle after the receiver's pulse, so the horizon sees the new
  // watermark together with the delayed pulse.
  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      fifo_commit_q <= '0;
    end else begin
      fifo_commit_q <= rx_fifo_commit;
    end
  end

  // HORIZON
  sgt_time_t                   horizon_merge_time;
  logic                        horizon_merge_valid;
  logic      [NUM_SOURCES-1:0] horizon_merge_late;
  logic      [NUM_SOURCES-1:0] horizon_ctrl_late_declared;
  logic      [NUM_SOURCES-1:0] horizon_ctrl_rejoined;
  sgt_time_t                   merge_horizon_frontier;

  sgt_horizon #(
      .NUM_SOURCES(NUM_SOURCES)
  ) u_horizon (
      .clk_i                         (clk_i),
      .rst_ni                        (rst_n),
      .run_start_i                   (run_start),
      .now_i                         (now),
      .cfg_enable_i                  (cfg_enable),
      .cfg_late_timeout_i            (cfg_late_timeout),
      .fifo_horizon_watermark_i      (fifo_watermark),
      .fifo_horizon_watermark_valid_i(fifo_watermark_valid),
      .fifo_horizon_commit_i         (fifo_commit_q),
      .horizon_merge_time_o          (horizon_merge_time),
      .horizon_merge_valid_o         (horizon_merge_valid),
      .horizon_merge_late_o          (horizon_merge_late),
      .horizon_ctrl_late_declared_o  (horizon_ctrl_late_declared),
      .horizon_ctrl_rejoined_o       (horizon_ctrl_rejoined)
  );

  // MERGE
  localparam int unsigned FLUSH_W = 6;  // discard counts handed over at a run start

  logic                          merge_coinc_valid;
  sgt_time_t                     merge_coinc_ref_time;
  pin_tag_t                      merge_coinc_tag;
  win_entry_t [WINDOW_DEPTH-1:0] merge_coinc_window          [NUM_SOURCES];
  logic       [ NUM_SOURCES-1:0] merge_coinc_late;
  logic       [ NUM_SOURCES-1:0] merge_coinc_truncated;
  logic       [             1:0] merge_ctrl_discard          [NUM_SOURCES];
  logic       [     FLUSH_W-1:0] merge_ctrl_discard_flush    [NUM_SOURCES];
  logic                          merge_ctrl_ref_skipped;
  logic                          cond_merge_resolve;
  pin_tag_t                      cond_merge_resolve_tag;
  logic                          sched_merge_resolve;
  pin_tag_t                      sched_merge_resolve_tag;
  logic                          record_merge_resolve;
  pin_tag_t                      record_merge_resolve_tag;
  logic                          ctrl_merge_boundary_valid;
  sgt_time_t                     ctrl_merge_boundary_time;
  logic                          merge_ctrl_boundary_reached;

  sgt_merge #(
      .NUM_SOURCES(NUM_SOURCES)
  ) u_merge (
      .clk_i                        (clk_i),
      .rst_ni                       (rst_n),
      .run_start_i                  (run_start),
      .cfg_ref_source_i             (cfg_ref_source),
      .cfg_enable_i                 (cfg_enable),
      .cfg_half_width_i             (cfg_half_width),
      .cfg_half_width_max_i         (cfg_half_width_max),
      .cfg_thresh0_i                (cfg_thresh0),
      .cfg_thresh1_i                (cfg_thresh1),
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
      .horizon_merge_time_i         (horizon_merge_time),
      .horizon_merge_valid_i        (horizon_merge_valid),
      .horizon_merge_late_i         (horizon_merge_late),
      .horizon_merge_rejoined_i     (horizon_ctrl_rejoined),
      .merge_horizon_frontier_o     (merge_horizon_frontier),
      .cond_merge_resolve_i         (cond_merge_resolve),
      .cond_merge_resolve_tag_i     (cond_merge_resolve_tag),
      .sched_merge_resolve_i        (sched_merge_resolve),
      .sched_merge_resolve_tag_i    (sched_merge_resolve_tag),
      .record_merge_resolve_i       (record_merge_resolve),
      .record_merge_resolve_tag_i   (record_merge_resolve_tag),
      .merge_coinc_valid_o          (merge_coinc_valid),
      .merge_coinc_ref_time_o       (merge_coinc_ref_time),
      .merge_coinc_tag_o            (merge_coinc_tag),
      .merge_coinc_window_o         (merge_coinc_window),
      .merge_coinc_late_o           (merge_coinc_late),
      .merge_coinc_truncated_o      (merge_coinc_truncated),
      .merge_ctrl_discard_o         (merge_ctrl_discard),
      .merge_ctrl_discard_flush_o   (merge_ctrl_discard_flush),
      .merge_ctrl_ref_skipped_o     (merge_ctrl_ref_skipped),
      .ctrl_merge_boundary_valid_i  (ctrl_merge_boundary_valid),
      .ctrl_merge_boundary_time_i   (ctrl_merge_boundary_time),
      .merge_ctrl_boundary_reached_o(merge_ctrl_boundary_reached)
  );

  // COINCIDENCE ENGINE
  logic                        coinc_cond_valid;
  sgt_time_t                   coinc_cond_ref_time;
  pin_tag_t                    coinc_cond_tag;
  logic      [  NUM_FLAGS-1:0] coinc_cond_flags;
  logic      [MAX_SOURCES-1:0] coinc_cond_late;
  logic      [MAX_SOURCES-1:0] coinc_cond_incomplete;
  logic      [MAX_SOURCES-1:0] coinc_cond_truncated;
  range_t    [MAX_SOURCES-1:0] coinc_cond_ranges;

  sgt_coinc #(
      .NUM_SOURCES(NUM_SOURCES)
  ) u_coinc (
      .clk_i                  (clk_i),
      .rst_ni                 (rst_n),
      .cfg_half_width_i       (cfg_half_width),
      .cfg_mult_i             (cfg_mult),
      .cfg_enable_i           (cfg_enable),
      .merge_coinc_valid_i    (merge_coinc_valid),
      .merge_coinc_ref_time_i (merge_coinc_ref_time),
      .merge_coinc_tag_i      (merge_coinc_tag),
      .merge_coinc_window_i   (merge_coinc_window),
      .merge_coinc_late_i     (merge_coinc_late),
      .merge_coinc_truncated_i(merge_coinc_truncated),
      .fifo_coinc_gaps_i      (fifo_coinc_gaps),
      .coinc_cond_valid_o     (coinc_cond_valid),
      .coinc_cond_ref_time_o  (coinc_cond_ref_time),
      .coinc_cond_tag_o       (coinc_cond_tag),
      .coinc_cond_flags_o     (coinc_cond_flags),
      .coinc_cond_late_o      (coinc_cond_late),
      .coinc_cond_incomplete_o(coinc_cond_incomplete),
      .coinc_cond_truncated_o (coinc_cond_truncated),
      .coinc_cond_ranges_o    (coinc_cond_ranges)
  );

  // CONDITION EVALUATOR
  logic                            cond_sched_valid;
  candidate_t                      cond_sched_cand;
  logic                            cond_ctrl_outcome_valid;
  outcome_e                        cond_ctrl_outcome;
  logic       [NUM_CONDITIONS-1:0] cond_ctrl_matched;
  logic       [NUM_CONDITIONS-1:0] cond_ctrl_accepted;

  sgt_cond u_cond (
      .clk_i                    (clk_i),
      .rst_ni                   (rst_n),
      .run_start_i              (run_start),
      .cfg_trigger_enable_i     (cfg_trigger_enable),
      .cfg_cond_enable_i        (cfg_cond_enable),
      .cfg_prescale_i           (cfg_prescale),
      .cfg_prescale_clear_i     (cfg_prescale_clear),
      .cfg_codes_i              (cfg_codes),
      .coinc_cond_valid_i       (coinc_cond_valid),
      .coinc_cond_ref_time_i    (coinc_cond_ref_time),
      .coinc_cond_tag_i         (coinc_cond_tag),
      .coinc_cond_flags_i       (coinc_cond_flags),
      .coinc_cond_late_i        (coinc_cond_late),
      .coinc_cond_incomplete_i  (coinc_cond_incomplete),
      .coinc_cond_truncated_i   (coinc_cond_truncated),
      .coinc_cond_ranges_i      (coinc_cond_ranges),
      .cond_sched_valid_o       (cond_sched_valid),
      .cond_sched_cand_o        (cond_sched_cand),
      .cond_merge_resolve_o     (cond_merge_resolve),
      .cond_merge_resolve_tag_o (cond_merge_resolve_tag),
      .cond_ctrl_outcome_valid_o(cond_ctrl_outcome_valid),
      .cond_ctrl_outcome_o      (cond_ctrl_outcome),
      .cond_ctrl_matched_o      (cond_ctrl_matched),
      .cond_ctrl_accepted_o     (cond_ctrl_accepted)
  );

  // The statistics epoch of a candidate is chosen by its reference time against the spill ends.
  epoch_class_t                       stats_sched_epoch;
  logic                               stats_sched_spill_end;

  // DECISION OUTCOMES
  logic                               sched_ctrl_outcome_valid;
  outcome_e                           sched_ctrl_outcome;
  logic          [NUM_CONDITIONS-1:0] sched_ctrl_accepted;
  logic                               sched_ctrl_strobe;
  epoch_class_t                       sched_stats_epoch;
  logic                               sched_stats_bank_open;
  logic                               record_ctrl_record;
  logic                               sched_stats_special;
  logic                               sched_stats_special_drop;
  trigger_type_e                      sched_stats_special_type;
  logic                               sched_stats_flush;
  logic          [ FLUSH_COUNT_W-1:0] sched_stats_flush_open     [NUM_CONDITIONS];
  logic          [NUM_CONDITIONS-1:0] sched_stats_flush_up;
  logic          [NUM_CONDITIONS-1:0] sched_stats_flush_down;
  logic          [ FLUSH_COUNT_W-1:0] sched_stats_flush_open_all;
  logic                               sched_stats_flush_up_all;
  logic                               sched_stats_flush_down_all;
  logic                               special_sched_req;
  trigger_type_e                      special_sched_type;
  logic                               special_sched_calib_req;
  logic                               sched_special_place;
  logic                               sched_special_calib_claim;
  coarse_t                            sched_special_calib_slot;
  logic                               sched_special_calib_busy;
  logic                               throttle_special_choke;
  logic                               throttle_special_error;

  if (!LOCAL_BUILD) begin : g_central
    // SCHEDULER
    logic                              record_sched_capture_ready;
    logic          [  RECORD_ADDR_W:0] record_sched_free_beats;
    logic          [RECORD_ADDR_W-1:0] record_sched_alloc_addr;
    logic                              sched_record_capture;
    candidate_t                        sched_record_capture_cand;
    logic          [RECORD_ADDR_W-1:0] sched_record_capture_addr;
    logic          [ RECORD_LEN_W-1:0] sched_record_capture_len;
    logic                              record_sched_backpressure;
    logic                              record_sched_log_full;
    logic                              sched_record_release;
    logic                              sched_record_release_dropped;
    logic          [RECORD_ADDR_W-1:0] sched_record_release_addr;
    logic          [ RECORD_LEN_W-1:0] sched_record_release_len;
    trigger_type_e                     sched_record_release_type;
    logic          [      EVENT_W-1:0] sched_record_release_event;
    logic          [             15:0] sched_record_release_dead_count;
    cause_mask_t                       sched_record_release_dead_causes;
    coarse_t                           sched_record_release_slot;
    logic                              sched_dist_fire;
    trigger_type_e                     sched_dist_type;
    logic          [      EVENT_W-1:0] sched_dist_event;
    logic          [   EMU_LEAD_W-1:0] sched_throttle_lead;
    logic                              sched_throttle_admit;
    logic                              throttle_sched_admit_ok;
    logic                              throttle_sched_admit_special_ok;
    logic                              sched_throttle_special;
    logic                              sched_throttle_strobe;
    logic                              sched_throttle_physics;
    logic                              sched_throttle_drop;
    logic                              sched_throttle_drop_later;
    logic                              throttle_sched_special_ok;
    logic                              throttle_sched_drop;
    outcome_e                          throttle_sched_cause;

    // SCHEDULER TIME
    // The scheduler takes now from a copy of the counter loaded with its next value, so the count
    // reaches special placement and admission through a net of its own rather than through the
    // fanout of the counter.
    coarse_t                           now_sched_q;

    always_ff @(posedge clk_i or negedge rst_n) begin
      if (!rst_n) begin
        now_sched_q <= '0;
      end else begin
        now_sched_q <= now_next;
      end
    end

    sgt_sched u_sched (
        .clk_i                             (clk_i),
        .rst_ni                            (rst_n),
        .run_start_i                       (run_start),
        .now_i                             (now_sched_q),
        .cfg_latency_i                     (cfg_latency),
        .cfg_spacing_i                     (cfg_spacing),
        .cfg_calib_offset_i                (cfg_calib_offset),
        .cfg_trigger_enable_i              (cfg_trigger_enable),
        .cond_sched_valid_i                (cond_sched_valid),
        .cond_sched_cand_i                 (cond_sched_cand),
        .stats_sched_epoch_i               (stats_sched_epoch),
        .stats_sched_spill_end_i           (stats_sched_spill_end),
        .record_sched_capture_ready_i      (record_sched_capture_ready),
        .record_sched_free_beats_i         (record_sched_free_beats),
        .record_sched_alloc_addr_i         (record_sched_alloc_addr),
        .sched_record_capture_o            (sched_record_capture),
        .sched_record_capture_cand_o       (sched_record_capture_cand),
        .sched_record_capture_addr_o       (sched_record_capture_addr),
        .sched_record_capture_len_o        (sched_record_capture_len),
        .sched_throttle_lead_o             (sched_throttle_lead),
        .sched_throttle_admit_o            (sched_throttle_admit),
        .throttle_sched_admit_ok_i         (throttle_sched_admit_ok),
        .throttle_sched_admit_special_ok_i (throttle_sched_admit_special_ok),
        .sched_throttle_special_o          (sched_throttle_special),
        .sched_throttle_strobe_o           (sched_throttle_strobe),
        .sched_throttle_physics_o          (sched_throttle_physics),
        .sched_throttle_drop_o             (sched_throttle_drop),
        .sched_throttle_drop_later_o       (sched_throttle_drop_later),
        .throttle_sched_special_ok_i       (throttle_sched_special_ok),
        .throttle_sched_drop_i             (throttle_sched_drop),
        .throttle_sched_cause_i            (throttle_sched_cause),
        .special_sched_req_i               (special_sched_req),
        .special_sched_type_i              (special_sched_type),
        .sched_special_place_o             (sched_special_place),
        .special_sched_calib_req_i         (special_sched_calib_req),
        .sched_special_calib_claim_o       (sched_special_calib_claim),
        .sched_special_calib_slot_o        (sched_special_calib_slot),
        .sched_special_calib_busy_o        (sched_special_calib_busy),
        .record_sched_backpressure_i       (record_sched_backpressure),
        .record_sched_log_full_i           (record_sched_log_full),
        .sched_record_release_o            (sched_record_release),
        .sched_record_release_dropped_o    (sched_record_release_dropped),
        .sched_record_release_addr_o       (sched_record_release_addr),
        .sched_record_release_len_o        (sched_record_release_len),
        .sched_record_release_type_o       (sched_record_release_type),
        .sched_record_release_event_o      (sched_record_release_event),
        .sched_record_release_dead_count_o (sched_record_release_dead_count),
        .sched_record_release_dead_causes_o(sched_record_release_dead_causes),
        .sched_record_release_slot_o       (sched_record_release_slot),
        .sched_dist_fire_o                 (sched_dist_fire),
        .sched_dist_type_o                 (sched_dist_type),
        .sched_dist_event_o                (sched_dist_event),
        .sched_merge_resolve_o             (sched_merge_resolve),
        .sched_merge_resolve_tag_o         (sched_merge_resolve_tag),
        .sched_ctrl_outcome_valid_o        (sched_ctrl_outcome_valid),
        .sched_ctrl_outcome_o              (sched_ctrl_outcome),
        .sched_ctrl_accepted_o             (sched_ctrl_accepted),
        .sched_ctrl_strobe_o               (sched_ctrl_strobe),
        .sched_stats_epoch_o               (sched_stats_epoch),
        .sched_stats_bank_open_o           (sched_stats_bank_open),
        .sched_stats_special_o             (sched_stats_special),
        .sched_stats_special_drop_o        (sched_stats_special_drop),
        .sched_stats_special_type_o        (sched_stats_special_type),
        .sched_stats_flush_o               (sched_stats_flush),
        .sched_stats_flush_open_o          (sched_stats_flush_open),
        .sched_stats_flush_up_o            (sched_stats_flush_up),
        .sched_stats_flush_down_o          (sched_stats_flush_down),
        .sched_stats_flush_open_all_o      (sched_stats_flush_open_all),
        .sched_stats_flush_up_all_o        (sched_stats_flush_up_all),
        .sched_stats_flush_down_all_o      (sched_stats_flush_down_all)
    );

    // THROTTLE

    sgt_throttle u_throttle (
        .clk_i                            (clk_i),
        .rst_ni                           (rst_n),
        .run_start_i                      (run_start),
        .choke_i                          (choke_i),
        .error_i                          (error_i),
        .eb_release_i                     (eb_release_i),
        .cfg_choke_enable_i               (cfg_choke_enable),
        .cfg_error_enable_i               (cfg_error_enable),
        .cfg_autochoke_period_i           (cfg_autochoke_period),
        .cfg_autochoke_high_i             (cfg_autochoke_high),
        .cfg_autochoke_low_i              (cfg_autochoke_low),
        .cfg_lock_enable_i                (cfg_lock_enable),
        .cfg_emu_depth_i                  (cfg_emu_depth),
        .cfg_emu_readout_i                (cfg_emu_readout),
        .ctrl_lock_release_i              (ctrl_lock_release),
        .sched_throttle_lead_i            (sched_throttle_lead),
        .sched_throttle_admit_i           (sched_throttle_admit),
        .throttle_sched_admit_ok_o        (throttle_sched_admit_ok),
        .throttle_sched_admit_special_ok_o(throttle_sched_admit_special_ok),
        .sched_throttle_special_i         (sched_throttle_special),
        .sched_throttle_strobe_i          (sched_throttle_strobe),
        .sched_throttle_physics_i         (sched_throttle_physics),
        .sched_throttle_drop_i            (sched_throttle_drop),
        .sched_throttle_drop_later_i      (sched_throttle_drop_later),
        .throttle_sched_special_ok_o      (throttle_sched_special_ok),
        .throttle_sched_drop_o            (throttle_sched_drop),
        .throttle_sched_cause_o           (throttle_sched_cause),
        .throttle_special_choke_o         (throttle_special_choke),
        .throttle_special_error_o         (throttle_special_error)
    );

    // DISTRIBUTION
    sgt_dist u_dist (
        .clk_i             (clk_i),
        .rst_ni            (rst_n),
        .sched_dist_fire_i (sched_dist_fire),
        .sched_dist_type_i (sched_dist_type),
        .sched_dist_event_i(sched_dist_event),
        .strobe_o          (strobe_o),
        .lane_o            (lane_o)
    );

    // RECORD BUILDER
    sgt_record #(
        .NUM_SOURCES(NUM_SOURCES)
    ) u_record (
        .clk_i                             (clk_i),
        .rst_ni                            (rst_n),
        .run_start_i                       (run_start),
        .cfg_high_mark_i                   (cfg_high_mark),
        .cfg_low_mark_i                    (cfg_low_mark),
        .record_sched_capture_ready_o      (record_sched_capture_ready),
        .record_sched_free_beats_o         (record_sched_free_beats),
        .record_sched_alloc_addr_o         (record_sched_alloc_addr),
        .sched_record_capture_i            (sched_record_capture),
        .sched_record_capture_cand_i       (sched_record_capture_cand),
        .sched_record_capture_addr_i       (sched_record_capture_addr),
        .sched_record_capture_len_i        (sched_record_capture_len),
        .record_fifo_req_o                 (record_fifo_req),
        .record_fifo_seq_o                 (record_fifo_seq),
        .fifo_record_gnt_i                 (fifo_record_gnt),
        .fifo_record_valid_i               (fifo_record_valid),
        .fifo_record_prim_i                (fifo_record_prim),
        .record_merge_resolve_o            (record_merge_resolve),
        .record_merge_resolve_tag_o        (record_merge_resolve_tag),
        .sched_record_release_i            (sched_record_release),
        .sched_record_release_dropped_i    (sched_record_release_dropped),
        .sched_record_release_addr_i       (sched_record_release_addr),
        .sched_record_release_len_i        (sched_record_release_len),
        .sched_record_release_type_i       (sched_record_release_type),
        .sched_record_release_event_i      (sched_record_release_event),
        .sched_record_release_dead_count_i (sched_record_release_dead_count),
        .sched_record_release_dead_causes_i(sched_record_release_dead_causes),
        .sched_record_release_slot_i       (sched_record_release_slot),
        .record_sched_backpressure_o       (record_sched_backpressure),
        .record_sched_log_full_o           (record_sched_log_full),
        .m_axis_tvalid_o                   (m_axis_tvalid_o),
        .m_axis_tready_i                   (m_axis_tready_i),
        .m_axis_tdata_o                    (m_axis_tdata_o),
        .m_axis_tlast_o                    (m_axis_tlast_o),
        .record_ctrl_record_o              (record_ctrl_record)
    );

    assign tx_valid_o = 1'b0;
    assign tx_ctrl_o  = 1'b0;
    assign tx_data_o  = '0;
  end

  // LOCAL OUTBOUND LINK
  if (LOCAL_BUILD) begin : g_local
    logic      track_tx_valid;
    sgt_time_t track_tx_oldest;

    sgt_link_tx_track u_link_tx_track (
        .clk_i              (clk_i),
        .rst_ni             (rst_n),
        .run_start_i        (run_start),
        .merge_track_start_i(merge_coinc_valid),
        .merge_track_time_i (merge_coinc_ref_time),
        .cond_track_done_i  (cond_sched_valid || cond_merge_resolve),
        .track_tx_valid_o   (track_tx_valid),
        .track_tx_oldest_o  (track_tx_oldest)
    );

    sgt_link_tx u_link_tx (
        .clk_i              (clk_i),
        .rst_ni             (rst_n),
        .run_start_i        (run_start),
        .cfg_preset_i       (cfg_preset),
        .cfg_tx_source_id_i (cfg_tx_source_id),
        .cond_tx_valid_i    (cond_sched_valid),
        .cond_tx_time_i     (cond_sched_cand.ref_time),
        .cond_tx_accepted_i (cond_sched_cand.accepted),
        .merge_tx_frontier_i(merge_horizon_frontier),
        .track_tx_valid_i   (track_tx_valid),
        .track_tx_oldest_i  (track_tx_oldest),
        .tx_stats_valid_o   (sched_ctrl_outcome_valid),
        .tx_stats_outcome_o (sched_ctrl_outcome),
        .tx_stats_accepted_o(sched_ctrl_accepted),
        .tx_valid_o         (tx_valid_o),
        .tx_ctrl_o          (tx_ctrl_o),
        .tx_data_o          (tx_data_o)
    );

    // A candidate leaves the decision pipeline when it meets the queue, and no record reads its
    // primitives, so its pin is released at once.
    assign sched_merge_resolve      = cond_sched_valid;
    assign sched_merge_resolve_tag  = cond_sched_cand.tag;
    assign record_merge_resolve     = 1'b0;
    assign record_merge_resolve_tag = '0;
    assign record_fifo_req          = '0;
    for (genvar s = 0; s < NUM_SOURCES; s++) begin : g_record_port
      assign record_fifo_seq[s] = '0;
    end

    assign sched_ctrl_strobe = 1'b0;
    // The Local build decides a candidate in the cycle it leaves the condition stage, so its outcome
    // takes the epoch of that cycle and no candidate of an ended spill stays open.
    /* verilator lint_off UNUSEDSIGNAL */
    logic spill_end_unused;
    /* verilator lint_on UNUSEDSIGNAL */

    assign spill_end_unused = stats_sched_spill_end;
    assign sched_stats_epoch = stats_sched_epoch;
    assign sched_stats_bank_open = 1'b0;
    assign record_ctrl_record = 1'b0;
    assign sched_stats_special = 1'b0;
    assign sched_stats_special_drop = 1'b0;
    assign sched_stats_special_type = TYPE_PHYSICS;
    assign sched_stats_flush = 1'b0;
    assign sched_special_place = 1'b0;
    assign sched_special_calib_claim = 1'b0;
    assign sched_special_calib_slot = '0;
    assign sched_special_calib_busy = 1'b0;
    assign throttle_special_choke = 1'b0;
    assign throttle_special_error = 1'b0;
    assign sched_stats_flush_up = '0;
    assign sched_stats_flush_down = '0;
    assign sched_stats_flush_open_all = '0;
    assign sched_stats_flush_up_all = 1'b0;
    assign sched_stats_flush_down_all = 1'b0;
    for (genvar c = 0; c < NUM_CONDITIONS; c++) begin : g_flush
      assign sched_stats_flush_open[c] = '0;
    end

    assign m_axis_tvalid_o = 1'b0;
    assign m_axis_tdata_o  = '0;
    assign m_axis_tlast_o  = 1'b0;
    assign strobe_o        = 1'b0;
    assign lane_o          = '0;
  end

  // CONTROL AND STATISTICS
  logic [              15:0] ctrl_stats_addr;
  logic [              31:0] stats_ctrl_data;
  logic                      stats_ctrl_hit;
  logic                      cond_stats_valid;
  logic [NUM_CONDITIONS-1:0] cond_stats_matched;
  logic [NUM_CONDITIONS-1:0] cond_stats_accepted;

  logic                      ctrl_stats_read;
  logic                      ctrl_stats_spill_stop;
  logic                      stats_ctrl_bank_ready;
  logic                      stats_ctrl_bank_overwritten;
  logic                      special_ctrl_spill_start;
  logic                      special_ctrl_spill_stop;
  logic                      special_ctrl_spill_active;
  logic [NUM_TYPE_CODES-1:0] special_stats_merged;
  logic [NUM_TYPE_CODES-1:0] special_stats_suppressed;

  sgt_ctrl #(
      .NUM_SOURCES(NUM_SOURCES),
      .LOCAL_BUILD(LOCAL_BUILD)
  ) u_ctrl (
      .clk_i                        (clk_i),
      .rst_ni                       (rst_n),
      .run_start_i                  (run_start_i),
      .psel_i                       (psel_i),
      .penable_i                    (penable_i),
      .pwrite_i                     (pwrite_i),
      .paddr_i                      (paddr_i),
      .pwdata_i                     (pwdata_i),
      .pstrb_i                      (pstrb_i),
      .prdata_o                     (prdata_o),
      .pready_o                     (pready_o),
      .pslverr_o                    (pslverr_o),
      .ctrl_run_start_o             (run_start),
      .ctrl_now_o                   (now),
      .ctrl_now_next_o              (now_next),
      .cfg_preset_o                 (cfg_preset),
      .cfg_ref_source_o             (cfg_ref_source),
      .cfg_arrival_window_o         (cfg_arrival_window),
      .cfg_link_timeout_o           (cfg_link_timeout),
      .cfg_tx_source_id_o           (cfg_tx_source_id),
      .cfg_offset_o                 (cfg_offset),
      .cfg_trigger_enable_o         (cfg_trigger_enable),
      .cfg_enable_o                 (cfg_enable),
      .cfg_mult_o                   (cfg_mult),
      .cfg_half_width_o             (cfg_half_width),
      .cfg_half_width_max_o         (cfg_half_width_max),
      .cfg_thresh0_o                (cfg_thresh0),
      .cfg_thresh1_o                (cfg_thresh1),
      .cfg_late_timeout_o           (cfg_late_timeout),
      .cfg_cond_enable_o            (cfg_cond_enable),
      .cfg_prescale_o               (cfg_prescale),
      .cfg_prescale_clear_o         (cfg_prescale_clear),
      .cfg_codes_o                  (cfg_codes),
      .cfg_latency_o                (cfg_latency),
      .cfg_spacing_o                (cfg_spacing),
      .cfg_high_mark_o              (cfg_high_mark),
      .cfg_low_mark_o               (cfg_low_mark),
      .cfg_choke_enable_o           (cfg_choke_enable),
      .cfg_error_enable_o           (cfg_error_enable),
      .cfg_autochoke_period_o       (cfg_autochoke_period),
      .cfg_autochoke_high_o         (cfg_autochoke_high),
      .cfg_autochoke_low_o          (cfg_autochoke_low),
      .cfg_lock_enable_o            (cfg_lock_enable),
      .cfg_emu_depth_o              (cfg_emu_depth),
      .cfg_emu_readout_o            (cfg_emu_readout),
      .cfg_periodic_period_o        (cfg_periodic_period),
      .cfg_periodic_start_o         (cfg_periodic_start),
      .cfg_periodic_stop_o          (cfg_periodic_stop),
      .cfg_random_threshold_o       (cfg_random_threshold),
      .cfg_calib_offset_o           (cfg_calib_offset),
      .cfg_calib_period_o           (cfg_calib_period),
      .cfg_spill_mode_o             (cfg_spill_mode),
      .cfg_spill_period_o           (cfg_spill_period),
      .cfg_spill_length_o           (cfg_spill_length),
      .cfg_scaler_period_o          (cfg_scaler_period),
      .ctrl_lock_release_o          (ctrl_lock_release),
      .ctrl_calibrate_o             (ctrl_calibrate),
      .ctrl_scaler_o                (ctrl_scaler),
      .special_ctrl_spill_start_i   (special_ctrl_spill_start),
      .special_ctrl_spill_stop_i    (special_ctrl_spill_stop),
      .special_ctrl_spill_active_i  (special_ctrl_spill_active),
      .ctrl_merge_boundary_valid_o  (ctrl_merge_boundary_valid),
      .ctrl_merge_boundary_time_o   (ctrl_merge_boundary_time),
      .merge_ctrl_boundary_reached_i(merge_ctrl_boundary_reached),
      .merge_ctrl_start_i           (merge_coinc_valid),
      .stats_ctrl_bank_ready_i      (stats_ctrl_bank_ready),
      .stats_ctrl_bank_overwritten_i(stats_ctrl_bank_overwritten),
      .ctrl_stats_read_o            (ctrl_stats_read),
      .ctrl_stats_spill_stop_o      (ctrl_stats_spill_stop),
      .status_late_i                (horizon_merge_late),
      .status_link_down_i           (rx_ctrl_link_down),
      .status_watermark_valid_i     (fifo_watermark_valid),
      .status_gap_open_i            (fifo_gap_open),
      .status_level_i               (fifo_ctrl_level),
      .ctrl_stats_addr_o            (ctrl_stats_addr),
      .stats_ctrl_data_i            (stats_ctrl_data),
      .stats_ctrl_hit_i             (stats_ctrl_hit)
  );

  assign cond_stats_valid = cond_ctrl_outcome_valid || cond_sched_valid;
  assign cond_stats_matched = cond_sched_valid ? cond_sched_cand.matched : cond_ctrl_matched;
  assign cond_stats_accepted = cond_sched_valid ? cond_sched_cand.accepted : cond_ctrl_accepted;

  sgt_stats #(
      .NUM_SOURCES(NUM_SOURCES),
      .LOCAL_BUILD(LOCAL_BUILD)
  ) u_stats (
      .clk_i                        (clk_i),
      .rst_ni                       (rst_n),
      .run_start_i                  (run_start),
      .now_i                        (now),
      .ctrl_stats_spill_stop_i      (ctrl_stats_spill_stop),
      .merge_stats_frontier_i       (merge_horizon_frontier),
      .cond_stats_ref_time_i        (cond_sched_cand.ref_time),
      .stats_sched_epoch_o          (stats_sched_epoch),
      .stats_sched_spill_end_o      (stats_sched_spill_end),
      .sched_stats_epoch_i          (sched_stats_epoch),
      .sched_stats_bank_open_i      (sched_stats_bank_open),
      .rx_stats_error_i             (rx_ctrl_error),
      .rx_stats_commit_i            (rx_ctrl_commit),
      .rx_stats_commit_prims_i      (rx_ctrl_commit_prims),
      .horizon_stats_late_i         (horizon_ctrl_late_declared),
      .horizon_stats_rejoin_i       (horizon_ctrl_rejoined),
      .merge_stats_discard_i        (merge_ctrl_discard),
      .merge_stats_discard_flush_i  (merge_ctrl_discard_flush),
      .merge_stats_ref_skipped_i    (merge_ctrl_ref_skipped),
      .cond_stats_valid_i           (cond_stats_valid),
      .cond_stats_candidate_i       (cond_sched_valid),
      .cond_stats_outcome_i         (cond_ctrl_outcome),
      .cond_stats_matched_i         (cond_stats_matched),
      .cond_stats_accepted_i        (cond_stats_accepted),
      .sched_stats_valid_i          (sched_ctrl_outcome_valid),
      .sched_stats_outcome_i        (sched_ctrl_outcome),
      .sched_stats_accepted_i       (sched_ctrl_accepted),
      .sched_stats_strobe_i         (sched_ctrl_strobe),
      .record_stats_record_i        (record_ctrl_record),
      .sched_stats_special_i        (sched_stats_special),
      .sched_stats_special_type_i   (sched_stats_special_type),
      .sched_stats_special_drop_i   (sched_stats_special_drop),
      .special_stats_merged_i       (special_stats_merged),
      .special_stats_suppressed_i   (special_stats_suppressed),
      .sched_stats_flush_i          (sched_stats_flush),
      .sched_stats_flush_open_i     (sched_stats_flush_open),
      .sched_stats_flush_up_i       (sched_stats_flush_up),
      .sched_stats_flush_down_i     (sched_stats_flush_down),
      .sched_stats_flush_open_all_i (sched_stats_flush_open_all),
      .sched_stats_flush_up_all_i   (sched_stats_flush_up_all),
      .sched_stats_flush_down_all_i (sched_stats_flush_down_all),
      .ctrl_stats_addr_i            (ctrl_stats_addr),
      .ctrl_stats_read_i            (ctrl_stats_read),
      .stats_ctrl_data_o            (stats_ctrl_data),
      .stats_ctrl_hit_o             (stats_ctrl_hit),
      .stats_ctrl_bank_ready_o      (stats_ctrl_bank_ready),
      .stats_ctrl_bank_overwritten_o(stats_ctrl_bank_overwritten)
  );

  // SPECIAL TRIGGERS
  if (!LOCAL_BUILD) begin : g_special
    sgt_special u_special (
        .clk_i                      (clk_i),
        .rst_ni                     (rst_n),
        .run_start_i                (run_start),
        .now_i                      (now),
        .spill_start_i              (spill_start_i),
        .spill_stop_i               (spill_stop_i),
        .cfg_periodic_period_i      (cfg_periodic_period),
        .cfg_periodic_start_i       (cfg_periodic_start),
        .cfg_periodic_stop_i        (cfg_periodic_stop),
        .cfg_random_threshold_i     (cfg_random_threshold),
        .cfg_calib_offset_i         (cfg_calib_offset),
        .cfg_calib_period_i         (cfg_calib_period),
        .cfg_spill_mode_i           (cfg_spill_mode),
        .cfg_spill_period_i         (cfg_spill_period),
        .cfg_spill_length_i         (cfg_spill_length),
        .cfg_scaler_period_i        (cfg_scaler_period),
        .ctrl_calibrate_i           (ctrl_calibrate),
        .ctrl_scaler_i              (ctrl_scaler),
        .throttle_special_choke_i   (throttle_special_choke),
        .throttle_special_error_i   (throttle_special_error),
        .special_sched_req_o        (special_sched_req),
        .special_sched_type_o       (special_sched_type),
        .sched_special_place_i      (sched_special_place),
        .special_sched_calib_req_o  (special_sched_calib_req),
        .sched_special_calib_claim_i(sched_special_calib_claim),
        .sched_special_calib_slot_i (sched_special_calib_slot),
        .sched_special_calib_busy_i (sched_special_calib_busy),
        .calib_pulse_o              (calib_pulse_o),
        .special_ctrl_spill_start_o (special_ctrl_spill_start),
        .special_ctrl_spill_stop_o  (special_ctrl_spill_stop),
        .special_ctrl_spill_active_o(special_ctrl_spill_active),
        .special_stats_merged_o     (special_stats_merged),
        .special_stats_suppressed_o (special_stats_suppressed)
    );
  end else begin : g_spill
    // The Local build keeps the spill state for its settings switch and statistics only.
    sgt_special_spill u_spill (
        .clk_i             (clk_i),
        .rst_ni            (rst_n),
        .run_start_i       (run_start),
        .spill_start_i     (spill_start_i),
        .spill_stop_i      (spill_stop_i),
        .cfg_spill_mode_i  (cfg_spill_mode),
        .cfg_spill_period_i(cfg_spill_period),
        .cfg_spill_length_i(cfg_spill_length),
        .spill_start_o     (special_ctrl_spill_start),
        .spill_stop_o      (special_ctrl_spill_stop),
        .spill_active_o    (special_ctrl_spill_active)
    );

    assign special_sched_req        = 1'b0;
    assign special_sched_type       = TYPE_PHYSICS;
    assign special_sched_calib_req  = 1'b0;
    assign special_stats_merged     = '0;
    assign special_stats_suppressed = '0;
    assign calib_pulse_o            = 1'b0;
  end

endmodule
