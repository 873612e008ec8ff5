// Saturating live counter with its latched bank copy.
module sgt_stats_counter #(
    parameter int unsigned LIVE_STEP_W = 1,
    parameter int unsigned BANK_STEP_W = 1,
    parameter logic        BANK_STEPS  = 1'b1
) (
    input  logic                   clk_i,
    input  logic                   rst_ni,
    input  logic                   latch_i,
    input  logic [LIVE_STEP_W-1:0] live_step_i,
    input  logic [BANK_STEP_W-1:0] bank_step_i,
    output logic [           31:0] live_o,
    output logic [           31:0] bank_o
);

  localparam int unsigned COUNTER_W = 32;

  typedef logic [COUNTER_W-1:0] counter_t;

  // The step is added to the low bits and its carry ripples through the high bits. A carry out of
  // the top keeps the high bits at all ones and sets the low bits, which gives 2^32 - 1. The ripple
  // fits in the cycle and is much smaller than the prefix adder that an add operator maps to.
  function automatic counter_t saturating_add(counter_t base, counter_t step,
                                              int unsigned step_width);
    counter_t sum;
    logic     carry;
    logic     high_full;
    logic     overflow;

    carry = 1'b0;
    high_full = 1'b1;
    for (int i = 0; i < COUNTER_W; i++) begin
      if (i < step_width) begin
        sum[i] = base[i] ^ step[i] ^ carry;
        carry  = (base[i] & step[i]) | (carry & (base[i] ^ step[i]));
      end else begin
        high_full = high_full & base[i];
      end
    end

    overflow = carry & high_full;
    carry = carry & !high_full;
    for (int i = 0; i < COUNTER_W; i++) begin
      if (i < step_width) begin
        sum[i] = sum[i] | overflow;
      end else begin
        sum[i] = base[i] ^ carry;
        carry  = carry & base[i];
      end
    end
    return sum;
  endfunction

  counter_t live_q;
  counter_t bank_q;
  logic     live_enable;
  logic     bank_enable;
  counter_t live_next;
  counter_t bank_next;

  assign live_enable = latch_i || (live_step_i != '0);

  // BANK
  if (BANK_STEPS) begin : g_bank_adder
    localparam int unsigned STEP_W = LIVE_STEP_W > BANK_STEP_W ? LIVE_STEP_W : BANK_STEP_W;

    logic     bank_add;
    counter_t add_base;
    counter_t add_step;
    counter_t add_sum;

    // One incrementer serves both counts, because a counter never takes a live and a bank step in
    // one cycle outside the latch. In the latch cycle the adder moves the live count into the bank,
    // and the live count restarts from its step, which needs no adder.
    assign bank_add = latch_i || (bank_step_i != '0);
    assign add_base = bank_add && !latch_i ? bank_q : live_q;
    assign add_step = bank_add ? COUNTER_W'(bank_step_i) : COUNTER_W'(live_step_i);
    assign add_sum = saturating_add(add_base, add_step, STEP_W);

    assign live_next = latch_i ? COUNTER_W'(live_step_i) : add_sum;
    assign bank_next = add_sum;
    assign bank_enable = bank_add;
  end else begin : g_bank_copy
    // Counters of events counted by cycle take no bank step, so their bank is a plain register.
    /* verilator lint_off UNUSEDSIGNAL */
    logic [BANK_STEP_W-1:0] bank_step_unused;
    /* verilator lint_on UNUSEDSIGNAL */

    assign bank_step_unused = bank_step_i;
    assign live_next = saturating_add(latch_i ? '0 : live_q, COUNTER_W'(live_step_i), LIVE_STEP_W);
    assign bank_next = live_q;
    assign bank_enable = latch_i;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      live_q <= '0;
    end else if (live_enable) begin
      live_q <= live_next;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      bank_q <= '0;
    end else if (bank_enable) begin
      bank_q <= bank_next;
    end
  end

  assign live_o = live_q;
  assign bank_o = bank_q;

endmodule
