// Bound checks of the record builder: stream handshake, queue limits, record order and copy order.
module sgt_record_checker
  import sgt_pkg::*;
  import sgt_record_pkg::*;
#(
    parameter int unsigned NUM_SOURCES = 16
) (
    input logic                                     clk_i,
    input logic                                     rst_ni,
    input logic                                     run_start_i,
    input logic                                     record_sched_capture_ready_o,
    input logic           [  RECORD_ADDR_W:0]       record_sched_free_beats_o,
    input logic           [RECORD_ADDR_W-1:0]       record_sched_alloc_addr_o,
    input logic                                     sched_record_capture_i,
    input candidate_t                               sched_record_capture_cand_i,
    input logic           [RECORD_ADDR_W-1:0]       sched_record_capture_addr_i,
    input logic           [ RECORD_LEN_W-1:0]       sched_record_capture_len_i,
    input logic                                     record_merge_resolve_o,
    input pin_tag_t                                 record_merge_resolve_tag_o,
    input logic                                     sched_record_release_i,
    input logic                                     sched_record_release_dropped_i,
    input logic           [ RECORD_LEN_W-1:0]       sched_record_release_len_i,
    input trigger_type_e                            sched_record_release_type_i,
    input logic           [      EVENT_W-1:0]       sched_record_release_event_i,
    input logic           [             15:0]       sched_record_release_dead_count_i,
    input cause_mask_t                              sched_record_release_dead_causes_i,
    input logic                                     record_sched_log_full_o,
    input logic                                     m_axis_tvalid_o,
    input logic                                     m_axis_tready_i,
    input logic           [             63:0]       m_axis_tdata_o,
    input logic                                     m_axis_tlast_o,
    input logic                                     log_taken,
    input logic           [              5:0]       log_count,
    input logic           [              3:0]       capture_count,
    input logic           [              3:0]       beat_count,
    input logic           [              1:0]       beat_push,
    input logic                                     beat_pop,
    input logic                                     buffer_write,
    input logic                                     buffer_write_grant,
    input logic           [ RECORD_ROW_W-1:0]       buffer_write_row,
    input logic           [              1:0]       buffer_write_enable,
    input logic           [              1:0][63:0] buffer_write_data,
    input logic                                     capture_valid,
    input capture_entry_t                           capture_entry,
    input logic                                     capture_pop,
    input record_number_t                           restart_number,
    input record_number_t                           done_number,
    input logic           [  NUM_SOURCES-1:0]       fifo_request,
    input fifo_seq_t                                fifo_seq                          [NUM_SOURCES],
    input logic           [  NUM_SOURCES-1:0]       fifo_grant,
    input logic                                     ring_allocate,
    input logic           [              7:0]       ring_valid,
    input logic           [              2:0]       ring_tail,
    input logic                                     buffer_read,
    input logic                                     buffer_read_grant,
    input logic           [ RECORD_ROW_W-1:0]       buffer_read_row
);

  localparam int unsigned ID_SPACE = 4096;
  localparam logic [15:0] ALL_TRUNCATED = '1;

  typedef struct {
    logic [63:0] beat0;
    bit physics;
    int id;
    int len;
  } expected_t;

  function automatic int record_length(candidate_t cand);
    int length;
    length = RECORD_HEADER_BEATS;
    for (int s = 0; s < MAX_SOURCES; s++) begin
      length += int'(cand.ranges[s].count);
    end
    return length;
  endfunction

  function automatic int beat3_length(logic [63:0] beat3);
    int length;
    length = RECORD_HEADER_BEATS;
    for (int s = 0; s < MAX_SOURCES; s++) begin
      length += int'(beat3[COUNT_W*s+:COUNT_W]);
    end
    return length;
  endfunction

  // STREAM
  a_axis_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      m_axis_tvalid_o && !m_axis_tready_i |=>
      m_axis_tvalid_o && $stable(
      m_axis_tdata_o
  ) && $stable(
      m_axis_tlast_o
  ));

  a_axis_reset :
  assert property (@(posedge clk_i) !rst_ni |-> !m_axis_tvalid_o);

  // CAPTURE AND ALLOCATION
  a_capture_ready :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      sched_record_capture_i |-> record_sched_capture_ready_o);

  a_capture_depth :
  assert property (@(posedge clk_i) disable iff (!rst_ni) capture_count <= 4'(CAPTURE_DEPTH));

  a_capture_not_at_run_start :
  assert property (@(posedge clk_i) disable iff (!rst_ni) sched_record_capture_i |-> !run_start_i);

  a_capture_address :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      sched_record_capture_i |-> sched_record_capture_addr_i == record_sched_alloc_addr_o);

  a_capture_space :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      sched_record_capture_i |->
      (RECORD_ADDR_W + 1)'(sched_record_capture_len_i) <= record_sched_free_beats_o);

  a_capture_length :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      sched_record_capture_i |->
      int'(sched_record_capture_len_i) == record_length(
      sched_record_capture_cand_i
  ));

  a_free_beats_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      record_sched_free_beats_o <= (RECORD_ADDR_W + 1)'(RECORD_DEPTH));

  // RELEASE LOG
  a_log_no_overflow :
  assert property (@(posedge clk_i) disable iff (!rst_ni) sched_record_release_i |-> log_taken);

  // A release under the full flag is a dropped physics release, which joins the dropped tail or
  // takes one entry, so the log stays two entries short of its depth.
  a_log_release_when_full :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      sched_record_release_i && record_sched_log_full_o |->
      sched_record_release_type_i == TYPE_PHYSICS && sched_record_release_dropped_i);

  a_log_depth :
  assert property (@(posedge clk_i) disable iff (!rst_ni) log_count <= 6'(LOG_DEPTH - 2));

  // RECORD BUFFER PORTS
  // A port that asks again after a refusal is granted, and the grants of one cycle go to different
  // banks, so no macro is read and written in one cycle.
  a_buffer_write_wait :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      buffer_write && !buffer_write_grant ##1 buffer_write |-> buffer_write_grant);

  a_buffer_read_wait :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      buffer_read && !buffer_read_grant ##1 buffer_read |-> buffer_read_grant);

  a_buffer_banks :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      buffer_write_grant && buffer_read_grant |-> buffer_write_row[0] != buffer_read_row[0]);

  // OUTPUT BEAT FIFO
  a_beat_fifo_room :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      beat_count <= 4'd8 && 4'(beat_push) <= 4'd8 - beat_count + 4'(beat_pop));

  // RECORD ORDER
  // Copies finish in capture order and records leave in release order, so two queues of record
  // identities follow the builder from its ports alone.
  bit        copied         [ID_SPACE];
  bit        abandoned      [ID_SPACE];
  pin_tag_t  tag            [ID_SPACE];
  int        unreleased     [       $];
  int        uncopied       [       $];
  expected_t expected       [       $];
  int        next_id;
  int        beat_index;
  int        beats_expected;
  bit        short_record;
  bit        short_physics;

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      unreleased.delete();
      uncopied.delete();
      expected.delete();
      next_id = 0;
      beat_index = 0;
      beats_expected = 0;
      short_record = 0;
      short_physics = 0;
    end else begin
      if (record_merge_resolve_o) begin
        a_resolve_expected : assert (uncopied.size() != 0);
        if (uncopied.size() != 0) begin
          a_resolve_tag : assert (record_merge_resolve_tag_o == tag[uncopied[0]]);
          copied[uncopied[0]] = 1;
          void'(uncopied.pop_front());
        end
      end

      if (sched_record_release_i) begin
        expected_t entry;
        entry.beat0 = {
          sched_record_release_event_i,
          sched_record_release_type_i,
          1'b0,
          sched_record_release_dead_causes_i,
          sched_record_release_dead_count_i
        };
        entry.physics = sched_record_release_type_i == TYPE_PHYSICS;
        entry.id = -1;
        entry.len = RECORD_HEADER_BEATS;
        if (entry.physics) begin
          a_release_captured : assert (unreleased.size() != 0);
          if (unreleased.size() != 0) begin
            entry.id  = unreleased.pop_front();
            entry.len = int'(sched_record_release_len_i);
          end
        end
        if (!(entry.physics && sched_record_release_dropped_i)) begin
          expected.push_back(entry);
        end
      end

      if (sched_record_capture_i && !run_start_i) begin
        copied[next_id] = 0;
        abandoned[next_id] = 0;
        tag[next_id] = sched_record_capture_cand_i.tag;
        unreleased.push_back(next_id);
        uncopied.push_back(next_id);
        next_id = (next_id + 1) % ID_SPACE;
      end

      if (run_start_i) begin
        foreach (uncopied[i]) abandoned[uncopied[i]] = 1;
        uncopied.delete();
        unreleased.delete();
      end

      if (m_axis_tvalid_o && m_axis_tready_i) begin
        if (beat_index == 0) begin
          a_record_expected : assert (expected.size() != 0);
          if (expected.size() != 0) begin
            a_record_order : assert (m_axis_tdata_o == expected[0].beat0);
            short_physics = 0;
            if (expected[0].physics) begin
              a_copy_before_send : assert (copied[expected[0].id] || abandoned[expected[0].id]);
              short_physics = abandoned[expected[0].id];
            end
            short_record   = !expected[0].physics || short_physics;
            beats_expected = short_record ? RECORD_HEADER_BEATS : expected[0].len;
            void'(expected.pop_front());
          end
        end
        if (beat_index == 1 && short_record) begin
          a_short_truncated :
          assert (m_axis_tdata_o[63:48] == (short_physics ? ALL_TRUNCATED : '0));
        end
        if (beat_index == 3) begin
          a_record_length : assert (beat3_length(m_axis_tdata_o) == beats_expected);
        end
        a_record_last : assert (m_axis_tlast_o == (beat_index == beats_expected - 1));
        beat_index = m_axis_tlast_o ? 0 : beat_index + 1;
      end
    end
  end

  // ASSEMBLER
  // A record is taken only when offered, a refused write or FIFO request is held until granted,
  // no FIFO request comes in the 15 quiet cycles after a run start, and a ring slot is allocated
  // only when free.
  localparam int unsigned QUIET_CYCLES = 15;

  int quiet_count;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      quiet_count <= QUIET_CYCLES;
    end else if (run_start_i) begin
      quiet_count <= 0;
    end else if (quiet_count < QUIET_CYCLES) begin
      quiet_count <= quiet_count + 1;
    end
  end

  a_assembler_pop_offered :
  assert property (@(posedge clk_i) disable iff (!rst_ni) capture_pop |-> capture_valid);

  a_assembler_write_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      buffer_write && !buffer_write_grant |=> run_start_i || (buffer_write && $stable(
      buffer_write_row
  ) && $stable(
      buffer_write_enable
  ) && $stable(
      buffer_write_data
  )));

  a_assembler_quiet :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      fifo_request != '0 |-> quiet_count == QUIET_CYCLES);

  a_assembler_ring_free :
  assert property (@(posedge clk_i) disable iff (!rst_ni) ring_allocate |-> !ring_valid[ring_tail]);

  for (genvar s = 0; s < NUM_SOURCES; s++) begin : g_fifo_request
    fifo_seq_t request_seq;

    assign request_seq = fifo_seq[s];

    a_assembler_request_held :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        fifo_request[s] && !fifo_grant[s] |=> run_start_i || (fifo_request[s] && $stable(
        request_seq
    )));
  end

  // Records are taken with consecutive numbers from the restart number. Each granted write carries
  // the next beats of the oldest unwritten record, from its address plus one to the end of its
  // length, and the done number counts the records written.
  logic [RECORD_ADDR_W-1:0] assembler_addr[8];
  int assembler_length[8];
  record_number_t taken_number;
  record_number_t written_number;
  int written_beats;

  function automatic int assembler_beats(capture_entry_t entry);
    int length;
    length = RECORD_HEADER_BEATS - 1;
    for (int s = 0; s < NUM_SOURCES; s++) begin
      length += int'(entry.ranges[s].count);
    end
    return length;
  endfunction

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      taken_number   = '0;
      written_number = '0;
      written_beats  = 0;
    end else begin
      a_assembler_done : assert (done_number == written_number);
      if (run_start_i) begin
        taken_number   = restart_number;
        written_number = restart_number;
        written_beats  = 0;
      end else begin
        if (buffer_write && buffer_write_grant) begin
          logic [RECORD_ADDR_W-1:0] low;
          int beats;
          low   = {buffer_write_row, buffer_write_enable == 2'b10};
          beats = int'(buffer_write_enable[0]) + int'(buffer_write_enable[1]);
          a_assembler_write_record : assert (written_number != taken_number);
          a_assembler_write_beat :
          assert (low == assembler_addr[written_number[2:0]] + 1'b1 +
                  RECORD_ADDR_W'(written_beats) &&
                  written_beats + beats <= assembler_length[written_number[2:0]]);
          written_beats += beats;
          if (written_beats >= assembler_length[written_number[2:0]]) begin
            written_number = written_number + 1'b1;
            written_beats  = 0;
          end
        end
        if (capture_pop) begin
          a_assembler_number : assert (capture_entry.number == taken_number);
          assembler_addr[taken_number[2:0]] = capture_entry.addr;
          assembler_length[taken_number[2:0]] = assembler_beats(capture_entry);
          taken_number = taken_number + 1'b1;
        end
      end
    end
  end

  // COVER POINTS
  cover_log_full :
  cover property (@(posedge clk_i) disable iff (!rst_ni) record_sched_log_full_o);

  cover_stream_stall :
  cover property (@(posedge clk_i) disable iff (!rst_ni) m_axis_tvalid_o && !m_axis_tready_i);

endmodule

bind sgt_record sgt_record_checker #(
    .NUM_SOURCES(NUM_SOURCES)
) u_record_checker (
    .clk_i                             (clk_i),
    .rst_ni                            (rst_ni),
    .run_start_i                       (run_start_i),
    .record_sched_capture_ready_o      (record_sched_capture_ready_o),
    .record_sched_free_beats_o         (record_sched_free_beats_o),
    .record_sched_alloc_addr_o         (record_sched_alloc_addr_o),
    .sched_record_capture_i            (sched_record_capture_i),
    .sched_record_capture_cand_i       (sched_record_capture_cand_i),
    .sched_record_capture_addr_i       (sched_record_capture_addr_i),
    .sched_record_capture_len_i        (sched_record_capture_len_i),
    .record_merge_resolve_o            (record_merge_resolve_o),
    .record_merge_resolve_tag_o        (record_merge_resolve_tag_o),
    .sched_record_release_i            (sched_record_release_i),
    .sched_record_release_dropped_i    (sched_record_release_dropped_i),
    .sched_record_release_len_i        (sched_record_release_len_i),
    .sched_record_release_type_i       (sched_record_release_type_i),
    .sched_record_release_event_i      (sched_record_release_event_i),
    .sched_record_release_dead_count_i (sched_record_release_dead_count_i),
    .sched_record_release_dead_causes_i(sched_record_release_dead_causes_i),
    .record_sched_log_full_o           (record_sched_log_full_o),
    .m_axis_tvalid_o                   (m_axis_tvalid_o),
    .m_axis_tready_i                   (m_axis_tready_i),
    .m_axis_tdata_o                    (m_axis_tdata_o),
    .m_axis_tlast_o                    (m_axis_tlast_o),
    .log_taken                         (u_log.push || u_log.merge),
    .log_count                         (u_log.count_q),
    .capture_count                     (u_capture.count_q),
    .beat_count                        (u_output.fifo_count_q),
    .beat_push                         (u_output.push_count),
    .beat_pop                          (u_output.fifo_pop),
    .buffer_write                      (assembler_buffer_write),
    .buffer_write_grant                (buffer_assembler_grant),
    .buffer_write_row                  (assembler_buffer_row),
    .buffer_write_enable               (assembler_buffer_enable),
    .buffer_write_data                 (assembler_buffer_data),
    .capture_valid                     (capture_assembler_valid),
    .capture_entry                     (capture_assembler_entry),
    .capture_pop                       (assembler_capture_pop),
    .restart_number                    (log_capture_release_number),
    .done_number                       (assembler_done_number),
    .fifo_request                      (record_fifo_req_o),
    .fifo_seq                          (record_fifo_seq_o),
    .fifo_grant                        (fifo_record_gnt_i),
    .ring_allocate                     (u_assembler.allocate),
    .ring_valid                        (u_assembler.slot_valid_q),
    .ring_tail                         (u_assembler.tail_q),
    .buffer_read                       (output_buffer_read),
    .buffer_read_grant                 (buffer_output_grant),
    .buffer_read_row                   (output_buffer_row)
);
