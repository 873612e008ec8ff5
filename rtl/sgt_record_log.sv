// Release log: one entry per strobe or dropped trigger, taken by the output stage in order.
module sgt_record_log
  import sgt_pkg::*;
  import sgt_record_pkg::*;
#(
    parameter int unsigned DEPTH  = LOG_DEPTH,
    parameter int unsigned MARGIN = LOG_MARGIN
) (
    input  logic                               clk_i,
    input  logic                               rst_ni,
    input  logic                               run_start_i,
    // release from the scheduler
    input  logic                               sched_record_release_i,
    input  logic                               sched_record_release_dropped_i,
    input  logic           [RECORD_ADDR_W-1:0] sched_record_release_addr_i,
    input  logic           [ RECORD_LEN_W-1:0] sched_record_release_len_i,
    input  trigger_type_e                      sched_record_release_type_i,
    input  logic           [      EVENT_W-1:0] sched_record_release_event_i,
    input  logic           [             15:0] sched_record_release_dead_count_i,
    input  cause_mask_t                        sched_record_release_dead_causes_i,
    input  coarse_t                            sched_record_release_slot_i,
    output logic                               record_sched_log_full_o,
    // released space and numbers, for the run start of the capture side
    output logic           [  RECORD_ADDR_W:0] log_capture_release_ptr_o,
    output record_number_t                     log_capture_release_number_o,
    // copy progress
    input  record_number_t                     assembler_log_done_number_i,
    // head to the output stage
    output logic                               log_output_valid_o,
    output log_entry_t                         log_output_entry_o,
    input  logic                               output_log_pop_i
);

  localparam int unsigned PTR_W = $clog2(DEPTH);
  localparam logic [PTR_W:0] FULL_COUNT = (PTR_W + 1)'(DEPTH);
  localparam logic [PTR_W:0] FULL_MARK = (PTR_W + 1)'(DEPTH - MARGIN);

  log_entry_t                         log_q            [DEPTH];
  logic           [        DEPTH-1:0] abandoned_q;
  logic           [        PTR_W-1:0] write_ptr_q;
  logic           [        PTR_W-1:0] read_ptr_q;
  logic           [          PTR_W:0] count_q;
  logic           [          PTR_W:0] count_d;
  logic                               full_q;
  logic           [  RECORD_ADDR_W:0] release_ptr_q;
  logic           [  RECORD_ADDR_W:0] release_ptr_d;
  record_number_t                     release_number_q;
  record_number_t                     release_number_d;
  logic                               push;
  logic                               merge;
  logic           [        PTR_W-1:0] tail_ptr;
  logic                               tail_drop_q;
  logic           [  RECORD_ADDR_W:0] tail_len_q;
  logic                               pop;
  logic                               physics;
  log_entry_t                         push_entry;
  logic           [RECORD_ADDR_W-1:0] beat_first;
  logic           [RECORD_ADDR_W-1:0] beat_last;

  // PUSH AND MERGE
  // A dropped record joins a dropped tail entry, so a run of drops under backpressure takes one
  // entry. The tail is merged only while the output stage cannot be taking it.
  assign tail_ptr = write_ptr_q - 1'b1;
  assign merge = sched_record_release_i && physics && sched_record_release_dropped_i &&
      tail_drop_q && (count_q >= (PTR_W + 1)'(2));
  assign push = sched_record_release_i && !merge && (count_q != FULL_COUNT);
  assign pop = output_log_pop_i && (count_q != '0);
  assign physics = sched_record_release_type_i == TYPE_PHYSICS;
  assign beat_first = sched_record_release_addr_i + 1'b1;
  assign beat_last = sched_record_release_addr_i + RECORD_ADDR_W'(sched_record_release_len_i) - 1'b1;

  always_comb begin
    push_entry.dropped = sched_record_release_dropped_i;
    push_entry.abandoned = 1'b0;
    push_entry.trigger_type = sched_record_release_type_i;
    push_entry.event_number = sched_record_release_event_i;
    push_entry.dead_count = sched_record_release_dead_count_i;
    push_entry.dead_causes = sched_record_release_dead_causes_i;
    push_entry.slot = sched_record_release_slot_i;
    push_entry.len = (RECORD_ADDR_W + 1)'(sched_record_release_len_i);
    push_entry.row_first = beat_first[RECORD_ADDR_W-1:1];
    push_entry.row_last = beat_last[RECORD_ADDR_W-1:1];
    push_entry.first_odd = beat_first[0];
    push_entry.last_odd = beat_last[0];
    push_entry.number = release_number_q;
  end

  always_ff @(posedge clk_i) begin
    if (push) begin
      log_q[write_ptr_q] <= push_entry;
    end
    if (merge) begin
      log_q[tail_ptr].len <= tail_len_q + (RECORD_ADDR_W + 1)'(sched_record_release_len_i);
      log_q[tail_ptr].number <= release_number_q;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tail_drop_q <= 1'b0;
      tail_len_q  <= '0;
    end else if (push) begin
      tail_drop_q <= physics && sched_record_release_dropped_i;
      tail_len_q  <= (RECORD_ADDR_W + 1)'(sched_record_release_len_i);
    end else if (merge) begin
      tail_len_q <= tail_len_q + (RECORD_ADDR_W + 1)'(sched_record_release_len_i);
    end
  end

  // ABANDONED COPIES
  // Run start cuts short the copy of every record not yet copied, released ones included.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      abandoned_q <= '0;
    end else begin
      for (int i = 0; i < DEPTH; i++) begin
        if ((push && (write_ptr_q == PTR_W'(i))) || (merge && (tail_ptr == PTR_W'(i)))) begin
          abandoned_q[i] <= run_start_i && physics &&
              !record_copied(release_number_q, assembler_log_done_number_i);
        end else if (run_start_i && (log_q[i].trigger_type == TYPE_PHYSICS) && !record_copied(
                log_q[i].number, assembler_log_done_number_i
            )) begin
          abandoned_q[i] <= 1'b1;
        end
      end
    end
  end

  // POINTERS
  assign count_d = count_q + (PTR_W + 1)'(push) - (PTR_W + 1)'(pop);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      write_ptr_q <= '0;
      read_ptr_q <= '0;
      count_q <= '0;
      full_q <= 1'b0;
    end else begin
      if (push) begin
        write_ptr_q <= write_ptr_q + 1'b1;
      end
      if (pop) begin
        read_ptr_q <= read_ptr_q + 1'b1;
      end
      count_q <= count_d;
      full_q  <= count_d > FULL_MARK;
    end
  end

  assign record_sched_log_full_o = full_q;

  always_comb begin
    log_output_entry_o = log_q[read_ptr_q];
    log_output_entry_o.abandoned = abandoned_q[read_ptr_q];
  end
  assign log_output_valid_o = count_q != '0;

  // RELEASED SPACE
  always_comb begin
    release_ptr_d = release_ptr_q;
    release_number_d = release_number_q;
    if ((push || merge) && physics) begin
      release_ptr_d = release_ptr_q + (RECORD_ADDR_W + 1)'(sched_record_release_len_i);
      release_number_d = release_number_q + 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      release_ptr_q <= '0;
      release_number_q <= '0;
    end else begin
      release_ptr_q <= release_ptr_d;
      release_number_q <= release_number_d;
    end
  end

  assign log_capture_release_ptr_o = release_ptr_d;
  assign log_capture_release_number_o = release_number_d;

endmodule
