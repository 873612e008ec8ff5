// Per-source primitive FIFO with frame commit and rollback, watermark and gap queue.
module sgt_skew_fifo
  import sgt_pkg::*;
(
    input  logic                              clk_i,
    input  logic                              rst_ni,
    input  logic                              run_start_i,
    input  coarse_t                           now_i,
    input  coarse_t                           cfg_preset_i,
    input  logic        [       CYCLES_W-1:0] cfg_arrival_window_i,
    // frame stream from the link receiver
    input  logic                              rx_fifo_write_i,
    input  prim_t                             rx_fifo_prim_i,
    input  logic                              rx_fifo_commit_i,
    input  sgt_time_t                         rx_fifo_commit_watermark_i,
    input  sgt_time_t                         rx_fifo_commit_first_i,
    input  logic                              rx_fifo_commit_seq_gap_i,
    input  logic                              rx_fifo_abort_i,
    input  logic                              rx_fifo_link_down_i,
    output sgt_time_t                         fifo_rx_watermark_o,
    output logic                              fifo_rx_watermark_valid_o,
    output logic                              fifo_rx_full_o,
    // read side to the merge
    output fifo_entry_t [                1:0] fifo_merge_head_o,
    output logic        [                1:0] fifo_merge_head_valid_o,
    output logic                              fifo_merge_empty_o,
    output fifo_seq_t                         fifo_merge_commit_seq_o,
    input  logic        [                1:0] merge_fifo_pop_i,
    input  fifo_seq_t                         merge_fifo_hold_i,
    input  logic                              merge_fifo_hold_valid_i,
    // gap ranges
    input  sgt_time_t                         merge_fifo_retire_i,
    output gap_t        [GAP_QUEUE_DEPTH-1:0] fifo_coinc_gaps_o,
    // capture read port of the record builder
    input  logic                              record_fifo_req_i,
    input  fifo_seq_t                         record_fifo_seq_i,
    output logic                              fifo_record_gnt_o,
    output logic                              fifo_record_valid_o,
    output prim_t                             fifo_record_prim_o,
    // status
    output logic        [      FIFO_ADDR_W:0] fifo_ctrl_level_o
);

  localparam int unsigned ROW_W = FIFO_ADDR_W - 1;
  localparam int unsigned ROWS = FIFO_DEPTH / 2;
  localparam int unsigned PRIM_W = $bits(prim_t);
  localparam int unsigned QUEUE_DEPTH = 8;  // two row reads in flight plus two rows queued
  localparam int unsigned QUEUE_COUNT_W = 5;
  localparam fifo_seq_t WRITE_LIMIT = fifo_seq_t'(FIFO_DEPTH);

  typedef logic [ROW_W-1:0] row_t;
  typedef logic [QUEUE_COUNT_W-1:0] queue_count_t;

  // POINTERS
  fifo_seq_t write_seq_q;
  fifo_seq_t write_seq_next;
  fifo_seq_t commit_seq_q;
  fifo_seq_t fetch_seq_q;
  fifo_seq_t read_seq_q;
  fifo_seq_t hold_seq;

  // WRITE SIDE
  prim_t combine_q;  // even entry of the row being filled
  prim_t commit_combine_q;  // even entry of the committed partial row
  logic row_write;

  // WATERMARK
  sgt_time_t watermark_q;
  logic watermark_valid_q;
  sgt_time_t commit_watermark;
  sgt_time_t last_stamp_q;
  logic last_valid_q;
  logic [CYCLES_W-1:0] idle_left_q;
  logic keep_watermark;
  logic keep_last;

  // FETCH AND HEAD QUEUE
  fifo_seq_t commit_seq_next;
  fifo_seq_t fetch_avail_kept;
  fifo_seq_t fetch_avail_issued;
  logic fetch_odd_issued;
  logic fetch_pending_q;
  logic fetch_bypass_q;
  logic fetch_pair_q;
  queue_count_t fetch_count;
  logic fetch_want;
  logic fetch_sram;
  logic fetch_issue;
  logic fetch_valid_s1;
  logic fetch_pair_s1;
  logic fetch_odd_s1;
  logic fetch_bypass_s1;
  prim_t fetch_bypass_prim_s1;
  logic fetch_valid_s2;
  logic fetch_pair_s2;
  logic fetch_odd_s2;
  logic fetch_bypass_s2;
  prim_t fetch_bypass_prim_s2;
  prim_t [1:0] push_prim;
  queue_count_t push_count;
  queue_count_t pop_count;
  queue_count_t queue_count_q;
  queue_count_t inflight_q;
  prim_t [QUEUE_DEPTH-1:0] queue_q;
  prim_t [QUEUE_DEPTH-1:0] queue_next;
  prim_t [QUEUE_DEPTH-1:0] queue_shift[3];  // after a pop of 0, 1 or 2

  // CAPTURE PORT
  logic capture_bypass;
  logic capture_grant;
  logic capture_sram;
  logic capture_valid_s1;
  logic capture_odd_s1;
  logic capture_bypass_s1;
  prim_t capture_bypass_prim_s1;
  logic capture_valid_s2;
  logic capture_odd_s2;
  logic capture_bypass_s2;
  prim_t capture_bypass_prim_s2;
  logic record_valid_q;
  prim_t record_prim_q;

  // MACROS
  logic sram_req;
  row_t sram_row;
  prim_t sram_even_rdata;
  prim_t sram_odd_rdata;

  // STATUS
  logic full_q;
  fifo_seq_t level_q;

  assign hold_seq = merge_fifo_hold_valid_i ? merge_fifo_hold_i : read_seq_q;

  // WRITE AND COMMIT POINTERS
  always_comb begin
    write_seq_next = write_seq_q;
    if (rx_fifo_abort_i) begin
      write_seq_next = commit_seq_q;
    end else if (rx_fifo_write_i) begin
      write_seq_next = write_seq_q + fifo_seq_t'(1);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      write_seq_q  <= '0;
      commit_seq_q <= '0;
    end else if (run_start_i) begin
      write_seq_q  <= '0;
      commit_seq_q <= '0;
    end else begin
      write_seq_q <= write_seq_next;
      if (rx_fifo_commit_i) begin
        commit_seq_q <= write_seq_q;
      end
    end
  end

  // WRITE COMBINING
  // The even entry of a committed partial row is also kept apart, so that an abort can restore
  // the combining register and reads can take it before its row reaches the macros.
  assign row_write = rx_fifo_write_i && write_seq_q[0];

  always_ff @(posedge clk_i) begin
    if (rx_fifo_abort_i) begin
      combine_q <= commit_combine_q;
    end else if (rx_fifo_write_i && !write_seq_q[0]) begin
      combine_q <= rx_fifo_prim_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (rx_fifo_commit_i && write_seq_q[0]) begin
      commit_combine_q <= combine_q;
    end
  end

  // COMMITTED WATERMARK
  // The last primitive stands for the whole frame, because the receiver checks the order inside it.
  always_comb begin
    keep_watermark = watermark_valid_q && !time_after(rx_fifo_commit_watermark_i, watermark_q) &&
        (!last_valid_q || !time_after(last_stamp_q, watermark_q));
    keep_last = !keep_watermark && last_valid_q &&
        !time_after(rx_fifo_commit_watermark_i, last_stamp_q);
    if (keep_watermark) begin
      commit_watermark = watermark_q;
    end else if (keep_last) begin
      commit_watermark = last_stamp_q;
    end else begin
      commit_watermark = rx_fifo_commit_watermark_i;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      last_stamp_q <= '0;
      last_valid_q <= 1'b0;
    end else if (run_start_i || rx_fifo_commit_i || rx_fifo_abort_i) begin
      last_valid_q <= 1'b0;
    end else if (rx_fifo_write_i) begin
      last_stamp_q <= rx_fifo_prim_i.stamp;
      last_valid_q <= 1'b1;
    end
  end

  // The arrival window restarts at every commit and at run start.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      watermark_q       <= '0;
      watermark_valid_q <= 1'b0;
      idle_left_q       <= '0;
    end else if (run_start_i) begin
      watermark_q       <= coarse_to_time(cfg_preset_i);
      watermark_valid_q <= 1'b1;
      idle_left_q       <= cfg_arrival_window_i;
    end else begin
      if (rx_fifo_commit_i) begin
        watermark_q       <= commit_watermark;
        watermark_valid_q <= 1'b1;
        idle_left_q       <= cfg_arrival_window_i;
      end else if (idle_left_q > CYCLES_W'(1)) begin
        idle_left_q <= idle_left_q - CYCLES_W'(1);
      end else begin
        idle_left_q       <= '0;
        watermark_valid_q <= 1'b0;
      end
    end
  end

  assign fifo_rx_watermark_o = watermark_q;
  assign fifo_rx_watermark_valid_o = watermark_valid_q;

  // FETCH
  // Rows are fetched into the head queue against credits that count queued and in-flight entries
  // from registers only, so the merge pop does not reach the macro request.
  // The committed partial row is served from its register without a macro access.
  assign fetch_count = fetch_pair_q ? queue_count_t'(2) : queue_count_t'(1);
  assign fetch_want    = fetch_pending_q
                         && (queue_count_q + inflight_q + fetch_count <= queue_count_t'(QUEUE_DEPTH));
  assign fetch_sram = fetch_want && !fetch_bypass_q && !row_write;
  assign fetch_issue = fetch_want && (fetch_bypass_q || !row_write);

  // The terms of the next cycle are formed for a held and an advanced fetch pointer, and the issue
  // only selects, so neither the fetch nor the capture grant waits for the pointer subtraction.
  always_comb begin
    commit_seq_next = commit_seq_q;
    if (rx_fifo_commit_i) begin
      commit_seq_next = write_seq_q;
    end
  end

  assign fetch_avail_kept   = commit_seq_next - fetch_seq_q;
  assign fetch_avail_issued = fetch_avail_kept - fifo_seq_t'(fetch_count);
  assign fetch_odd_issued   = fetch_seq_q[0] ^ fetch_count[0];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fetch_pending_q <= 1'b0;
      fetch_bypass_q  <= 1'b0;
      fetch_pair_q    <= 1'b0;
    end else if (run_start_i) begin
      fetch_pending_q <= 1'b0;
      fetch_bypass_q  <= 1'b0;
      fetch_pair_q    <= 1'b0;
    end else if (fetch_issue) begin
      fetch_pending_q <= fetch_avail_issued != '0;
      fetch_bypass_q  <= !fetch_odd_issued && (fetch_avail_issued == fifo_seq_t'(1));
      fetch_pair_q    <= !fetch_odd_issued && (fetch_avail_issued > fifo_seq_t'(1));
    end else begin
      fetch_pending_q <= fetch_avail_kept != '0;
      fetch_bypass_q  <= !fetch_seq_q[0] && (fetch_avail_kept == fifo_seq_t'(1));
      fetch_pair_q    <= !fetch_seq_q[0] && (fetch_avail_kept > fifo_seq_t'(1));
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fetch_valid_s1 <= 1'b0;
      fetch_valid_s2 <= 1'b0;
    end else if (run_start_i) begin
      fetch_valid_s1 <= 1'b0;
      fetch_valid_s2 <= 1'b0;
    end else begin
      fetch_valid_s1 <= fetch_issue;
      fetch_valid_s2 <= fetch_valid_s1;
    end
  end

  always_ff @(posedge clk_i) begin
    if (fetch_issue) begin
      fetch_pair_s1        <= fetch_pair_q;
      fetch_odd_s1         <= fetch_seq_q[0];
      fetch_bypass_s1      <= fetch_bypass_q;
      fetch_bypass_prim_s1 <= commit_combine_q;
    end
    if (fetch_valid_s1) begin
      fetch_pair_s2        <= fetch_pair_s1;
      fetch_odd_s2         <= fetch_odd_s1;
      fetch_bypass_s2      <= fetch_bypass_s1;
      fetch_bypass_prim_s2 <= fetch_bypass_prim_s1;
    end
  end

  // HEAD QUEUE
  always_comb begin
    if (fetch_bypass_s2) begin
      push_prim[0] = fetch_bypass_prim_s2;
    end else if (fetch_odd_s2) begin
      push_prim[0] = sram_odd_rdata;
    end else begin
      push_prim[0] = sram_even_rdata;
    end
    push_prim[1] = sram_odd_rdata;
  end

  always_comb begin
    if (!fetch_valid_s2) begin
      push_count = '0;
    end else if (fetch_pair_s2) begin
      push_count = queue_count_t'(2);
    end else begin
      push_count = queue_count_t'(1);
    end
  end

  assign pop_count = queue_count_t'(merge_fifo_pop_i);

  // The queue is shifted for each pop count from registers, and the pop, which arrives late from
  // the merge windows, selects only among the three results.
  always_comb begin
    for (int unsigned p = 0; p <= 2; p++) begin
      queue_shift[p] = queue_q;
      for (int unsigned i = 0; i < QUEUE_DEPTH; i++) begin
        if (i + p < QUEUE_DEPTH && queue_count_t'(i + p) < queue_count_q) begin
          queue_shift[p][i] = queue_q[i+p];
        end else if (queue_count_t'(i + p) == queue_count_q) begin
          queue_shift[p][i] = push_prim[0];
        end else if (queue_count_t'(i + p) == queue_count_q + queue_count_t'(1)) begin
          queue_shift[p][i] = push_prim[1];
        end
      end
    end
  end

  always_comb begin
    case (merge_fifo_pop_i)
      2'd0: queue_next = queue_shift[0];
      2'd1: queue_next = queue_shift[1];
      2'd2: queue_next = queue_shift[2];
      default: queue_next = queue_q;
    endcase
  end

  always_ff @(posedge clk_i) begin
    if (pop_count != '0 || push_count != '0) begin
      queue_q <= queue_next;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fetch_seq_q   <= '0;
      read_seq_q    <= '0;
      queue_count_q <= '0;
      inflight_q    <= '0;
    end else if (run_start_i) begin
      fetch_seq_q   <= '0;
      read_seq_q    <= '0;
      queue_count_q <= '0;
      inflight_q    <= '0;
    end else begin
      if (fetch_issue) begin
        fetch_seq_q <= fetch_seq_q + fifo_seq_t'(fetch_count);
      end
      read_seq_q    <= read_seq_q + fifo_seq_t'(pop_count);
      queue_count_q <= queue_count_q + push_count - pop_count;
      inflight_q    <= inflight_q + (fetch_issue ? fetch_count : '0) - push_count;
    end
  end

  assign fifo_merge_head_o[0].prim = queue_q[0];
  assign fifo_merge_head_o[0].seq = read_seq_q;
  assign fifo_merge_head_o[1].prim = queue_q[1];
  assign fifo_merge_head_o[1].seq = read_seq_q + fifo_seq_t'(1);
  assign fifo_merge_head_valid_o = {queue_count_q >= queue_count_t'(2), queue_count_q != '0};
  assign fifo_merge_empty_o = read_seq_q == commit_seq_q;
  assign fifo_merge_commit_seq_o = commit_seq_q;

  // CAPTURE PORT
  assign capture_bypass = commit_seq_q[0]
                          && record_fifo_seq_i[FIFO_SEQ_W-1:1] == commit_seq_q[FIFO_SEQ_W-1:1];
  assign capture_grant = record_fifo_req_i && !run_start_i
                         && (capture_bypass || (!row_write && !fetch_sram));
  assign capture_sram = capture_grant && !capture_bypass;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      capture_valid_s1 <= 1'b0;
      capture_valid_s2 <= 1'b0;
      record_valid_q   <= 1'b0;
    end else if (run_start_i) begin
      capture_valid_s1 <= 1'b0;
      capture_valid_s2 <= 1'b0;
      record_valid_q   <= 1'b0;
    end else begin
      capture_valid_s1 <= capture_grant;
      capture_valid_s2 <= capture_valid_s1;
      record_valid_q   <= capture_valid_s2;
    end
  end

  always_ff @(posedge clk_i) begin
    if (capture_grant) begin
      capture_odd_s1         <= record_fifo_seq_i[0];
      capture_bypass_s1      <= capture_bypass;
      capture_bypass_prim_s1 <= commit_combine_q;
    end
    if (capture_valid_s1) begin
      capture_odd_s2         <= capture_odd_s1;
      capture_bypass_s2      <= capture_bypass_s1;
      capture_bypass_prim_s2 <= capture_bypass_prim_s1;
    end
    if (capture_valid_s2) begin
      if (capture_bypass_s2) begin
        record_prim_q <= capture_bypass_prim_s2;
      end else if (capture_odd_s2) begin
        record_prim_q <= sram_odd_rdata;
      end else begin
        record_prim_q <= sram_even_rdata;
      end
    end
  end

  assign fifo_record_gnt_o = capture_grant;
  assign fifo_record_valid_o = record_valid_q;
  assign fifo_record_prim_o = record_prim_q;

  // MACROS
  assign sram_req = row_write || fetch_sram || capture_sram;

  always_comb begin
    if (row_write) begin
      sram_row = write_seq_q[FIFO_ADDR_W-1:1];
    end else if (fetch_sram) begin
      sram_row = fetch_seq_q[FIFO_ADDR_W-1:1];
    end else begin
      sram_row = record_fifo_seq_i[FIFO_ADDR_W-1:1];
    end
  end

  sgt_sram_1p #(
      .DEPTH(ROWS),
      .WIDTH(PRIM_W)
  ) u_sram_even (
      .clk_i  (clk_i),
      .req_i  (sram_req),
      .we_i   (row_write),
      .addr_i (sram_row),
      .wdata_i(combine_q),
      .rdata_o(sram_even_rdata)
  );

  sgt_sram_1p #(
      .DEPTH(ROWS),
      .WIDTH(PRIM_W)
  ) u_sram_odd (
      .clk_i  (clk_i),
      .req_i  (sram_req),
      .we_i   (row_write),
      .addr_i (sram_row),
      .wdata_i(rx_fifo_prim_i),
      .rdata_o(sram_odd_rdata)
  );

  // FULL AND LEVEL
  // Full is computed from the pointers after this cycle's write, so a write in the cycle it is
  // seen low always fits. The merge holds every entry it has loaded into a window, so the hold
  // never moves back and the whole depth can be used.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      full_q  <= 1'b0;
      level_q <= '0;
    end else if (run_start_i) begin
      full_q  <= 1'b0;
      level_q <= '0;
    end else begin
      full_q  <= fifo_seq_t'(write_seq_next - hold_seq) >= WRITE_LIMIT;
      level_q <= commit_seq_q - hold_seq;
    end
  end

  assign fifo_rx_full_o    = full_q;
  assign fifo_ctrl_level_o = level_q;

  // GAP QUEUE
  sgt_skew_fifo_gaps u_gaps (
      .clk_i                      (clk_i),
      .rst_ni                     (rst_ni),
      .run_start_i                (run_start_i),
      .now_i                      (now_i),
      .cfg_arrival_window_i       (cfg_arrival_window_i),
      .fifo_gaps_watermark_i      (watermark_q),
      .fifo_gaps_watermark_valid_i(watermark_valid_q),
      .rx_gaps_open_i             (rx_fifo_abort_i || rx_fifo_link_down_i),
      .rx_gaps_commit_i           (rx_fifo_commit_i),
      .rx_gaps_seq_gap_i          (rx_fifo_commit_seq_gap_i),
      .rx_gaps_first_i            (rx_fifo_commit_first_i),
      .merge_gaps_retire_i        (merge_fifo_retire_i),
      .gaps_coinc_gaps_o          (fifo_coinc_gaps_o)
  );

endmodule
