// Proof wrapper of the release log at eight entries with the shipped margin of four.
module record_log_props
  import sgt_pkg::*;
  import sgt_record_pkg::*;
#(
    parameter int unsigned DEPTH = 8
) (
    input logic                               clk_i,
    input logic                               rst_ni,
    input logic                               run_start_i,
    input logic                               sched_record_release_i,
    input logic                               sched_record_release_dropped_i,
    input logic           [RECORD_ADDR_W-1:0] sched_record_release_addr_i,
    input logic           [ RECORD_LEN_W-1:0] sched_record_release_len_i,
    input trigger_type_e                      sched_record_release_type_i,
    input logic           [      EVENT_W-1:0] sched_record_release_event_i,
    input logic           [             15:0] sched_record_release_dead_count_i,
    input cause_mask_t                        sched_record_release_dead_causes_i,
    input coarse_t                            sched_record_release_slot_i,
    input record_number_t                     assembler_log_done_number_i,
    input logic                               output_log_pop_i
);

  localparam int unsigned PTR_W = $clog2(DEPTH);

  typedef logic [PTR_W-1:0] pointer_t;
  typedef logic [PTR_W:0] count_t;

  typedef struct packed {
    logic dropped;
    trigger_type_e trigger_type;
    logic [EVENT_W-1:0] event_number;
    logic [15:0] dead_count;
    cause_mask_t dead_causes;
    coarse_t slot;
    logic [RECORD_ADDR_W:0] len;
    record_number_t number;
  } fields_t;

  logic log_full;
  logic [RECORD_ADDR_W:0] release_ptr;
  record_number_t release_number;
  logic head_valid;
  log_entry_t head;

  sgt_record_log #(
      .DEPTH(DEPTH)
  ) u_log (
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
      .record_sched_log_full_o           (log_full),
      .log_capture_release_ptr_o         (release_ptr),
      .log_capture_release_number_o      (release_number),
      .assembler_log_done_number_i       (assembler_log_done_number_i),
      .log_output_valid_o                (head_valid),
      .log_output_entry_o                (head),
      .output_log_pop_i                  (output_log_pop_i)
  );

  // RESET AND HISTORY
  logic init_q = 1'b1;

  always_ff @(posedge clk_i) begin
    init_q <= 1'b0;
  end

  // REFERENCE MODEL
  // Every release takes an entry, except that a dropped physics release joins a dropped physics
  // entry at the tail when the tail is not the head. Physics releases take the record numbers in
  // order.
  fields_t [DEPTH-1:0] model_q;
  pointer_t read_q;
  pointer_t write_q;
  count_t count_q;
  record_number_t number_q;
  logic tail_drop_q;
  logic physics;
  logic joins;
  logic takes;
  logic leaves;
  fields_t release_fields;
  fields_t head_fields;

  assign physics = sched_record_release_type_i == TYPE_PHYSICS;
  assign joins = sched_record_release_i && physics && sched_record_release_dropped_i && tail_drop_q
      && count_q >= count_t'(2);
  assign takes = sched_record_release_i && !joins;
  assign leaves = output_log_pop_i && count_q != '0;

  always_comb begin
    release_fields.dropped = sched_record_release_dropped_i;
    release_fields.trigger_type = sched_record_release_type_i;
    release_fields.event_number = sched_record_release_event_i;
    release_fields.dead_count = sched_record_release_dead_count_i;
    release_fields.dead_causes = sched_record_release_dead_causes_i;
    release_fields.slot = sched_record_release_slot_i;
    release_fields.len = (RECORD_ADDR_W + 1)'(sched_record_release_len_i);
    release_fields.number = number_q;

    head_fields.dropped = head.dropped;
    head_fields.trigger_type = head.trigger_type;
    head_fields.event_number = head.event_number;
    head_fields.dead_count = head.dead_count;
    head_fields.dead_causes = head.dead_causes;
    head_fields.slot = head.slot;
    head_fields.len = head.len;
    head_fields.number = head.number;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_q <= '0;
      write_q <= '0;
      count_q <= '0;
      number_q <= '0;
      tail_drop_q <= 1'b0;
    end else begin
      if (takes) begin
        model_q[write_q] <= release_fields;
        write_q <= write_q + 1'b1;
        tail_drop_q <= physics && sched_record_release_dropped_i;
      end
      if (joins) begin
        model_q[write_q-1'b1].len <= model_q[write_q-1'b1].len + release_fields.len;
        model_q[write_q-1'b1].number <= number_q;
      end
      if (leaves) begin
        read_q <= read_q + 1'b1;
      end
      count_q <= count_q + count_t'(takes) - count_t'(leaves);
      if (sched_record_release_i && physics) begin
        number_q <= number_q + 1'b1;
      end
    end
  end

  // ENVIRONMENT
  // While the log is full the scheduler releases only dropped physics triggers.
  assume property (@(posedge clk_i) rst_ni == !init_q);
  assume property (@(posedge clk_i) !log_full || !sched_record_release_i
      || (physics && sched_record_release_dropped_i));

  // NO RELEASE LOST
  always_comb assert (!rst_ni || !sched_record_release_i || u_log.push
      || u_log.merge);
  always_comb assert (!rst_ni || count_q <= count_t'(DEPTH - 2));

  // RELEASE ORDER
  // The head is the oldest entry not yet taken, so each entry leaves once and in release order.
  always_comb assert (!rst_ni || head_valid == (count_q != '0));
  always_comb assert (!rst_ni || !head_valid || head_fields == model_q[read_q]);
  always_comb assert (!rst_ni || release_number == number_q
      + record_number_t'(sched_record_release_i && physics));

`ifdef COVER
  cover property (@(posedge clk_i) rst_ni && count_q == count_t'(DEPTH - 2) && u_log.merge
      && output_log_pop_i);
`endif

  // INDUCTION HELPERS
  always_comb assert (!rst_ni || u_log.count_q == count_q);
  always_comb assert (!rst_ni || u_log.read_ptr_q == read_q);
  always_comb assert (!rst_ni || u_log.write_ptr_q == write_q);
  always_comb assert (!rst_ni || u_log.tail_drop_q == tail_drop_q);
  always_comb assert (!rst_ni || u_log.release_number_q == number_q);
  always_comb assert (!rst_ni || u_log.full_q
      == (count_q > count_t'(DEPTH - LOG_MARGIN)));
  always_comb assert (!rst_ni || count_q == count_t'(pointer_t'(write_q - read_q))
      || (count_q == count_t'(DEPTH) && write_q == read_q));
  always_comb assert (!rst_ni || count_q == '0 || tail_drop_q
      == (model_q[write_q-1'b1].dropped && model_q[write_q-1'b1].trigger_type == TYPE_PHYSICS));
  always_comb assert (!rst_ni || count_q < count_t'(DEPTH - LOG_MARGIN + 2) || tail_drop_q);
  always_comb assert (!rst_ni || count_q == '0
      || u_log.tail_len_q == model_q[write_q-1'b1].len);

  for (genvar i = 0; i < DEPTH; i++) begin : g_entry
    pointer_t place;
    fields_t  stored;

    assign place = pointer_t'(i) - read_q;
    assign stored.dropped = u_log.log_q[i].dropped;
    assign stored.trigger_type = u_log.log_q[i].trigger_type;
    assign stored.event_number = u_log.log_q[i].event_number;
    assign stored.dead_count = u_log.log_q[i].dead_count;
    assign stored.dead_causes = u_log.log_q[i].dead_causes;
    assign stored.slot = u_log.log_q[i].slot;
    assign stored.len = u_log.log_q[i].len;
    assign stored.number = u_log.log_q[i].number;

    always_comb assert (!rst_ni || count_t'(place) >= count_q
        || stored == model_q[i]);
  end

endmodule
