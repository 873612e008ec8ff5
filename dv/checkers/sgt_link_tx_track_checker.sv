// Occupancy assertions for sgt_link_tx_track.
module sgt_link_tx_track_checker
  import sgt_pkg::*;
(
    input logic       clk_i,
    input logic       rst_ni,
    input logic       run_start_i,
    input logic       cond_track_done_i,
    input logic       track_tx_valid_o,
    input logic [3:0] track_write_i,
    input logic [3:0] track_read_i
);

  localparam logic [3:0] TRACK_DEPTH = 4'd8;

  default clocking cb @(posedge clk_i);
  endclocking

  /* verilator lint_off SYNCASYNCNET */  // assertions sample the asynchronous reset as a disable
  default disable iff (!rst_ni);
  /* verilator lint_on SYNCASYNCNET */

  a_track_outcome_of_tracked :
  assert property ((cond_track_done_i && !run_start_i) |-> track_tx_valid_o);

  a_track_no_overflow :
  assert property ((track_write_i - track_read_i) <= TRACK_DEPTH);

endmodule

bind sgt_link_tx_track sgt_link_tx_track_checker u_link_tx_track_checker (
    .clk_i            (clk_i),
    .rst_ni           (rst_ni),
    .run_start_i      (run_start_i),
    .cond_track_done_i(cond_track_done_i),
    .track_tx_valid_o (track_tx_valid_o),
    .track_write_i    (track_write_q),
    .track_read_i     (track_read_q)
);
