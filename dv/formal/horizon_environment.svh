// HORIZON ENVIRONMENT
// Bounds of a valid watermark's age from the source FIFO proof (watermark age), and the inputs of a
// decision horizon that every horizon proof assumes.
`ifndef HORIZON_ENVIRONMENT_SVH
`define HORIZON_ENVIRONMENT_SVH

localparam int unsigned SLACK = 64;  // cycles from the range check to the commit
localparam sgt_pkg::time_diff_t WINDOW_MAX = sgt_pkg::time_diff_t'({sgt_pkg::CYCLES_W{1'b1}});
localparam sgt_pkg::time_diff_t AGE_LIMIT =
    (WINDOW_MAX + WINDOW_MAX + sgt_pkg::time_diff_t'(SLACK)) <<< sgt_pkg::FINE_W;
localparam sgt_pkg::time_diff_t AHEAD_LIMIT =
    sgt_pkg::time_diff_t'((sgt_pkg::AHEAD_MARGIN_CYCLES + SLACK) * 256);

module horizon_environment
  import sgt_pkg::*;
#(
    parameter int unsigned SOURCES = 2
) (
    input  logic                    clk_i,
    input  logic                    rst_ni,
    input  logic                    run_start_i,
    input  coarse_t                 now_i,
    input  sgt_time_t               watermark_i      [SOURCES],
    input  logic      [SOURCES-1:0] watermark_valid_i,
    output logic                    init_o,
    output logic                    run_start_last_o,
    output coarse_t                 now_last_o
);

  // RESET AND HISTORY
  logic init_q = 1'b1;
  logic run_start_q;
  coarse_t now_q;

  always_ff @(posedge clk_i) begin
    init_q <= 1'b0;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      run_start_q <= 1'b0;
      now_q       <= '0;
    end else begin
      run_start_q <= run_start_i;
      now_q       <= now_i;
    end
  end

  assign init_o           = init_q;
  assign run_start_last_o = run_start_q;
  assign now_last_o       = now_q;

  // ENVIRONMENT
  // The coarse counter counts every cycle and loads the preset at a run start, and a valid
  // watermark lies within the age bounds above.
  assume property (@(posedge clk_i) rst_ni == !init_q);
  assume property (@(posedge clk_i) init_q || run_start_q || now_i == now_q + coarse_t'(1));

  for (genvar s = 0; s < SOURCES; s++) begin : g_watermark_age
    assume property (@(posedge clk_i) !watermark_valid_i[s] || (time_diff(
        coarse_to_time(now_i), watermark_i[s]
    ) <= AGE_LIMIT && time_diff(
        coarse_to_time(now_i), watermark_i[s]
    ) >= -AHEAD_LIMIT));
  end

endmodule

`endif
