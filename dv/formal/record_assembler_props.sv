// Proof wrapper of the record assembler with two sources.
`include "invariant.svh"

module record_assembler_props
  import sgt_pkg::*;
  import sgt_record_pkg::*;
#(
    parameter int unsigned SOURCES = 2
) (
    input logic                                  clk_i,
    input logic                                  rst_ni,
    input logic                                  run_start_i,
    input record_number_t                        restart_number_i,
    input logic                                  capture_valid_i,
    input capture_entry_t                        capture_entry_i,
    input logic           [     SOURCES-1:0]     fifo_grant_i,
    input logic           [     SOURCES-1:0]     fifo_valid_i,
    input prim_t                                 fifo_prim_i        [SOURCES],
    input logic                                  buffer_grant_i
);

  localparam int unsigned RING_DEPTH = 8;
  localparam int unsigned RING_PTR_W = 3;
  localparam int unsigned MODEL_DEPTH = 8;
  localparam int unsigned MODEL_W = 3;
  localparam int unsigned LEN_W = 6;
  localparam int unsigned HEADER_WRITES = 3;  // beat 0 of a record is written at release
  localparam int unsigned QUIET = 15;
  localparam int unsigned QUIET_W = 4;

  typedef logic [LEN_W-1:0] len_t;
  typedef logic [RECORD_ADDR_W-1:0] addr_t;
  typedef logic [RING_PTR_W-1:0] ring_ptr_t;

  logic pop;
  logic [SOURCES-1:0] fifo_request;
  fifo_seq_t fifo_seq[SOURCES];
  logic write;
  logic [RECORD_ROW_W-1:0] write_row;
  logic [1:0] write_enable;
  logic [1:0][63:0] write_data;
  record_number_t done_number;
  logic resolve;
  pin_tag_t resolve_tag;

  sgt_record_assembler #(
      .NUM_SOURCES(SOURCES)
  ) u_assembler (
      .clk_i                         (clk_i),
      .rst_ni                        (rst_ni),
      .run_start_i                   (run_start_i),
      .log_assembler_restart_number_i(restart_number_i),
      .capture_assembler_valid_i     (capture_valid_i),
      .capture_assembler_entry_i     (capture_entry_i),
      .assembler_capture_pop_o       (pop),
      .record_fifo_req_o             (fifo_request),
      .record_fifo_seq_o             (fifo_seq),
      .fifo_record_gnt_i             (fifo_grant_i),
      .fifo_record_valid_i           (fifo_valid_i),
      .fifo_record_prim_i            (fifo_prim_i),
      .assembler_buffer_write_o      (write),
      .assembler_buffer_row_o        (write_row),
      .assembler_buffer_enable_o     (write_enable),
      .assembler_buffer_data_o       (write_data),
      .buffer_assembler_grant_i      (buffer_grant_i),
      .assembler_done_number_o       (done_number),
      .record_merge_resolve_o        (resolve),
      .record_merge_resolve_tag_o    (resolve_tag)
  );

  // RESET AND HISTORY
  logic init_q = 1'b1;

  always_ff @(posedge clk_i) begin
    init_q <= 1'b0;
  end

  function automatic len_t entry_length(capture_entry_t entry);
    len_t length;
    length = len_t'(HEADER_WRITES);
    for (int s = 0; s < SOURCES; s++) begin
      length = length + len_t'(entry.ranges[s].count);
    end
    return length;
  endfunction

  // MODEL OF THE RECORDS IN FLIGHT
  // Taken records are numbered in capture order from the restart number. The model keeps the tag,
  // address and length of the last eight and follows the buffer writes from the ports alone: the
  // record being written and the beats of it written so far.
  record_number_t next_q;
  record_number_t written_q;
  len_t beats_q;
  pin_tag_t tag_q[MODEL_DEPTH];
  addr_t addr_q[MODEL_DEPTH];
  len_t length_q[MODEL_DEPTH];
  logic finished_q;
  logic [QUIET_W-1:0] since_q;

  logic write_go;
  logic [RECORD_ADDR_W-1:0] write_low;
  len_t write_beats;
  len_t written_length;
  addr_t written_addr;
  logic write_finish;

  assign write_go = write && buffer_grant_i;
  assign write_low = {write_row, write_enable == 2'b10};
  assign write_beats = len_t'(write_enable[0]) + len_t'(write_enable[1]);
  assign written_length = length_q[written_q[MODEL_W-1:0]];
  assign written_addr = addr_q[written_q[MODEL_W-1:0]];
  assign write_finish = write_go && (beats_q + write_beats == written_length);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      next_q <= '0;
      written_q <= '0;
      beats_q <= '0;
      finished_q <= 1'b0;
      since_q <= QUIET_W'(QUIET);
    end else if (run_start_i) begin
      next_q <= restart_number_i;
      written_q <= restart_number_i;
      beats_q <= '0;
      finished_q <= 1'b0;
      since_q <= '0;
    end else begin
      finished_q <= write_finish;
      if (since_q != QUIET_W'(QUIET)) begin
        since_q <= since_q + 1'b1;
      end
      if (pop) begin
        next_q <= next_q + 1'b1;
      end
      if (write_finish) begin
        written_q <= written_q + 1'b1;
        beats_q   <= '0;
      end else if (write_go) begin
        beats_q <= beats_q + write_beats;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int n = 0; n < MODEL_DEPTH; n++) begin
        tag_q[n] <= '0;
        addr_q[n] <= '0;
        length_q[n] <= len_t'(HEADER_WRITES);
      end
    end else if (pop) begin
      tag_q[next_q[MODEL_W-1:0]] <= capture_entry_i.tag;
      addr_q[next_q[MODEL_W-1:0]] <= capture_entry_i.addr;
      length_q[next_q[MODEL_W-1:0]] <= entry_length(capture_entry_i);
    end
  end

  // The write request and the FIFO request of the previous cycle.
  logic write_wait_q;
  logic [RECORD_ROW_W-1:0] write_row_q;
  logic [1:0] write_enable_q;
  logic [1:0][63:0] write_data_q;
  logic [SOURCES-1:0] request_wait_q;
  fifo_seq_t request_seq_q[SOURCES];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      write_wait_q <= 1'b0;
      write_row_q <= '0;
      write_enable_q <= '0;
      write_data_q <= '0;
      request_wait_q <= '0;
      for (int s = 0; s < SOURCES; s++) begin
        request_seq_q[s] <= '0;
      end
    end else begin
      write_wait_q <= write && !buffer_grant_i;
      write_row_q <= write_row;
      write_enable_q <= write_enable;
      write_data_q <= write_data;
      request_wait_q <= fifo_request & ~fifo_grant_i;
      request_seq_q <= fifo_seq;
    end
  end

  // ENVIRONMENT
  // The capture queue hands out consecutive numbers from the restart number and counts of at most
  // a window each. Grants answer requests, and FIFO returns are free, as the beat data is not
  // followed here.
  assume property (@(posedge clk_i) rst_ni == !init_q);
  assume property (@(posedge clk_i) !pop || capture_entry_i.number == next_q);
  assume property (@(posedge clk_i) (fifo_grant_i & ~fifo_request) == '0);

  for (genvar s = 0; s < SOURCES; s++) begin : g_range
    assume property (@(posedge clk_i)
        capture_entry_i.ranges[s].count <= COUNT_W'(WINDOW_DEPTH));
  end

  // INVARIANTS
  // Each task of record_assembler.sby asserts a few groups and assumes the rest one cycle earlier
  // (see invariant.svh), and every group is asserted in exactly one task.

  // HANDSHAKES
  // A record is taken only when offered, a refused write or FIFO request is held unchanged until
  // granted, and no FIFO request is made in the quiet cycles after a run start.
  `INVARIANT(1, g_pop_offered, !rst_ni || !pop || capture_valid_i)
  `INVARIANT(1, g_write_held, !rst_ni || run_start_i || !write_wait_q || (write
      && write_row == write_row_q && write_enable == write_enable_q && write_data == write_data_q))
  `INVARIANT(1, g_quiet, !rst_ni || fifo_request == '0 || since_q == QUIET_W'(QUIET))

  for (genvar s = 0; s < SOURCES; s++) begin : g_request
    `INVARIANT(1, g_request_held, !rst_ni || run_start_i || !request_wait_q[s]
        || (fifo_request[s] && fifo_seq[s] == request_seq_q[s]))
  end

  // BUFFER WRITES
  // A granted write carries the next beats of the record being written, from its address plus one
  // up to the end of its length, so every beat is written exactly once, in order, and none
  // outside the space of its record.
  `INVARIANT(2, g_write_beats, !rst_ni || !write_go || (write_enable != 2'b00
      && written_q != next_q
      && write_low == written_addr + addr_t'(1) + addr_t'(beats_q)
      && beats_q + write_beats <= written_length))

  // RECORDS
  // A record resolves in the cycle after its last beat is written, with its own tag, and the done
  // number counts the records written.
  `INVARIANT(3, g_resolve, !rst_ni || resolve == finished_q)
  `INVARIANT(3, g_resolve_tag, !rst_ni || !resolve
      || resolve_tag == tag_q[MODEL_W'(written_q - 1'b1)])
  `INVARIANT(3, g_done, !rst_ni || done_number == written_q)

  // RING
  // A slot is allocated only when free.
  `INVARIANT(4, g_ring_free, !rst_ni || !u_assembler.allocate
      || !u_assembler.slot_valid_q[u_assembler.tail_q])

