// Capture queue of admitted candidates and record buffer allocation.
module sgt_record_capture
  import sgt_pkg::*;
  import sgt_record_pkg::*;
(
    input  logic                               clk_i,
    input  logic                               rst_ni,
    input  logic                               run_start_i,
    // admission
    output logic                               record_sched_capture_ready_o,
    output logic           [  RECORD_ADDR_W:0] record_sched_free_beats_o,
    output logic           [RECORD_ADDR_W-1:0] record_sched_alloc_addr_o,
    input  logic                               sched_record_capture_i,
    /* verilator lint_off UNUSEDSIGNAL */  // the spare bit is not recorded
    input  candidate_t                         sched_record_capture_cand_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic           [RECORD_ADDR_W-1:0] sched_record_capture_addr_i,
    input  logic           [ RECORD_LEN_W-1:0] sched_record_capture_len_i,
    // run start restarts allocation behind the last release
    input  logic           [  RECORD_ADDR_W:0] log_capture_release_ptr_i,
    input  record_number_t                     log_capture_release_number_i,
    // space given back by the output stage
    input  logic           [  RECORD_ADDR_W:0] output_capture_free_len_i,
    // queue head to the assembler
    output logic                               capture_assembler_valid_o,
    output capture_entry_t                     capture_assembler_entry_o,
    input  logic                               assembler_capture_pop_i
);

  localparam logic [RECORD_ADDR_W:0] BUFFER_BEATS = (RECORD_ADDR_W + 1)'(RECORD_DEPTH);
  localparam logic [CAPTURE_PTR_W:0] QUEUE_FULL = (CAPTURE_PTR_W + 1)'(CAPTURE_DEPTH);

  capture_entry_t                     queue_q      [CAPTURE_DEPTH];
  logic           [CAPTURE_PTR_W-1:0] write_ptr_q;
  logic           [CAPTURE_PTR_W-1:0] read_ptr_q;
  logic           [  CAPTURE_PTR_W:0] count_q;
  logic           [  CAPTURE_PTR_W:0] count_d;
  logic           [  CAPTURE_PTR_W:0] count_kept;
  logic           [  CAPTURE_PTR_W:0] count_popped;
  record_number_t                     number_q;
  logic           [  RECORD_ADDR_W:0] alloc_ptr_q;
  logic           [  RECORD_ADDR_W:0] alloc_ptr_d;
  logic           [  RECORD_ADDR_W:0] free_ptr_q;
  logic           [  RECORD_ADDR_W:0] free_ptr_d;
  logic           [  RECORD_ADDR_W:0] free_beats_q;
  logic                               ready_q;
  logic                               push;
  logic                               pop;
  capture_entry_t                     push_entry;

  // PUSH AND POP
  assign push = sched_record_capture_i && (count_q != QUEUE_FULL) && !run_start_i;
  assign pop  = assembler_capture_pop_i && (count_q != '0) && !run_start_i;

  always_comb begin
    push_entry.beat1.truncated = sched_record_capture_cand_i.truncated;
    push_entry.beat1.ref_time = sched_record_capture_cand_i.ref_time;
    push_entry.beat2.matched = sched_record_capture_cand_i.matched;
    push_entry.beat2.accepted = sched_record_capture_cand_i.accepted;
    push_entry.beat2.late = sched_record_capture_cand_i.late;
    push_entry.beat2.incomplete = sched_record_capture_cand_i.incomplete;
    push_entry.ranges = sched_record_capture_cand_i.ranges;
    push_entry.tag = sched_record_capture_cand_i.tag;
    push_entry.addr = sched_record_capture_addr_i;
    push_entry.number = number_q;
  end

  always_ff @(posedge clk_i) begin
    if (push) begin
      queue_q[write_ptr_q] <= push_entry;
    end
  end

  // The pop comes late from the assembler grant, so it only selects between two counts formed
  // without it, and the ready flag is compared on each of them.
  always_comb begin
    if (run_start_i) begin
      count_kept   = '0;
      count_popped = '0;
    end else begin
      count_kept   = count_q + (CAPTURE_PTR_W + 1)'(push);
      count_popped = count_q + (CAPTURE_PTR_W + 1)'(push) - (CAPTURE_PTR_W + 1)'(1);
    end
  end

  assign count_d = pop ? count_popped : count_kept;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      write_ptr_q <= '0;
      read_ptr_q <= '0;
      count_q <= '0;
      ready_q <= 1'b1;
    end else begin
      if (run_start_i) begin
        write_ptr_q <= '0;
        read_ptr_q  <= '0;
      end else begin
        if (push) begin
          write_ptr_q <= write_ptr_q + 1'b1;
        end
        if (pop) begin
          read_ptr_q <= read_ptr_q + 1'b1;
        end
      end
      count_q <= count_d;
      ready_q <= pop ? (count_popped != QUEUE_FULL) : (count_kept != QUEUE_FULL);
    end
  end

  assign capture_assembler_valid_o = count_q != '0;
  assign capture_assembler_entry_o = queue_q[read_ptr_q];
  assign record_sched_capture_ready_o = ready_q;

  // RECORD NUMBERS
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      number_q <= '0;
    end else if (run_start_i) begin
      number_q <= log_capture_release_number_i;
    end else if (push) begin
      number_q <= number_q + 1'b1;
    end
  end

  // ALLOCATION
  // Run start reclaims everything allocated after the last release.
  always_comb begin
    alloc_ptr_d = alloc_ptr_q;
    if (run_start_i) begin
      alloc_ptr_d = log_capture_release_ptr_i;
    end else if (push) begin
      alloc_ptr_d = alloc_ptr_q + (RECORD_ADDR_W + 1)'(sched_record_capture_len_i);
    end
  end

  assign free_ptr_d = free_ptr_q + output_capture_free_len_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      alloc_ptr_q  <= '0;
      free_ptr_q   <= '0;
      free_beats_q <= BUFFER_BEATS;
    end else begin
      alloc_ptr_q  <= alloc_ptr_d;
      free_ptr_q   <= free_ptr_d;
      free_beats_q <= free_ptr_d - alloc_ptr_d + BUFFER_BEATS;
    end
  end

  assign record_sched_free_beats_o = free_beats_q;
  assign record_sched_alloc_addr_o = alloc_ptr_q[RECORD_ADDR_W-1:0];

endmodule
