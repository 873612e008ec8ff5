// Source, outcome and per-condition counters with a registered read port.
module sgt_stats
  import sgt_pkg::*;
  import sgt_ctrl_pkg::*;
#(
    parameter int unsigned NUM_SOURCES = 16
) (
    input  logic                                clk_i,
    input  logic                                rst_ni,
    input  logic                                run_start_i,
    // source events
    input  logic        [NUM_LINK_ERR-1:0]      rx_stats_error_i [NUM_SOURCES],
    input  logic        [NUM_SOURCES-1:0]       rx_stats_commit_i,
    input  logic        [3:0]                   rx_stats_commit_prims_i [NUM_SOURCES],
    input  logic        [NUM_SOURCES-1:0]       horizon_stats_late_i,
    input  logic        [NUM_SOURCES-1:0]       horizon_stats_rejoin_i,
    input  logic        [1:0]                   merge_stats_discard_i [NUM_SOURCES],
    input  logic                                merge_stats_ref_skipped_i,
    // reference events at the condition stage
    input  logic                                cond_stats_valid_i,
    input  logic                                cond_stats_candidate_i,
    input  outcome_e                            cond_stats_outcome_i,
    input  logic        [NUM_CONDITIONS-1:0]    cond_stats_matched_i,
    input  logic        [NUM_CONDITIONS-1:0]    cond_stats_accepted_i,
    // candidate outcomes at admission and release
    input  logic                                sched_stats_valid_i,
    input  outcome_e                            sched_stats_outcome_i,
    input  logic        [NUM_CONDITIONS-1:0]    sched_stats_accepted_i,
    input  logic                                sched_stats_strobe_i,
    input  logic                                record_stats_record_i,
    // special triggers
    input  logic                                sched_stats_special_i,
    input  trigger_type_e                       sched_stats_special_type_i,
    input  logic                                sched_stats_special_drop_i,
    input  logic        [NUM_TYPE_CODES-1:0]    special_stats_merged_i,
    input  logic        [NUM_TYPE_CODES-1:0]    special_stats_suppressed_i,
    // flushed at run start
    input  logic                                sched_stats_flush_i,
    input  logic        [FLUSH_COUNT_W-1:0]     sched_stats_flush_count_i [NUM_CONDITIONS],
    input  logic        [FLUSH_COUNT_W-1:0]     sched_stats_flush_total_i,
    // read port, data one cycle after the address
    input  logic        [15:0]                  ctrl_stats_addr_i,
    output logic        [31:0]                  stats_ctrl_data_o,
    output logic                                stats_ctrl_hit_o
);

  localparam int unsigned SOURCE_INDEX_W = $clog2(NUM_SOURCES);
  localparam int unsigned SOURCE_COUNTERS = 11;
  localparam int unsigned COND_COUNTERS = 3 + NUM_CAUSES;
  localparam int unsigned GLOBAL_COUNTERS = 4 + NUM_CAUSES;
  localparam int unsigned SRC_PRIMS = 0;
  localparam int unsigned SRC_ERROR_BASE = 1;
  localparam int unsigned SRC_LATE = 8;
  localparam int unsigned SRC_REJOIN = 9;
  localparam int unsigned SRC_DISCARD = 10;
  localparam int unsigned GLOBAL_REFERENCES = 0;
  localparam int unsigned GLOBAL_NOMATCH = 1;
  localparam int unsigned GLOBAL_PRESCALED = 2;
  localparam int unsigned GLOBAL_ACCEPTED = 3;
  localparam int unsigned GLOBAL_DEAD_BASE = 4;
  localparam int unsigned COND_RAW = 0;
  localparam int unsigned COND_PRESCALED = 1;
  localparam int unsigned COND_ACCEPTED = 2;
  localparam int unsigned COND_DEAD_BASE = 3;
  localparam logic [15:0] SOURCE_BASE = 16'h1000;
  localparam logic [15:0] GLOBAL_BASE = 16'h1800;
  localparam logic [15:0] SKIPPED_ADDR = 16'h1840;
  localparam logic [15:0] STROBES_ADDR = 16'h1844;
  localparam logic [15:0] RECORDS_ADDR = 16'h1848;
  localparam logic [15:0] COND_BASE = 16'h1C00;
  localparam logic [15:0] SPECIAL_BASE = 16'h1900;
  localparam int unsigned SPECIAL_KINDS = 4;
  localparam int unsigned SPECIAL_SENT = 0;
  localparam int unsigned SPECIAL_MERGED = 1;
  localparam int unsigned SPECIAL_SUPPRESSED = 2;
  localparam int unsigned SPECIAL_DROPPED = 3;

  localparam logic [3:0] CAUSE_CODE = 4'(CAUSE_BASE);

  typedef logic [31:0] counter_t;

  counter_t source_count_q [NUM_SOURCES][SOURCE_COUNTERS];
  counter_t global_count_q [GLOBAL_COUNTERS];
  counter_t cond_count_q [NUM_CONDITIONS][COND_COUNTERS];
  counter_t skipped_count_q;
  counter_t strobe_count_q;
  counter_t record_count_q;
  counter_t special_count_q [SPECIAL_KINDS][NUM_TYPE_CODES];

  // EVENT DECODE
  logic [NUM_CAUSES-1:0] cond_dead;
  logic [NUM_CAUSES-1:0] sched_dead;
  logic                  sched_accepted;

  always_comb begin
    cond_dead = '0;
    sched_dead = '0;
    sched_accepted = 1'b0;
    if (cond_stats_valid_i && !cond_stats_candidate_i && cond_stats_outcome_i >= OUT_INHIBIT) begin
      cond_dead[cond_stats_outcome_i-CAUSE_CODE] = 1'b1;
    end
    if (sched_stats_valid_i) begin
      if (sched_stats_outcome_i == OUT_ACCEPTED) begin
        sched_accepted = 1'b1;
      end else if (sched_stats_outcome_i >= OUT_INHIBIT) begin
        sched_dead[sched_stats_outcome_i-CAUSE_CODE] = 1'b1;
      end
    end
  end

  // SOURCE COUNTERS
  for (genvar s = 0; s < NUM_SOURCES; s++) begin : g_source
    logic [SOURCE_COUNTERS-1:0] source_enable;
    counter_t                   source_step [SOURCE_COUNTERS];

    always_comb begin
      for (int k = 0; k < SOURCE_COUNTERS; k++) begin
        source_enable[k] = 1'b0;
        source_step[k] = 32'd1;
      end
      source_enable[SRC_PRIMS] = rx_stats_commit_i[s] && (rx_stats_commit_prims_i[s] != '0);
      source_step[SRC_PRIMS] = counter_t'(rx_stats_commit_prims_i[s]);
      for (int k = 0; k < NUM_LINK_ERR; k++) begin
        source_enable[SRC_ERROR_BASE+k] = rx_stats_error_i[s][k];
      end
      source_enable[SRC_LATE] = horizon_stats_late_i[s];
      source_enable[SRC_REJOIN] = horizon_stats_rejoin_i[s];
      source_enable[SRC_DISCARD] = merge_stats_discard_i[s] != '0;
      source_step[SRC_DISCARD] = counter_t'(merge_stats_discard_i[s]);
    end

    for (genvar k = 0; k < SOURCE_COUNTERS; k++) begin : g_counter
      always_ff @(posedge clk_i or negedge rst_ni) begin
        if (!rst_ni) begin
          source_count_q[s][k] <= '0;
        end else if (run_start_i) begin
          source_count_q[s][k] <= '0;
        end else if (source_enable[k]) begin
          source_count_q[s][k] <= source_count_q[s][k] + source_step[k];
        end
      end
    end
  end

  // GLOBAL OUTCOME COUNTERS
  logic [GLOBAL_COUNTERS-1:0] global_enable;

  always_comb begin
    global_enable = '0;
    global_enable[GLOBAL_REFERENCES] = cond_stats_valid_i;
    global_enable[GLOBAL_NOMATCH] = cond_stats_valid_i && !cond_stats_candidate_i &&
        cond_stats_outcome_i == OUT_NOMATCH;
    global_enable[GLOBAL_PRESCALED] = cond_stats_valid_i && !cond_stats_candidate_i &&
        cond_stats_outcome_i == OUT_PRESCALED;
    global_enable[GLOBAL_ACCEPTED] = sched_accepted;
    for (int k = 0; k < NUM_CAUSES; k++) begin
      global_enable[GLOBAL_DEAD_BASE+k] = cond_dead[k] || sched_dead[k];
    end
  end

  // A cause is decided either at the condition stage (inhibit) or in the scheduler, never both.
  for (genvar k = 0; k < GLOBAL_COUNTERS; k++) begin : g_global
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        global_count_q[k] <= '0;
      end else if (run_start_i) begin
        global_count_q[k] <= '0;
      end else if (global_enable[k]) begin
        global_count_q[k] <= global_count_q[k] + 32'd1;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      skipped_count_q <= '0;
      strobe_count_q <= '0;
      record_count_q <= '0;
    end else if (run_start_i) begin
      skipped_count_q <= '0;
      strobe_count_q <= '0;
      record_count_q <= '0;
    end else begin
      if (merge_stats_ref_skipped_i) begin
        skipped_count_q <= skipped_count_q + 32'd1;
      end
      if (sched_stats_strobe_i) begin
        strobe_count_q <= strobe_count_q + 32'd1;
      end
      if (record_stats_record_i) begin
        record_count_q <= record_count_q + 32'd1;
      end
    end
  end

  // PER-CONDITION COUNTERS
  for (genvar c = 0; c < NUM_CONDITIONS; c++) begin : g_cond
    logic [COND_COUNTERS-1:0] cond_enable;

    always_comb begin
      cond_enable = '0;
      cond_enable[COND_RAW] = cond_stats_valid_i && cond_stats_matched_i[c];
      cond_enable[COND_PRESCALED] = cond_stats_valid_i && cond_stats_matched_i[c] &&
          !cond_stats_accepted_i[c];
      cond_enable[COND_ACCEPTED] = sched_accepted && sched_stats_accepted_i[c];
      for (int k = 0; k < NUM_CAUSES; k++) begin
        cond_enable[COND_DEAD_BASE+k] = (cond_dead[k] && cond_stats_accepted_i[c]) ||
            (sched_dead[k] && sched_stats_accepted_i[c]);
      end
    end

    for (genvar k = 0; k < COND_COUNTERS; k++) begin : g_counter
      always_ff @(posedge clk_i or negedge rst_ni) begin
        if (!rst_ni) begin
          cond_count_q[c][k] <= '0;
        end else if (run_start_i) begin
          cond_count_q[c][k] <= '0;
        end else if (cond_enable[k]) begin
          cond_count_q[c][k] <= cond_count_q[c][k] + 32'd1;
        end
      end
    end
  end

  // SPECIAL TRIGGER COUNTERS
  logic [NUM_TYPE_CODES-1:0] special_enable [SPECIAL_KINDS];

  always_comb begin
    special_enable[SPECIAL_SENT] = '0;
    special_enable[SPECIAL_DROPPED] = '0;
    special_enable[SPECIAL_SENT][sched_stats_special_type_i] = sched_stats_special_i;
    special_enable[SPECIAL_DROPPED][sched_stats_special_type_i] = sched_stats_special_drop_i;
    special_enable[SPECIAL_MERGED] = special_stats_merged_i;
    special_enable[SPECIAL_SUPPRESSED] = special_stats_suppressed_i;
  end

  for (genvar k = 0; k < SPECIAL_KINDS; k++) begin : g_special_kind
    for (genvar t = 0; t < NUM_TYPE_CODES; t++) begin : g_special_type
      always_ff @(posedge clk_i or negedge rst_ni) begin
        if (!rst_ni) begin
          special_count_q[k][t] <= '0;
        end else if (run_start_i) begin
          special_count_q[k][t] <= '0;
        end else if (special_enable[k][t]) begin
          special_count_q[k][t] <= special_count_q[k][t] + 32'd1;
        end
      end
    end
  end

  // READ PORT
  // Offsets are word aligned and their upper bits are range-checked on the full address.
  /* verilator lint_off UNUSEDSIGNAL */
  logic [15:0] source_offset;
  logic [15:0] global_offset;
  logic [15:0] cond_offset;
  logic [15:0] special_offset;
  /* verilator lint_on UNUSEDSIGNAL */
  counter_t    read_data;
  logic        read_hit;

  assign source_offset = ctrl_stats_addr_i - SOURCE_BASE;
  assign global_offset = ctrl_stats_addr_i - GLOBAL_BASE;
  assign cond_offset = ctrl_stats_addr_i - COND_BASE;
  assign special_offset = ctrl_stats_addr_i - SPECIAL_BASE;

  always_comb begin
    read_data = '0;
    read_hit = 1'b0;
    if (ctrl_stats_addr_i >= SOURCE_BASE && ctrl_stats_addr_i < SOURCE_BASE + 16'(64 * NUM_SOURCES)
        && source_offset[5:2] < 4'(SOURCE_COUNTERS)) begin
      read_hit = 1'b1;
      read_data = source_count_q[source_offset[6+:SOURCE_INDEX_W]][source_offset[5:2]];
    end else if (ctrl_stats_addr_i >= GLOBAL_BASE &&
                 ctrl_stats_addr_i < GLOBAL_BASE + 16'(4 * GLOBAL_COUNTERS)) begin
      read_hit = 1'b1;
      read_data = global_count_q[global_offset[5:2]];
    end else if (ctrl_stats_addr_i == SKIPPED_ADDR) begin
      read_hit = 1'b1;
      read_data = skipped_count_q;
    end else if (ctrl_stats_addr_i == STROBES_ADDR) begin
      read_hit = 1'b1;
      read_data = strobe_count_q;
    end else if (ctrl_stats_addr_i == RECORDS_ADDR) begin
      read_hit = 1'b1;
      read_data = record_count_q;
    end else if (ctrl_stats_addr_i >= SPECIAL_BASE && ctrl_stats_addr_i < SPECIAL_BASE + 16'h0100) begin
      read_hit = 1'b1;
      read_data = special_count_q[special_offset[7:6]][special_offset[5:2]];
    end else if (ctrl_stats_addr_i >= COND_BASE && ctrl_stats_addr_i < COND_BASE + 16'h0400 &&
                 cond_offset[5:2] < 4'(COND_COUNTERS)) begin
      read_hit = 1'b1;
      read_data = cond_count_q[cond_offset[9:6]][cond_offset[5:2]];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stats_ctrl_data_o <= '0;
      stats_ctrl_hit_o <= 1'b0;
    end else begin
      stats_ctrl_data_o <= read_data;
      stats_ctrl_hit_o <= read_hit;
    end
  end

endmodule
