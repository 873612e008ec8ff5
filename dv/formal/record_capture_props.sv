// Proof wrapper of the capture queue and the record buffer allocation at full size.
module record_capture_props
  import sgt_pkg::*;
  import sgt_record_pkg::*;
(
    input logic                               clk_i,
    input logic                               rst_ni,
    input logic                               run_start_i,
    input logic                               sched_record_capture_i,
    input candidate_t                         sched_record_capture_cand_i,
    input logic           [RECORD_ADDR_W-1:0] sched_record_capture_addr_i,
    input logic           [ RECORD_LEN_W-1:0] sched_record_capture_len_i,
    input logic           [  RECORD_ADDR_W:0] log_capture_release_ptr_i,
    input record_number_t                     log_capture_release_number_i,
    input logic           [  RECORD_ADDR_W:0] output_capture_free_len_i,
    input logic                               assembler_capture_pop_i
);

  localparam logic [RECORD_ADDR_W:0] BUFFER_BEATS = (RECORD_ADDR_W + 1)'(RECORD_DEPTH);

  typedef logic [RECORD_ADDR_W:0] pointer_t;

  logic ready;
  pointer_t free_beats;
  logic [RECORD_ADDR_W-1:0] alloc_addr;
  logic head_valid;
  capture_entry_t head;

  sgt_record_capture u_capture (
      .clk_i                       (clk_i),
      .rst_ni                      (rst_ni),
      .run_start_i                 (run_start_i),
      .record_sched_capture_ready_o(ready),
      .record_sched_free_beats_o   (free_beats),
      .record_sched_alloc_addr_o   (alloc_addr),
      .sched_record_capture_i      (sched_record_capture_i),
      .sched_record_capture_cand_i (sched_record_capture_cand_i),
      .sched_record_capture_addr_i (sched_record_capture_addr_i),
      .sched_record_capture_len_i  (sched_record_capture_len_i),
      .log_capture_release_ptr_i   (log_capture_release_ptr_i),
      .log_capture_release_number_i(log_capture_release_number_i),
      .output_capture_free_len_i   (output_capture_free_len_i),
      .capture_assembler_valid_o   (head_valid),
      .capture_assembler_entry_o   (head),
      .assembler_capture_pop_i     (assembler_capture_pop_i)
  );

  // RESET AND HISTORY
  logic init_q = 1'b1;

  always_ff @(posedge clk_i) begin
    init_q <= 1'b0;
  end

  // The model keeps the allocation and free pointers from the ports: a capture allocates its
  // length, run start goes back to the release pointer, and the output stage gives space back.
  pointer_t alloc_q;
  pointer_t free_q;
  pointer_t release_q;
  pointer_t alloc_d;
  pointer_t free_d;
  pointer_t in_use;
  logic [3:0] queued_q;
  logic capture;

  assign capture = sched_record_capture_i && !run_start_i;
  assign in_use = alloc_q - free_q;

  always_comb begin
    alloc_d = alloc_q;
    if (run_start_i) begin
      alloc_d = log_capture_release_ptr_i;
    end else if (capture) begin
      alloc_d = alloc_q + pointer_t'(sched_record_capture_len_i);
    end
    free_d = free_q + output_capture_free_len_i;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      alloc_q <= '0;
      free_q <= '0;
      release_q <= '0;
      queued_q <= '0;
    end else begin
      alloc_q <= alloc_d;
      free_q <= free_d;
      release_q <= log_capture_release_ptr_i;
      if (run_start_i) begin
        queued_q <= '0;
      end else begin
        queued_q <= queued_q + 4'(capture) - 4'(assembler_capture_pop_i && queued_q != '0);
      end
    end
  end

  // ENVIRONMENT
  // The scheduler captures only while ready, never at run start, at the allocation address and
  // within the free beats. The release pointer lies between the free and allocation pointers and
  // never moves back, and the output stage gives back only released space.
  assume property (@(posedge clk_i) rst_ni == !init_q);
  assume property (@(posedge clk_i) !sched_record_capture_i || (ready && !run_start_i
      && sched_record_capture_addr_i == alloc_addr
      && pointer_t'(sched_record_capture_len_i) <= free_beats));
  assume property (@(posedge clk_i) log_capture_release_ptr_i - free_q <= in_use);
  assume property (@(posedge clk_i) init_q
      || log_capture_release_ptr_i - free_q >= release_q - free_q);
  assume property (@(posedge clk_i) output_capture_free_len_i <= release_q - free_q);

  // BUFFER SPACE
  // The allocated beats never exceed the 8192 of the buffer, and the free beats are exact.
  always_comb assert (!rst_ni || in_use <= BUFFER_BEATS);
  always_comb assert (!rst_ni || free_beats == BUFFER_BEATS - in_use);
  always_comb assert (!rst_ni || alloc_addr == alloc_q[RECORD_ADDR_W-1:0]);

  // CAPTURE QUEUE
  // Every capture is queued, so the queue is never written while it holds eight entries.
  always_comb assert (!rst_ni || !capture || u_capture.push);
  always_comb assert (!rst_ni || queued_q <= 4'(CAPTURE_DEPTH));
  always_comb assert (!rst_ni || head_valid == (queued_q != '0));

  // INDUCTION HELPERS
  always_comb assert (!rst_ni || u_capture.alloc_ptr_q == alloc_q);
  always_comb assert (!rst_ni || u_capture.free_ptr_q == free_q);
  always_comb assert (!rst_ni || 4'(u_capture.count_q) == queued_q);
  always_comb assert (!rst_ni || u_capture.ready_q == (queued_q != 4'(CAPTURE_DEPTH)));
  always_comb assert (!rst_ni || release_q - free_q <= in_use);

endmodule
