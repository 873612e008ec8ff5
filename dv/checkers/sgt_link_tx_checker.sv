// Frame, heartbeat, watermark and queue assertions for sgt_link_tx.
module sgt_link_tx_checker
  import sgt_pkg::*;
(
    input logic                   clk_i,
    input logic                   rst_ni,
    input logic                   run_start_i,
    input logic                   cond_tx_valid_i,
    input logic                   tx_stats_valid_o,
    input outcome_e               tx_stats_outcome_o,
    input logic                   tx_valid_o,
    input logic                   tx_ctrl_o,
    input logic      [LINK_W-1:0] tx_data_o,
    input logic                   queue_accept_i,
    input logic                   queue_pop_i,
    input logic                   queue_full_i,
    input logic      [       6:0] queue_level_i,
    input logic      [       6:0] store_write_i,
    input logic      [       6:0] store_read_i,
    input logic                   next_valid_i,
    input sgt_time_t              watermark_i
);

  localparam int unsigned QUEUE_DEPTH = 64;
  localparam int unsigned FRAME_MAX = 32;
  localparam int unsigned IDLE_LIMIT = 32;
  localparam int unsigned COUNT_W = 7;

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
  assert property (frame_open_q |-> (frame_words_q <= COUNT_W'(FRAME_MAX)));

  a_frame_contiguous :
  assert property (frame_open_q |-> tx_valid_o);

  a_frame_starts_with_header :
  assert property ((tx_valid_o && !frame_open_q) |-> word_header);

  a_heartbeat_spacing :
  assert property (!tx_valid_o |-> (idle_run_q < COUNT_W'(IDLE_LIMIT)));

  a_heartbeat_data :
  assert property (heartbeat_high_q |-> (tx_valid_o && !tx_ctrl_o));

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

endmodule

bind sgt_link_tx sgt_link_tx_checker u_link_tx_checker (
    .clk_i             (clk_i),
    .rst_ni            (rst_ni),
    .run_start_i       (run_start_i),
    .cond_tx_valid_i   (cond_tx_valid_i),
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
