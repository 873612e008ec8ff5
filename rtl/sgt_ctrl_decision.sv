// Source and condition decision settings with shadow and active copies.
module sgt_ctrl_decision
  import sgt_pkg::*;
#(
    parameter int unsigned NUM_SOURCES = 16,
    parameter int unsigned SOURCE_INDEX_W = $clog2(NUM_SOURCES)
) (
    input  logic                             clk_i,
    input  logic                             rst_ni,
    // register access from the APB decode
    input  logic        [SOURCE_INDEX_W-1:0] decision_source_index_i,
    input  logic        [               1:0] decision_source_word_i,
    input  logic        [               3:0] decision_cond_index_i,
    input  logic        [               2:0] decision_cond_word_i,
    input  logic        [              31:0] decision_wdata_i,
    input  logic                             decision_source_write_i,
    input  logic                             decision_cond_write_i,
    input  logic                             decision_apply_i,
    output logic        [              31:0] decision_source_rdata_o,
    output logic        [              31:0] decision_cond_rdata_o,
    // settings
    output logic signed [      OFFSET_W-1:0] cfg_offset_o           [   NUM_SOURCES],
    output logic        [   NUM_SOURCES-1:0] cfg_enable_o,
    output logic        [       COUNT_W-1:0] cfg_mult_o             [   NUM_SOURCES],
    output logic        [  HALF_WIDTH_W-1:0] cfg_half_width_o       [   NUM_SOURCES],
    output logic        [  HALF_WIDTH_W-1:0] cfg_half_width_max_o   [   NUM_SOURCES],
    output logic        [     PAYLOAD_W-1:0] cfg_thresh0_o          [   NUM_SOURCES],
    output logic        [     PAYLOAD_W-1:0] cfg_thresh1_o          [   NUM_SOURCES],
    output logic        [      CYCLES_W-1:0] cfg_late_timeout_o     [   NUM_SOURCES],
    output logic        [NUM_CONDITIONS-1:0] cfg_cond_enable_o,
    output logic        [    PRESCALE_W-1:0] cfg_prescale_o         [NUM_CONDITIONS],
    output logic        [NUM_CONDITIONS-1:0] cfg_prescale_clear_o,
    output logic        [   2*NUM_FLAGS-1:0] cfg_codes_o            [NUM_CONDITIONS]
);

  localparam logic [CYCLES_W-1:0] LATE_TIMEOUT_RESET = 24'd4096;

  // SETTING TYPES
  typedef struct packed {
    logic                    enable;
    logic [COUNT_W-1:0]      mult;
    logic [HALF_WIDTH_W-1:0] half_width;
    logic [PAYLOAD_W-1:0]    thresh0;
    logic [PAYLOAD_W-1:0]    thresh1;
    logic [CYCLES_W-1:0]     late_timeout;
  } source_cfg_t;

  typedef struct packed {
    logic                   enable;
    logic [PRESCALE_W-1:0]  prescale;
    logic [2*NUM_FLAGS-1:0] codes;
  } cond_cfg_t;

  localparam source_cfg_t SOURCE_CFG_RESET = '{
      enable: 1'b0,
      mult: 4'd1,
      half_width: '0,
      thresh0: '0,
      thresh1: '0,
      late_timeout: LATE_TIMEOUT_RESET
  };
  localparam cond_cfg_t COND_CFG_RESET = '{enable: 1'b0, prescale: 24'd1, codes: '0};

  // STATE
  logic signed [      OFFSET_W-1:0] offset_q           [   NUM_SOURCES];
  source_cfg_t                      source_shadow_q    [   NUM_SOURCES];
  source_cfg_t                      source_active_q    [   NUM_SOURCES];
  logic        [  HALF_WIDTH_W-1:0] half_width_max_q   [   NUM_SOURCES];
  cond_cfg_t                        cond_shadow_q      [NUM_CONDITIONS];
  cond_cfg_t                        cond_active_q      [NUM_CONDITIONS];
  logic        [NUM_CONDITIONS-1:0] prescale_written_q;
  logic        [NUM_CONDITIONS-1:0] prescale_clear_q;

  logic signed [      OFFSET_W-1:0] wdata_offset;
  logic        [       COUNT_W-1:0] wdata_mult;
  logic        [  HALF_WIDTH_W-1:0] wdata_half_width;

  assign wdata_offset = decision_wdata_i[OFFSET_W-1:0];
  assign wdata_mult = decision_wdata_i[7:4];
  assign wdata_half_width = decision_wdata_i[25:16];

  // READ DATA
  always_comb begin
    unique case (decision_source_word_i)
      2'd0: decision_source_rdata_o = 32'(offset_q[decision_source_index_i]);
      2'd1: begin
        decision_source_rdata_o = {
          6'd0,
          source_shadow_q[decision_source_index_i].half_width,
          8'd0,
          source_shadow_q[decision_source_index_i].mult,
          3'd0,
          source_shadow_q[decision_source_index_i].enable
        };
      end
      2'd2: begin
        decision_source_rdata_o = {
          source_shadow_q[decision_source_index_i].thresh1,
          source_shadow_q[decision_source_index_i].thresh0
        };
      end
      default: begin
        decision_source_rdata_o = 32'(source_shadow_q[decision_source_index_i].late_timeout);
      end
    endcase
  end

  always_comb begin
    unique case (decision_cond_word_i)
      3'd0: decision_cond_rdata_o = 32'(cond_shadow_q[decision_cond_index_i].enable);
      3'd1: decision_cond_rdata_o = 32'(cond_shadow_q[decision_cond_index_i].prescale);
      3'd2: decision_cond_rdata_o = cond_shadow_q[decision_cond_index_i].codes[31:0];
      3'd3: decision_cond_rdata_o = cond_shadow_q[decision_cond_index_i].codes[63:32];
      3'd4: decision_cond_rdata_o = cond_shadow_q[decision_cond_index_i].codes[95:64];
      default: decision_cond_rdata_o = cond_shadow_q[decision_cond_index_i].codes[127:96];
    endcase
  end

  // SOURCE SETTINGS
  for (genvar s = 0; s < NUM_SOURCES; s++) begin : g_source
    logic                    source_write;
    logic [HALF_WIDTH_W-1:0] shadow_half_width_d;
    logic [HALF_WIDTH_W-1:0] active_half_width_d;

    assign source_write = decision_source_write_i && decision_source_index_i == SOURCE_INDEX_W'(s);

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        offset_q[s] <= '0;
        source_shadow_q[s] <= SOURCE_CFG_RESET;
        source_active_q[s] <= SOURCE_CFG_RESET;
      end else begin
        if (source_write) begin
          unique case (decision_source_word_i)
            2'd0: offset_q[s] <= wdata_offset;
            2'd1: begin
              source_shadow_q[s].enable <= decision_wdata_i[0];
              source_shadow_q[s].mult <= wdata_mult;
              source_shadow_q[s].half_width <= wdata_half_width;
            end
            2'd2: begin
              source_shadow_q[s].thresh0 <= decision_wdata_i[15:0];
              source_shadow_q[s].thresh1 <= decision_wdata_i[31:16];
            end
            default: source_shadow_q[s].late_timeout <= decision_wdata_i[CYCLES_W-1:0];
          endcase
        end
        if (decision_apply_i) begin
          source_active_q[s] <= source_shadow_q[s];
        end
      end
    end

    // The maximum of the shadow and active half-width is registered from their next values, so
    // it always equals the maximum of the two registers without a compare behind them.
    assign shadow_half_width_d = (source_write && decision_source_word_i == 2'd1) ?
        wdata_half_width : source_shadow_q[s].half_width;
    assign active_half_width_d = decision_apply_i ? source_shadow_q[s].half_width :
        source_active_q[s].half_width;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        half_width_max_q[s] <= '0;
      end else begin
        half_width_max_q[s] <= shadow_half_width_d > active_half_width_d ? shadow_half_width_d :
            active_half_width_d;
      end
    end

    assign cfg_offset_o[s] = offset_q[s];
    assign cfg_enable_o[s] = source_active_q[s].enable;
    assign cfg_mult_o[s] = source_active_q[s].mult;
    assign cfg_half_width_o[s] = source_active_q[s].half_width;
    assign cfg_half_width_max_o[s] = half_width_max_q[s];
    assign cfg_thresh0_o[s] = source_active_q[s].thresh0;
    assign cfg_thresh1_o[s] = source_active_q[s].thresh1;
    assign cfg_late_timeout_o[s] = source_active_q[s].late_timeout;
  end

  // CONDITION SETTINGS
  for (genvar c = 0; c < NUM_CONDITIONS; c++) begin : g_cond
    logic cond_write;

    assign cond_write = decision_cond_write_i && decision_cond_index_i == 4'(c);

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        cond_shadow_q[c] <= COND_CFG_RESET;
        cond_active_q[c] <= COND_CFG_RESET;
        prescale_written_q[c] <= 1'b0;
        prescale_clear_q[c] <= 1'b0;
      end else begin
        prescale_clear_q[c] <= decision_apply_i && prescale_written_q[c];
        if (decision_apply_i) begin
          cond_active_q[c] <= cond_shadow_q[c];
          prescale_written_q[c] <= 1'b0;
        end
        if (cond_write) begin
          unique case (decision_cond_word_i)
            3'd0: cond_shadow_q[c].enable <= decision_wdata_i[0];
            3'd1: begin
              cond_shadow_q[c].prescale <= decision_wdata_i[PRESCALE_W-1:0];
              prescale_written_q[c] <= 1'b1;
            end
            3'd2: cond_shadow_q[c].codes[31:0] <= decision_wdata_i;
            3'd3: cond_shadow_q[c].codes[63:32] <= decision_wdata_i;
            3'd4: cond_shadow_q[c].codes[95:64] <= decision_wdata_i;
            default: cond_shadow_q[c].codes[127:96] <= decision_wdata_i;
          endcase
        end
      end
    end

    assign cfg_cond_enable_o[c] = cond_active_q[c].enable;
    assign cfg_prescale_o[c] = cond_active_q[c].prescale;
    assign cfg_codes_o[c] = cond_active_q[c].codes;
  end

  assign cfg_prescale_clear_o = prescale_clear_q;

endmodule
