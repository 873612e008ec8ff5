// Proof wrapper of the scheduler's pending queue with eight entries.
module sched_pending_props
  import sgt_pkg::*;
#(
    parameter  int unsigned DEPTH   = 8,
    localparam int unsigned INDEX_W = $clog2(DEPTH) + 2  // push number, wraps
) (
    input logic                 clk_i,
    input logic                 flush_i,
    input logic                 push_i,
    input pending_t             push_entry_i,
    input logic                 pop_i,
    input logic     [INDEX_W-1:0] track_index_i
);

  localparam int unsigned ADDR_W = $clog2(DEPTH);
  localparam int unsigned PREFETCH = 4;

  typedef logic [7:0] count_t;  // wide enough that no sum wraps

  logic     rst_ni;
  logic     full;
  logic     empty;
  logic     several;
  logic     head_valid;
  pending_t head;

  sgt_sched_pending #(
      .DEPTH(DEPTH)
  ) u_pending (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .flush_i     (flush_i),
      .push_i      (push_i),
      .push_entry_i(push_entry_i),
      .pop_i       (pop_i),
      .full_o      (full),
      .empty_o     (empty),
      .several_o   (several),
      .head_valid_o(head_valid),
      .head_o      (head)
  );

  // RESET AND HISTORY
  logic init_q = 1'b1;
  logic [INDEX_W-1:0] track_index_q;

  always_ff @(posedge clk_i) begin
    init_q <= 1'b0;
    track_index_q <= track_index_i;
  end

  assign rst_ni = !init_q;

  // ENVIRONMENT
  // The scheduler admits only below full and releases only a visible head.
  always_comb begin
    assume (init_q || track_index_i == track_index_q);
    assume (!push_i || !full);
    assume (!pop_i || head_valid);
  end

  // GHOST QUEUE
  // Pushes and pops since the flush, and the entry pushed as number track_index_i.
  logic     [INDEX_W-1:0] pushed_q;
  logic     [INDEX_W-1:0] popped_q;
  count_t                 waiting_q;
  logic                   track_in_q;
  pending_t               track_entry_q;
  logic                   track_push;
  logic                   track_pop;
  logic     [INDEX_W-1:0] track_position;

  assign track_push = push_i && pushed_q == track_index_i;
  assign track_pop = pop_i && popped_q == track_index_i;
  assign track_position = track_index_i - popped_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pushed_q <= '0;
      popped_q <= '0;
      waiting_q <= '0;
      track_in_q <= 1'b0;
      track_entry_q <= '0;
    end else if (flush_i) begin
      pushed_q <= '0;
      popped_q <= '0;
      waiting_q <= '0;
      track_in_q <= 1'b0;
    end else begin
      if (push_i) begin
        pushed_q <= pushed_q + 1'b1;
      end
      if (pop_i) begin
        popped_q <= popped_q + 1'b1;
      end
      waiting_q <= waiting_q + count_t'(push_i) - count_t'(pop_i);
      if (track_push) begin
        track_in_q <= 1'b1;
        track_entry_q <= push_entry_i;
      end else if (track_pop) begin
        track_in_q <= 1'b0;
      end
    end
  end

  // PROPERTIES
  // The queue never holds more than DEPTH entries, a pop always takes an entry, flags are exact,
  // and the tracked entry leaves exactly once, by the pop of its number, unchanged.
  always_comb begin
    if (rst_ni) begin
      assert (waiting_q <= count_t'(DEPTH));
      assert (!pop_i || waiting_q != '0);
      assert (full == (waiting_q == count_t'(DEPTH)));
      assert (empty == (waiting_q == '0));
      assert (several == (waiting_q > count_t'(1)));
      assert (!head_valid || waiting_q != '0);
      assert (!track_pop || (track_in_q && head == track_entry_q));
      assert (!(track_in_q && track_position == '0 && head_valid) || head == track_entry_q);
    end
  end

  // QUEUE VIEW
  // The held entries in queue order: prefetch, the two reads in flight, the SRAM rows from the
  // read pointer on and the push register.
  count_t               queue_count;
  count_t               prefetch_count;
  count_t               stored_count;
  count_t               flight_count;
  logic                 read_s1;
  logic                 read_s2;
  logic                 bank_s1;
  logic                 bank_s2;
  logic                 push_valid;
  logic     [ADDR_W-1:0] read_ptr;
  logic     [ADDR_W-1:0] write_ptr;
  pending_t             row_entry  [DEPTH];  // by SRAM address
  pending_t             latch_entry[2];  // macro output latch of each bank
  pending_t             out_entry  [2];  // output register of each bank
  pending_t             track_view;

  assign queue_count = count_t'(u_pending.queue_count_q);
  assign prefetch_count = count_t'(u_pending.prefetch_count_q);
  assign stored_count = count_t'(u_pending.stored_count_q);
  assign read_s1 = u_pending.read_valid_s1;
  assign read_s2 = u_pending.read_valid_s2;
  assign bank_s1 = u_pending.read_bank_s1;
  assign bank_s2 = u_pending.read_bank_s2;
  assign flight_count = count_t'(read_s1) + count_t'(read_s2);
  assign push_valid = u_pending.push_valid_q;
  assign read_ptr = u_pending.read_ptr_q;
  assign write_ptr = u_pending.write_ptr_q;

  for (genvar a = 0; a < DEPTH; a++) begin : g_row
    if (a % 2 == 0) begin : g_even
      assign row_entry[a] = pending_t'(u_pending.g_bank[0].u_sram.u_model.array_q[a/2]);
    end else begin : g_odd
      assign row_entry[a] = pending_t'(u_pending.g_bank[1].u_sram.u_model.array_q[a/2]);
    end
  end

  assign latch_entry[0] = pending_t'(u_pending.g_bank[0].u_sram.u_model.rdata_q);
  assign latch_entry[1] = pending_t'(u_pending.g_bank[1].u_sram.u_model.rdata_q);
  assign out_entry[0] = pending_t'(u_pending.g_bank[0].u_sram.rdata_q);
  assign out_entry[1] = pending_t'(u_pending.g_bank[1].u_sram.rdata_q);

  always_comb begin
    automatic count_t rest = count_t'(track_position) - prefetch_count;
    if (count_t'(track_position) < prefetch_count) begin
      track_view = u_pending.prefetch_q[track_position[1:0]];
    end else if (read_s2 && rest == '0) begin
      track_view = out_entry[bank_s2];
    end else if (read_s1 && rest == count_t'(read_s2)) begin
      track_view = latch_entry[bank_s1];
    end else if (rest - flight_count < stored_count) begin
      track_view = row_entry[read_ptr+ADDR_W'(rest-flight_count)];
    end else begin
      track_view = u_pending.push_entry_q;
    end
  end

`ifdef COVER
  // The tracked entry passes through an SRAM row and a flush, and the queue fills.
  logic track_stored_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      track_stored_q <= 1'b0;
    end else if (track_push) begin
      track_stored_q <= 1'b0;
    end else if (track_in_q && count_t'(track_position) >= prefetch_count + flight_count &&
                 count_t'(track_position) < prefetch_count + flight_count + stored_count) begin
      track_stored_q <= 1'b1;
    end
  end

  cover property (@(posedge clk_i) rst_ni && track_pop && track_stored_q);
  cover property (@(posedge clk_i) rst_ni && full && pop_i);
`endif

  // INDUCTION HELPERS
  always_comb begin
    if (rst_ni) begin
      assert (queue_count == waiting_q);
      assert (queue_count == prefetch_count + flight_count + stored_count + count_t'(push_valid));
      assert (prefetch_count + flight_count <= count_t'(PREFETCH));
      assert (write_ptr - read_ptr == ADDR_W'(stored_count));
      assert (stored_count != count_t'(DEPTH) || !push_valid);
      assert (!read_s1 || bank_s1 == !read_ptr[0]);
      assert (!read_s2 || bank_s2 == (read_ptr[0] ^ !read_s1));
      assert (pushed_q - popped_q == INDEX_W'(waiting_q));
      assert (track_in_q == (count_t'(track_position) < waiting_q));
      assert (!track_in_q || track_view == track_entry_q);
    end
  end

endmodule
