// Proof wrapper that holds the window and gap compares of one source against the full-difference form.
module coinc_compare_props
  import sgt_pkg::*;
#(
    parameter int unsigned TIME_BITS = 16,
    parameter int unsigned ENTRIES   = WINDOW_DEPTH,
    parameter int unsigned GAPS      = GAP_QUEUE_DEPTH
) (
    input logic [   TIME_BITS-1:0] ref_time_i,
    input logic [HALF_WIDTH_W-1:0] half_width_i,
    input logic [     ENTRIES-1:0] entry_valid_i,
    input logic [   TIME_BITS-1:0] entry_stamp_i[ENTRIES],
    input logic [        GAPS-1:0] gap_valid_i,
    input logic [        GAPS-1:0] gap_open_i,
    input logic [   TIME_BITS-1:0] gap_start_i  [   GAPS],
    input logic [   TIME_BITS-1:0] gap_stop_i   [   GAPS]
);

  localparam int unsigned UPPER_W = TIME_BITS - HALF_WIDTH_W - 1;
  localparam int unsigned SPAN = 2 ** HALF_WIDTH_W;
  localparam int unsigned LOW_W = HALF_WIDTH_W + 1;

  typedef logic signed [TIME_BITS-1:0] diff_t;

  logic [UPPER_W-1:0] ref_upper_next;
  logic [UPPER_W-1:0] ref_upper_prev;
  logic [ENTRIES-1:0] entry_hit;
  logic [   GAPS-1:0] gap_overlap;

  // neighbours as the engine forms them once per reference
  assign ref_upper_next = ref_time_i[TIME_BITS-1-:UPPER_W] + 1'b1;
  assign ref_upper_prev = ref_time_i[TIME_BITS-1-:UPPER_W] - 1'b1;

  sgt_coinc_compare #(
      .TIME_BITS(TIME_BITS),
      .ENTRIES  (ENTRIES),
      .GAPS     (GAPS)
  ) u_compare (
      .ref_time_i      (ref_time_i),
      .ref_upper_next_i(ref_upper_next),
      .ref_upper_prev_i(ref_upper_prev),
      .half_width_i    (half_width_i),
      .entry_valid_i   (entry_valid_i),
      .entry_stamp_i   (entry_stamp_i),
      .gap_valid_i     (gap_valid_i),
      .gap_open_i      (gap_open_i),
      .gap_start_i     (gap_start_i),
      .gap_stop_i      (gap_stop_i),
      .entry_hit_o     (entry_hit),
      .gap_overlap_o   (gap_overlap)
  );

  // FULL-DIFFERENCE FORM
  // The former compare of the engine at this time width: one subtractor per time, then a zero or ones
  // detect of the upper difference bits and a compare of the low bits.
  function automatic logic within_upper(diff_t diff, logic [HALF_WIDTH_W-1:0] half_width);
    logic upper_zero;
    upper_zero = ~|diff[TIME_BITS-2:HALF_WIDTH_W];
    return diff[TIME_BITS-1] | (upper_zero & (diff[HALF_WIDTH_W-1:0] <= half_width));
  endfunction

  function automatic logic within_lower(diff_t diff, logic [HALF_WIDTH_W-1:0] half_width);
    logic upper_ones;
    logic [LOW_W-1:0] low_sum;
    upper_ones = &diff[TIME_BITS-2:HALF_WIDTH_W];
    low_sum = {1'b0, diff[HALF_WIDTH_W-1:0]} + {1'b0, half_width};
    return ~diff[TIME_BITS-1] | (upper_ones & (low_sum >= LOW_W'(SPAN)));
  endfunction

  // SIGNED FORM
  function automatic logic signed_in_window(diff_t diff, logic [HALF_WIDTH_W-1:0] half_width);
    diff_t limit;
    limit = diff_t'({1'b0, half_width});
    return (diff >= -limit) && (diff <= limit);
  endfunction

  logic [ENTRIES-1:0] former_hit;
  logic [ENTRIES-1:0] signed_hit;
  logic [   GAPS-1:0] former_overlap;
  logic [   GAPS-1:0] signed_overlap;

  always_comb begin
    for (int e = 0; e < ENTRIES; e++) begin
      diff_t diff;
      diff = diff_t'(entry_stamp_i[e] - ref_time_i);
      former_hit[e] = entry_valid_i[e] & within_lower(diff, half_width_i) &
          within_upper(diff, half_width_i);
      signed_hit[e] = entry_valid_i[e] & signed_in_window(diff, half_width_i);
    end
    for (int g = 0; g < GAPS; g++) begin
      diff_t start_diff;
      diff_t stop_diff;
      diff_t limit;
      start_diff = diff_t'(gap_start_i[g] - ref_time_i);
      stop_diff = diff_t'(gap_stop_i[g] - ref_time_i);
      limit = diff_t'({1'b0, half_width_i});
      former_overlap[g] = gap_valid_i[g] & within_upper(start_diff, half_width_i) &
          (gap_open_i[g] | within_lower(stop_diff, half_width_i));
      signed_overlap[g] = gap_valid_i[g] & (start_diff <= limit) &
          (gap_open_i[g] | (stop_diff >= -limit));
    end
  end

  // EQUIVALENCE
  always_comb begin
    assert_entry_former : assert (entry_hit == former_hit);
    assert_gap_former : assert (gap_overlap == former_overlap);
    assert_entry_signed : assert (entry_hit == signed_hit);
    assert_gap_signed : assert (gap_overlap == signed_overlap);
  end

endmodule
