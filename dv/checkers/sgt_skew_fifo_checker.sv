// Bound assertions for the source FIFO.
`include "dv/checkers/sgt_skew_fifo_pointers.svh"

module sgt_skew_fifo_checker
  import sgt_pkg::*;
(
    input logic                       clk_i,
    input logic                       rst_ni,
    input logic                       run_start_i,
    input coarse_t                    now_i,
    input logic        [CYCLES_W-1:0] cfg_arrival_window_i,
    input logic                       rx_fifo_write_i,
    input prim_t                      rx_fifo_prim_i,
    input logic                       rx_fifo_commit_i,
    input logic                       rx_fifo_abort_i,
    input logic                       rx_fifo_link_down_i,
    input sgt_time_t                  fifo_rx_watermark_o,
    input logic                       fifo_rx_watermark_valid_o,
    input logic                       fifo_rx_full_o,
    input fifo_entry_t [         1:0] fifo_merge_head_o,
    input logic        [         1:0] fifo_merge_head_valid_o,
    input logic                       fifo_merge_empty_o,
    input logic        [         1:0] merge_fifo_pop_i,
    input fifo_seq_t                  merge_fifo_hold_i,
    input logic                       merge_fifo_hold_valid_i,
    input logic                       record_fifo_req_i,
    input fifo_seq_t                  record_fifo_seq_i,
    input logic                       fifo_record_gnt_o,
    input logic                       fifo_record_valid_o,
    input prim_t                      fifo_record_prim_o,
    input fifo_seq_t                  write_seq_q,
    input fifo_seq_t                  commit_seq_q,
    input fifo_seq_t                  read_seq_q,
    input fifo_seq_t                  hold_seq
);

  localparam int unsigned CAPTURE_LATENCY = 3;
  localparam int unsigned SETTLE_CYCLES = 3;

  default clocking cb @(posedge clk_i);
  endclocking

  /* verilator lint_off SYNCASYNCNET */  // assertions sample the asynchronous reset as a disable
  default disable iff (!rst_ni);
  /* verilator lint_on SYNCASYNCNET */

  // RUN AGE
  logic [SETTLE_CYCLES-1:0] run_history_q;
  logic settled;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      run_history_q <= '1;
    end else begin
      run_history_q <= {run_history_q[SETTLE_CYCLES-2:0], run_start_i};
    end
  end

  assign settled = !run_start_i && run_history_q == '0;

  // SHADOW OF THE FIFO
  // Kept from the interface alone, so that entries are checked against what the receiver wrote.
  prim_t shadow_q[FIFO_DEPTH];
  sgt_skew_fifo_pointers_t pointer_q;
  prim_t capture_expected;
  logic [1:0] head_count;

  assign head_count = {1'b0, fifo_merge_head_valid_o[0]} + {1'b0, fifo_merge_head_valid_o[1]};
  assign capture_expected = shadow_q[record_fifo_seq_i[FIFO_ADDR_W-1:0]];

  always_ff @(posedge clk_i) begin
    if (rx_fifo_write_i) begin
      shadow_q[pointer_q.write[FIFO_ADDR_W-1:0]] <= rx_fifo_prim_i;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni || run_start_i) begin
      pointer_q <= '0;
    end else begin
      pointer_q <= sgt_skew_fifo_pointers_next(pointer_q, rx_fifo_write_i, rx_fifo_commit_i,
                                               rx_fifo_abort_i, merge_fifo_pop_i);
    end
  end

  // Every popped entry is the next committed one, with the data that was written for it.
  for (genvar k = 0; k < 2; k++) begin : g_pop
    a_pop_in_order :
    assert property (merge_fifo_pop_i > 2'(k) |->
                     fifo_merge_head_o[k].seq == pointer_q.read + fifo_seq_t'(k)
                     && fifo_seq_t'(pointer_q.commit - pointer_q.read) > fifo_seq_t'(k)
                     && fifo_merge_head_o[k].prim == shadow_q[fifo_merge_head_o[k].seq[FIFO_ADDR_W-1:0]]);
  end

  a_empty_exact :
  assert property (fifo_merge_empty_o == (pointer_q.read == pointer_q.commit));

  a_pop_within_heads :
  assert property (merge_fifo_pop_i <= head_count);

  a_head_valid_order :
  assert property (fifo_merge_head_valid_o[1] |-> fifo_merge_head_valid_o[0]);

  // POINTER ORDER
  a_pointer_order :
  assert property (settled |->
                   fifo_seq_t'(write_seq_q - commit_seq_q) <= fifo_seq_t'(write_seq_q - read_seq_q)
                   && fifo_seq_t'(write_seq_q - read_seq_q) <= fifo_seq_t'(write_seq_q - hold_seq)
                   && fifo_seq_t'(write_seq_q - hold_seq) <= fifo_seq_t'(FIFO_DEPTH));

  a_shadow_pointers :
  assert property (write_seq_q == pointer_q.write && commit_seq_q == pointer_q.commit
                   && read_seq_q == pointer_q.read);

  // FULL
  a_full_respected :
  assert property (rx_fifo_write_i |-> !fifo_rx_full_o);

  a_no_overwrite :
  assert property (fifo_seq_t'(pointer_q.write - pointer_q.read) <= fifo_seq_t'(FIFO_DEPTH));

  // RECEIVER CONTRACT
  a_commit_abort_apart :
  assert property (!(rx_fifo_commit_i && rx_fifo_abort_i));

  a_write_before_end :
  assert property (rx_fifo_write_i |-> !rx_fifo_commit_i && !rx_fifo_abort_i);

  a_commit_link_down_apart :
  assert property (!(rx_fifo_commit_i && rx_fifo_link_down_i));

  // WATERMARK
  a_watermark_rises :
  assert property (settled && fifo_rx_watermark_valid_o && $past(
      fifo_rx_watermark_valid_o
  ) |-> !time_after(
      $past(fifo_rx_watermark_o), fifo_rx_watermark_o
  ));

  // WATERMARK EXPIRY AND AGE
  // A valid watermark is at most two arrival windows and the commit delay old, far inside the
  // modular compare, and it is invalid once a window has passed without a commit.
  localparam int unsigned COMMIT_SLACK = 64;  // cycles from the range check to the commit
  localparam time_diff_t WINDOW_MAX = time_diff_t'({CYCLES_W{1'b1}});
  localparam time_diff_t AGE_LIMIT = (WINDOW_MAX + WINDOW_MAX + time_diff_t'(COMMIT_SLACK))
      <<< FINE_W;
  localparam time_diff_t AHEAD_LIMIT = time_diff_t'(AHEAD_MARGIN_CYCLES + COMMIT_SLACK) <<< FINE_W;

  logic                      ever_q;
  logic       [  CYCLES_W:0] since_q;
  logic       [CYCLES_W-1:0] window_q;
  logic       [  CYCLES_W:0] window_floor;
  time_diff_t                watermark_age;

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
      since_q <= since_q + 1'b1;
    end
  end

  assign window_floor  = (window_q == '0) ? (CYCLES_W + 1)'(1) : (CYCLES_W + 1)'(window_q);
  assign watermark_age = time_diff(coarse_to_time(now_i), fifo_rx_watermark_o);

  a_watermark_expiry :
  assert property (fifo_rx_watermark_valid_o == (ever_q && since_q < window_floor));

  a_watermark_age :
  assert property (settled && fifo_rx_watermark_valid_o |->
                   watermark_age <= AGE_LIMIT && watermark_age >= -AHEAD_LIMIT);

  // CAPTURE PORT
  a_grant_needs_request :
  assert property (fifo_record_gnt_o |-> record_fifo_req_i);

  a_capture_in_range :
  assert property (settled && record_fifo_req_i |->
                   fifo_seq_t'(record_fifo_seq_i - hold_seq) < fifo_seq_t'(read_seq_q - hold_seq));

  a_capture_latency :
  assert property (settled |-> fifo_record_valid_o == $past(
      fifo_record_gnt_o && !run_start_i, CAPTURE_LATENCY
  ));

  a_capture_data :
  assert property (settled && fifo_record_valid_o |-> fifo_record_prim_o == $past(
      capture_expected, CAPTURE_LATENCY
  ));

  // COVER POINTS
  cover_fifo_full :
  cover property (fifo_rx_full_o);

  cover_capture_read :
  cover property (fifo_record_gnt_o);

  cover_double_pop :
  cover property (merge_fifo_pop_i == 2'd2);

  cover_hold_pinned :
  cover property (merge_fifo_hold_valid_i && merge_fifo_hold_i != read_seq_q);

endmodule

bind sgt_skew_fifo sgt_skew_fifo_checker u_skew_fifo_checker (
    .clk_i                    (clk_i),
    .rst_ni                   (rst_ni),
    .run_start_i              (run_start_i),
    .now_i                    (now_i),
    .cfg_arrival_window_i     (cfg_arrival_window_i),
    .rx_fifo_write_i          (rx_fifo_write_i),
    .rx_fifo_prim_i           (rx_fifo_prim_i),
    .rx_fifo_commit_i         (rx_fifo_commit_i),
    .rx_fifo_abort_i          (rx_fifo_abort_i),
    .rx_fifo_link_down_i      (rx_fifo_link_down_i),
    .fifo_rx_watermark_o      (fifo_rx_watermark_o),
    .fifo_rx_watermark_valid_o(fifo_rx_watermark_valid_o),
    .fifo_rx_full_o           (fifo_rx_full_o),
    .fifo_merge_head_o        (fifo_merge_head_o),
    .fifo_merge_head_valid_o  (fifo_merge_head_valid_o),
    .fifo_merge_empty_o       (fifo_merge_empty_o),
    .merge_fifo_pop_i         (merge_fifo_pop_i),
    .merge_fifo_hold_i        (merge_fifo_hold_i),
    .merge_fifo_hold_valid_i  (merge_fifo_hold_valid_i),
    .record_fifo_req_i        (record_fifo_req_i),
    .record_fifo_seq_i        (record_fifo_seq_i),
    .fifo_record_gnt_o        (fifo_record_gnt_o),
    .fifo_record_valid_o      (fifo_record_valid_o),
    .fifo_record_prim_o       (fifo_record_prim_o),
    .write_seq_q              (write_seq_q),
    .commit_seq_q             (commit_seq_q),
    .read_seq_q               (read_seq_q),
    .hold_seq                 (hold_seq)
);
