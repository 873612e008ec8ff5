// Statistics epochs of the candidates in the scheduler and the open counts of the live epoch for the run-start flush.
module sgt_sched_flush
  import sgt_pkg::*;
  import sgt_ctrl_pkg::*;
(
    input  logic                              clk_i,
    input  logic                              rst_ni,
    input  logic                              run_start_i,
    input  logic                              stats_sched_spill_end_i,
    // candidates leaving the condition stage
    input  logic                              cond_sched_valid_i,
    input  logic         [NUM_CONDITIONS-1:0] cond_sched_accepted_i,
    input  epoch_class_t                      stats_sched_epoch_i,
    // admission stage, which pushes the release or the death queue
    input  logic                              stage_valid_i,
    input  logic                              admit_i,
    input  logic                              death_i,
    // outcome events of the scheduler
    input  logic                              outcome_valid_i,
    input  logic                              outcome_release_i,
    input  logic         [NUM_CONDITIONS-1:0] outcome_accepted_i,
    output epoch_class_t                      sched_stats_epoch_o,
    output logic                              sched_stats_bank_open_o,
    // open counts and the arrivals and outcomes of the cycle, of the live epoch
    output logic                              sched_stats_flush_o,
    output logic         [ FLUSH_COUNT_W-1:0] sched_stats_flush_open_o    [NUM_CONDITIONS],
    output logic         [NUM_CONDITIONS-1:0] sched_stats_flush_up_o,
    output logic         [NUM_CONDITIONS-1:0] sched_stats_flush_down_o,
    output logic         [ FLUSH_COUNT_W-1:0] sched_stats_flush_open_all_o,
    output logic                              sched_stats_flush_up_all_o,
    output logic                              sched_stats_flush_down_all_o
);

  localparam int unsigned QUEUES = 2;
  localparam int unsigned QUEUE_RELEASE = 0;
  localparam int unsigned QUEUE_DEATH = 1;

  typedef logic [FLUSH_COUNT_W-1:0] count_t;

  // ADMISSION STAGE
  epoch_class_t stage_epoch_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stage_epoch_q <= EPOCH_LIVE;
    end else if (cond_sched_valid_i) begin
      stage_epoch_q <= stats_sched_spill_end_i ? epoch_older(stats_sched_epoch_i) :
          stats_sched_epoch_i;
    end else if (stats_sched_spill_end_i) begin
      stage_epoch_q <= epoch_older(stage_epoch_q);
    end
  end

  // EPOCHS IN THE OUTCOME QUEUES
  // Both queues keep their candidates in reference order, so each holds its lost candidates first,
  // then those of the bank, then the live ones. Each keeps three counts from its head: all entries,
  // entries of ended spills and lost entries. A spill end then only copies counts one step down,
  // and the epoch of an outcome comes from two zero tests of registers.
  count_t       queue_total_q[QUEUES];
  count_t       queue_ended_q[QUEUES];
  count_t       queue_lost_q [QUEUES];
  logic         queue_push   [QUEUES];
  logic         queue_pop    [QUEUES];
  epoch_class_t queue_head   [QUEUES];
  logic         queue_bank   [QUEUES];

  assign queue_push[QUEUE_RELEASE] = admit_i;
  assign queue_push[QUEUE_DEATH]   = death_i;
  assign queue_pop[QUEUE_RELEASE]  = outcome_valid_i && outcome_release_i;
  assign queue_pop[QUEUE_DEATH]    = outcome_valid_i && !outcome_release_i;

  for (genvar q = 0; q < QUEUES; q++) begin : g_queue
    count_t total_next;
    count_t ended_next;
    count_t lost_next;

    assign queue_head[q] = '{ended: queue_ended_q[q] != '0, lost: queue_lost_q[q] != '0};
    assign queue_bank[q] = queue_ended_q[q] != queue_lost_q[q];

    assign total_next = queue_total_q[q] + count_t'(queue_push[q]) - count_t'(queue_pop[q]);
    assign ended_next = queue_ended_q[q] + count_t'(queue_push[q] && stage_epoch_q.ended) -
        count_t'(queue_pop[q] && queue_head[q].ended);
    assign lost_next = queue_lost_q[q] + count_t'(queue_push[q] && stage_epoch_q.lost) -
        count_t'(queue_pop[q] && queue_head[q].lost);

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        queue_total_q[q] <= '0;
        queue_ended_q[q] <= '0;
        queue_lost_q[q]  <= '0;
      end else if (run_start_i) begin
        queue_total_q[q] <= '0;
        queue_ended_q[q] <= '0;
        queue_lost_q[q]  <= '0;
      end else if (stats_sched_spill_end_i) begin
        queue_total_q[q] <= total_next;
        queue_ended_q[q] <= total_next;
        queue_lost_q[q]  <= ended_next;
      end else begin
        queue_total_q[q] <= total_next;
        queue_ended_q[q] <= ended_next;
        queue_lost_q[q]  <= lost_next;
      end
    end
  end

  assign sched_stats_epoch_o = outcome_release_i ? queue_head[QUEUE_RELEASE] :
      queue_head[QUEUE_DEATH];
  assign sched_stats_bank_open_o = (stage_valid_i && stage_epoch_q == EPOCH_BANK) ||
      queue_bank[QUEUE_RELEASE] || queue_bank[QUEUE_DEATH];

  // OPEN CANDIDATES OF THE LIVE EPOCH
  // A candidate is open from the cycle it leaves the condition stage until its outcome event, so the
  // counts at run start hold the admitted reservations, the candidate at admission and the deaths
  // still waiting for the outcome port. A spill end moves every open candidate out of the live
  // epoch, and one leaving the condition stage in that cycle is older than the spill end.
  count_t                      open_q  [NUM_CONDITIONS];
  count_t                      total_q;
  logic   [NUM_CONDITIONS-1:0] up;
  logic   [NUM_CONDITIONS-1:0] down;
  logic                        arrive;
  logic                        leave;

  assign arrive = cond_sched_valid_i && !stats_sched_epoch_i.ended;
  assign leave  = outcome_valid_i && !sched_stats_epoch_o.ended;
  assign up     = arrive ? cond_sched_accepted_i : '0;
  assign down   = leave ? outcome_accepted_i : '0;

  for (genvar c = 0; c < NUM_CONDITIONS; c++) begin : g_condition
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        open_q[c] <= '0;
      end else if (run_start_i || stats_sched_spill_end_i) begin
        open_q[c] <= '0;
      end else if (up[c] != down[c]) begin
        open_q[c] <= up[c] ? open_q[c] + 1'b1 : open_q[c] - 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      total_q <= '0;
    end else if (run_start_i || stats_sched_spill_end_i) begin
      total_q <= '0;
    end else if (arrive != leave) begin
      total_q <= arrive ? total_q + 1'b1 : total_q - 1'b1;
    end
  end

  // RUN START REPORT
  // A candidate leaving the condition stage in the run-start cycle is dropped by the scheduler, so
  // it is counted, and an outcome reported in that cycle is not. The flush count of the run is
  // open + arrive - leave, modulo 2^FLUSH_COUNT_W. The statistics add it themselves, because the
  // arrival and outcome bits come late and must not feed their carry chains.
  assign sched_stats_flush_o = run_start_i;
  assign sched_stats_flush_open_o = open_q;
  assign sched_stats_flush_up_o = up;
  assign sched_stats_flush_down_o = down;
  assign sched_stats_flush_open_all_o = total_q;
  assign sched_stats_flush_up_all_o = arrive;
  assign sched_stats_flush_down_all_o = leave;

endmodule
