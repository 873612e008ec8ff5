// Outbound link of the Local build: candidate queue, framer, CRC-32 and heartbeats.
module sgt_link_tx
  import sgt_pkg::*;
(
    input  logic                           clk_i,
    input  logic                           rst_ni,
    input  logic                           run_start_i,
    // static settings
    input  coarse_t                        cfg_preset_i,
    input  logic      [     LINK_ID_W-1:0] cfg_tx_source_id_i,
    // candidates from the condition stage
    input  logic                           cond_tx_valid_i,
    input  sgt_time_t                      cond_tx_time_i,
    input  logic      [NUM_CONDITIONS-1:0] cond_tx_accepted_i,
    // bounds of the primitives still to come
    input  sgt_time_t                      merge_tx_frontier_i,
    input  logic                           track_tx_valid_i,
    input  sgt_time_t                      track_tx_oldest_i,
    // outcome of every candidate
    output logic                           tx_stats_valid_o,
    output outcome_e                       tx_stats_outcome_o,
    output logic      [NUM_CONDITIONS-1:0] tx_stats_accepted_o,
    // outbound link
    output logic                           tx_valid_o,
    output logic                           tx_ctrl_o,
    output logic      [        LINK_W-1:0] tx_data_o
);

  // CONSTANTS AND TYPES
  localparam int unsigned QUEUE_DEPTH = 64;
  localparam int unsigned QUEUE_ADDR_W = 6;
  localparam int unsigned QUEUE_COUNT_W = QUEUE_ADDR_W + 1;
  localparam int unsigned IDLE_LIMIT = 32;
  localparam int unsigned IDLE_COUNT_W = 6;
  localparam int unsigned PRIM_COUNT_W = 4;
  localparam int unsigned CRC_W = 32;
  localparam logic [CRC_W-1:0] CRC_INIT = '1;

  // The output is idle in the first cycle after reset or run start, which counts as idle cycle 1.
  localparam logic [IDLE_COUNT_W-1:0] IDLE_FIRST = IDLE_COUNT_W'(1);

  typedef logic [QUEUE_COUNT_W-1:0] queue_pointer_t;

  typedef enum logic [2:0] {
    WORD_IDLE,
    WORD_HEADER,
    WORD_PRIM_A,
    WORD_PRIM_B,
    WORD_HEARTBEAT,
    WORD_HEARTBEAT_DATA,
    WORD_TRAILER
  } word_kind_e;

  function automatic sgt_time_t time_min(sgt_time_t a, sgt_time_t b);
    return time_after(a, b) ? b : a;
  endfunction

  // CANDIDATE INTAKE
  logic [QUEUE_COUNT_W-1:0] queue_level_q;  // next register included
  logic                     queue_full;
  logic                     queue_accept;
  logic                     queue_pop;

  assign queue_full   = (queue_level_q == QUEUE_COUNT_W'(QUEUE_DEPTH));
  assign queue_accept = cond_tx_valid_i && !queue_full && !run_start_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      queue_level_q <= '0;
    end else if (run_start_i) begin
      queue_level_q <= '0;
    end else if (queue_accept && !queue_pop) begin
      queue_level_q <= queue_level_q + 1'b1;
    end else if (!queue_accept && queue_pop) begin
      queue_level_q <= queue_level_q - 1'b1;
    end
  end

  // A candidate that meets a run start belongs to the run that ended and gets no outcome.
  assign tx_stats_valid_o    = cond_tx_valid_i && !run_start_i;
  assign tx_stats_outcome_o  = queue_full ? OUT_FULL : OUT_ACCEPTED;
  assign tx_stats_accepted_o = cond_tx_accepted_i;

  // QUEUE STORAGE
  prim_t          store_entry_q [QUEUE_DEPTH];
  queue_pointer_t store_write_q;
  queue_pointer_t store_read_q;
  logic           store_empty;
  logic           store_push;
  prim_t          store_head;
  logic           next_free;
  logic           next_load;
  logic           next_bypass;
  logic           next_valid_q;
  prim_t          next_prim_q;

  // A candidate goes straight to a free next register when the store is empty, so that it can be framed
  // in the first cycle it counts as queued.
  assign store_empty = (store_write_q == store_read_q);
  assign store_head  = store_entry_q[store_read_q[QUEUE_ADDR_W-1:0]];
  assign next_free   = !next_valid_q || queue_pop;
  assign next_load   = !store_empty && next_free;
  assign next_bypass = store_empty && next_free && queue_accept;
  assign store_push  = queue_accept && !next_bypass;

  // Every accepted candidate is written at the write pointer, which moves only when it stays in the
  // store. This keeps the pop out of the write enables of the store.
  always_ff @(posedge clk_i) begin
    if (queue_accept) begin
      store_entry_q[store_write_q[QUEUE_ADDR_W-1:0]] <= '{
          stamp: cond_tx_time_i,
          payload: cond_tx_accepted_i
      };
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      store_write_q <= '0;
      store_read_q  <= '0;
      next_valid_q  <= 1'b0;
    end else if (run_start_i) begin
      store_write_q <= '0;
      store_read_q  <= '0;
      next_valid_q  <= 1'b0;
    end else begin
      if (store_push) begin
        store_write_q <= store_write_q + 1'b1;
      end
      if (next_load) begin
        store_read_q <= store_read_q + 1'b1;
      end
      if (next_load || next_bypass) begin
        next_valid_q <= 1'b1;
      end else if (queue_pop) begin
        next_valid_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (next_load) begin
      next_prim_q <= store_head;
    end else if (next_bypass) begin
      next_prim_q <= '{stamp: cond_tx_time_i, payload: cond_tx_accepted_i};
    end
  end

  // OUTBOUND WATERMARK
  // The merge clears its frontier to zero at run start and writes it only with times at or after
  // the preset, so the frontier counts once it has been nonzero. Until then the watermark holds.
  logic      frontier_seen_q;
  logic      bound_valid_s1;
  sgt_time_t bound_decision_s1;
  logic      bound_queue_valid_s1;
  sgt_time_t bound_queue_s1;
  logic      bound_valid_s2;
  sgt_time_t bound_s2;
  logic      watermark_advance;
  sgt_time_t watermark_q;
  logic      last_sent_valid_q;
  sgt_time_t last_sent_q;
  sgt_time_t heartbeat_value_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      frontier_seen_q <= 1'b0;
      bound_valid_s1 <= 1'b0;
      bound_queue_valid_s1 <= 1'b0;
      bound_valid_s2 <= 1'b0;
    end else if (run_start_i) begin
      frontier_seen_q <= 1'b0;
      bound_valid_s1 <= 1'b0;
      bound_queue_valid_s1 <= 1'b0;
      bound_valid_s2 <= 1'b0;
    end else begin
      if (merge_tx_frontier_i != '0) begin
        frontier_seen_q <= 1'b1;
      end
      bound_valid_s1 <= frontier_seen_q;
      bound_queue_valid_s1 <= next_valid_q || !store_empty;
      bound_valid_s2 <= bound_valid_s1;
    end
  end

  // Bound pipeline
  always_ff @(posedge clk_i) begin
    bound_decision_s1 <= track_tx_valid_i ? time_min(
        merge_tx_frontier_i, track_tx_oldest_i
    ) : merge_tx_frontier_i;
    bound_queue_s1 <= next_valid_q ? next_prim_q.stamp : store_head.stamp;
    bound_s2 <= bound_queue_valid_s1 ? time_min(
        bound_decision_s1, bound_queue_s1
    ) : bound_decision_s1;
  end

  assign watermark_advance = bound_valid_s2 && time_after(bound_s2, watermark_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      watermark_q <= '0;
    end else if (run_start_i) begin
      watermark_q <= coarse_to_time(cfg_preset_i);
    end else if (watermark_advance) begin
      watermark_q <= bound_s2;
    end
  end

  // Sent primitives raise the heartbeat, so that it never falls below a committed frame's last one.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      last_sent_valid_q <= 1'b0;
    end else if (run_start_i) begin
      last_sent_valid_q <= 1'b0;
    end else if (queue_pop) begin
      last_sent_valid_q <= 1'b1;
    end
  end

  always_ff @(posedge clk_i) begin
    if (queue_pop) begin
      last_sent_q <= next_prim_q.stamp;
    end
    heartbeat_value_q <= (last_sent_valid_q && time_after(
        last_sent_q, watermark_q
    )) ? last_sent_q : watermark_q;
  end

  // FRAMER
  word_kind_e                         word_kind_q;
  word_kind_e                         word_kind_d;
  logic            [  LINK_SEQ_W-1:0] sequence_q;
  logic            [PRIM_COUNT_W-1:0] frame_prims_q;
  logic            [IDLE_COUNT_W-1:0] idle_count_q;
  logic                               frame_start;
  logic                               prim_room;
  link_header_t                       header_word;
  link_heartbeat_t                    heartbeat_word;
  link_word_b_t                       prim_low_q;
  logic            [      LINK_W-1:0] heartbeat_low_q;
  logic            [      LINK_W-1:0] word_data;
  logic                               word_covered;
  logic            [       CRC_W-1:0] crc_q;
  logic            [       CRC_W-1:0] crc_base;
  logic            [       CRC_W-1:0] crc_next;

  assign frame_start = (queue_level_q != '0) || (idle_count_q == IDLE_COUNT_W'(IDLE_LIMIT));
  assign prim_room   = next_valid_q && (frame_prims_q != PRIM_COUNT_W'(LINK_MAX_PRIMS));

  always_comb begin
    word_kind_d = WORD_IDLE;
    unique case (word_kind_q)
      WORD_IDLE, WORD_TRAILER: begin
        if (frame_start) begin
          word_kind_d = WORD_HEADER;
        end
      end
      WORD_HEADER, WORD_PRIM_B: begin
        word_kind_d = prim_room ? WORD_PRIM_A : WORD_HEARTBEAT;
      end
      WORD_PRIM_A: word_kind_d = WORD_PRIM_B;
      WORD_HEARTBEAT: word_kind_d = WORD_HEARTBEAT_DATA;
      WORD_HEARTBEAT_DATA: word_kind_d = WORD_TRAILER;
      default: word_kind_d = WORD_IDLE;
    endcase
  end

  assign queue_pop = (word_kind_d == WORD_PRIM_A);

  // Word select
  assign header_word = '{
          kind: LINK_KIND_HEADER,
          reserved: '0,
          source: cfg_tx_source_id_i,
          seq: sequence_q
      };
  assign heartbeat_word = '{
          kind: LINK_KIND_HEARTBEAT,
          reserved: '0,
          watermark_high: heartbeat_value_q[TIME_W-1:LINK_W]
      };

  always_comb begin
    unique case (word_kind_d)
      WORD_HEADER: word_data = header_word;
      WORD_PRIM_A: word_data = next_prim_q.stamp[TIME_W-1:LINK_SPLIT_W];
      WORD_PRIM_B: word_data = prim_low_q;
      WORD_HEARTBEAT: word_data = heartbeat_word;
      WORD_HEARTBEAT_DATA: word_data = heartbeat_low_q;
      WORD_TRAILER: word_data = ~crc_q;
      default: word_data = '0;
    endcase
  end

  assign word_covered = (word_kind_d != WORD_IDLE) && (word_kind_d != WORD_TRAILER);

  always_ff @(posedge clk_i) begin
    if (queue_pop) begin
      prim_low_q <= '{
          time_low: next_prim_q.stamp[LINK_SPLIT_W-1:0],
          payload: next_prim_q.payload
      };
    end
    if (word_kind_d == WORD_HEARTBEAT) begin
      heartbeat_low_q <= heartbeat_value_q[LINK_W-1:0];
    end
  end

  // Running CRC
  assign crc_base = (word_kind_d == WORD_HEADER) ? CRC_INIT : crc_q;

  sgt_crc32 u_crc32 (
      .crc_i (crc_base),
      .data_i(word_data),
      .crc_o (crc_next)
  );

  always_ff @(posedge clk_i) begin
    if (word_covered) begin
      crc_q <= crc_next;
    end
  end

  // Frame state
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      word_kind_q <= WORD_IDLE;
      sequence_q <= '0;
      frame_prims_q <= '0;
      idle_count_q <= IDLE_FIRST;
    end else if (run_start_i) begin
      word_kind_q <= WORD_IDLE;
      sequence_q <= '0;
      frame_prims_q <= '0;
      idle_count_q <= IDLE_FIRST;
    end else begin
      word_kind_q <= word_kind_d;
      if (word_kind_d == WORD_HEADER) begin
        sequence_q <= sequence_q + 1'b1;
      end
      if (word_kind_d == WORD_HEADER) begin
        frame_prims_q <= '0;
      end else if (queue_pop) begin
        frame_prims_q <= frame_prims_q + 1'b1;
      end
      if (word_kind_d == WORD_IDLE) begin
        idle_count_q <= idle_count_q + 1'b1;
      end else begin
        idle_count_q <= '0;
      end
    end
  end

  // OUTPUT REGISTER
  logic              tx_valid_q;
  logic              tx_ctrl_q;
  logic [LINK_W-1:0] tx_data_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tx_valid_q <= 1'b0;
      tx_ctrl_q  <= 1'b0;
    end else if (run_start_i) begin
      tx_valid_q <= 1'b0;
      tx_ctrl_q  <= 1'b0;
    end else begin
      tx_valid_q <= (word_kind_d != WORD_IDLE);
      tx_ctrl_q <= (word_kind_d == WORD_HEADER) || (word_kind_d == WORD_HEARTBEAT)
          || (word_kind_d == WORD_TRAILER);
    end
  end

  always_ff @(posedge clk_i) begin
    if (word_kind_d != WORD_IDLE) begin
      tx_data_q <= word_data;
    end
  end

  assign tx_valid_o = tx_valid_q;
  assign tx_ctrl_o  = tx_ctrl_q;
  assign tx_data_o  = tx_data_q;

endmodule
