// Proof wrapper of one merge window at its eight entries.
module merge_window_props
  import sgt_pkg::*;
(
    input logic                          clk_i,
    input logic                          rst_ni,
    input logic                          clear_i,
    input logic                          enable_i,
    input logic                          reference_i,
    input logic                          late_i,
    input logic                          rejoin_i,
    input logic        [  PAYLOAD_W-1:0] thresh0_i,
    input logic        [  PAYLOAD_W-1:0] thresh1_i,
    input logic                          thresh_update_i,
    input fifo_entry_t [            1:0] fifo_head_i,
    input logic        [            1:0] fifo_head_valid_i,
    input logic                          fifo_empty_i,
    input sgt_time_t                     fifo_watermark_i,
    input logic                          fifo_watermark_valid_i,
    input fifo_seq_t                     fifo_commit_seq_i,
    input logic                          next_valid_i,
    input fifo_seq_t                     next_seq_i,
    input sgt_time_t                     next_high_i,
    input sgt_time_t                     next_low_i,
    input logic                          need_head_i,
    input logic                          cutoff_valid_i,
    input logic                          cutoff_load_i,
    input sgt_time_t                     cutoff_next_i,
    input logic                          head_cutoff_valid_i,
    input sgt_time_t                     head_cutoff_i,
    input logic                          cutoff_hold_i
);

  localparam int unsigned DEPTH_W = $clog2(WINDOW_DEPTH + 1);
  localparam int unsigned TOP_W = 32;  // time bits held at zero

  typedef logic [DEPTH_W-1:0] depth_t;

  logic [1:0] pop;
  logic [1:0] discard;
  logic [1:0] discard_count;
  logic ready;
  logic late;
  logic truncated;
  logic [1:0] load;
  fifo_entry_t [1:0] load_entry;
  win_entry_t [WINDOW_DEPTH-1:0] window;
  fifo_seq_t range_start;
  logic occupied;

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
      .fifo_pop_o            (pop),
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

  // RESET AND HISTORY
  logic init_q = 1'b1;

  always_ff @(posedge clk_i) begin
    init_q <= 1'b0;
  end

  // The FIFO model numbers its entries from 0 at a clear and remembers the last popped time and
  // the last loaded entry.
  fifo_seq_t popped_q;
  logic last_valid_q;
  sgt_time_t last_stamp_q;
  logic loaded_valid_q;
  fifo_entry_t loaded_q;
  logic clear_q;
  logic [1:0] load_q;
  depth_t filled;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      popped_q <= '0;
      last_valid_q <= 1'b0;
      last_stamp_q <= '0;
      loaded_valid_q <= 1'b0;
      loaded_q <= '0;
      clear_q <= 1'b0;
      load_q <= '0;
    end else begin
      clear_q <= clear_i;
      load_q  <= load;
      if (clear_i) begin
        popped_q <= '0;
        last_valid_q <= 1'b0;
        loaded_valid_q <= 1'b0;
      end else begin
        popped_q <= popped_q + fifo_seq_t'(pop);
        if (pop != 2'd0) begin
          last_valid_q <= 1'b1;
          last_stamp_q <= fifo_head_i[pop-1'b1].prim.stamp;
        end
        if (load != 2'd0) begin
          loaded_valid_q <= 1'b1;
          loaded_q <= load_entry[load-1'b1];
        end
      end
    end
  end

  always_comb begin
    filled = '0;
    for (int i = 0; i < WINDOW_DEPTH; i++) begin
      filled = filled + depth_t'(window[i].valid);
    end
  end

  // ENVIRONMENT
  // The FIFO shows its oldest unpopped entries as a prefix, numbered in pop order, and keeps time
  // order. Times and cutoffs stay below 2^16 fine steps, so the modular compare is the plain
  // compare and the solver finishes in time.
  assume property (@(posedge clk_i) rst_ni == !init_q);
  assume property (@(posedge clk_i) !fifo_head_valid_i[1] || fifo_head_valid_i[0]);
  assume property (@(posedge clk_i) !fifo_head_valid_i[0] || fifo_head_i[0].seq == popped_q);
  assume property (@(posedge clk_i) !fifo_head_valid_i[1]
      || fifo_head_i[1].seq == popped_q + 1'b1);
  assume property (@(posedge clk_i) !fifo_head_valid_i[0] || !last_valid_q
      || !time_after(
      last_stamp_q, fifo_head_i[0].prim.stamp
  ));
  assume property (@(posedge clk_i) !fifo_head_valid_i[1] || !time_after(
      fifo_head_i[0].prim.stamp, fifo_head_i[1].prim.stamp
  ));
  assume property (@(posedge clk_i) fifo_head_i[0].prim.stamp[TIME_W-1-:TOP_W] == '0);

  // The merge holds the reference select during the run and gives other sources one cutoff for
  // their heads and their windows. Its cutoff register takes the next value that the window's copy
  // takes.
  logic reference_q;
  sgt_time_t cutoff_q;

  always_ff @(posedge clk_i) begin
    reference_q <= reference_i;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cutoff_q <= '0;
    end else if (cutoff_load_i) begin
      cutoff_q <= cutoff_next_i;
    end
  end

  assume property (@(posedge clk_i) init_q || reference_i == reference_q);
  assume property (@(posedge clk_i) reference_i || (head_cutoff_valid_i == cutoff_valid_i
      && head_cutoff_i == cutoff_q));
  assume property (@(posedge clk_i) fifo_head_i[1].prim.stamp[TIME_W-1-:TOP_W] == '0);
  assume property (@(posedge clk_i) cutoff_next_i[TIME_W-1-:TOP_W] == '0);
  assume property (@(posedge clk_i) head_cutoff_i[TIME_W-1-:TOP_W] == '0);

  // ONE FATE PER ENTRY
  // Every pop is a valid head, and the popped heads are discarded first and loaded after.
  always_comb assert (!rst_ni || pop == discard + load);
  always_comb assert (!rst_ni
      || pop <= 2'(fifo_head_valid_i[0]) + 2'(fifo_head_valid_i[1]));
  always_comb assert (!rst_ni || load == 2'd0
      || load_entry[0] == fifo_head_i[discard[0]]);
  always_comb assert (!rst_ni || load != 2'd2
      || (discard == 2'd0 && load_entry[1] == fifo_head_i[1]));

  // A loaded entry is the newest in the window one cycle later.
  always_comb assert (!rst_ni || clear_q || load_q == 2'd0 || (filled != '0
      && window[filled-1'b1].seq == loaded_q.seq
      && window[filled-1'b1].stamp == loaded_q.prim.stamp
      && window[filled-1'b1].payload == loaded_q.prim.payload));

  // TIME ORDER
  // Loads leave in time order, and the window holds valid entries first, older entries first and
  // distinct entries in pop order, all of them popped already.
  always_comb assert (!rst_ni || load == 2'd0 || !loaded_valid_q || !time_after(
      loaded_q.prim.stamp, load_entry[0].prim.stamp
  ));
  always_comb assert (!rst_ni || load != 2'd2 || !time_after(
      load_entry[0].prim.stamp, load_entry[1].prim.stamp
  ));

  for (genvar i = 1; i < WINDOW_DEPTH; i++) begin : g_pair
    always_comb assert (!rst_ni || !window[i].valid || window[i-1].valid);
    always_comb assert (!rst_ni || !window[i].valid || !time_after(
        window[i-1].stamp, window[i].stamp
    ));
  end

  // A window of another source holds a run of consecutive entries that ends with the last pop, as
  // a discarded head is never newer than an entry kept in its window.
  for (genvar i = 0; i < WINDOW_DEPTH; i++) begin : g_entry
    always_comb assert (!rst_ni || reference_i || !window[i].valid
        || window[i].seq == popped_q - fifo_seq_t'(filled) + fifo_seq_t'(i));
  end

  // The hold starts at the oldest window entry, or at the next entry to pop when the window is
  // empty.
  always_comb assert (!rst_ni || occupied == (filled != '0));
  always_comb assert (!rst_ni || range_start == (occupied ? window[0].seq : popped_q));

`ifdef COVER
  cover property (@(posedge clk_i) rst_ni && filled == depth_t'(WINDOW_DEPTH) && discard != 2'd0);
  cover property (@(posedge clk_i) rst_ni && !reference_i && filled == depth_t'(3) && pop == 2'd2
      && discard == 2'd1 && load == 2'd1);
`endif

  // INDUCTION HELPERS
  always_comb assert (!rst_ni || u_window.count_q == filled);
  always_comb assert (!rst_ni || u_window.next_seq_q == popped_q);
  always_comb assert (!rst_ni || filled == '0 || !last_valid_q || !time_after(
      window[filled-1'b1].stamp, last_stamp_q
  ));
  always_comb assert (!rst_ni || filled == '0 || last_valid_q);
  always_comb assert (!rst_ni || last_stamp_q[TIME_W-1-:TOP_W] == '0);
  always_comb assert (!rst_ni || loaded_q.prim.stamp[TIME_W-1-:TOP_W] == '0);
  always_comb assert (!rst_ni || !loaded_valid_q || !time_after(
      loaded_q.prim.stamp, last_stamp_q
  ));
  always_comb assert (!rst_ni || !loaded_valid_q || last_valid_q);

  always_comb assert (!rst_ni || !u_window.wait_q || u_window.catch_q);
  always_comb assert (!rst_ni || u_window.highest_q[TIME_W-1-:TOP_W] == '0);
  always_comb assert (!rst_ni || u_window.catch_cutoff_q[TIME_W-1-:TOP_W] == '0);
  always_comb assert (!rst_ni || cutoff_q[TIME_W-1-:TOP_W] == '0);
  always_comb assert (!rst_ni || u_window.cutoff_q == cutoff_q);
  always_comb assert (!rst_ni || u_window.window_cutoff_q == (u_window.catch_q ?
      u_window.catch_cutoff_q : u_window.cutoff_q));

  for (genvar i = 0; i < WINDOW_DEPTH; i++) begin : g_helper
    always_comb assert (!rst_ni || window[i].stamp[TIME_W-1-:TOP_W] == '0);
  end

endmodule
