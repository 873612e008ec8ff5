// Bound assertions for the cycle in which the merge starts a reference.
module sgt_merge_start_checker
  import sgt_pkg::*;
#(
    parameter int unsigned NUM_SOURCES = 16
) (
    input logic                           clk_i,
    input logic                           rst_ni,
    input logic                           run_start_i,
    // the merge's registered copies of the settings
    input logic        [ NUM_SOURCES-1:0] cfg_enable_i,
    input logic        [HALF_WIDTH_W-1:0] cfg_half_width_i            [NUM_SOURCES],
    input sgt_time_t                      fifo_merge_watermark_i      [NUM_SOURCES],
    input logic        [ NUM_SOURCES-1:0] fifo_merge_watermark_valid_i,
    input fifo_seq_t                      fifo_merge_commit_seq_i     [NUM_SOURCES],
    input fifo_entry_t [             1:0] fifo_merge_head_i           [NUM_SOURCES],
    input logic        [             1:0] merge_fifo_pop_o            [NUM_SOURCES],
    input logic        [ NUM_SOURCES-1:0] horizon_merge_late_i,
    input logic                           merge_coinc_valid_o,
    input sgt_time_t                      merge_coinc_ref_time_o,
    input win_entry_t  [WINDOW_DEPTH-1:0] merge_coinc_window_o        [NUM_SOURCES],
    input logic        [ NUM_SOURCES-1:0] merge_coinc_truncated_o,
    // internal
    input logic        [ NUM_SOURCES-1:0] ref_select,
    input logic                           ref_advance,
    input fifo_seq_t                      ref_seq,
    input logic                           pin_room,
    input logic                           settings_change,
    input logic                           recompute,
    input logic                           boundary_hold
);

  // Cycles from an event to the earliest start it allows: the commit of the reference, a covering
  // commit without entries, one with entries, which must pass the FIFO fetch, and a late
  // declaration. The merge sees a commit five cycles after its trailer is on the link, so the
  // commit leads are five less than those of the interface. The commit of a truncated source's
  // eighth entry in range counts as one with entries.
  localparam int REFERENCE_LEAD = 6;
  localparam int COVER_LEAD = 1;
  localparam int ENTRY_LEAD = 4;
  localparam int LATE_LEAD = 1;
  localparam int EXCESS_MAX = 32;
  localparam int HISTORY = 256;
  localparam int POPPED = 128;

  typedef logic [$clog2(HISTORY)-1:0] history_t;
  typedef logic [$clog2(POPPED)-1:0] popped_t;
  typedef logic signed [FIFO_SEQ_W-1:0] seq_diff_t;

  // The FIFO sequence number seq is committed when the commit count has passed it.
  function automatic logic seq_committed(fifo_seq_t commit_seq, fifo_seq_t seq);
    fifo_seq_t distance;
    distance = commit_seq - seq - 1'b1;
    return !distance[FIFO_SEQ_W-1];
  endfunction

  /* verilator lint_off SYNCASYNCNET */  // assertions sample the asynchronous reset as a disable
  default clocking cb @(posedge clk_i);
  endclocking
  default disable iff (!rst_ni);
  /* verilator lint_on SYNCASYNCNET */

  // HISTORY
  // Index 0 holds the cycle in which a start is decided, one cycle before it shows. A reset
  // marks the whole history as a run start.
  sgt_time_t                   edge_q          [NUM_SOURCES] [HISTORY];
  fifo_seq_t                   commit_seq_q    [NUM_SOURCES] [HISTORY];
  logic      [    HISTORY-1:0] edge_valid_q    [NUM_SOURCES];
  logic      [    HISTORY-1:0] late_q          [NUM_SOURCES];
  logic      [    HISTORY-1:0] run_start_q;
  logic      [    HISTORY-1:0] stall_q;
  logic      [NUM_SOURCES-1:0] enable_q;
  fifo_seq_t                   ref_seq_q;
  fifo_seq_t                   ref_commit_seq_q[    HISTORY];
  fifo_seq_t                   ref_commit_seq;
  logic                        stall;
  history_t                    write_q;

  assign stall = !pin_room || settings_change || recompute || boundary_hold;

  always_comb begin
    ref_commit_seq = '0;
    for (int s = 0; s < NUM_SOURCES; s++) begin
      ref_commit_seq |= ref_select[s] ? fifo_merge_commit_seq_i[s] : '0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      run_start_q <= '1;
      stall_q     <= '0;
      enable_q    <= '0;
      ref_seq_q   <= '0;
      for (int s = 0; s < NUM_SOURCES; s++) begin
        edge_valid_q[s] <= '0;
        late_q[s] <= '0;
      end
    end else begin
      run_start_q <= {run_start_q[HISTORY-2:0], run_start_i};
      stall_q     <= {stall_q[HISTORY-2:0], stall};
      enable_q    <= cfg_enable_i;
      if (ref_advance) begin
        ref_seq_q <= ref_seq;
      end
      for (int s = 0; s < NUM_SOURCES; s++) begin
        edge_valid_q[s] <= {edge_valid_q[s][HISTORY-2:0], fifo_merge_watermark_valid_i[s]};
        late_q[s] <= {late_q[s][HISTORY-2:0], horizon_merge_late_i[s]};
      end
    end
  end

  // The wide history is a ring written once per cycle, so that only a start reads it.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      write_q <= '0;
    end else begin
      write_q <= write_q + 1'b1;
    end
  end

  always_ff @(posedge clk_i) begin
    ref_commit_seq_q[write_q] <= ref_commit_seq;
    for (int s = 0; s < NUM_SOURCES; s++) begin
      edge_q[s][write_q]       <= fifo_merge_watermark_i[s] - TIME_W'(cfg_half_width_i[s]);
      commit_seq_q[s][write_q] <= fifo_merge_commit_seq_i[s];
    end
  end

  // POPPED ENTRIES
  // The stamps of the latest POPPED of a source give the entries in range that a truncated window
  // has evicted.
  logic      [      POPPED-1:0] popped_valid_q[NUM_SOURCES];
  fifo_seq_t                    popped_seq_q  [NUM_SOURCES] [POPPED];
  sgt_time_t                    popped_stamp_q[NUM_SOURCES] [POPPED];
  logic      [HALF_WIDTH_W-1:0] half_width_q  [NUM_SOURCES];

  for (genvar s = 0; s < NUM_SOURCES; s++) begin : g_popped
    sgt_merge_popped_record #(
        .DEPTH(POPPED)
    ) u_popped (
        .clk_i            (clk_i),
        .rst_ni           (rst_ni),
        .run_start_i      (run_start_i),
        .fifo_merge_head_i(fifo_merge_head_i[s]),
        .merge_fifo_pop_o (merge_fifo_pop_o[s]),
        .popped_valid_o   (popped_valid_q[s]),
        .popped_seq_o     (popped_seq_q[s]),
        .popped_stamp_o   (popped_stamp_q[s])
    );
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int s = 0; s < NUM_SOURCES; s++) begin
        half_width_q[s] <= '0;
      end
    end else begin
      for (int s = 0; s < NUM_SOURCES; s++) begin
        half_width_q[s] <= cfg_half_width_i[s];
      end
    end
  end

  function automatic history_t back(history_t write, int k);
    return write - history_t'(k + 1);
  endfunction

  // EARLIEST START
  // Each term is the number of cycles the start came after the earliest cycle one event allows.
  // The start is never early for any term, and it is late for all of them by at most
  // EXCESS_MAX cycles outside the merge's stalls.
  int   gap_q;
  int   reference_margin;
  int   cover_margin;
  int   excess;
  int   stalled;
  logic run_seen;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      gap_q <= HISTORY;
    end else if (run_start_i) begin
      gap_q <= HISTORY;
    end else if (merge_coinc_valid_o) begin
      gap_q <= 1;
    end else if (gap_q < HISTORY) begin
      gap_q <= gap_q + 1;
    end
  end

  always_comb begin
    int   age;
    logic open;
    reference_margin = HISTORY;
    cover_margin = HISTORY;
    excess = HISTORY;
    stalled = 0;
    run_seen = 1'b0;
    if (merge_coinc_valid_o) begin
      age  = 0;
      open = 1'b1;
      for (int k = 0; k < HISTORY; k++) begin
        open &= !run_start_q[k] && seq_committed(ref_commit_seq_q[back(write_q, k)], ref_seq_q);
        age += int'(open);
      end
      reference_margin = age - REFERENCE_LEAD;
      for (int s = 0; s < NUM_SOURCES; s++) begin
        if (enable_q[s]) begin
          int lead;
          int margin;
          age  = 0;
          open = 1'b1;
          for (int k = 0; k < HISTORY; k++) begin
            open &= !run_start_q[k] && edge_valid_q[s][k] && time_after(
                edge_q[s][back(write_q, k)], merge_coinc_ref_time_o
            );
            age += int'(open);
          end
          lead = COVER_LEAD;
          if (age > 0 && age < HISTORY && commit_seq_q[s][back(
                  write_q, age-1
              )] != commit_seq_q[s][back(
                  write_q, age
              )]) begin
            lead = ENTRY_LEAD;
          end
          margin = age - lead;
          // A truncated window no longer waits from the commit of its eighth entry in range on,
          // counted from the first in range, which the window may have evicted.
          if (merge_coinc_truncated_o[s]) begin
            sgt_time_t low;
            sgt_time_t high;
            fifo_seq_t first;
            fifo_seq_t eighth;
            logic      found;
            logic      ended;
            logic      known;
            int        evicted;
            low   = merge_coinc_ref_time_o - TIME_W'(half_width_q[s]);
            high  = merge_coinc_ref_time_o + TIME_W'(half_width_q[s]);
            found = 1'b0;
            first = '0;
            for (int e = 0; e < WINDOW_DEPTH; e++) begin
              if (merge_coinc_window_o[s][e].valid && !time_after(
                      low, merge_coinc_window_o[s][e].stamp
                  ) && !time_after(
                      merge_coinc_window_o[s][e].stamp, high
                  ) && (!found || seq_diff_t'(merge_coinc_window_o[s][e].seq - first) < 0)) begin
                found = 1'b1;
                first = merge_coinc_window_o[s][e].seq;
              end
            end
            ended   = !found;
            known   = 1'b0;
            evicted = 0;
            for (int k = 1; k < POPPED; k++) begin
              if (!ended) begin
                fifo_seq_t seq;
                popped_t   slot;
                seq  = first - fifo_seq_t'(k);
                slot = popped_t'(seq);
                if (!popped_valid_q[s][slot]) begin
                  ended = 1'b1;
                  known = 1'b1;
                end else if (popped_seq_q[s][slot] != seq) begin
                  ended = 1'b1;
                end else if (time_after(
                        low, popped_stamp_q[s][slot]
                    ) || time_after(
                        popped_stamp_q[s][slot], high
                    )) begin
                  ended = 1'b1;
                  known = 1'b1;
                end else begin
                  evicted++;
                end
              end
            end
            // An eighth older than the popped entries is not placed, and the source is left out.
            if (!known) begin
              margin = HISTORY;
            end else begin
              eighth = first - fifo_seq_t'(evicted) + fifo_seq_t'(WINDOW_DEPTH - 1);
              age    = 0;
              open   = 1'b1;
              for (int k = 0; k < HISTORY; k++) begin
                open &= !run_start_q[k] && seq_committed(commit_seq_q[s][back(write_q, k)], eighth);
                age += int'(open);
              end
              if (age - ENTRY_LEAD > margin) begin
                margin = age - ENTRY_LEAD;
              end
            end
          end
          // A late source no longer holds the reference from its declaration on.
          if (late_q[s][0]) begin
            age  = 0;
            open = 1'b1;
            for (int k = 0; k < HISTORY; k++) begin
              open &= !run_start_q[k] && late_q[s][k];
              age += int'(open);
            end
            if (age - LATE_LEAD > margin) begin
              margin = age - LATE_LEAD;
            end
          end
          if (margin < cover_margin) begin
            cover_margin = margin;
          end
        end
      end
      excess = int'(gap_q) - 1;
      if (reference_margin < excess) begin
        excess = reference_margin;
      end
      if (cover_margin < excess) begin
        excess = cover_margin;
      end
      for (int k = 0; k < HISTORY; k++) begin
        if (k < excess) begin
          stalled += int'(stall_q[k]);
          run_seen |= run_start_q[k];
        end
      end
    end
  end

  a_reference_lead :
  assert property (merge_coinc_valid_o |-> reference_margin >= 0)
  else
    $error(
        "start of %0h %0d cycles before its reference counted",
        merge_coinc_ref_time_o,
        -reference_margin
    );

  a_cover_lead :
  assert property (merge_coinc_valid_o |-> cover_margin >= 0)
  else
    $error(
        "start of %0h %0d cycles before its windows could be complete",
        merge_coinc_ref_time_o,
        -cover_margin
    );

  a_start_excess :
  assert property (merge_coinc_valid_o && !run_seen |-> excess - int'(stalled) <= EXCESS_MAX)
  else
    $error(
        "start of %0h %0d cycles after the earliest start outside stalls",
        merge_coinc_ref_time_o,
        excess - int'(stalled)
    );

  // LATENESS REPORT
  // The largest lateness the assertion has passed is printed at the end of the simulation. It is
  // kept across resets, so it covers the whole test.
  int        lateness_max;
  int        lateness_starts;
  sgt_time_t lateness_time;

  initial begin
    lateness_max    = -1;
    lateness_starts = 0;
    lateness_time   = '0;
  end

  always @(posedge clk_i) begin
    if (rst_ni && merge_coinc_valid_o && !run_seen) begin
      lateness_starts <= lateness_starts + 1;
      if (excess - int'(stalled) > lateness_max) begin
        lateness_max  <= excess - int'(stalled);
        lateness_time <= merge_coinc_ref_time_o;
      end
    end
  end

  final begin
    if (lateness_starts == 0) begin
      $display("%m: no start checked for lateness");
    end else begin
      $display(
          "%m: %0d starts, at most %0d cycles after the earliest start outside stalls (reference %0h)",
          lateness_starts, lateness_max, lateness_time);
    end
  end

  // COVER POINTS
  cover_start_at_earliest :
  cover property (merge_coinc_valid_o && excess == 0);

  cover_start_at_reference_lead :
  cover property (merge_coinc_valid_o && reference_margin == 0);

  cover_start_at_window_lead :
  cover property (merge_coinc_valid_o && cover_margin == 0 && gap_q > 1 && reference_margin > 0);

endmodule

bind sgt_merge sgt_merge_start_checker #(
    .NUM_SOURCES(NUM_SOURCES)
) u_merge_start_checker (
    .clk_i                       (clk_i),
    .rst_ni                      (rst_ni),
    .run_start_i                 (run_start_i),
    .cfg_enable_i                (enable_q),
    .cfg_half_width_i            (half_width_q),
    .fifo_merge_watermark_i      (fifo_merge_watermark_i),
    .fifo_merge_watermark_valid_i(fifo_merge_watermark_valid_i),
    .fifo_merge_commit_seq_i     (fifo_merge_commit_seq_i),
    .fifo_merge_head_i           (fifo_merge_head_i),
    .merge_fifo_pop_o            (merge_fifo_pop_o),
    .horizon_merge_late_i        (horizon_merge_late_i),
    .merge_coinc_valid_o         (merge_coinc_valid_o),
    .merge_coinc_ref_time_o      (merge_coinc_ref_time_o),
    .merge_coinc_window_o        (merge_coinc_window_o),
    .merge_coinc_truncated_o     (merge_coinc_truncated_o),
    .ref_select                  (ref_select_q),
    .ref_advance                 (ref_advance),
    .ref_seq                     (ref_seq_q),
    .pin_room                    (pin_room),
    .settings_change             (settings_change_q),
    .recompute                   (recompute_q),
    .boundary_hold               (boundary_hold)
);
