// APB4 register port, shadow and active settings, run control and the coarse counter.
module sgt_ctrl
  import sgt_pkg::*;
  import sgt_ctrl_pkg::*;
#(
    parameter int unsigned NUM_SOURCES = 16,
    parameter logic        LOCAL_BUILD = 1'b0
) (
    input  logic                             clk_i,
    input  logic                             rst_ni,
    input  logic                             run_start_i,
    // APB4
    input  logic                             psel_i,
    input  logic                             penable_i,
    input  logic                             pwrite_i,
    input  logic        [              15:0] paddr_i,
    input  logic        [              31:0] pwdata_i,
    input  logic        [               3:0] pstrb_i,
    output logic        [              31:0] prdata_o,
    output logic                             pready_o,
    output logic                             pslverr_o,
    // run control and time
    output logic                             ctrl_run_start_o,
    output coarse_t                          ctrl_now_o,
    output coarse_t                          ctrl_now_next_o,
    // static settings
    output coarse_t                          cfg_preset_o,
    output logic        [      SOURCE_W-1:0] cfg_ref_source_o,
    output logic        [      CYCLES_W-1:0] cfg_arrival_window_o,
    output logic        [      CYCLES_W-1:0] cfg_link_timeout_o,
    output logic        [     LINK_ID_W-1:0] cfg_tx_source_id_o,
    output logic signed [      OFFSET_W-1:0] cfg_offset_o                 [   NUM_SOURCES],
    // active decision settings
    output logic                             cfg_trigger_enable_o,
    output logic        [   NUM_SOURCES-1:0] cfg_enable_o,
    output logic        [       COUNT_W-1:0] cfg_mult_o                   [   NUM_SOURCES],
    output logic        [  HALF_WIDTH_W-1:0] cfg_half_width_o             [   NUM_SOURCES],
    output logic        [  HALF_WIDTH_W-1:0] cfg_half_width_max_o         [   NUM_SOURCES],
    output logic        [     PAYLOAD_W-1:0] cfg_thresh0_o                [   NUM_SOURCES],
    output logic        [     PAYLOAD_W-1:0] cfg_thresh1_o                [   NUM_SOURCES],
    output logic        [      CYCLES_W-1:0] cfg_late_timeout_o           [   NUM_SOURCES],
    output logic        [NUM_CONDITIONS-1:0] cfg_cond_enable_o,
    output logic        [    PRESCALE_W-1:0] cfg_prescale_o               [NUM_CONDITIONS],
    output logic        [NUM_CONDITIONS-1:0] cfg_prescale_clear_o,
    output logic        [   2*NUM_FLAGS-1:0] cfg_codes_o                  [NUM_CONDITIONS],
    output logic        [     LATENCY_W-1:0] cfg_latency_o,
    output logic        [     SPACING_W-1:0] cfg_spacing_o,
    output logic        [   RECORD_ADDR_W:0] cfg_high_mark_o,
    output logic        [   RECORD_ADDR_W:0] cfg_low_mark_o,
    // active throttle and special settings
    output logic        [   MAX_SOURCES-1:0] cfg_choke_enable_o,
    output logic        [   MAX_SOURCES-1:0] cfg_error_enable_o,
    output logic        [      PERIOD_W-1:0] cfg_autochoke_period_o,
    output logic        [        MARK_W-1:0] cfg_autochoke_high_o,
    output logic        [        MARK_W-1:0] cfg_autochoke_low_o,
    output logic                             cfg_lock_enable_o,
    output logic        [   EMU_DEPTH_W-1:0] cfg_emu_depth_o              [ NUM_EMULATORS],
    output logic        [ EMU_READOUT_W-1:0] cfg_emu_readout_o            [ NUM_EMULATORS],
    output logic        [      PERIOD_W-1:0] cfg_periodic_period_o        [  NUM_PERIODIC],
    output logic        [              31:0] cfg_periodic_start_o         [  NUM_PERIODIC],
    output logic        [              31:0] cfg_periodic_stop_o          [  NUM_PERIODIC],
    output logic        [              31:0] cfg_random_threshold_o,
    output logic        [CALIB_OFFSET_W-1:0] cfg_calib_offset_o,
    output logic        [      PERIOD_W-1:0] cfg_calib_period_o,
    output logic                             cfg_spill_mode_o,
    output logic        [              31:0] cfg_spill_period_o,
    output logic        [              31:0] cfg_spill_length_o,
    output logic        [      PERIOD_W-1:0] cfg_scaler_period_o,
    // commands
    output logic                             ctrl_lock_release_o,
    output logic                             ctrl_calibrate_o,
    output logic                             ctrl_scaler_o,
    // spill
    input  logic                             special_ctrl_spill_start_i,
    input  logic                             special_ctrl_spill_stop_i,
    input  logic                             special_ctrl_spill_active_i,
    // decision switch at the spill boundary
    output logic                             ctrl_merge_boundary_valid_o,
    output sgt_time_t                        ctrl_merge_boundary_time_o,
    input  logic                             merge_ctrl_boundary_reached_i,
    input  logic                             merge_ctrl_start_i,
    // statistics bank
    input  logic                             stats_ctrl_bank_ready_i,
    input  logic                             stats_ctrl_bank_overwritten_i,
    output logic                             ctrl_stats_read_o,
    output logic                             ctrl_stats_spill_stop_o,
    // status
    input  logic        [   NUM_SOURCES-1:0] status_late_i,
    input  logic        [   NUM_SOURCES-1:0] status_link_down_i,
    input  logic        [   NUM_SOURCES-1:0] status_watermark_valid_i,
    input  logic        [   NUM_SOURCES-1:0] status_gap_open_i,
    input  logic        [     FIFO_ADDR_W:0] status_level_i               [   NUM_SOURCES],
    // counter read port
    output logic        [              15:0] ctrl_stats_addr_o,
    input  logic        [              31:0] stats_ctrl_data_i,
    input  logic                             stats_ctrl_hit_i
);

  // ADDRESS MAP
  localparam logic [31:0] ID_VALUE = 32'h5347_5401;
  localparam logic [15:0] ADDR_ID = 16'h000;
  localparam logic [15:0] ADDR_BUILD = 16'h004;
  localparam logic [15:0] ADDR_CONTROL = 16'h008;
  localparam logic [15:0] ADDR_COMMAND = 16'h00C;
  localparam logic [15:0] ADDR_STATUS = 16'h010;
  localparam logic [15:0] ADDR_NOW_LO = 16'h014;
  localparam logic [15:0] ADDR_NOW_HI = 16'h018;
  localparam logic [15:0] ADDR_PRESET_LO = 16'h020;
  localparam logic [15:0] ADDR_PRESET_HI = 16'h024;
  localparam logic [15:0] ADDR_REF_SOURCE = 16'h028;
  localparam logic [15:0] ADDR_ARRIVAL_WINDOW = 16'h02C;
  localparam logic [15:0] ADDR_LINK_TIMEOUT = 16'h030;
  localparam logic [15:0] ADDR_TX_SOURCE_ID = 16'h034;
  localparam logic [15:0] ADDR_LATENCY = 16'h040;
  localparam logic [15:0] ADDR_SPACING = 16'h044;
  localparam logic [15:0] ADDR_RECORD_MARKS = 16'h048;
  localparam logic [15:0] SOURCE_BASE = 16'h100;
  localparam logic [15:0] COND_BASE = 16'h200;
  localparam logic [15:0] STATUS_BASE = 16'h800;
  localparam logic [15:0] COUNTER_BASE = 16'h1000;
  localparam logic [15:0] COUNTER_END = 16'h2000;
  localparam logic [15:0] BANK_BASE = 16'h3000;
  localparam logic [15:0] BANK_END = 16'h4000;
  localparam int unsigned DECISION_DEPTH = 4;  // merge start to admission

  localparam int unsigned SOURCE_INDEX_W = $clog2(NUM_SOURCES);
  localparam logic [CYCLES_W-1:0] ARRIVAL_WINDOW_RESET = 24'd16384;
  localparam logic [CYCLES_W-1:0] LINK_TIMEOUT_RESET = 24'd4096;
  localparam logic [CYCLES_W-1:0] LATE_TIMEOUT_MIN = 24'd192;
  localparam logic [RECORD_ADDR_W:0] HIGH_MARK_RESET = 14'd6144;
  localparam logic [RECORD_ADDR_W:0] LOW_MARK_RESET = 14'd4096;
  localparam logic signed [OFFSET_W-1:0] OFFSET_HIGH = 24'sd2457600;
  localparam logic signed [OFFSET_W-1:0] OFFSET_LOW = -24'sd2457600;

  // SETTING TYPES
  typedef struct packed {
    logic [LATENCY_W-1:0]   latency;
    logic [SPACING_W-1:0]   spacing;
    logic [RECORD_ADDR_W:0] high_mark;
    logic [RECORD_ADDR_W:0] low_mark;
  } global_cfg_t;

  localparam global_cfg_t GLOBAL_CFG_RESET = '{
      latency: 14'(LATENCY_MIN),
      spacing: 8'(SPACING_DEFAULT),
      high_mark: HIGH_MARK_RESET,
      low_mark: LOW_MARK_RESET
  };

  typedef enum logic [1:0] {
    APB_IDLE,
    APB_DECODE,
    APB_RESPOND
  } apb_state_e;

  // STATE
  apb_state_e                       apb_state_q;
  logic        [              15:0] apb_addr_q;
  logic        [              31:0] apb_wdata_q;
  logic                             apb_write_q;
  logic                             apb_strobe_ok_q;
  logic        [              31:0] apb_rdata_q;
  logic                             apb_error_q;
  logic                             apb_from_stats_q;

  logic                             run_q;
  logic                             trigger_enable_q;
  logic                             commit_pending_q;
  logic                             run_start_q;
  coarse_t                          now_q;
  coarse_t                          now_next;
  logic        [               7:0] now_high_q;

  logic        [      COARSE_W-1:0] preset_q;
  logic        [      SOURCE_W-1:0] ref_source_q;
  logic        [      CYCLES_W-1:0] arrival_window_q;
  logic        [      CYCLES_W-1:0] link_timeout_q;
  logic        [     LINK_ID_W-1:0] tx_source_id_q;

  global_cfg_t                      global_shadow_q;
  global_cfg_t                      global_active_q;

  // DECODE
  logic                             access_start;
  logic                             decode_write;
  logic                             decode_error;
  logic        [              31:0] decode_rdata;
  logic                             decode_stats;
  logic                             commit_now;
  logic                             command_run_start;
  // Offsets are word aligned and their upper bits are range-checked on the full address.
  /* verilator lint_off UNUSEDSIGNAL */
  logic        [              15:0] source_offset;
  logic        [              15:0] cond_offset;
  logic        [              15:0] status_offset;
  /* verilator lint_on UNUSEDSIGNAL */
  logic        [SOURCE_INDEX_W-1:0] source_index;
  logic        [               3:0] cond_index;
  logic        [               2:0] cond_word;
  logic                             is_source;
  logic                             is_cond;
  logic                             is_status;
  logic                             is_counter;
  logic signed [      OFFSET_W-1:0] wdata_offset;
  logic        [       COUNT_W-1:0] wdata_mult;
  logic        [  HALF_WIDTH_W-1:0] wdata_half_width;

  logic                             apply_all;
  logic                             realtime_apply;
  logic                             decision_apply;
  logic                             boundary_start;
  logic                             boundary_window;
  logic                             decision_busy;
  logic                             run_stop;
  logic                             boundary_valid_q;
  coarse_t                          boundary_time_q;
  logic        [DECISION_DEPTH-1:0] start_history_q;
  logic                             command_lock_release;
  logic                             command_calibrate;
  logic                             command_scaler;
  logic                             lock_release_q;
  logic                             calibrate_q;
  logic                             scaler_q;
  logic                             lock_release_act_q;
  logic                             calibrate_act_q;
  logic                             scaler_act_q;

  logic                             rt_hit;
  logic                             rt_range_error;
  logic        [              31:0] rt_rdata;
  logic                             rt_write;

  logic        [              31:0] source_rdata;
  logic        [              31:0] cond_rdata;
  logic                             source_write;
  logic                             cond_write;

  assign access_start = (apb_state_q == APB_IDLE) && psel_i && penable_i;
  assign decode_write = (apb_state_q == APB_DECODE) && apb_write_q;

  assign source_offset = apb_addr_q - SOURCE_BASE;
  assign cond_offset = apb_addr_q - COND_BASE;
  assign status_offset = apb_addr_q - STATUS_BASE;
  assign source_index = source_offset[4+:SOURCE_INDEX_W];
  assign cond_index = cond_offset[8:5];
  assign cond_word = cond_offset[4:2];
  assign is_source = apb_addr_q >= SOURCE_BASE && apb_addr_q < SOURCE_BASE + 16'(16 * NUM_SOURCES);
  assign is_cond = apb_addr_q >= COND_BASE && apb_addr_q < COND_BASE + 16'h200 && cond_word < 3'd6;
  assign is_status = apb_addr_q >= STATUS_BASE && apb_addr_q < STATUS_BASE + 16'(4 * NUM_SOURCES);
  assign is_counter = (apb_addr_q >= COUNTER_BASE && apb_addr_q < COUNTER_END) ||
      (apb_addr_q >= BANK_BASE && apb_addr_q < BANK_END);
  assign wdata_offset = apb_wdata_q[OFFSET_W-1:0];
  assign wdata_mult = apb_wdata_q[7:4];
  assign wdata_half_width = apb_wdata_q[25:16];

  // Read data, access errors and command decode of the registered access.
  always_comb begin
    decode_rdata = '0;
    decode_error = 1'b0;
    decode_stats = 1'b0;
    commit_now = 1'b0;
    command_run_start = 1'b0;
    command_lock_release = 1'b0;
    command_calibrate = 1'b0;
    command_scaler = 1'b0;

    if (apb_addr_q[1:0] != 2'b00 || (apb_write_q && !apb_strobe_ok_q)) begin
      decode_error = 1'b1;
    end else if (is_counter) begin
      decode_stats = 1'b1;
      decode_error = apb_write_q;
    end else if (is_source) begin
      decode_rdata = source_rdata;
      unique case (source_offset[3:2])
        2'd0: begin
          decode_error = apb_write_q && (run_q || wdata_offset > OFFSET_HIGH ||
                                         wdata_offset < OFFSET_LOW);
        end
        2'd1: begin
          decode_error = apb_write_q && (boundary_window || wdata_mult == '0 ||
                                         wdata_mult > 4'(WINDOW_DEPTH) ||
                                         wdata_half_width > 10'(HALF_WIDTH_MAX));
        end
        2'd2: decode_error = apb_write_q && boundary_window;
        default: begin
          decode_error = apb_write_q && (boundary_window ||
                                         apb_wdata_q[CYCLES_W-1:0] < LATE_TIMEOUT_MIN);
        end
      endcase
    end else if (is_cond) begin
      decode_rdata = cond_rdata;
      decode_error = apb_write_q && boundary_window;
    end else if (rt_hit) begin
      decode_rdata = rt_rdata;
      decode_error = apb_write_q && (boundary_window || rt_range_error);
    end else if (is_status) begin
      decode_error = apb_write_q;
      decode_rdata = {
        5'd0,
        status_level_i[status_offset[2+:SOURCE_INDEX_W]],
        12'd0,
        status_gap_open_i[status_offset[2+:SOURCE_INDEX_W]],
        status_watermark_valid_i[status_offset[2+:SOURCE_INDEX_W]],
        status_link_down_i[status_offset[2+:SOURCE_INDEX_W]],
        status_late_i[status_offset[2+:SOURCE_INDEX_W]]
      };
    end else begin
      unique case (apb_addr_q)
        ADDR_ID: begin
          decode_rdata = ID_VALUE;
          decode_error = apb_write_q;
        end
        ADDR_BUILD: begin
          decode_rdata = {23'd0, LOCAL_BUILD, 8'(NUM_SOURCES)};
          decode_error = apb_write_q;
        end
        ADDR_CONTROL: decode_rdata = {30'd0, trigger_enable_q, run_q};
        ADDR_COMMAND: begin
          commit_now = apb_write_q && apb_wdata_q[0];
          command_run_start = apb_write_q && apb_wdata_q[1];
          command_lock_release = apb_write_q && apb_wdata_q[2];
          command_calibrate = apb_write_q && apb_wdata_q[3];
          command_scaler = apb_write_q && apb_wdata_q[4];
        end
        ADDR_STATUS: begin
          decode_rdata = {
            27'd0,
            stats_ctrl_bank_overwritten_i,
            stats_ctrl_bank_ready_i,
            special_ctrl_spill_active_i,
            commit_pending_q || boundary_valid_q,
            run_q
          };
          decode_error = apb_write_q;
        end
        ADDR_NOW_LO: begin
          decode_rdata = now_q[31:0];
          decode_error = apb_write_q;
        end
        ADDR_NOW_HI: begin
          decode_rdata = {24'd0, now_high_q};
          decode_error = apb_write_q;
        end
        ADDR_PRESET_LO: begin
          decode_rdata = preset_q[31:0];
          decode_error = apb_write_q && run_q;
        end
        ADDR_PRESET_HI: begin
          decode_rdata = {24'd0, preset_q[39:32]};
          decode_error = apb_write_q && run_q;
        end
        ADDR_REF_SOURCE: begin
          decode_rdata = 32'(ref_source_q);
          decode_error = apb_write_q && (run_q || apb_wdata_q[31:0] >= NUM_SOURCES);
        end
        ADDR_ARRIVAL_WINDOW: begin
          decode_rdata = 32'(arrival_window_q);
          decode_error = apb_write_q && run_q;
        end
        ADDR_LINK_TIMEOUT: begin
          decode_rdata = 32'(link_timeout_q);
          decode_error = apb_write_q && run_q;
        end
        ADDR_TX_SOURCE_ID: begin
          decode_rdata = 32'(tx_source_id_q);
          decode_error = apb_write_q && run_q;
        end
        ADDR_LATENCY: begin
          decode_rdata = 32'(global_shadow_q.latency);
          decode_error = LOCAL_BUILD || (apb_write_q && (boundary_window ||
                                                        apb_wdata_q < LATENCY_MIN ||
                                                        apb_wdata_q > LATENCY_MAX));
        end
        ADDR_SPACING: begin
          decode_rdata = 32'(global_shadow_q.spacing);
          decode_error = LOCAL_BUILD || (apb_write_q && (boundary_window ||
                                                        apb_wdata_q < SPACING_MIN ||
                                                        apb_wdata_q > 32'd255));
        end
        ADDR_RECORD_MARKS: begin
          decode_rdata = {2'd0, global_shadow_q.low_mark, 2'd0, global_shadow_q.high_mark};
          decode_error = LOCAL_BUILD || (apb_write_q && (boundary_window ||
                                         32'(apb_wdata_q[13:0]) > RECORD_DEPTH ||
                                         32'(apb_wdata_q[29:16]) > RECORD_DEPTH));
        end
        default: decode_error = 1'b1;
      endcase
    end
  end

  // APB PROTOCOL
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      apb_state_q <= APB_IDLE;
      apb_addr_q <= '0;
      apb_wdata_q <= '0;
      apb_write_q <= 1'b0;
      apb_strobe_ok_q <= 1'b0;
      apb_rdata_q <= '0;
      apb_error_q <= 1'b0;
      apb_from_stats_q <= 1'b0;
    end else begin
      unique case (apb_state_q)
        APB_IDLE: begin
          if (access_start) begin
            apb_state_q <= APB_DECODE;
            apb_addr_q <= paddr_i;
            apb_wdata_q <= pwdata_i;
            apb_write_q <= pwrite_i;
            apb_strobe_ok_q <= pstrb_i == 4'hF;
          end
        end
        APB_DECODE: begin
          apb_state_q <= APB_RESPOND;
          apb_rdata_q <= decode_rdata;
          apb_from_stats_q <= decode_stats;
          apb_error_q <= decode_error;
        end
        default: begin
          apb_state_q <= APB_IDLE;
        end
      endcase
    end
  end

  // The counter block registers its read, so its data and hit arrive in the response cycle.
  assign ctrl_stats_addr_o = apb_addr_q;
  assign ctrl_stats_read_o = (apb_state_q == APB_DECODE) && !apb_write_q && decode_stats &&
      !decode_error;
  assign pready_o = apb_state_q == APB_RESPOND;
  assign pslverr_o = pready_o && (apb_error_q || (apb_from_stats_q && !stats_ctrl_hit_i));
  assign prdata_o = !pready_o ? '0 : (apb_from_stats_q ? stats_ctrl_data_i : apb_rdata_q);

  // RUN CONTROL AND TIME
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      run_q <= 1'b0;
      trigger_enable_q <= 1'b0;
      run_start_q <= 1'b0;
      lock_release_q <= 1'b0;
      calibrate_q <= 1'b0;
      scaler_q <= 1'b0;
      lock_release_act_q <= 1'b0;
      calibrate_act_q <= 1'b0;
      scaler_act_q <= 1'b0;
      now_q <= '0;
      now_high_q <= '0;
    end else begin
      run_start_q <= run_start_i || (decode_write && !decode_error && command_run_start);
      lock_release_q <= decode_write && !decode_error && command_lock_release;
      calibrate_q <= decode_write && !decode_error && command_calibrate;
      scaler_q <= decode_write && !decode_error && command_scaler;
      lock_release_act_q <= lock_release_q;
      calibrate_act_q <= calibrate_q;
      scaler_act_q <= scaler_q;
      now_q <= now_next;
      if (decode_write && !decode_error && apb_addr_q == ADDR_CONTROL) begin
        run_q <= apb_wdata_q[0];
        trigger_enable_q <= apb_wdata_q[1];
      end
      if (apb_state_q == APB_DECODE && !apb_write_q && apb_addr_q == ADDR_NOW_LO) begin
        now_high_q <= now_q[39:32];
      end
    end
  end

  // STATIC SETTINGS
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      preset_q <= '0;
      ref_source_q <= '0;
      arrival_window_q <= ARRIVAL_WINDOW_RESET;
      link_timeout_q <= LINK_TIMEOUT_RESET;
      tx_source_id_q <= '0;
    end else if (decode_write && !decode_error) begin
      unique case (apb_addr_q)
        ADDR_PRESET_LO: preset_q[31:0] <= apb_wdata_q;
        ADDR_PRESET_HI: preset_q[39:32] <= apb_wdata_q[7:0];
        ADDR_REF_SOURCE: ref_source_q <= apb_wdata_q[SOURCE_W-1:0];
        ADDR_ARRIVAL_WINDOW: arrival_window_q <= apb_wdata_q[CYCLES_W-1:0];
        ADDR_LINK_TIMEOUT: link_timeout_q <= apb_wdata_q[CYCLES_W-1:0];
        ADDR_TX_SOURCE_ID: tx_source_id_q <= apb_wdata_q[LINK_ID_W-1:0];
        default: ;
      endcase
    end
  end

  // SOURCE AND CONDITION SETTINGS
  assign source_write = decode_write && !decode_error && is_source;
  assign cond_write   = decode_write && !decode_error && is_cond;

  sgt_ctrl_decision #(
      .NUM_SOURCES(NUM_SOURCES)
  ) u_decision (
      .clk_i                  (clk_i),
      .rst_ni                 (rst_ni),
      .decision_source_index_i(source_index),
      .decision_source_word_i (source_offset[3:2]),
      .decision_cond_index_i  (cond_index),
      .decision_cond_word_i   (cond_word),
      .decision_wdata_i       (apb_wdata_q),
      .decision_source_write_i(source_write),
      .decision_cond_write_i  (cond_write),
      .decision_apply_i       (decision_apply),
      .decision_source_rdata_o(source_rdata),
      .decision_cond_rdata_o  (cond_rdata),
      .cfg_offset_o           (cfg_offset_o),
      .cfg_enable_o           (cfg_enable_o),
      .cfg_mult_o             (cfg_mult_o),
      .cfg_half_width_o       (cfg_half_width_o),
      .cfg_half_width_max_o   (cfg_half_width_max_o),
      .cfg_thresh0_o          (cfg_thresh0_o),
      .cfg_thresh1_o          (cfg_thresh1_o),
      .cfg_late_timeout_o     (cfg_late_timeout_o),
      .cfg_cond_enable_o      (cfg_cond_enable_o),
      .cfg_prescale_o         (cfg_prescale_o),
      .cfg_prescale_clear_o   (cfg_prescale_clear_o),
      .cfg_codes_o            (cfg_codes_o)
  );

  // COMMIT AND SPILL BOUNDARY
  // A commit while stopped, or a run stop that finds a commit unfinished, applies every set at
  // once. While running, the spill start applies the real-time set and opens the boundary, and
  // the decision set follows once the merge holds the first reference at or after the boundary
  // and every earlier reference has left the decision pipeline. A spill start in the run-start
  // cycle belongs to the ended run, so it opens no boundary and the commit waits for the next one.
  assign run_stop = decode_write && !decode_error && apb_addr_q == ADDR_CONTROL && !apb_wdata_q[0];
  assign apply_all = (commit_now && !decode_error && !run_q) ||
      (run_stop && (commit_pending_q || boundary_valid_q));
  assign boundary_start = special_ctrl_spill_start_i && commit_pending_q && run_q && !run_start_q;
  assign boundary_window = boundary_valid_q || boundary_start;
  assign decision_busy = merge_ctrl_start_i || (|start_history_q);
  assign realtime_apply = apply_all || boundary_start;
  assign decision_apply = apply_all || (boundary_valid_q && (run_start_q ||
      (merge_ctrl_boundary_reached_i && !decision_busy)));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      commit_pending_q <= 1'b0;
      boundary_valid_q <= 1'b0;
      boundary_time_q  <= '0;
      start_history_q  <= '0;
    end else begin
      start_history_q <= {start_history_q[DECISION_DEPTH-2:0], merge_ctrl_start_i};
      if (apply_all || boundary_start) begin
        commit_pending_q <= 1'b0;
      end else if (commit_now && !decode_error && run_q && !boundary_valid_q) begin
        commit_pending_q <= 1'b1;
      end
      if (decision_apply) begin
        boundary_valid_q <= 1'b0;
      end else if (boundary_start) begin
        boundary_valid_q <= 1'b1;
      end
      if (boundary_start) begin
        boundary_time_q <= now_q;
      end
    end
  end

  // GLOBAL DECISION SETTINGS
  // The Local build has no scheduler or record builder, so it keeps no latency, spacing or marks.
  if (!LOCAL_BUILD) begin : g_global_decision
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        global_shadow_q <= GLOBAL_CFG_RESET;
        global_active_q <= GLOBAL_CFG_RESET;
      end else begin
        if (decode_write && !decode_error) begin
          unique case (apb_addr_q)
            ADDR_LATENCY: global_shadow_q.latency <= apb_wdata_q[LATENCY_W-1:0];
            ADDR_SPACING: global_shadow_q.spacing <= apb_wdata_q[SPACING_W-1:0];
            ADDR_RECORD_MARKS: begin
              global_shadow_q.high_mark <= apb_wdata_q[RECORD_ADDR_W:0];
              global_shadow_q.low_mark  <= apb_wdata_q[16+:RECORD_ADDR_W+1];
            end
            default: ;
          endcase
        end
        if (decision_apply) begin
          global_active_q.latency <= global_shadow_q.latency;
          global_active_q.spacing <= global_shadow_q.spacing;
        end
        if (realtime_apply) begin
          global_active_q.high_mark <= global_shadow_q.high_mark;
          global_active_q.low_mark  <= global_shadow_q.low_mark;
        end
      end
    end
  end else begin : g_global_reset
    assign global_shadow_q = GLOBAL_CFG_RESET;
    assign global_active_q = GLOBAL_CFG_RESET;
  end

  // THROTTLE AND SPECIAL SETTINGS
  assign rt_write = decode_write && !decode_error && rt_hit;

  sgt_ctrl_rt #(
      .LOCAL_BUILD(LOCAL_BUILD)
  ) u_rt (
      .clk_i                 (clk_i),
      .rst_ni                (rst_ni),
      .rt_addr_i             (apb_addr_q),
      .rt_wdata_i            (apb_wdata_q),
      .rt_write_i            (rt_write),
      .rt_apply_i            (realtime_apply),
      .rt_hit_o              (rt_hit),
      .rt_range_error_o      (rt_range_error),
      .rt_rdata_o            (rt_rdata),
      .cfg_choke_enable_o    (cfg_choke_enable_o),
      .cfg_error_enable_o    (cfg_error_enable_o),
      .cfg_autochoke_period_o(cfg_autochoke_period_o),
      .cfg_autochoke_high_o  (cfg_autochoke_high_o),
      .cfg_autochoke_low_o   (cfg_autochoke_low_o),
      .cfg_lock_enable_o     (cfg_lock_enable_o),
      .cfg_emu_depth_o       (cfg_emu_depth_o),
      .cfg_emu_readout_o     (cfg_emu_readout_o),
      .cfg_periodic_period_o (cfg_periodic_period_o),
      .cfg_periodic_start_o  (cfg_periodic_start_o),
      .cfg_periodic_stop_o   (cfg_periodic_stop_o),
      .cfg_random_threshold_o(cfg_random_threshold_o),
      .cfg_calib_offset_o    (cfg_calib_offset_o),
      .cfg_calib_period_o    (cfg_calib_period_o),
      .cfg_spill_mode_o      (cfg_spill_mode_o),
      .cfg_spill_period_o    (cfg_spill_period_o),
      .cfg_spill_length_o    (cfg_spill_length_o),
      .cfg_scaler_period_o   (cfg_scaler_period_o)
  );

  // OUTPUTS
  // The command bits act in the cycle after the response, one cycle behind the access's last cycle.
  assign ctrl_lock_release_o = lock_release_act_q;
  assign ctrl_calibrate_o = calibrate_act_q;
  assign ctrl_scaler_o = scaler_act_q;
  assign ctrl_run_start_o = run_start_q;
  assign ctrl_stats_spill_stop_o = special_ctrl_spill_stop_i && run_q;
  assign ctrl_merge_boundary_valid_o = boundary_valid_q;
  // While no boundary is open the merge is sent the time of the next cycle, which is the boundary
  // time should the spill start in that cycle. The merge compares against its registered copy a
  // cycle ahead of use, so it needs the boundary time two cycles before the boundary opens.
  assign ctrl_merge_boundary_time_o = coarse_to_time(
      boundary_valid_q ? boundary_time_q : (boundary_start ? now_q : now_next)
  );
  assign now_next = run_start_q ? preset_q : now_q + 1'b1;
  assign ctrl_now_o = now_q;
  assign ctrl_now_next_o = now_next;
  assign cfg_preset_o = preset_q;
  assign cfg_ref_source_o = ref_source_q;
  assign cfg_arrival_window_o = arrival_window_q;
  assign cfg_link_timeout_o = link_timeout_q;
  assign cfg_tx_source_id_o = tx_source_id_q;
  assign cfg_trigger_enable_o = run_q && trigger_enable_q;
  assign cfg_latency_o = global_active_q.latency;
  assign cfg_spacing_o = global_active_q.spacing;
  assign cfg_high_mark_o = global_active_q.high_mark;
  assign cfg_low_mark_o = global_active_q.low_mark;

endmodule
