// Saturating live counter with its latched bank copy.
module sgt_stats_counter #(
    parameter int unsigned STEP_W = 1
) (
    input  logic              clk_i,
    input  logic              rst_ni,
    input  logic              latch_i,
    input  logic [STEP_W-1:0] live_step_i,
    input  logic [STEP_W-1:0] bank_step_i,
    output logic [      31:0] live_o,
    output logic [      31:0] bank_o
);

  logic [31:0] live_q;
  logic [31:0] bank_q;
  logic [31:0] live_base;
  logic [31:0] bank_base;
  logic [32:0] live_sum;
  logic [32:0] bank_sum;
  logic        live_enable;
  logic        bank_enable;

  // A latch moves the live count into the bank and restarts the live count from the step.
  assign live_base = latch_i ? '0 : live_q;
  assign bank_base = latch_i ? live_q : bank_q;
  assign live_sum = {1'b0, live_base} + 33'(live_step_i);
  assign bank_sum = {1'b0, bank_base} + 33'(bank_step_i);
  assign live_enable = latch_i || (live_step_i != '0);
  assign bank_enable = latch_i || (bank_step_i != '0);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      live_q <= '0;
      bank_q <= '0;
    end else begin
      if (live_enable) begin
        live_q <= live_sum[32] ? '1 : live_sum[31:0];
      end
      if (bank_enable) begin
        bank_q <= bank_sum[32] ? '1 : bank_sum[31:0];
      end
    end
  end

  assign live_o = live_q;
  assign bank_o = bank_q;

endmodule
