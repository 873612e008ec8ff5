// Proof wrapper of one merge window: the newest-entry register and the beyond compare it replaces.
module merge_window_compare_props
  import sgt_pkg::*;
(
    input logic                           clk_i,
    input logic                           rst_ni,
    input logic                           clear_i,
    input logic                           enable_i,
    input logic                           reference_i,
    input logic                           late_i,
    input logic                           rejoin_i,
    input logic        [   PAYLOAD_W-1:0] thresh0_i,
    input logic        [   PAYLOAD_W-1:0] thresh1_i,
    input logic                           thresh_update_i,
    input fifo_entry_t [             1:0] fifo_head_i,
    input logic        [             1:0] fifo_head_valid_i,
    input logic                           fifo_empty_i,
    input sgt_time_t                      fifo_watermark_i,
    input logic                           fifo_watermark_valid_i,
    input fifo_seq_t                      fifo_commit_seq_i,
    input logic                           next_valid_i,
    input fifo_seq_t                      next_seq_i,
    input sgt_time_t                      next_high_i,
    input sgt_time_t                      next_low_i,
    input logic                           need_head_i,
    input logic                           cutoff_valid_i,
    input logic                           cutoff_load_i,
    input sgt_time_t                      cutoff_next_i,
    input logic                           head_cutoff_valid_i,
    input sgt_time_t                      head_cutoff_i,
    input logic                           cutoff_hold_i,
    // free window for the compare identity
    input logic        [      TIME_W-2:0] offset_i         [WINDOW_DEPTH],
    input logic        [      TIME_W-2:0] high_offset_i,
    input logic        [             3:0] count_i,
    input sgt_time_t                      base_i
);

  localparam int unsigned DEPTH_W = $clog2(WINDOW_DEPTH + 1);

`ifdef PROOF_NEWEST
  // NEWEST ENTRY REGISTER
  // The register equals the stamp of the last valid entry, and valid entries form a prefix of
  // count_q, for any input sequence.
  logic        [             1:0] fifo_pop;
  logic        [             1:0] discard;
  logic        [             1:0] discard_count;
  logic                           ready;
  logic                           late;
  logic                           truncated;
  logic        [             1:0] load;
  fifo_entry_t [             1:0] load_entry;
  win_entry_t  [WINDOW_DEPTH-1:0] window;
  fifo_seq_t                      range_start;
  logic                           occupied;

  sgt_merge_window u_window (
      .clk_i                 (clk_i),
      .rst_ni                (rst_ni),
      .clear_i               (clear_i),
      .enable_i              (enable_i),
      .reference_i           (reference_i),
      .late_i                (late_i),
      .rejoin_i              (rejoin_i),
      .thresh0_i             (thresh0_i),
      .thresh1_i             (thresh1_i),
      .thresh_update_i       (thresh_update_i),
      .fifo_head_i           (fifo_head_i),
      .fifo_head_valid_i     (fifo_head_valid_i),
      .fifo_empty_i          (fifo_empty_i),
      .fifo_watermark_i      (fifo_watermark_i),
      .fifo_watermark_valid_i(fifo_watermark_valid_i),
      .fifo_commit_seq_i     (fifo_commit_seq_i),
      .fifo_pop_o            (fifo_pop),
      .discard_o             (discard),
      .discard_count_o       (discard_count),
      .next_valid_i          (next_valid_i),
      .next_seq_i            (next_seq_i),
      .next_high_i           (next_high_i),
      .next_low_i            (next_low_i),
      .need_head_i           (need_head_i),
      .cutoff_valid_i        (cutoff_valid_i),
      .cutoff_load_i         (cutoff_load_i),
      .cutoff_next_i         (cutoff_next_i),
      .head_cutoff_valid_i   (head_cutoff_valid_i),
      .head_cutoff_i         (head_cutoff_i),
      .cutoff_hold_i         (cutoff_hold_i),
      .ready_o               (ready),
      .late_o                (late),
      .truncated_o           (truncated),
      .load_o                (load),
      .load_entry_o          (load_entry),
      .window_o              (window),
      .range_start_o         (range_start),
      .occupied_o            (occupied)
  );

  // Reset in the first cycle only, and valid FIFO heads as a prefix
  logic init_q = 1'b1;

  always_ff @(posedge clk_i) begin
    init_q <= 1'b0;
  end

  assume property (@(posedge clk_i) rst_ni == !init_q);

  always @* begin
    assume (fifo_head_valid_i != 2'b10);
  end

  logic [DEPTH_W-1:0] count;
  logic               prefix;
  sgt_time_t          newest;

  assign count = u_window.count_q;

  always_comb begin
    prefix = (count <= DEPTH_W'(WINDOW_DEPTH));
    newest = '0;
    for (int i = 0; i < WINDOW_DEPTH; i++) begin
      prefix &= (window[i].valid == (DEPTH_W'(i) < count));
      if (DEPTH_W'(i) + 1'b1 == count) begin
        newest = window[i].stamp;
      end
    end
  end

  assert property (@(posedge clk_i) !rst_ni || prefix);
  assert property (@(posedge clk_i) !rst_ni || count == '0 || u_window.newest_stamp_q == newest);
`endif

`ifdef PROOF_BEYOND
  // BEYOND COMPARE
  // The old readiness term ORs time_after(entry, T + hw) over the valid entries, the new one takes
  // the newest entry only. The entries and T + hw lie in one range of 2^47 fine steps, the range of
  // the modular comparison, given as offsets from a free base, and valid entries are in time order.
  logic [WINDOW_DEPTH-1:0] entry_beyond;
  logic                    any_beyond;
  logic                    newest_beyond;
  logic                    ordered;
  sgt_time_t               stamp          [WINDOW_DEPTH];
  sgt_time_t               high;
  sgt_time_t               newest_stamp;

  always_comb begin
    for (int i = 0; i < WINDOW_DEPTH; i++) begin
      stamp[i] = base_i + {1'b0, offset_i[i]};
    end
    high = base_i + {1'b0, high_offset_i};
    ordered = (count_i <= 4'(WINDOW_DEPTH));
    newest_stamp = '0;
    for (int i = 0; i < WINDOW_DEPTH; i++) begin
      entry_beyond[i] = (4'(i) < count_i) && time_after(stamp[i], high);
      if (4'(i) + 1'b1 < count_i) begin
        ordered &= offset_i[i] <= offset_i[i+1];
      end
      if (4'(i) + 1'b1 == count_i) begin
        newest_stamp = stamp[i];
      end
    end
    any_beyond = |entry_beyond;
    newest_beyond = (count_i != '0) && time_after(newest_stamp, high);
  end

  always @* begin
    assume (ordered);
    assert (any_beyond == newest_beyond);
  end
`endif

endmodule
