// Throttle and special trigger registers with shadow and active copies.
module sgt_ctrl_rt
  import sgt_pkg::*;
  import sgt_ctrl_pkg::*;
#(
    parameter logic LOCAL_BUILD = 1'b0
) (
    input  logic                      clk_i,
    input  logic                      rst_ni,
    // register access from the APB decode
    input  logic [              15:0] rt_addr_i,
    input  logic [              31:0] rt_wdata_i,
    input  logic                      rt_write_i,
    input  logic                      rt_apply_i,
    output logic                      rt_hit_o,
    output logic                      rt_range_error_o,
    output logic [              31:0] rt_rdata_o,
    // active settings
    output logic [   MAX_SOURCES-1:0] cfg_choke_enable_o,
    output logic [   MAX_SOURCES-1:0] cfg_error_enable_o,
    output logic [      PERIOD_W-1:0] cfg_autochoke_period_o,
    output logic [        MARK_W-1:0] cfg_autochoke_high_o,
    output logic [        MARK_W-1:0] cfg_autochoke_low_o,
    output logic                      cfg_lock_enable_o,
    output logic [   EMU_DEPTH_W-1:0] cfg_emu_depth_o       [NUM_EMULATORS],
    output logic [ EMU_READOUT_W-1:0] cfg_emu_readout_o     [NUM_EMULATORS],
    output logic [      PERIOD_W-1:0] cfg_periodic_period_o [ NUM_PERIODIC],
    output logic [              31:0] cfg_periodic_start_o  [ NUM_PERIODIC],
    output logic [              31:0] cfg_periodic_stop_o   [ NUM_PERIODIC],
    output logic [              31:0] cfg_random_threshold_o,
    output logic [CALIB_OFFSET_W-1:0] cfg_calib_offset_o,
    output logic [      PERIOD_W-1:0] cfg_calib_period_o,
    output logic                      cfg_spill_mode_o,
    output logic [              31:0] cfg_spill_period_o,
    output logic [              31:0] cfg_spill_length_o,
    output logic [      PERIOD_W-1:0] cfg_scaler_period_o
);

  // ADDRESS MAP
  localparam logic [15:0] ADDR_CHOKE_ENABLE = 16'h400;
  localparam logic [15:0] ADDR_ERROR_ENABLE = 16'h404;
  localparam logic [15:0] ADDR_AUTOCHOKE_PERIOD = 16'h408;
  localparam logic [15:0] ADDR_AUTOCHOKE_MARKS = 16'h40C;
  localparam logic [15:0] ADDR_LOCK = 16'h410;
  localparam logic [15:0] EMU_BASE = 16'h420;
  localparam logic [15:0] PERIODIC_BASE = 16'h480;
  localparam logic [15:0] ADDR_RANDOM_THRESHOLD = 16'h4A0;
  localparam logic [15:0] ADDR_CALIB_OFFSET = 16'h4A4;
  localparam logic [15:0] ADDR_CALIB_PERIOD = 16'h4A8;
  localparam logic [15:0] ADDR_SPILL_MODE = 16'h4AC;
  localparam logic [15:0] ADDR_SPILL_PERIOD = 16'h4B0;
  localparam logic [15:0] ADDR_SPILL_LENGTH = 16'h4B4;
  localparam logic [15:0] ADDR_SCALER_PERIOD = 16'h4B8;

  localparam int unsigned EMU_INDEX_W = $clog2(NUM_EMULATORS);
  localparam int unsigned PERIODIC_INDEX_W = $clog2(NUM_PERIODIC);

  // SETTING TYPE
  typedef struct packed {
    logic [MAX_SOURCES-1:0]                      choke_enable;
    logic [MAX_SOURCES-1:0]                      error_enable;
    logic [PERIOD_W-1:0]                         autochoke_period;
    logic [MARK_W-1:0]                           autochoke_high;
    logic [MARK_W-1:0]                           autochoke_low;
    logic                                        lock_enable;
    logic [NUM_EMULATORS-1:0][EMU_DEPTH_W-1:0]   emu_depth;
    logic [NUM_EMULATORS-1:0][EMU_READOUT_W-1:0] emu_readout;
    logic [NUM_PERIODIC-1:0][PERIOD_W-1:0]       periodic_period;
    logic [NUM_PERIODIC-1:0][31:0]               periodic_start;
    logic [NUM_PERIODIC-1:0][31:0]               periodic_stop;
    logic [31:0]                                 random_threshold;
    logic [CALIB_OFFSET_W-1:0]                   calib_offset;
    logic [PERIOD_W-1:0]                         calib_period;
    logic [PERIOD_W-1:0]                         scaler_period;
  } rt_cfg_t;

  typedef struct packed {
    logic        mode;
    logic [31:0] period;
    logic [31:0] length;
  } spill_cfg_t;

  localparam rt_cfg_t RT_CFG_RESET = '{
      emu_readout: {NUM_EMULATORS{EMU_READOUT_W'(1)}},
      default: '0
  };

  rt_cfg_t                           rt_shadow_q;
  rt_cfg_t                           rt_active_q;
  spill_cfg_t                        spill_shadow_q;
  spill_cfg_t                        spill_active_q;

  // DECODE
  logic                              is_emu;
  logic                              is_periodic;
  logic       [     EMU_INDEX_W-1:0] emu_index;
  logic                              emu_readout_word;
  logic       [PERIODIC_INDEX_W-1:0] periodic_index;
  logic       [                 1:0] periodic_word;
  logic                              rt_write;
  logic                              spill_write;

  assign is_emu = rt_addr_i >= EMU_BASE && rt_addr_i < EMU_BASE + 16'(8 * NUM_EMULATORS);
  assign is_periodic = rt_addr_i >= PERIODIC_BASE && rt_addr_i < PERIODIC_BASE + 16'h20 &&
      rt_addr_i[3:2] != 2'd3;
  assign emu_index = rt_addr_i[3+:EMU_INDEX_W];
  assign emu_readout_word = rt_addr_i[2];
  assign periodic_index = rt_addr_i[4+:PERIODIC_INDEX_W];
  assign periodic_word = rt_addr_i[3:2];

  // Range checks look at the whole written word, so bits above a ranged field make it out of range.
  // The Local build keeps only the spill registers.
  always_comb begin
    rt_hit_o = 1'b1;
    rt_range_error_o = 1'b0;
    rt_rdata_o = '0;
    if (!LOCAL_BUILD && is_emu) begin
      if (emu_readout_word) begin
        rt_rdata_o = 32'(rt_shadow_q.emu_readout[emu_index]);
        rt_range_error_o = rt_wdata_i == '0 || rt_wdata_i > EMU_READOUT_MAX;
      end else begin
        rt_rdata_o = 32'(rt_shadow_q.emu_depth[emu_index]);
        rt_range_error_o = rt_wdata_i > EMU_DEPTH_MAX;
      end
    end else if (!LOCAL_BUILD && is_periodic) begin
      unique case (periodic_word)
        2'd0: rt_rdata_o = 32'(rt_shadow_q.periodic_period[periodic_index]);
        2'd1: rt_rdata_o = rt_shadow_q.periodic_start[periodic_index];
        default: rt_rdata_o = rt_shadow_q.periodic_stop[periodic_index];
      endcase
    end else if (rt_addr_i == ADDR_SPILL_MODE) begin
      rt_rdata_o = 32'(spill_shadow_q.mode);
    end else if (rt_addr_i == ADDR_SPILL_PERIOD) begin
      rt_rdata_o = spill_shadow_q.period;
    end else if (rt_addr_i == ADDR_SPILL_LENGTH) begin
      rt_rdata_o = spill_shadow_q.length;
    end else if (LOCAL_BUILD) begin
      rt_hit_o = 1'b0;
    end else begin
      unique case (rt_addr_i)
        ADDR_CHOKE_ENABLE: rt_rdata_o = 32'(rt_shadow_q.choke_enable);
        ADDR_ERROR_ENABLE: rt_rdata_o = 32'(rt_shadow_q.error_enable);
        ADDR_AUTOCHOKE_PERIOD: rt_rdata_o = 32'(rt_shadow_q.autochoke_period);
        ADDR_AUTOCHOKE_MARKS:
        rt_rdata_o = {16'd0, rt_shadow_q.autochoke_low, rt_shadow_q.autochoke_high};
        ADDR_LOCK: rt_rdata_o = 32'(rt_shadow_q.lock_enable);
        ADDR_RANDOM_THRESHOLD: rt_rdata_o = rt_shadow_q.random_threshold;
        ADDR_CALIB_OFFSET: begin
          rt_rdata_o = 32'(rt_shadow_q.calib_offset);
          rt_range_error_o = rt_wdata_i > CALIB_OFFSET_MAX;
        end
        ADDR_CALIB_PERIOD: rt_rdata_o = 32'(rt_shadow_q.calib_period);
        ADDR_SCALER_PERIOD: rt_rdata_o = 32'(rt_shadow_q.scaler_period);
        default: rt_hit_o = 1'b0;
      endcase
    end
  end

  // SPILL SETTINGS
  assign rt_write = rt_write_i && rt_hit_o && !rt_range_error_o;
  assign spill_write = rt_write && (rt_addr_i == ADDR_SPILL_MODE || rt_addr_i == ADDR_SPILL_PERIOD ||
      rt_addr_i == ADDR_SPILL_LENGTH);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      spill_shadow_q <= '0;
    end else if (spill_write) begin
      unique case (rt_addr_i)
        ADDR_SPILL_MODE: spill_shadow_q.mode <= rt_wdata_i[0];
        ADDR_SPILL_PERIOD: spill_shadow_q.period <= rt_wdata_i;
        default: spill_shadow_q.length <= rt_wdata_i;
      endcase
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      spill_active_q <= '0;
    end else if (rt_apply_i) begin
      spill_active_q <= spill_shadow_q;
    end
  end

  // THROTTLE AND SPECIAL SETTINGS
  if (!LOCAL_BUILD) begin : g_throttle_special
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        rt_shadow_q <= RT_CFG_RESET;
      end else if (rt_write && !spill_write) begin
        if (is_emu) begin
          if (emu_readout_word) begin
            rt_shadow_q.emu_readout[emu_index] <= rt_wdata_i[EMU_READOUT_W-1:0];
          end else begin
            rt_shadow_q.emu_depth[emu_index] <= rt_wdata_i[EMU_DEPTH_W-1:0];
          end
        end else if (is_periodic) begin
          unique case (periodic_word)
            2'd0: rt_shadow_q.periodic_period[periodic_index] <= rt_wdata_i[PERIOD_W-1:0];
            2'd1: rt_shadow_q.periodic_start[periodic_index] <= rt_wdata_i;
            default: rt_shadow_q.periodic_stop[periodic_index] <= rt_wdata_i;
          endcase
        end else begin
          unique case (rt_addr_i)
            ADDR_CHOKE_ENABLE: rt_shadow_q.choke_enable <= rt_wdata_i[MAX_SOURCES-1:0];
            ADDR_ERROR_ENABLE: rt_shadow_q.error_enable <= rt_wdata_i[MAX_SOURCES-1:0];
            ADDR_AUTOCHOKE_PERIOD: rt_shadow_q.autochoke_period <= rt_wdata_i[PERIOD_W-1:0];
            ADDR_AUTOCHOKE_MARKS: begin
              rt_shadow_q.autochoke_high <= rt_wdata_i[MARK_W-1:0];
              rt_shadow_q.autochoke_low  <= rt_wdata_i[MARK_W+:MARK_W];
            end
            ADDR_LOCK: rt_shadow_q.lock_enable <= rt_wdata_i[0];
            ADDR_RANDOM_THRESHOLD: rt_shadow_q.random_threshold <= rt_wdata_i;
            ADDR_CALIB_OFFSET: rt_shadow_q.calib_offset <= rt_wdata_i[CALIB_OFFSET_W-1:0];
            ADDR_CALIB_PERIOD: rt_shadow_q.calib_period <= rt_wdata_i[PERIOD_W-1:0];
            ADDR_SCALER_PERIOD: rt_shadow_q.scaler_period <= rt_wdata_i[PERIOD_W-1:0];
            default: ;
          endcase
        end
      end
    end

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        rt_active_q <= RT_CFG_RESET;
      end else if (rt_apply_i) begin
        rt_active_q <= rt_shadow_q;
      end
    end
  end else begin : g_reset_values
    assign rt_shadow_q = RT_CFG_RESET;
    assign rt_active_q = RT_CFG_RESET;
  end

  // OUTPUTS
  assign cfg_choke_enable_o = rt_active_q.choke_enable;
  assign cfg_error_enable_o = rt_active_q.error_enable;
  assign cfg_autochoke_period_o = rt_active_q.autochoke_period;
  assign cfg_autochoke_high_o = rt_active_q.autochoke_high;
  assign cfg_autochoke_low_o = rt_active_q.autochoke_low;
  assign cfg_lock_enable_o = rt_active_q.lock_enable;
  assign cfg_random_threshold_o = rt_active_q.random_threshold;
  assign cfg_calib_offset_o = rt_active_q.calib_offset;
  assign cfg_calib_period_o = rt_active_q.calib_period;
  assign cfg_spill_mode_o = spill_active_q.mode;
  assign cfg_spill_period_o = spill_active_q.period;
  assign cfg_spill_length_o = spill_active_q.length;
  assign cfg_scaler_period_o = rt_active_q.scaler_period;

  for (genvar k = 0; k < NUM_EMULATORS; k++) begin : g_emulator
    assign cfg_emu_depth_o[k]   = rt_active_q.emu_depth[k];
    assign cfg_emu_readout_o[k] = rt_active_q.emu_readout[k];
  end

  for (genvar p = 0; p < NUM_PERIODIC; p++) begin : g_periodic
    assign cfg_periodic_period_o[p] = rt_active_q.periodic_period[p];
    assign cfg_periodic_start_o[p]  = rt_active_q.periodic_start[p];
    assign cfg_periodic_stop_o[p]   = rt_active_q.periodic_stop[p];
  end

endmodule
