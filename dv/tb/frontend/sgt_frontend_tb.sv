// One link receiver and its source FIFO, wired as in the core, with flat ports for the C++ bench.
module sgt_frontend_tb
  import sgt_pkg::*;
#(
    parameter logic [LINK_ID_W-1:0] SOURCE_ID = 8'd3
) (
    input  logic                           clk_i,
    input  logic                           rst_ni,
    input  logic                           run_start_i,
    input  coarse_t                        now_i,
    input  coarse_t                        cfg_preset_i,
    input  logic signed [    OFFSET_W-1:0] cfg_offset_i,
    input  logic        [    CYCLES_W-1:0] cfg_arrival_window_i,
    input  logic        [    CYCLES_W-1:0] cfg_link_timeout_i,
    input  logic                           link_valid_i,
    input  logic                           link_ctrl_i,
    input  logic        [      LINK_W-1:0] link_data_i,
    input  logic        [             1:0] merge_fifo_pop_i,
    input  fifo_seq_t                      merge_fifo_hold_i,
    input  logic                           merge_fifo_hold_valid_i,
    input  sgt_time_t                      merge_fifo_retire_i,
    input  logic                           record_fifo_req_i,
    input  fifo_seq_t                      record_fifo_seq_i,
    output logic        [             1:0] head_valid_o,
    output sgt_time_t                      head0_time_o,
    output logic        [   PAYLOAD_W-1:0] head0_payload_o,
    output fifo_seq_t                      head0_seq_o,
    output sgt_time_t                      head1_time_o,
    output logic        [   PAYLOAD_W-1:0] head1_payload_o,
    output fifo_seq_t                      head1_seq_o,
    output logic                           empty_o,
    output sgt_time_t                      watermark_o,
    output logic                           watermark_valid_o,
    output logic                           full_o,
    output logic        [             3:0] gap_valid_o,
    output logic        [             3:0] gap_open_o,
    output sgt_time_t                      gap0_start_o,
    output sgt_time_t                      gap0_stop_o,
    output sgt_time_t                      gap1_start_o,
    output sgt_time_t                      gap1_stop_o,
    output sgt_time_t                      gap2_start_o,
    output sgt_time_t                      gap2_stop_o,
    output sgt_time_t                      gap3_start_o,
    output sgt_time_t                      gap3_stop_o,
    output logic                           record_gnt_o,
    output logic                           record_valid_o,
    output sgt_time_t                      record_time_o,
    output logic        [   PAYLOAD_W-1:0] record_payload_o,
    output logic        [   FIFO_ADDR_W:0] level_o,
    output logic        [NUM_LINK_ERR-1:0] error_o,
    output logic                           commit_o,
    output logic        [             3:0] commit_prims_o,
    output logic                           link_down_o,
    output logic                           fifo_commit_o,
    output sgt_time_t                      fifo_commit_watermark_o,
    output sgt_time_t                      fifo_commit_first_o,
    output logic                           fifo_commit_seq_gap_o,
    output logic                           fifo_abort_o,
    output logic                           fifo_link_down_o,
    output logic                           fifo_write_o
);

  // RECEIVER TO FIFO
  logic rx_fifo_write;
  prim_t rx_fifo_prim;
  logic rx_fifo_commit;
  sgt_time_t rx_fifo_commit_watermark;
  sgt_time_t rx_fifo_commit_first;
  logic rx_fifo_commit_seq_gap;
  logic rx_fifo_abort;
  logic rx_fifo_link_down;
  sgt_time_t fifo_rx_watermark;
  logic fifo_rx_watermark_valid;
  logic fifo_rx_full;

  // FIFO OUTPUTS
  fifo_entry_t [1:0] fifo_merge_head;
  gap_t [GAP_QUEUE_DEPTH-1:0] fifo_coinc_gaps;
  prim_t fifo_record_prim;
  /* verilator lint_off UNUSEDSIGNAL */  // the commit pointer serves the merge, and the FIFO proof checks it
  fifo_seq_t fifo_merge_commit_seq;
  /* verilator lint_on UNUSEDSIGNAL */

  sgt_link_rx #(
      .SOURCE_ID(SOURCE_ID)
  ) u_link_rx (
      .clk_i                     (clk_i),
      .rst_ni                    (rst_ni),
      .run_start_i               (run_start_i),
      .now_i                     (now_i),
      .cfg_offset_i              (cfg_offset_i),
      .cfg_arrival_window_i      (cfg_arrival_window_i),
      .cfg_link_timeout_i        (cfg_link_timeout_i),
      .link_valid_i              (link_valid_i),
      .link_ctrl_i               (link_ctrl_i),
      .link_data_i               (link_data_i),
      .fifo_rx_watermark_i       (fifo_rx_watermark),
      .fifo_rx_watermark_valid_i (fifo_rx_watermark_valid),
      .fifo_rx_full_i            (fifo_rx_full),
      .rx_fifo_write_o           (rx_fifo_write),
      .rx_fifo_prim_o            (rx_fifo_prim),
      .rx_fifo_commit_o          (rx_fifo_commit),
      .rx_fifo_commit_watermark_o(rx_fifo_commit_watermark),
      .rx_fifo_commit_first_o    (rx_fifo_commit_first),
      .rx_fifo_commit_seq_gap_o  (rx_fifo_commit_seq_gap),
      .rx_fifo_abort_o           (rx_fifo_abort),
      .rx_fifo_link_down_o       (rx_fifo_link_down),
      .rx_ctrl_link_down_o       (link_down_o),
      .rx_ctrl_error_o           (error_o),
      .rx_ctrl_commit_o          (commit_o),
      .rx_ctrl_commit_prims_o    (commit_prims_o)
  );

  sgt_skew_fifo u_skew_fifo (
      .clk_i                     (clk_i),
      .rst_ni                    (rst_ni),
      .run_start_i               (run_start_i),
      .now_i                     (now_i),
      .cfg_preset_i              (cfg_preset_i),
      .cfg_arrival_window_i      (cfg_arrival_window_i),
      .rx_fifo_write_i           (rx_fifo_write),
      .rx_fifo_prim_i            (rx_fifo_prim),
      .rx_fifo_commit_i          (rx_fifo_commit),
      .rx_fifo_commit_watermark_i(rx_fifo_commit_watermark),
      .rx_fifo_commit_first_i    (rx_fifo_commit_first),
      .rx_fifo_commit_seq_gap_i  (rx_fifo_commit_seq_gap),
      .rx_fifo_abort_i           (rx_fifo_abort),
      .rx_fifo_link_down_i       (rx_fifo_link_down),
      .fifo_rx_watermark_o       (fifo_rx_watermark),
      .fifo_rx_watermark_valid_o (fifo_rx_watermark_valid),
      .fifo_rx_full_o            (fifo_rx_full),
      .fifo_merge_head_o         (fifo_merge_head),
      .fifo_merge_head_valid_o   (head_valid_o),
      .fifo_merge_empty_o        (empty_o),
      .fifo_merge_commit_seq_o   (fifo_merge_commit_seq),
      .merge_fifo_pop_i          (merge_fifo_pop_i),
      .merge_fifo_hold_i         (merge_fifo_hold_i),
      .merge_fifo_hold_valid_i   (merge_fifo_hold_valid_i),
      .merge_fifo_retire_i       (merge_fifo_retire_i),
      .fifo_coinc_gaps_o         (fifo_coinc_gaps),
      .record_fifo_req_i         (record_fifo_req_i),
      .record_fifo_seq_i         (record_fifo_seq_i),
      .fifo_record_gnt_o         (record_gnt_o),
      .fifo_record_valid_o       (record_valid_o),
      .fifo_record_prim_o        (fifo_record_prim),
      .fifo_ctrl_level_o         (level_o)
  );

  // FLAT VIEWS
  assign head0_time_o = fifo_merge_head[0].prim.stamp;
  assign head0_payload_o = fifo_merge_head[0].prim.payload;
  assign head0_seq_o = fifo_merge_head[0].seq;
  assign head1_time_o = fifo_merge_head[1].prim.stamp;
  assign head1_payload_o = fifo_merge_head[1].prim.payload;
  assign head1_seq_o = fifo_merge_head[1].seq;
  assign watermark_o = fifo_rx_watermark;
  assign watermark_valid_o = fifo_rx_watermark_valid;
  assign full_o = fifo_rx_full;
  assign record_time_o = fifo_record_prim.stamp;
  assign record_payload_o = fifo_record_prim.payload;
  assign fifo_commit_o = rx_fifo_commit;
  assign fifo_commit_watermark_o = rx_fifo_commit_watermark;
  assign fifo_commit_first_o = rx_fifo_commit_first;
  assign fifo_commit_seq_gap_o = rx_fifo_commit_seq_gap;
  assign fifo_abort_o = rx_fifo_abort;
  assign fifo_link_down_o = rx_fifo_link_down;
  assign fifo_write_o = rx_fifo_write;

  for (genvar g = 0; g < GAP_QUEUE_DEPTH; g++) begin : g_gap
    assign gap_valid_o[g] = fifo_coinc_gaps[g].valid;
    assign gap_open_o[g]  = fifo_coinc_gaps[g].open;
  end
  assign gap0_start_o = fifo_coinc_gaps[0].start;
  assign gap0_stop_o  = fifo_coinc_gaps[0].stop;
  assign gap1_start_o = fifo_coinc_gaps[1].start;
  assign gap1_stop_o  = fifo_coinc_gaps[1].stop;
  assign gap2_start_o = fifo_coinc_gaps[2].start;
  assign gap2_stop_o  = fifo_coinc_gaps[2].stop;
  assign gap3_start_o = fifo_coinc_gaps[3].start;
  assign gap3_stop_o  = fifo_coinc_gaps[3].stop;

endmodule
