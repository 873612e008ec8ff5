// Window and gap compares of one source against the reference time.
module sgt_coinc_compare
  import sgt_pkg::*;
#(
    parameter  int unsigned TIME_BITS = TIME_W,
    parameter  int unsigned ENTRIES   = WINDOW_DEPTH,
    parameter  int unsigned GAPS      = GAP_QUEUE_DEPTH,
    localparam int unsigned BLOCK_W   = HALF_WIDTH_W + 1,    // low bits compared by magnitude
    localparam int unsigned UPPER_W   = TIME_BITS - BLOCK_W
) (
    input logic [TIME_BITS-1:0] ref_time_i,
    input logic [UPPER_W-1:0] ref_upper_next_i,  // upper bits of the reference plus one
    input logic [UPPER_W-1:0] ref_upper_prev_i,  // upper bits of the reference minus one
    input logic [HALF_WIDTH_W-1:0] half_width_i,
    input logic [ENTRIES-1:0] entry_valid_i,
    input logic [TIME_BITS-1:0] entry_stamp_i[ENTRIES],
    input logic [GAPS-1:0] gap_valid_i,
    input logic [GAPS-1:0] gap_open_i,
    input logic [TIME_BITS-1:0] gap_start_i[GAPS],
    input logic [TIME_BITS-1:0] gap_stop_i[GAPS],
    output logic [ENTRIES-1:0] entry_hit_o,
    output logic [GAPS-1:0] gap_overlap_o
);

  typedef logic [UPPER_W-1:0] upper_t;
  typedef logic [BLOCK_W-1:0] position_t;
  typedef logic [TIME_BITS-1:0] stamp_t;

  // a - b taken as a signed modular difference is negative
  function automatic logic precedes(stamp_t a, stamp_t b);
    return a[TIME_BITS-1] ^ b[TIME_BITS-1] ^ (a[TIME_BITS-2:0] < b[TIME_BITS-2:0]);
  endfunction

  // WINDOW EDGES IN THE REFERENCE BLOCK
  // A block holds 2^BLOCK_W fine steps, more than twice the largest half-width, so the window spills
  // into at most one neighbouring block, the next one (top_carry) or the previous one
  // (bottom_borrow).
  upper_t ref_upper;
  position_t ref_low;
  position_t top;
  position_t bottom;
  logic top_carry;
  logic bottom_borrow;
  upper_t neighbour;

  assign ref_upper = ref_time_i[TIME_BITS-1:BLOCK_W];
  assign ref_low = ref_time_i[BLOCK_W-1:0];

  assign {top_carry, top} = {1'b0, ref_low} + (BLOCK_W + 1)'(half_width_i);
  assign {bottom_borrow, bottom} = {1'b0, ref_low} - (BLOCK_W + 1)'(half_width_i);
  assign neighbour = top_carry ? ref_upper_next_i : ref_upper_prev_i;

  // ENTRIES
  always_comb begin
    for (int e = 0; e < ENTRIES; e++) begin
      upper_t entry_upper;
      position_t entry_low;
      logic same_block;
      logic near_block;
      logic below_top;
      logic above_bottom;
      entry_upper = entry_stamp_i[e][TIME_BITS-1:BLOCK_W];
      entry_low = entry_stamp_i[e][BLOCK_W-1:0];

      same_block = entry_upper == ref_upper;
      near_block = entry_upper == neighbour;
      below_top = entry_low <= top;
      above_bottom = entry_low >= bottom;

      entry_hit_o[e] = entry_valid_i[e] &
          ((same_block & (top_carry | below_top) & (bottom_borrow | above_bottom)) |
           (near_block & ((top_carry & below_top) | (bottom_borrow & above_bottom))));
    end
  end

  // GAPS
  // A gap edge far from T is decided by the sign of its difference to T alone. That sign comes from
  // a full compare of the edge with T, which stays exact on the far side of the time circle.
  always_comb begin
    for (int g = 0; g < GAPS; g++) begin
      upper_t start_upper;
      position_t start_low;
      upper_t stop_upper;
      position_t stop_low;
      logic start_before;
      logic start_in;
      logic stop_before;
      logic stop_in;
      start_upper = gap_start_i[g][TIME_BITS-1:BLOCK_W];
      start_low = gap_start_i[g][BLOCK_W-1:0];
      stop_upper = gap_stop_i[g][TIME_BITS-1:BLOCK_W];
      stop_low = gap_stop_i[g][BLOCK_W-1:0];

      // start <= T + hw
      start_before = precedes(gap_start_i[g], ref_time_i);
      start_in = start_before |
          ((start_upper == ref_upper) & (top_carry | (start_low <= top))) |
          ((start_upper == ref_upper_next_i) & top_carry & (start_low <= top));

      // stop >= T - hw
      stop_before = precedes(gap_stop_i[g], ref_time_i);
      stop_in = ~stop_before |
          ((stop_upper == ref_upper) & (bottom_borrow | (stop_low >= bottom))) |
          ((stop_upper == ref_upper_prev_i) & bottom_borrow & (stop_low >= bottom));

      gap_overlap_o[g] = gap_valid_i[g] & start_in & (gap_open_i[g] | stop_in);
    end
  end

endmodule
