// Proof wrapper of one saturating statistics counter with its bank copy.
`include "dv/checkers/sgt_flush_count.svh"

module stats_counter_props #(
    parameter int unsigned LIVE_STEP_W  = 13,
    parameter int unsigned BANK_STEP_W  = 13,
    parameter logic        BANK_STEPS   = 1'b1,
    parameter logic        FLUSH_STEPS  = 1'b0,
    parameter int unsigned FLUSH_STEP_W = 14
) (
    input logic                    clk_i,
    input logic                    rst_ni,
    input logic                    latch_i,
    input logic [ LIVE_STEP_W-1:0] live_step_i,
    input logic [ BANK_STEP_W-1:0] bank_step_i,
    input logic                    flush_i,
    input logic [FLUSH_STEP_W-1:0] flush_step_i
);

  localparam logic [31:0] COUNTER_MAX = '1;

  logic [31:0] live;
  logic [31:0] bank;

  sgt_stats_counter #(
      .LIVE_STEP_W (LIVE_STEP_W),
      .BANK_STEP_W (BANK_STEP_W),
      .BANK_STEPS  (BANK_STEPS),
      .FLUSH_STEPS (FLUSH_STEPS),
      .FLUSH_STEP_W(FLUSH_STEP_W)
  ) u_counter (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .latch_i     (latch_i),
      .live_step_i (live_step_i),
      .bank_step_i (bank_step_i),
      .flush_i     (flush_i),
      .flush_step_i(flush_step_i),
      .live_o      (live),
      .bank_o      (bank)
  );

  // STEP TAKEN AT A LATCH
  // The flush count is added to the live count below as one 33-bit sum.
  logic [31:0] flush_count;
  logic [31:0] latch_step;

  if (FLUSH_STEPS) begin : g_flush_count
    assign flush_count = sgt_flush_count(34'(flush_step_i), FLUSH_STEP_W - 2);
  end else begin : g_no_flush_count
    assign flush_count = '0;
  end

  assign latch_step = FLUSH_STEPS && flush_i ? flush_count : BANK_STEPS ? 32'(bank_step_i) : '0;

  // RESET AND HISTORY
  logic                   init_q = 1'b1;
  logic                   past_valid_q;
  logic                   latch_q;
  logic [LIVE_STEP_W-1:0] live_step_q;
  logic [BANK_STEP_W-1:0] bank_step_q;
  logic [           31:0] latch_step_q;
  logic [           31:0] live_q;
  logic [           31:0] bank_q;

  always_ff @(posedge clk_i) begin
    init_q <= 1'b0;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      past_valid_q <= 1'b0;
      latch_q      <= 1'b0;
      live_step_q  <= '0;
      bank_step_q  <= '0;
      latch_step_q <= '0;
      live_q       <= '0;
      bank_q       <= '0;
    end else begin
      past_valid_q <= 1'b1;
      latch_q      <= latch_i;
      live_step_q  <= live_step_i;
      bank_step_q  <= BANK_STEPS ? bank_step_i : '0;
      latch_step_q <= latch_step;
      live_q       <= live;
      bank_q       <= bank;
    end
  end

  // ENVIRONMENT
  // Reset is low in the first cycle only. Every other input is free. A counter without bank steps
  // ignores its bank step input, so its expected bank step is 0. A counter with a flush port takes
  // the flush count in place of the bank step in a latch cycle with a flush, and every other counter
  // ignores the flush inputs.
  assume property (@(posedge clk_i) rst_ni == !init_q);

  // EXPECTED VALUES
  logic [32:0] live_sum;
  logic [32:0] bank_sum;
  logic [32:0] latch_bank_sum;
  logic        checked;

  assign live_sum = {1'b0, live_q} + 33'(live_step_q);
  assign bank_sum = {1'b0, bank_q} + 33'(bank_step_q);
  assign latch_bank_sum = {1'b0, live_q} + 33'(latch_step_q);
  assign checked = rst_ni && past_valid_q;

  // NEVER WRAPS
  assert property (@(posedge clk_i) !checked || latch_q || live >= live_q);
  assert property (@(posedge clk_i) !checked || latch_q || bank >= bank_q);
  assert property (@(posedge clk_i) !checked || latch_q || live_q != COUNTER_MAX
      || live == COUNTER_MAX);
  assert property (@(posedge clk_i) !checked || latch_q || bank_q != COUNTER_MAX
      || bank == COUNTER_MAX);

  // EXACT BELOW THE MAXIMUM
  assert property (@(posedge clk_i) !checked || latch_q || live_sum[32] || live == live_sum[31:0]);
  assert property (@(posedge clk_i) !checked || latch_q || bank_sum[32] || bank == bank_sum[31:0]);
  assert property (@(posedge clk_i) !checked || latch_q || !live_sum[32] || live == COUNTER_MAX);
  assert property (@(posedge clk_i) !checked || latch_q || !bank_sum[32] || bank == COUNTER_MAX);

  // LATCH
  // The live count restarts from the step of the latch cycle, and the bank takes the live count
  // of that cycle plus its own step or the flush count.
  assert property (@(posedge clk_i) !checked || !latch_q || live == 32'(live_step_q));
  assert property (@(posedge clk_i) !checked || !latch_q || latch_bank_sum[32]
      || bank == latch_bank_sum[31:0]);
  assert property (@(posedge clk_i) !checked || !latch_q || !latch_bank_sum[32]
      || bank == COUNTER_MAX);
  assert property (@(posedge clk_i) !checked || !latch_q || latch_step_q != '0 || bank == live_q);

endmodule
