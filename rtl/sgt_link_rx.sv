// Link receiver: frame decode, CRC-32, sequence, time-order, range and link-down checks.
module sgt_link_rx
  import sgt_pkg::*;
#(
    parameter logic [LINK_ID_W-1:0] SOURCE_ID = '0
) (
    input  logic                           clk_i,
    input  logic                           rst_ni,
    input  logic                           run_start_i,
    input  coarse_t                        now_i,
    // static settings
    input  logic signed [    OFFSET_W-1:0] cfg_offset_i,
    input  logic        [    CYCLES_W-1:0] cfg_arrival_window_i,
    input  logic        [    CYCLES_W-1:0] cfg_link_timeout_i,
    // link PHY
    input  logic                           link_valid_i,
    input  logic                           link_ctrl_i,
    input  logic        [      LINK_W-1:0] link_data_i,
    // committed state of the source FIFO
    input  sgt_time_t                      fifo_rx_watermark_i,
    input  logic                           fifo_rx_watermark_valid_i,
    input  logic                           fifo_rx_full_i,
    // frame stream to the source FIFO
    output logic                           rx_fifo_write_o,
    output prim_t                          rx_fifo_prim_o,
    output logic                           rx_fifo_commit_o,
    output sgt_time_t                      rx_fifo_commit_watermark_o,
    output sgt_time_t                      rx_fifo_commit_first_o,
    output logic                           rx_fifo_commit_seq_gap_o,
    output logic                           rx_fifo_abort_o,
    output logic                           rx_fifo_link_down_o,
    // status and counter events
    output logic                           rx_ctrl_link_down_o,
    output logic        [NUM_LINK_ERR-1:0] rx_ctrl_error_o,
    output logic                           rx_ctrl_commit_o,
    output logic        [             3:0] rx_ctrl_commit_prims_o
);

  // CONSTANTS AND TYPES
  localparam int unsigned CRC_W = 32;
  localparam logic [CRC_W-1:0] CRC_INIT = '1;
  localparam int unsigned PRIM_COUNT_W = 4;
  localparam int unsigned SEQ_W = LINK_SEQ_W;
  localparam int unsigned BYPASS_CYCLES = 3;  // commit pulse to FIFO watermark output, at most
  localparam int unsigned BYPASS_W = 2;
  localparam sgt_time_t AHEAD_MARGIN = sgt_time_t'(AHEAD_MARGIN_CYCLES) << FINE_W;
  localparam logic [CYCLES_W-1:0] IDLE_MAX = '1;

  typedef enum logic [1:0] {
    PARSE_HUNT,
    PARSE_BODY,
    PARSE_HEARTBEAT,
    PARSE_TRAILER
  } parse_state_e;

  typedef enum logic [2:0] {
    ITEM_NONE,
    ITEM_HEADER,
    ITEM_PRIM,
    ITEM_HEARTBEAT,
    ITEM_TRAILER,
    ITEM_MALFORMED
  } item_kind_e;

  typedef struct packed {
    logic header_good;
    logic header_word;  // control word of header kind
    logic [SEQ_W-1:0] seq;
    logic crc_good;
    logic [PRIM_COUNT_W-1:0] index;  // primitive index, or primitive count at the heartbeat
    sgt_time_t stamp;
    logic [PAYLOAD_W-1:0] payload;
  } item_t;

  function automatic logic time_before(sgt_time_t a, sgt_time_t b);
    return time_diff(a, b) < 0;
  endfunction

  // INPUT REGISTER
  logic link_valid_s0;
  logic link_ctrl_s0;
  logic [LINK_W-1:0] link_data_s0;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      link_valid_s0 <= 1'b0;
      link_ctrl_s0  <= 1'b0;
    end else if (run_start_i) begin
      link_valid_s0 <= 1'b0;
      link_ctrl_s0  <= 1'b0;
    end else begin
      link_valid_s0 <= link_valid_i;
      link_ctrl_s0  <= link_ctrl_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (link_valid_i) begin
      link_data_s0 <= link_data_i;
    end
  end

  // PARSER
  parse_state_e parse_state_q;
  parse_state_e parse_state_d;
  logic [PRIM_COUNT_W-1:0] parse_count_q;
  logic [PRIM_COUNT_W-1:0] parse_count_d;
  logic parse_word_a_valid_q;
  logic parse_word_a_valid_d;
  logic [LINK_W-1:0] parse_word_a_q;
  logic parse_word_a_load;
  logic [LINK_SPLIT_W-1:0] parse_heartbeat_high_q;
  logic parse_heartbeat_high_load;
  logic [CRC_W-1:0] parse_crc_q;
  logic [CRC_W-1:0] parse_crc_base;
  logic [CRC_W-1:0] parse_crc_next;
  logic parse_crc_load;

  link_header_t word_as_header;
  link_heartbeat_t word_as_heartbeat;
  link_word_b_t word_as_b;
  logic word_header;
  logic word_header_good;
  logic word_heartbeat_good;
  logic word_crc_match;

  item_kind_e parse_item_kind;
  item_t parse_item;

  // Word decode
  assign word_as_header = link_data_s0;
  assign word_as_heartbeat = link_data_s0;
  assign word_as_b = link_data_s0;

  assign word_header = link_ctrl_s0 && (word_as_header.kind == LINK_KIND_HEADER);
  assign word_header_good = (word_as_header.reserved == '0) && (word_as_header.source == SOURCE_ID);
  assign word_heartbeat_good = link_ctrl_s0 && (word_as_heartbeat.kind == LINK_KIND_HEARTBEAT)
                             && (word_as_heartbeat.reserved == '0);
  assign word_crc_match = (link_data_s0 == ~parse_crc_q);

  // Running CRC
  assign parse_crc_base = word_header ? CRC_INIT : parse_crc_q;

  sgt_crc32 u_crc32 (
      .crc_i (parse_crc_base),
      .data_i(link_data_s0),
      .crc_o (parse_crc_next)
  );

  // Frame grammar. The parser does not wait for the checks of later stages. A frame that
  // fails one of them is parsed on, and the decision stage ignores its items. Every header
  // word is therefore passed on, so that the decision stage can start a frame with it when
  // the frame around it has already failed.
  always_comb begin
    parse_state_d = parse_state_q;
    parse_count_d = parse_count_q;
    parse_word_a_valid_d = parse_word_a_valid_q;
    parse_word_a_load = 1'b0;
    parse_heartbeat_high_load = 1'b0;
    parse_crc_load = 1'b0;

    parse_item_kind = ITEM_NONE;
    parse_item.header_good = word_header_good;
    parse_item.header_word = word_header;
    parse_item.seq = word_as_header.seq;
    parse_item.crc_good = word_crc_match;
    parse_item.index = parse_count_q;
    parse_item.stamp = {parse_word_a_q, word_as_b.time_low};
    parse_item.payload = word_as_b.payload;
    if (parse_state_q == PARSE_HEARTBEAT) begin
      parse_item.stamp = {parse_heartbeat_high_q, link_data_s0};
    end

    if (link_valid_s0) begin
      // In the trailer slot a header word is sent on as a trailer that may also be a header.
      if (word_header) begin
        parse_item_kind = (parse_state_q == PARSE_TRAILER) ? ITEM_TRAILER : ITEM_HEADER;
        if (word_header_good) begin
          parse_state_d = PARSE_BODY;
          parse_count_d = '0;
          parse_word_a_valid_d = 1'b0;
          parse_crc_load = 1'b1;
        end else begin
          parse_state_d = PARSE_HUNT;
        end
      end else begin
        unique case (parse_state_q)
          // Words other than a header are dropped
          PARSE_HUNT: begin
          end

          PARSE_BODY: begin
            if (link_ctrl_s0) begin
              if (word_heartbeat_good && !parse_word_a_valid_q) begin
                parse_state_d = PARSE_HEARTBEAT;
                parse_heartbeat_high_load = 1'b1;
                parse_crc_load = 1'b1;
              end else begin
                parse_item_kind = ITEM_MALFORMED;
                parse_state_d   = PARSE_HUNT;
              end
            end else if (!parse_word_a_valid_q) begin
              if (parse_count_q == PRIM_COUNT_W'(LINK_MAX_PRIMS)) begin
                parse_item_kind = ITEM_MALFORMED;
                parse_state_d   = PARSE_HUNT;
              end else begin
                parse_word_a_valid_d = 1'b1;
                parse_word_a_load = 1'b1;
                parse_crc_load = 1'b1;
              end
            end else begin
              parse_item_kind = ITEM_PRIM;
              parse_word_a_valid_d = 1'b0;
              parse_count_d = parse_count_q + 1'b1;
              parse_crc_load = 1'b1;
            end
          end

          PARSE_HEARTBEAT: begin
            if (link_ctrl_s0) begin
              parse_item_kind = ITEM_MALFORMED;
              parse_state_d   = PARSE_HUNT;
            end else begin
              parse_item_kind = ITEM_HEARTBEAT;
              parse_state_d   = PARSE_TRAILER;
              parse_crc_load  = 1'b1;
            end
          end

          // Any control word in this slot is the trailer, whatever its kind bits.
          PARSE_TRAILER: begin
            parse_state_d   = PARSE_HUNT;
            parse_item_kind = link_ctrl_s0 ? ITEM_TRAILER : ITEM_MALFORMED;
          end
        endcase
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      parse_state_q <= PARSE_HUNT;
      parse_count_q <= '0;
      parse_word_a_valid_q <= 1'b0;
    end else if (run_start_i) begin
      parse_state_q <= PARSE_HUNT;
      parse_count_q <= '0;
      parse_word_a_valid_q <= 1'b0;
    end else begin
      parse_state_q <= parse_state_d;
      parse_count_q <= parse_count_d;
      parse_word_a_valid_q <= parse_word_a_valid_d;
    end
  end

  always_ff @(posedge clk_i) begin
    if (parse_word_a_load) begin
      parse_word_a_q <= link_data_s0;
    end
    if (parse_heartbeat_high_load) begin
      parse_heartbeat_high_q <= word_as_heartbeat.watermark_high;
    end
    if (parse_crc_load) begin
      parse_crc_q <= parse_crc_next;
    end
  end

  // OFFSET STAGE
  item_kind_e item_kind_s1;
  item_t item_s1;
  sgt_time_t offset_time;
  item_t offset_item;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      item_kind_s1 <= ITEM_NONE;
    end else if (run_start_i) begin
      item_kind_s1 <= ITEM_NONE;
    end else begin
      item_kind_s1 <= parse_item_kind;
    end
  end

  always_ff @(posedge clk_i) begin
    if (parse_item_kind != ITEM_NONE) begin
      item_s1 <= parse_item;
    end
  end

  assign offset_time = {{(TIME_W - OFFSET_W) {cfg_offset_i[OFFSET_W-1]}}, cfg_offset_i};

  always_comb begin
    offset_item = item_s1;
    offset_item.stamp = item_s1.stamp + offset_time;
  end

  // Range bounds, one cycle ahead of the check stage
  sgt_time_t range_window;
  sgt_time_t range_early_bound_q;
  sgt_time_t range_late_bound_q;

  assign range_window = sgt_time_t'({cfg_arrival_window_i, {FINE_W{1'b0}}});

  always_ff @(posedge clk_i) begin
    range_early_bound_q <= coarse_to_time(now_i) - range_window;
    range_late_bound_q  <= coarse_to_time(now_i) + AHEAD_MARGIN;
  end

  // CHECK STAGE
  item_kind_e item_kind_s2;
  item_t item_s2;
  sgt_time_t prev_prim_time_q;
  sgt_time_t watermark_bypass_q;
  logic [BYPASS_W-1:0] watermark_bypass_count_q;
  logic watermark_bypass_active;
  sgt_time_t watermark_now;
  logic watermark_now_valid;
  logic check_early;
  logic check_late;
  logic check_below_prev;
  logic check_below_watermark;
  logic check_range_fail;
  logic check_order_fail;
  sgt_time_t check_frame_max;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      item_kind_s2 <= ITEM_NONE;
    end else if (run_start_i) begin
      item_kind_s2 <= ITEM_NONE;
    end else begin
      item_kind_s2 <= item_kind_s1;
    end
  end

  always_ff @(posedge clk_i) begin
    if (item_kind_s1 != ITEM_NONE) begin
      item_s2 <= offset_item;
    end
  end

  // Hold the new committed watermark here for a few cycles after a commit, so that a frame
  // right behind the trailer is checked against it however late the FIFO output follows.
  assign watermark_bypass_active = (watermark_bypass_count_q != '0);
  assign watermark_now = watermark_bypass_active ? watermark_bypass_q : fifo_rx_watermark_i;
  assign watermark_now_valid = watermark_bypass_active || fifo_rx_watermark_valid_i;

  assign check_early = time_before(item_s2.stamp, range_early_bound_q);
  assign check_late = time_before(range_late_bound_q, item_s2.stamp);
  assign check_below_prev = (item_s2.index != '0) && time_before(item_s2.stamp, prev_prim_time_q);
  assign check_below_watermark = watermark_now_valid && time_before(item_s2.stamp, watermark_now);

  assign check_range_fail = check_early || check_late;
  assign check_order_fail = check_below_watermark
                          || ((item_kind_s2 == ITEM_PRIM) && check_below_prev);
  assign check_frame_max = check_below_prev ? prev_prim_time_q : item_s2.stamp;

  always_ff @(posedge clk_i) begin
    if (item_kind_s2 == ITEM_PRIM) begin
      prev_prim_time_q <= item_s2.stamp;
    end
  end

  // DECISION STAGE
  item_kind_e item_kind_s3;
  item_t item_s3;
  logic range_fail_s3;
  logic order_fail_s3;
  sgt_time_t frame_max_s3;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      item_kind_s3 <= ITEM_NONE;
    end else if (run_start_i) begin
      item_kind_s3 <= ITEM_NONE;
    end else begin
      item_kind_s3 <= item_kind_s2;
    end
  end

  always_ff @(posedge clk_i) begin
    if (item_kind_s2 != ITEM_NONE) begin
      item_s3 <= item_s2;
      range_fail_s3 <= check_range_fail;
      order_fail_s3 <= check_order_fail;
      frame_max_s3 <= check_frame_max;
    end
  end

  // Frame state
  logic frame_open_q;
  logic frame_open_d;
  logic [SEQ_W-1:0] frame_seq_q;
  logic [PRIM_COUNT_W-1:0] frame_prims_q;
  sgt_time_t frame_first_q;
  sgt_time_t frame_heartbeat_q;
  sgt_time_t frame_max_q;
  logic frame_header_load;
  logic frame_first_load;
  logic frame_heartbeat_load;

  logic seq_expect_valid_q;
  logic [SEQ_W-1:0] seq_expect_q;

  logic decide_write;
  logic decide_commit;
  logic decide_seq_gap;
  logic decide_fail;
  link_err_e decide_fail_code;

  always_comb begin
    frame_open_d = frame_open_q;
    frame_header_load = 1'b0;
    frame_first_load = 1'b0;
    frame_heartbeat_load = 1'b0;
    decide_write = 1'b0;
    decide_commit = 1'b0;
    decide_fail = 1'b0;
    decide_fail_code = LINK_ERR_MALFORMED;

    unique case (item_kind_s3)
      ITEM_HEADER, ITEM_TRAILER: begin
        if (frame_open_q) begin
          frame_open_d = 1'b0;
          if (item_kind_s3 == ITEM_HEADER) begin
            decide_fail = 1'b1;
          end else if (item_s3.crc_good) begin
            decide_commit = 1'b1;
          end else begin
            decide_fail = 1'b1;
            decide_fail_code = LINK_ERR_CRC;
          end
        end else if (item_s3.header_word) begin
          if (item_s3.header_good) begin
            frame_open_d = 1'b1;
            frame_header_load = 1'b1;
          end else begin
            decide_fail = 1'b1;
          end
        end
      end

      ITEM_PRIM, ITEM_HEARTBEAT: begin
        if (frame_open_q) begin
          if (range_fail_s3) begin
            decide_fail = 1'b1;
            decide_fail_code = LINK_ERR_RANGE;
          end else if (order_fail_s3) begin
            decide_fail = 1'b1;
            decide_fail_code = LINK_ERR_ORDER;
          end else if (item_kind_s3 == ITEM_HEARTBEAT) begin
            frame_heartbeat_load = 1'b1;
            frame_first_load = (item_s3.index == '0);
          end else if (fifo_rx_full_i) begin
            decide_fail = 1'b1;
            decide_fail_code = LINK_ERR_OVERFLOW;
          end else begin
            decide_write = 1'b1;
            frame_first_load = (item_s3.index == '0);
          end
          if (decide_fail) begin
            frame_open_d = 1'b0;
          end
        end
      end

      ITEM_MALFORMED: begin
        if (frame_open_q) begin
          decide_fail  = 1'b1;
          frame_open_d = 1'b0;
        end
      end

      default: begin
      end
    endcase
  end

  assign decide_seq_gap = decide_commit && seq_expect_valid_q && (frame_seq_q != seq_expect_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      frame_open_q <= 1'b0;
    end else if (run_start_i) begin
      frame_open_q <= 1'b0;
    end else begin
      frame_open_q <= frame_open_d;
    end
  end

  always_ff @(posedge clk_i) begin
    if (frame_header_load) begin
      frame_seq_q <= item_s3.seq;
    end
    if (frame_first_load) begin
      frame_first_q <= item_s3.stamp;
    end
    if (frame_heartbeat_load) begin
      frame_heartbeat_q <= item_s3.stamp;
      frame_max_q <= frame_max_s3;
      frame_prims_q <= item_s3.index;
    end
  end

  // LINK-DOWN AND SEQUENCE
  logic [CYCLES_W-1:0] link_idle_count_q;
  logic [CYCLES_W-1:0] link_idle_next;
  logic link_idle_due_q;  // idle count at or above LINK_TIMEOUT
  logic link_down_q;
  logic link_down_declare;

  // The compare is made on the next count and registered, so that no path runs from the setting
  // to the declaration. LINK_TIMEOUT is static, and a write while stopped reaches the compare one
  // cycle later.
  assign link_idle_next = (link_idle_count_q != IDLE_MAX) ? link_idle_count_q + 1'b1
                        : link_idle_count_q;
  assign link_down_declare = !link_down_q && link_idle_due_q && !decide_commit && !decide_fail;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      link_idle_count_q <= '0;
      link_idle_due_q <= 1'b0;
      link_down_q <= 1'b0;
      seq_expect_valid_q <= 1'b0;
      seq_expect_q <= '0;
    end else if (run_start_i) begin
      link_idle_count_q <= '0;
      link_idle_due_q <= cfg_link_timeout_i == '0;
      link_down_q <= 1'b0;
      seq_expect_valid_q <= 1'b0;
      seq_expect_q <= '0;
    end else begin
      if (decide_commit) begin
        link_idle_count_q <= '0;
        link_idle_due_q   <= cfg_link_timeout_i == '0;
      end else begin
        link_idle_count_q <= link_idle_next;
        link_idle_due_q   <= link_idle_next >= cfg_link_timeout_i;
      end

      if (decide_commit) begin
        link_down_q <= 1'b0;
      end else if (link_down_declare) begin
        link_down_q <= 1'b1;
      end

      if (decide_commit) begin
        seq_expect_valid_q <= 1'b1;
        seq_expect_q <= frame_seq_q + 1'b1;
      end else if (link_down_declare) begin
        seq_expect_valid_q <= 1'b0;
      end
    end
  end

  // WATERMARK BYPASS
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      watermark_bypass_count_q <= '0;
    end else if (run_start_i) begin
      watermark_bypass_count_q <= '0;
    end else if (decide_commit) begin
      watermark_bypass_count_q <= BYPASS_W'(BYPASS_CYCLES);
    end else if (watermark_bypass_count_q != '0) begin
      watermark_bypass_count_q <= watermark_bypass_count_q - 1'b1;
    end
  end

  // Every checked time of a committed frame is at or above a valid committed watermark,
  // so the new committed watermark is the larger of the heartbeat and the last primitive.
  always_ff @(posedge clk_i) begin
    if (decide_commit) begin
      watermark_bypass_q <= frame_max_q;
    end
  end

  // OUTPUTS
  logic [NUM_LINK_ERR-1:0] error_vector;

  always_comb begin
    error_vector = '0;
    if (decide_fail) begin
      error_vector[decide_fail_code] = 1'b1;
    end
    if (decide_seq_gap) begin
      error_vector[LINK_ERR_SEQUENCE] = 1'b1;
    end
    if (link_down_declare) begin
      error_vector[LINK_ERR_DOWN] = 1'b1;
    end
  end

  assign rx_fifo_write_o = decide_write && !run_start_i;
  assign rx_fifo_prim_o = '{stamp: item_s3.stamp, payload: item_s3.payload};
  assign rx_fifo_commit_o = decide_commit && !run_start_i;
  assign rx_fifo_commit_watermark_o = frame_heartbeat_q;
  assign rx_fifo_commit_first_o = frame_first_q;
  assign rx_fifo_commit_seq_gap_o = decide_seq_gap;
  assign rx_fifo_abort_o = decide_fail && !run_start_i;
  assign rx_fifo_link_down_o = link_down_declare && !run_start_i;

  assign rx_ctrl_link_down_o = link_down_q;
  assign rx_ctrl_error_o = run_start_i ? '0 : error_vector;
  assign rx_ctrl_commit_o = decide_commit && !run_start_i;
  assign rx_ctrl_commit_prims_o = frame_prims_q;

endmodule
