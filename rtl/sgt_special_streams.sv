// Periodic, random and period-driven request sources of the special trigger generator.
module sgt_special_streams
  import sgt_ctrl_pkg::*;
  import sgt_special_pkg::*;
(
    input  logic                    clk_i,
    input  logic                    rst_ni,
    input  logic                    run_start_i,
    input  logic                    spill_start_i,
    input  logic                    spill_active_i,
    input  logic [    PERIOD_W-1:0] cfg_periodic_period_i  [NUM_PERIODIC],
    input  logic [SPILL_TIME_W-1:0] cfg_periodic_start_i   [NUM_PERIODIC],
    input  logic [SPILL_TIME_W-1:0] cfg_periodic_stop_i    [NUM_PERIODIC],
    input  logic [    RANDOM_W-1:0] cfg_random_threshold_i,
    input  logic [    PERIOD_W-1:0] cfg_calib_period_i,
    input  logic [    PERIOD_W-1:0] cfg_scaler_period_i,
    output logic [NUM_PERIODIC-1:0] streams_periodic_fire_o,
    output logic                    streams_random_fire_o,
    output logic                    streams_calib_fire_o,
    output logic                    streams_scaler_fire_o
);

  // PERIODIC STREAMS
  // The elapsed count is 0 in the cycle after the spill start pulse, and the stale count of the
  // pulse cycle itself must not fire. The first target is START and
  // each later one is the firing cycle plus PERIOD, read when the stream fires, so a commit applied
  // at the spill start is already in place.
  logic [NUM_PERIODIC-1:0] periodic_fire_q;

  for (genvar k = 0; k < NUM_PERIODIC; k++) begin : g_periodic
    logic [SPILL_TIME_W-1:0] periodic_elapsed_q;
    logic [  SPILL_TIME_W:0] periodic_next_q;  // carry set once past the 32-bit range
    logic                    periodic_first_q;
    logic [  SPILL_TIME_W:0] periodic_target;
    logic                    periodic_hit;

    assign periodic_target = periodic_first_q ? {1'b0, cfg_periodic_start_i[k]} : periodic_next_q;
    assign periodic_hit = spill_active_i && !spill_start_i && cfg_periodic_period_i[k] != '0 &&
        !periodic_target[SPILL_TIME_W] &&
        periodic_elapsed_q == periodic_target[SPILL_TIME_W-1:0] &&
        periodic_target[SPILL_TIME_W-1:0] < cfg_periodic_stop_i[k];

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        periodic_elapsed_q <= '0;
      end else if (run_start_i || spill_start_i) begin
        periodic_elapsed_q <= '0;
      end else if (spill_active_i) begin
        periodic_elapsed_q <= periodic_elapsed_q + SPILL_TIME_W'(1);
      end
    end

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        periodic_first_q <= 1'b1;
        periodic_next_q  <= '0;
      end else if (run_start_i || spill_start_i) begin
        periodic_first_q <= 1'b1;
        periodic_next_q  <= '0;
      end else if (periodic_hit) begin
        periodic_first_q <= 1'b0;
        periodic_next_q  <= {1'b0, periodic_elapsed_q} + (SPILL_TIME_W + 1)'(cfg_periodic_period_i[k]);
      end
    end

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        periodic_fire_q[k] <= 1'b0;
      end else begin
        periodic_fire_q[k] <= periodic_hit && !run_start_i;
      end
    end
  end

  assign streams_periodic_fire_o = periodic_fire_q;

  // RANDOM STREAM
  // The number compared is the state minus one, so the stream fires when the state is at most
  // RANDOM_THRESHOLD, and 0 disables it.
  logic [RANDOM_W-1:0] random_state_q;
  logic [RANDOM_W-1:0] random_state_next;
  logic                random_fire_q;

  always_comb begin
    random_state_next = random_state_q;
    for (int i = 0; i < RANDOM_STEPS; i++) begin
      random_state_next = (random_state_next >> 1) ^ (random_state_next[0] ? RANDOM_TAPS : '0);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      random_state_q <= RANDOM_SEED;
      random_fire_q  <= 1'b0;
    end else if (run_start_i) begin
      random_state_q <= RANDOM_SEED;
      random_fire_q  <= 1'b0;
    end else begin
      random_state_q <= random_state_next;
      random_fire_q  <= random_state_q <= cfg_random_threshold_i;
    end
  end

  assign streams_random_fire_o = random_fire_q;

  // PERIOD TICKS
  // A tick counter is 0 in the first cycle of the run and ticks every PERIOD cycles from there.
  logic [PERIOD_W-1:0] calib_count_q;
  logic [PERIOD_W-1:0] scaler_count_q;
  logic                calib_tick;
  logic                scaler_tick;
  logic                calib_fire_q;
  logic                scaler_fire_q;

  assign calib_tick  = cfg_calib_period_i != '0 && calib_count_q >= cfg_calib_period_i;
  assign scaler_tick = cfg_scaler_period_i != '0 && scaler_count_q >= cfg_scaler_period_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      calib_count_q <= '0;
    end else if (run_start_i || cfg_calib_period_i == '0) begin
      calib_count_q <= '0;
    end else if (calib_tick) begin
      calib_count_q <= PERIOD_W'(1);
    end else begin
      calib_count_q <= calib_count_q + PERIOD_W'(1);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      scaler_count_q <= '0;
    end else if (run_start_i || cfg_scaler_period_i == '0) begin
      scaler_count_q <= '0;
    end else if (scaler_tick) begin
      scaler_count_q <= PERIOD_W'(1);
    end else begin
      scaler_count_q <= scaler_count_q + PERIOD_W'(1);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      calib_fire_q  <= 1'b0;
      scaler_fire_q <= 1'b0;
    end else begin
      calib_fire_q  <= calib_tick && !run_start_i;
      scaler_fire_q <= scaler_tick && !run_start_i;
    end
  end

  assign streams_calib_fire_o  = calib_fire_q;
  assign streams_scaler_fire_o = scaler_fire_q;

endmodule
