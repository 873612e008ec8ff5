// Spill state from the accelerator inputs or from the internal spill generator.
module sgt_special_spill
  import sgt_special_pkg::*;
(
    input  logic                    clk_i,
    input  logic                    rst_ni,
    input  logic                    run_start_i,
    input  logic                    spill_start_i,
    input  logic                    spill_stop_i,
    input  logic                    cfg_spill_mode_i,
    input  logic [SPILL_TIME_W-1:0] cfg_spill_period_i,
    input  logic [SPILL_TIME_W-1:0] cfg_spill_length_i,
    output logic                    spill_start_o,
    output logic                    spill_stop_o,
    output logic                    spill_active_o
);

  // INPUT SYNCHRONIZERS
  logic spill_start_sync;
  logic spill_stop_sync;
  logic spill_start_sync_q;
  logic spill_stop_sync_q;
  logic spill_input_start;
  logic spill_input_stop;

  sgt_sync #(
      .WIDTH(2)
  ) u_spill_sync (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .data_i({spill_start_i, spill_stop_i}),
      .data_o({spill_start_sync, spill_stop_sync})
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      spill_start_sync_q <= 1'b0;
      spill_stop_sync_q  <= 1'b0;
    end else begin
      spill_start_sync_q <= spill_start_sync;
      spill_stop_sync_q  <= spill_stop_sync;
    end
  end

  assign spill_input_start = spill_start_sync & ~spill_start_sync_q;
  assign spill_input_stop  = spill_stop_sync & ~spill_stop_sync_q;

  // INTERNAL GENERATOR
  // The position runs from 0 to SPILL_PERIOD - 1, and the spill is active while it is below
  // SPILL_LENGTH. The last position is taken from a register so that the wrap is one compare.
  logic [SPILL_TIME_W-1:0] spill_position_q;
  logic [SPILL_TIME_W-1:0] spill_last_q;
  logic                    spill_generator_on;
  logic                    spill_position_wrap;
  logic                    spill_internal_start;
  logic                    spill_internal_stop;

  assign spill_generator_on  = cfg_spill_mode_i && cfg_spill_period_i != '0;
  assign spill_position_wrap = spill_position_q >= spill_last_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      spill_last_q <= '0;
    end else begin
      spill_last_q <= cfg_spill_period_i - SPILL_TIME_W'(1);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      spill_position_q <= '0;
    end else if (run_start_i || !spill_generator_on || spill_position_wrap) begin
      spill_position_q <= '0;
    end else begin
      spill_position_q <= spill_position_q + SPILL_TIME_W'(1);
    end
  end

  assign spill_internal_start = spill_generator_on && cfg_spill_length_i != '0 &&
      spill_position_q == '0;
  assign spill_internal_stop = spill_generator_on && cfg_spill_length_i < cfg_spill_period_i &&
      spill_position_q == cfg_spill_length_i;

  // SPILL STATE
  // An edge that would not change the state is ignored, so of a start and a stop in one cycle the
  // one that changes the state is taken.
  logic spill_active_q;
  logic spill_start_q;
  logic spill_stop_q;
  logic spill_take_start;
  logic spill_take_stop;

  assign spill_take_start = !spill_active_q &&
      (cfg_spill_mode_i ? spill_internal_start : spill_input_start);
  assign spill_take_stop = spill_active_q &&
      (cfg_spill_mode_i ? spill_internal_stop : spill_input_stop);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      spill_active_q <= 1'b0;
      spill_start_q  <= 1'b0;
      spill_stop_q   <= 1'b0;
    end else if (run_start_i) begin
      spill_active_q <= 1'b0;
      spill_start_q  <= 1'b0;
      spill_stop_q   <= 1'b0;
    end else begin
      spill_active_q <= spill_take_start || (spill_active_q && !spill_take_stop);
      spill_start_q  <= spill_take_start;
      spill_stop_q   <= spill_take_stop;
    end
  end

  assign spill_start_o  = spill_start_q;
  assign spill_stop_o   = spill_stop_q;
  assign spill_active_o = spill_active_q;

endmodule
