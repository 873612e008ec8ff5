// Special trigger generator: request sources, pending set, priority and the calibration pre-pulse.
module sgt_special
  import sgt_pkg::*;
  import sgt_ctrl_pkg::*;
  import sgt_special_pkg::*;
(
    input  logic                               clk_i,
    input  logic                               rst_ni,
    input  logic                               run_start_i,
    input  coarse_t                            now_i,
    // accelerator inputs, asynchronous
    input  logic                               spill_start_i,
    input  logic                               spill_stop_i,
    // active settings and commands
    input  logic          [      PERIOD_W-1:0] cfg_periodic_period_i      [NUM_PERIODIC],
    input  logic          [  SPILL_TIME_W-1:0] cfg_periodic_start_i       [NUM_PERIODIC],
    input  logic          [  SPILL_TIME_W-1:0] cfg_periodic_stop_i        [NUM_PERIODIC],
    input  logic          [      RANDOM_W-1:0] cfg_random_threshold_i,
    input  logic          [CALIB_OFFSET_W-1:0] cfg_calib_offset_i,
    input  logic          [      PERIOD_W-1:0] cfg_calib_period_i,
    input  logic                               cfg_spill_mode_i,
    input  logic          [  SPILL_TIME_W-1:0] cfg_spill_period_i,
    input  logic          [  SPILL_TIME_W-1:0] cfg_spill_length_i,
    input  logic          [      PERIOD_W-1:0] cfg_scaler_period_i,
    input  logic                               ctrl_calibrate_i,
    input  logic                               ctrl_scaler_i,
    // throttle state, synchronized
    input  logic                               throttle_special_choke_i,
    input  logic                               throttle_special_error_i,
    // placement by the scheduler
    output logic                               special_sched_req_o,
    output trigger_type_e                      special_sched_type_o,
    input  logic                               sched_special_place_i,
    output logic                               special_sched_calib_req_o,
    input  logic                               sched_special_calib_claim_i,
    input  coarse_t                            sched_special_calib_slot_i,
    input  logic                               sched_special_calib_busy_i,
    output logic                               calib_pulse_o,
    // spill boundaries for the register port
    output logic                               special_ctrl_spill_start_o,
    output logic                               special_ctrl_spill_stop_o,
    output logic                               special_ctrl_spill_active_o,
    // statistics, bit k for type code k
    output type_mask_t                         special_stats_merged_o,
    output type_mask_t                         special_stats_suppressed_o
);

  // SPILL
  logic spill_start;
  logic spill_stop;
  logic spill_active;

  sgt_special_spill u_spill (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .run_start_i       (run_start_i),
      .spill_start_i     (spill_start_i),
      .spill_stop_i      (spill_stop_i),
      .cfg_spill_mode_i  (cfg_spill_mode_i),
      .cfg_spill_period_i(cfg_spill_period_i),
      .cfg_spill_length_i(cfg_spill_length_i),
      .spill_start_o     (spill_start),
      .spill_stop_o      (spill_stop),
      .spill_active_o    (spill_active)
  );

  assign special_ctrl_spill_start_o  = spill_start;
  assign special_ctrl_spill_stop_o   = spill_stop;
  assign special_ctrl_spill_active_o = spill_active;

  // STREAMS
  logic [NUM_PERIODIC-1:0] periodic_fire;
  logic                    random_fire;
  logic                    calib_period_fire;
  logic                    scaler_period_fire;

  sgt_special_streams u_streams (
      .clk_i                  (clk_i),
      .rst_ni                 (rst_ni),
      .run_start_i            (run_start_i),
      .spill_start_i          (spill_start),
      .spill_active_i         (spill_active),
      .cfg_periodic_period_i  (cfg_periodic_period_i),
      .cfg_periodic_start_i   (cfg_periodic_start_i),
      .cfg_periodic_stop_i    (cfg_periodic_stop_i),
      .cfg_random_threshold_i (cfg_random_threshold_i),
      .cfg_calib_period_i     (cfg_calib_period_i),
      .cfg_scaler_period_i    (cfg_scaler_period_i),
      .streams_periodic_fire_o(periodic_fire),
      .streams_random_fire_o  (random_fire),
      .streams_calib_fire_o   (calib_period_fire),
      .streams_scaler_fire_o  (scaler_period_fire)
  );

  // NEW REQUESTS
  // A command and a period tick of one type that arrive together make a single request, which is
  // suppressed only when both are.
  localparam type_mask_t SUPPRESSIBLE = type_mask_t'(
      (1 << TYPE_PERIODIC_A) | (1 << TYPE_PERIODIC_B) | (1 << TYPE_RANDOM) |
      (1 << TYPE_CALIBRATION));

  type_mask_t request_stream;
  type_mask_t request_command;
  type_mask_t request_new;

  always_comb begin
    request_stream = '0;
    request_stream[TYPE_PERIODIC_A] = periodic_fire[0];
    request_stream[TYPE_PERIODIC_B] = periodic_fire[1];
    request_stream[TYPE_RANDOM] = random_fire;
    request_stream[TYPE_CALIBRATION] = calib_period_fire;
    request_stream[TYPE_SCALER] = scaler_period_fire;

    request_command = '0;
    request_command[TYPE_CALIBRATION] = ctrl_calibrate_i;
    request_command[TYPE_SCALER] = ctrl_scaler_i;

    request_new = request_stream | request_command;
    request_new[TYPE_SPILL_START] = spill_start;
    request_new[TYPE_SPILL_STOP] = spill_stop;
  end

  // ANNOUNCEMENT STATE
  // A choke or error announcement is pending while the announced state differs from the actual one.
  logic choke_q;
  logic error_q;
  logic choke_announced_q;
  logic error_announced_q;
  logic choke_pending;
  logic error_pending;
  logic blocked;
  logic fire_blocked;

  assign choke_pending = choke_q != choke_announced_q;
  assign error_pending = error_q != error_announced_q;

  // The wait and the commands follow the release checks of this cycle. A stream request arrives
  // one cycle after it fired and is judged by the registered copy, which holds that cycle.
  assign blocked = throttle_special_choke_i || throttle_special_error_i;
  assign fire_blocked = choke_q || error_q;

  // PRIORITY
  // Calibration sits between the scaler and periodic A, so a requesting calibration holds the
  // periodic and random requests back and is itself held by the types above it.
  type_mask_t    request_pending_q;
  logic          request_high;
  logic          request_low;
  logic          calib_request;
  trigger_type_e request_type;

  assign request_high = choke_pending || error_pending ||
      request_pending_q[TYPE_SPILL_START] || request_pending_q[TYPE_SPILL_STOP] ||
      request_pending_q[TYPE_SCALER];
  assign calib_request = request_pending_q[TYPE_CALIBRATION] && !blocked && !request_high;
  assign request_low = !blocked && !calib_request && (request_pending_q[TYPE_PERIODIC_A] ||
      request_pending_q[TYPE_PERIODIC_B] || request_pending_q[TYPE_RANDOM]);

  always_comb begin
    if (choke_pending) begin
      request_type = choke_q ? TYPE_CHOKE_ON : TYPE_CHOKE_OFF;
    end else if (error_pending) begin
      request_type = error_q ? TYPE_ERROR_ON : TYPE_ERROR_OFF;
    end else if (request_pending_q[TYPE_SPILL_START]) begin
      request_type = TYPE_SPILL_START;
    end else if (request_pending_q[TYPE_SPILL_STOP]) begin
      request_type = TYPE_SPILL_STOP;
    end else if (request_pending_q[TYPE_SCALER]) begin
      request_type = TYPE_SCALER;
    end else if (request_pending_q[TYPE_PERIODIC_A]) begin
      request_type = TYPE_PERIODIC_A;
    end else if (request_pending_q[TYPE_PERIODIC_B]) begin
      request_type = TYPE_PERIODIC_B;
    end else begin
      request_type = TYPE_RANDOM;
    end
  end

  assign special_sched_req_o = request_high || request_low;
  assign special_sched_type_o = request_type;
  assign special_sched_calib_req_o = calib_request;

  // PENDING SET
  logic       calib_flight_q;
  type_mask_t request_placed;
  type_mask_t request_busy;
  type_mask_t request_allowed;
  type_mask_t request_suppressed;
  type_mask_t request_merged;
  type_mask_t request_pending_d;
  logic       choke_placed;
  logic       error_placed;

  always_comb begin
    request_placed = '0;
    if (sched_special_place_i) begin
      request_placed[request_type] = 1'b1;
    end
    request_placed[TYPE_CALIBRATION] = sched_special_calib_claim_i;

    request_busy = request_pending_q & ~request_placed;
    request_busy[TYPE_CALIBRATION] = request_pending_q[TYPE_CALIBRATION] || calib_flight_q;

    request_allowed = (request_stream & {NUM_TYPE_CODES{!fire_blocked}}) |
        (request_command & {NUM_TYPE_CODES{!blocked}});
    request_suppressed = request_new & SUPPRESSIBLE & ~request_allowed;
    request_merged = request_new & ~request_suppressed & request_busy;
    request_pending_d = (request_pending_q & ~request_placed) |
        (request_new & ~request_suppressed & ~request_merged);
  end

  assign choke_placed = request_placed[TYPE_CHOKE_ON] || request_placed[TYPE_CHOKE_OFF];
  assign error_placed = request_placed[TYPE_ERROR_ON] || request_placed[TYPE_ERROR_OFF];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      request_pending_q <= '0;
    end else if (run_start_i) begin
      request_pending_q <= '0;
    end else begin
      request_pending_q <= request_pending_d;
    end
  end

  // ANNOUNCEMENTS
  // A pending announcement withdrawn because the state went back counts as merged under its type.
  type_mask_t announce_merged;

  always_comb begin
    announce_merged = '0;
    if (choke_pending && !choke_placed && throttle_special_choke_i != choke_q) begin
      announce_merged[choke_q?TYPE_CHOKE_ON : TYPE_CHOKE_OFF] = 1'b1;
    end
    if (error_pending && !error_placed && throttle_special_error_i != error_q) begin
      announce_merged[error_q?TYPE_ERROR_ON : TYPE_ERROR_OFF] = 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      choke_q <= 1'b0;
      error_q <= 1'b0;
    end else begin
      choke_q <= throttle_special_choke_i;
      error_q <= throttle_special_error_i;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      choke_announced_q <= 1'b0;
      error_announced_q <= 1'b0;
    end else if (run_start_i) begin
      choke_announced_q <= 1'b0;
      error_announced_q <= 1'b0;
    end else begin
      if (choke_placed) begin
        choke_announced_q <= choke_q;
      end
      if (error_placed) begin
        error_announced_q <= error_q;
      end
    end
  end

  // STATISTICS
  type_mask_t merged_q;
  type_mask_t suppressed_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      merged_q     <= '0;
      suppressed_q <= '0;
    end else if (run_start_i) begin
      merged_q     <= '0;
      suppressed_q <= '0;
    end else begin
      merged_q     <= request_merged | announce_merged;
      suppressed_q <= request_suppressed;
    end
  end

  assign special_stats_merged_o     = merged_q;
  assign special_stats_suppressed_o = suppressed_q;

  // CALIBRATION IN FLIGHT
  // The claimed slot is registered before the subtraction, and the pulse time is kept one cycle
  // early so that the pulse leaves a flop. The sum slot + ~offset is slot - offset - 1.
  logic                         calib_claim_q;
  coarse_t                      calib_slot_q;
  logic    [CALIB_OFFSET_W-1:0] calib_offset_q;  // CALIB_OFFSET of the previous cycle
  logic    [CALIB_OFFSET_W-1:0] calib_claim_offset_q;
  coarse_t                      calib_pulse_time_q;
  logic                         calib_armed_q;
  logic                         calib_pulse_q;
  logic                         calib_pulse_due;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      calib_flight_q <= 1'b0;
    end else if (run_start_i) begin
      calib_flight_q <= 1'b0;
    end else if (sched_special_calib_claim_i) begin
      calib_flight_q <= 1'b1;
    end else if (!sched_special_calib_busy_i) begin
      calib_flight_q <= 1'b0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      calib_claim_q <= 1'b0;
    end else begin
      calib_claim_q <= sched_special_calib_claim_i && !run_start_i;
    end
  end

  // The scheduler sums the slot from the CALIB_OFFSET of the cycle before the claim, so the
  // pre-pulse keeps that value. A commit that switches the offset between the claim and the
  // subtraction would otherwise put the pulse time in the past.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      calib_offset_q <= '0;
    end else begin
      calib_offset_q <= cfg_calib_offset_i;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      calib_slot_q         <= '0;
      calib_claim_offset_q <= '0;
    end else if (sched_special_calib_claim_i) begin
      calib_slot_q         <= sched_special_calib_slot_i;
      calib_claim_offset_q <= calib_offset_q;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      calib_pulse_time_q <= '0;
    end else if (calib_claim_q) begin
      calib_pulse_time_q <= calib_slot_q + ~COARSE_W'(calib_claim_offset_q);
    end
  end

  assign calib_pulse_due = calib_armed_q && now_i == calib_pulse_time_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      calib_armed_q <= 1'b0;
      calib_pulse_q <= 1'b0;
    end else if (run_start_i) begin
      calib_armed_q <= 1'b0;
      calib_pulse_q <= 1'b0;
    end else begin
      calib_armed_q <= calib_claim_q || (calib_armed_q && !calib_pulse_due);
      calib_pulse_q <= calib_pulse_due;
    end
  end

  assign calib_pulse_o = calib_pulse_q;

endmodule
