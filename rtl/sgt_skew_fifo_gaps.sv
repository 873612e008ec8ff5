// Gap queue of one source FIFO.
module sgt_skew_fifo_gaps
  import sgt_pkg::*;
(
    input  logic                            clk_i,
    input  logic                            rst_ni,
    input  logic                            run_start_i,
    input  coarse_t                         now_i,
    input  logic      [       CYCLES_W-1:0] cfg_arrival_window_i,
    input  sgt_time_t                       fifo_gaps_watermark_i,
    input  logic                            fifo_gaps_watermark_valid_i,
    input  logic                            rx_gaps_open_i,
    input  logic                            rx_gaps_commit_i,
    input  logic                            rx_gaps_seq_gap_i,
    input  sgt_time_t                       rx_gaps_first_i,
    input  sgt_time_t                       merge_gaps_retire_i,
    output gap_t      [GAP_QUEUE_DEPTH-1:0] gaps_coinc_gaps_o
);

  localparam int unsigned LAST = GAP_QUEUE_DEPTH - 1;

  gap_t [GAP_QUEUE_DEPTH-1:0] gaps_q;
  gap_t [GAP_QUEUE_DEPTH-1:0] gaps_shifted;
  gap_t [GAP_QUEUE_DEPTH-1:0] gaps_next;
  sgt_time_t window_start_q;
  sgt_time_t gap_start;
  gap_t gap_new;
  logic gap_any_open;
  logic gap_close;
  logic gap_push;
  logic gap_retire;
  logic gap_update;
  logic head_expired_q;
  logic head_updated_q;

  // START OF A NEW GAP
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      window_start_q <= '0;
    end else begin
      window_start_q <= coarse_to_time(now_i - coarse_t'(cfg_arrival_window_i));
    end
  end

  assign gap_start = fifo_gaps_watermark_valid_i ? fifo_gaps_watermark_i : window_start_q;

  // EVENTS
  // A sequence gap is pushed only when no gap is open, because the open gap already covers it.
  always_comb begin
    gap_any_open = 1'b0;
    for (int unsigned i = 0; i < GAP_QUEUE_DEPTH; i++) begin
      gap_any_open |= gaps_q[i].valid && gaps_q[i].open;
    end
  end

  assign gap_close = rx_gaps_commit_i && gap_any_open;
  assign gap_push  = !gap_any_open && (rx_gaps_commit_i ? rx_gaps_seq_gap_i : rx_gaps_open_i);

  always_comb begin
    gap_new.valid = 1'b1;
    gap_new.open  = !rx_gaps_commit_i;
    gap_new.start = gap_start;
    gap_new.stop  = rx_gaps_commit_i ? rx_gaps_first_i : '0;
  end

  // RETIREMENT
  // The expiry of the head entry is registered to keep the 48-bit compare out of the update path.
  // It is used only when the head did not change in the same edge, so a lagging retire point
  // can only keep a gap longer.
  assign gap_retire = head_expired_q && !head_updated_q;

  always_comb begin
    for (int unsigned i = 0; i < LAST; i++) begin
      gaps_shifted[i] = gap_retire ? gaps_q[i+1] : gaps_q[i];
    end
    gaps_shifted[LAST] = gap_retire ? '0 : gaps_q[LAST];
  end

  // QUEUE UPDATE
  always_comb begin
    gaps_next = gaps_shifted;
    for (int unsigned i = 0; i < GAP_QUEUE_DEPTH; i++) begin
      if (gap_close && gaps_shifted[i].open) begin
        gaps_next[i].open = 1'b0;
        gaps_next[i].stop = rx_gaps_first_i;
      end
    end
    if (gap_push) begin
      if (gaps_shifted[LAST].valid) begin
        gaps_next[LAST].open = gap_new.open;
        gaps_next[LAST].stop = gap_new.stop;
      end else begin
        for (int unsigned i = 0; i < GAP_QUEUE_DEPTH; i++) begin
          if (!gaps_shifted[i].valid && (i == 0 || gaps_shifted[i-1].valid)) begin
            gaps_next[i] = gap_new;
          end
        end
      end
    end
  end

  assign gap_update = gap_close || gap_push || gap_retire;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      gaps_q         <= '0;
      head_expired_q <= 1'b0;
      head_updated_q <= 1'b0;
    end else if (run_start_i) begin
      gaps_q         <= '0;
      head_expired_q <= 1'b0;
      head_updated_q <= 1'b0;
    end else begin
      if (gap_update) begin
        gaps_q <= gaps_next;
      end
      head_expired_q <= gaps_q[0].valid && !gaps_q[0].open && time_after(
          merge_gaps_retire_i, gaps_q[0].stop
      );
      head_updated_q <= gap_update;
    end
  end

  assign gaps_coinc_gaps_o = gaps_q;

endmodule
