// Request, placement and pulse rules, bound into every sgt_special instance.
module sgt_special_checker
  import sgt_pkg::*;
  import sgt_ctrl_pkg::*;
  import sgt_special_pkg::*;
(
    input logic                               clk_i,
    input logic                               rst_ni,
    input logic                               run_start_i,
    input coarse_t                            now_i,
    input logic                               ctrl_calibrate_i,
    input logic                               throttle_special_choke_i,
    input logic                               throttle_special_error_i,
    input logic                               special_sched_req_o,
    input trigger_type_e                      special_sched_type_o,
    input logic                               sched_special_place_i,
    input logic                               special_sched_calib_req_o,
    input logic                               sched_special_calib_claim_i,
    input coarse_t                            sched_special_calib_slot_i,
    input logic                               calib_pulse_o,
    input logic                               special_ctrl_spill_start_o,
    input logic                               special_ctrl_spill_stop_o,
    input logic                               special_ctrl_spill_active_o,
    input type_mask_t                         special_stats_merged_o,
    input type_mask_t                         special_stats_suppressed_o,
    input type_mask_t                         request_pending_q,
    input type_mask_t                         request_placed,
    input type_mask_t                         request_new,
    input type_mask_t                         request_busy,
    input logic                               calib_flight_q,
    input logic          [CALIB_OFFSET_W-1:0] calib_offset_q,
    input coarse_t                            calib_pulse_time_q,
    input logic                               calib_armed_q
);

  // HANDSHAKE
  assert property (@(posedge clk_i) disable iff (!rst_ni) sched_special_place_i |-> special_sched_req_o)
  else $error("special placed without a request");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
      sched_special_calib_claim_i |-> special_sched_calib_req_o && !calib_flight_q)
  else $error("calibration claimed without a request or with one in flight");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
      special_sched_calib_req_o |-> request_pending_q[TYPE_CALIBRATION] && !calib_flight_q)
  else $error("calibration requested while none is pending or one is in flight");

  // The pulse time is computed two cycles after the claim, so the claimed slot must leave room. The
  // pulse takes the CALIB_OFFSET of the cycle before the claim, as the slot does.
  assert property (@(posedge clk_i) disable iff (!rst_ni) sched_special_calib_claim_i |->
      signed'(sched_special_calib_slot_i - COARSE_W'(calib_offset_q) - now_i) >= 3)
  else $error("calibration slot too close for its pre-pulse");

  // PENDING SET
  for (genvar t = 0; t < NUM_TYPE_CODES; t++) begin : g_type
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        request_pending_q[t] && !request_placed[t] && !run_start_i |=> request_pending_q[t])
    else $error("request of type %0d left the pending set without being placed", t);

    assert property (@(posedge clk_i) disable iff (!rst_ni)
        !request_pending_q[t] && !request_new[t] |=> !request_pending_q[t])
    else $error("request of type %0d appeared without a source", t);

    assert property (@(posedge clk_i) disable iff (!rst_ni)
        request_new[t] && request_busy[t] && !run_start_i
        |=> special_stats_merged_o[t] || special_stats_suppressed_o[t])
    else $error("second request of type %0d neither merged nor suppressed", t);
  end

  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (special_stats_merged_o & special_stats_suppressed_o) == '0)
  else $error("a request counted as both merged and suppressed");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
      special_sched_req_o |-> special_sched_type_o != TYPE_PHYSICS &&
      special_sched_type_o != TYPE_CALIBRATION && 4'(special_sched_type_o) <= 4'(TYPE_ERROR_OFF))
  else $error("special request with type %0h", special_sched_type_o);

  // CHOKE AND ERROR
  // The levels are those the release checks see in the same cycle. A stream request arrives one
  // cycle after it fired, and its count one cycle later, so the count follows blocked_fired_q.
  localparam type_mask_t LOW_TYPES = type_mask_t'(
      (1 << TYPE_PERIODIC_A) | (1 << TYPE_PERIODIC_B) | (1 << TYPE_RANDOM));

  logic blocked;
  logic blocked_q;
  logic blocked_fired_q;
  logic low_type;

  assign blocked  = throttle_special_choke_i || throttle_special_error_i;
  assign low_type = LOW_TYPES[special_sched_type_o];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      blocked_q       <= 1'b0;
      blocked_fired_q <= 1'b0;
    end else begin
      blocked_q       <= blocked;
      blocked_fired_q <= blocked_q;
    end
  end

  assert property (@(posedge clk_i) disable iff (!rst_ni)
      special_sched_req_o && low_type |-> !blocked)
  else $error("%0h requested while choke or error is set", special_sched_type_o);

  assert property (@(posedge clk_i) disable iff (!rst_ni) special_sched_calib_req_o |-> !blocked)
  else $error("calibration requested while choke or error is set");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (request_pending_q & LOW_TYPES) != '0 && !blocked && !special_sched_calib_req_o
      |-> special_sched_req_o)
  else $error("periodic or random request held with choke and error clear");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
      request_pending_q[TYPE_CALIBRATION] && !blocked && !special_sched_req_o
      |-> special_sched_calib_req_o)
  else $error("calibration request held with choke and error clear");

  for (genvar t = 0; t < NUM_TYPE_CODES; t++) begin : g_stream
    if (LOW_TYPES[t]) begin : g_low
      assert property (@(posedge clk_i) disable iff (!rst_ni)
          request_new[t] && !run_start_i |=> special_stats_suppressed_o[t] == blocked_fired_q)
      else $error("request of type %0d not judged by its firing cycle", t);
    end
  end

  assert property (@(posedge clk_i) disable iff (!rst_ni)
      request_new[TYPE_CALIBRATION] && !ctrl_calibrate_i && !run_start_i
      |=> special_stats_suppressed_o[TYPE_CALIBRATION] == blocked_fired_q)
  else $error("calibration tick not judged by its tick cycle");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
      ctrl_calibrate_i && !blocked && !run_start_i |=> !special_stats_suppressed_o[TYPE_CALIBRATION])
  else $error("CALIBRATE suppressed with choke and error clear in its cycle");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
      ctrl_calibrate_i && blocked && blocked_q && !run_start_i
      |=> special_stats_suppressed_o[TYPE_CALIBRATION])
  else $error("CALIBRATE not suppressed with choke or error set in its cycle");

  // PULSES
  assert property (@(posedge clk_i) disable iff (!rst_ni) calib_pulse_o |=> !calib_pulse_o)
  else $error("calibration pulse longer than one cycle");

  assert property (@(posedge clk_i) disable iff (!rst_ni) calib_pulse_o |-> calib_flight_q)
  else $error("calibration pulse with none in flight");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
      sched_special_calib_claim_i |-> !calib_armed_q)
  else $error("calibration claimed while the previous pre-pulse is still armed");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
      calib_armed_q |-> signed'(calib_pulse_time_q - now_i) >= 0)
  else $error("pre-pulse time %0h armed behind now %0h", calib_pulse_time_q, now_i);

  assert property (@(posedge clk_i) disable iff (!rst_ni)
      special_ctrl_spill_start_o |-> special_ctrl_spill_active_o && !special_ctrl_spill_stop_o)
  else $error("spill start pulse without the spill active");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
      special_ctrl_spill_stop_o |-> !special_ctrl_spill_active_o)
  else $error("spill stop pulse with the spill active");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
      special_ctrl_spill_start_o || special_ctrl_spill_stop_o |=>
      !special_ctrl_spill_start_o && !special_ctrl_spill_stop_o)
  else $error("spill pulse longer than one cycle");

  // COVER POINTS
  cover_calibration_pulse :
  cover property (@(posedge clk_i) disable iff (!rst_ni) calib_pulse_o);

  cover_request_merged :
  cover property (@(posedge clk_i) disable iff (!rst_ni) special_stats_merged_o != '0);

  cover_request_suppressed :
  cover property (@(posedge clk_i) disable iff (!rst_ni) special_stats_suppressed_o != '0);

  cover_spill_start :
  cover property (@(posedge clk_i) disable iff (!rst_ni) special_ctrl_spill_start_o);

endmodule

bind sgt_special sgt_special_checker u_special_checker (
    .clk_i                      (clk_i),
    .rst_ni                     (rst_ni),
    .run_start_i                (run_start_i),
    .now_i                      (now_i),
    .ctrl_calibrate_i           (ctrl_calibrate_i),
    .throttle_special_choke_i   (throttle_special_choke_i),
    .throttle_special_error_i   (throttle_special_error_i),
    .special_sched_req_o        (special_sched_req_o),
    .special_sched_type_o       (special_sched_type_o),
    .sched_special_place_i      (sched_special_place_i),
    .special_sched_calib_req_o  (special_sched_calib_req_o),
    .sched_special_calib_claim_i(sched_special_calib_claim_i),
    .sched_special_calib_slot_i (sched_special_calib_slot_i),
    .calib_pulse_o              (calib_pulse_o),
    .special_ctrl_spill_start_o (special_ctrl_spill_start_o),
    .special_ctrl_spill_stop_o  (special_ctrl_spill_stop_o),
    .special_ctrl_spill_active_o(special_ctrl_spill_active_o),
    .special_stats_merged_o     (special_stats_merged_o),
    .special_stats_suppressed_o (special_stats_suppressed_o),
    .request_pending_q          (request_pending_q),
    .request_placed             (request_placed),
    .request_new                (request_new),
    .request_busy               (request_busy),
    .calib_flight_q             (calib_flight_q),
    .calib_offset_q             (calib_offset_q),
    .calib_pulse_time_q         (calib_pulse_time_q),
    .calib_armed_q              (calib_armed_q)
);
