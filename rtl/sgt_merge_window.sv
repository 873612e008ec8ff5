// One source's merge window with load, drop, eviction, discard count and readiness for the next reference.
module sgt_merge_window
  import sgt_pkg::*;
(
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
    // next reference
    input  logic                           next_valid_i,
    input  fifo_seq_t                      next_seq_i,
    input  sgt_time_t                      next_high_i,
    input  sgt_time_t                      next_low_i,
    input  logic                           need_head_i,
    input  logic                           cutoff_valid_i,
    input  sgt_time_t                      cutoff_i,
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
  localparam int unsigned TOTAL_W = PENDING_W + 1;

  typedef logic [DEPTH_W-1:0] depth_t;
  typedef logic [REMOVED_W-1:0] removed_t;
  typedef logic [PENDING_W-1:0] pending_t;
  typedef logic [TOTAL_W-1:0] total_t;

  win_entry_t  [WINDOW_DEPTH-1:0] entry_q;
  win_entry_t  [WINDOW_DEPTH-1:0] entry_d;
  depth_t                         count_q;
  depth_t                         count_d;
  fifo_seq_t                      next_seq_q;
  sgt_time_t                      newest_stamp_q;
  logic                           evicted_q;
  sgt_time_t                      evicted_stamp_q;

  logic        [WINDOW_DEPTH-1:0] entry_old;
  logic                           newest_beyond;
  depth_t                         drop_count;
  logic        [             1:0] head_old;
  logic                           head_beyond;
  logic                           watermark_beyond;
  logic                           oldest_in_range;
  logic        [             1:0] discard;
  logic                           evict;
  depth_t                         room;
  logic        [             1:0] load;
  fifo_entry_t [             1:0] load_entry;
  logic        [     SHIFT_W-1:0] shift;
  logic        [     SHIFT_W-1:0] kept;
  logic                           entry_enable;

  logic                           covered;
  logic                           seen_late;
  logic                           complete;
  logic                           full_in_range;
  logic                           eviction_seen;

  logic                           late_prior_q;
  fifo_seq_t                      commit_prior_q;
  fifo_seq_t                      late_ahead_q;  // entries committed before the declaration
  fifo_seq_t                      catch_ahead_q;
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
  logic                           catch_active;
  sgt_time_t                      catch_cutoff;
  sgt_time_t                      window_cutoff;
  logic                           window_cutoff_valid;
  sgt_time_t                      head_cutoff;
  logic                           head_cutoff_valid;
  logic                           evict_block;
  logic                           catch_done;
  logic                           catch_continue;
  logic                           catch_start;
  logic                           wait_start;
  logic                           wait_done;
  removed_t                       removed;
  removed_t                       late_skip;
  removed_t                       catch_skip;
  removed_t                       counted;
  removed_t                       counted_q;
  total_t                         total;
  logic        [             1:0] drained;

  // CATCH-UP CUTOFF
  // After a rejoin, another source drops and discards against the highest cutoff of its late period
  // until no entry below it is left, so that exactly those entries are counted. That cutoff is not
  // above the cutoff of the merge while the half-width holds, as the frontier only moves forward. A
  // later raise of the half-width leaves it in place, since the period's count keeps its cutoff. The
  // rejoin cycle still counts as late, so that the catch-up starts from registers.
  assign late_rise = late_i && !late_prior_q;
  assign catch_active = catch_q;
  assign catch_cutoff = catch_cutoff_q;

  assign window_cutoff = catch_active ? catch_cutoff : cutoff_i;
  assign window_cutoff_valid = catch_active ? !cutoff_hold_i : cutoff_valid_i;
  assign head_cutoff = catch_active ? catch_cutoff : head_cutoff_i;
  assign head_cutoff_valid = catch_active ? !cutoff_hold_i : head_cutoff_valid_i;

  // ENTRY COMPARES
  always_comb begin
    drop_count = '0;
    for (int i = 0; i < WINDOW_DEPTH; i++) begin
      entry_old[i] = entry_q[i].valid && window_cutoff_valid &&
          time_after(window_cutoff, entry_q[i].stamp);
      drop_count = drop_count + depth_t'(entry_old[i]);
    end
  end

  // Entries are in time order, so some entry lies beyond T + hw exactly when the newest does. The
  // newest stamp is kept in its own register, which takes every loaded entry.
  assign newest_beyond   = (count_q != '0) && time_after(newest_stamp_q, next_high_i);

  assign oldest_in_range = !time_after(next_low_i, entry_q[0].stamp);

  // HEAD COMPARES
  always_comb begin
    for (int k = 0; k < 2; k++) begin
      head_old[k] = fifo_head_valid_i[k] && head_cutoff_valid &&
          time_after(head_cutoff, fifo_head_i[k].prim.stamp);
    end
  end

  assign head_beyond = time_after(fifo_head_i[0].prim.stamp, next_high_i);
  assign watermark_beyond = fifo_watermark_valid_i && time_after(fifo_watermark_i, next_high_i);

  // DISCARD AND LOAD
  // The reference source discards one entry per cycle, so every skipped reference gets its own pulse.
  always_comb begin
    discard = 2'd0;
    if (head_old[0]) begin
      discard = (head_old[1] && fifo_head_valid_i[1] && !reference_i) ? 2'd2 : 2'd1;
    end
  end

  // A full window never waits for room, except that the reference source keeps its next reference.
  // An entry committed while the source is late is not evicted until its count is decided.
  assign evict = (count_q == FULL) && (drop_count == '0) && (discard == 2'd0) &&
      fifo_head_valid_i[0] && ((next_valid_i && !head_beyond) || need_head_i) &&
      (!reference_i || !next_valid_i || (entry_q[0].seq != next_seq_i)) && !evict_block;

  assign room = FULL - count_q + drop_count + depth_t'(evict);

  always_comb begin
    load = 2'(fifo_head_valid_i[0] && !head_old[0]) +
        2'(fifo_head_valid_i[0] && fifo_head_valid_i[1] && !head_old[1]);
    if (depth_t'(load) > room) begin
      load = room[1:0];
    end
  end

  assign load_entry[0] = head_old[0] ? fifo_head_i[1] : fifo_head_i[0];
  assign load_entry[1] = fifo_head_i[1];

  // WINDOW UPDATE
  assign shift = SHIFT_W'(drop_count) + SHIFT_W'(evict);
  assign kept = SHIFT_W'(count_q) - shift;

  always_comb begin
    for (int i = 0; i < WINDOW_DEPTH; i++) begin
      entry_d[i] = '0;
      for (int j = 0; j < WINDOW_DEPTH; j++) begin
        if ((shift == SHIFT_W'(j)) && (i + j < WINDOW_DEPTH)) begin
          entry_d[i] = entry_q[i+j];
        end
      end
      if (SHIFT_W'(i) >= kept) begin
        entry_d[i] = '0;
        if ((SHIFT_W'(i) == kept) && (load != 2'd0)) begin
          entry_d[i].valid = 1'b1;
          entry_d[i].seq = load_entry[0].seq;
          entry_d[i].stamp = load_entry[0].prim.stamp;
          entry_d[i].payload = load_entry[0].prim.payload;
        end
        if ((SHIFT_W'(i) == kept + 1'b1) && (load == 2'd2)) begin
          entry_d[i].valid = 1'b1;
          entry_d[i].seq = load_entry[1].seq;
          entry_d[i].stamp = load_entry[1].prim.stamp;
          entry_d[i].payload = load_entry[1].prim.payload;
        end
      end
      entry_d[i].thresh0 = entry_d[i].valid && (entry_d[i].payload >= thresh0_i);
      entry_d[i].thresh1 = entry_d[i].valid && (entry_d[i].payload >= thresh1_i);
      if (clear_i) begin
        entry_d[i] = '0;
      end
    end
  end

  assign count_d = clear_i ? '0 : depth_t'(kept) + depth_t'(load);
  assign entry_enable = clear_i || (shift != '0) || (load != 2'd0) || thresh_update_i;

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
  assign covered = newest_beyond || (fifo_head_valid_i[0] && head_beyond) ||
      (!fifo_head_valid_i[0] && fifo_empty_i);
  assign seen_late = late_i && !watermark_beyond;
  assign complete = watermark_beyond && covered;
  assign full_in_range = (count_q == FULL) && oldest_in_range && !newest_beyond;
  assign eviction_seen = (evicted_q && !time_after(
      next_low_i, evicted_stamp_q
  )) || (evict && oldest_in_range);

  assign ready_o = !enable_i || seen_late || complete || full_in_range;
  assign late_o = enable_i && seen_late;
  assign truncated_o = enable_i && !seen_late && (eviction_seen || (full_in_range && !complete));

  // LATE DISCARD COUNT
  // Removals leave from the front of the source's entries in sequence order, so the entries
  // committed before the declaration are skipped by counting them off.
  assign front_seq = (count_q != '0) ? entry_q[0].seq : next_seq_q;
  assign late_ahead = late_rise ? commit_prior_q - front_seq : late_ahead_q;
  assign catch_ahead = catch_ahead_q;
  assign evict_block = !reference_i && ((catch_active && (catch_ahead == '0)) ||
      ((late_i || rejoin_i) && (late_ahead == '0)));

  assign removed = removed_t'(drop_count) + removed_t'(discard) + removed_t'(evict);
  assign late_skip = (late_ahead < fifo_seq_t'(removed)) ? removed_t'(late_ahead) : removed;
  assign catch_skip = (catch_ahead < fifo_seq_t'(removed)) ? removed_t'(catch_ahead) : removed;

  always_comb begin
    counted = '0;
    if (reference_i) begin
      counted = removed_t'(discard);
    end else if (catch_active) begin
      counted = removed - catch_skip;
    end else if (late_i || rejoin_i) begin
      counted = removed - late_skip;
    end
  end

  // The count is registered before it is drained, to keep the adds off the compare paths.
  assign total   = total_t'(pending_q) + total_t'(counted_q);
  assign drained = (total > total_t'(3)) ? 2'd3 : total[1:0];

  // Highest cutoff from the declaration to the rejoin
  always_comb begin
    highest_next_valid = highest_valid_q;
    highest_next = highest_q;
    if (late_rise) begin
      highest_next_valid = cutoff_valid_i;
      highest_next = cutoff_i;
    end else if ((late_i || rejoin_i) && cutoff_valid_i && (!highest_valid_q || time_after(
            cutoff_i, highest_q
        ))) begin
      highest_next_valid = 1'b1;
      highest_next = cutoff_i;
    end
  end

  // The catch-up ends in a cycle with the cutoff applied and no entry below it at the heads.
  assign catch_done = window_cutoff_valid && (fifo_head_valid_i[0] ? !head_old[0] : fifo_empty_i);
  assign catch_continue = catch_active && !catch_done;

  // A period that rejoins while the catch-up of an earlier one runs waits for it, since its
  // entries lie behind the earlier ones. Its skip count and cutoff stay in the late registers,
  // which only the next declaration overwrites, and that declaration drops the waiting period.
  assign catch_start = rejoin_i && !catch_continue;
  assign wait_start = rejoin_i && catch_continue;
  assign wait_done = wait_q && !late_rise && catch_active && catch_done;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      late_prior_q <= 1'b0;
      commit_prior_q <= '0;
      late_ahead_q <= '0;
      catch_ahead_q <= '0;
      catch_q <= 1'b0;
      wait_q <= 1'b0;
      counted_q <= '0;
      pending_q <= '0;
    end else if (clear_i) begin
      late_prior_q <= 1'b0;
      commit_prior_q <= '0;
      late_ahead_q <= '0;
      catch_ahead_q <= '0;
      catch_q <= 1'b0;
      wait_q <= 1'b0;
      counted_q <= '0;
      pending_q <= '0;
    end else begin
      late_prior_q <= late_i;
      commit_prior_q <= fifo_commit_seq_i;
      late_ahead_q <= late_ahead - fifo_seq_t'(late_skip);
      catch_ahead_q <= (catch_start || wait_done) ? late_ahead - fifo_seq_t'(late_skip) :
          catch_ahead - fifo_seq_t'(catch_skip);
      catch_q <= catch_continue || wait_done || (catch_start && highest_next_valid && !reference_i);
      counted_q <= counted;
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
  assign fifo_pop_o = clear_i ? 2'd0 : discard + load;
  assign discard_o = clear_i ? 2'd0 : discard;
  assign discard_count_o = clear_i ? 2'd0 : drained;
  assign load_o = clear_i ? 2'd0 : load;
  assign load_entry_o = load_entry;
  assign window_o = entry_q;
  assign range_start_o = (count_q != '0) ? entry_q[0].seq : next_seq_q;
  assign occupied_o = (count_q != '0);

endmodule
