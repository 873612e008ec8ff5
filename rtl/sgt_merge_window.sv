// One source's merge window with its loads, drops, evictions, discard count and readiness.
module sgt_merge_window
  import sgt_pkg::*;
#(
    localparam int unsigned FLUSH_W = 6  // a full backlog and the removals of one cycle
) (
    input  logic                           clk_i,
    input  logic                           rst_ni,
    input  logic                           clear_i,
    input  logic                           enable_i,
    input  logic                           reference_i,
    input  logic                           late_i,
    input  logic                           rejoin_i,
    input  logic        [   PAYLOAD_W-1:0] thresh0_i,
    input  logic        [   PAYLOAD_W-1:0] thresh1_i,
    input  logic                           thresh_update_i,
    // source FIFO
    input  fifo_entry_t [             1:0] fifo_head_i,
    input  logic        [             1:0] fifo_head_valid_i,
    input  logic                           fifo_empty_i,
    input  sgt_time_t                      fifo_watermark_i,
    input  logic                           fifo_watermark_valid_i,
    input  fifo_seq_t                      fifo_commit_seq_i,
    output logic        [             1:0] fifo_pop_o,
    output logic        [             1:0] discard_o,
    output logic        [             1:0] discard_count_o,
    output logic        [     FLUSH_W-1:0] discard_flush_o,
    // next reference
    input  logic                           next_valid_i,
    input  fifo_seq_t                      next_seq_i,
    input  sgt_time_t                      next_high_i,
    input  sgt_time_t                      next_low_i,
    input  logic                           need_head_i,
    input  logic                           cutoff_valid_i,
    input  logic                           cutoff_load_i,
    input  sgt_time_t                      cutoff_next_i,
    input  logic                           head_cutoff_valid_i,
    input  sgt_time_t                      head_cutoff_i,
    input  logic                           cutoff_hold_i,
    output logic                           ready_o,
    output logic                           late_o,
    output logic                           truncated_o,
    // loaded entries and window contents
    output logic        [             1:0] load_o,
    output fifo_entry_t [             1:0] load_entry_o,
    output win_entry_t  [WINDOW_DEPTH-1:0] window_o,
    output fifo_seq_t                      range_start_o,
    output logic                           occupied_o
);

  localparam int unsigned DEPTH_W = $clog2(WINDOW_DEPTH + 1);
  localparam int unsigned SHIFT_W = DEPTH_W + 1;
  localparam logic [DEPTH_W-1:0] FULL = DEPTH_W'(WINDOW_DEPTH);
  localparam int unsigned REMOVED_W = DEPTH_W + 1;
  localparam int unsigned PENDING_W = 5;
  localparam int unsigned TOTAL_W = FLUSH_W;

  typedef logic [DEPTH_W-1:0] depth_t;
  typedef logic [REMOVED_W-1:0] removed_t;
  typedef logic [PENDING_W-1:0] pending_t;
  typedef logic [TOTAL_W-1:0] total_t;

  // Same result as time_after. The sign of the difference follows from one magnitude compare of the
  // low bits, so that no 48-bit sum feeds a zero test.
  function automatic logic stamp_after(sgt_time_t a, sgt_time_t b);
    logic [TIME_W-2:0] a_low;
    logic [TIME_W-2:0] b_low;
    a_low = a[TIME_W-2:0];
    b_low = b[TIME_W-2:0];
    return (a[TIME_W-1] == b[TIME_W-1]) ? (a_low > b_low) : (a_low < b_low);
  endfunction

  win_entry_t  [WINDOW_DEPTH-1:0] entry_q;
  win_entry_t  [WINDOW_DEPTH-1:0] entry_d;
  depth_t                         count_q;
  depth_t                         count_d;
  fifo_seq_t                      next_seq_q;
  sgt_time_t                      newest_stamp_q;
  logic                           evicted_q;
  sgt_time_t                      evicted_stamp_q;
  sgt_time_t                      cutoff_q;  // the merge's window cutoff, loaded in the same cycle

  logic        [WINDOW_DEPTH-1:0] entry_stale;
  logic                           newest_beyond;
  depth_t                         stale_count;
  depth_t                         drop_count;
  logic        [             1:0] head_old;
  logic                           head_beyond;
  logic                           watermark_beyond;
  logic                           oldest_in_range;
  logic        [             1:0] discard;
  logic                           evict_ready;
  logic                           evict_wanted;
  logic                           evict;
  depth_t                         room_base;
  logic                           room_one;
  logic                           room_two;
  logic        [             1:0] load;
  logic        [             1:0] pop;
  fifo_entry_t [             1:0] load_entry;
  logic        [     SHIFT_W-1:0] kept;
  win_entry_t  [WINDOW_DEPTH-1:0] stored_entry;
  win_entry_t  [WINDOW_DEPTH-1:0] drop_entry;
  win_entry_t  [WINDOW_DEPTH-1:0] evict_entry;
  win_entry_t  [             1:0] head_entry;
  win_entry_t                     head_first;
  logic                           entry_enable;

  logic                           covered;
  fifo_seq_t                      commit_ahead;
  logic                           fifo_drained;
  logic                           floor_valid_q;
  sgt_time_t                      floor_q;  // watermark of the last drained commit
  logic                           floor_beyond;
  logic                           seen_late;
  logic                           complete;
  logic                           full_in_range;
  logic                           full_decides;
  logic                           eviction_seen;

  logic                           late_prior_q;
  fifo_seq_t                      commit_prior_q;
  fifo_seq_t                      late_ahead_q;  // entries committed before the declaration
  fifo_seq_t                      catch_ahead_q;
  fifo_seq_t                      late_left_q;  // entries in front of the period's end
  fifo_seq_t                      catch_left_q;
  logic                           highest_valid_q;
  sgt_time_t                      highest_q;  // highest cutoff while late
  logic                           highest_next_valid;
  sgt_time_t                      highest_next;
  logic                           catch_q;
  sgt_time_t                      catch_cutoff_q;
  logic                           wait_q;  // a rejoined period waits for the running catch-up
  pending_t                       pending_q;

  logic                           late_rise;
  fifo_seq_t                      front_seq;
  fifo_seq_t                      late_ahead;
  fifo_seq_t                      catch_ahead;
  fifo_seq_t                      late_left;
  fifo_seq_t                      catch_left;
  logic                           catch_active;
  logic                           catch_next;
  sgt_time_t                      catch_cutoff_next;
  sgt_time_t                      cutoff_next;
  sgt_time_t                      window_cutoff_q;  // catch-up cutoff or window cutoff
  logic                           window_cutoff_valid;
  logic        [             1:0] head_below;
  logic        [             1:0] head_below_catch;
  logic        [             1:0] head_below_merge;
  logic        [             1:0] head_cutoff_valid;
  logic                           tail_own_cutoff;
  logic        [WINDOW_DEPTH-1:0] entry_tail;
  logic        [             1:0] head_tail;
  logic                           tail_cutoff_valid;
  logic                           evict_block;
  logic                           catch_done;
  logic                           catch_continue;
  logic                           catch_start;
  logic                           wait_start;
  logic                           wait_done;
  removed_t                       removed;
  removed_t                       late_skip;
  removed_t                       catch_skip;
  removed_t                       late_end_skip;
  removed_t                       catch_end_skip;
  removed_t                       catch_low;
  removed_t                       catch_high;
  removed_t                       late_low;
  removed_t                       late_high;
  removed_t                       catch_low_q;  // removals in front of the catch-up's entries
  removed_t                       catch_high_q;
  removed_t                       late_low_q;  // removals in front of the late period's entries
  removed_t                       late_high_q;
  removed_t                       counted;
  total_t                         total;
  logic        [             1:0] drained;

  // CATCH-UP CUTOFF
  // After a rejoin, another source drops and discards its period's entries against the highest
  // cutoff C of the period until none below it is left, so that exactly those entries are counted.
  // A late source is cut at its HALF_WIDTH in force, so C can lie up to hwmax - hw above the
  // merge's cutoff after the rejoin, and a later raise of the half-width leaves C in place, since
  // the period's count keeps its cutoff. The rejoin cycle still counts as late, so that the
  // catch-up starts from registers.
  assign late_rise = late_i && !late_prior_q;
  assign catch_active = catch_q;

  assign window_cutoff_valid = catch_active ? !cutoff_hold_i : cutoff_valid_i;

  // CATCH-UP TAIL
  // Entries behind the period's end are not the period's. They drop only below both C and the
  // merge's cutoff, so that the references decided under a later raise still find them. Entries
  // are in time order, so the drops stay a run from the front. A later period declared during the
  // catch-up keeps C for its own entries from the cycle after its declaration until its catch-up
  // starts. In its declaration cycle the tail only drops less, and the tail selects come from
  // registers alone, so that the late flags stay off the drop and readiness paths.
  assign tail_own_cutoff = catch_active && !late_prior_q && !wait_q;
  assign tail_cutoff_valid = !cutoff_hold_i && cutoff_valid_i;

  always_comb begin
    for (int i = 0; i < WINDOW_DEPTH; i++) begin
      entry_tail[i] = tail_own_cutoff && (fifo_seq_t'(i) >= catch_left_q);
    end
    for (int k = 0; k < 2; k++) begin
      head_tail[k] = tail_own_cutoff && (fifo_seq_t'(count_q) + fifo_seq_t'(k) >= catch_left_q);
      head_cutoff_valid[k] = catch_active ?
          (!cutoff_hold_i && (!head_tail[k] || head_cutoff_valid_i)) : head_cutoff_valid_i;
    end
  end

  // WINDOW CUTOFF REGISTERS
  // The merge keeps the same cutoff register for the head cutoff, and the window loads a copy from
  // the same next value. A second register holds the cutoff that applies to the entries, with the
  // catch-up select already made, so that the entry compares and the drop count start at a flop.
  assign cutoff_next = cutoff_load_i ? cutoff_next_i : cutoff_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cutoff_q <= '0;
      window_cutoff_q <= '0;
    end else begin
      if (cutoff_load_i) begin
        cutoff_q <= cutoff_next_i;
      end
      window_cutoff_q <= catch_next ? catch_cutoff_next : cutoff_next;
    end
  end

  // ENTRY COMPARES
  always_comb begin
    stale_count = '0;
    for (int i = 0; i < WINDOW_DEPTH; i++) begin
      entry_stale[i] = entry_q[i].valid && window_cutoff_valid &&
          stamp_after(window_cutoff_q, entry_q[i].stamp) &&
          (!entry_tail[i] || (tail_cutoff_valid && stamp_after(cutoff_q, entry_q[i].stamp)));
      stale_count = stale_count + depth_t'(entry_stale[i]);
    end
  end

  assign drop_count = stale_count;

  // Entries are in time order, so some entry lies beyond T + hw exactly when the newest does. The
  // newest stamp is kept in its own register, which takes every loaded entry.
  assign newest_beyond = (count_q != '0) && stamp_after(newest_stamp_q, next_high_i);

  assign oldest_in_range = !stamp_after(next_low_i, entry_q[0].stamp);

  // HEAD COMPARES
  // The heads are compared with both cutoffs and the catch-up select picks a result, which keeps
  // the select off the input cutoff. A head behind the period's end must lie below both.
  always_comb begin
    for (int k = 0; k < 2; k++) begin
      head_below_catch[k] = stamp_after(window_cutoff_q, fifo_head_i[k].prim.stamp);
      head_below_merge[k] = stamp_after(head_cutoff_i, fifo_head_i[k].prim.stamp);
      head_below[k] = head_below_merge[k] ? (!catch_active || head_below_catch[k]) :
          (catch_active && !head_tail[k] && head_below_catch[k]);
      head_old[k] = fifo_head_valid_i[k] && head_cutoff_valid[k] && head_below[k];
    end
  end

  assign head_beyond = stamp_after(fifo_head_i[0].prim.stamp, next_high_i);
  assign watermark_beyond = fifo_watermark_valid_i && stamp_after(fifo_watermark_i, next_high_i);

  // DISCARD AND LOAD
  // A full window never waits for room, except that the reference source keeps its next reference.
  // An entry committed while the source is late is not evicted until its count is decided.
  assign evict_ready = (count_q == FULL) && (drop_count == '0) && fifo_head_valid_i[0] &&
      (!reference_i || !next_valid_i || (entry_q[0].seq != next_seq_i)) && !evict_block;
  assign evict_wanted = evict_ready && ((next_valid_i && !head_beyond) || need_head_i);
  assign evict = evict_wanted && !head_old[0];

  // The room before an eviction comes from registers. An eviction needs a full window without
  // drops, so it always makes exactly one place.
  assign room_base = FULL - count_q + drop_count;
  assign room_one = evict_wanted || (room_base != '0);
  assign room_two = !evict_wanted && (room_base > depth_t'(1));

  // An old first head is discarded, and the window then takes at most the second head and does not
  // evict. The reference source discards one entry per cycle, so every skipped reference gets its
  // own pulse. The first head compare is the last select, at the end of the pop path.
  always_comb begin
    if (head_old[0]) begin
      discard = (head_old[1] && fifo_head_valid_i[1] && !reference_i) ? 2'd2 : 2'd1;
      load = {1'b0, fifo_head_valid_i[1] && !head_old[1] && (room_base != '0)};
    end else begin
      discard = 2'd0;
      load[1] = fifo_head_valid_i[0] && fifo_head_valid_i[1] && !head_old[1] && room_two;
      load[0] = fifo_head_valid_i[0] && room_one &&
          !(fifo_head_valid_i[1] && !head_old[1] && room_two);
    end
    pop = discard + load;
  end

  assign load_entry[0] = head_old[0] ? fifo_head_i[1] : fifo_head_i[0];
  assign load_entry[1] = fifo_head_i[1];

  // WINDOW UPDATE
  // Threshold flags are formed on the stored entries and the heads, ahead of the shift. An eviction
  // only happens in a full window with no drop, so it always moves the window by one and appends at
  // most one head at the end. The drop shift is taken from registers and the eviction selects late.
  always_comb begin
    for (int j = 0; j < WINDOW_DEPTH; j++) begin
      stored_entry[j] = entry_q[j];
      stored_entry[j].thresh0 = entry_q[j].valid && (entry_q[j].payload >= thresh0_i);
      stored_entry[j].thresh1 = entry_q[j].valid && (entry_q[j].payload >= thresh1_i);
    end
    for (int k = 0; k < 2; k++) begin
      head_entry[k].valid = 1'b1;
      head_entry[k].seq = fifo_head_i[k].seq;
      head_entry[k].stamp = fifo_head_i[k].prim.stamp;
      head_entry[k].payload = fifo_head_i[k].prim.payload;
      head_entry[k].thresh0 = fifo_head_i[k].prim.payload >= thresh0_i;
      head_entry[k].thresh1 = fifo_head_i[k].prim.payload >= thresh1_i;
    end
  end

  assign head_first = head_old[0] ? head_entry[1] : head_entry[0];
  assign kept = SHIFT_W'(count_q) - SHIFT_W'(drop_count);

  always_comb begin
    for (int i = 0; i < WINDOW_DEPTH; i++) begin
      drop_entry[i] = '0;
      for (int j = 0; j < WINDOW_DEPTH; j++) begin
        if ((drop_count == depth_t'(j)) && (i + j < WINDOW_DEPTH)) begin
          drop_entry[i] = stored_entry[i+j];
        end
      end
      if (SHIFT_W'(i) >= kept) begin
        drop_entry[i] = '0;
        if ((SHIFT_W'(i) == kept) && (load != 2'd0)) begin
          drop_entry[i] = head_first;
        end
        if ((SHIFT_W'(i) == kept + 1'b1) && (load == 2'd2)) begin
          drop_entry[i] = head_entry[1];
        end
      end

      if (i + 1 < WINDOW_DEPTH) begin
        evict_entry[i] = stored_entry[i+1];
      end else begin
        evict_entry[i] = (load != 2'd0) ? head_first : '0;
      end

      entry_d[i] = evict ? evict_entry[i] : drop_entry[i];
      if (clear_i) begin
        entry_d[i] = '0;
      end
    end
  end

  assign count_d = clear_i ? '0 : count_q - drop_count - depth_t'(evict) + depth_t'(load);
  assign entry_enable = clear_i || (drop_count != '0) || evict || (load != 2'd0) || thresh_update_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      entry_q <= '0;
      count_q <= '0;
    end else if (entry_enable) begin
      entry_q <= entry_d;
      count_q <= count_d;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      newest_stamp_q <= '0;
    end else if (load != 2'd0) begin
      newest_stamp_q <= (load == 2'd2) ? load_entry[1].prim.stamp : load_entry[0].prim.stamp;
    end
  end

  // SEQUENCE AND EVICTION TRACKING
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      next_seq_q <= '0;
    end else if (clear_i) begin
      next_seq_q <= '0;
    end else if (fifo_pop_o != 2'd0) begin
      next_seq_q <= next_seq_q + FIFO_SEQ_W'(fifo_pop_o);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      evicted_q <= 1'b0;
      evicted_stamp_q <= '0;
    end else if (clear_i) begin
      evicted_q <= 1'b0;
      evicted_stamp_q <= '0;
    end else if (evict) begin
      evicted_q <= 1'b1;
      evicted_stamp_q <= entry_q[0].stamp;
    end
  end

  // READINESS
  // A frame that commits into a drained FIFO shows its first head a few cycles after the empty flag
  // falls, and its entries lie at or after the watermark at which the FIFO drained. That watermark
  // is kept until the first head shows, so that a source that was complete stays complete.
  assign commit_ahead = fifo_commit_seq_i - next_seq_q;
  assign fifo_drained = (commit_ahead[FIFO_SEQ_W-1:2] == '0) && (commit_ahead[1:0] == pop);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      floor_valid_q <= 1'b0;
      floor_q <= '0;
    end else if (clear_i) begin
      floor_valid_q <= 1'b0;
    end else if (fifo_drained) begin
      floor_valid_q <= fifo_watermark_valid_i;
      floor_q <= fifo_watermark_i;
    end else if (fifo_head_valid_i[0]) begin
      floor_valid_q <= 1'b0;
    end
  end

  assign floor_beyond = floor_valid_q && stamp_after(floor_q, next_high_i);

  assign covered = newest_beyond || (fifo_head_valid_i[0] && head_beyond) ||
      (!fifo_head_valid_i[0] && (fifo_empty_i || floor_beyond));
  assign seen_late = late_i && !watermark_beyond;
  assign complete = watermark_beyond && covered;
  assign full_in_range = (count_q == FULL) && oldest_in_range && !newest_beyond;
  assign eviction_seen = (evicted_q && !stamp_after(
      next_low_i, evicted_stamp_q
  )) || (evict && oldest_in_range);

  // A full window in range decides the source at once while the watermark is not beyond T + hw.
  // Once it is, the entry after the window decides whether the source is complete, so a full window
  // decides only when that entry shows at the head. Otherwise the FIFO is empty or drained beyond
  // T + hw and the source is complete, or the entry is still on its way to the head.
  assign full_decides = full_in_range && (!watermark_beyond || fifo_head_valid_i[0]);

  assign ready_o = !enable_i || seen_late || complete || full_decides;
  assign late_o = enable_i && seen_late;
  assign truncated_o = enable_i && !seen_late && (eviction_seen || (full_in_range && !complete));

  // LATE DISCARD COUNT
  // Removals leave from the front of the source's entries in sequence order, so the entries
  // committed before the declaration are skipped by counting them off. From the rejoin on, the
  // entries in front of the period's end are counted off as well, and a removal past them is not
  // counted. The catch-up and a later period each count their own entries in the same cycle.
  assign front_seq = (count_q != '0) ? entry_q[0].seq : next_seq_q;
  assign late_ahead = late_rise ? commit_prior_q - front_seq : late_ahead_q;
  assign late_left = rejoin_i ? commit_prior_q - front_seq : late_left_q;
  assign catch_ahead = catch_ahead_q;
  assign catch_left = catch_left_q;
  assign evict_block = !reference_i &&
      ((catch_active && (catch_ahead == '0) && (catch_left != '0)) ||
      ((late_i || rejoin_i || wait_q) && (late_ahead == '0)));

  assign removed = removed_t'(drop_count) + removed_t'(discard) + removed_t'(evict);
  assign late_skip = (late_ahead < fifo_seq_t'(removed)) ? removed_t'(late_ahead) : removed;
  assign late_end_skip = (late_left < fifo_seq_t'(removed)) ? removed_t'(late_left) : removed;
  assign catch_skip = (catch_ahead < fifo_seq_t'(removed)) ? removed_t'(catch_ahead) : removed;
  assign catch_end_skip = (catch_left < fifo_seq_t'(removed)) ? removed_t'(catch_left) : removed;

  // Each part counts the removals between its low and high bounds. The reference source counts
  // its skips at the output instead.
  always_comb begin
    catch_low  = '0;
    catch_high = '0;
    late_low   = '0;
    late_high  = '0;
    if (!reference_i) begin
      if (catch_active) begin
        catch_low  = catch_skip;
        catch_high = catch_end_skip;
      end
      if (late_i) begin
        late_low  = late_skip;
        late_high = removed;
      end else if (rejoin_i || wait_q) begin
        late_low  = late_skip;
        late_high = late_end_skip;
      end
    end
  end

  // The bounds are registered before the count is formed and drained, to keep the adds off the
  // compare paths.
  assign counted = catch_high_q - catch_low_q + late_high_q - late_low_q;
  assign total   = total_t'(pending_q) + total_t'(counted);
  assign drained = (total > total_t'(3)) ? 2'd3 : total[1:0];

  // Highest cutoff from the declaration to the rejoin
  always_comb begin
    highest_next_valid = highest_valid_q;
    highest_next = highest_q;
    if (late_rise) begin
      highest_next_valid = cutoff_valid_i;
      highest_next = cutoff_q;
    end else if ((late_i || rejoin_i) && cutoff_valid_i && (!highest_valid_q || stamp_after(
            cutoff_q, highest_q
        ))) begin
      highest_next_valid = 1'b1;
      highest_next = cutoff_q;
    end
  end

  // The catch-up ends in a cycle with the cutoff applied and no entry below it at the heads, or
  // once every entry of its period has left.
  assign catch_done = (catch_left == '0) ||
      (window_cutoff_valid && (fifo_head_valid_i[0] ? !head_old[0] : fifo_empty_i));
  assign catch_continue = catch_active && !catch_done;

  // A period that rejoins while the catch-up of an earlier one runs waits for it, since its
  // entries lie behind the earlier ones. Its skip count and cutoff stay in the late registers,
  // which only the next declaration overwrites, and that declaration drops the waiting period.
  assign catch_start = rejoin_i && !catch_continue;
  assign wait_start = rejoin_i && catch_continue;
  assign wait_done = wait_q && !late_rise && catch_active && catch_done;

  assign catch_next = !clear_i &&
      (catch_continue || wait_done || (catch_start && highest_next_valid && !reference_i));
  assign catch_cutoff_next = (!clear_i && (catch_start || wait_done)) ? highest_next :
      catch_cutoff_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      late_prior_q <= 1'b0;
      commit_prior_q <= '0;
      late_ahead_q <= '0;
      catch_ahead_q <= '0;
      late_left_q <= '0;
      catch_left_q <= '0;
      catch_q <= 1'b0;
      wait_q <= 1'b0;
      catch_low_q <= '0;
      catch_high_q <= '0;
      late_low_q <= '0;
      late_high_q <= '0;
      pending_q <= '0;
    end else if (clear_i) begin
      late_prior_q <= 1'b0;
      commit_prior_q <= '0;
      late_ahead_q <= '0;
      catch_ahead_q <= '0;
      late_left_q <= '0;
      catch_left_q <= '0;
      catch_q <= 1'b0;
      wait_q <= 1'b0;
      catch_low_q <= '0;
      catch_high_q <= '0;
      late_low_q <= '0;
      late_high_q <= '0;
      pending_q <= '0;
    end else begin
      late_prior_q <= late_i;
      commit_prior_q <= fifo_commit_seq_i;
      late_ahead_q <= late_ahead - fifo_seq_t'(late_skip);
      catch_ahead_q <= (catch_start || wait_done) ? late_ahead - fifo_seq_t'(late_skip) :
          catch_ahead - fifo_seq_t'(catch_skip);
      late_left_q <= late_left - fifo_seq_t'(late_end_skip);
      catch_left_q <= (catch_start || wait_done) ? late_left - fifo_seq_t'(late_end_skip) :
          catch_left - fifo_seq_t'(catch_end_skip);
      catch_q <= catch_next;
      catch_low_q <= catch_low;
      catch_high_q <= catch_high;
      late_low_q <= late_low;
      late_high_q <= late_high;
      pending_q <= pending_t'(total - total_t'(drained));
      if (late_rise || wait_done) begin
        wait_q <= 1'b0;
      end else if (wait_start) begin
        wait_q <= highest_next_valid && !reference_i;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      highest_valid_q <= 1'b0;
      highest_q <= '0;
      catch_cutoff_q <= '0;
    end else if (clear_i) begin
      highest_valid_q <= 1'b0;
    end else begin
      highest_valid_q <= highest_next_valid;
      highest_q <= highest_next;
      if (catch_start || wait_done) begin
        catch_cutoff_q <= highest_next;
      end
    end
  end

  // OUTPUTS
  assign fifo_pop_o = clear_i ? 2'd0 : pop;
  assign discard_o = clear_i ? 2'd0 : discard;

  // A skip leaves in its own cycle, as the skip pulse of the merge does, so that 0x28 of the
  // reference source and 0x1840 take every skip in the same cycle.
  assign discard_count_o = clear_i ? 2'd0 : reference_i ? discard : drained;

  // A run start hands over the backlog and the counts of the cycle before in one step, so that the
  // bank latched at that run start holds them from its latch on.
  assign discard_flush_o = clear_i ? total : '0;

  assign load_o = clear_i ? 2'd0 : load;
  assign load_entry_o = load_entry;
  assign window_o = entry_q;
  assign range_start_o = (count_q != '0) ? entry_q[0].seq : next_seq_q;
  assign occupied_o = (count_q != '0);

endmodule
