// Proof wrapper of the record output stage at full size.
module record_output_props
  import sgt_pkg::*;
  import sgt_record_pkg::*;
(
    input logic                                    clk_i,
    input logic                                    rst_ni,
    input logic                                    run_start_i,
    input logic           [ RECORD_ADDR_W:0]       cfg_high_mark_i,
    input logic           [ RECORD_ADDR_W:0]       cfg_low_mark_i,
    input logic                                    sched_record_release_i,
    input logic                                    sched_record_release_dropped_i,
    input logic           [RECORD_LEN_W-1:0]       sched_record_release_len_i,
    input trigger_type_e                           sched_record_release_type_i,
    input logic                                    log_output_valid_i,
    input log_entry_t                              log_output_entry_i,
    input record_number_t                          assembler_output_done_number_i,
    input logic                                    buffer_output_grant_i,
    input logic           [             1:0][63:0] buffer_output_data_i,
    input logic                                    m_axis_tready_i
);

  localparam int unsigned BEAT_FIFO_DEPTH = 8;

  typedef logic [3:0] count_t;

  logic backpressure;
  logic log_pop;
  logic buffer_read;
  logic [RECORD_ROW_W-1:0] buffer_row;
  logic [RECORD_ADDR_W:0] free_len;
  logic tvalid;
  logic [63:0] tdata;
  logic tlast;
  logic record;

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
      .record_sched_backpressure_o   (backpressure),
      .log_output_valid_i            (log_output_valid_i),
      .log_output_entry_i            (log_output_entry_i),
      .output_log_pop_o              (log_pop),
      .assembler_output_done_number_i(assembler_output_done_number_i),
      .output_buffer_read_o          (buffer_read),
      .output_buffer_row_o           (buffer_row),
      .buffer_output_grant_i         (buffer_output_grant_i),
      .buffer_output_data_i          (buffer_output_data_i),
      .output_capture_free_len_o     (free_len),
      .m_axis_tvalid_o               (tvalid),
      .m_axis_tready_i               (m_axis_tready_i),
      .m_axis_tdata_o                (tdata),
      .m_axis_tlast_o                (tlast),
      .record_ctrl_record_o          (record)
  );

  // RESET AND HISTORY
  logic init_q = 1'b1;
  logic stall_q;
  logic [63:0] tdata_q;
  logic tlast_q;

  always_ff @(posedge clk_i) begin
    init_q <= 1'b0;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stall_q <= 1'b0;
      tdata_q <= '0;
      tlast_q <= 1'b0;
    end else begin
      stall_q <= tvalid && !m_axis_tready_i;
      tdata_q <= tdata;
      tlast_q <= tlast;
    end
  end

  // ENVIRONMENT
  assume property (@(posedge clk_i) rst_ni == !init_q);

  // STREAM
  // TVALID stays high until TREADY, TDATA and TLAST hold meanwhile, and TVALID is low in reset.
  always_comb assert (!rst_ni || !stall_q || (tvalid && tdata == tdata_q && tlast == tlast_q));
  always_comb assert (rst_ni || !tvalid);

  // BEAT FIFO
  // Beats are issued against credits, so the FIFO is never written beyond its eight entries.
  count_t fifo_count;
  count_t in_flight;
  count_t room;

  assign fifo_count = u_output.fifo_count_q;
  assign room = count_t'(BEAT_FIFO_DEPTH) - fifo_count + count_t'(u_output.fifo_pop);

  always_comb begin
    in_flight = '0;
    for (int k = 1; k <= RECORD_READ_LATENCY; k++) begin
      if (u_output.item_valid_q[k]) begin
        in_flight = in_flight + count_t'(u_output.item_q[k-1].take[0])
            + count_t'(u_output.item_q[k-1].take[1]);
      end
    end
  end

  always_comb assert (!rst_ni || fifo_count <= count_t'(BEAT_FIFO_DEPTH));
  always_comb assert (!rst_ni || count_t'(u_output.push_count) <= room);

  // INDUCTION HELPERS
  always_comb assert (!rst_ni || u_output.reserved_q == fifo_count + in_flight);
  always_comb assert (!rst_ni || u_output.reserved_q <= count_t'(BEAT_FIFO_DEPTH));
  always_comb assert (!rst_ni || fifo_count[2:0]
      == u_output.fifo_write_ptr_q - u_output.fifo_read_ptr_q);

endmodule
