// Proof wrapper of the outbound link at full size.
module link_tx_props
  import sgt_pkg::*;
(
    input logic                           clk_i,
    input logic                           rst_ni,
    input logic                           run_start_i,
    input coarse_t                        cfg_preset_i,
    input logic      [     LINK_ID_W-1:0] cfg_tx_source_id_i,
    input logic                           cond_tx_valid_i,
    input sgt_time_t                      cond_tx_time_i,
    input logic      [NUM_CONDITIONS-1:0] cond_tx_accepted_i,
    input sgt_time_t                      merge_tx_frontier_i,
    input logic                           track_tx_valid_i,
    input sgt_time_t                      track_tx_oldest_i
);

  localparam int unsigned QUEUE_DEPTH = 64;
  localparam int unsigned COUNT_W = 7;
  localparam int unsigned FRAME_MAX = 32;
  localparam int unsigned IDLE_LIMIT = 32;
  localparam int unsigned HIGH_W = TIME_W - LINK_W;
  localparam int unsigned FULL_BODY = 1 + 2 * LINK_MAX_PRIMS;  // header and 14 primitives

  // The token proof takes the framing invariants, which the framing task proves on their own, as
  // assumptions, so that its induction step only has to decide the token properties.
`ifdef ASSUME_FRAMING
`define FRAMING_CHECK assume
`else
`define FRAMING_CHECK assert
`endif

  logic tx_stats_valid;
  outcome_e tx_stats_outcome;
  logic [NUM_CONDITIONS-1:0] tx_stats_accepted;
  logic tx_valid;
  logic tx_ctrl;
  logic [LINK_W-1:0] tx_data;

  sgt_link_tx u_link_tx (
      .clk_i              (clk_i),
      .rst_ni             (rst_ni),
      .run_start_i        (run_start_i),
      .cfg_preset_i       (cfg_preset_i),
      .cfg_tx_source_id_i (cfg_tx_source_id_i),
      .cond_tx_valid_i    (cond_tx_valid_i),
      .cond_tx_time_i     (cond_tx_time_i),
      .cond_tx_accepted_i (cond_tx_accepted_i),
      .merge_tx_frontier_i(merge_tx_frontier_i),
      .track_tx_valid_i   (track_tx_valid_i),
      .track_tx_oldest_i  (track_tx_oldest_i),
      .tx_stats_valid_o   (tx_stats_valid),
      .tx_stats_outcome_o (tx_stats_outcome),
      .tx_stats_accepted_o(tx_stats_accepted),
      .tx_valid_o         (tx_valid),
      .tx_ctrl_o          (tx_ctrl),
      .tx_data_o          (tx_data)
  );

  logic init_q = 1'b1;

  always_ff @(posedge clk_i) begin
    init_q <= 1'b0;
  end

  assume property (@(posedge clk_i) rst_ni == !init_q);

  // LINK OBSERVER
  // Words are told apart by the control flag and their place in the frame only.
  typedef enum logic [2:0] {
    LINK_IDLE,
    LINK_BODY_A,  // header or word B sent, word A or heartbeat next
    LINK_BODY_B,  // word A sent
    LINK_HEARTBEAT,  // heartbeat sent, data next
    LINK_TRAILER  // heartbeat data sent, trailer next
  } link_state_e;

  link_state_e link_q;
  logic [COUNT_W-1:0] frame_words_q;
  logic [COUNT_W-1:0] idle_run_q;  // idle cycles before this one
  logic [LINK_W-1:0] word_a_q;
  logic [HIGH_W-1:0] heartbeat_high_q;
  logic word_a;
  logic word_b;
  logic word_heartbeat_data;
  sgt_time_t link_time;
  sgt_time_t heartbeat_value;

  assign word_a = tx_valid && !tx_ctrl && link_q == LINK_BODY_A;
  assign word_b = tx_valid && link_q == LINK_BODY_B;
  assign word_heartbeat_data = tx_valid && link_q == LINK_HEARTBEAT;
  assign link_time = {word_a_q, tx_data[LINK_W-1:PAYLOAD_W]};
  assign heartbeat_value = {heartbeat_high_q, tx_data};

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      link_q        <= LINK_IDLE;
      frame_words_q <= '0;
      idle_run_q    <= '0;
    end else if (run_start_i) begin
      link_q        <= LINK_IDLE;
      frame_words_q <= '0;
      idle_run_q    <= '0;
    end else begin
      idle_run_q <= tx_valid ? '0 : idle_run_q + COUNT_W'(1);
      if (tx_valid) begin
        frame_words_q <= (link_q == LINK_IDLE) ? COUNT_W'(1) : frame_words_q + COUNT_W'(1);
      end
      unique case (link_q)
        LINK_IDLE: if (tx_valid) link_q <= LINK_BODY_A;
        LINK_BODY_A: if (tx_valid) link_q <= tx_ctrl ? LINK_HEARTBEAT : LINK_BODY_B;
        LINK_BODY_B: if (tx_valid) link_q <= LINK_BODY_A;
        LINK_HEARTBEAT: if (tx_valid) link_q <= LINK_TRAILER;
        LINK_TRAILER: if (tx_valid) link_q <= LINK_IDLE;
        default: link_q <= LINK_IDLE;
      endcase
    end
  end

  always_ff @(posedge clk_i) begin
    if (word_a) begin
      word_a_q <= tx_data;
    end
    if (tx_valid && tx_ctrl && link_q == LINK_BODY_A) begin
      heartbeat_high_q <= tx_data[HIGH_W-1:0];
    end
  end

  // QUEUE OCCUPANCY
  // A primitive is queued from the cycle after its offer up to the cycle before its word A.
  logic [COUNT_W-1:0] queued_q;
  logic [COUNT_W-1:0] queued;
  logic [COUNT_W-1:0] queued_last_q;  // queued in the cycle before

  assign queued = queued_q - COUNT_W'(word_a);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      queued_q      <= '0;
      queued_last_q <= '0;
    end else if (run_start_i) begin
      queued_q      <= '0;
      queued_last_q <= '0;
    end else begin
      queued_q      <= queued + COUNT_W'(tx_stats_valid && tx_stats_outcome == OUT_ACCEPTED);
      queued_last_q <= queued;
    end
  end

`ifdef PROOF_FRAMING
  // FRAMING
  `FRAMING_CHECK property (@(posedge clk_i) !rst_ni || link_q == LINK_IDLE || tx_valid);
  `FRAMING_CHECK property (@(posedge clk_i) !rst_ni || link_q != LINK_IDLE || !tx_valid || tx_ctrl);
  `FRAMING_CHECK property (@(posedge clk_i) !rst_ni || link_q != LINK_TRAILER || !tx_valid || tx_ctrl);
  `FRAMING_CHECK property (@(posedge clk_i) !rst_ni || link_q != LINK_HEARTBEAT || !tx_valid || !tx_ctrl);
  `FRAMING_CHECK property (@(posedge clk_i) !rst_ni || link_q == LINK_IDLE || !tx_valid
      || frame_words_q < COUNT_W'(FRAME_MAX));

  // HEARTBEAT SPACING
  `FRAMING_CHECK property (@(posedge clk_i) !rst_ni || tx_valid || idle_run_q < COUNT_W'(IDLE_LIMIT));

  // ONE OUTCOME PER CANDIDATE
  `FRAMING_CHECK property (@(posedge clk_i) !rst_ni || tx_stats_valid == (cond_tx_valid_i && !run_start_i));
  `FRAMING_CHECK property (@(posedge clk_i) !rst_ni || !tx_stats_valid
      || tx_stats_outcome == ((queued == COUNT_W'(QUEUE_DEPTH)) ? OUT_FULL : OUT_ACCEPTED));
  `FRAMING_CHECK property (@(posedge clk_i) !rst_ni || queued <= COUNT_W'(QUEUE_DEPTH));
  `FRAMING_CHECK property (@(posedge clk_i) !rst_ni || !word_a || queued_q != '0);

  // FRAME CLOSE
  `FRAMING_CHECK property (@(posedge clk_i) !rst_ni || !tx_valid || !tx_ctrl || link_q != LINK_BODY_A
      || queued_last_q == '0 || frame_words_q == COUNT_W'(FULL_BODY));

`endif

`ifdef FRAMING_HELPERS
  // INDUCTION HELPERS
  logic [2:0] word_kind;
  logic [COUNT_W-1:0] prim_words;

  assign word_kind  = u_link_tx.word_kind_q;
  assign prim_words = COUNT_W'(u_link_tx.frame_prims_q) << 1;

  `FRAMING_CHECK property (@(posedge clk_i) !rst_ni || queued == u_link_tx.queue_level_q);
  `FRAMING_CHECK property (@(posedge clk_i) !rst_ni || u_link_tx.queue_level_q
      == COUNT_W'(u_link_tx.store_write_q - u_link_tx.store_read_q) + COUNT_W'(u_link_tx.next_valid_q));
  `FRAMING_CHECK property (@(posedge clk_i) !rst_ni
      || u_link_tx.next_valid_q == (u_link_tx.queue_level_q != '0));
  `FRAMING_CHECK property (@(posedge clk_i) !rst_ni || u_link_tx.idle_count_q
      == (tx_valid ? '0 : 6'(idle_run_q) + 6'd1));
  `FRAMING_CHECK property (@(posedge clk_i) !rst_ni
      || COUNT_W'(u_link_tx.store_write_q - u_link_tx.store_read_q) <= COUNT_W'(QUEUE_DEPTH));
  `FRAMING_CHECK property (@(posedge clk_i) !rst_ni || u_link_tx.frame_prims_q <= 4'(LINK_MAX_PRIMS));
  `FRAMING_CHECK property (@(posedge clk_i) !rst_ni || tx_valid == (word_kind != 3'd0));
  `FRAMING_CHECK property (@(posedge clk_i) !rst_ni || tx_ctrl == (word_kind == 3'd1 || word_kind == 3'd4
      || word_kind == 3'd6));
  `FRAMING_CHECK property (@(posedge clk_i) !rst_ni
      || (word_kind == 3'd0 && link_q == LINK_IDLE)
      || (word_kind == 3'd1 && link_q == LINK_IDLE)
      || (word_kind == 3'd2 && link_q == LINK_BODY_A && frame_words_q == prim_words - COUNT_W'(1))
      || (word_kind == 3'd3 && link_q == LINK_BODY_B && frame_words_q == prim_words)
      || (word_kind == 3'd4 && link_q == LINK_BODY_A && frame_words_q == prim_words + COUNT_W'(1))
      || (word_kind == 3'd5 && link_q == LINK_HEARTBEAT && frame_words_q == prim_words + COUNT_W'(2))
      || (word_kind == 3'd6 && link_q == LINK_TRAILER && frame_words_q == prim_words + COUNT_W'(3)));
`endif

`ifdef PROOF_QUEUE
  // ENVIRONMENT
  // Within a run, candidates come in time order and never below the decision bound (the frontier
  // and the oldest reference in flight), which moves only forward once the frontier is loaded.
  // Every time lies within 2^46 fine steps of the preset, so that modular compares are exact.
  localparam sgt_time_t SPAN = sgt_time_t'(1) << (TIME_W - 2);

  sgt_time_t preset_time;
  sgt_time_t bound;
  sgt_time_t bound_q;
  logic loaded_q;
  logic candidate_seen_q;
  sgt_time_t candidate_q;
  coarse_t preset_q;

  assign preset_time = coarse_to_time(cfg_preset_i);
  assign bound = (track_tx_valid_i && time_after(
      merge_tx_frontier_i, track_tx_oldest_i
  )) ? track_tx_oldest_i : merge_tx_frontier_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      loaded_q         <= 1'b0;
      candidate_seen_q <= 1'b0;
      bound_q          <= '0;
      candidate_q      <= '0;
      preset_q         <= '0;
    end else if (run_start_i) begin
      loaded_q         <= 1'b0;
      candidate_seen_q <= 1'b0;
      preset_q         <= cfg_preset_i;
    end else begin
      preset_q <= cfg_preset_i;
      if (merge_tx_frontier_i != '0) begin
        loaded_q <= 1'b1;
        bound_q  <= bound;
      end
      if (cond_tx_valid_i) begin
        candidate_seen_q <= 1'b1;
        candidate_q      <= cond_tx_time_i;
      end
    end
  end

  function automatic logic in_span(sgt_time_t value);
    return sgt_time_t'(value - preset_time) < SPAN;
  endfunction

  assume property (@(posedge clk_i) init_q || cfg_preset_i == preset_q);
  assume property (@(posedge clk_i) merge_tx_frontier_i == '0 || in_span(merge_tx_frontier_i));
  assume property (@(posedge clk_i) !track_tx_valid_i || in_span(track_tx_oldest_i));
  assume property (@(posedge clk_i) !cond_tx_valid_i || in_span(cond_tx_time_i));
  assume property (@(posedge clk_i) !loaded_q || merge_tx_frontier_i != '0);
  assume property (@(posedge clk_i) !loaded_q || !time_after(bound_q, bound));
  assume property (@(posedge clk_i) merge_tx_frontier_i == '0 || !cond_tx_valid_i || !time_after(
      bound, cond_tx_time_i
  ));
  assume property (@(posedge clk_i) !candidate_seen_q || !cond_tx_valid_i || !time_after(
      candidate_q, cond_tx_time_i
  ));

`endif

`ifdef PROOF_TOKEN
  // TRACKED PRIMITIVE
  // One accepted candidate carries the token, and no other candidate of the run does.
  prim_t token;  // any value, held from the initial state
  logic token_offer;
  logic token_link;
  logic used_q;  // the token was offered in this run
  logic tracked_q;  // accepted and its word A not yet on the link
  logic [COUNT_W-1:0] ahead_q;  // primitives queued before it
  logic token_word_b_q;  // its word B is due

  always_ff @(posedge clk_i) begin
    token <= token;
  end

  assign token_offer = cond_tx_valid_i && cond_tx_time_i == token.stamp
      && cond_tx_accepted_i == token.payload;
  assign token_link = link_time == token.stamp && tx_data[PAYLOAD_W-1:0] == token.payload;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      used_q         <= 1'b0;
      tracked_q      <= 1'b0;
      ahead_q        <= '0;
      token_word_b_q <= 1'b0;
    end else if (run_start_i) begin
      used_q         <= 1'b0;
      tracked_q      <= 1'b0;
      token_word_b_q <= 1'b0;
    end else begin
      token_word_b_q <= 1'b0;
      if (token_offer) begin
        used_q <= 1'b1;
      end
      if (token_offer && tx_stats_outcome == OUT_ACCEPTED) begin
        tracked_q <= 1'b1;
        ahead_q   <= queued;
      end else if (tracked_q && word_a) begin
        if (ahead_q == '0) begin
          tracked_q      <= 1'b0;
          token_word_b_q <= 1'b1;
        end
        ahead_q <= ahead_q - COUNT_W'(1);
      end
    end
  end

  assume property (@(posedge clk_i) !token_offer || !used_q);

  // Sent in its place with its time and payload, and never elsewhere
  assert property (@(posedge clk_i) !rst_ni || !word_b || token_link == token_word_b_q);
  assert property (@(posedge clk_i) !rst_ni || !token_word_b_q || word_b);
`ifdef TOKEN_HELPERS
  // INDUCTION HELPERS
  // Place the token in the next register or the store, and nowhere else.
  localparam int unsigned ADDR_W = 6;

  logic [2:0] kind;
  logic [COUNT_W-1:0] token_place;
  logic token_on_link;
  logic token_inside;
  logic [COUNT_W-1:0] read_pointer;
  logic [COUNT_W-1:0] stored;
  logic next_valid;
  logic [COUNT_W-1:0] place_in_store;
  logic [QUEUE_DEPTH-1:0] store_clear;
  logic [QUEUE_DEPTH-1:0] store_token;

  assign kind = u_link_tx.word_kind_q;
  assign token_on_link = kind == 3'd2 && tracked_q && ahead_q == '0;
  assign token_inside = tracked_q && !token_on_link;
  assign token_place = ahead_q - COUNT_W'(kind == 3'd2);
  assign read_pointer = u_link_tx.store_read_q;
  assign stored = u_link_tx.store_write_q - u_link_tx.store_read_q;
  assign next_valid = u_link_tx.next_valid_q;
  assign place_in_store = token_place - COUNT_W'(next_valid);

  for (genvar j = 0; j < QUEUE_DEPTH; j++) begin : g_store
    logic [ADDR_W-1:0] offset;
    assign offset = ADDR_W'(j) - read_pointer[ADDR_W-1:0];
    assign store_token[j] = u_link_tx.store_entry_q[j] == token;
    assign store_clear[j] = COUNT_W'(offset) >= stored
        || (token_inside && (!next_valid || token_place != '0) && COUNT_W'(offset) == place_in_store)
        || !store_token[j];
  end

  assert property (@(posedge clk_i) !rst_ni || store_clear == '1);
  assert property (@(posedge clk_i) !rst_ni || !next_valid || (token_inside && token_place == '0)
                   || u_link_tx.next_prim_q != token);
  assert property (@(posedge clk_i) !rst_ni || !token_inside || (token_place < queued
                   && (next_valid && token_place == '0 ? u_link_tx.next_prim_q == token
                   : store_token[ADDR_W'(read_pointer[ADDR_W-1:0] + place_in_store[ADDR_W-1:0])])));
  assert property (@(posedge clk_i) !rst_ni || kind != 3'd3 || tx_data == u_link_tx.prim_low_q);
  assert property (@(posedge clk_i) !rst_ni || kind != 3'd2
                   || ({tx_data, u_link_tx.prim_low_q} == token) == token_on_link);
  assert property (@(posedge clk_i) !rst_ni || kind != 3'd3
                   || ({word_a_q, u_link_tx.prim_low_q} == token) == token_word_b_q);
  assert property (@(posedge clk_i) !rst_ni || !tracked_q || (used_q && ahead_q <= queued));
  assert property (@(posedge clk_i) !rst_ni || !token_word_b_q || (used_q && !tracked_q));
`endif

`ifdef COVER
  cover property (@(posedge clk_i) tracked_q && word_a && ahead_q != '0);
  cover property (@(posedge clk_i) token_word_b_q && word_b);
  cover property (@(posedge clk_i) word_heartbeat_data && tracked_q);
`endif

`endif

`ifdef PROOF_QUEUE
  // HEARTBEAT
  sgt_time_t heartbeat_q;
  logic heartbeat_seen_q;
  sgt_time_t sent_q;
  logic sent_seen_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      heartbeat_seen_q <= 1'b0;
      sent_seen_q      <= 1'b0;
    end else if (run_start_i) begin
      heartbeat_seen_q <= 1'b0;
      sent_seen_q      <= 1'b0;
    end else begin
      if (word_heartbeat_data) begin
        heartbeat_seen_q <= 1'b1;
        heartbeat_q      <= heartbeat_value;
      end
      if (word_b) begin
        sent_seen_q <= 1'b1;
        sent_q      <= link_time;
      end
    end
  end

  assert property (@(posedge clk_i) !rst_ni || !word_heartbeat_data || !heartbeat_seen_q
      || !time_after(
      heartbeat_q, heartbeat_value
  ));
  assert property (@(posedge clk_i) !rst_ni || !word_heartbeat_data || !tracked_q || !time_after(
      heartbeat_value, token.stamp
  ));
  assert property (@(posedge clk_i) !rst_ni || !word_heartbeat_data || !sent_seen_q || !time_after(
      sent_q, heartbeat_value
  ));
`endif

endmodule
