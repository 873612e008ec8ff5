// Strobe and lane frame rules, bound into every sgt_dist instance.
module sgt_dist_checker
  import sgt_pkg::*;
(
    input logic                          clk_i,
    input logic                          rst_ni,
    input logic                          sched_dist_fire_i,
    input trigger_type_e                 sched_dist_type_i,
    /* verilator lint_off UNUSEDSIGNAL */  // the lanes carry only the low event bits
    input logic          [  EVENT_W-1:0] sched_dist_event_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic                          strobe_o,
    input logic          [NUM_LANES-1:0] lane_o
);

  // STROBE
  assert property (@(posedge clk_i) disable iff (!rst_ni) ##1 strobe_o == $past(sched_dist_fire_i))
  else $error("strobe is not the fire of the previous cycle");

  // SPACING
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      sched_dist_fire_i |=> !sched_dist_fire_i [* LANE_FRAME_CYCLES - 1])
  else $error("fire before the previous lane frame ended");

  // LANE FRAME
  // The frame is collected from the lanes and compared field by field once its last cycle is out.
  logic          [LANE_FRAME_W-1:0] collected_q;
  trigger_type_e                    type_q;
  logic          [LANE_EVENT_W-1:0] event_q;
  int unsigned                      beat_q;  // frame cycles still to come, 0 when idle
  logic                             fire_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      beat_q <= 0;
      fire_q <= 1'b0;
      collected_q <= '0;
    end else begin
      automatic logic [LANE_FRAME_W-1:0] collected = collected_q;
      automatic int unsigned beat = beat_q;

      fire_q <= sched_dist_fire_i;
      if (fire_q) begin
        beat = LANE_FRAME_CYCLES;
        collected = '0;
      end

      if (beat != 0) begin
        automatic int unsigned index = LANE_FRAME_CYCLES - beat;
        collected[index*NUM_LANES+:NUM_LANES] = lane_o;
        beat--;
        if (beat == 0) begin
          automatic logic [3:0] frame_type;
          automatic logic [LANE_EVENT_W-1:0] frame_event;
          for (int i = 0; i < 4; i++) begin
            frame_type[3-i] = collected[1+i];
          end
          for (int i = 0; i < LANE_EVENT_W; i++) begin
            frame_event[LANE_EVENT_W-1-i] = collected[5+i];
          end
          assert (collected[0] == 1'b1)
          else $error("lane frame without a start bit");
          assert (frame_type == 4'(type_q))
          else $error("lane frame type %0h, expected %0h", frame_type, type_q);
          assert (frame_event == event_q)
          else $error("lane frame event %0h, expected %0h", frame_event, event_q);
          assert ($countones(collected) % 2 == 0)
          else $error("lane frame with odd parity");
        end
      end else begin
        assert (lane_o == '0)
        else $error("lanes not idle outside a frame");
      end

      beat_q <= beat;
      collected_q <= collected;
    end
  end

  always_ff @(posedge clk_i) begin
    if (sched_dist_fire_i) begin
      type_q  <= sched_dist_type_i;
      event_q <= sched_dist_event_i[LANE_EVENT_W-1:0];
    end
  end

endmodule

bind sgt_dist sgt_dist_checker u_dist_checker (.*);
