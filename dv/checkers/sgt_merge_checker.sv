// Bound assertions for the time-ordered merge.
module sgt_merge_checker
  import sgt_pkg::*;
#(
    parameter int unsigned NUM_SOURCES = 16
) (
    input logic clk_i,
    input logic rst_ni,
    input logic run_start_i,
    // the merge's registered copies of the settings
    input logic [NUM_SOURCES-1:0] cfg_enable_i,
    input logic [HALF_WIDTH_W-1:0] cfg_half_width_i[NUM_SOURCES],
    input logic [HALF_WIDTH_W-1:0] cfg_half_width_max_i[NUM_SOURCES],
    input logic settings_change,
    input logic recompute,
    input logic [NUM_SOURCES-1:0] late_i,
    input fifo_entry_t [1:0] fifo_merge_head_i[NUM_SOURCES],
    input logic [1:0] fifo_merge_head_valid_i[NUM_SOURCES],
    input logic [NUM_SOURCES-1:0] fifo_merge_empty_i,
    input sgt_time_t fifo_merge_watermark_i[NUM_SOURCES],
    input logic [NUM_SOURCES-1:0] fifo_merge_watermark_valid_i,
    input fifo_seq_t fifo_merge_commit_seq_i[NUM_SOURCES],
    input logic [1:0] merge_fifo_pop_o[NUM_SOURCES],
    input fifo_seq_t merge_fifo_hold_o[NUM_SOURCES],
    input logic [NUM_SOURCES-1:0] merge_fifo_hold_valid_o,
    input logic cond_merge_resolve_i,
    input pin_tag_t cond_merge_resolve_tag_i,
    input logic sched_merge_resolve_i,
    input pin_tag_t sched_merge_resolve_tag_i,
    input logic record_merge_resolve_i,
    input pin_tag_t record_merge_resolve_tag_i,
    input logic merge_coinc_valid_o,
    input sgt_time_t merge_coinc_ref_time_o,
    input pin_tag_t merge_coinc_tag_o,
    input win_entry_t [WINDOW_DEPTH-1:0] merge_coinc_window_o[NUM_SOURCES],
    input logic [NUM_SOURCES-1:0] merge_coinc_late_o,
    input logic [NUM_SOURCES-1:0] merge_coinc_truncated_o,
    input logic [1:0] merge_ctrl_discard_o[NUM_SOURCES],
    input logic merge_ctrl_ref_skipped_o,
    input sgt_time_t merge_horizon_frontier_o,
    input logic frontier_valid,
    input logic ref_valid,
    input sgt_time_t ref_stamp,
    input sgt_time_t window_cutoff[NUM_SOURCES],
    input logic [PIN_TAG_W:0] pin_count,
    input logic [PIN_DEPTH-1:0] pin_used,
    input logic [PIN_DEPTH-1:0] pin_resolved,
    input logic pin_release,
    input pin_tag_t pin_head,
    input fifo_seq_t pin_range[PIN_DEPTH][NUM_SOURCES],
    input logic [1:0] window_load[NUM_SOURCES],
    input fifo_entry_t [1:0] window_load_entry[NUM_SOURCES],
    input logic [1:0] window_discard[NUM_SOURCES],
    input logic [1:0] ref_load,
    input logic [$clog2(WINDOW_DEPTH):0] queue_write,
    input logic [$clog2(WINDOW_DEPTH):0] queue_read,
    input logic [WINDOW_DEPTH-1:0] queue_head,
    input logic queue_empty,
    input logic window_cutoff_valid,
    input logic [NUM_SOURCES-1:0] ref_select,
    input logic [NUM_SOURCES-1:0] window_reference_n,
    input logic boundary_open,
    input sgt_time_t boundary_time,
    input logic boundary_ref_after,
    input logic boundary_frontier_after
);

  typedef logic signed [FIFO_SEQ_W-1:0] seq_diff_t;

  localparam int unsigned POPPED_DEPTH = 2 * WINDOW_DEPTH;

  typedef logic [$clog2(POPPED_DEPTH)-1:0] popped_t;

  logic [$clog2(WINDOW_DEPTH):0] queue_count;

  assign queue_count = queue_write - queue_read;

  default clocking cb @(posedge clk_i);
  endclocking

  /* verilator lint_off SYNCASYNCNET */  // assertions sample the asynchronous reset as a disable
  default disable iff (!rst_ni);
  /* verilator lint_on SYNCASYNCNET */

  // RUN AGE
  logic run_settled_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      run_settled_q <= 1'b0;
    end else begin
      run_settled_q <= !run_start_i;
    end
  end

  // START ORDER
  logic      last_valid_q;
  sgt_time_t last_time_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      last_valid_q <= 1'b0;
      last_time_q  <= '0;
    end else if (run_start_i) begin
      last_valid_q <= 1'b0;
    end else if (merge_coinc_valid_o) begin
      last_valid_q <= 1'b1;
      last_time_q  <= merge_coinc_ref_time_o;
    end
  end

  a_start_order :
  assert property (merge_coinc_valid_o && last_valid_q |-> !time_after(
      last_time_q, merge_coinc_ref_time_o
  ));

  // FRONTIER
  logic      frontier_valid_q;
  sgt_time_t frontier_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      frontier_valid_q <= 1'b0;
      frontier_q <= '0;
    end else begin
      frontier_valid_q <= frontier_valid;
      frontier_q <= merge_horizon_frontier_o;
    end
  end

  a_frontier_forward :
  assert property (run_settled_q && !run_start_i && frontier_valid_q |->
                   frontier_valid && !time_after(
      frontier_q, merge_horizon_frontier_o
  ));

  // The frontier of the output cycle is checked, which is at least that of the start decision.
  a_start_at_frontier :
  assert property (merge_coinc_valid_o |-> frontier_valid && !time_after(
      merge_horizon_frontier_o, merge_coinc_ref_time_o
  ));

  a_next_reference_at_frontier :
  assert property (ref_valid && frontier_valid |-> !time_after(
      merge_horizon_frontier_o, ref_stamp
  ));

  // SPILL BOUNDARY
  // The boundary flags are compared a cycle ahead, which holds only if the control block sends the
  // boundary time before it opens the boundary and keeps it until the boundary has closed.
  a_boundary_time_stable :
  assert property (boundary_open |-> $stable(boundary_time));

  a_boundary_ref_after :
  assert property (boundary_open && ref_valid |->
                   boundary_ref_after == !time_after(boundary_time, ref_stamp));

  a_boundary_frontier_after :
  assert property (boundary_open && frontier_valid |->
                   boundary_frontier_after == !time_after(boundary_time, merge_horizon_frontier_o));

  // START ONLY WHEN COMPLETE
  // A started reference was decided one cycle earlier, so the FIFO state is taken from that cycle.
  for (genvar s = 0; s < NUM_SOURCES; s++) begin : g_source
    sgt_time_t                    window_high;
    sgt_time_t                    window_low;
    logic                         full_in_range;
    logic                         entry_beyond;
    logic                         head_beyond;
    logic                         enable_q;
    logic      [HALF_WIDTH_W-1:0] half_width_q;
    logic                         head_valid_q;
    sgt_time_t                    head_stamp_q;
    logic                         empty_q;
    logic                         watermark_valid_q;
    sgt_time_t                    watermark_q;
    logic                         hold_valid_q;
    fifo_seq_t                    hold_q;
    logic      [HALF_WIDTH_W-1:0] cut_q;
    logic      [HALF_WIDTH_W-1:0] cut_prior_q;

    // PREVIOUS CYCLE
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        enable_q <= 1'b0;
        half_width_q <= '0;
        head_valid_q <= 1'b0;
        head_stamp_q <= '0;
        empty_q <= 1'b1;
        watermark_valid_q <= 1'b0;
        watermark_q <= '0;
        hold_valid_q <= 1'b0;
        hold_q <= '0;
        cut_q <= '0;
        cut_prior_q <= '0;
      end else begin
        enable_q <= cfg_enable_i[s];
        half_width_q <= cfg_half_width_i[s];
        head_valid_q <= fifo_merge_head_valid_i[s][0];
        head_stamp_q <= fifo_merge_head_i[s][0].prim.stamp;
        empty_q <= fifo_merge_empty_i[s];
        watermark_valid_q <= fifo_merge_watermark_valid_i[s];
        watermark_q <= fifo_merge_watermark_i[s];
        hold_valid_q <= merge_fifo_hold_valid_o[s];
        hold_q <= merge_fifo_hold_o[s];
        cut_q <= (late_i[s] && window_reference_n[s]) ? cfg_half_width_i[s] :
            cfg_half_width_max_i[s];
        cut_prior_q <= cut_q;
      end
    end

    assign window_high = merge_coinc_ref_time_o + TIME_W'(half_width_q);
    assign window_low  = merge_coinc_ref_time_o - TIME_W'(half_width_q);

    always_comb begin
      full_in_range = 1'b1;
      entry_beyond  = 1'b0;
      for (int e = 0; e < WINDOW_DEPTH; e++) begin
        full_in_range &= merge_coinc_window_o[s][e].valid && !time_after(
            window_low, merge_coinc_window_o[s][e].stamp
        ) && !time_after(
            merge_coinc_window_o[s][e].stamp, window_high
        );
        entry_beyond |= merge_coinc_window_o[s][e].valid && time_after(
            merge_coinc_window_o[s][e].stamp, window_high
        );
      end
    end

    // DRAINED WATERMARK
    // Every primitive committed after a cycle whose pops take every committed entry lies at or
    // after the watermark of that cycle. The latest such watermark is kept, and its copy of the
    // decision cycle is compared.
    fifo_seq_t popped_count_q;
    logic      drained_valid_q;
    sgt_time_t drained_q;
    logic      drained_valid_prior_q;
    sgt_time_t drained_prior_q;
    logic      drained_beyond;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        popped_count_q <= '0;
        drained_valid_q <= 1'b0;
        drained_q <= '0;
        drained_valid_prior_q <= 1'b0;
        drained_prior_q <= '0;
      end else begin
        drained_valid_prior_q <= drained_valid_q && !run_start_i;
        drained_prior_q <= drained_q;
        if (run_start_i) begin
          popped_count_q  <= '0;
          drained_valid_q <= 1'b0;
        end else begin
          popped_count_q <= popped_count_q + fifo_seq_t'(merge_fifo_pop_o[s]);
          if (fifo_merge_commit_seq_i[s] == popped_count_q + fifo_seq_t'(merge_fifo_pop_o[s])) begin
            drained_valid_q <= fifo_merge_watermark_valid_i[s];
            drained_q <= fifo_merge_watermark_i[s];
          end
        end
      end
    end

    assign drained_beyond = drained_valid_prior_q && time_after(drained_prior_q, window_high);

    assign head_beyond = head_valid_q ? time_after(
        head_stamp_q, window_high
    ) : (empty_q || entry_beyond || drained_beyond);

    a_watermark_passed :
    assert property (merge_coinc_valid_o && enable_q && !merge_coinc_late_o[s] |->
                     (watermark_valid_q && time_after(
        watermark_q, window_high
    )) || full_in_range);

    a_window_loaded :
    assert property (merge_coinc_valid_o && enable_q && !merge_coinc_late_o[s] &&
                     !merge_coinc_truncated_o[s] |-> head_beyond || full_in_range);

    // POPPED HEADS
    // The stamps of the latest popped heads give the entry just before the oldest in the window. At
    // most eight heads are popped after it, so sixteen slots keep it. An empty slot means that the
    // oldest is the first entry of the run.
    logic      [POPPED_DEPTH-1:0] popped_valid_q;
    fifo_seq_t                    popped_seq_q    [POPPED_DEPTH];
    sgt_time_t                    popped_stamp_q  [POPPED_DEPTH];
    fifo_seq_t                    before_seq;
    popped_t                      before_slot;
    logic                         before_known;
    logic                         before_in_range;
    logic                         complete;

    sgt_merge_popped_record #(
        .DEPTH(POPPED_DEPTH)
    ) u_popped (
        .clk_i            (clk_i),
        .rst_ni           (rst_ni),
        .run_start_i      (run_start_i),
        .fifo_merge_head_i(fifo_merge_head_i[s]),
        .merge_fifo_pop_o (merge_fifo_pop_o[s]),
        .popped_valid_o   (popped_valid_q),
        .popped_seq_o     (popped_seq_q),
        .popped_stamp_o   (popped_stamp_q)
    );

    assign before_seq = merge_coinc_window_o[s][0].seq - 1'b1;
    assign before_slot = popped_t'(before_seq);
    assign before_known = !popped_valid_q[before_slot] || popped_seq_q[before_slot] == before_seq;
    assign before_in_range = popped_valid_q[before_slot] && popped_seq_q[before_slot] == before_seq &&
        !time_after(
        window_low, popped_stamp_q[before_slot]
    ) && !time_after(
        popped_stamp_q[before_slot], window_high
    );

    // Complete at the decision: the watermark has passed T + hw and the first head lies beyond it,
    // or with no head shown the FIFO holds nothing committed, an entry lies beyond it or the FIFO
    // last drained at a watermark beyond it.
    assign complete = watermark_valid_q && time_after(watermark_q, window_high) && head_beyond;

    // A full window in range is truncated when a ninth primitive in range has left it or the source
    // was not complete at the decision, and clear otherwise. A ninth that has not yet reached the
    // heads leaves the source incomplete, so it needs no separate term.
    a_full_truncated :
    assert property (merge_coinc_valid_o && enable_q && !merge_coinc_late_o[s] && full_in_range &&
                     before_known |-> merge_coinc_truncated_o[s] == (before_in_range || !complete));

    // DISCARD CUTOFF
    // The cutoff is selected a cycle early and registered. Its half-width is hwmax, or HALF_WIDTH
    // alone while a source other than the reference source is late, taken from the late flag two
    // cycles before. With a reference it is T less that half-width once a settings change is
    // recomputed, and without one the frontier of the cycle before less that half-width.
    a_window_cutoff_reference :
    assert property (ref_valid && !settings_change && !recompute |->
                     window_cutoff[s] == ref_stamp - TIME_W'(cut_prior_q));

    a_window_cutoff_frontier :
    assert property (!ref_valid |-> window_cutoff[s] == frontier_q - TIME_W'(cut_prior_q));

    a_pop_within_heads :
    assert property (merge_fifo_pop_o[s] <= 2'(fifo_merge_head_valid_i[s][0]) +
                     2'(fifo_merge_head_valid_i[s][1]));

    // Window entries form a valid prefix, in time order and contiguous in FIFO sequence.
    for (genvar e = 1; e < WINDOW_DEPTH; e++) begin : g_entry
      a_window_order :
      assert property (merge_coinc_window_o[s][e].valid |->
                       merge_coinc_window_o[s][e-1].valid &&
                       !time_after(
          merge_coinc_window_o[s][e-1].stamp, merge_coinc_window_o[s][e].stamp
      ) && merge_coinc_window_o[s][e].seq == merge_coinc_window_o[s][e-1].seq + 1'b1);
    end

    // ONE FATE PER ENTRY
    // Every popped head is discarded or loaded, discards first, and loads keep time order.
    logic       loaded_valid_q;
    sgt_time_t  loaded_stamp_q;
    fifo_seq_t  loaded_seq_q;
    logic       loaded_now_q;
    logic       window_newest_valid;
    win_entry_t window_newest;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        loaded_valid_q <= 1'b0;
        loaded_stamp_q <= '0;
        loaded_seq_q   <= '0;
        loaded_now_q   <= 1'b0;
      end else begin
        loaded_now_q <= !run_start_i && window_load[s] != 2'd0;
        if (run_start_i) begin
          loaded_valid_q <= 1'b0;
        end else if (window_load[s] != 2'd0) begin
          loaded_valid_q <= 1'b1;
          loaded_stamp_q <= window_load_entry[s][window_load[s]-1'b1].prim.stamp;
          loaded_seq_q   <= window_load_entry[s][window_load[s]-1'b1].seq;
        end
      end
    end

    always_comb begin
      window_newest_valid = 1'b0;
      window_newest = '0;
      for (int e = 0; e < WINDOW_DEPTH; e++) begin
        if (merge_coinc_window_o[s][e].valid) begin
          window_newest_valid = 1'b1;
          window_newest = merge_coinc_window_o[s][e];
        end
      end
    end

    a_pop_one_fate :
    assert property (merge_fifo_pop_o[s] == window_discard[s] + window_load[s]);

    a_load_after_discard :
    assert property (window_load[s] != 2'd0 |->
                     window_load_entry[s][0] == fifo_merge_head_i[s][window_discard[s][0]]);

    a_load_pair :
    assert property (window_load[s] == 2'd2 |->
                     window_discard[s] == 2'd0 && window_load_entry[s][1] == fifo_merge_head_i[s][1]);

    a_load_time_order :
    assert property (!run_start_i && window_load[s] != 2'd0 && loaded_valid_q |-> !time_after(
        loaded_stamp_q, window_load_entry[s][0].prim.stamp
    ) && (window_load[s] != 2'd2 || !time_after(
        window_load_entry[s][0].prim.stamp, window_load_entry[s][1].prim.stamp
    )));

    a_load_newest :
    assert property (loaded_now_q |-> window_newest_valid && window_newest.seq == loaded_seq_q &&
                     window_newest.stamp == loaded_stamp_q);

    // HOLD
    for (genvar t = 0; t < PIN_DEPTH; t++) begin : g_pin
      a_hold_behind_pin :
      assert property (pin_used[t] |-> merge_fifo_hold_valid_o[s] &&
                       seq_diff_t'(pin_range[t][s] - merge_fifo_hold_o[s]) >= 0);
    end

    a_hold_forward :
    assert property (run_settled_q && !run_start_i && hold_valid_q && merge_fifo_hold_valid_o[s] |->
                     seq_diff_t'(merge_fifo_hold_o[s] - hold_q) >= 0);
  end

  // PIN QUEUE
  a_pin_no_overflow :
  assert property (merge_coinc_valid_o |-> pin_count < (PIN_TAG_W + 1)'(PIN_DEPTH));

  a_pin_tag_free :
  assert property (merge_coinc_valid_o |-> !pin_used[merge_coinc_tag_o]);

  a_cond_resolve_pinned :
  assert property (cond_merge_resolve_i && run_settled_q |-> pin_used[cond_merge_resolve_tag_i]);

  a_sched_resolve_pinned :
  assert property (sched_merge_resolve_i && run_settled_q |-> pin_used[sched_merge_resolve_tag_i]);

  a_record_resolve_pinned :
  assert property (record_merge_resolve_i && run_settled_q |->
                   pin_used[record_merge_resolve_tag_i]);

  // Each started reference gets exactly one outcome, and the pin queue releases a slot once it
  // and every older slot are resolved.
  a_cond_resolve_once :
  assert property (cond_merge_resolve_i && run_settled_q |->
                   !pin_resolved[cond_merge_resolve_tag_i]);

  a_sched_resolve_once :
  assert property (sched_merge_resolve_i && run_settled_q |->
                   !pin_resolved[sched_merge_resolve_tag_i]);

  a_record_resolve_once :
  assert property (record_merge_resolve_i && run_settled_q |->
                   !pin_resolved[record_merge_resolve_tag_i]);

  a_resolve_distinct :
  assert property (!(cond_merge_resolve_i && sched_merge_resolve_i &&
                     cond_merge_resolve_tag_i == sched_merge_resolve_tag_i) &&
                   !(cond_merge_resolve_i && record_merge_resolve_i &&
                     cond_merge_resolve_tag_i == record_merge_resolve_tag_i) &&
                   !(sched_merge_resolve_i && record_merge_resolve_i &&
                     sched_merge_resolve_tag_i == record_merge_resolve_tag_i));

  a_pin_release_resolved :
  assert property (pin_release |-> pin_used[pin_head] && pin_resolved[pin_head]);

  a_pin_release_at_once :
  assert property (!run_start_i && pin_used[pin_head] && pin_resolved[pin_head] |-> pin_release);

  a_reference_queue_bound :
  assert property (queue_count <= ($clog2(WINDOW_DEPTH) + 1)'(WINDOW_DEPTH));

  a_reference_queue_head :
  assert property (queue_head == WINDOW_DEPTH'(1) << queue_read[$clog2(WINDOW_DEPTH)-1:0]);

  a_reference_queue_empty :
  assert property (queue_empty == (queue_count == '0));

  // REGISTERED WINDOW CONTROL
  // Without a reference the cutoff is valid from the cycle after the frontier, and a run start
  // clears that cycle.
  logic frontier_valid_prior_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      frontier_valid_prior_q <= 1'b0;
    end else begin
      frontier_valid_prior_q <= frontier_valid && !run_start_i;
    end
  end

  a_window_cutoff_valid :
  assert property (window_cutoff_valid == (!settings_change && !recompute &&
                   (ref_valid || (frontier_valid_prior_q && queue_empty))));

  a_window_reference_copy :
  assert property (window_reference_n == ~ref_select);

  // Every reference loaded from the reference source starts once, unless a run start drops it.
  localparam int unsigned WAITING_W = $clog2(WINDOW_DEPTH) + 2;

  typedef logic [WAITING_W-1:0] waiting_t;

  waiting_t waiting_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      waiting_q <= '0;
    end else if (run_start_i) begin
      waiting_q <= '0;
    end else begin
      waiting_q <= waiting_q + waiting_t'(ref_load) - waiting_t'(merge_coinc_valid_o);
    end
  end

  a_reference_once :
  assert property (waiting_q == waiting_t'(queue_count) + waiting_t'(ref_valid) +
                   waiting_t'(merge_coinc_valid_o));

  // SKIP COUNTS
  // Both counters of a skipped reference take it in the same cycle.
  logic [NUM_SOURCES-1:0] ref_select_prior_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ref_select_prior_q <= '0;
    end else begin
      ref_select_prior_q <= ref_select;
    end
  end

  for (genvar s = 0; s < NUM_SOURCES; s++) begin : g_skip_count
    a_skip_counts_agree :
    assert property (ref_select_prior_q[s] |->
                     merge_ctrl_discard_o[s] == {1'b0, merge_ctrl_ref_skipped_o});
  end

  // COVER POINTS
  cover_reference_skipped :
  cover property (merge_ctrl_ref_skipped_o);

  cover_reference_skipped_with_frontier :
  cover property (merge_ctrl_ref_skipped_o && frontier_valid);

  cover_start_back_to_back :
  cover property (merge_coinc_valid_o [* 4]);

  cover_pins_full :
  cover property (pin_count == (PIN_TAG_W + 1)'(PIN_DEPTH));

  cover_window_truncated :
  cover property (merge_coinc_valid_o && merge_coinc_truncated_o != '0);

  cover_late_source_in_window :
  cover property (merge_coinc_valid_o && merge_coinc_late_o != '0);

endmodule

bind sgt_merge sgt_merge_checker #(
    .NUM_SOURCES(NUM_SOURCES)
) u_merge_checker (
    .clk_i                       (clk_i),
    .rst_ni                      (rst_ni),
    .run_start_i                 (run_start_i),
    .cfg_enable_i                (enable_q),
    .cfg_half_width_i            (half_width_q),
    .cfg_half_width_max_i        (half_width_max_q),
    .settings_change             (settings_change_q),
    .recompute                   (recompute_q),
    .late_i                      (horizon_merge_late_i),
    .fifo_merge_head_i           (fifo_merge_head_i),
    .fifo_merge_head_valid_i     (fifo_merge_head_valid_i),
    .fifo_merge_empty_i          (fifo_merge_empty_i),
    .fifo_merge_watermark_i      (fifo_merge_watermark_i),
    .fifo_merge_watermark_valid_i(fifo_merge_watermark_valid_i),
    .fifo_merge_commit_seq_i     (fifo_merge_commit_seq_i),
    .merge_fifo_pop_o            (merge_fifo_pop_o),
    .merge_fifo_hold_o           (merge_fifo_hold_o),
    .merge_fifo_hold_valid_o     (merge_fifo_hold_valid_o),
    .cond_merge_resolve_i        (cond_merge_resolve_i),
    .cond_merge_resolve_tag_i    (cond_merge_resolve_tag_i),
    .sched_merge_resolve_i       (sched_merge_resolve_i),
    .sched_merge_resolve_tag_i   (sched_merge_resolve_tag_i),
    .record_merge_resolve_i      (record_merge_resolve_i),
    .record_merge_resolve_tag_i  (record_merge_resolve_tag_i),
    .merge_coinc_valid_o         (merge_coinc_valid_o),
    .merge_coinc_ref_time_o      (merge_coinc_ref_time_o),
    .merge_coinc_tag_o           (merge_coinc_tag_o),
    .merge_coinc_window_o        (merge_coinc_window_o),
    .merge_coinc_late_o          (merge_coinc_late_o),
    .merge_coinc_truncated_o     (merge_coinc_truncated_o),
    .merge_ctrl_discard_o        (merge_ctrl_discard_o),
    .merge_ctrl_ref_skipped_o    (merge_ctrl_ref_skipped_o),
    .merge_horizon_frontier_o    (merge_horizon_frontier_o),
    .frontier_valid              (frontier_valid_q),
    .ref_valid                   (ref_valid_q),
    .ref_stamp                   (ref_stamp_q),
    .window_cutoff               (window_cutoff_q),
    .pin_count                   (pin_count),
    .pin_used                    (u_pins.used_q),
    .pin_resolved                (u_pins.resolved_q),
    .pin_release                 (u_pins.pop),
    .pin_head                    (u_pins.head_slot),
    .pin_range                   (u_pins.range_q),
    .window_load                 (window_load),
    .window_load_entry           (window_load_entry),
    .window_discard              (window_discard),
    .ref_load                    (ref_load),
    .queue_write                 (queue_write_q),
    .queue_read                  (queue_read_q),
    .queue_head                  (queue_head_q),
    .queue_empty                 (queue_empty_q),
    .window_cutoff_valid         (window_cutoff_valid_q),
    .ref_select                  (ref_select_q),
    .window_reference_n          (window_reference_n_q),
    .boundary_open               (boundary_open),
    .boundary_time               (boundary_time_q),
    .boundary_ref_after          (boundary_ref_after_q),
    .boundary_frontier_after     (boundary_frontier_after_q)
);
