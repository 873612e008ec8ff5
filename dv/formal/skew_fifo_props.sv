// Proof wrapper of the source FIFO at full size.
`include "dv/checkers/sgt_skew_fifo_pointers.svh"

module skew_fifo_props
  import sgt_pkg::*;
(
    input logic                     clk_i,
    input logic                     rst_ni,
    input logic                     run_start_i,
    input coarse_t                  now_i,
    input coarse_t                  cfg_preset_i,
    input logic      [CYCLES_W-1:0] cfg_arrival_window_i,
    input logic                     rx_fifo_write_i,
    input prim_t                    rx_fifo_prim_i,
    input logic                     rx_fifo_commit_i,
    input sgt_time_t                rx_fifo_commit_watermark_i,
    input sgt_time_t                rx_fifo_commit_first_i,
    input logic                     rx_fifo_commit_seq_gap_i,
    input logic                     rx_fifo_abort_i,
    input logic                     rx_fifo_link_down_i,
    input logic      [         1:0] merge_fifo_pop_i,
    input fifo_seq_t                hold_step_i,
    input sgt_time_t                merge_fifo_retire_i,
    input logic                     record_fifo_req_i,
    input fifo_seq_t                record_fifo_seq_i
);

  localparam int unsigned SLACK = 64;  // cycles from the range check to the commit
  localparam int unsigned AHEAD = AHEAD_MARGIN_CYCLES + SLACK;
  localparam int unsigned SINCE_W = CYCLES_W + 1;
  localparam time_diff_t WINDOW_MAX = time_diff_t'({CYCLES_W{1'b1}});
  localparam time_diff_t AGE_LIMIT = (WINDOW_MAX + WINDOW_MAX + time_diff_t'(SLACK)) <<< FINE_W;
  localparam time_diff_t AHEAD_LIMIT = time_diff_t'(AHEAD * 256);

  sgt_time_t watermark;
  logic watermark_valid;
  logic full;
  fifo_entry_t [1:0] head;
  logic [1:0] head_valid;
  logic empty;
  fifo_seq_t commit_seq;
  gap_t [GAP_QUEUE_DEPTH-1:0] gaps;
  logic record_gnt;
  logic record_valid;
  prim_t record_prim;
  logic [FIFO_ADDR_W:0] level;
  fifo_seq_t hold_q;

  sgt_skew_fifo u_fifo (
      .clk_i                     (clk_i),
      .rst_ni                    (rst_ni),
      .run_start_i               (run_start_i),
      .now_i                     (now_i),
      .cfg_preset_i              (cfg_preset_i),
      .cfg_arrival_window_i      (cfg_arrival_window_i),
      .rx_fifo_write_i           (rx_fifo_write_i),
      .rx_fifo_prim_i            (rx_fifo_prim_i),
      .rx_fifo_commit_i          (rx_fifo_commit_i),
      .rx_fifo_commit_watermark_i(rx_fifo_commit_watermark_i),
      .rx_fifo_commit_first_i    (rx_fifo_commit_first_i),
      .rx_fifo_commit_seq_gap_i  (rx_fifo_commit_seq_gap_i),
      .rx_fifo_abort_i           (rx_fifo_abort_i),
      .rx_fifo_link_down_i       (rx_fifo_link_down_i),
      .fifo_rx_watermark_o       (watermark),
      .fifo_rx_watermark_valid_o (watermark_valid),
      .fifo_rx_full_o            (full),
      .fifo_merge_head_o         (head),
      .fifo_merge_head_valid_o   (head_valid),
      .fifo_merge_empty_o        (empty),
      .fifo_merge_commit_seq_o   (commit_seq),
      .merge_fifo_pop_i          (merge_fifo_pop_i),
      .merge_fifo_hold_i         (hold_q),
      .merge_fifo_hold_valid_i   (1'b1),
      .merge_fifo_retire_i       (merge_fifo_retire_i),
      .fifo_coinc_gaps_o         (gaps),
      .record_fifo_req_i         (record_fifo_req_i),
      .record_fifo_seq_i         (record_fifo_seq_i),
      .fifo_record_gnt_o         (record_gnt),
      .fifo_record_valid_o       (record_valid),
      .fifo_record_prim_o        (record_prim),
      .fifo_ctrl_level_o         (level)
  );

  // RESET AND HISTORY
  logic init_q = 1'b1;
  logic run_start_q;
  coarse_t now_q;
  coarse_t preset_q;
  sgt_time_t watermark_q;
  logic watermark_valid_q;

  always_ff @(posedge clk_i) begin
    init_q <= 1'b0;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      run_start_q       <= 1'b0;
      now_q             <= '0;
      preset_q          <= '0;
      watermark_q       <= '0;
      watermark_valid_q <= 1'b0;
    end else begin
      run_start_q       <= run_start_i;
      now_q             <= now_i;
      preset_q          <= cfg_preset_i;
      watermark_q       <= watermark;
      watermark_valid_q <= watermark_valid;
    end
  end

  // SHADOW POINTERS
  sgt_skew_fifo_pointers_t pointer_q;
  sgt_time_t last_stamp_q;  // last primitive of the open frame
  logic last_valid_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pointer_q    <= '0;
      hold_q       <= '0;
      last_stamp_q <= '0;
      last_valid_q <= 1'b0;
    end else if (run_start_i) begin
      pointer_q    <= '0;
      hold_q       <= '0;
      last_valid_q <= 1'b0;
    end else begin
      pointer_q <= sgt_skew_fifo_pointers_next(
          pointer_q, rx_fifo_write_i, rx_fifo_commit_i, rx_fifo_abort_i, merge_fifo_pop_i
      );
      hold_q <= hold_q + hold_step_i;
      if (rx_fifo_commit_i || rx_fifo_abort_i) begin
        last_valid_q <= 1'b0;
      end else if (rx_fifo_write_i) begin
        last_stamp_q <= rx_fifo_prim_i.stamp;
        last_valid_q <= 1'b1;
      end
    end
  end

  // ARRIVAL WINDOW
  logic ever_q;  // a commit or run start since reset
  logic [SINCE_W-1:0] since_q;  // cycles since then, saturating
  logic [CYCLES_W-1:0] window_q;  // ARRIVAL_WINDOW of that commit
  logic [SINCE_W-1:0] window_floor;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ever_q   <= 1'b0;
      since_q  <= '0;
      window_q <= '0;
    end else if (run_start_i || rx_fifo_commit_i) begin
      ever_q   <= 1'b1;
      since_q  <= '0;
      window_q <= cfg_arrival_window_i;
    end else if (since_q != '1) begin
      since_q <= since_q + SINCE_W'(1);
    end
  end

  assign window_floor = (window_q == '0) ? SINCE_W'(1) : SINCE_W'(window_q);

  // ENVIRONMENT
  // The receiver ends a frame with one commit or abort, writes only below full and checks the
  // range and order of every time of a frame against the valid committed watermark.
  function automatic logic in_range(sgt_time_t stamp, coarse_t now, logic [CYCLES_W-1:0] window);
    time_diff_t age;
    age = time_diff(coarse_to_time(now), stamp);
    return age <= time_diff_t'({window, 8'h00}) + time_diff_t'(SLACK * 256) && age >= -AHEAD_LIMIT;
  endfunction

  assume property (@(posedge clk_i) rst_ni == !init_q);
  assume property (@(posedge clk_i) init_q
      || now_i == (run_start_q ? preset_q : now_q + coarse_t'(1)));
  assume property (@(posedge clk_i) !(rx_fifo_commit_i && rx_fifo_abort_i));
  assume property (@(posedge clk_i) !rx_fifo_write_i || (!rx_fifo_commit_i && !rx_fifo_abort_i));
  assume property (@(posedge clk_i) !(rx_fifo_commit_i && rx_fifo_link_down_i));
  assume property (@(posedge clk_i) !rx_fifo_write_i || !full);
  assume property (@(posedge clk_i) !rx_fifo_commit_i || (in_range(
      rx_fifo_commit_watermark_i, now_i, cfg_arrival_window_i
  ) && (!last_valid_q || in_range(
      last_stamp_q, now_i, cfg_arrival_window_i
  ))));
  assume property (@(posedge clk_i) !rx_fifo_commit_i || !watermark_valid || (!time_after(
      watermark, rx_fifo_commit_watermark_i
  ) && (!last_valid_q || !time_after(
      watermark, last_stamp_q
  ))));

  // The merge pops only valid heads, and its hold follows the read pointer.
  assume property (@(posedge clk_i) merge_fifo_pop_i <= 2'(head_valid[0]) + 2'(head_valid[1]));
  assume property (@(posedge clk_i)
      fifo_seq_t'(hold_q + hold_step_i) - hold_q <= fifo_seq_t'(pointer_q.read - hold_q));
  assume property (@(posedge clk_i) !record_fifo_req_i
      || fifo_seq_t'(record_fifo_seq_i - hold_q) < fifo_seq_t'(pointer_q.read - hold_q));

`ifdef PROOF_WATERMARK
  // WATERMARK EXPIRY
  time_diff_t age;
  assign age = time_diff(coarse_to_time(now_i), watermark);

  assert property (@(posedge clk_i) !rst_ni
      || watermark_valid == (ever_q && since_q < window_floor));

  // WATERMARK AGE
  assert property (@(posedge clk_i) !rst_ni || !watermark_valid
      || (age <= AGE_LIMIT && age >= -AHEAD_LIMIT));

  // WATERMARK NEVER MOVES BACK
  assert property (@(posedge clk_i) !rst_ni || init_q || run_start_q || !watermark_valid_q
      || !watermark_valid || !time_after(
      watermark_q, watermark
  ));

  // INDUCTION HELPERS
  assert property (@(posedge clk_i) !rst_ni || u_fifo.idle_left_q
      == ((watermark_valid && SINCE_W'(window_q) > since_q) ? CYCLES_W'(SINCE_W'(window_q) - since_q)
          : '0));
  assert property (@(posedge clk_i) !rst_ni || !watermark_valid
      || age <= time_diff_t'({window_q, 8'h00}) + time_diff_t'({since_q, 8'h00})
                + time_diff_t'((SLACK + 1) * 256));
  assert property (@(posedge clk_i) !rst_ni || u_fifo.last_valid_q == last_valid_q);
  assert property (@(posedge clk_i) !rst_ni || !last_valid_q || u_fifo.last_stamp_q == last_stamp_q);
`endif

`ifdef PROOF_ENTRIES
  // TRACKED ENTRY
  // One write carries the token, and no other write of the run does.
  typedef enum logic [2:0] {
    TRACK_NONE,
    TRACK_WRITTEN,
    TRACK_COMMITTED,
    TRACK_READ,
    TRACK_DROPPED
  } track_state_e;

  prim_t token;  // any value, held from the initial state
  track_state_e track_q;
  fifo_seq_t track_seq_q;
  logic track_write;
  logic [1:0] token_pop;
  logic [1:0] track_due;

  assign track_write = rx_fifo_write_i && rx_fifo_prim_i == token;

  always_ff @(posedge clk_i) begin
    token <= token;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      track_q     <= TRACK_NONE;
      track_seq_q <= '0;
    end else if (run_start_i) begin
      track_q <= TRACK_NONE;
    end else begin
      unique case (track_q)
        TRACK_NONE: begin
          if (track_write) begin
            track_q     <= TRACK_WRITTEN;
            track_seq_q <= pointer_q.write;
          end
        end
        TRACK_WRITTEN: begin
          if (rx_fifo_commit_i) begin
            track_q <= TRACK_COMMITTED;
          end else if (rx_fifo_abort_i) begin
            track_q <= TRACK_DROPPED;
          end
        end
        TRACK_COMMITTED: begin
          if (track_due != '0) begin
            track_q <= TRACK_READ;
          end
        end
        default: ;
      endcase
    end
  end

  assume property (@(posedge clk_i) !track_write || track_q == TRACK_NONE);

  for (genvar k = 0; k < 2; k++) begin : g_pop
    assign token_pop[k] = merge_fifo_pop_i > 2'(k) && head[k].prim == token;
    assign track_due[k] = merge_fifo_pop_i > 2'(k) && track_q == TRACK_COMMITTED
        && fifo_seq_t'(pointer_q.read + fifo_seq_t'(k)) == track_seq_q;

    // Popped in order and only once committed
    assert property (@(posedge clk_i) !rst_ni || merge_fifo_pop_i <= 2'(k)
        || (head[k].seq == fifo_seq_t'(pointer_q.read + fifo_seq_t'(k))
            && fifo_seq_t'(pointer_q.commit - pointer_q.read) > fifo_seq_t'(k)));

    // The token leaves once, from its own place, and never after a rollback
    assert property (@(posedge clk_i) !rst_ni || !token_pop[k] || track_due[k]);

    // Nothing lost or changed on the way
    assert property (@(posedge clk_i) !rst_ni || !track_due[k] || head[k].prim == token);
  end

  assert property (@(posedge clk_i) !rst_ni || empty == (pointer_q.read == pointer_q.commit));
  assert property (@(posedge clk_i) !rst_ni || commit_seq == pointer_q.commit);

  // Capture reads of the token return it unchanged, and no other capture read returns it
  localparam int unsigned CAPTURE_LATENCY = 3;

  logic [CAPTURE_LATENCY-1:0] capture_track_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      capture_track_q <= '0;
    end else if (run_start_i) begin
      capture_track_q <= '0;
    end else begin
      capture_track_q <= {
        capture_track_q[CAPTURE_LATENCY-2:0],
        record_gnt && record_fifo_seq_i == track_seq_q && track_q == TRACK_READ
      };
    end
  end

  assert property (@(posedge clk_i) !rst_ni || !capture_track_q[CAPTURE_LATENCY-1]
                   || (record_valid && record_prim == token));
  assert property (@(posedge clk_i) !rst_ni || !record_valid || record_prim != token
                   || capture_track_q[CAPTURE_LATENCY-1]);
`ifdef COVER
  cover property (@(posedge clk_i) track_due[0] || track_due[1]);
  cover property (@(posedge clk_i) track_q == TRACK_DROPPED && merge_fifo_pop_i != '0);
  cover property (@(posedge clk_i) capture_track_q[CAPTURE_LATENCY-1]);
`endif
`endif

endmodule
