// Statistics epochs and bank flags, outcome counters and the read port over the counter groups.
module sgt_stats
  import sgt_pkg::*;
  import sgt_ctrl_pkg::*;
#(
    parameter  int unsigned NUM_SOURCES        = 16,
    parameter  logic        LOCAL_BUILD        = 1'b0,
    // A unit layout keeps fewer counter groups. The counters left out read 0.
    parameter  int unsigned COUNTED_CONDITIONS = NUM_CONDITIONS,
    parameter  logic        SPECIAL_COUNTERS   = 1'b1,
    localparam int unsigned FLUSH_W            = 6
) (
    input  logic                               clk_i,
    input  logic                               rst_ni,
    input  logic                               run_start_i,
    input  coarse_t                            now_i,
    // spill end and the epochs of the decision pipeline
    input  logic                               ctrl_stats_spill_stop_i,
    input  sgt_time_t                          merge_stats_frontier_i,
    input  sgt_time_t                          cond_stats_ref_time_i,
    output epoch_class_t                       stats_sched_epoch_o,
    output logic                               stats_sched_spill_end_o,
    input  epoch_class_t                       sched_stats_epoch_i,
    input  logic                               sched_stats_bank_open_i,
    // source events
    input  logic          [  NUM_LINK_ERR-1:0] rx_stats_error_i             [   NUM_SOURCES],
    input  logic          [   NUM_SOURCES-1:0] rx_stats_commit_i,
    input  logic          [               3:0] rx_stats_commit_prims_i      [   NUM_SOURCES],
    input  logic          [   NUM_SOURCES-1:0] horizon_stats_late_i,
    input  logic          [   NUM_SOURCES-1:0] horizon_stats_rejoin_i,
    input  logic          [               1:0] merge_stats_discard_i        [   NUM_SOURCES],
    input  logic          [       FLUSH_W-1:0] merge_stats_discard_flush_i  [   NUM_SOURCES],
    input  logic                               merge_stats_ref_skipped_i,
    // reference events at the condition stage
    input  logic                               cond_stats_valid_i,
    input  logic                               cond_stats_candidate_i,
    input  outcome_e                           cond_stats_outcome_i,
    input  logic          [NUM_CONDITIONS-1:0] cond_stats_matched_i,
    input  logic          [NUM_CONDITIONS-1:0] cond_stats_accepted_i,
    // candidate outcomes at admission and release
    input  logic                               sched_stats_valid_i,
    input  outcome_e                           sched_stats_outcome_i,
    input  logic          [NUM_CONDITIONS-1:0] sched_stats_accepted_i,
    input  logic                               sched_stats_strobe_i,
    input  logic                               record_stats_record_i,
    // special triggers
    input  logic                               sched_stats_special_i,
    input  trigger_type_e                      sched_stats_special_type_i,
    input  logic                               sched_stats_special_drop_i,
    input  logic          [NUM_TYPE_CODES-1:0] special_stats_merged_i,
    input  logic          [NUM_TYPE_CODES-1:0] special_stats_suppressed_i,
    // flushed at run start
    input  logic                               sched_stats_flush_i,
    input  logic          [ FLUSH_COUNT_W-1:0] sched_stats_flush_open_i     [NUM_CONDITIONS],
    input  logic          [NUM_CONDITIONS-1:0] sched_stats_flush_up_i,
    input  logic          [NUM_CONDITIONS-1:0] sched_stats_flush_down_i,
    input  logic          [ FLUSH_COUNT_W-1:0] sched_stats_flush_open_all_i,
    input  logic                               sched_stats_flush_up_all_i,
    input  logic                               sched_stats_flush_down_all_i,
    // read port, data one cycle after the address
    input  logic          [              15:0] ctrl_stats_addr_i,
    input  logic                               ctrl_stats_read_i,
    output logic          [              31:0] stats_ctrl_data_o,
    output logic                               stats_ctrl_hit_o,
    output logic                               stats_ctrl_bank_ready_o,
    output logic                               stats_ctrl_bank_overwritten_o
);

  localparam int unsigned SOURCE_GROUP = NUM_SOURCES < 4 ? NUM_SOURCES : 4;  // sources per module
  localparam int unsigned COND_GROUP = 2;  // conditions per counter module
  localparam int unsigned SOURCE_COUNTERS = 11;
  localparam int unsigned COND_COUNTERS = 3 + NUM_CAUSES;
  localparam int unsigned GLOBAL_COUNTERS = 4 + NUM_CAUSES;
  localparam int unsigned SRC_LATE = 8;
  localparam int unsigned GLOBAL_REFERENCES = 0;
  localparam int unsigned GLOBAL_NOMATCH = 1;
  localparam int unsigned GLOBAL_PRESCALED = 2;
  localparam int unsigned GLOBAL_ACCEPTED = 3;
  localparam int unsigned GLOBAL_DEAD_BASE = 4;
  localparam int unsigned CAUSE_FLUSH = int'(OUT_FLUSH) - CAUSE_BASE;
  localparam int unsigned MISC_SKIPPED = 0;
  localparam int unsigned MISC_STROBES = 1;
  localparam int unsigned MISC_RECORDS = 2;
  localparam int unsigned MISC_COUNTERS = 3;
  localparam int unsigned SPECIAL_KINDS = 4;
  localparam int unsigned SPECIAL_SENT = 0;
  localparam int unsigned SPECIAL_MERGED = 1;
  localparam int unsigned SPECIAL_SUPPRESSED = 2;
  localparam int unsigned SPECIAL_DROPPED = 3;
  localparam int unsigned DRAIN_CYCLES = 8;  // frontier past spill end to the last old outcome at the condition stage
  localparam int unsigned LINK_EVENT_DELAY = 4;  // word on the link to its commit or error at the receiver
  localparam logic [15:0] SOURCE_BASE = 16'h1000;
  localparam logic [15:0] GLOBAL_BASE = 16'h1800;
  localparam logic [15:0] SKIPPED_ADDR = 16'h1840;
  localparam logic [15:0] RECORDS_ADDR = 16'h1848;
  localparam logic [15:0] SPECIAL_BASE = 16'h1900;
  localparam logic [15:0] COND_BASE = 16'h1C00;
  localparam logic [15:0] BANK_OFFSET = 16'h2000;

  localparam logic [3:0] CAUSE_CODE = 4'(CAUSE_BASE);

  // The Local build has no scheduler, so it keeps only the causes decided before its queue.
  localparam cause_mask_t LOCAL_CAUSES = cause_mask_t'(1) << (int'(OUT_INHIBIT) - CAUSE_BASE) |
      cause_mask_t'(1) << (int'(OUT_FULL) - CAUSE_BASE);
  localparam cause_mask_t CAUSE_MAPPED = LOCAL_BUILD ? LOCAL_CAUSES : '1;
  localparam logic [GLOBAL_COUNTERS-1:0] GLOBAL_MAPPED = {CAUSE_MAPPED, 4'hF};
  localparam logic [COND_COUNTERS-1:0] COND_MAPPED = {CAUSE_MAPPED, 3'h7};
  localparam logic [MISC_COUNTERS-1:0] MISC_MAPPED = LOCAL_BUILD ? 3'b001 : 3'b111;

  typedef logic [31:0] counter_t;

  // LATCH ALIGNMENT
  // Counters of events counted by cycle latch when their events reach the boundary cycle, which is
  // the spill-end cycle or the cycle after a run start. Receiver events come LINK_EVENT_DELAY cycles
  // after their word was on the link and record counts one cycle after the last beat, so their
  // latches come that much later. Strobe and special events come one cycle ahead of strobe_o and
  // are registered here to line up with it. A delayed latch keeps the bank adder out of these
  // counters. From the cycle after the common latch up to its own latch, a read of the bank
  // returns the live register, which holds only events of the ended set, and a read of the live
  // counter returns 0, so every counter reads as latched from the same cycle.
  localparam int unsigned HISTORY_W = LINK_EVENT_DELAY + 1;

  logic          [HISTORY_W-1:0] spill_end_history_q;  // bit k: spill end k + 1 cycles ago
  logic          [HISTORY_W-1:0] run_start_history_q;
  logic                          spill_end;
  logic                          latch_decided;
  logic                          latch_link;
  logic                          latch_record;
  logic                          pending_decided;
  logic                          pending_record;
  logic                          pending_link;
  logic                          strobe_q;
  logic                          special_q;
  logic                          special_drop_q;
  trigger_type_e                 special_type_q;

  assign spill_end = ctrl_stats_spill_stop_i && !run_start_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      spill_end_history_q <= '0;
      run_start_history_q <= '0;
      strobe_q <= 1'b0;
      special_q <= 1'b0;
      special_drop_q <= 1'b0;
      special_type_q <= trigger_type_e'('0);
    end else begin
      spill_end_history_q <= {spill_end_history_q[HISTORY_W-2:0], spill_end};
      run_start_history_q <= {run_start_history_q[HISTORY_W-2:0], run_start_i};
      strobe_q <= sched_stats_strobe_i;
      special_q <= sched_stats_special_i;
      special_drop_q <= sched_stats_special_drop_i;
      if (sched_stats_special_i || sched_stats_special_drop_i) begin
        special_type_q <= sched_stats_special_type_i;
      end
    end
  end

  assign latch_decided = spill_end || run_start_history_q[0];
  assign latch_record = spill_end_history_q[0] || run_start_history_q[1];
  assign latch_link = spill_end_history_q[LINK_EVENT_DELAY-1] || run_start_history_q[LINK_EVENT_DELAY];
  assign pending_decided = run_start_history_q[0];
  assign pending_record = spill_end_history_q[0] || run_start_history_q[1:0] != '0;
  assign pending_link = spill_end_history_q[LINK_EVENT_DELAY-1:0] != '0
      || run_start_history_q[LINK_EVENT_DELAY:0] != '0;

  // EPOCHS AND LATCH
  // The condition stage compares a reference with the last spill end and the one ahead of it only
  // while references older than the last end can still reach it, which keeps both modular compares
  // within range. A spill end makes every epoch one step older, so the outcomes of a bank replaced
  // before it was ready are lost.
  localparam int unsigned DRAIN_W = $clog2(DRAIN_CYCLES + 1);

  logic                       latch;
  sgt_time_t                  end_time_q;
  sgt_time_t                  prev_time_q;
  logic                       end_open_q;  // references older than the last end can still come
  logic                       prev_open_q;  // and older than the end ahead of it
  logic                       waiting_q;
  logic                       frontier_passed_q;
  logic         [DRAIN_W-1:0] drain_q;
  logic                       drained;
  logic                       bank_valid_q;
  logic                       bank_ready_q;
  logic                       bank_read_q;
  logic                       overwritten_q;
  epoch_class_t               cond_epoch;
  logic                       bank_read;
  logic                       read_hit;  // counter at the read address

  assign latch = run_start_i || ctrl_stats_spill_stop_i;
  assign cond_epoch.ended = end_open_q && time_after(end_time_q, cond_stats_ref_time_i);
  assign cond_epoch.lost = cond_epoch.ended && prev_open_q && time_after(
      prev_time_q, cond_stats_ref_time_i
  );
  assign drained = waiting_q && frontier_passed_q && drain_q == DRAIN_W'(DRAIN_CYCLES);
  assign bank_read = ctrl_stats_read_i && ctrl_stats_addr_i[13] && read_hit && bank_ready_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      end_open_q  <= 1'b0;
      prev_open_q <= 1'b0;
      end_time_q  <= '0;
      prev_time_q <= '0;
    end else if (run_start_i) begin
      end_open_q  <= 1'b0;
      prev_open_q <= 1'b0;
    end else if (spill_end) begin
      end_open_q  <= 1'b1;
      prev_open_q <= end_open_q;
      end_time_q  <= coarse_to_time(now_i);
      prev_time_q <= end_time_q;
    end else if (drained) begin
      end_open_q  <= 1'b0;
      prev_open_q <= 1'b0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      waiting_q <= 1'b0;
      frontier_passed_q <= 1'b0;
      drain_q <= '0;
      bank_valid_q <= 1'b0;
      bank_ready_q <= 1'b0;
      bank_read_q <= 1'b0;
      overwritten_q <= 1'b0;
    end else begin
      if (latch) begin
        bank_valid_q <= 1'b1;
        bank_read_q <= 1'b0;
        bank_ready_q <= run_start_i;
        waiting_q <= !run_start_i;
        frontier_passed_q <= 1'b0;
        drain_q <= '0;
      end else if (waiting_q) begin
        if (!frontier_passed_q) begin
          frontier_passed_q <= !time_after(end_time_q, merge_stats_frontier_i);
        end else if (drain_q != DRAIN_W'(DRAIN_CYCLES)) begin
          drain_q <= drain_q + 1'b1;
        end else if (!sched_stats_bank_open_i) begin
          waiting_q <= 1'b0;
          bank_ready_q <= 1'b1;
        end
      end else if (bank_read) begin
        bank_read_q <= 1'b1;
      end
      if (latch && bank_valid_q && !bank_read_q) begin
        overwritten_q <= 1'b1;
      end else if (bank_read) begin
        overwritten_q <= 1'b0;
      end
    end
  end

  // Outcomes of the live epoch step the live count and those of the bank epoch the bank. In a latch
  // cycle the live count moves to the bank, so a live outcome follows it, and an outcome of the
  // replaced bank is lost. A lost epoch is always an ended one, so the live steps take only the
  // first compare and the second one reaches only the bank steps.
  logic cond_live;
  logic cond_bank;
  logic sched_live;
  logic sched_bank;

  assign cond_live = !cond_epoch.ended && !latch;
  assign cond_bank = latch ? !cond_epoch.ended : cond_epoch.ended && !cond_epoch.lost;
  assign sched_live = !sched_stats_epoch_i.ended && !latch;
  assign sched_bank = latch ? !sched_stats_epoch_i.ended :
      sched_stats_epoch_i.ended && !sched_stats_epoch_i.lost;

  // EVENT DECODE
  logic [NUM_CAUSES-1:0] cond_dead;
  logic [NUM_CAUSES-1:0] sched_dead;
  logic                  sched_accepted;
  logic                  cond_nomatch;
  logic                  cond_prescaled;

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

  assign cond_nomatch = cond_stats_valid_i && !cond_stats_candidate_i &&
      cond_stats_outcome_i == OUT_NOMATCH;
  assign cond_prescaled = cond_stats_valid_i && !cond_stats_candidate_i &&
      cond_stats_outcome_i == OUT_PRESCALED;

  // READ ADDRESS
  // Offsets are word aligned and their upper bits are range-checked on the full address. Each group
  // of counters selects its counter from the offset, and the read port selects the group.
  /* verilator lint_off UNUSEDSIGNAL */
  logic [15:0] map_addr;
  logic [15:0] source_offset;
  logic [15:0] global_offset;
  logic [15:0] cond_offset;
  logic [15:0] special_offset;
  /* verilator lint_on UNUSEDSIGNAL */

  assign map_addr = ctrl_stats_addr_i & ~BANK_OFFSET;
  assign source_offset = map_addr - SOURCE_BASE;
  assign global_offset = map_addr - GLOBAL_BASE;
  assign cond_offset = map_addr - COND_BASE;
  assign special_offset = map_addr - SPECIAL_BASE;

  // SOURCE COUNTERS
  localparam int unsigned SOURCE_GROUPS = NUM_SOURCES / SOURCE_GROUP;
  localparam int unsigned SOURCE_GROUP_W = $clog2(SOURCE_GROUP);
  localparam int unsigned SOURCE_GROUPS_W = SOURCE_GROUPS > 1 ? $clog2(SOURCE_GROUPS) : 1;

  counter_t source_read_live[SOURCE_GROUPS];
  counter_t source_read_bank[SOURCE_GROUPS];
  logic [SOURCE_GROUP_W-1:0] source_read_index;
  logic [3:0] source_read_counter;

  assign source_read_index   = source_offset[6+:SOURCE_GROUP_W];
  assign source_read_counter = source_offset[5:2];

  if (NUM_SOURCES < 2 || NUM_SOURCES % SOURCE_GROUP != 0) begin : g_source_group_check
    $error("NUM_SOURCES must be 2, 3 or a multiple of 4");
  end

  for (genvar g = 0; g < SOURCE_GROUPS; g++) begin : g_source_group
    sgt_stats_sources #(
        .GROUP_SOURCES(SOURCE_GROUP)
    ) u_sources (
        .clk_i                  (clk_i),
        .rst_ni                 (rst_ni),
        .latch_link_i           (latch_link),
        .latch_decided_i        (latch_decided),
        .rx_stats_error_i       (rx_stats_error_i[g*SOURCE_GROUP+:SOURCE_GROUP]),
        .rx_stats_commit_i      (rx_stats_commit_i[g*SOURCE_GROUP+:SOURCE_GROUP]),
        .rx_stats_commit_prims_i(rx_stats_commit_prims_i[g*SOURCE_GROUP+:SOURCE_GROUP]),
        .horizon_stats_late_i   (horizon_stats_late_i[g*SOURCE_GROUP+:SOURCE_GROUP]),
        .horizon_stats_rejoin_i (horizon_stats_rejoin_i[g*SOURCE_GROUP+:SOURCE_GROUP]),
        .merge_stats_discard_i  (merge_stats_discard_i[g*SOURCE_GROUP+:SOURCE_GROUP]),
        .merge_stats_flush_i    (merge_stats_discard_flush_i[g*SOURCE_GROUP+:SOURCE_GROUP]),
        .read_source_i          (source_read_index),
        .read_counter_i         (source_read_counter),
        .read_live_o            (source_read_live[g]),
        .read_bank_o            (source_read_bank[g])
    );
  end

  // GLOBAL OUTCOME COUNTERS
  // A cause is decided either at the condition stage (inhibit) or in the scheduler, never both.
  counter_t global_live     [GLOBAL_COUNTERS];
  counter_t global_bank     [GLOBAL_COUNTERS];
  logic     global_live_step[GLOBAL_COUNTERS];
  logic     global_bank_step[GLOBAL_COUNTERS];

  always_comb begin
    global_live_step[GLOBAL_REFERENCES] = cond_stats_valid_i && cond_live;
    global_bank_step[GLOBAL_REFERENCES] = cond_stats_valid_i && cond_bank;
    global_live_step[GLOBAL_NOMATCH] = cond_nomatch && cond_live;
    global_bank_step[GLOBAL_NOMATCH] = cond_nomatch && cond_bank;
    global_live_step[GLOBAL_PRESCALED] = cond_prescaled && cond_live;
    global_bank_step[GLOBAL_PRESCALED] = cond_prescaled && cond_bank;
    global_live_step[GLOBAL_ACCEPTED] = sched_accepted && sched_live;
    global_bank_step[GLOBAL_ACCEPTED] = sched_accepted && sched_bank;
    for (int k = 0; k < NUM_CAUSES; k++) begin
      global_live_step[GLOBAL_DEAD_BASE+k] = (cond_dead[k] && cond_live) || (sched_dead[k] && sched_live);
      global_bank_step[GLOBAL_DEAD_BASE+k] = (cond_dead[k] && cond_bank) || (sched_dead[k] && sched_bank);
    end
  end

  // The flush counter takes the open count of the live epoch with the arrival and outcome of the
  // run-start cycle, so the bank latched at run start keeps the flushes of its own references.
  logic [FLUSH_COUNT_W+1:0] global_flush_step;

  assign global_flush_step = {
    sched_stats_flush_open_all_i, sched_stats_flush_up_all_i, sched_stats_flush_down_all_i
  };

  for (genvar k = 0; k < GLOBAL_COUNTERS; k++) begin : g_global
    if (GLOBAL_MAPPED[k]) begin : g_counter
      sgt_stats_counter #(
          .FLUSH_STEPS (k == GLOBAL_DEAD_BASE + CAUSE_FLUSH),
          .FLUSH_STEP_W(FLUSH_COUNT_W + 2)
      ) u_counter (
          .clk_i       (clk_i),
          .rst_ni      (rst_ni),
          .latch_i     (latch),
          .live_step_i (global_live_step[k]),
          .bank_step_i (global_bank_step[k]),
          .flush_i     (sched_stats_flush_i),
          .flush_step_i(global_flush_step),
          .live_o      (global_live[k]),
          .bank_o      (global_bank[k])
      );
    end else begin : g_unmapped
      assign global_live[k] = '0;
      assign global_bank[k] = '0;
    end
  end

  // SKIPPED REFERENCES, STROBES AND RECORDS
  counter_t misc_live [MISC_COUNTERS];
  counter_t misc_bank [MISC_COUNTERS];
  logic     misc_step [MISC_COUNTERS];
  logic     misc_latch[MISC_COUNTERS];

  assign misc_step[MISC_SKIPPED]  = merge_stats_ref_skipped_i;
  assign misc_step[MISC_STROBES]  = strobe_q;
  assign misc_step[MISC_RECORDS]  = record_stats_record_i;
  assign misc_latch[MISC_SKIPPED] = latch_decided;
  assign misc_latch[MISC_STROBES] = latch_decided;
  assign misc_latch[MISC_RECORDS] = latch_record;

  for (genvar k = 0; k < MISC_COUNTERS; k++) begin : g_misc
    if (MISC_MAPPED[k]) begin : g_counter
      sgt_stats_counter #(
          .BANK_STEPS(1'b0)
      ) u_counter (
          .clk_i       (clk_i),
          .rst_ni      (rst_ni),
          .latch_i     (misc_latch[k]),
          .live_step_i (misc_step[k]),
          .bank_step_i (1'b0),
          .flush_i     (1'b0),
          .flush_step_i(1'b0),
          .live_o      (misc_live[k]),
          .bank_o      (misc_bank[k])
      );
    end else begin : g_unmapped
      assign misc_live[k] = '0;
      assign misc_bank[k] = '0;
    end
  end

  // PER-CONDITION COUNTERS
  localparam int unsigned COND_GROUPS = NUM_CONDITIONS / COND_GROUP;
  localparam int unsigned COUNTED_GROUPS = COUNTED_CONDITIONS / COND_GROUP;
  localparam int unsigned COND_GROUP_W = $clog2(COND_GROUP);
  localparam int unsigned COND_GROUPS_W = COND_GROUPS > 1 ? $clog2(COND_GROUPS) : 1;

  counter_t cond_read_live[COND_GROUPS];
  counter_t cond_read_bank[COND_GROUPS];
  logic [COND_GROUP_W-1:0] cond_read_index;
  logic [3:0] cond_read_counter;

  assign cond_read_index   = cond_offset[6+:COND_GROUP_W];
  assign cond_read_counter = cond_offset[5:2];

  if (NUM_CONDITIONS % COND_GROUP != 0) begin : g_cond_group_check
    $error("NUM_CONDITIONS must be a multiple of COND_GROUP");
  end

  if (COUNTED_CONDITIONS > NUM_CONDITIONS || COUNTED_CONDITIONS % COND_GROUP != 0) begin : g_counted_check
    $error("COUNTED_CONDITIONS must be a multiple of COND_GROUP up to NUM_CONDITIONS");
  end

  for (genvar g = 0; g < COUNTED_GROUPS; g++) begin : g_cond_group
    sgt_stats_conditions #(
        .GROUP_CONDITIONS(COND_GROUP),
        .COND_MAPPED     (COND_MAPPED)
    ) u_conditions (
        .clk_i                   (clk_i),
        .rst_ni                  (rst_ni),
        .latch_i                 (latch),
        .cond_stats_valid_i      (cond_stats_valid_i),
        .cond_live_i             (cond_live),
        .cond_bank_i             (cond_bank),
        .cond_stats_matched_i    (cond_stats_matched_i[g*COND_GROUP+:COND_GROUP]),
        .cond_stats_accepted_i   (cond_stats_accepted_i[g*COND_GROUP+:COND_GROUP]),
        .cond_dead_i             (cond_dead),
        .sched_live_i            (sched_live),
        .sched_bank_i            (sched_bank),
        .sched_accepted_i        (sched_accepted),
        .sched_stats_accepted_i  (sched_stats_accepted_i[g*COND_GROUP+:COND_GROUP]),
        .sched_dead_i            (sched_dead),
        .sched_stats_flush_i     (sched_stats_flush_i),
        .sched_stats_flush_open_i(sched_stats_flush_open_i[g*COND_GROUP+:COND_GROUP]),
        .sched_stats_flush_up_i  (sched_stats_flush_up_i[g*COND_GROUP+:COND_GROUP]),
        .sched_stats_flush_down_i(sched_stats_flush_down_i[g*COND_GROUP+:COND_GROUP]),
        .read_condition_i        (cond_read_index),
        .read_counter_i          (cond_read_counter),
        .read_live_o             (cond_read_live[g]),
        .read_bank_o             (cond_read_bank[g])
    );
  end

  for (genvar g = COUNTED_GROUPS; g < COND_GROUPS; g++) begin : g_cond_absent
    assign cond_read_live[g] = '0;
    assign cond_read_bank[g] = '0;
  end

  // SPECIAL TRIGGER COUNTERS
  logic     [NUM_TYPE_CODES-1:0] special_event     [SPECIAL_KINDS];
  counter_t                      special_read_live;
  counter_t                      special_read_bank;

  always_comb begin
    special_event[SPECIAL_SENT] = '0;
    special_event[SPECIAL_DROPPED] = '0;
    special_event[SPECIAL_SENT][special_type_q] = special_q;
    special_event[SPECIAL_DROPPED][special_type_q] = special_drop_q;
    special_event[SPECIAL_MERGED] = special_stats_merged_i;
    special_event[SPECIAL_SUPPRESSED] = special_stats_suppressed_i;
  end

  // The Local build has no special triggers, so its special counters stay mapped and read 0.
  if (!LOCAL_BUILD && SPECIAL_COUNTERS) begin : g_specials
    sgt_stats_specials u_specials (
        .clk_i          (clk_i),
        .rst_ni         (rst_ni),
        .latch_decided_i(latch_decided),
        .special_event_i(special_event),
        .read_kind_i    (special_offset[7:6]),
        .read_type_i    (special_offset[5:2]),
        .read_live_o    (special_read_live),
        .read_bank_o    (special_read_bank)
    );
  end else begin : g_zero
    assign special_read_live = '0;
    assign special_read_bank = '0;
  end

  // READ PORT
  logic                           read_bank;
  counter_t                       read_data;
  counter_t                       read_live;
  counter_t                       read_banked;
  logic                           read_pending;
  logic     [SOURCE_GROUPS_W-1:0] source_read_group;
  logic     [  COND_GROUPS_W-1:0] cond_read_group;

  assign read_bank = ctrl_stats_addr_i[13];
  assign source_read_group = source_offset[6+SOURCE_GROUP_W+:SOURCE_GROUPS_W];
  assign cond_read_group = cond_offset[6+COND_GROUP_W+:COND_GROUPS_W];

  always_comb begin
    read_live = '0;
    read_banked = '0;
    read_pending = 1'b0;
    read_hit = 1'b0;
    if (map_addr >= SOURCE_BASE && map_addr < SOURCE_BASE + 16'(64 * NUM_SOURCES) &&
        source_offset[5:2] < 4'(SOURCE_COUNTERS)) begin
      read_hit = 1'b1;
      read_live = source_read_live[source_read_group];
      read_banked = source_read_bank[source_read_group];
      read_pending = source_offset[5:2] < 4'(SRC_LATE) ? pending_link : pending_decided;
    end else if (map_addr >= GLOBAL_BASE && map_addr < GLOBAL_BASE + 16'(4 * GLOBAL_COUNTERS)) begin
      read_hit = GLOBAL_MAPPED[global_offset[5:2]];
      read_live = global_live[global_offset[5:2]];
      read_banked = global_bank[global_offset[5:2]];
    end else if (map_addr >= SKIPPED_ADDR && map_addr <= RECORDS_ADDR) begin
      read_hit = MISC_MAPPED[global_offset[3:2]];
      read_live = misc_live[global_offset[3:2]];
      read_banked = misc_bank[global_offset[3:2]];
      read_pending = global_offset[3:2] == 2'(MISC_RECORDS) ? pending_record : pending_decided;
    end else if (map_addr >= SPECIAL_BASE && map_addr < SPECIAL_BASE + 16'h0100) begin
      read_hit = 1'b1;
      read_live = special_read_live;
      read_banked = special_read_bank;
      read_pending = pending_decided;
    end else if (map_addr >= COND_BASE && map_addr < COND_BASE + 16'h0400 &&
                 cond_offset[5:2] < 4'(COND_COUNTERS)) begin
      read_hit = COND_MAPPED[cond_offset[5:2]];
      read_live = cond_read_live[cond_read_group];
      read_banked = cond_read_bank[cond_read_group];
    end
  end

  always_comb begin
    if (read_pending) begin
      read_data = read_bank ? read_live : '0;
    end else begin
      read_data = read_bank ? read_banked : read_live;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stats_ctrl_data_o <= '0;
      stats_ctrl_hit_o  <= 1'b0;
    end else begin
      stats_ctrl_data_o <= read_data;
      stats_ctrl_hit_o  <= read_hit;
    end
  end

  assign stats_sched_epoch_o = cond_epoch;
  assign stats_sched_spill_end_o = spill_end;
  assign stats_ctrl_bank_ready_o = bank_ready_q;
  assign stats_ctrl_bank_overwritten_o = overwritten_q;

endmodule
