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
    // flush counts of the run that ends
    output logic                      sched_stats_flush_o,
    output logic [ FLUSH_COUNT_W-1:0] sched_stats_flush_count_o[NUM_CONDITIONS],
    output logic [ FLUSH_COUNT_W-1:0] sched_stats_flush_total_o
);

  typedef logic [FLUSH_COUNT_W-1:0] count_t;

  // OPEN CANDIDATES
  // A candidate is open from the cycle it leaves the condition stage until its outcome event, so the
  // counts at run start hold the admitted reservations, the candidate at admission and the deaths
  // still waiting for the outcome port.
  count_t open_q      [NUM_CONDITIONS];
  count_t total_q;
  count_t flush_count [NUM_CONDITIONS];
  count_t flush_total;
  logic   arrive;
  logic   leave;

  assign arrive = cond_sched_valid_i;
  assign leave  = outcome_valid_i;

  for (genvar c = 0; c < NUM_CONDITIONS; c++) begin : g_condition
    logic up;
    logic down;

    assign up = arrive && cond_sched_accepted_i[c];
    assign down = leave && outcome_accepted_i[c];
    assign flush_count[c] = open_q[c] + count_t'(up) - count_t'(down);

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        open_q[c] <= '0;
      end else if (run_start_i) begin
        open_q[c] <= '0;
      end else if (up != down) begin
        open_q[c] <= up ? open_q[c] + 1'b1 : open_q[c] - 1'b1;
      end
    end
  end

  assign flush_total = total_q + count_t'(arrive) - count_t'(leave);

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
  // it is counted here, and an outcome reported in that cycle is not.
  assign sched_stats_flush_o = run_start_i;
  assign sched_stats_flush_count_o = flush_count;
  assign sched_stats_flush_total_o = flush_total;

endmodule
