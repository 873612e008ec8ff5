// Proof wrapper of the scheduler's flush unit against a ghost of the epoch of every open candidate.
module sched_flush_props
  import sgt_pkg::*;
  import sgt_ctrl_pkg::*;
#(
    parameter int unsigned GHOST_DEPTH = 3
) (
    input logic                      clk_i,
    input logic                      run_start_i,
    input logic                      spill_end_i,
    input logic                      cond_sched_valid_i,
    input logic [NUM_CONDITIONS-1:0] cond_sched_accepted_i,
    input epoch_class_t              arrival_epoch_i,
    input logic                      admit_i,
    input logic                      outcome_valid_i,
    input logic                      outcome_release_i,
    input logic [NUM_CONDITIONS-1:0] outcome_accepted_i
);

  localparam int unsigned QUEUES = 2;
  localparam int unsigned QUEUE_RELEASE = 0;
  localparam int unsigned QUEUE_DEATH = 1;

  typedef logic [FLUSH_COUNT_W-1:0] count_t;
  typedef logic [1:0] age_t;

  function automatic age_t age_of(epoch_class_t epoch);
    return epoch.lost ? age_t'(2) : epoch.ended ? age_t'(1) : age_t'(0);
  endfunction

  logic                                  rst_ni;
  logic                                  stage_valid_q;
  logic                                  death;
  epoch_class_t                          outcome_epoch;
  logic                                  bank_open;
  logic                                  flush;
  logic         [     FLUSH_COUNT_W-1:0] flush_open        [NUM_CONDITIONS];
  logic         [    NUM_CONDITIONS-1:0] flush_up;
  logic         [    NUM_CONDITIONS-1:0] flush_down;
  logic         [     FLUSH_COUNT_W-1:0] flush_open_all;
  logic                                  flush_up_all;
  logic                                  flush_down_all;

  assign death = stage_valid_q && !run_start_i && !admit_i;

  sgt_sched_flush u_flush (
      .clk_i                       (clk_i),
      .rst_ni                      (rst_ni),
      .run_start_i                 (run_start_i),
      .stats_sched_spill_end_i     (spill_end_i),
      .cond_sched_valid_i          (cond_sched_valid_i),
      .cond_sched_accepted_i       (cond_sched_accepted_i),
      .stats_sched_epoch_i         (arrival_epoch_i),
      .stage_valid_i               (stage_valid_q),
      .admit_i                     (admit_i),
      .death_i                     (death),
      .outcome_valid_i             (outcome_valid_i),
      .outcome_release_i           (outcome_release_i),
      .outcome_accepted_i          (outcome_accepted_i),
      .sched_stats_epoch_o         (outcome_epoch),
      .sched_stats_bank_open_o     (bank_open),
      .sched_stats_flush_o         (flush),
      .sched_stats_flush_open_o    (flush_open),
      .sched_stats_flush_up_o      (flush_up),
      .sched_stats_flush_down_o    (flush_down),
      .sched_stats_flush_open_all_o(flush_open_all),
      .sched_stats_flush_up_all_o  (flush_up_all),
      .sched_stats_flush_down_all_o(flush_down_all)
  );

  // RESET
  logic init_q = 1'b1;

  always_ff @(posedge clk_i) begin
    init_q <= 1'b0;
  end

  assign rst_ni = !init_q;

  // GHOST CANDIDATES
  // The admission stage and each outcome queue with the epoch of every candidate, all made one
  // epoch older by a spill end after the events of its cycle. The newest epoch is that of the last
  // arrival, which no later arrival may be older than.
  epoch_class_t                          stage_epoch_q;
  epoch_class_t                          newest_q;
  epoch_class_t                          entry_q           [QUEUES][GHOST_DEPTH];
  logic         [$clog2(GHOST_DEPTH+1)-1:0] size_q            [QUEUES];
  logic                                  push              [QUEUES];
  logic                                  pop               [QUEUES];

  assign push[QUEUE_RELEASE] = admit_i;
  assign push[QUEUE_DEATH]   = death;
  assign pop[QUEUE_RELEASE]  = outcome_valid_i && outcome_release_i;
  assign pop[QUEUE_DEATH]    = outcome_valid_i && !outcome_release_i;

  always_ff @(posedge clk_i) begin
    if (!rst_ni || run_start_i) begin
      stage_valid_q <= 1'b0;
      newest_q <= EPOCH_LIVE;
      for (int q = 0; q < QUEUES; q++) begin
        size_q[q] <= '0;
      end
    end else begin
      stage_valid_q <= cond_sched_valid_i;
      if (cond_sched_valid_i) begin
        stage_epoch_q <= spill_end_i ? epoch_older(arrival_epoch_i) : arrival_epoch_i;
        newest_q <= spill_end_i ? epoch_older(arrival_epoch_i) : arrival_epoch_i;
      end else if (spill_end_i) begin
        stage_epoch_q <= epoch_older(stage_epoch_q);
        newest_q <= epoch_older(newest_q);
      end
      for (int q = 0; q < QUEUES; q++) begin
        automatic epoch_class_t entry[GHOST_DEPTH] = entry_q[q];
        automatic int size = int'(size_q[q]);
        if (pop[q]) begin
          for (int i = 0; i + 1 < GHOST_DEPTH; i++) begin
            entry[i] = entry[i+1];
          end
          size--;
        end
        if (push[q]) begin
          for (int i = 0; i < GHOST_DEPTH; i++) begin
            if (i == size) begin
              entry[i] = stage_epoch_q;
            end
          end
          size++;
        end
        if (spill_end_i) begin
          for (int i = 0; i < GHOST_DEPTH; i++) begin
            entry[i] = epoch_older(entry[i]);
          end
        end
        entry_q[q] <= entry;
        size_q[q]  <= size[$clog2(GHOST_DEPTH+1)-1:0];
      end
    end
  end

  // ENVIRONMENT
  // Candidates arrive in reference order, one per cycle, and stay at least a cycle in the stage and
  // in a queue. The stage pushes exactly one queue unless a run start drops it.
  always_comb begin
    assume (!arrival_epoch_i.lost || arrival_epoch_i.ended);
    assume (!cond_sched_valid_i || age_of(arrival_epoch_i) <= age_of(newest_q));
    assume (!admit_i || (stage_valid_q && !run_start_i));
    assume (!pop[QUEUE_RELEASE] || size_q[QUEUE_RELEASE] != '0);
    assume (!pop[QUEUE_DEATH] || size_q[QUEUE_DEATH] != '0);
    for (int q = 0; q < QUEUES; q++) begin
      assume (!push[q] || pop[q] || size_q[q] != GHOST_DEPTH);
    end
  end

  // PROPERTIES
  // The epoch of every outcome and the bank open flag follow the ghost, and the live open count is
  // the number of ghost candidates of the live epoch. The count and order relations below carry
  // the induction.
  always_comb begin
    if (rst_ni) begin
      automatic logic bank = stage_valid_q && stage_epoch_q == EPOCH_BANK;
      automatic int live = int'(stage_valid_q && stage_epoch_q == EPOCH_LIVE);
      for (int q = 0; q < QUEUES; q++) begin
        automatic int ended = 0;
        automatic int lost = 0;
        for (int i = 0; i < GHOST_DEPTH; i++) begin
          if (i < int'(size_q[q])) begin
            bank |= entry_q[q][i] == EPOCH_BANK;
            live += int'(entry_q[q][i] == EPOCH_LIVE);
            ended += int'(entry_q[q][i].ended);
            lost += int'(entry_q[q][i].lost);
            assert (!entry_q[q][i].lost || entry_q[q][i].ended);
            assert (age_of(entry_q[q][i]) >= age_of(newest_q));
            if (i + 1 < int'(size_q[q])) begin
              assert (age_of(entry_q[q][i]) >= age_of(entry_q[q][i+1]));
            end
          end
        end
        assert (u_flush.queue_total_q[q] == count_t'(size_q[q]));
        assert (u_flush.queue_ended_q[q] == count_t'(ended));
        assert (u_flush.queue_lost_q[q] == count_t'(lost));
        if (pop[q]) begin
          assert (outcome_epoch == entry_q[q][0]);
        end
      end
      assert (!stage_valid_q || age_of(stage_epoch_q) >= age_of(newest_q));
      assert (!stage_valid_q || !stage_epoch_q.lost || stage_epoch_q.ended);
      assert (u_flush.stage_epoch_q == stage_epoch_q || !stage_valid_q);
      assert (bank_open == bank);
      assert (flush_open_all == count_t'(live));
    end
  end

endmodule
