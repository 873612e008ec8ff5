// Per-condition counts of candidates without an outcome, reported as flush at run start.
module sgt_sched_flush
  import sgt_pkg::*;
  import sgt_ctrl_pkg::*;
(
    input  logic                      clk_i,
    input  logic                      rst_ni,
    input  logic                      run_start_i,
    // candidates leaving the condition stage
    input  logic                      cond_sched_valid_i,
    input  logic [NUM_CONDITIONS-1:0] cond_sched_accepted_i,
    // outcome events of the scheduler
    input  logic                      outcome_valid_i,
    input  logic [NUM_CONDITIONS-1:0] outcome_accepted_i,
    // open counts and the arrivals and outcomes of the cycle, of the run that ends
    output logic                      sched_stats_flush_o,
    output logic [ FLUSH_COUNT_W-1:0] sched_stats_flush_open_o    [NUM_CONDITIONS],
    output logic [NUM_CONDITIONS-1:0] sched_stats_flush_up_o,
    output logic [NUM_CONDITIONS-1:0] sched_stats_flush_down_o,
    output logic [ FLUSH_COUNT_W-1:0] sched_stats_flush_open_all_o,
    output logic                      sched_stats_flush_up_all_o,
    output logic                      sched_stats_flush_down_all_o
);

  typedef logic [FLUSH_COUNT_W-1:0] count_t;

  // OPEN CANDIDATES
  // A candidate is open from the cycle it leaves the condition stage until its outcome event, so the
  // counts at run start hold the admitted reservations, the candidate at admission and the deaths
  // still waiting for the outcome port.
  count_t                      open_q  [NUM_CONDITIONS];
  count_t                      total_q;
  logic   [NUM_CONDITIONS-1:0] up;
  logic   [NUM_CONDITIONS-1:0] down;
  logic                        arrive;
  logic                        leave;

  assign arrive = cond_sched_valid_i;
  assign leave  = outcome_valid_i;
  assign up     = arrive ? cond_sched_accepted_i : '0;
  assign down   = leave ? outcome_accepted_i : '0;

  for (genvar c = 0; c < NUM_CONDITIONS; c++) begin : g_condition
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        open_q[c] <= '0;
      end else if (run_start_i) begin
        open_q[c] <= '0;
      end else if (up[c] != down[c]) begin
        open_q[c] <= up[c] ? open_q[c] + 1'b1 : open_q[c] - 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      total_q <= '0;
    end else if (run_start_i) begin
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
