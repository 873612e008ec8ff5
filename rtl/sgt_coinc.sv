// Coincidence engine: per-source in-window range, presence, multiplicity and threshold flags.
module sgt_coinc
  import sgt_pkg::*;
#(
    parameter int unsigned NUM_SOURCES = 16
) (
    input  logic                             clk_i,
    input  logic                             rst_ni,
    input  logic       [   HALF_WIDTH_W-1:0] cfg_half_width_i       [NUM_SOURCES],
    input  logic       [        COUNT_W-1:0] cfg_mult_i             [NUM_SOURCES],
    input  logic                             merge_coinc_valid_i,
    input  sgt_time_t                        merge_coinc_ref_time_i,
    input  pin_tag_t                         merge_coinc_tag_i,
    /* verilator lint_off UNUSEDSIGNAL */  // payloads were compared with the thresholds at load
    input  win_entry_t [   WINDOW_DEPTH-1:0] merge_coinc_window_i   [NUM_SOURCES],
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic       [    NUM_SOURCES-1:0] cfg_enable_i,
    input  logic       [    NUM_SOURCES-1:0] merge_coinc_late_i,
    input  logic       [    NUM_SOURCES-1:0] merge_coinc_truncated_i,
    input  gap_t       [GAP_QUEUE_DEPTH-1:0] fifo_coinc_gaps_i      [NUM_SOURCES],
    output logic                             coinc_cond_valid_o,
    output sgt_time_t                        coinc_cond_ref_time_o,
    output pin_tag_t                         coinc_cond_tag_o,
    output logic       [      NUM_FLAGS-1:0] coinc_cond_flags_o,
    output logic       [    MAX_SOURCES-1:0] coinc_cond_late_o,
    output logic       [    MAX_SOURCES-1:0] coinc_cond_incomplete_o,
    output logic       [    MAX_SOURCES-1:0] coinc_cond_truncated_o,
    output range_t     [    MAX_SOURCES-1:0] coinc_cond_ranges_o
);

  // The window compares work on the low HALF_WIDTH_W bits of a difference once its upper bits are
  // known to be all zeros or all ones, which holds for every half-width below SPAN.
  localparam int unsigned SPAN = 2 ** HALF_WIDTH_W;
  localparam int unsigned LOW_W = HALF_WIDTH_W + 1;

  typedef logic [WINDOW_DEPTH-1:0] entry_mask_t;

  typedef struct packed {
    entry_mask_t hit;
    entry_mask_t thresh0;
    entry_mask_t thresh1;
    entry_mask_t [WINDOW_DEPTH-1:0] follows;  // [e][p]: entry p holds the sequence before entry e
    fifo_seq_t [WINDOW_DEPTH-1:0] seq;
    logic [GAP_QUEUE_DEPTH-1:0] gap_overlap;
    logic enable;
    logic late;
    logic truncated;
    logic [COUNT_W-1:0] mult;
  } source_s1_t;

  // DIFFERENCE AGAINST THE HALF-WIDTH
  function automatic logic within_upper(time_diff_t diff, logic [HALF_WIDTH_W-1:0] half_width);
    logic upper_zero;
    upper_zero = ~|diff[TIME_W-2:HALF_WIDTH_W];
    return diff[TIME_W-1] | (upper_zero & (diff[HALF_WIDTH_W-1:0] <= half_width));
  endfunction

  function automatic logic within_lower(time_diff_t diff, logic [HALF_WIDTH_W-1:0] half_width);
    logic upper_ones;
    logic [LOW_W-1:0] low_sum;
    upper_ones = &diff[TIME_W-2:HALF_WIDTH_W];
    low_sum = {1'b0, diff[HALF_WIDTH_W-1:0]} + {1'b0, half_width};
    return ~diff[TIME_W-1] | (upper_ones & (low_sum >= LOW_W'(SPAN)));
  endfunction

  function automatic logic [COUNT_W-1:0] count_ones(entry_mask_t mask);
    logic [COUNT_W-1:0] total;
    total = '0;
    for (int e = 0; e < WINDOW_DEPTH; e++) begin
      total = total + COUNT_W'(mask[e]);
    end
    return total;
  endfunction

  // STAGE 1 CONTROL
  logic      coinc_valid_s1;
  sgt_time_t coinc_ref_time_s1;
  pin_tag_t  coinc_tag_s1;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      coinc_valid_s1 <= 1'b0;
    end else begin
      coinc_valid_s1 <= merge_coinc_valid_i;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      coinc_ref_time_s1 <= '0;
      coinc_tag_s1 <= '0;
    end else if (merge_coinc_valid_i) begin
      coinc_ref_time_s1 <= merge_coinc_ref_time_i;
      coinc_tag_s1 <= merge_coinc_tag_i;
    end
  end

  // STAGE 2 CONTROL
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      coinc_cond_valid_o <= 1'b0;
    end else begin
      coinc_cond_valid_o <= coinc_valid_s1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      coinc_cond_ref_time_o <= '0;
      coinc_cond_tag_o <= '0;
    end else if (coinc_valid_s1) begin
      coinc_cond_ref_time_o <= coinc_ref_time_s1;
      coinc_cond_tag_o <= coinc_tag_s1;
    end
  end

  // PER-SOURCE DATAPATH
  for (genvar s = 0; s < MAX_SOURCES; s++) begin : g_source
    if (s < NUM_SOURCES) begin : g_used
      source_s1_t source_d_s1;
      source_s1_t source_s1;
      logic [FLAGS_PER_SOURCE-1:0] flags_d;
      range_t range_d;
      logic incomplete_d;
      logic [FLAGS_PER_SOURCE-1:0] flags_q;
      range_t range_q;
      logic late_q;
      logic incomplete_q;
      logic truncated_q;
      entry_mask_t hit_live;
      entry_mask_t first_onehot;
      fifo_seq_t first_seq;
      logic [COUNT_W-1:0] count;
      logic [COUNT_W-1:0] mult_needed;

      // entry and gap compares
      always_comb begin
        source_d_s1 = '0;

        for (int e = 0; e < WINDOW_DEPTH; e++) begin
          time_diff_t diff;
          fifo_seq_t  seq_before;
          diff = time_diff(merge_coinc_window_i[s][e].stamp, merge_coinc_ref_time_i);
          seq_before = merge_coinc_window_i[s][e].seq - fifo_seq_t'(1);

          source_d_s1.hit[e] = merge_coinc_window_i[s][e].valid &
              within_lower(diff, cfg_half_width_i[s]) & within_upper(diff, cfg_half_width_i[s]);
          source_d_s1.thresh0[e] = merge_coinc_window_i[s][e].thresh0;
          source_d_s1.thresh1[e] = merge_coinc_window_i[s][e].thresh1;
          source_d_s1.seq[e] = merge_coinc_window_i[s][e].seq;

          for (int p = 0; p < WINDOW_DEPTH; p++) begin
            if (p != e) begin
              source_d_s1.follows[e][p] = merge_coinc_window_i[s][p].seq == seq_before;
            end
          end
        end

        for (int g = 0; g < GAP_QUEUE_DEPTH; g++) begin
          gap_t gap;
          gap = fifo_coinc_gaps_i[s][g];
          source_d_s1.gap_overlap[g] = gap.valid &
              within_upper(time_diff(gap.start, merge_coinc_ref_time_i), cfg_half_width_i[s]) &
              (gap.open |
               within_lower(time_diff(gap.stop, merge_coinc_ref_time_i), cfg_half_width_i[s]));
        end

        source_d_s1.enable = cfg_enable_i[s];
        source_d_s1.late = merge_coinc_late_i[s];
        source_d_s1.truncated = merge_coinc_truncated_i[s];
        source_d_s1.mult = cfg_mult_i[s];
      end

      always_ff @(posedge clk_i or negedge rst_ni) begin
        if (!rst_ni) begin
          source_s1 <= '0;
        end else if (merge_coinc_valid_i) begin
          source_s1 <= source_d_s1;
        end
      end

      // reductions
      always_comb begin
        hit_live = (source_s1.late || !source_s1.enable) ? '0 : source_s1.hit;
        count = count_ones(hit_live);
        mult_needed = (source_s1.mult == '0) ? COUNT_W'(1) : source_s1.mult;

        // The window may be stored as a ring, so the first entry is found by sequence, not by slot.
        first_seq = '0;
        for (int e = 0; e < WINDOW_DEPTH; e++) begin
          first_onehot[e] = hit_live[e] & ~|(source_s1.follows[e] & hit_live);
          first_seq = first_seq | (first_onehot[e] ? source_s1.seq[e] : '0);
        end

        flags_d[FLAG_PRESENCE] = |hit_live;
        flags_d[FLAG_MULT] = count >= mult_needed;
        flags_d[FLAG_THRESH0] = |(hit_live & source_s1.thresh0);
        flags_d[FLAG_THRESH1] = |(hit_live & source_s1.thresh1);

        range_d.first = first_seq;
        range_d.count = count;

        incomplete_d = source_s1.enable && |source_s1.gap_overlap;
      end

      always_ff @(posedge clk_i or negedge rst_ni) begin
        if (!rst_ni) begin
          flags_q <= '0;
          late_q <= 1'b0;
          incomplete_q <= 1'b0;
          truncated_q <= 1'b0;
          range_q <= '0;
        end else if (coinc_valid_s1) begin
          flags_q <= flags_d;
          late_q <= source_s1.enable && source_s1.late;
          incomplete_q <= incomplete_d;
          truncated_q <= source_s1.enable && source_s1.truncated;
          range_q <= range_d;
        end
      end

      assign coinc_cond_flags_o[FLAGS_PER_SOURCE*s+:FLAGS_PER_SOURCE] = flags_q;
      assign coinc_cond_late_o[s] = late_q;
      assign coinc_cond_incomplete_o[s] = incomplete_q;
      assign coinc_cond_truncated_o[s] = truncated_q;
      assign coinc_cond_ranges_o[s] = range_q;
    end else begin : g_absent
      assign coinc_cond_flags_o[FLAGS_PER_SOURCE*s+:FLAGS_PER_SOURCE] = '0;
      assign coinc_cond_late_o[s] = 1'b0;
      assign coinc_cond_incomplete_o[s] = 1'b0;
      assign coinc_cond_truncated_o[s] = 1'b0;
      assign coinc_cond_ranges_o[s] = '0;
    end
  end

endmodule
