// Invariants of the throttle, bound into every sgt_throttle instance.
module sgt_throttle_checker
  import sgt_pkg::*;
  import sgt_ctrl_pkg::*;
(
    input logic                       clk_i,
    input logic                       rst_ni,
    input logic                       run_start_i,
    input logic     [MAX_SOURCES-1:0] choke_i,
    input logic     [MAX_SOURCES-1:0] error_i,
    input logic                       eb_release_i,
    input logic     [MAX_SOURCES-1:0] cfg_choke_enable_i,
    input logic     [MAX_SOURCES-1:0] cfg_error_enable_i,
    input logic     [   PERIOD_W-1:0] cfg_autochoke_period_i,
    input logic     [     MARK_W-1:0] cfg_autochoke_high_i,
    input logic     [     MARK_W-1:0] cfg_autochoke_low_i,
    input logic                       cfg_lock_enable_i,
    input logic                       ctrl_lock_release_i,
    input logic                       sched_throttle_strobe_i,
    input logic                       sched_throttle_physics_i,
    input logic                       throttle_sched_special_ok_o,
    input logic                       throttle_sched_drop_o,
    input outcome_e                   throttle_sched_cause_o,
    input logic                       throttle_special_choke_o,
    input logic                       throttle_special_error_o
);

  // SHADOW INPUTS
  // Each asynchronous input is seen two cycles after the bench drives it.
  logic        [MAX_SOURCES-1:0] choke_d1;
  logic        [MAX_SOURCES-1:0] choke_d2;
  logic        [MAX_SOURCES-1:0] error_d1;
  logic        [MAX_SOURCES-1:0] error_d2;
  logic        [            2:0] release_d;
  logic                          lock_q;
  logic                          strobe_slot_q;  // strobe on the pin in this cycle
  int unsigned                   bucket_q;
  int unsigned                   leak_q;
  logic                          autochoke_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      choke_d1 <= '0;
      choke_d2 <= '0;
      error_d1 <= '0;
      error_d2 <= '0;
      release_d <= '0;
      lock_q <= 1'b0;
      strobe_slot_q <= 1'b0;
      bucket_q <= 0;
      leak_q <= 0;
      autochoke_q <= 1'b0;
    end else begin
      automatic int unsigned bucket = bucket_q;
      automatic
      logic
      leak = cfg_autochoke_period_i != '0 && leak_q + 1 >= int'(cfg_autochoke_period_i);
      choke_d1  <= choke_i;
      choke_d2  <= choke_d1;
      error_d1  <= error_i;
      error_d2  <= error_d1;
      release_d <= {release_d[1:0], eb_release_i};

      strobe_slot_q <= sched_throttle_strobe_i;
      if (run_start_i || !cfg_lock_enable_i) begin
        lock_q <= 1'b0;
      end else if (sched_throttle_strobe_i || strobe_slot_q) begin
        lock_q <= 1'b1;
      end else if ((release_d[1] && !release_d[2]) || ctrl_lock_release_i) begin
        lock_q <= 1'b0;
      end

      if (sched_throttle_physics_i && bucket < 511) bucket++;
      if (leak && bucket > 0) bucket--;
      if (run_start_i || cfg_autochoke_period_i == '0) begin
        bucket_q <= 0;
        leak_q <= 0;
        autochoke_q <= 1'b0;
      end else begin
        bucket_q <= bucket;
        leak_q   <= leak ? 0 : leak_q + 1;
        if (bucket > int'(cfg_autochoke_high_i)) autochoke_q <= 1'b1;
        else if (bucket < int'(cfg_autochoke_low_i)) autochoke_q <= 1'b0;
      end
    end
  end

  // CHECKS
  logic choke;
  logic error;
  logic lock;

  assign choke = |(choke_d2 & cfg_choke_enable_i);
  assign error = |(error_d2 & cfg_error_enable_i);
  assign lock  = lock_q && !(release_d[1] && !release_d[2]) && !ctrl_lock_release_i;

  assert property (@(posedge clk_i) disable iff (!rst_ni)
      throttle_special_choke_o == choke && throttle_special_error_o == error)
  else $error("choke or error differs from the enabled synchronized inputs");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
      lock |-> !throttle_sched_special_ok_o && throttle_sched_drop_o &&
      throttle_sched_cause_o inside {OUT_EMULATOR, OUT_LOCK})
  else $error("lock set but a strobe may pass");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
      throttle_sched_drop_o && throttle_sched_cause_o != OUT_EMULATOR |->
      throttle_sched_cause_o == (lock ? OUT_LOCK : error ? OUT_ERROR : choke ? OUT_CHOKE :
      OUT_AUTOCHOKE))
  else $error("release check cause out of order");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !throttle_sched_drop_o |-> !lock && !error && !choke && !autochoke_q)
  else $error("release passes under lock, error, choke or autochoke");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
      autochoke_q && !lock && !error && !choke |-> throttle_sched_drop_o)
  else $error("autochoke set but the release passes");

  // COVER POINTS
  cover_lock_release_in_slot :
  cover property (@(posedge clk_i) disable iff (!rst_ni) cfg_lock_enable_i && sched_throttle_strobe_i && release_d[1] && !release_d[2]);

  cover_lock_release_command :
  cover property (@(posedge clk_i) disable iff (!rst_ni) lock_q && ctrl_lock_release_i);

  cover_autochoke_set :
  cover property (@(posedge clk_i) disable iff (!rst_ni) autochoke_q && !lock && !error && !choke);

endmodule

bind sgt_throttle sgt_throttle_checker u_throttle_checker (.*);
