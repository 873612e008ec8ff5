// Times of the references between merge start and condition outcome, oldest first.
module sgt_link_tx_track
  import sgt_pkg::*;
(
    input  logic      clk_i,
    input  logic      rst_ni,
    input  logic      run_start_i,
    input  logic      merge_track_start_i,
    input  sgt_time_t merge_track_time_i,
    input  logic      cond_track_done_i,
    output logic      track_tx_valid_o,
    output sgt_time_t track_tx_oldest_o
);

  localparam int unsigned TRACK_DEPTH = 8;
  localparam int unsigned TRACK_ADDR_W = 3;
  localparam int unsigned TRACK_COUNT_W = TRACK_ADDR_W + 1;

  typedef logic [TRACK_COUNT_W-1:0] track_pointer_t;

  // A reference started in the cycle of a run start belongs to the run that ended, and the
  // condition stage drops it without an outcome, so it is not taken.
  logic           track_push;
  logic           track_pop;
  sgt_time_t      track_time_q  [TRACK_DEPTH];
  track_pointer_t track_write_q;
  track_pointer_t track_read_q;

  assign track_push = merge_track_start_i && !run_start_i;
  assign track_pop  = cond_track_done_i && !run_start_i;

  always_ff @(posedge clk_i) begin
    if (track_push) begin
      track_time_q[track_write_q[TRACK_ADDR_W-1:0]] <= merge_track_time_i;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      track_write_q <= '0;
      track_read_q  <= '0;
    end else if (run_start_i) begin
      track_write_q <= '0;
      track_read_q  <= '0;
    end else begin
      if (track_push) begin
        track_write_q <= track_write_q + 1'b1;
      end
      if (track_pop) begin
        track_read_q <= track_read_q + 1'b1;
      end
    end
  end

  assign track_tx_valid_o  = (track_write_q != track_read_q);
  assign track_tx_oldest_o = track_time_q[track_read_q[TRACK_ADDR_W-1:0]];

endmodule
