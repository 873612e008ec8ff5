// Raw, prescaled, accepted and dead counters of one group of conditions, with the group's read select.
module sgt_stats_conditions
  import sgt_pkg::*;
  import sgt_ctrl_pkg::*;
#(
    parameter  int unsigned                     GROUP_CONDITIONS = 2,
    localparam int unsigned                     COND_COUNTERS    = 3 + NUM_CAUSES,
    localparam int unsigned                     GROUP_INDEX_W    = $clog2(GROUP_CONDITIONS),
    parameter  logic        [COND_COUNTERS-1:0] COND_MAPPED      = '1
) (
    input  logic                        clk_i,
    input  logic                        rst_ni,
    input  logic                        latch_i,
    // outcomes at the condition stage
    input  logic                        cond_stats_valid_i,
    input  logic                        cond_live_i,
    input  logic                        cond_bank_i,
    input  logic [GROUP_CONDITIONS-1:0] cond_stats_matched_i,
    input  logic [GROUP_CONDITIONS-1:0] cond_stats_accepted_i,
    input  logic [      NUM_CAUSES-1:0] cond_dead_i,
    // outcomes at admission and release
    input  logic                        sched_live_i,
    input  logic                        sched_bank_i,
    input  logic                        sched_accepted_i,
    input  logic [GROUP_CONDITIONS-1:0] sched_stats_accepted_i,
    input  logic [      NUM_CAUSES-1:0] sched_dead_i,
    // flushed at run start
    input  logic                        sched_stats_flush_i,
    input  logic [   FLUSH_COUNT_W-1:0] sched_stats_flush_open_i[GROUP_CONDITIONS],
    input  logic [GROUP_CONDITIONS-1:0] sched_stats_flush_up_i,
    input  logic [GROUP_CONDITIONS-1:0] sched_stats_flush_down_i,
    // read select, counter index below COND_COUNTERS
    input  logic [   GROUP_INDEX_W-1:0] read_condition_i,
    input  logic [                 3:0] read_counter_i,
    output logic [                31:0] read_live_o,
    output logic [                31:0] read_bank_o
);

  localparam int unsigned COND_RAW = 0;
  localparam int unsigned COND_PRESCALED = 1;
  localparam int unsigned COND_ACCEPTED = 2;
  localparam int unsigned COND_DEAD_BASE = 3;
  localparam int unsigned CAUSE_FLUSH = int'(OUT_FLUSH) - CAUSE_BASE;

  typedef logic [31:0] counter_t;

  counter_t cond_live[GROUP_CONDITIONS][COND_COUNTERS];
  counter_t cond_bank[GROUP_CONDITIONS][COND_COUNTERS];

  // COUNTERS
  for (genvar c = 0; c < GROUP_CONDITIONS; c++) begin : g_cond
    logic raw;
    logic prescaled;
    logic accepted;
    logic [NUM_CAUSES-1:0] cond_dead;
    logic [NUM_CAUSES-1:0] sched_dead;
    logic cond_live_step[COND_COUNTERS];
    logic cond_bank_step[COND_COUNTERS];
    logic [FLUSH_COUNT_W+1:0] flush_step;

    assign raw = cond_stats_valid_i && cond_stats_matched_i[c];
    assign prescaled = raw && !cond_stats_accepted_i[c];
    assign accepted = sched_accepted_i && sched_stats_accepted_i[c];
    assign cond_dead = cond_stats_accepted_i[c] ? cond_dead_i : '0;
    assign sched_dead = sched_stats_accepted_i[c] ? sched_dead_i : '0;
    assign flush_step = {
      sched_stats_flush_open_i[c], sched_stats_flush_up_i[c], sched_stats_flush_down_i[c]
    };

    always_comb begin
      cond_live_step[COND_RAW] = raw && cond_live_i;
      cond_bank_step[COND_RAW] = raw && cond_bank_i;
      cond_live_step[COND_PRESCALED] = prescaled && cond_live_i;
      cond_bank_step[COND_PRESCALED] = prescaled && cond_bank_i;
      cond_live_step[COND_ACCEPTED] = accepted && sched_live_i;
      cond_bank_step[COND_ACCEPTED] = accepted && sched_bank_i;
      for (int k = 0; k < NUM_CAUSES; k++) begin
        cond_live_step[COND_DEAD_BASE+k] = (cond_dead[k] && cond_live_i) ||
            (sched_dead[k] && sched_live_i);
        cond_bank_step[COND_DEAD_BASE+k] = (cond_dead[k] && cond_bank_i) ||
            (sched_dead[k] && sched_bank_i);
      end
    end

    for (genvar k = 0; k < COND_COUNTERS; k++) begin : g_counter
      if (COND_MAPPED[k]) begin : g_mapped
        sgt_stats_counter #(
            .FLUSH_STEPS (k == COND_DEAD_BASE + CAUSE_FLUSH),
            .FLUSH_STEP_W(FLUSH_COUNT_W + 2)
        ) u_counter (
            .clk_i       (clk_i),
            .rst_ni      (rst_ni),
            .latch_i     (latch_i),
            .live_step_i (cond_live_step[k]),
            .bank_step_i (cond_bank_step[k]),
            .flush_i     (sched_stats_flush_i),
            .flush_step_i(flush_step),
            .live_o      (cond_live[c][k]),
            .bank_o      (cond_bank[c][k])
        );
      end else begin : g_unmapped
        assign cond_live[c][k] = '0;
        assign cond_bank[c][k] = '0;
      end
    end
  end

  // READ SELECT
  assign read_live_o = cond_live[read_condition_i][read_counter_i];
  assign read_bank_o = cond_bank[read_condition_i][read_counter_i];

endmodule
