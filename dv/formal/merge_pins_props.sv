// Proof wrapper of the pin queue with one source and its 32 slots.
module merge_pins_props
  import sgt_pkg::*;
#(
    parameter int unsigned SOURCES = 1,
    parameter int unsigned RESOLVE_LIMIT = 40  // cycles from allocation to resolve
) (
    input logic      clk_i,
    input logic      rst_ni,
    input logic      clear_i,
    input logic      alloc_i,
    input fifo_seq_t alloc_range_i [SOURCES],
    input logic      cond_resolve_i,
    input pin_tag_t  cond_tag_i,
    input logic      sched_resolve_i,
    input pin_tag_t  sched_tag_i,
    input logic      record_resolve_i,
    input pin_tag_t  record_tag_i
);

  localparam int unsigned HOLD_LIMIT = RESOLVE_LIMIT + 1;
  localparam int unsigned AGE_W = $clog2(HOLD_LIMIT + 2);

  typedef logic [AGE_W-1:0] age_t;

  pin_tag_t alloc_tag;
  logic [PIN_TAG_W:0] count;
  logic head_valid;
  fifo_seq_t head_range[SOURCES];

  sgt_merge_pins #(
      .NUM_SOURCES(SOURCES)
  ) u_pins (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .clear_i         (clear_i),
      .alloc_i         (alloc_i),
      .alloc_range_i   (alloc_range_i),
      .alloc_tag_o     (alloc_tag),
      .cond_resolve_i  (cond_resolve_i),
      .cond_tag_i      (cond_tag_i),
      .sched_resolve_i (sched_resolve_i),
      .sched_tag_i     (sched_tag_i),
      .record_resolve_i(record_resolve_i),
      .record_tag_i    (record_tag_i),
      .count_o         (count),
      .head_valid_o    (head_valid),
      .head_range_o    (head_range)
  );

  // RESET AND HISTORY
  logic init_q = 1'b1;

  always_ff @(posedge clk_i) begin
    init_q <= 1'b0;
  end

  // The head tag and a release are read from the ports: the head sits count slots behind the tail,
  // and a release is a drop of the count that an allocation does not explain.
  pin_tag_t head_tag;
  logic release_now;
  logic [PIN_TAG_W:0] count_q;
  logic alloc_q;
  logic clear_q;
  pin_tag_t head_tag_q;

  assign head_tag = alloc_tag - pin_tag_t'(count);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      count_q <= '0;
      alloc_q <= 1'b0;
      clear_q <= 1'b0;
      head_tag_q <= '0;
    end else begin
      count_q <= count;
      alloc_q <= alloc_i;
      clear_q <= clear_i;
      head_tag_q <= head_tag;
    end
  end

  assign release_now = !clear_q && (count_q + (PIN_TAG_W + 1)'(alloc_q) != count);

  // REFERENCE MODEL OF THE HELD TAGS
  // The model sees a release one cycle late, so the tags held now exclude the one just released.
  logic [PIN_DEPTH-1:0] held_q;
  logic [PIN_DEPTH-1:0] held;
  logic [PIN_DEPTH-1:0] resolved_q;
  logic [PIN_DEPTH-1:0] resolved;
  logic [PIN_DEPTH-1:0] resolved_before_q;
  logic [PIN_DEPTH-1:0] hit;
  age_t age_q[PIN_DEPTH];
  fifo_seq_t range_q[PIN_DEPTH][SOURCES];
  logic settled_q;

  always_comb begin
    hit = '0;
    if (cond_resolve_i) begin
      hit[cond_tag_i] = 1'b1;
    end
    if (sched_resolve_i) begin
      hit[sched_tag_i] = 1'b1;
    end
    if (record_resolve_i) begin
      hit[record_tag_i] = 1'b1;
    end
    held = held_q;
    resolved = resolved_q;
    if (release_now) begin
      held[head_tag_q] = 1'b0;
      resolved[head_tag_q] = 1'b0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      held_q <= '0;
      resolved_q <= '0;
      resolved_before_q <= '0;
      settled_q <= 1'b0;
      for (int t = 0; t < PIN_DEPTH; t++) begin
        age_q[t] <= '0;
        for (int s = 0; s < SOURCES; s++) begin
          range_q[t][s] <= '0;
        end
      end
    end else begin
      settled_q <= !clear_i;
      resolved_before_q <= resolved;
      if (clear_i) begin
        held_q <= '0;
        resolved_q <= '0;
      end else begin
        held_q <= held;
        resolved_q <= resolved | (hit & held);
        for (int t = 0; t < PIN_DEPTH; t++) begin
          if (held[t] && age_q[t] <= age_t'(HOLD_LIMIT)) begin
            age_q[t] <= age_q[t] + 1'b1;
          end
        end
        if (alloc_i) begin
          held_q[alloc_tag] <= 1'b1;
          resolved_q[alloc_tag] <= 1'b0;
          age_q[alloc_tag] <= '0;
          for (int s = 0; s < SOURCES; s++) begin
            range_q[alloc_tag][s] <= alloc_range_i[s];
          end
        end
      end
    end
  end

  // ENVIRONMENT
  // The merge allocates only below 32 held tags. Each started reference is resolved exactly once,
  // on one of the three ports, within RESOLVE_LIMIT cycles of its allocation. Resolves in the cycle
  // after a clear may name references of the previous run.
  assume property (@(posedge clk_i) rst_ni == !init_q);
  assume property (@(posedge clk_i) !alloc_i || count < (PIN_TAG_W + 1)'(PIN_DEPTH));
  assume property (@(posedge clk_i) !settled_q || !cond_resolve_i
      || (held[cond_tag_i] && !resolved[cond_tag_i]));
  assume property (@(posedge clk_i) !settled_q || !sched_resolve_i
      || (held[sched_tag_i] && !resolved[sched_tag_i]));
  assume property (@(posedge clk_i) !settled_q || !record_resolve_i
      || (held[record_tag_i] && !resolved[record_tag_i]));
  assume property (@(posedge clk_i) !cond_resolve_i || !sched_resolve_i
      || cond_tag_i != sched_tag_i);
  assume property (@(posedge clk_i) !cond_resolve_i || !record_resolve_i
      || cond_tag_i != record_tag_i);
  assume property (@(posedge clk_i) !sched_resolve_i || !record_resolve_i
      || sched_tag_i != record_tag_i);

`ifndef ANY_LATENCY
  for (genvar t = 0; t < PIN_DEPTH; t++) begin : g_environment
    assume property (@(posedge clk_i) clear_i || !held[t] || resolved[t] || hit[t]
        || age_q[t] < age_t'(RESOLVE_LIMIT));
  end
`endif

  // TAGS
  // An allocation takes a free tag, a release frees the head tag once it was resolved, at most one
  // tag is released per cycle, and the head range is the one given at allocation.
  logic [PIN_TAG_W:0] count_step;

  assign count_step = count - count_q;

  always_comb assert (!rst_ni || !alloc_i || clear_i || !held[alloc_tag]);
  always_comb assert (!rst_ni || !release_now
      || (held_q[head_tag_q] && resolved_before_q[head_tag_q]));
  always_comb assert (!rst_ni || init_q || clear_q || count_step == '0
      || count_step == (PIN_TAG_W + 1)'(1) || count_step == '1);
  always_comb assert (!rst_ni || count <= (PIN_TAG_W + 1)'(PIN_DEPTH));
  always_comb assert (!rst_ni || head_valid == (count != '0));

  for (genvar s = 0; s < SOURCES; s++) begin : g_range
    always_comb assert (!rst_ni || !head_valid
        || head_range[s] == range_q[head_tag][s]);
  end

`ifndef ANY_LATENCY
  // HOLD BOUND
  // A held tag is released within RESOLVE_LIMIT + 1 cycles of its allocation, because every older
  // tag was allocated earlier and so resolved no later, and the head releases a resolved tag at once.
  for (genvar t = 0; t < PIN_DEPTH; t++) begin : g_bound
    always_comb assert (!rst_ni || !held[t] || age_q[t] <= age_t'(HOLD_LIMIT));
  end
`endif

`ifdef COVER
  cover property (@(posedge clk_i) rst_ni && count == (PIN_TAG_W + 1)'(PIN_DEPTH));
`endif

  // INDUCTION HELPERS
  for (genvar t = 0; t < PIN_DEPTH; t++) begin : g_helper
    pin_tag_t place;
    pin_tag_t next;

    assign place = pin_tag_t'(t) - head_tag;
    assign next  = pin_tag_t'(t + 1);

    always_comb assert (!rst_ni
        || held[t] == ((PIN_TAG_W + 1)'(place) < count));
    always_comb assert (!rst_ni || u_pins.used_q[t] == held[t]);
    always_comb assert (!rst_ni || u_pins.resolved_q[t] == resolved[t]);
`ifndef ANY_LATENCY
    always_comb assert (!rst_ni || resolved[t] || !held[t]
        || age_q[t] <= age_t'(RESOLVE_LIMIT));
    always_comb assert (!rst_ni || !held[t] || !held[next] || next == head_tag
        || age_q[t] > age_q[next]);
`endif
    for (genvar s = 0; s < SOURCES; s++) begin : g_source
      always_comb assert (!rst_ni || !held[t]
          || u_pins.range_q[t][s] == range_q[t][s]);
    end
  end

endmodule
