// Record output stage: walks the release log, reads records from the buffer and drives the stream.
module sgt_record_output
  import sgt_pkg::*;
  import sgt_record_pkg::*;
(
    input  logic                                    clk_i,
    input  logic                                    rst_ni,
    input  logic                                    run_start_i,
    input  logic           [ RECORD_ADDR_W:0]       cfg_high_mark_i,
    input  logic           [ RECORD_ADDR_W:0]       cfg_low_mark_i,
    // releases, for the unsent beat count
    input  logic                                    sched_record_release_i,
    input  logic                                    sched_record_release_dropped_i,
    input  logic           [RECORD_LEN_W-1:0]       sched_record_release_len_i,
    input  trigger_type_e                           sched_record_release_type_i,
    output logic                                    record_sched_backpressure_o,
    // release log head
    input  logic                                    log_output_valid_i,
    input  log_entry_t                              log_output_entry_i,
    output logic                                    output_log_pop_o,
    // copy progress
    input  record_number_t                          assembler_output_done_number_i,
    // record buffer read port
    output logic                                    output_buffer_read_o,
    output logic           [RECORD_ROW_W-1:0]       output_buffer_row_o,
    input  logic                                    buffer_output_grant_i,
    input  logic           [             1:0][63:0] buffer_output_data_i,
    // space given back
    output logic           [ RECORD_ADDR_W:0]       output_capture_free_len_o,
    // AXI4-Stream
    output logic                                    m_axis_tvalid_o,
    input  logic                                    m_axis_tready_i,
    output logic           [            63:0]       m_axis_tdata_o,
    output logic                                    m_axis_tlast_o,
    output logic                                    record_ctrl_record_o
);

  localparam int unsigned BEAT_FIFO_DEPTH = 8;
  localparam int unsigned BEAT_PTR_W = 3;
  localparam logic [BEAT_PTR_W:0] CREDIT_LIMIT = (BEAT_PTR_W + 1)'(BEAT_FIFO_DEPTH - 2);
  localparam logic [15:0] ALL_TRUNCATED = '1;

  typedef enum logic [1:0] {
    STEP_FIRST,
    STEP_SECOND,
    STEP_ROWS
  } step_e;

  typedef struct packed {
    logic from_buffer;
    logic [1:0] take;
    logic [1:0] last;
    logic account;  // frees space and unsent beats at its last beat
    logic [RECORD_LEN_W-1:0] len;
    logic [1:0][63:0] data;
  } item_t;

  typedef struct packed {
    logic [63:0] data;
    logic last;
    logic account;
    logic [RECORD_LEN_W-1:0] len;
  } beat_t;

  // READER
  logic                                        cur_valid_q;
  log_entry_t                                  cur_q;
  log_entry_t                                  cur_d;
  step_e                                       step_q;
  logic          [     RECORD_ROW_W-1:0]       row_q;
  logic                                        special;
  logic                                        short_form;
  logic                                        ready;
  logic                                        skip;
  logic                                        credit_ok;
  logic                                        immediate_issue;
  logic                                        read_issue;
  logic                                        finish;
  logic                                        load;
  logic                                        first_row;
  logic                                        last_row;
  header_beat0_t                               beat0;
  header_beat1_t                               beat1;
  item_t                                       item;

  // PIPELINE AND BEAT FIFO
  logic          [RECORD_READ_LATENCY:1]       item_valid_q;
  item_t                                       item_q           [RECORD_READ_LATENCY];
  item_t                                       item_out;
  logic          [                  1:0][63:0] item_out_data;
  beat_t                                       beat_fifo_q      [    BEAT_FIFO_DEPTH];
  logic          [       BEAT_PTR_W-1:0]       fifo_write_ptr_q;
  logic          [       BEAT_PTR_W-1:0]       fifo_read_ptr_q;
  logic          [         BEAT_PTR_W:0]       fifo_count_q;
  logic          [         BEAT_PTR_W:0]       reserved_q;
  logic          [                  1:0]       push_count;
  beat_t                                       push_first;
  beat_t                                       push_second;
  logic          [                  1:0]       issue_count;
  logic                                        fifo_pop;

  // STREAM AND ACCOUNTING
  logic                                        out_valid_q;
  beat_t                                       out_q;
  logic                                        handshake;
  logic          [      RECORD_ADDR_W:0]       unsent_q;
  logic          [      RECORD_ADDR_W:0]       unsent_add;
  logic          [      RECORD_ADDR_W:0]       unsent_sub;
  logic                                        backpressure_q;
  logic          [      RECORD_ADDR_W:0]       free_len_q;
  logic                                        record_q;

  // READER DECISION
  // A physics record waits for its copy, then goes out, is skipped when dropped, or leaves as
  // four beats when run start cut its copy short.
  assign special = cur_q.trigger_type != TYPE_PHYSICS;
  assign short_form = special || cur_q.abandoned;
  assign ready = cur_valid_q && (short_form || record_copied(
      cur_q.number, assembler_output_done_number_i
  ));
  assign skip = ready && !special && cur_q.dropped;
  assign credit_ok = reserved_q <= CREDIT_LIMIT;
  assign immediate_issue = ready && !skip && (step_q != STEP_ROWS) && credit_ok;
  assign output_buffer_read_o = ready && !skip && (step_q == STEP_ROWS) && credit_ok;
  assign output_buffer_row_o = row_q;
  assign read_issue = output_buffer_read_o && buffer_output_grant_i;
  assign first_row = row_q == cur_q.row_first;
  assign last_row = row_q == cur_q.row_last;
  assign finish = skip || (immediate_issue && (step_q == STEP_SECOND)) || (read_issue && last_row);
  assign load = (!cur_valid_q || finish) && log_output_valid_i;
  assign output_log_pop_o = load;

  always_comb begin
    cur_d = load ? log_output_entry_i : cur_q;
    if (run_start_i && (cur_d.trigger_type == TYPE_PHYSICS) && !record_copied(
            cur_d.number, assembler_output_done_number_i
        )) begin
      cur_d.abandoned = 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cur_valid_q <= 1'b0;
      step_q <= STEP_FIRST;
      row_q <= '0;
    end else begin
      if (!cur_valid_q || finish) begin
        cur_valid_q <= log_output_valid_i;
        step_q <= STEP_FIRST;
      end else if (immediate_issue) begin
        step_q <= short_form ? STEP_SECOND : STEP_ROWS;
        row_q  <= cur_q.row_first;
      end else if (read_issue) begin
        row_q <= row_q + 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (load || run_start_i) begin
      cur_q <= cur_d;
    end
  end

  // ITEMS
  always_comb begin
    beat0.event_number = cur_q.event_number;
    beat0.trigger_type = cur_q.trigger_type;
    beat0.reserved = 1'b0;
    beat0.dead_causes = cur_q.dead_causes;
    beat0.dead_count = cur_q.dead_count;
    beat1.truncated = special ? '0 : ALL_TRUNCATED;
    beat1.ref_time = special ? coarse_to_time(cur_q.slot) : '0;

    item = '0;
    item.len = RECORD_LEN_W'(cur_q.len);
    case (step_q)
      STEP_FIRST: begin
        item.take = short_form ? 2'b11 : 2'b01;
        item.data[0] = beat0;
        item.data[1] = short_form ? beat1 : '0;
      end
      STEP_SECOND: begin
        item.take = 2'b11;
        item.last = 2'b10;
        item.account = !special;
      end
      default: begin
        item.from_buffer = 1'b1;
        item.take[0] = !(first_row && cur_q.first_odd);
        item.take[1] = !(last_row && !cur_q.last_odd);
        item.last[0] = last_row && !cur_q.last_odd;
        item.last[1] = last_row && cur_q.last_odd;
        item.account = last_row;
      end
    endcase
  end

  assign issue_count = (immediate_issue || read_issue) ? 2'(item.take[0]) + 2'(item.take[1]) : '0;

  // The immediate beats travel with the read latency so that the record order is kept.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      item_valid_q <= '0;
    end else begin
      item_valid_q <= {item_valid_q[RECORD_READ_LATENCY-1:1], immediate_issue || read_issue};
    end
  end

  always_ff @(posedge clk_i) begin
    if (immediate_issue || read_issue) begin
      item_q[0] <= item;
    end
    for (int k = 1; k < RECORD_READ_LATENCY; k++) begin
      if (item_valid_q[k]) begin
        item_q[k] <= item_q[k-1];
      end
    end
  end

  assign item_out = item_q[RECORD_READ_LATENCY-1];
  assign item_out_data = item_out.from_buffer ? buffer_output_data_i : item_out.data;

  // BEAT FIFO
  always_comb begin
    beat_t half[2];
    for (int h = 0; h < 2; h++) begin
      half[h].data = item_out_data[h];
      half[h].last = item_out.last[h];
      half[h].account = item_out.account && item_out.last[h];
      half[h].len = item_out.len;
    end
    push_count  = '0;
    push_first  = half[0];
    push_second = half[1];
    if (item_valid_q[RECORD_READ_LATENCY]) begin
      push_count = 2'(item_out.take[0]) + 2'(item_out.take[1]);
      if (!item_out.take[0]) begin
        push_first = half[1];
      end
    end
  end

  assign fifo_pop = (fifo_count_q != '0) && (!out_valid_q || m_axis_tready_i);

  always_ff @(posedge clk_i) begin
    if (push_count != '0) begin
      beat_fifo_q[fifo_write_ptr_q] <= push_first;
    end
    if (push_count == 2'd2) begin
      beat_fifo_q[fifo_write_ptr_q+1'b1] <= push_second;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fifo_write_ptr_q <= '0;
      fifo_read_ptr_q <= '0;
      fifo_count_q <= '0;
      reserved_q <= '0;
    end else begin
      fifo_write_ptr_q <= fifo_write_ptr_q + BEAT_PTR_W'(push_count);
      if (fifo_pop) begin
        fifo_read_ptr_q <= fifo_read_ptr_q + 1'b1;
      end
      fifo_count_q <= fifo_count_q + (BEAT_PTR_W + 1)'(push_count) - (BEAT_PTR_W + 1)'(fifo_pop);
      reserved_q   <= reserved_q + (BEAT_PTR_W + 1)'(issue_count) - (BEAT_PTR_W + 1)'(fifo_pop);
    end
  end

  // STREAM
  assign handshake = out_valid_q && m_axis_tready_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_valid_q <= 1'b0;
      out_q <= '0;
    end else if (fifo_pop) begin
      out_valid_q <= 1'b1;
      out_q <= beat_fifo_q[fifo_read_ptr_q];
    end else if (handshake) begin
      out_valid_q <= 1'b0;
    end
  end

  assign m_axis_tvalid_o = out_valid_q;
  assign m_axis_tdata_o = out_q.data;
  assign m_axis_tlast_o = out_q.last;

  // ACCOUNTING
  assign unsent_add = (sched_record_release_i && !sched_record_release_dropped_i &&
      (sched_record_release_type_i == TYPE_PHYSICS)) ?
      (RECORD_ADDR_W + 1)'(sched_record_release_len_i) : '0;
  assign unsent_sub = (handshake && out_q.account) ? (RECORD_ADDR_W + 1)'(out_q.len) : '0;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      unsent_q <= '0;
      backpressure_q <= 1'b0;
      free_len_q <= '0;
      record_q <= 1'b0;
    end else begin
      unsent_q <= unsent_q + unsent_add - unsent_sub;
      if (unsent_q > cfg_high_mark_i) begin
        backpressure_q <= 1'b1;
      end else if (unsent_q < cfg_low_mark_i) begin
        backpressure_q <= 1'b0;
      end
      free_len_q <= (skip ? cur_q.len : '0) +
          ((handshake && out_q.account) ? (RECORD_ADDR_W + 1)'(out_q.len) : '0);
      record_q <= handshake && out_q.last;
    end
  end

  assign record_sched_backpressure_o = backpressure_q;
  assign output_capture_free_len_o = free_len_q;
  assign record_ctrl_record_o = record_q;

endmodule
