// Saturating live counter with its latched bank copy.
module sgt_stats_counter #(
    parameter int unsigned LIVE_STEP_W  = 1,
    parameter int unsigned BANK_STEP_W  = 1,
    parameter logic        BANK_STEPS   = 1'b1,
    parameter logic        FLUSH_STEPS  = 1'b0,
    parameter int unsigned FLUSH_STEP_W = 1
) (
    input  logic                    clk_i,
    input  logic                    rst_ni,
    input  logic                    latch_i,
    input  logic [ LIVE_STEP_W-1:0] live_step_i,
    input  logic [ BANK_STEP_W-1:0] bank_step_i,
    input  logic                    flush_i,
    input  logic [FLUSH_STEP_W-1:0] flush_step_i,
    output logic [            31:0] live_o,
    output logic [            31:0] bank_o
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
  counter_t bank_base;
  counter_t live_sum;
  logic     live_enable;
  logic     bank_enable;

  // A latch moves the live count into the bank and restarts the live count from the step.
  assign bank_base   = latch_i ? live_q : bank_q;
  assign live_enable = latch_i || (live_step_i != '0);

  // A one-bit step selects the saturating increment of its base. The step comes late from the
  // outcome logic, so it must drive only the last mux and never the carry chain.
  if (LIVE_STEP_W == 1) begin : g_live_increment
    assign live_sum = saturating_add(live_q, COUNTER_W'(1), 1);
  end else begin : g_live_add
    assign live_sum = saturating_add(live_q, COUNTER_W'(live_step_i), LIVE_STEP_W);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      live_q <= '0;
    end else if (live_enable) begin
      live_q <= latch_i ? COUNTER_W'(live_step_i) : live_sum;
    end
  end

  // FLUSH
  if (FLUSH_STEPS && !BANK_STEPS) begin : g_flush_check
    $error("FLUSH_STEPS needs BANK_STEPS");
  end

  if (FLUSH_STEPS && FLUSH_STEP_W < 3) begin : g_flush_width_check
    $error("FLUSH_STEP_W must hold an open count and its arrival and outcome bits");
  end

  if (!FLUSH_STEPS) begin : g_flush_unused
    /* verilator lint_off UNUSEDSIGNAL */
    logic [FLUSH_STEP_W:0] flush_unused;
    /* verilator lint_on UNUSEDSIGNAL */

    assign flush_unused = {flush_i, flush_step_i};
  end

  // BANK
  if (BANK_STEPS) begin : g_bank_adder
    counter_t bank_sum;
    counter_t bank_next;

    if (BANK_STEP_W == 1 && LIVE_STEP_W == 1) begin : g_bank_increment
      counter_t bank_increment;

      // The latch comes from the run start and spill end fanout, so it selects between the two
      // increments after their carry chains. The live increment is the one the live count uses.
      assign bank_increment = saturating_add(bank_q, COUNTER_W'(1), 1);
      assign bank_sum = !bank_step_i[0] ? bank_base : latch_i ? live_sum : bank_increment;
    end else if (BANK_STEP_W == 1) begin : g_bank_step
      assign bank_sum = bank_step_i[0] ? saturating_add(bank_base, COUNTER_W'(1), 1) : bank_base;
    end else begin : g_bank_add
      assign bank_sum = saturating_add(bank_base, COUNTER_W'(bank_step_i), BANK_STEP_W);
    end

    // A flush in a latch cycle adds its count to the live count in place of the bank step. The
    // flush step packs {open count, arrival, outcome}, and the count is open + arrival - outcome
    // modulo 2^OPEN_W, as in the flush unit. The flag and both bits come from the run start and the
    // outcome port, so three sums start from the live and open counts, both registers, and the late
    // bits only select.
    if (FLUSH_STEPS) begin : g_flush
      localparam int unsigned OPEN_W = FLUSH_STEP_W - 2;

      logic     [OPEN_W-1:0] open_count;
      logic     [OPEN_W-1:0] open_more;
      logic     [OPEN_W-1:0] open_less;
      logic                  arrive;
      logic                  leave;
      counter_t              flush_hold;
      counter_t              flush_more;
      counter_t              flush_less;
      counter_t              flush_sum;

      assign {open_count, arrive, leave} = flush_step_i;
      assign open_more = open_count + 1'b1;
      assign open_less = open_count - 1'b1;

      assign flush_hold = saturating_add(live_q, COUNTER_W'(open_count), OPEN_W);
      assign flush_more = saturating_add(live_q, COUNTER_W'(open_more), OPEN_W);
      assign flush_less = saturating_add(live_q, COUNTER_W'(open_less), OPEN_W);
      assign flush_sum = arrive == leave ? flush_hold : arrive ? flush_more : flush_less;
      assign bank_next = latch_i && flush_i ? flush_sum : bank_sum;
    end else begin : g_no_flush
      assign bank_next = bank_sum;
    end

    assign bank_enable = latch_i || (bank_step_i != '0);

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        bank_q <= '0;
      end else if (bank_enable) begin
        bank_q <= bank_next;
      end
    end
  end else begin : g_bank_copy
    // Counters of events counted by cycle take no bank step, so their bank is a plain register.
    /* verilator lint_off UNUSEDSIGNAL */
    logic [BANK_STEP_W-1:0] bank_step_unused;
    /* verilator lint_on UNUSEDSIGNAL */

    assign bank_step_unused = bank_step_i;
    assign bank_enable = latch_i;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        bank_q <= '0;
      end else if (bank_enable) begin
        bank_q <= bank_base;
      end
    end
  end

  assign live_o = live_q;
  assign bank_o = bank_q;

endmodule
