// Proof wrapper of the whole merge with two sources.
`include "invariant.svh"

module merge_props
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
  localparam int unsigned SLOT_W = $clog2(WINDOW_DEPTH);
  localparam int unsigned REF_PTR_W = SLOT_W + 1;
  localparam int unsigned DEPTH_W = $clog2(WINDOW_DEPTH + 1);

  typedef logic [REF_PTR_W-1:0] ref_pointer_t;
  typedef logic [SLOT_W-1:0] slot_t;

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
      .clk_i                       (clk_i),
      .rst_ni                      (rst_ni),
      .run_start_i                 (run_start_i),
      .cfg_ref_source_i            (cfg_ref_source_i),
      .cfg_enable_i                (cfg_enable_i),
      .cfg_half_width_i            (cfg_half_width_i),
      .cfg_half_width_max_i        (cfg_half_width_max_i),
      .cfg_thresh0_i               (cfg_thresh0_i),
      .cfg_thresh1_i               (cfg_thresh1_i),
      .fifo_merge_head_i           (fifo_merge_head_i),
      .fifo_merge_head_valid_i     (fifo_merge_head_valid_i),
      .fifo_merge_empty_i          (fifo_merge_empty_i),
      .fifo_merge_watermark_i      (fifo_merge_watermark_i),
      .fifo_merge_watermark_valid_i(fifo_merge_watermark_valid_i),
      .fifo_merge_commit_seq_i     (fifo_merge_commit_seq_i),
      .merge_fifo_pop_o            (pop),
      .merge_fifo_hold_o           (hold),
      .merge_fifo_hold_valid_o     (hold_valid),
      .merge_fifo_retire_o         (retire),
      .horizon_merge_time_i        (horizon_merge_time_i),
      .horizon_merge_valid_i       (horizon_merge_valid_i),
      .horizon_merge_late_i        (horizon_merge_late_i),
      .horizon_merge_rejoined_i    (horizon_merge_rejoined_i),
      .merge_horizon_frontier_o    (frontier),
      .cond_merge_resolve_i        (cond_merge_resolve_i),
      .cond_merge_resolve_tag_i    (cond_merge_resolve_tag_i),
      .sched_merge_resolve_i       (sched_merge_resolve_i),
      .sched_merge_resolve_tag_i   (sched_merge_resolve_tag_i),
      .record_merge_resolve_i      (record_merge_resolve_i),
      .record_merge_resolve_tag_i  (record_merge_resolve_tag_i),
      .merge_coinc_valid_o         (start_valid),
      .merge_coinc_ref_time_o      (start_time),
      .merge_coinc_tag_o           (start_tag),
      .merge_coinc_window_o        (start_window),
      .merge_coinc_late_o          (start_late),
      .merge_coinc_truncated_o     (start_truncated),
      .merge_ctrl_discard_o        (discard),
      .merge_ctrl_ref_skipped_o    (skipped),
      .ctrl_merge_boundary_valid_i (ctrl_merge_boundary_valid_i),
      .ctrl_merge_boundary_time_i  (ctrl_merge_boundary_time_i),
      .merge_ctrl_boundary_reached_o(boundary_reached)
  );

  // RESET AND HISTORY
  logic init_q = 1'b1;
  logic first_q = 1'b0;

  always_ff @(posedge clk_i) begin
    init_q  <= 1'b0;
    first_q <= init_q;
  end

  logic [SOURCE_W-1:0] ref_source_q;

  always_ff @(posedge clk_i) begin
    ref_source_q <= cfg_ref_source_i;
  end

  logic [1:0] ref_load;
  fifo_entry_t [1:0] ref_load_entry;
  ref_pointer_t queue_count;
  slot_t queue_read;

  assign ref_load = u_merge.ref_load;
  assign ref_load_entry = u_merge.ref_load_entry;
  assign queue_count = u_merge.queue_write_q - u_merge.queue_read_q;
  assign queue_read = u_merge.queue_read_q[SLOT_W-1:0];

  // The FIFO model of each source numbers its entries from 0 at a run start and remembers the
  // last popped time.
  fifo_seq_t popped_q[SOURCES];
  logic [SOURCES-1:0] popped_valid_q;
  sgt_time_t popped_stamp_q[SOURCES];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      popped_valid_q <= '0;
      for (int s = 0; s < SOURCES; s++) begin
        popped_q[s] <= '0;
        popped_stamp_q[s] <= '0;
      end
    end else if (run_start_i) begin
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

  // The last reference loaded from the reference source, the last start, and the references
  // loaded but not yet started, all counted from the run start.
  logic loaded_valid_q;
  sgt_time_t loaded_stamp_q;
  logic started_q;
  sgt_time_t started_stamp_q;
  logic [DEPTH_W:0] waiting_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      loaded_valid_q <= 1'b0;
      loaded_stamp_q <= '0;
      started_q <= 1'b0;
      started_stamp_q <= '0;
      waiting_q <= '0;
    end else if (run_start_i) begin
      loaded_valid_q <= 1'b0;
      started_q <= 1'b0;
      waiting_q <= '0;
    end else begin
      waiting_q <= waiting_q + (DEPTH_W + 1)'(ref_load) - (DEPTH_W + 1)'(start_valid);
      if (ref_load != 2'd0) begin
        loaded_valid_q <= 1'b1;
        loaded_stamp_q <= ref_load_entry[ref_load-1'b1].prim.stamp;
      end
      if (start_valid) begin
        started_q <= 1'b1;
        started_stamp_q <= start_time;
      end
    end
  end

  // ENVIRONMENT
  // The reference source is a fixed setting below SOURCES, and the first cycle after reset is a run
  // start, because the source changes only while stopped and the next run start clears the merge.
  assume property (@(posedge clk_i) rst_ni == !init_q);
  assume property (@(posedge clk_i) !first_q || run_start_i);
`ifdef REF_SOURCE
  assume property (@(posedge clk_i) cfg_ref_source_i == SOURCE_W'(`REF_SOURCE));
`else
  assume property (@(posedge clk_i) cfg_ref_source_i < SOURCE_W'(SOURCES));
  assume property (@(posedge clk_i) init_q || cfg_ref_source_i == ref_source_q);
`endif

  // Each FIFO shows its oldest unpopped entries as a prefix, numbered in pop order, and keeps time
  // order. Times stay below 2^16 fine steps, so the modular compare is the plain compare.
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

  // INVARIANTS
  // Each task of merge.sby asserts a few groups and assumes the rest one cycle earlier (see
  // invariant.svh), and every group is asserted in exactly one task. Group 6 also assumes groups 5
  // and 8 in its own cycle, so it must never share a task with them, and elaboration stops if it does.

  // ONE FATE PER ENTRY
  // Every pop is a valid head, the popped heads are discarded first and loaded after, and every
  // loaded reference starts once unless a run start drops it.
  for (genvar s = 0; s < SOURCES; s++) begin : g_fate
    logic [1:0] window_load;
    logic [1:0] window_discard;
    fifo_entry_t [1:0] window_load_entry;

    assign window_load = u_merge.window_load[s];
    assign window_discard = u_merge.window_discard[s];
    assign window_load_entry = u_merge.window_load_entry[s];

    `INVARIANT(1, g_pop_fate, !rst_ni || pop[s] == window_discard + window_load)
    `INVARIANT(1, g_pop_heads, !rst_ni
        || pop[s] <= 2'(fifo_merge_head_valid_i[s][0]) + 2'(fifo_merge_head_valid_i[s][1]))
    `INVARIANT(1, g_load_first, !rst_ni || window_load == 2'd0
        || window_load_entry[0] == fifo_merge_head_i[s][window_discard[0]])
    `INVARIANT(1, g_load_pair, !rst_ni || window_load != 2'd2
        || (window_discard == 2'd0 && window_load_entry[1] == fifo_merge_head_i[s][1]))
  end

  `INVARIANT(6, g_queue_bound, !rst_ni || queue_count <= REF_PTR_W'(WINDOW_DEPTH))
  `INVARIANT(2, g_reference_once, !rst_ni || waiting_q == (DEPTH_W + 1)'(queue_count)
      + (DEPTH_W + 1)'(u_merge.ref_valid_q) + (DEPTH_W + 1)'(start_valid))

  // START ORDER
  `INVARIANT(28, g_start_order, !rst_ni || !start_valid || !started_q
      || !time_after(started_stamp_q, start_time))

`ifdef COVER
  cover property (@(posedge clk_i) rst_ni && !run_start_i && start_valid && started_q
      && time_after(start_time, started_stamp_q) && queue_count >= REF_PTR_W'(2));
`endif

  // INDUCTION HELPERS
  // The select is the decoded setting after the first run start, the windows' copy is its
  // complement, the queue head is the one-hot read slot and every stored time keeps its top bits at
  // zero.
  for (genvar s = 0; s < SOURCES; s++) begin : g_select
    `INVARIANT(3, g_select, !rst_ni || first_q
        || u_merge.ref_select_q[s] == (cfg_ref_source_i == SOURCE_W'(s)))
    `INVARIANT(3, g_window_select, !rst_ni || u_merge.window_reference_n_q[s] == !u_merge.ref_select_q[s])
    `INVARIANT(4, g_popped_top, !rst_ni || popped_stamp_q[s][TIME_W-1-:TOP_W] == '0)
  end

  `INVARIANT(3, g_head_slot, !rst_ni || u_merge.queue_head_q == WINDOW_DEPTH'(1) << queue_read)
  `INVARIANT(3, g_queue_empty, !rst_ni || u_merge.queue_empty_q == (queue_count == '0))

  // The registered cutoff valid flag equals its terms in the present cycle. The frontier term is
  // the frontier flag of the cycle before, cleared by a run start.
  logic frontier_valid_prior_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      frontier_valid_prior_q <= 1'b0;
    end else begin
      frontier_valid_prior_q <= u_merge.frontier_valid_q && !run_start_i;
    end
  end

  `INVARIANT(3, g_cutoff_valid, !rst_ni || u_merge.window_cutoff_valid_q
      == (!u_merge.settings_change_q && !u_merge.recompute_q && (u_merge.ref_valid_q
      || (frontier_valid_prior_q && u_merge.queue_empty_q))))
  `INVARIANT(4, g_ref_top, !rst_ni || u_merge.ref_stamp_q[TIME_W-1-:TOP_W] == '0)
  `INVARIANT(4, g_start_top, !rst_ni || u_merge.start_stamp_q[TIME_W-1-:TOP_W] == '0)
  `INVARIANT(4, g_loaded_top, !rst_ni || loaded_stamp_q[TIME_W-1-:TOP_W] == '0)
  `INVARIANT(4, g_started_top, !rst_ni || started_stamp_q[TIME_W-1-:TOP_W] == '0)

  for (genvar i = 0; i < WINDOW_DEPTH; i++) begin : g_slot
    `INVARIANT(4, g_slot_top, !rst_ni || u_merge.queue_stamp_q[i][TIME_W-1-:TOP_W] == '0)
  end

  // The cutoff of a held reference lies at most the widest half width below it.
  for (genvar s = 0; s < SOURCES; s++) begin : g_cutoff
    `INVARIANT(4, g_cutoff, !rst_ni || !u_merge.ref_valid_q
        || (u_merge.ref_stamp_q - u_merge.window_cutoff_q[s]) < TIME_W'(1 << HALF_WIDTH_W))
  end

  // Each window's copy of its cutoff equals the merge's register, and its entry cutoff is the
  // catch-up cutoff or that copy.
  for (genvar s = 0; s < SOURCES; s++) begin : g_cutoff_copy
    `INVARIANT(4, g_cutoff_copy, !rst_ni
        || u_merge.g_window[s].u_window.cutoff_q == u_merge.window_cutoff_q[s])
    `INVARIANT(4, g_entry_cutoff, !rst_ni || u_merge.g_window[s].u_window.window_cutoff_q
        == (u_merge.g_window[s].u_window.catch_q ? u_merge.g_window[s].u_window.catch_cutoff_q
        : u_merge.g_window[s].u_window.cutoff_q))
  end

  // Everything waiting in the merge is at or after the last start, in time order, and at or before
  // the last loaded reference, which the last pop does not precede. Queue slots are named by their
  // place, and their offset from the read slot gives their order.
  logic ref_valid;
  sgt_time_t ref_stamp;
  logic queue_any;
  sgt_time_t queue_head_stamp;
  slot_t queue_offset[WINDOW_DEPTH];

  assign ref_valid = u_merge.ref_valid_q;
  assign ref_stamp = u_merge.ref_stamp_q;
  assign queue_any = queue_count != '0;
  assign queue_head_stamp = u_merge.queue_head_stamp;

  for (genvar i = 0; i < WINDOW_DEPTH; i++) begin : g_queue
    assign queue_offset[i] = slot_t'(i) - queue_read;

    for (genvar j = 0; j < WINDOW_DEPTH; j++) begin : g_earlier
      if (j != i) begin : g_other
        `INVARIANT(100 + i, g_order, !rst_ni || queue_offset[j] >= queue_offset[i]
            || REF_PTR_W'(queue_offset[i]) >= queue_count
            || !time_after(u_merge.queue_stamp_q[j], u_merge.queue_stamp_q[i]))
      end
    end
    `INVARIANT(130 + i, g_after_ref, !rst_ni || !ref_valid
        || REF_PTR_W'(queue_offset[i]) >= queue_count
        || !time_after(ref_stamp, u_merge.queue_stamp_q[i]))
    `INVARIANT(110 + i, g_before_loaded, !rst_ni || REF_PTR_W'(queue_offset[i]) >= queue_count
        || (loaded_valid_q && !time_after(u_merge.queue_stamp_q[i], loaded_stamp_q)))
    `INVARIANT(31, g_last, !rst_ni || REF_PTR_W'(queue_offset[i]) + 1'b1 != queue_count
        || (loaded_valid_q && u_merge.queue_stamp_q[i] == loaded_stamp_q))
  end

  `INVARIANT(20, g_ref_loaded, !rst_ni || !ref_valid
      || (loaded_valid_q && !time_after(ref_stamp, loaded_stamp_q)))
  `INVARIANT(21, g_ref_queue, !rst_ni || !ref_valid || !queue_any
      || !time_after(ref_stamp, queue_head_stamp))
  `INVARIANT(22, g_start_loaded, !rst_ni || !start_valid
      || (loaded_valid_q && !time_after(start_time, loaded_stamp_q)))
  `INVARIANT(23, g_start_ref, !rst_ni || !start_valid || !ref_valid
      || !time_after(start_time, ref_stamp))
  `INVARIANT(24, g_start_queue, !rst_ni || !start_valid || !queue_any
      || !time_after(start_time, queue_head_stamp))
  `INVARIANT(25, g_started_loaded, !rst_ni || !started_q
      || (loaded_valid_q && !time_after(started_stamp_q, loaded_stamp_q)))
  `INVARIANT(26, g_started_ref, !rst_ni || !started_q || !ref_valid
      || !time_after(started_stamp_q, ref_stamp))
  `INVARIANT(27, g_started_queue, !rst_ni || !started_q || !queue_any
      || !time_after(started_stamp_q, queue_head_stamp))

  // The reference window holds a valid prefix of count entries, ends with the waiting references
  // in queue order and holds the next reference just below them. It never catches up.
  for (genvar s = 0; s < SOURCES; s++) begin : g_window
    logic selected;
    win_entry_t [WINDOW_DEPTH-1:0] entry;
    logic [DEPTH_W-1:0] count;
    logic [DEPTH_W-1:0] queue_base;

    assign selected = u_merge.ref_select_q[s];
    assign entry = u_merge.g_window[s].u_window.entry_q;
    assign count = u_merge.g_window[s].u_window.count_q;
    assign queue_base = count - DEPTH_W'(queue_count);

    `INVARIANT(32, g_loaded_popped, !rst_ni || !selected || !loaded_valid_q
        || (popped_valid_q[s] && !time_after(loaded_stamp_q, popped_stamp_q[s])))
    `INVARIANT(5, g_no_catch, !rst_ni || !selected || !u_merge.g_window[s].u_window.catch_q)
    `INVARIANT(5, g_count_bound, !rst_ni || !selected || count <= DEPTH_W'(WINDOW_DEPTH))
    `INVARIANT(8, g_count_room, !rst_ni || !selected
        || (DEPTH_W + 1)'(queue_count) + (DEPTH_W + 1)'(ref_valid) <= (DEPTH_W + 1)'(count))

    // The queue bound follows from these two in the same cycle, and groups 5 and 8 prove them, so
    // the task of the queue bound assumes them in that cycle.
    if (`PROVING(6)) begin : g_queue_basis
      assume property (@(posedge clk_i) !rst_ni || !selected || (count <= DEPTH_W'(WINDOW_DEPTH)
          && (DEPTH_W + 1)'(queue_count) + (DEPTH_W + 1)'(ref_valid) <= (DEPTH_W + 1)'(count)));
    end
    if (`PROVING(6) && (`PROVING(0) || `PROVING(5) || `PROVING(8))) begin : g_queue_basis_shared
      $error("group 6 assumes groups 5 and 8 in its own cycle and must not be asserted with them");
    end

    for (genvar i = 0; i < WINDOW_DEPTH; i++) begin : g_entry
      `INVARIANT(9, g_valid_prefix, !rst_ni || !selected || entry[i].valid == (DEPTH_W'(i) < count))
    end

    for (genvar j = 0; j < WINDOW_DEPTH; j++) begin : g_waiting
      for (genvar i = 0; i < WINDOW_DEPTH; i++) begin : g_slot
        `INVARIANT(60 + j, g_same, !rst_ni || !selected || REF_PTR_W'(queue_offset[i]) >= queue_count
            || DEPTH_W'(j) != queue_base + DEPTH_W'(queue_offset[i])
            || (entry[j].stamp == u_merge.queue_stamp_q[i]
            && entry[j].seq == u_merge.queue_seq_q[i]))
      end
    end

    `INVARIANT(7, g_ref_entry, !rst_ni || !selected || !ref_valid
        || (entry[queue_base-1'b1].stamp == ref_stamp
        && entry[queue_base-1'b1].seq == u_merge.ref_seq_q))
  end

endmodule
