// Pin queue of started references holding their per-source FIFO range starts until resolved.
module sgt_merge_pins
  import sgt_pkg::*;
#(
    parameter int unsigned NUM_SOURCES = 16
) (
    input  logic                    clk_i,
    input  logic                    rst_ni,
    input  logic                    clear_i,
    // allocation at reference start
    input  logic                    alloc_i,
    input  fifo_seq_t               alloc_range_i   [NUM_SOURCES],
    output pin_tag_t                alloc_tag_o,
    // resolve ports
    input  logic                    cond_resolve_i,
    input  pin_tag_t                cond_tag_i,
    input  logic                    sched_resolve_i,
    input  pin_tag_t                sched_tag_i,
    input  logic                    record_resolve_i,
    input  pin_tag_t                record_tag_i,
    // queue state
    output logic      [PIN_TAG_W:0] count_o,
    output logic                    head_valid_o,
    output fifo_seq_t               head_range_o    [NUM_SOURCES]
);

  localparam int unsigned PTR_W = PIN_TAG_W + 1;

  typedef logic [PTR_W-1:0] pointer_t;

  fifo_seq_t                 range_q     [PIN_DEPTH][NUM_SOURCES];
  logic      [PIN_DEPTH-1:0] used_q;
  logic      [PIN_DEPTH-1:0] used_d;
  logic      [PIN_DEPTH-1:0] resolved_q;
  logic      [PIN_DEPTH-1:0] resolved_d;
  logic      [PIN_DEPTH-1:0] resolve_hit;
  pointer_t                  head_q;
  pointer_t                  tail_q;
  pin_tag_t                  head_slot;
  pin_tag_t                  tail_slot;
  pointer_t                  count;
  logic                      pop;
  logic                      alloc;

  assign head_slot = head_q[PIN_TAG_W-1:0];
  assign tail_slot = tail_q[PIN_TAG_W-1:0];
  assign count = tail_q - head_q;
  assign pop = (count != '0) && resolved_q[head_slot] && !clear_i;
  assign alloc = alloc_i && !clear_i;

  // RESOLVE
  always_comb begin
    resolve_hit = '0;
    if (cond_resolve_i) begin
      resolve_hit[cond_tag_i] = 1'b1;
    end
    if (sched_resolve_i) begin
      resolve_hit[sched_tag_i] = 1'b1;
    end
    if (record_resolve_i) begin
      resolve_hit[record_tag_i] = 1'b1;
    end
  end

  always_comb begin
    used_d = used_q;
    resolved_d = resolved_q | (resolve_hit & used_q);
    if (alloc) begin
      used_d[tail_slot] = 1'b1;
      resolved_d[tail_slot] = 1'b0;
    end
    if (pop) begin
      used_d[head_slot] = 1'b0;
      resolved_d[head_slot] = 1'b0;
    end
    if (clear_i) begin
      used_d = '0;
      resolved_d = '0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      used_q <= '0;
      resolved_q <= '0;
      head_q <= '0;
      tail_q <= '0;
    end else begin
      used_q <= used_d;
      resolved_q <= resolved_d;
      if (clear_i) begin
        head_q <= '0;
        tail_q <= '0;
      end else begin
        if (pop) begin
          head_q <= head_q + 1'b1;
        end
        if (alloc) begin
          tail_q <= tail_q + 1'b1;
        end
      end
    end
  end

  // RANGE STORAGE
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int t = 0; t < PIN_DEPTH; t++) begin
        for (int s = 0; s < NUM_SOURCES; s++) begin
          range_q[t][s] <= '0;
        end
      end
    end else if (alloc) begin
      for (int s = 0; s < NUM_SOURCES; s++) begin
        range_q[tail_slot][s] <= alloc_range_i[s];
      end
    end
  end

  // OUTPUTS
  assign alloc_tag_o = tail_slot;
  assign count_o = count;
  assign head_valid_o = (count != '0);

  always_comb begin
    for (int s = 0; s < NUM_SOURCES; s++) begin
      head_range_o[s] = range_q[head_slot][s];
    end
  end

endmodule
