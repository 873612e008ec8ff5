// Distribution encoder: strobe and four serial lanes.
module sgt_dist
  import sgt_pkg::*;
(
    input  logic                          clk_i,
    input  logic                          rst_ni,
    input  logic                          sched_dist_fire_i,
    input  trigger_type_e                 sched_dist_type_i,
    /* verilator lint_off UNUSEDSIGNAL */  // the lanes carry only the low event bits
    input  logic          [  EVENT_W-1:0] sched_dist_event_i,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic                          strobe_o,
    output logic          [NUM_LANES-1:0] lane_o
);

  localparam int unsigned TYPE_W = $bits(trigger_type_e);
  localparam int unsigned REST_W = LANE_FRAME_W - NUM_LANES;

  typedef struct packed {
    logic                    parity;
    logic [LANE_EVENT_W-1:0] event_number;
    logic [TYPE_W-1:0]       trigger_type;
    logic                    start;
  } lane_frame_t;

  function automatic logic [TYPE_W-1:0] reverse_type(logic [TYPE_W-1:0] value);
    logic [TYPE_W-1:0] reversed;
    for (int i = 0; i < TYPE_W; i++) begin
      reversed[i] = value[TYPE_W-1-i];
    end
    return reversed;
  endfunction

  function automatic logic [LANE_EVENT_W-1:0] reverse_event(logic [LANE_EVENT_W-1:0] value);
    logic [LANE_EVENT_W-1:0] reversed;
    for (int i = 0; i < LANE_EVENT_W; i++) begin
      reversed[i] = value[LANE_EVENT_W-1-i];
    end
    return reversed;
  endfunction

  // FRAME
  // Fields go out most significant bit first, so they are stored bit-reversed in the frame,
  // whose bit 0 leaves first.
  lane_frame_t frame;

  always_comb begin
    frame.start = 1'b1;
    frame.trigger_type = reverse_type(sched_dist_type_i);
    frame.event_number = reverse_event(sched_dist_event_i[LANE_EVENT_W-1:0]);
    frame.parity = 1'b0;
    frame.parity = ^frame;
  end

  // STROBE AND LANES
  // Shifting in zeros leaves the lanes idle once the last four bits have gone out.
  logic                 strobe_q;
  logic [NUM_LANES-1:0] lane_q;
  logic [   REST_W-1:0] rest_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      strobe_q <= 1'b0;
      lane_q   <= '0;
      rest_q   <= '0;
    end else begin
      strobe_q <= sched_dist_fire_i;
      if (sched_dist_fire_i) begin
        lane_q <= frame[NUM_LANES-1:0];
        rest_q <= frame[LANE_FRAME_W-1:NUM_LANES];
      end else begin
        lane_q <= rest_q[NUM_LANES-1:0];
        rest_q <= REST_W'(rest_q >> NUM_LANES);
      end
    end
  end

  assign strobe_o = strobe_q;
  assign lane_o   = lane_q;

endmodule
