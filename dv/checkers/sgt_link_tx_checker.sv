// Frame, heartbeat, watermark and queue assertions for sgt_link_tx.
module sgt_link_tx_checker
  import sgt_pkg::*;
(
    input logic                           clk_i,
    input logic                           rst_ni,
    input logic                           run_start_i,
    input logic                           cond_tx_valid_i,
    input sgt_time_t                      cond_tx_time_i,
    input logic      [NUM_CONDITIONS-1:0] cond_tx_accepted_i,
    input logic                           tx_stats_valid_o,
    input outcome_e                       tx_stats_outcome_o,
    input logic                           tx_valid_o,
    input logic                           tx_ctrl_o,
    input logic      [        LINK_W-1:0] tx_data_o,
    input logic                           queue_accept_i,
    input logic                           queue_pop_i,
    input logic                           queue_full_i,
    input logic      [               6:0] queue_level_i,
    input logic      [               6:0] store_write_i,
    input logic      [               6:0] store_read_i,
    input logic                           next_valid_i,
    input sgt_time_t                      watermark_i
);

  localparam int unsigned QUEUE_DEPTH = 64;
  localparam int unsigned FRAME_MAX = 32;
  localparam int unsigned IDLE_LIMIT = 32;
  localparam int unsigned COUNT_W = 7;
  localparam int unsigned FULL_BODY = 1 + 2 * LINK_MAX_PRIMS;  // header and 14 primitives

  default clocking cb @(posedge clk_i);
  endclocking

  /* verilator lint_off SYNCASYNCNET */  // assertions sample the asynchronous reset as a disable
  default disable iff (!rst_ni);
  /* verilator lint_on SYNCASYNCNET */

  // LINK OBSERVER
  logic               frame_open_q;
  logic [COUNT_W-1:0] frame_words_q;
  logic [COUNT_W-1:0] idle_run_q;  // idle cycles before this one
  logic               heartbeat_high_q;
  logic               heartbeat_seen_q;
  logic [ LINK_W-1:0] heartbeat_upper_q;
  logic [ TIME_W-1:0] heartbeat_last_q;
  logic               word_header;
  logic               word_heartbeat;
  logic               word_trailer;
  logic [ TIME_W-1:0] heartbeat_value;

  assign word_header = tx_valid_o && tx_ctrl_o && (tx_data_o[31:28] == LINK_KIND_HEADER)
      && !frame_open_q;
  assign word_heartbeat = tx_valid_o && tx_ctrl_o && frame_open_q && !heartbeat_high_q
      && !heartbeat_seen_q && (tx_data_o[31:28] == LINK_KIND_HEARTBEAT);
  assign word_trailer = tx_valid_o && tx_ctrl_o && frame_open_q && heartbeat_seen_q;
  assign heartbeat_value = {heartbeat_upper_q[TIME_W-LINK_W-1:0], tx_data_o};

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      frame_open_q <= 1'b0;
      frame_words_q <= '0;
      idle_run_q <= '0;
      heartbeat_high_q <= 1'b0;
      heartbeat_seen_q <= 1'b0;
      heartbeat_upper_q <= '0;
      heartbeat_last_q <= '0;
    end else if (run_start_i) begin
      frame_open_q <= 1'b0;
      frame_words_q <= '0;
      idle_run_q <= '0;
      heartbeat_high_q <= 1'b0;
      heartbeat_seen_q <= 1'b0;
      heartbeat_last_q <= '0;
    end else begin
      if (tx_valid_o) begin
        idle_run_q <= '0;
      end else begin
        idle_run_q <= idle_run_q + 1'b1;
      end
      if (word_header) begin
        frame_open_q  <= 1'b1;
        frame_words_q <= COUNT_W'(1);
      end else if (word_trailer) begin
        frame_open_q <= 1'b0;
      end else if (frame_open_q && tx_valid_o) begin
        frame_words_q <= frame_words_q + 1'b1;
      end
      if (word_heartbeat) begin
        heartbeat_upper_q <= tx_data_o;
      end
      heartbeat_high_q <= word_heartbeat;
      if (heartbeat_high_q) begin
        heartbeat_last_q <= heartbeat_value;
      end
      if (word_header || word_trailer) begin
        heartbeat_seen_q <= 1'b0;
      end else if (heartbeat_high_q) begin
        heartbeat_seen_q <= 1'b1;
      end
    end
  end

  // FRAMING
  a_frame_length :
  assert property ((frame_open_q && tx_valid_o) |-> (frame_words_q < COUNT_W'(FRAME_MAX)));

  a_frame_contiguous :
  assert property (frame_open_q |-> tx_valid_o);

  a_frame_starts_with_header :
  assert property ((tx_valid_o && !frame_open_q) |-> word_header);

  a_heartbeat_spacing :
  assert property (!tx_valid_o |-> (idle_run_q < COUNT_W'(IDLE_LIMIT)));

  a_heartbeat_data :
  assert property (heartbeat_high_q |-> (tx_valid_o && !tx_ctrl_o));

  // A frame closes with nothing queued in the cycle before, or with 14 primitives.
  a_heartbeat_queue_empty :
  assert property (word_heartbeat |-> ($past(queue_level_i) == '0) ||
      (frame_words_q == COUNT_W'(FULL_BODY)));

  // A run start sets the floor back to the new preset, so only heartbeats of one run compare.
  a_watermark_monotonic :
  assert property ((heartbeat_high_q && (heartbeat_last_q != '0) && !run_start_i) |-> !time_after(
      heartbeat_last_q, heartbeat_value
  ));

  a_watermark_register_monotonic :
  assert property (!run_start_i |=> !time_after($past(watermark_i), watermark_i));

  // QUEUE
  a_queue_level_bound :
  assert property (queue_level_i <= COUNT_W'(QUEUE_DEPTH));

  a_queue_no_loss :
  assert property (queue_level_i == (store_write_i - store_read_i) + COUNT_W'(next_valid_i));

  a_queue_accept_not_full :
  assert property (queue_accept_i |-> !queue_full_i);

  a_queue_every_candidate_decided :
  assert property ((cond_tx_valid_i && !run_start_i) |-> (tx_stats_valid_o
      && (queue_accept_i ? (tx_stats_outcome_o == OUT_ACCEPTED) : (tx_stats_outcome_o == OUT_FULL))));

  a_queue_pop_valid :
  assert property (queue_pop_i |-> next_valid_i);

  a_queue_next_first :
  assert property (next_valid_i == (queue_level_i != '0));

  // QUEUE SCOREBOARD
  // Every accepted candidate is the next primitive on the link, and a heartbeat sent while it is
  // queued is not above its time nor below the primitives already sent.
  prim_t              expected_q    [$];
  logic               word_a;
  logic               word_b_q;
  logic  [LINK_W-1:0] word_a_data_q;
  prim_t              link_prim;
  logic               sent_valid_q;
  logic  [TIME_W-1:0] sent_q;

  assign word_a = tx_valid_o && !tx_ctrl_o && frame_open_q && !heartbeat_high_q && !word_b_q;
  assign link_prim = '{
          stamp: {word_a_data_q, tx_data_o[LINK_W-1:PAYLOAD_W]},
          payload: tx_data_o[PAYLOAD_W-1:0]
      };

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      expected_q.delete();
      word_b_q     <= 1'b0;
      sent_valid_q <= 1'b0;
    end else if (run_start_i) begin
      expected_q.delete();
      word_b_q     <= 1'b0;
      sent_valid_q <= 1'b0;
    end else begin
      word_b_q <= word_a;
      if (word_a) begin
        word_a_data_q <= tx_data_o;
      end
      if (word_b_q) begin
        sent_valid_q <= 1'b1;
        sent_q       <= link_prim.stamp;
        if (expected_q.size() != 0) begin
          void'(expected_q.pop_front());
        end
      end
      if (queue_accept_i) begin
        expected_q.push_back('{stamp: cond_tx_time_i, payload: cond_tx_accepted_i});
      end
    end
  end

  a_queue_in_order :
  assert property (word_b_q |-> expected_q.size() != 0 && link_prim == expected_q[0]);

  a_outcome_matches_queue :
  assert property ((cond_tx_valid_i && !run_start_i) |->
                   (tx_stats_outcome_o == OUT_FULL) == (expected_q.size() == QUEUE_DEPTH
                                                        + int'(word_a) + int'(word_b_q)));

  a_heartbeat_below_queued :
  assert property ((heartbeat_high_q && expected_q.size() != 0) |-> !time_after(
      heartbeat_value, expected_q[0].stamp
  ));

  a_heartbeat_above_sent :
  assert property ((heartbeat_high_q && sent_valid_q) |-> !time_after(sent_q, heartbeat_value));

  // COVER POINTS
  cover_queue_full :
  cover property (tx_stats_valid_o && tx_stats_outcome_o == OUT_FULL);

  cover_heartbeat_at_idle_limit :
  cover property (word_header && idle_run_q == COUNT_W'(IDLE_LIMIT));

  cover_run_start_in_frame :
  cover property (run_start_i && frame_open_q);

endmodule

bind sgt_link_tx sgt_link_tx_checker u_link_tx_checker (
    .clk_i             (clk_i),
    .rst_ni            (rst_ni),
    .run_start_i       (run_start_i),
    .cond_tx_valid_i   (cond_tx_valid_i),
    .cond_tx_time_i    (cond_tx_time_i),
    .cond_tx_accepted_i(cond_tx_accepted_i),
    .tx_stats_valid_o  (tx_stats_valid_o),
    .tx_stats_outcome_o(tx_stats_outcome_o),
    .tx_valid_o        (tx_valid_o),
    .tx_ctrl_o         (tx_ctrl_o),
    .tx_data_o         (tx_data_o),
    .queue_accept_i    (queue_accept),
    .queue_pop_i       (queue_pop),
    .queue_full_i      (queue_full),
    .queue_level_i     (queue_level_q),
    .store_write_i     (store_write_q),
    .store_read_i      (store_read_q),
    .next_valid_i      (next_valid_q),
    .watermark_i       (watermark_q)
);
