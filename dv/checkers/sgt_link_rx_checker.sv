// Frame stream and error event assertions for sgt_link_rx.
module sgt_link_rx_checker
  import sgt_pkg::*;
(
    input logic                    clk_i,
    input logic                    rst_ni,
    input logic                    run_start_i,
    input logic                    fifo_rx_full_i,
    input logic                    rx_fifo_write_o,
    input logic                    rx_fifo_commit_o,
    input logic                    rx_fifo_commit_seq_gap_o,
    input logic                    rx_fifo_abort_o,
    input logic                    rx_fifo_link_down_o,
    input logic                    rx_ctrl_link_down_o,
    input logic [NUM_LINK_ERR-1:0] rx_ctrl_error_o,
    input logic                    rx_ctrl_commit_o,
    input logic [             3:0] rx_ctrl_commit_prims_o,
    input logic                    frame_open_i               // decision stage holds an open frame
);

  localparam int unsigned WRITE_COUNT_W = 4;
  localparam logic [NUM_LINK_ERR-1:0] FRAME_ERRORS = (NUM_LINK_ERR'(1) << LINK_ERR_CRC)
      | (NUM_LINK_ERR'(1) << LINK_ERR_MALFORMED) | (NUM_LINK_ERR'(1) << LINK_ERR_ORDER)
      | (NUM_LINK_ERR'(1) << LINK_ERR_RANGE) | (NUM_LINK_ERR'(1) << LINK_ERR_OVERFLOW);

  default clocking cb @(posedge clk_i);
  endclocking

  /* verilator lint_off SYNCASYNCNET */  // assertions sample the asynchronous reset as a disable
  default disable iff (!rst_ni);
  /* verilator lint_on SYNCASYNCNET */

  // WRITES OF THE OPEN FRAME
  logic [WRITE_COUNT_W-1:0] open_writes_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      open_writes_q <= '0;
    end else if (run_start_i || rx_fifo_commit_o || rx_fifo_abort_o) begin
      open_writes_q <= '0;
    end else if (rx_fifo_write_o) begin
      open_writes_q <= open_writes_q + 1'b1;
    end
  end

  // FIFO STREAM
  a_commit_abort_exclusive :
  assert property (!(rx_fifo_commit_o && rx_fifo_abort_o));

  a_write_inside_frame :
  assert property (rx_fifo_write_o |-> frame_open_i);

  a_write_not_full :
  assert property (rx_fifo_write_o |-> !fifo_rx_full_i);

  a_write_limit :
  assert property (rx_fifo_write_o |-> (open_writes_q < WRITE_COUNT_W'(LINK_MAX_PRIMS)));

  a_write_not_with_end :
  assert property (rx_fifo_write_o |-> !(rx_fifo_commit_o || rx_fifo_abort_o));

  a_commit_prims :
  assert property (rx_fifo_commit_o |-> (rx_ctrl_commit_prims_o == open_writes_q));

  a_run_start_quiet :
  assert property (run_start_i |->
      !(rx_fifo_write_o || rx_fifo_commit_o || rx_fifo_abort_o || rx_fifo_link_down_o)
      && (rx_ctrl_error_o == '0));

  // ERROR EVENTS
  a_one_error :
  assert property ($onehot0(rx_ctrl_error_o));

  a_abort_counted :
  assert property (rx_fifo_abort_o == ((rx_ctrl_error_o & FRAME_ERRORS) != '0));

  a_sequence_counted :
  assert property (rx_ctrl_error_o[LINK_ERR_SEQUENCE]
      == (rx_fifo_commit_o && rx_fifo_commit_seq_gap_o));

  a_link_down_counted :
  assert property (rx_ctrl_error_o[LINK_ERR_DOWN] == rx_fifo_link_down_o);

  a_commit_counted :
  assert property (rx_ctrl_commit_o == rx_fifo_commit_o);

  // LINK-DOWN STATE
  a_link_down_once :
  assert property (rx_fifo_link_down_o |-> !rx_ctrl_link_down_o ##1 rx_ctrl_link_down_o);

  a_link_down_cleared :
  assert property ((rx_fifo_commit_o || run_start_i) |=> !rx_ctrl_link_down_o);

  // COVER POINTS
  cover_crc_error :
  cover property (rx_ctrl_error_o[LINK_ERR_CRC]);

  cover_sequence_gap :
  cover property (rx_ctrl_error_o[LINK_ERR_SEQUENCE]);

  cover_frame_rollback :
  cover property (rx_fifo_abort_o);

  cover_link_down :
  cover property (rx_fifo_link_down_o);

  cover_run_start_in_frame :
  cover property (run_start_i && frame_open_i);

endmodule

bind sgt_link_rx sgt_link_rx_checker u_link_rx_checker (
    .clk_i                   (clk_i),
    .rst_ni                  (rst_ni),
    .run_start_i             (run_start_i),
    .fifo_rx_full_i          (fifo_rx_full_i),
    .rx_fifo_write_o         (rx_fifo_write_o),
    .rx_fifo_commit_o        (rx_fifo_commit_o),
    .rx_fifo_commit_seq_gap_o(rx_fifo_commit_seq_gap_o),
    .rx_fifo_abort_o         (rx_fifo_abort_o),
    .rx_fifo_link_down_o     (rx_fifo_link_down_o),
    .rx_ctrl_link_down_o     (rx_ctrl_link_down_o),
    .rx_ctrl_error_o         (rx_ctrl_error_o),
    .rx_ctrl_commit_o        (rx_ctrl_commit_o),
    .rx_ctrl_commit_prims_o  (rx_ctrl_commit_prims_o),
    .frame_open_i            (frame_open_q)
);
