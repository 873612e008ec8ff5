// Bound assertions for one saturating live counter and its bank copy.
`include "dv/checkers/sgt_flush_count.svh"

module sgt_stats_counter_checker #(
    parameter int unsigned LIVE_STEP_W  = 1,
    parameter int unsigned BANK_STEP_W  = 1,
    parameter logic        BANK_STEPS   = 1'b1,
    parameter logic        FLUSH_STEPS  = 1'b0,
    parameter int unsigned FLUSH_STEP_W = 1
) (
    input logic                    clk_i,
    input logic                    rst_ni,
    input logic                    latch_i,
    input logic [ LIVE_STEP_W-1:0] live_step_i,
    input logic [ BANK_STEP_W-1:0] bank_step_i,
    input logic                    flush_i,
    input logic [FLUSH_STEP_W-1:0] flush_step_i,
    input logic [            31:0] live_o,
    input logic [            31:0] bank_o
);

  localparam logic [31:0] COUNTER_MAX = '1;

  default clocking cb @(posedge clk_i);
  endclocking

  /* verilator lint_off SYNCASYNCNET */  // assertions sample the asynchronous reset as a disable
  default disable iff (!rst_ni);
  /* verilator lint_on SYNCASYNCNET */

  function automatic logic [31:0] saturated(logic [31:0] base, logic [31:0] step);
    logic [32:0] sum;
    sum = {1'b0, base} + 33'(step);
    return sum[32] ? COUNTER_MAX : sum[31:0];
  endfunction

  // BANK STEPS
  // A counter without bank steps has its bank step input tied to 0. In a latch cycle with a flush
  // the flush count takes the place of the bank step, and a counter without a flush port ignores
  // its flush inputs.
  logic [31:0] bank_step;
  logic [31:0] flush_count;
  logic [31:0] latch_step;

  if (FLUSH_STEPS) begin : g_flush_count
    assign flush_count = sgt_flush_count(34'(flush_step_i), FLUSH_STEP_W - 2);
  end else begin : g_no_flush_count
    assign flush_count = '0;
  end

  assign bank_step  = BANK_STEPS ? 32'(bank_step_i) : '0;
  assign latch_step = FLUSH_STEPS && flush_i ? flush_count : bank_step;

  assert_no_bank_step_without_adder :
  assert property (BANK_STEPS || bank_step_i == '0)
  else $error("bank step %0d on a counter without bank steps", bank_step_i);

  assert_flush_at_latch :
  assert property (flush_i |-> latch_i)
  else $error("flush outside a latch cycle");

  // MONOTONIC BETWEEN LATCHES
  assert_live_never_decreases :
  assert property (!latch_i |=> live_o >= $past(live_o))
  else $error("live counter decreased from %0d to %0d without a latch", $past(live_o), live_o);

  assert_bank_never_decreases :
  assert property (!latch_i |=> bank_o >= $past(bank_o))
  else $error("bank counter decreased from %0d to %0d without a latch", $past(bank_o), bank_o);

  // SATURATION
  assert_live_saturation_holds :
  assert property (live_o == COUNTER_MAX && !latch_i |=> live_o == COUNTER_MAX)
  else $error("saturated live counter left 2^32 - 1");

  assert_bank_saturation_holds :
  assert property (bank_o == COUNTER_MAX && !latch_i |=> bank_o == COUNTER_MAX)
  else $error("saturated bank counter left 2^32 - 1");

  // STEP AND LATCH
  assert_live_step :
  assert property (!latch_i |=> live_o == saturated($past(live_o), 32'($past(live_step_i))))
  else
    $error(
        "live counter %0d is not the saturated sum of %0d and step %0d",
        live_o,
        $past(
            live_o
        ),
        $past(
            live_step_i
        )
    );

  assert_bank_step :
  assert property (!latch_i |=> bank_o == saturated($past(bank_o), $past(bank_step)))
  else
    $error(
        "bank counter %0d is not the saturated sum of %0d and step %0d",
        bank_o,
        $past(
            bank_o
        ),
        $past(
            bank_step
        )
    );

  assert_live_exact_below_max :
  assert property (!latch_i && {1'b0, live_o} + 33'(live_step_i) <= 33'(COUNTER_MAX)
      |=> live_o == $past(
      live_o
  ) + 32'($past(
      live_step_i
  )))
  else $error("live counter below the maximum did not add its step exactly");

  assert_bank_exact_below_max :
  assert property (!latch_i && {1'b0, bank_o} + 33'(bank_step) <= 33'(COUNTER_MAX)
      |=> bank_o == $past(
      bank_o
  ) + 32'($past(
      bank_step
  )))
  else $error("bank counter below the maximum did not add its step exactly");

  assert_bank_copy_at_latch :
  assert property (latch_i && latch_step == '0 |=> bank_o == $past(live_o))
  else $error("bank %0d is not the live count %0d of the latch cycle", bank_o, $past(live_o));

  assert_latch_moves_live :
  assert property (latch_i |=> bank_o == saturated(
      $past(live_o), $past(latch_step)
  ) && live_o == saturated(
      '0, 32'($past(live_step_i))
  ))
  else $error("latch did not move the live count %0d into the bank", $past(live_o));

endmodule

bind sgt_stats_counter sgt_stats_counter_checker #(
    .LIVE_STEP_W (LIVE_STEP_W),
    .BANK_STEP_W (BANK_STEP_W),
    .BANK_STEPS  (BANK_STEPS),
    .FLUSH_STEPS (FLUSH_STEPS),
    .FLUSH_STEP_W(FLUSH_STEP_W)
) u_stats_counter_checker (
    .clk_i       (clk_i),
    .rst_ni      (rst_ni),
    .latch_i     (latch_i),
    .live_step_i (live_step_i),
    .bank_step_i (bank_step_i),
    .flush_i     (flush_i),
    .flush_step_i(flush_step_i),
    .live_o      (live_o),
    .bank_o      (bank_o)
);
