// Bounded check of the discard cutoff of a late source with two sources.
module merge_cut_props
  import sgt_pkg::*;
#(
    parameter int unsigned SOURCES = 2
) (
    input logic                           clk_i,
    input logic                           rst_ni,
    input logic                           run_start_i,
    input logic        [    SOURCE_W-1:0] cfg_ref_source_i,
    input logic        [     SOURCES-1:0] cfg_enable_i,
    input logic        [HALF_WIDTH_W-1:0] cfg_half_width_i            [SOURCES],
    input logic        [HALF_WIDTH_W-1:0] cfg_half_width_max_i        [SOURCES],
    input logic        [   PAYLOAD_W-1:0] cfg_thresh0_i               [SOURCES],
    input logic        [   PAYLOAD_W-1:0] cfg_thresh1_i               [SOURCES],
    input fifo_entry_t [             1:0] fifo_merge_head_i           [SOURCES],
    input logic        [             1:0] fifo_merge_head_valid_i     [SOURCES],
    input logic        [     SOURCES-1:0] fifo_merge_empty_i,
    input sgt_time_t                      fifo_merge_watermark_i      [SOURCES],
    input logic        [     SOURCES-1:0] fifo_merge_watermark_valid_i,
    input fifo_seq_t                      fifo_merge_commit_seq_i     [SOURCES],
    input sgt_time_t                      horizon_merge_time_i,
    input logic                           horizon_merge_valid_i,
    input logic        [     SOURCES-1:0] horizon_merge_late_i,
    input logic        [     SOURCES-1:0] horizon_merge_rejoined_i,
    input logic                           cond_merge_resolve_i,
    input pin_tag_t                       cond_merge_resolve_tag_i,
    input logic                           sched_merge_resolve_i,
    input pin_tag_t                       sched_merge_resolve_tag_i,
    input logic                           record_merge_resolve_i,
    input pin_tag_t                       record_merge_resolve_tag_i,
    input logic                           ctrl_merge_boundary_valid_i,
    input sgt_time_t                      ctrl_merge_boundary_time_i
);

  localparam int unsigned TOP_W = 32;  // time bits held at zero

  logic        [             1:0] pop         [SOURCES];
  fifo_seq_t                      hold        [SOURCES];
  logic        [     SOURCES-1:0] hold_valid;
  sgt_time_t                      retire;
  sgt_time_t                      frontier;
  logic                           start_valid;
  sgt_time_t                      start_time;
  pin_tag_t                       start_tag;
  win_entry_t  [WINDOW_DEPTH-1:0] start_window[SOURCES];
  logic        [     SOURCES-1:0] start_late;
  logic        [     SOURCES-1:0] start_truncated;
  logic        [             1:0] discard     [SOURCES];
  logic                           skipped;
  logic                           boundary_reached;

  sgt_merge #(
      .NUM_SOURCES(SOURCES)
  ) u_merge (
      .clk_i                        (clk_i),
      .rst_ni                       (rst_ni),
      .run_start_i                  (run_start_i),
      .cfg_ref_source_i             (cfg_ref_source_i),
      .cfg_enable_i                 (cfg_enable_i),
      .cfg_half_width_i             (cfg_half_width_i),
      .cfg_half_width_max_i         (cfg_half_width_max_i),
      .cfg_thresh0_i                (cfg_thresh0_i),
      .cfg_thresh1_i                (cfg_thresh1_i),
      .fifo_merge_head_i            (fifo_merge_head_i),
      .fifo_merge_head_valid_i      (fifo_merge_head_valid_i),
      .fifo_merge_empty_i           (fifo_merge_empty_i),
      .fifo_merge_watermark_i       (fifo_merge_watermark_i),
      .fifo_merge_watermark_valid_i (fifo_merge_watermark_valid_i),
      .fifo_merge_commit_seq_i      (fifo_merge_commit_seq_i),
      .merge_fifo_pop_o             (pop),
      .merge_fifo_hold_o            (hold),
      .merge_fifo_hold_valid_o      (hold_valid),
      .merge_fifo_retire_o          (retire),
      .horizon_merge_time_i         (horizon_merge_time_i),
      .horizon_merge_valid_i        (horizon_merge_valid_i),
      .horizon_merge_late_i         (horizon_merge_late_i),
      .horizon_merge_rejoined_i     (horizon_merge_rejoined_i),
      .merge_horizon_frontier_o     (frontier),
      .cond_merge_resolve_i         (cond_merge_resolve_i),
      .cond_merge_resolve_tag_i     (cond_merge_resolve_tag_i),
      .sched_merge_resolve_i        (sched_merge_resolve_i),
      .sched_merge_resolve_tag_i    (sched_merge_resolve_tag_i),
      .record_merge_resolve_i       (record_merge_resolve_i),
      .record_merge_resolve_tag_i   (record_merge_resolve_tag_i),
      .merge_coinc_valid_o          (start_valid),
      .merge_coinc_ref_time_o       (start_time),
      .merge_coinc_tag_o            (start_tag),
      .merge_coinc_window_o         (start_window),
      .merge_coinc_late_o           (start_late),
      .merge_coinc_truncated_o      (start_truncated),
      .merge_ctrl_discard_o         (discard),
      .merge_ctrl_ref_skipped_o     (skipped),
      .ctrl_merge_boundary_valid_i  (ctrl_merge_boundary_valid_i),
      .ctrl_merge_boundary_time_i   (ctrl_merge_boundary_time_i),
      .merge_ctrl_boundary_reached_o(boundary_reached)
  );

  // RESET AND HISTORY
  logic init_q = 1'b1;
  logic first_q = 1'b0;

  always_ff @(posedge clk_i) begin
    init_q  <= 1'b0;
    first_q <= init_q;
  end

  fifo_seq_t popped_q[SOURCES];
  logic [SOURCES-1:0] popped_valid_q;
  sgt_time_t popped_stamp_q[SOURCES];
  logic [SOURCES-1:0] late_prior_q;
  logic [SOURCES-1:0] late_before_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      popped_valid_q <= '0;
      late_prior_q <= '0;
      late_before_q <= '0;
      for (int s = 0; s < SOURCES; s++) begin
        popped_q[s] <= '0;
        popped_stamp_q[s] <= '0;
      end
    end else begin
      late_prior_q  <= horizon_merge_late_i;
      late_before_q <= late_prior_q;
      if (run_start_i) begin
        popped_valid_q <= '0;
        for (int s = 0; s < SOURCES; s++) begin
          popped_q[s] <= '0;
        end
      end else begin
        for (int s = 0; s < SOURCES; s++) begin
          popped_q[s] <= popped_q[s] + fifo_seq_t'(pop[s]);
          if (pop[s] != 2'd0) begin
            popped_valid_q[s] <= 1'b1;
            popped_stamp_q[s] <= fifo_merge_head_i[s][pop[s]-1'b1].prim.stamp;
          end
        end
      end
    end
  end

  // ENVIRONMENT
  // Source 0 is the reference source, and the first cycle after reset is a run start. Each FIFO
  // shows its oldest unpopped entries as a prefix, numbered in pop order, in time order and below
  // 2^16 fine steps. Every other input is free, the late flags and the settings included.
  assume property (@(posedge clk_i) rst_ni == !init_q);
  assume property (@(posedge clk_i) !first_q || run_start_i);
  assume property (@(posedge clk_i) cfg_ref_source_i == '0);

  for (genvar s = 0; s < SOURCES; s++) begin : g_fifo
    assume property (@(posedge clk_i) !fifo_merge_head_valid_i[s][1]
        || fifo_merge_head_valid_i[s][0]);
    assume property (@(posedge clk_i) !fifo_merge_head_valid_i[s][0]
        || fifo_merge_head_i[s][0].seq == popped_q[s]);
    assume property (@(posedge clk_i) !fifo_merge_head_valid_i[s][1]
        || fifo_merge_head_i[s][1].seq == popped_q[s] + 1'b1);
    assume property (@(posedge clk_i) !fifo_merge_head_valid_i[s][0] || !popped_valid_q[s]
        || !time_after(
        popped_stamp_q[s], fifo_merge_head_i[s][0].prim.stamp
    ));
    assume property (@(posedge clk_i) !fifo_merge_head_valid_i[s][1] || !time_after(
        fifo_merge_head_i[s][0].prim.stamp, fifo_merge_head_i[s][1].prim.stamp
    ));
    assume property (@(posedge clk_i) fifo_merge_head_i[s][0].prim.stamp[TIME_W-1-:TOP_W] == '0);
    assume property (@(posedge clk_i) fifo_merge_head_i[s][1].prim.stamp[TIME_W-1-:TOP_W] == '0);
  end

  // LATE SOURCE CUTOFF
  // From the second cycle of its late state on, the other source's entries are cut at T - hw of
  // the held reference, the low edge of its window, whenever the cutoff is valid and no catch-up
  // runs. Before that the cutoff still has hwmax.
  logic late_cut;

  assign late_cut = rst_ni && !run_start_i && horizon_merge_late_i[1] && late_prior_q[1] &&
      late_before_q[1] && u_merge.window_cutoff_valid_q && u_merge.ref_valid_q &&
      !u_merge.recompute_q && !u_merge.g_window[1].u_window.catch_q;

  always_comb assert (!late_cut
      || u_merge.g_window[1].u_window.window_cutoff_q == u_merge.ref_low_q[1]);

  // The reference source and a source that is not late keep the cutoff of hwmax.
  logic wide_cut;

  assign wide_cut = rst_ni && !run_start_i && !late_prior_q[1] && !late_before_q[1] &&
      u_merge.window_cutoff_valid_q && u_merge.ref_valid_q && !u_merge.recompute_q;

  always_comb assert (!wide_cut || u_merge.window_cutoff_q[1]
      == u_merge.ref_stamp_q - TIME_W'(u_merge.half_width_max_q[1]));
  always_comb assert (!rst_ni || run_start_i || !u_merge.window_cutoff_valid_q
      || !u_merge.ref_valid_q || u_merge.recompute_q || u_merge.window_cutoff_q[0]
      == u_merge.ref_stamp_q - TIME_W'(u_merge.half_width_max_q[0]));

`ifdef COVER
  cover property (@(posedge clk_i) late_cut
      && u_merge.half_width_q[1] != u_merge.half_width_max_q[1]);
`endif

endmodule
