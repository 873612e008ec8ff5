// Record builder: capture queue, assembler, record buffer, release log and AXI4-Stream output.
module sgt_record
  import sgt_pkg::*;
  import sgt_record_pkg::*;
#(
    parameter int unsigned NUM_SOURCES = 16
) (
    input  logic                              clk_i,
    input  logic                              rst_ni,
    input  logic                              run_start_i,
    input  logic          [  RECORD_ADDR_W:0] cfg_high_mark_i,
    input  logic          [  RECORD_ADDR_W:0] cfg_low_mark_i,
    // capture at admission
    output logic                              record_sched_capture_ready_o,
    output logic          [  RECORD_ADDR_W:0] record_sched_free_beats_o,
    output logic          [RECORD_ADDR_W-1:0] record_sched_alloc_addr_o,
    input  logic                              sched_record_capture_i,
    input  candidate_t                        sched_record_capture_cand_i,
    input  logic          [RECORD_ADDR_W-1:0] sched_record_capture_addr_i,
    input  logic          [ RECORD_LEN_W-1:0] sched_record_capture_len_i,
    // source FIFO capture read ports
    output logic          [  NUM_SOURCES-1:0] record_fifo_req_o,
    output fifo_seq_t                         record_fifo_seq_o                 [NUM_SOURCES],
    input  logic          [  NUM_SOURCES-1:0] fifo_record_gnt_i,
    input  logic          [  NUM_SOURCES-1:0] fifo_record_valid_i,
    input  prim_t                             fifo_record_prim_i                [NUM_SOURCES],
    // copy done releases the pin
    output logic                              record_merge_resolve_o,
    output pin_tag_t                          record_merge_resolve_tag_o,
    // release log
    input  logic                              sched_record_release_i,
    input  logic                              sched_record_release_dropped_i,
    input  logic          [RECORD_ADDR_W-1:0] sched_record_release_addr_i,
    input  logic          [ RECORD_LEN_W-1:0] sched_record_release_len_i,
    input  trigger_type_e                     sched_record_release_type_i,
    input  logic          [      EVENT_W-1:0] sched_record_release_event_i,
    input  logic          [             15:0] sched_record_release_dead_count_i,
    input  cause_mask_t                       sched_record_release_dead_causes_i,
    input  coarse_t                           sched_record_release_slot_i,
    output logic                              record_sched_backpressure_o,
    output logic                              record_sched_log_full_o,
    // AXI4-Stream
    output logic                              m_axis_tvalid_o,
    input  logic                              m_axis_tready_i,
    output logic          [             63:0] m_axis_tdata_o,
    output logic                              m_axis_tlast_o,
    // counter events
    output logic                              record_ctrl_record_o
);

  logic                                    capture_assembler_valid;
  capture_entry_t                          capture_assembler_entry;
  logic                                    assembler_capture_pop;
  logic           [ RECORD_ADDR_W:0]       log_capture_release_ptr;
  record_number_t                          log_capture_release_number;
  logic           [ RECORD_ADDR_W:0]       output_capture_free_len;
  record_number_t                          assembler_done_number;
  logic                                    assembler_buffer_write;
  logic           [RECORD_ROW_W-1:0]       assembler_buffer_row;
  logic           [             1:0]       assembler_buffer_enable;
  logic           [             1:0][63:0] assembler_buffer_data;
  logic                                    buffer_assembler_grant;
  logic                                    output_buffer_read;
  logic           [RECORD_ROW_W-1:0]       output_buffer_row;
  logic                                    buffer_output_grant;
  logic           [             1:0][63:0] buffer_output_data;
  logic                                    log_output_valid;
  log_entry_t                              log_output_entry;
  logic                                    output_log_pop;

  // CAPTURE QUEUE AND ALLOCATION
  sgt_record_capture u_capture (
      .clk_i                       (clk_i),
      .rst_ni                      (rst_ni),
      .run_start_i                 (run_start_i),
      .record_sched_capture_ready_o(record_sched_capture_ready_o),
      .record_sched_free_beats_o   (record_sched_free_beats_o),
      .record_sched_alloc_addr_o   (record_sched_alloc_addr_o),
      .sched_record_capture_i      (sched_record_capture_i),
      .sched_record_capture_cand_i (sched_record_capture_cand_i),
      .sched_record_capture_addr_i (sched_record_capture_addr_i),
      .sched_record_capture_len_i  (sched_record_capture_len_i),
      .log_capture_release_ptr_i   (log_capture_release_ptr),
      .log_capture_release_number_i(log_capture_release_number),
      .output_capture_free_len_i   (output_capture_free_len),
      .capture_assembler_valid_o   (capture_assembler_valid),
      .capture_assembler_entry_o   (capture_assembler_entry),
      .assembler_capture_pop_i     (assembler_capture_pop)
  );

  // ASSEMBLER
  sgt_record_assembler #(
      .NUM_SOURCES(NUM_SOURCES)
  ) u_assembler (
      .clk_i                         (clk_i),
      .rst_ni                        (rst_ni),
      .run_start_i                   (run_start_i),
      .log_assembler_restart_number_i(log_capture_release_number),
      .capture_assembler_valid_i     (capture_assembler_valid),
      .capture_assembler_entry_i     (capture_assembler_entry),
      .assembler_capture_pop_o       (assembler_capture_pop),
      .record_fifo_req_o             (record_fifo_req_o),
      .record_fifo_seq_o             (record_fifo_seq_o),
      .fifo_record_gnt_i             (fifo_record_gnt_i),
      .fifo_record_valid_i           (fifo_record_valid_i),
      .fifo_record_prim_i            (fifo_record_prim_i),
      .assembler_buffer_write_o      (assembler_buffer_write),
      .assembler_buffer_row_o        (assembler_buffer_row),
      .assembler_buffer_enable_o     (assembler_buffer_enable),
      .assembler_buffer_data_o       (assembler_buffer_data),
      .buffer_assembler_grant_i      (buffer_assembler_grant),
      .assembler_done_number_o       (assembler_done_number),
      .record_merge_resolve_o        (record_merge_resolve_o),
      .record_merge_resolve_tag_o    (record_merge_resolve_tag_o)
  );

  // RECORD BUFFER
  sgt_record_buffer u_buffer (
      .clk_i                    (clk_i),
      .rst_ni                   (rst_ni),
      .assembler_buffer_write_i (assembler_buffer_write),
      .assembler_buffer_row_i   (assembler_buffer_row),
      .assembler_buffer_enable_i(assembler_buffer_enable),
      .assembler_buffer_data_i  (assembler_buffer_data),
      .buffer_assembler_grant_o (buffer_assembler_grant),
      .output_buffer_read_i     (output_buffer_read),
      .output_buffer_row_i      (output_buffer_row),
      .buffer_output_grant_o    (buffer_output_grant),
      .buffer_output_data_o     (buffer_output_data)
  );

  // RELEASE LOG
  sgt_record_log u_log (
      .clk_i                             (clk_i),
      .rst_ni                            (rst_ni),
      .run_start_i                       (run_start_i),
      .sched_record_release_i            (sched_record_release_i),
      .sched_record_release_dropped_i    (sched_record_release_dropped_i),
      .sched_record_release_addr_i       (sched_record_release_addr_i),
      .sched_record_release_len_i        (sched_record_release_len_i),
      .sched_record_release_type_i       (sched_record_release_type_i),
      .sched_record_release_event_i      (sched_record_release_event_i),
      .sched_record_release_dead_count_i (sched_record_release_dead_count_i),
      .sched_record_release_dead_causes_i(sched_record_release_dead_causes_i),
      .sched_record_release_slot_i       (sched_record_release_slot_i),
      .record_sched_log_full_o           (record_sched_log_full_o),
      .log_capture_release_ptr_o         (log_capture_release_ptr),
      .log_capture_release_number_o      (log_capture_release_number),
      .assembler_log_done_number_i       (assembler_done_number),
      .log_output_valid_o                (log_output_valid),
      .log_output_entry_o                (log_output_entry),
      .output_log_pop_i                  (output_log_pop)
  );

  // OUTPUT STAGE
  sgt_record_output u_output (
      .clk_i                         (clk_i),
      .rst_ni                        (rst_ni),
      .run_start_i                   (run_start_i),
      .cfg_high_mark_i               (cfg_high_mark_i),
      .cfg_low_mark_i                (cfg_low_mark_i),
      .sched_record_release_i        (sched_record_release_i),
      .sched_record_release_dropped_i(sched_record_release_dropped_i),
      .sched_record_release_len_i    (sched_record_release_len_i),
      .sched_record_release_type_i   (sched_record_release_type_i),
      .record_sched_backpressure_o   (record_sched_backpressure_o),
      .log_output_valid_i            (log_output_valid),
      .log_output_entry_i            (log_output_entry),
      .output_log_pop_o              (output_log_pop),
      .assembler_output_done_number_i(assembler_done_number),
      .output_buffer_read_o          (output_buffer_read),
      .output_buffer_row_o           (output_buffer_row),
      .buffer_output_grant_i         (buffer_output_grant),
      .buffer_output_data_i          (buffer_output_data),
      .output_capture_free_len_o     (output_capture_free_len),
      .m_axis_tvalid_o               (m_axis_tvalid_o),
      .m_axis_tready_i               (m_axis_tready_i),
      .m_axis_tdata_o                (m_axis_tdata_o),
      .m_axis_tlast_o                (m_axis_tlast_o),
      .record_ctrl_record_o          (record_ctrl_record_o)
  );

endmodule
