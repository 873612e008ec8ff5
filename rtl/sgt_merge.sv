// Time-ordered merge: reference sequencer, per-source windows, discard and hold pins.
module sgt_merge
  import sgt_pkg::*;
#(
    parameter  int unsigned NUM_SOURCES = 16,
    localparam int unsigned FLUSH_W     = 6
) (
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
    output logic        [     FLUSH_W-1:0] merge_ctrl_discard_flush_o   [NUM_SOURCES],
    output logic                           merge_ctrl_ref_skipped_o,
    // decision switch at the spill boundary
    input  logic                           ctrl_merge_boundary_valid_i,
    input  sgt_time_t                      ctrl_merge_boundary_time_i,
    output logic                           merge_ctrl_boundary_reached_o
);
  localparam int unsigned REF_PTR_W = $clog2(WINDOW_DEPTH) + 1;
  localparam sgt_time_t RETIRE_MARGIN = sgt_time_t'(HALF_WIDTH_MAX);

  typedef logic [REF_PTR_W-1:0] ref_pointer_t;

  // SETTINGS COPIES
  // The merge works from registered copies of its decision settings, one cycle behind the control
  // block, and the change flags are flops set in the cycle the copies change. A change blocks
  // starts for two cycles: one to update the window threshold flags and one to recompute the
  // precomputed bounds of the next reference.
  logic [ NUM_SOURCES-1:0] enable_q;
  logic [HALF_WIDTH_W-1:0] half_width_q      [NUM_SOURCES];
  logic [HALF_WIDTH_W-1:0] half_width_max_q  [NUM_SOURCES];
  logic [   PAYLOAD_W-1:0] thresh0_q         [NUM_SOURCES];
  logic [   PAYLOAD_W-1:0] thresh1_q         [NUM_SOURCES];
  logic [ NUM_SOURCES-1:0] thresh_change;
  logic [ NUM_SOURCES-1:0] width_change;
  logic [ NUM_SOURCES-1:0] thresh_update_q;
  logic                    settings_change_d;
  logic                    settings_change_q;
  logic                    recompute_q;

  always_comb begin
    for (int s = 0; s < NUM_SOURCES; s++) begin
      thresh_change[s] = (cfg_thresh0_i[s] != thresh0_q[s]) || (cfg_thresh1_i[s] != thresh1_q[s]);
      width_change[s] = (cfg_half_width_i[s] != half_width_q[s]) ||
          (cfg_half_width_max_i[s] != half_width_max_q[s]);
    end
  end

  assign settings_change_d = (|thresh_change) || (|width_change);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      enable_q <= '0;
      for (int s = 0; s < NUM_SOURCES; s++) begin
        half_width_q[s] <= '0;
        half_width_max_q[s] <= '0;
        thresh0_q[s] <= '0;
        thresh1_q[s] <= '0;
      end
      thresh_update_q <= '0;
      settings_change_q <= 1'b0;
      recompute_q <= 1'b1;
    end else begin
      enable_q <= cfg_enable_i;
      for (int s = 0; s < NUM_SOURCES; s++) begin
        half_width_q[s] <= cfg_half_width_i[s];
        half_width_max_q[s] <= cfg_half_width_max_i[s];
        thresh0_q[s] <= cfg_thresh0_i[s];
        thresh1_q[s] <= cfg_thresh1_i[s];
      end
      thresh_update_q <= thresh_change;
      settings_change_q <= settings_change_d;
      recompute_q <= settings_change_q;
    end
  end

  // SIGNAL DECLARATIONS
  logic ref_valid_q;  // next reference, bounds precomputed
  logic ref_valid_d;
  sgt_time_t ref_stamp_q;
  fifo_seq_t ref_seq_q;
  sgt_time_t ref_high_q[NUM_SOURCES];  // T + hw
  sgt_time_t ref_low_q[NUM_SOURCES];  // T - hw
  logic ref_take;
  logic ref_advance;
  sgt_time_t ref_base;

  logic start_valid_q;  // started reference
  sgt_time_t start_stamp_q;
  logic [NUM_SOURCES-1:0] start_late_q;
  logic [NUM_SOURCES-1:0] start_truncated_q;

  sgt_time_t queue_stamp_q[WINDOW_DEPTH];
  fifo_seq_t queue_seq_q[WINDOW_DEPTH];
  ref_pointer_t queue_read_q;
  logic [WINDOW_DEPTH-1:0] queue_head_q;  // one-hot copy of the read slot
  ref_pointer_t queue_write_q;
  logic queue_empty_q;
  logic queue_empty_d;
  logic queue_single;
  sgt_time_t queue_head_stamp;
  logic [REF_PTR_W-2:0] queue_slot[2];
  fifo_seq_t queue_head_seq;

  logic [1:0] window_load[NUM_SOURCES];
  fifo_entry_t [1:0] window_load_entry[NUM_SOURCES];
  logic [1:0] window_discard[NUM_SOURCES];
  logic [1:0] window_discard_count[NUM_SOURCES];
  logic [FLUSH_W-1:0] window_discard_flush[NUM_SOURCES];
  logic [NUM_SOURCES-1:0] window_ready;
  logic [NUM_SOURCES-1:0] window_late;
  logic [NUM_SOURCES-1:0] window_truncated;
  logic [NUM_SOURCES-1:0] window_occupied;
  fifo_seq_t window_range_start[NUM_SOURCES];
  logic [NUM_SOURCES-1:0] window_reference;
  logic [NUM_SOURCES-1:0] window_reference_n_q;  // active-low copy of the select
  logic [NUM_SOURCES-1:0] window_need_head;
  logic window_next_valid;
  logic window_cutoff_valid_q;
  logic window_cutoff_valid_d;
  sgt_time_t window_cutoff_q[NUM_SOURCES];  // T - cut width, or frontier - cut width
  sgt_time_t window_cutoff_next[NUM_SOURCES];
  sgt_time_t window_cutoff_take[NUM_SOURCES];
  sgt_time_t window_cutoff_held[NUM_SOURCES];
  sgt_time_t window_cutoff_free[NUM_SOURCES];
  logic window_cutoff_load;
  logic [HALF_WIDTH_W-1:0] cut_width_q[NUM_SOURCES];  // half-width of the discard cutoff
  logic [HALF_WIDTH_W-1:0] cut_width_d[NUM_SOURCES];
  logic [NUM_SOURCES-1:0] cut_width_change;
  logic cut_change_q;
  logic [NUM_SOURCES-1:0] window_head_cutoff_valid;
  sgt_time_t window_head_cutoff[NUM_SOURCES];

  logic pin_room;
  logic [PIN_TAG_W:0] pin_count;
  logic pin_head_valid;
  fifo_seq_t pin_head_range[NUM_SOURCES];
  pin_tag_t pin_alloc_tag;

  sgt_time_t candidate_time;
  logic candidate_known;
  sgt_time_t candidate_q;  // frontier without a loaded reference
  logic candidate_valid_q;
  logic candidate_ahead;
  logic frontier_update;
  sgt_time_t frontier_d;
  sgt_time_t frontier_q;
  logic frontier_valid_q;
  sgt_time_t retire_q;
  logic watermark_valid_q;
  sgt_time_t watermark_q;  // reference watermark of the cycle before
  logic horizon_valid_q;
  sgt_time_t horizon_q;
  sgt_time_t low_water;  // min(reference watermark, horizon) of the cycle before
  logic low_water_valid_q;

  logic [1:0] discard_q[NUM_SOURCES];
  logic [FLUSH_W-1:0] discard_flush_q[NUM_SOURCES];  // counts handed over at a run start
  logic skipped_q;

  // REFERENCE SOURCE VIEW
  // The select is a registered one-hot decode of the static setting, one cycle behind it. The
  // setting changes only while the run is stopped, and a run start clears the merge before the
  // new source is used.
  logic [NUM_SOURCES-1:0] ref_select_q;
  logic ref_late;
  logic ref_head_valid;
  logic ref_fifo_empty;
  sgt_time_t ref_watermark;
  logic ref_watermark_valid;
  logic [1:0] ref_load;
  fifo_entry_t [1:0] ref_load_entry;
  logic [1:0] ref_discard;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ref_select_q <= NUM_SOURCES'(1);
    end else begin
      for (int s = 0; s < NUM_SOURCES; s++) begin
        ref_select_q[s] <= (cfg_ref_source_i == SOURCE_W'(s));
      end
    end
  end

  // The window control takes its own copy of the select, because the select drives a few hundred
  // mux bits and its buffer tree delayed the pop path. The copy is stored inverted, since synthesis
  // merges flops with identical inputs and a keep attribute from the slang front end does not reach
  // the flop cell.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      window_reference_n_q <= ~NUM_SOURCES'(1);
    end else begin
      for (int s = 0; s < NUM_SOURCES; s++) begin
        window_reference_n_q[s] <= (cfg_ref_source_i != SOURCE_W'(s));
      end
    end
  end

  always_comb begin
    ref_late = 1'b0;
    ref_head_valid = 1'b0;
    ref_fifo_empty = 1'b0;
    ref_watermark = '0;
    ref_watermark_valid = 1'b0;
    ref_load = '0;
    ref_load_entry = '0;
    ref_discard = '0;
    for (int s = 0; s < NUM_SOURCES; s++) begin
      ref_late |= ref_select_q[s] && horizon_merge_late_i[s];
      ref_head_valid |= ref_select_q[s] && fifo_merge_head_valid_i[s][0];
      ref_fifo_empty |= ref_select_q[s] && fifo_merge_empty_i[s];
      ref_watermark |= ref_select_q[s] ? fifo_merge_watermark_i[s] : '0;
      ref_watermark_valid |= ref_select_q[s] && fifo_merge_watermark_valid_i[s];
      ref_load |= ref_select_q[s] ? window_load[s] : '0;
      ref_load_entry |= ref_select_q[s] ? window_load_entry[s] : '0;
      ref_discard |= ref_select_q[s] ? window_discard[s] : '0;
    end
  end

  // REFERENCE QUEUE
  // Every loaded entry of the reference source is a reference. They wait here until the
  // next-reference register takes them, and their window entries stay loaded until then.
  assign queue_slot[0] = queue_write_q[REF_PTR_W-2:0];
  assign queue_slot[1] = queue_write_q[REF_PTR_W-2:0] + 1'b1;

  // The empty flag is a register, so that the pointer difference stays off the take and the
  // window control. A load always leaves an entry behind, because a take needs one that was
  // there before.
  assign queue_single = ((queue_write_q - queue_read_q) == REF_PTR_W'(1));
  assign queue_empty_d = run_start_i ||
      ((ref_load == 2'd0) && (queue_empty_q || (queue_single && ref_take)));

  // The head is selected by a one-hot copy of the read slot, because the binary pointer drove the
  // select of every stamp and sequence bit through a long buffer tree.
  always_comb begin
    queue_head_stamp = '0;
    queue_head_seq   = '0;
    for (int i = 0; i < WINDOW_DEPTH; i++) begin
      queue_head_stamp |= queue_head_q[i] ? queue_stamp_q[i] : '0;
      queue_head_seq |= queue_head_q[i] ? queue_seq_q[i] : '0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      queue_read_q  <= '0;
      queue_head_q  <= WINDOW_DEPTH'(1);
      queue_write_q <= '0;
    end else if (run_start_i) begin
      queue_read_q  <= '0;
      queue_head_q  <= WINDOW_DEPTH'(1);
      queue_write_q <= '0;
    end else begin
      if (ref_take) begin
        queue_read_q <= queue_read_q + 1'b1;
        queue_head_q <= {queue_head_q[WINDOW_DEPTH-2:0], queue_head_q[WINDOW_DEPTH-1]};
      end
      if (ref_load != 2'd0) begin
        queue_write_q <= queue_write_q + REF_PTR_W'(ref_load);
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      queue_empty_q <= 1'b1;
    end else begin
      queue_empty_q <= queue_empty_d;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int i = 0; i < WINDOW_DEPTH; i++) begin
        queue_stamp_q[i] <= '0;
        queue_seq_q[i]   <= '0;
      end
    end else begin
      for (int k = 0; k < 2; k++) begin
        if (ref_load > 2'(k)) begin
          queue_stamp_q[queue_slot[k]] <= ref_load_entry[k].prim.stamp;
          queue_seq_q[queue_slot[k]]   <= ref_load_entry[k].seq;
        end
      end
    end
  end

  // SPILL BOUNDARY HOLD
  // A reference at or after the boundary is not started until the decision set has switched.
  // The hold lasts one cycle past the switch, until the copies above carry the new set.
  logic boundary_valid_q;
  sgt_time_t boundary_time_q;
  logic boundary_open;
  logic boundary_ref_after_q;  // boundary not after the next reference
  logic boundary_frontier_after_q;  // boundary not after the frontier
  logic boundary_hold;
  logic boundary_all_late;
  logic boundary_jump;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      boundary_valid_q <= 1'b0;
      boundary_time_q  <= '0;
    end else begin
      boundary_valid_q <= ctrl_merge_boundary_valid_i;
      boundary_time_q  <= ctrl_merge_boundary_time_i;
    end
  end

  assign boundary_open = ctrl_merge_boundary_valid_i || boundary_valid_q;
  assign boundary_hold = boundary_open && ref_valid_q && boundary_ref_after_q;
  assign merge_ctrl_boundary_reached_o = ctrl_merge_boundary_valid_i && frontier_valid_q &&
      boundary_frontier_after_q && !start_valid_q;

  // While every enabled source is late, no reference before the boundary can still arrive once
  // the merge holds none and the reference source shows no head. The frontier then moves up to
  // the boundary, so that later heads below it are skipped and the switch follows.
  assign boundary_all_late = ((enable_q & ~horizon_merge_late_i) == '0);
  assign boundary_jump = ctrl_merge_boundary_valid_i && boundary_all_late && !ref_valid_q &&
      queue_empty_q && !ref_head_valid && !(frontier_valid_q && boundary_frontier_after_q);

  // NEXT REFERENCE
  assign pin_room = (32'(pin_count) + 32'(start_valid_q)) < PIN_DEPTH;
  assign ref_advance = ref_valid_q && (&window_ready) && pin_room && !settings_change_q &&
      !recompute_q && !run_start_i && !boundary_hold;
  assign ref_take = !queue_empty_q && !recompute_q && !run_start_i && (!ref_valid_q || ref_advance);
  assign ref_base = recompute_q ? ref_stamp_q : queue_head_stamp;

  always_comb begin
    ref_valid_d = ref_valid_q;
    if (run_start_i) begin
      ref_valid_d = 1'b0;
    end else if (ref_take || ref_advance) begin
      ref_valid_d = ref_take;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ref_valid_q <= 1'b0;
    end else begin
      ref_valid_q <= ref_valid_d;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ref_stamp_q <= '0;
      ref_seq_q   <= '0;
    end else if (ref_take) begin
      ref_stamp_q <= queue_head_stamp;
      ref_seq_q   <= queue_head_seq;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int s = 0; s < NUM_SOURCES; s++) begin
        ref_high_q[s] <= '0;
        ref_low_q[s]  <= '0;
      end
    end else if (ref_take || recompute_q) begin
      for (int s = 0; s < NUM_SOURCES; s++) begin
        ref_high_q[s] <= ref_base + TIME_W'(half_width_q[s]);
        ref_low_q[s]  <= ref_base - TIME_W'(half_width_q[s]);
      end
    end
  end

  // STARTED REFERENCE
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      start_valid_q <= 1'b0;
    end else if (run_start_i) begin
      start_valid_q <= 1'b0;
    end else begin
      start_valid_q <= ref_advance;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      start_stamp_q <= '0;
      start_late_q <= '0;
      start_truncated_q <= '0;
    end else if (ref_advance) begin
      start_stamp_q <= ref_stamp_q;
      start_late_q <= window_late;
      start_truncated_q <= window_truncated;
    end
  end

  // FRONTIER
  // Without a loaded reference the frontier follows the horizon while the reference source is
  // late, and min(reference watermark, horizon) while its FIFO is empty. This candidate is
  // registered and moves the frontier only forward.
  always_comb begin
    candidate_time  = horizon_merge_time_i;
    candidate_known = 1'b0;
    if (ref_late) begin
      candidate_known = horizon_merge_valid_i;
    end else if (ref_fifo_empty) begin
      candidate_time  = low_water;
      candidate_known = low_water_valid_q;
    end
  end

  // The minimum is taken from registered copies of the watermark and the horizon, so that its
  // compare starts at flops. Watermarks and horizon of the previous run are still visible in the
  // cycle of run start.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      low_water_valid_q <= 1'b0;
      watermark_valid_q <= 1'b0;
      watermark_q <= '0;
      horizon_valid_q <= 1'b0;
      horizon_q <= '0;
    end else begin
      low_water_valid_q <= (ref_watermark_valid || horizon_merge_valid_i) && !run_start_i;
      watermark_valid_q <= ref_watermark_valid;
      watermark_q <= ref_watermark;
      horizon_valid_q <= horizon_merge_valid_i;
      horizon_q <= horizon_merge_time_i;
    end
  end

  always_comb begin
    if (watermark_valid_q && horizon_valid_q) begin
      low_water = time_after(watermark_q, horizon_q) ? horizon_q : watermark_q;
    end else if (watermark_valid_q) begin
      low_water = watermark_q;
    end else begin
      low_water = horizon_q;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      candidate_q <= '0;
      candidate_valid_q <= 1'b0;
    end else if (run_start_i) begin
      candidate_valid_q <= 1'b0;
    end else begin
      candidate_q <= candidate_time;
      candidate_valid_q <= candidate_known;
    end
  end

  // Loaded references passed the skip compare against the frontier, so they take it without a
  // compare. A valid reference-source head holds the frontier in the cycle it is loaded or
  // skipped, so that the candidate cannot overtake a reference loaded in that cycle.
  assign candidate_ahead = !frontier_valid_q || time_after(candidate_q, frontier_q);
  assign frontier_update = ref_valid_q || !queue_empty_q || boundary_jump ||
      (!ref_head_valid && candidate_valid_q && candidate_ahead);

  always_comb begin
    if (ref_valid_q) begin
      frontier_d = ref_stamp_q;
    end else if (!queue_empty_q) begin
      frontier_d = queue_head_stamp;
    end else if (boundary_jump) begin
      frontier_d = boundary_time_q;
    end else begin
      frontier_d = candidate_q;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      frontier_q <= '0;
      frontier_valid_q <= 1'b0;
    end else if (run_start_i) begin
      frontier_q <= '0;
      frontier_valid_q <= 1'b0;
    end else if (frontier_update) begin
      frontier_q <= frontier_d;
      frontier_valid_q <= 1'b1;
    end
  end

  // BOUNDARY COMPARES
  // The control block sends the boundary time a cycle before it opens the boundary and holds it
  // until the boundary has closed, so the registered copy already carries it in the cycle before
  // the opening. Both flags are therefore compared a cycle ahead against the next reference and
  // the next frontier, with one compare per frontier candidate to keep the update off them.
  logic next_ref_after;
  logic next_queue_after;
  logic next_candidate_after;
  logic next_frontier_after;
  logic next_clear_after;
  logic frontier_after_d;

  assign next_ref_after = !time_after(boundary_time_q, ref_stamp_q);
  assign next_queue_after = !time_after(boundary_time_q, queue_head_stamp);
  assign next_candidate_after = !time_after(boundary_time_q, candidate_q);
  assign next_frontier_after = !time_after(boundary_time_q, frontier_q);
  assign next_clear_after = !time_after(boundary_time_q, '0);

  // A jump sets the frontier to the boundary itself
  always_comb begin
    if (run_start_i) begin
      frontier_after_d = next_clear_after;
    end else if (!frontier_update) begin
      frontier_after_d = next_frontier_after;
    end else if (ref_valid_q) begin
      frontier_after_d = next_ref_after;
    end else if (!queue_empty_q) begin
      frontier_after_d = next_queue_after;
    end else if (boundary_jump) begin
      frontier_after_d = 1'b1;
    end else begin
      frontier_after_d = next_candidate_after;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      boundary_ref_after_q <= 1'b1;
      boundary_frontier_after_q <= 1'b1;
    end else begin
      boundary_ref_after_q <= ref_take ? next_queue_after : next_ref_after;
      boundary_frontier_after_q <= frontier_after_d;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      retire_q <= '0;
    end else begin
      retire_q <= frontier_q - RETIRE_MARGIN;
    end
  end

  // DISCARD CUTOFF OF THE WINDOWS
  // The cutoff half-width is hwmax, and the HALF_WIDTH in force alone while a source other than the
  // reference source is late, so that the entries of a late source older than the next reference's
  // window leave it and its full window never holds a start. It is registered from the late flag of
  // the cycle before, and the cutoff is loaded again in the cycle in which it changes.
  always_comb begin
    for (int s = 0; s < NUM_SOURCES; s++) begin
      cut_width_d[s] = (horizon_merge_late_i[s] && !window_reference[s]) ? half_width_q[s] :
          half_width_max_q[s];
      cut_width_change[s] = (cut_width_d[s] != cut_width_q[s]);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int s = 0; s < NUM_SOURCES; s++) begin
        cut_width_q[s] <= '0;
      end
      cut_change_q <= 1'b0;
    end else begin
      for (int s = 0; s < NUM_SOURCES; s++) begin
        cut_width_q[s] <= cut_width_d[s];
      end
      cut_change_q <= |cut_width_change;
    end
  end

  // The cutoff is selected a cycle early from the next value of the reference valid flag, so that
  // the flag and its fanout to every source stay off the window compares and the FIFO pops behind
  // them. With a reference it is taken from the reference being loaded or the one held, and without
  // one from the frontier of the cycle before. The three differences are formed from registers and
  // the take selects among them last. Each window loads its own copy from the same next value.
  assign window_cutoff_load = !ref_valid_d || ref_take || recompute_q || cut_change_q;

  always_comb begin
    for (int s = 0; s < NUM_SOURCES; s++) begin
      window_cutoff_take[s] = queue_head_stamp - TIME_W'(cut_width_q[s]);
      window_cutoff_held[s] = ref_stamp_q - TIME_W'(cut_width_q[s]);
      window_cutoff_free[s] = frontier_q - TIME_W'(cut_width_q[s]);
      window_cutoff_next[s] = !ref_valid_d ? window_cutoff_free[s] :
          ref_take ? window_cutoff_take[s] : window_cutoff_held[s];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int s = 0; s < NUM_SOURCES; s++) begin
        window_cutoff_q[s] <= '0;
      end
    end else if (window_cutoff_load) begin
      for (int s = 0; s < NUM_SOURCES; s++) begin
        window_cutoff_q[s] <= window_cutoff_next[s];
      end
    end
  end

  // WINDOW CUTOFF VALID
  // The flag is registered from the next values of its terms, so that the window pops start at a
  // flop. Without a reference the cutoff is valid from the cycle after the frontier, because the
  // cutoff register follows the frontier one cycle late.
  assign window_cutoff_valid_d = !settings_change_d && !settings_change_q &&
      (ref_valid_d || (!run_start_i && frontier_valid_q && queue_empty_d));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      window_cutoff_valid_q <= 1'b0;
    end else begin
      window_cutoff_valid_q <= window_cutoff_valid_d;
    end
  end

  // WINDOWS
  assign window_next_valid = ref_valid_q && !recompute_q;

  // The reference source skips every head below the frontier, because other sources may already
  // have discarded entries in its window. Its loaded entries keep the cutoff of the others.
  always_comb begin
    for (int s = 0; s < NUM_SOURCES; s++) begin
      window_reference[s] = !window_reference_n_q[s];
      window_need_head[s] = window_reference[s] && !ref_valid_q && queue_empty_q;
      window_head_cutoff[s] = window_reference[s] ? frontier_q : window_cutoff_q[s];
      window_head_cutoff_valid[s] = window_reference[s] ? frontier_valid_q : window_cutoff_valid_q;
    end
  end

  for (genvar s = 0; s < NUM_SOURCES; s++) begin : g_window
    sgt_merge_window u_window (
        .clk_i                 (clk_i),
        .rst_ni                (rst_ni),
        .clear_i               (run_start_i),
        .enable_i              (enable_q[s]),
        .reference_i           (window_reference[s]),
        .late_i                (horizon_merge_late_i[s]),
        .rejoin_i              (horizon_merge_rejoined_i[s]),
        .thresh0_i             (thresh0_q[s]),
        .thresh1_i             (thresh1_q[s]),
        .thresh_update_i       (thresh_update_q[s]),
        .fifo_head_i           (fifo_merge_head_i[s]),
        .fifo_head_valid_i     (fifo_merge_head_valid_i[s]),
        .fifo_empty_i          (fifo_merge_empty_i[s]),
        .fifo_watermark_i      (fifo_merge_watermark_i[s]),
        .fifo_watermark_valid_i(fifo_merge_watermark_valid_i[s]),
        .fifo_commit_seq_i     (fifo_merge_commit_seq_i[s]),
        .fifo_pop_o            (merge_fifo_pop_o[s]),
        .discard_o             (window_discard[s]),
        .discard_count_o       (window_discard_count[s]),
        .discard_flush_o       (window_discard_flush[s]),
        .next_valid_i          (window_next_valid),
        .next_seq_i            (ref_seq_q),
        .next_high_i           (ref_high_q[s]),
        .next_low_i            (ref_low_q[s]),
        .need_head_i           (window_need_head[s]),
        .cutoff_valid_i        (window_cutoff_valid_q),
        .cutoff_load_i         (window_cutoff_load),
        .cutoff_next_i         (window_cutoff_next[s]),
        .head_cutoff_valid_i   (window_head_cutoff_valid[s]),
        .head_cutoff_i         (window_head_cutoff[s]),
        .cutoff_hold_i         (settings_change_q || recompute_q),
        .ready_o               (window_ready[s]),
        .late_o                (window_late[s]),
        .truncated_o           (window_truncated[s]),
        .load_o                (window_load[s]),
        .load_entry_o          (window_load_entry[s]),
        .window_o              (merge_coinc_window_o[s]),
        .range_start_o         (window_range_start[s]),
        .occupied_o            (window_occupied[s])
    );
  end

  // PINS
  sgt_merge_pins #(
      .NUM_SOURCES(NUM_SOURCES)
  ) u_pins (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .clear_i         (run_start_i),
      .alloc_i         (start_valid_q),
      .alloc_range_i   (window_range_start),
      .alloc_tag_o     (pin_alloc_tag),
      .cond_resolve_i  (cond_merge_resolve_i),
      .cond_tag_i      (cond_merge_resolve_tag_i),
      .sched_resolve_i (sched_merge_resolve_i),
      .sched_tag_i     (sched_merge_resolve_tag_i),
      .record_resolve_i(record_merge_resolve_i),
      .record_tag_i    (record_merge_resolve_tag_i),
      .count_o         (pin_count),
      .head_valid_o    (pin_head_valid),
      .head_range_o    (pin_head_range)
  );

  // The hold also covers entries loaded into a window, because a later reference pins them
  // as its range start and the FIFO must not overwrite them before that.
  always_comb begin
    for (int s = 0; s < NUM_SOURCES; s++) begin
      merge_fifo_hold_o[s] = pin_head_valid ? pin_head_range[s] : window_range_start[s];
      merge_fifo_hold_valid_o[s] = pin_head_valid || window_occupied[s];
    end
  end

  assign merge_fifo_retire_o = retire_q;
  assign merge_horizon_frontier_o = frontier_q;

  // COUNTER EVENTS
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int s = 0; s < NUM_SOURCES; s++) begin
        discard_q[s] <= '0;
        discard_flush_q[s] <= '0;
      end
      skipped_q <= 1'b0;
    end else begin
      for (int s = 0; s < NUM_SOURCES; s++) begin
        discard_q[s] <= window_discard_count[s];
        discard_flush_q[s] <= window_discard_flush[s];
      end
      skipped_q <= (ref_discard != 2'd0);
    end
  end

  assign merge_ctrl_discard_o = discard_q;
  assign merge_ctrl_discard_flush_o = discard_flush_q;
  assign merge_ctrl_ref_skipped_o = skipped_q;

  // COINCIDENCE OUTPUT
  assign merge_coinc_valid_o = start_valid_q;
  assign merge_coinc_ref_time_o = start_stamp_q;
  assign merge_coinc_tag_o = pin_alloc_tag;
  assign merge_coinc_late_o = start_late_q;
  assign merge_coinc_truncated_o = start_truncated_q;

endmodule