`ifdef COVER
  cover property (@(posedge clk_i) rst_ni && resolve
      && length_q[MODEL_W'(written_q - 1'b1)] > len_t'(HEADER_WRITES));
  cover property (@(posedge clk_i) rst_ni && u_assembler.ring_count_q == 4'(RING_DEPTH));
`endif

  // INDUCTION HELPERS
  // Positions are a record number and a beat index from the record address plus one.
  typedef struct packed {
    record_number_t number;
    addr_t index;
  } position_t;

  function automatic position_t position_of(record_number_t number, addr_t addr);
    position_t place;
    place.number = number;
    place.index  = addr - addr_q[number[MODEL_W-1:0]] - addr_t'(1);
    return place;
  endfunction

  function automatic logic position_last(position_t place);
    return place.index == addr_t'(length_q[place.number[MODEL_W-1:0]]) - addr_t'(1);
  endfunction

  function automatic logic position_inside(position_t place);
    return place.index < addr_t'(length_q[place.number[MODEL_W-1:0]])
        && record_number_t'(place.number - written_q) < record_number_t'(next_q - written_q);
  endfunction

  function automatic position_t position_next(position_t place);
    position_t step;
    step = place;
    if (position_last(place)) begin
      step.number = place.number + 1'b1;
      step.index  = '0;
    end else begin
      step.index = place.index + 1'b1;
    end
    return step;
  endfunction

  // Records in flight stay fewer than the model holds, and the write position is inside them.
  position_t write_place;

  assign write_place.number = written_q;
  assign write_place.index  = addr_t'(beats_q);

  `INVARIANT(5, g_in_flight, !rst_ni || record_number_t'(next_q - written_q) < record_number_t'(6))

  for (genvar n = 0; n < MODEL_DEPTH; n++) begin : g_model
    `INVARIANT(5, g_length, !rst_ni || (length_q[n] >= len_t'(HEADER_WRITES)
        && length_q[n] <= len_t'(HEADER_WRITES + SOURCES * WINDOW_DEPTH)))
  end
  `INVARIANT(5, g_write_inside, !rst_ni || written_q == next_q || (beats_q < written_length))
  `INVARIANT(5, g_write_idle, !rst_ni || written_q != next_q || beats_q == '0)
  `INVARIANT(1, g_quiet_bound, !rst_ni || since_q <= QUIET_W'(QUIET))
  `INVARIANT(1, g_quiet_count, !rst_ni || u_assembler.quiet_q == QUIET_W'(QUIET) - since_q)
  `INVARIANT(3, g_resolve_register, !rst_ni || u_assembler.resolve_q == finished_q)
  `INVARIANT(3, g_done_register, !rst_ni || u_assembler.done_q == written_q)
  `INVARIANT(3, g_resolve_tag_register, !rst_ni || !finished_q
      || u_assembler.resolve_tag_q == tag_q[MODEL_W'(written_q - 1'b1)])

  // The write register holds the oldest beats of the record being written.
  logic wreg_valid;
  logic [1:0] wreg_enable;
  position_t wreg_low;
  position_t wreg_high;

  assign wreg_valid  = u_assembler.wreg_valid_q;
  assign wreg_enable = u_assembler.wreg_enable_q;
  assign wreg_low = position_of(
      u_assembler.wreg_number_q, {u_assembler.wreg_row_q, wreg_enable == 2'b10}
  );
  assign wreg_high = position_of(
      u_assembler.wreg_number_q, {u_assembler.wreg_row_q, wreg_enable[1]}
  );

  `INVARIANT(6, g_write_register_empty, !rst_ni || wreg_valid || (wreg_enable == '0 && !u_assembler.wreg_sealed_q))
  `INVARIANT(6, g_write_register, !rst_ni || !wreg_valid || (wreg_enable != '0 && wreg_low == write_place
      && position_inside(wreg_high) && u_assembler.wreg_sealed_q == position_last(wreg_high)
      && u_assembler.wreg_tag_q == tag_q[written_q[MODEL_W-1:0]]
      && (wreg_enable != 2'b11 || !position_last(wreg_low))))

  // The ring holds a run of consecutive valid slots from the head, each one beat after the one
  // before, and the first follows the write register. Slots are named by their place, and their
  // offset from the head gives their order.
  logic [RING_PTR_W:0] ring_count;
  ring_ptr_t head;
  position_t ring_start;
  position_t slot_place[RING_DEPTH];
  logic [RING_PTR_W:0] slot_offset[RING_DEPTH];

  assign ring_count = u_assembler.ring_count_q;
  assign head = u_assembler.head_q;
  assign ring_start = wreg_valid ? position_next(wreg_high) : write_place;

  `INVARIANT(4, g_ring_bound, !rst_ni || ring_count <= (RING_PTR_W + 1)'(RING_DEPTH))
  `INVARIANT(4, g_ring_tail, !rst_ni || u_assembler.tail_q == head + ring_ptr_t'(ring_count))

  for (genvar i = 0; i < RING_DEPTH; i++) begin : g_slot
    localparam int unsigned PRIOR = (i + RING_DEPTH - 1) % RING_DEPTH;

    assign slot_offset[i] = (RING_PTR_W + 1)'(ring_ptr_t'(ring_ptr_t'(i) - head));
    assign slot_place[i] = position_of(u_assembler.slot_q[i].number, u_assembler.slot_q[i].addr);

    `INVARIANT(4, g_slot_valid, !rst_ni
        || u_assembler.slot_valid_q[i] == (slot_offset[i] < ring_count))
    `INVARIANT(70 + i, g_slot_inside, !rst_ni || !u_assembler.slot_valid_q[i]
        || (position_inside(slot_place[i])
        && u_assembler.slot_q[i].last == position_last(slot_place[i])
        && u_assembler.slot_q[i].tag == tag_q[u_assembler.slot_q[i].number[MODEL_W-1:0]]))
    `INVARIANT(80 + i, g_slot_first, !rst_ni || !u_assembler.slot_valid_q[i]
        || slot_offset[i] != '0 || slot_place[i] == ring_start)
    `INVARIANT(90 + i, g_slot_next, !rst_ni || !u_assembler.slot_valid_q[i]
        || slot_offset[i] == '0 || slot_place[i] == position_next(slot_place[PRIOR]))
  end

  // The working record continues after the last beat in the ring, the write register or the write
  // position, and its phase and counts give the beats it still has to issue.
  localparam logic [1:0] PHASE_BEAT1 = 2'd0;
  localparam logic [1:0] PHASE_BEAT2 = 2'd1;
  localparam logic [1:0] PHASE_BEAT3 = 2'd2;
  localparam logic [1:0] PHASE_PRIMS = 2'd3;

  logic active;
  logic [1:0] phase;
  capture_entry_t work;
  position_t issued;
  position_t work_place;
  len_t work_left;
  len_t work_length;

  assign active = u_assembler.active_q;
  assign phase  = u_assembler.phase_q;
  assign work = u_assembler.work_q;
  assign work_place = position_of(work.number, u_assembler.beat_addr_q);

  ring_ptr_t tail_last;
  position_t tail_place;

  assign tail_last = u_assembler.tail_q - 1'b1;
  assign tail_place = position_of(
      u_assembler.slot_q[tail_last].number, u_assembler.slot_q[tail_last].addr
  );
  assign issued = (ring_count != '0) ? position_next(tail_place) : ring_start;

  always_comb begin
    work_length = entry_length(work);
    work_left = len_t'(u_assembler.left_q);
    for (int s = 0; s < SOURCES; s++) begin
      if (u_assembler.sources_left_q[s]) begin
        work_left = work_left + len_t'(work.ranges[s].count);
      end
    end
  end

  `INVARIANT(10, g_idle, !rst_ni || active || (issued.number == next_q && issued.index == '0
      && phase == PHASE_BEAT1))
  `INVARIANT(10, g_work, !rst_ni || !active || (work.number == next_q - 1'b1
      && work_place == issued && work_place.index < addr_t'(work_length)
      && length_q[work.number[MODEL_W-1:0]] == work_length
      && tag_q[work.number[MODEL_W-1:0]] == work.tag))
  `INVARIANT(11, g_beat1, !rst_ni || !active || phase != PHASE_BEAT1
      || work_place.index == addr_t'(0))
  `INVARIANT(11, g_beat2, !rst_ni || !active || phase != PHASE_BEAT2
      || work_place.index == addr_t'(1))
  `INVARIANT(11, g_beat3, !rst_ni || !active || phase != PHASE_BEAT3
      || work_place.index == addr_t'(2))
  `INVARIANT(11, g_primitives, !rst_ni || !active || phase != PHASE_PRIMS
      || (u_assembler.left_q != '0 && u_assembler.source_q < SOURCE_W'(SOURCES)
      && u_assembler.left_q <= work.ranges[u_assembler.source_q].count
      && work_place.index + addr_t'(work_left) == addr_t'(work_length)))

  for (genvar s = 0; s < SOURCES; s++) begin : g_left
    `INVARIANT(11, g_sources_left, !rst_ni || !active || phase != PHASE_PRIMS
        || !u_assembler.sources_left_q[s]
        || (SOURCE_W'(s) > u_assembler.source_q && work.ranges[s].count != '0))
  end

endmodule
