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

  localparam int unsigned UPPER_W = TIME_W - HALF_WIDTH_W - 1;
  localparam int unsigned SEQ_LOW_W = $clog2(
      WINDOW_DEPTH
  ) + 1;  // sequence bits for the neighbour test

  typedef logic [WINDOW_DEPTH-1:0] entry_mask_t;
  typedef logic [UPPER_W-1:0] upper_t;
  typedef logic [SEQ_LOW_W-1:0] seq_low_t;

  typedef struct packed {
    entry_mask_t hit;
    logic thresh0;  // an in-window entry has its thresh0 bit
    logic thresh1;
    fifo_seq_t [WINDOW_DEPTH-1:0] seq;
    logic gap_overlap;  // the window overlaps a valid gap
    logic enable;
    logic late;
    logic truncated;
    logic [COUNT_W-1:0] mult;
  } source_s1_t;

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

  // REFERENCE NEIGHBOURS
  // Formed once per reference for the compares of every source.
  upper_t ref_upper_next;
  upper_t ref_upper_prev;

  assign ref_upper_next = merge_coinc_ref_time_i[TIME_W-1-:UPPER_W] + upper_t'(1);
  assign ref_upper_prev = merge_coinc_ref_time_i[TIME_W-1-:UPPER_W] - upper_t'(1);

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
      entry_mask_t entry_valid;
      entry_mask_t entry_hit;
      sgt_time_t entry_stamp[WINDOW_DEPTH];
      logic [GAP_QUEUE_DEPTH-1:0] gap_valid;
      logic [GAP_QUEUE_DEPTH-1:0] gap_open;
      logic [GAP_QUEUE_DEPTH-1:0] gap_overlap;
      sgt_time_t gap_start[GAP_QUEUE_DEPTH];
      sgt_time_t gap_stop[GAP_QUEUE_DEPTH];

      // time compares
      always_comb begin
        for (int e = 0; e < WINDOW_DEPTH; e++) begin
          entry_valid[e] = merge_coinc_window_i[s][e].valid;
          entry_stamp[e] = merge_coinc_window_i[s][e].stamp;
        end
        for (int g = 0; g < GAP_QUEUE_DEPTH; g++) begin
          gap_valid[g] = fifo_coinc_gaps_i[s][g].valid;
          gap_open[g]  = fifo_coinc_gaps_i[s][g].open;
          gap_start[g] = fifo_coinc_gaps_i[s][g].start;
          gap_stop[g]  = fifo_coinc_gaps_i[s][g].stop;
        end
      end

      sgt_coinc_compare u_compare (
          .ref_time_i      (merge_coinc_ref_time_i),
          .ref_upper_next_i(ref_upper_next),
          .ref_upper_prev_i(ref_upper_prev),
          .half_width_i    (cfg_half_width_i[s]),
          .entry_valid_i   (entry_valid),
          .entry_stamp_i   (entry_stamp),
          .gap_valid_i     (gap_valid),
          .gap_open_i      (gap_open),
          .gap_start_i     (gap_start),
          .gap_stop_i      (gap_stop),
          .entry_hit_o     (entry_hit),
          .gap_overlap_o   (gap_overlap)
      );

      // stage 1 fields
      always_comb begin
        entry_mask_t thresh0;
        entry_mask_t thresh1;
        source_d_s1 = '0;

        for (int e = 0; e < WINDOW_DEPTH; e++) begin
          thresh0[e] = merge_coinc_window_i[s][e].thresh0;
          thresh1[e] = merge_coinc_window_i[s][e].thresh1;
          source_d_s1.seq[e] = merge_coinc_window_i[s][e].seq;
        end

        source_d_s1.hit = entry_hit;
        source_d_s1.thresh0 = |(entry_hit & thresh0);
        source_d_s1.thresh1 = |(entry_hit & thresh1);
        source_d_s1.gap_overlap = |gap_overlap;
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
        // In-window entries hold consecutive sequence numbers, fewer than 2^(SEQ_LOW_W-1) apart, so
        // the low SEQ_LOW_W bits tell the entry just before from every other in-window entry.
        first_seq = '0;
        for (int e = 0; e < WINDOW_DEPTH; e++) begin
          seq_low_t seq_before;
          entry_mask_t follows;  // entry p holds the sequence before entry e
          seq_before = source_s1.seq[e][SEQ_LOW_W-1:0] - seq_low_t'(1);
          for (int p = 0; p < WINDOW_DEPTH; p++) begin
            follows[p] = (p != e) && (source_s1.seq[p][SEQ_LOW_W-1:0] == seq_before);
          end
          first_onehot[e] = hit_live[e] & ~|(follows & hit_live);
          first_seq = first_seq | (first_onehot[e] ? source_s1.seq[e] : '0);
        end

        flags_d[FLAG_PRESENCE] = |hit_live;
        flags_d[FLAG_MULT] = count >= mult_needed;
        flags_d[FLAG_THRESH0] = |hit_live & source_s1.thresh0;
        flags_d[FLAG_THRESH1] = |hit_live & source_s1.thresh1;

        range_d.first = first_seq;
        range_d.count = count;

        incomplete_d = source_s1.enable && source_s1.gap_overlap;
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
