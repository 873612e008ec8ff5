// Link, late, rejoin and discard counters of one group of sources, with the group's read select.
module sgt_stats_sources
  import sgt_pkg::*;
#(
    parameter  int unsigned GROUP_SOURCES = 4,
    localparam int unsigned GROUP_INDEX_W = GROUP_SOURCES > 1 ? $clog2(GROUP_SOURCES) : 1,
    localparam int unsigned FLUSH_W       = 6
) (
    input  logic                     clk_i,
    input  logic                     rst_ni,
    input  logic                     latch_link_i,
    input  logic                     latch_decided_i,
    // source events
    input  logic [ NUM_LINK_ERR-1:0] rx_stats_error_i       [GROUP_SOURCES],
    input  logic [GROUP_SOURCES-1:0] rx_stats_commit_i,
    input  logic [              3:0] rx_stats_commit_prims_i[GROUP_SOURCES],
    input  logic [GROUP_SOURCES-1:0] horizon_stats_late_i,
    input  logic [GROUP_SOURCES-1:0] horizon_stats_rejoin_i,
    input  logic [              1:0] merge_stats_discard_i  [GROUP_SOURCES],
    input  logic [      FLUSH_W-1:0] merge_stats_flush_i    [GROUP_SOURCES],
    // read select, counter index below SOURCE_COUNTERS
    input  logic [GROUP_INDEX_W-1:0] read_source_i,
    input  logic [              3:0] read_counter_i,
    output logic [             31:0] read_live_o,
    output logic [             31:0] read_bank_o
);

  localparam int unsigned SOURCE_COUNTERS = 11;
  localparam int unsigned SRC_PRIMS = 0;
  localparam int unsigned SRC_ERROR_BASE = 1;
  localparam int unsigned SRC_LATE = 8;
  localparam int unsigned SRC_REJOIN = 9;
  localparam int unsigned SRC_DISCARD = 10;
  localparam int unsigned PRIMS_STEP_W = 4;
  localparam int unsigned DISCARD_STEP_W = 2;

  typedef logic [31:0] counter_t;
  typedef logic [PRIMS_STEP_W-1:0] step_t;

  counter_t source_live[GROUP_SOURCES][SOURCE_COUNTERS];
  counter_t source_bank[GROUP_SOURCES][SOURCE_COUNTERS];

  // COUNTERS
  // Link counters take the later link latch, the others the latch of decided events.
  for (genvar s = 0; s < GROUP_SOURCES; s++) begin : g_source
    step_t source_step [SOURCE_COUNTERS];
    logic  source_latch[SOURCE_COUNTERS];

    always_comb begin
      source_step[SRC_PRIMS] = rx_stats_commit_i[s] ? rx_stats_commit_prims_i[s] : '0;
      for (int k = 0; k < NUM_LINK_ERR; k++) begin
        source_step[SRC_ERROR_BASE+k] = step_t'(rx_stats_error_i[s][k]);
      end
      source_step[SRC_LATE] = step_t'(horizon_stats_late_i[s]);
      source_step[SRC_REJOIN] = step_t'(horizon_stats_rejoin_i[s]);
      source_step[SRC_DISCARD] = step_t'(merge_stats_discard_i[s]);
      for (int k = 0; k < SOURCE_COUNTERS; k++) begin
        source_latch[k] = k < SRC_LATE ? latch_link_i : latch_decided_i;
      end
    end

    // The discard counts that a run start hands over from the merge windows arrive in the latch cycle.
    // They take the flush port of the counter, whose sum starts from the live register and is selected
    // by the latch after its carry chain, so the spill-end input stays off the chain.
    for (genvar k = 0; k < SOURCE_COUNTERS; k++) begin : g_counter
      localparam int unsigned SOURCE_STEP_W = k == SRC_PRIMS ? PRIMS_STEP_W :
          k == SRC_DISCARD ? DISCARD_STEP_W : 1;
      localparam logic FLUSH_STEPS = k == SRC_DISCARD;
      localparam int unsigned FLUSH_STEP_W = FLUSH_STEPS ? FLUSH_W + 2 : 1;

      logic [FLUSH_STEP_W-1:0] flush_step;

      // open count, no arrival, no outcome
      assign flush_step = FLUSH_STEPS ? FLUSH_STEP_W'({merge_stats_flush_i[s], 2'b00}) : '0;

      sgt_stats_counter #(
          .LIVE_STEP_W (SOURCE_STEP_W),
          .BANK_STEPS  (FLUSH_STEPS),
          .FLUSH_STEPS (FLUSH_STEPS),
          .FLUSH_STEP_W(FLUSH_STEP_W)
      ) u_counter (
          .clk_i       (clk_i),
          .rst_ni      (rst_ni),
          .latch_i     (source_latch[k]),
          .live_step_i (source_step[k][SOURCE_STEP_W-1:0]),
          .bank_step_i (1'b0),
          .flush_i     (FLUSH_STEPS && source_latch[k]),
          .flush_step_i(flush_step),
          .live_o      (source_live[s][k]),
          .bank_o      (source_bank[s][k])
      );
    end
  end

  // READ SELECT
  assign read_live_o = source_live[read_source_i][read_counter_i];
  assign read_bank_o = source_bank[read_source_i][read_counter_i];

endmodule
