// Special trigger generator bench top with flat setting ports.
module tb_special
  import sgt_pkg::*;
  import sgt_ctrl_pkg::*;
  import sgt_special_pkg::*;
(
    input  logic                         clk_i,
    input  logic                         rst_ni,
    input  logic                         run_start_i,
    input  coarse_t                      now_i,
    input  logic                         spill_start_i,
    input  logic                         spill_stop_i,
    input  logic    [      PERIOD_W-1:0] cfg_periodic_a_period_i,
    input  logic    [  SPILL_TIME_W-1:0] cfg_periodic_a_start_i,
    input  logic    [  SPILL_TIME_W-1:0] cfg_periodic_a_stop_i,
    input  logic    [      PERIOD_W-1:0] cfg_periodic_b_period_i,
    input  logic    [  SPILL_TIME_W-1:0] cfg_periodic_b_start_i,
    input  logic    [  SPILL_TIME_W-1:0] cfg_periodic_b_stop_i,
    input  logic    [      RANDOM_W-1:0] cfg_random_threshold_i,
    input  logic    [CALIB_OFFSET_W-1:0] cfg_calib_offset_i,
    input  logic    [      PERIOD_W-1:0] cfg_calib_period_i,
    input  logic                         cfg_spill_mode_i,
    input  logic    [  SPILL_TIME_W-1:0] cfg_spill_period_i,
    input  logic    [  SPILL_TIME_W-1:0] cfg_spill_length_i,
    input  logic    [      PERIOD_W-1:0] cfg_scaler_period_i,
    input  logic                         ctrl_calibrate_i,
    input  logic                         ctrl_scaler_i,
    input  logic                         throttle_special_choke_i,
    input  logic                         throttle_special_error_i,
    output logic                         special_sched_req_o,
    output logic    [               3:0] special_sched_type_o,
    input  logic                         sched_special_place_i,
    output logic                         special_sched_calib_req_o,
    input  logic                         sched_special_calib_claim_i,
    input  coarse_t                      sched_special_calib_slot_i,
    input  logic                         sched_special_calib_busy_i,
    output logic                         calib_pulse_o,
    output logic                         special_ctrl_spill_start_o,
    output logic                         special_ctrl_spill_stop_o,
    output logic                         special_ctrl_spill_active_o,
    output logic    [NUM_TYPE_CODES-1:0] special_stats_merged_o,
    output logic    [NUM_TYPE_CODES-1:0] special_stats_suppressed_o
);

  logic          [    PERIOD_W-1:0] cfg_periodic_period[NUM_PERIODIC];
  logic          [SPILL_TIME_W-1:0] cfg_periodic_start [NUM_PERIODIC];
  logic          [SPILL_TIME_W-1:0] cfg_periodic_stop  [NUM_PERIODIC];
  trigger_type_e                    special_sched_type;

  assign cfg_periodic_period[0] = cfg_periodic_a_period_i;
  assign cfg_periodic_period[1] = cfg_periodic_b_period_i;
  assign cfg_periodic_start[0]  = cfg_periodic_a_start_i;
  assign cfg_periodic_start[1]  = cfg_periodic_b_start_i;
  assign cfg_periodic_stop[0]   = cfg_periodic_a_stop_i;
  assign cfg_periodic_stop[1]   = cfg_periodic_b_stop_i;
  assign special_sched_type_o   = special_sched_type;

  sgt_special u_special (
      .clk_i                      (clk_i),
      .rst_ni                     (rst_ni),
      .run_start_i                (run_start_i),
      .now_i                      (now_i),
      .spill_start_i              (spill_start_i),
      .spill_stop_i               (spill_stop_i),
      .cfg_periodic_period_i      (cfg_periodic_period),
      .cfg_periodic_start_i       (cfg_periodic_start),
      .cfg_periodic_stop_i        (cfg_periodic_stop),
      .cfg_random_threshold_i     (cfg_random_threshold_i),
      .cfg_calib_offset_i         (cfg_calib_offset_i),
      .cfg_calib_period_i         (cfg_calib_period_i),
      .cfg_spill_mode_i           (cfg_spill_mode_i),
      .cfg_spill_period_i         (cfg_spill_period_i),
      .cfg_spill_length_i         (cfg_spill_length_i),
      .cfg_scaler_period_i        (cfg_scaler_period_i),
      .ctrl_calibrate_i           (ctrl_calibrate_i),
      .ctrl_scaler_i              (ctrl_scaler_i),
      .throttle_special_choke_i   (throttle_special_choke_i),
      .throttle_special_error_i   (throttle_special_error_i),
      .special_sched_req_o        (special_sched_req_o),
      .special_sched_type_o       (special_sched_type),
      .sched_special_place_i      (sched_special_place_i),
      .special_sched_calib_req_o  (special_sched_calib_req_o),
      .sched_special_calib_claim_i(sched_special_calib_claim_i),
      .sched_special_calib_slot_i (sched_special_calib_slot_i),
      .sched_special_calib_busy_i (sched_special_calib_busy_i),
      .calib_pulse_o              (calib_pulse_o),
      .special_ctrl_spill_start_o (special_ctrl_spill_start_o),
      .special_ctrl_spill_stop_o  (special_ctrl_spill_stop_o),
      .special_ctrl_spill_active_o(special_ctrl_spill_active_o),
      .special_stats_merged_o     (special_stats_merged_o),
      .special_stats_suppressed_o (special_stats_suppressed_o)
  );

endmodule
