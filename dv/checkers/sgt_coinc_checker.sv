// Bound assertions for the coincidence engine.
module sgt_coinc_checker
  import sgt_pkg::*;
#(
    parameter int unsigned NUM_SOURCES = 16
) (
    input logic                             clk_i,
    input logic                             rst_ni,
    input logic       [   HALF_WIDTH_W-1:0] cfg_half_width_i       [NUM_SOURCES],
    input logic       [        COUNT_W-1:0] cfg_mult_i             [NUM_SOURCES],
    input logic                             merge_coinc_valid_i,
    input sgt_time_t                        merge_coinc_ref_time_i,
    input pin_tag_t                         merge_coinc_tag_i,
    input win_entry_t [   WINDOW_DEPTH-1:0] merge_coinc_window_i   [NUM_SOURCES],
    input logic       [    NUM_SOURCES-1:0] cfg_enable_i,
    input logic       [    NUM_SOURCES-1:0] merge_coinc_late_i,
    input logic       [    NUM_SOURCES-1:0] merge_coinc_truncated_i,
    input gap_t       [GAP_QUEUE_DEPTH-1:0] fifo_coinc_gaps_i      [NUM_SOURCES],
    input logic                             coinc_cond_valid_o,
    input sgt_time_t                        coinc_cond_ref_time_o,
    input pin_tag_t                         coinc_cond_tag_o,
    input logic       [      NUM_FLAGS-1:0] coinc_cond_flags_o,
    input logic       [    MAX_SOURCES-1:0] coinc_cond_late_o,
    input logic       [    MAX_SOURCES-1:0] coinc_cond_incomplete_o,
    input logic       [    MAX_SOURCES-1:0] coinc_cond_truncated_o,
    input range_t     [    MAX_SOURCES-1:0] coinc_cond_ranges_o
);

  localparam int unsigned LATENCY = 2;

  typedef logic signed [FIFO_SEQ_W-1:0] seq_diff_t;

  typedef struct packed {
    sgt_time_t ref_time;
    pin_tag_t tag;
    logic [NUM_FLAGS-1:0] flags;
    logic [MAX_SOURCES-1:0] late;
    logic [MAX_SOURCES-1:0] incomplete;
    logic [MAX_SOURCES-1:0] truncated;
    range_t [MAX_SOURCES-1:0] ranges;
  } expected_t;

  default clocking cb @(posedge clk_i);
  endclocking

  /* verilator lint_off SYNCASYNCNET */  // assertions sample the asynchronous reset as a disable
  default disable iff (!rst_ni);
  /* verilator lint_on SYNCASYNCNET */

  // REFERENCE RESULT
  function automatic logic in_window(time_diff_t diff, logic [HALF_WIDTH_W-1:0] half_width);
    time_diff_t limit;
    limit = time_diff_t'(half_width);
    return (diff >= -limit) && (diff <= limit);
  endfunction

  expected_t expected;
  logic [WINDOW_DEPTH-1:0] window_hits[NUM_SOURCES];

  always_comb begin
    expected = '0;
    expected.ref_time = merge_coinc_ref_time_i;
    expected.tag = merge_coinc_tag_i;

    for (int s = 0; s < NUM_SOURCES; s++) begin
      time_diff_t limit;
      logic [WINDOW_DEPTH-1:0] hits;
      int count;
      limit = time_diff_t'(cfg_half_width_i[s]);

      for (int e = 0; e < WINDOW_DEPTH; e++) begin
        hits[e] = merge_coinc_window_i[s][e].valid && cfg_enable_i[s] && !merge_coinc_late_i[s] &&
            in_window(time_diff(merge_coinc_window_i[s][e].stamp, merge_coinc_ref_time_i),
                      cfg_half_width_i[s]);
      end

      window_hits[s] = hits;
      count = $countones(hits);
      expected.ranges[s].count = COUNT_W'(count);
      expected.flags[FLAGS_PER_SOURCE*s+FLAG_PRESENCE] = count > 0;
      expected.flags[FLAGS_PER_SOURCE*s+FLAG_MULT] =
          count > 0 && count >= ((cfg_mult_i[s] == 0) ? 1 : int'(cfg_mult_i[s]));

      // first in sequence order among the in-window entries
      for (int e = 0; e < WINDOW_DEPTH; e++) begin
        logic oldest;
        oldest = hits[e];
        for (int p = 0; p < WINDOW_DEPTH; p++) begin
          if (hits[p] && p != e &&
              seq_diff_t'(merge_coinc_window_i[s][p].seq - merge_coinc_window_i[s][e].seq) < 0) begin
            oldest = 1'b0;
          end
        end
        if (oldest) begin
          expected.ranges[s].first = merge_coinc_window_i[s][e].seq;
        end
        if (hits[e] && merge_coinc_window_i[s][e].thresh0) begin
          expected.flags[FLAGS_PER_SOURCE*s+FLAG_THRESH0] = 1'b1;
        end
        if (hits[e] && merge_coinc_window_i[s][e].thresh1) begin
          expected.flags[FLAGS_PER_SOURCE*s+FLAG_THRESH1] = 1'b1;
        end
      end

      for (int g = 0; g < GAP_QUEUE_DEPTH; g++) begin
        gap_t gap;
        gap = fifo_coinc_gaps_i[s][g];
        if (cfg_enable_i[s] && gap.valid && time_diff(
                gap.start, merge_coinc_ref_time_i
            ) <= limit && (gap.open || time_diff(
                gap.stop, merge_coinc_ref_time_i
            ) >= -limit)) begin
          expected.incomplete[s] = 1'b1;
        end
      end

      expected.late[s] = cfg_enable_i[s] && merge_coinc_late_i[s];
      expected.truncated[s] = cfg_enable_i[s] && merge_coinc_truncated_i[s];
    end
  end

  // WINDOW ORDER
  // The engine finds the first entry from sequence neighbours on a few low bits, which holds only
  // when the in-window entries of a source carry distinct, consecutive sequence numbers.
  logic [NUM_SOURCES-1:0] window_consecutive;

  always_comb begin
    window_consecutive = '1;
    for (int s = 0; s < NUM_SOURCES; s++) begin
      int heads;
      heads = 0;
      for (int e = 0; e < WINDOW_DEPTH; e++) begin
        logic has_before;
        has_before = 1'b0;
        for (int p = 0; p < WINDOW_DEPTH; p++) begin
          if (window_hits[s][e] && window_hits[s][p] && p != e) begin
            if (merge_coinc_window_i[s][p].seq == merge_coinc_window_i[s][e].seq) begin
              window_consecutive[s] = 1'b0;
            end
            if (merge_coinc_window_i[s][p].seq == merge_coinc_window_i[s][e].seq - fifo_seq_t'(1)) begin
              has_before = 1'b1;
            end
          end
        end
        if (window_hits[s][e] && !has_before) begin
          heads++;
        end
      end
      if (window_hits[s] != '0 && heads != 1) begin
        window_consecutive[s] = 1'b0;
      end
    end
  end

  assert_window_consecutive :
  assert property (merge_coinc_valid_i |-> &window_consecutive);

  // EXPECTED PIPELINE
  logic      [LATENCY-1:0] expected_valid_q;
  expected_t [LATENCY-1:0] expected_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      expected_valid_q <= '0;
      expected_q <= '0;
    end else begin
      expected_valid_q <= {expected_valid_q[LATENCY-2:0], merge_coinc_valid_i};
      expected_q <= {expected_q[LATENCY-2:0], expected};
    end
  end

  // TIMING AND IDENTITY
  assert_fixed_latency :
  assert property (coinc_cond_valid_o == expected_valid_q[LATENCY-1]);

  assert_time_and_tag :
  assert property (coinc_cond_valid_o |->
                   coinc_cond_ref_time_o == expected_q[LATENCY-1].ref_time &&
                   coinc_cond_tag_o == expected_q[LATENCY-1].tag);

  // RESULTS AGAINST THE DIRECT FORM
  assert_flags :
  assert property (coinc_cond_valid_o |-> coinc_cond_flags_o == expected_q[LATENCY-1].flags);

  assert_ranges :
  assert property (coinc_cond_valid_o |-> coinc_cond_ranges_o == expected_q[LATENCY-1].ranges);

  assert_masks :
  assert property (coinc_cond_valid_o |->
                   coinc_cond_late_o == expected_q[LATENCY-1].late &&
                   coinc_cond_incomplete_o == expected_q[LATENCY-1].incomplete &&
                   coinc_cond_truncated_o == expected_q[LATENCY-1].truncated);

  // PER-SOURCE CONSISTENCY
  for (genvar s = 0; s < MAX_SOURCES; s++) begin : g_source
    logic [FLAGS_PER_SOURCE-1:0] flags;
    assign flags = coinc_cond_flags_o[FLAGS_PER_SOURCE*s+:FLAGS_PER_SOURCE];

    assert_count_bound :
    assert property (coinc_cond_valid_o |-> coinc_cond_ranges_o[s].count <= COUNT_W'(WINDOW_DEPTH));

    assert_presence_is_count :
    assert property (coinc_cond_valid_o |->
                     flags[FLAG_PRESENCE] == (coinc_cond_ranges_o[s].count != '0));

    assert_flags_need_presence :
    assert property (coinc_cond_valid_o && !flags[FLAG_PRESENCE] |->
                     flags == '0 && coinc_cond_ranges_o[s].first == '0);

    assert_late_is_empty :
    assert property (coinc_cond_valid_o && coinc_cond_late_o[s] |->
                     flags == '0 && coinc_cond_ranges_o[s] == '0);

    if (s >= NUM_SOURCES) begin : g_absent
      assert_absent_zero :
      assert property (flags == '0 && coinc_cond_ranges_o[s] == '0 && !coinc_cond_late_o[s] &&
                       !coinc_cond_incomplete_o[s] && !coinc_cond_truncated_o[s]);
    end
  end

endmodule

bind sgt_coinc sgt_coinc_checker #(
    .NUM_SOURCES(NUM_SOURCES)
) u_sgt_coinc_checker (
    .clk_i(clk_i),
    .rst_ni(rst_ni),
    .cfg_half_width_i(cfg_half_width_i),
    .cfg_mult_i(cfg_mult_i),
    .merge_coinc_valid_i(merge_coinc_valid_i),
    .merge_coinc_ref_time_i(merge_coinc_ref_time_i),
    .merge_coinc_tag_i(merge_coinc_tag_i),
    .merge_coinc_window_i(merge_coinc_window_i),
    .cfg_enable_i(cfg_enable_i),
    .merge_coinc_late_i(merge_coinc_late_i),
    .merge_coinc_truncated_i(merge_coinc_truncated_i),
    .fifo_coinc_gaps_i(fifo_coinc_gaps_i),
    .coinc_cond_valid_o(coinc_cond_valid_o),
    .coinc_cond_ref_time_o(coinc_cond_ref_time_o),
    .coinc_cond_tag_o(coinc_cond_tag_o),
    .coinc_cond_flags_o(coinc_cond_flags_o),
    .coinc_cond_late_o(coinc_cond_late_o),
    .coinc_cond_incomplete_o(coinc_cond_incomplete_o),
    .coinc_cond_truncated_o(coinc_cond_truncated_o),
    .coinc_cond_ranges_o(coinc_cond_ranges_o)
);
