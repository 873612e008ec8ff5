// Invariants of a buffer emulator, bound into every sgt_throttle_emu instance.
module sgt_throttle_emu_checker
  import sgt_pkg::*;
  import sgt_ctrl_pkg::*;
(
    input logic                     clk_i,
    input logic                     rst_ni,
    input logic                     run_start_i,
    input logic [  EMU_DEPTH_W-1:0] cfg_depth_i,
    input logic [EMU_READOUT_W-1:0] cfg_readout_i,
    input logic                     sched_emu_admit_i,
    input logic                     emu_sched_admit_ok_o,
    input logic                     sched_emu_special_i,
    input logic                     sched_emu_strobe_i,
    input logic                     sched_emu_drop_i,
    input logic                     sched_emu_drop_later_i,
    input logic                     emu_sched_release_ok_o,
    input logic [EMU_BACKLOG_W-1:0] emu_proj_backlog_o,
    input logic [EMU_BACKLOG_W-1:0] emu_rel_backlog_o
);

  localparam int unsigned SETTLE = 4;

  // PORT RULES
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      sched_emu_admit_i |-> emu_sched_admit_ok_o)
  else $error("admission against the projection of the emulator");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
      sched_emu_strobe_i |-> emu_sched_release_ok_o)
  else $error("strobe against the exact state of the emulator");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !(sched_emu_special_i && sched_emu_drop_i))
  else $error("special and drop in one cycle");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
      sched_emu_special_i |-> sched_emu_strobe_i)
  else $error("special projection update without its strobe");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !emu_proj_backlog_o[EMU_BACKLOG_W-1] && !emu_rel_backlog_o[EMU_BACKLOG_W-1])
  else $error("emulator backlog beyond its range");

  // DERANDOMIZER
  // The buffer holds the finish times of the events that went out. An event occupies the buffer
  // until its readout ends, so at a strobe fewer than D events may still be unfinished.
  longint now_q;
  longint finish_q[$];
  longint last_finish_q;
  int unsigned stable_q;
  logic [EMU_DEPTH_W-1:0] depth_q;
  logic [EMU_READOUT_W-1:0] readout_q;
  logic [EMU_READOUT_W-1:0] readout_used_q;  // the setting two cycles back

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      now_q <= 0;
      finish_q.delete();
      last_finish_q <= 0;
      stable_q <= 0;
      depth_q <= '0;
      readout_q <= EMU_READOUT_W'(1);
      readout_used_q <= EMU_READOUT_W'(1);
    end else begin
      depth_q <= cfg_depth_i;
      readout_q <= cfg_readout_i;
      readout_used_q <= readout_q;
      if (cfg_depth_i != depth_q) begin
        stable_q <= 0;
      end else if (stable_q < SETTLE) begin
        stable_q <= stable_q + 1;
      end
      now_q <= now_q + 1;

      assert (emu_rel_backlog_o == EMU_BACKLOG_W'(last_finish_q > now_q ?
                                                    last_finish_q - now_q : 0))
      else
        $error(
            "exact backlog %0d, expected %0d",
            emu_rel_backlog_o,
            last_finish_q > now_q ? last_finish_q - now_q : 0
        );

      if (run_start_i) begin
        finish_q.delete();
        last_finish_q <= now_q + 1;
      end else if (sched_emu_strobe_i) begin
        automatic longint slot = now_q + 1;
        automatic
        longint
        finish = (last_finish_q > slot ? last_finish_q : slot) + longint'(readout_used_q);
        while (finish_q.size() != 0 && finish_q[0] <= slot) begin
          void'(finish_q.pop_front());
        end
        // The depth is checked once it has applied. A readout change needs no such wait, because the
        // bound readout stays at or below the readout of every buffered event.
        if (cfg_depth_i != '0 && stable_q >= SETTLE) begin
          assert (finish_q.size() < int'(cfg_depth_i))
          else
            $error(
                "derandomizer of depth %0d holds %0d events at a strobe",
                cfg_depth_i,
                finish_q.size()
            );
        end
        finish_q.push_back(finish);
        last_finish_q <= finish;
      end
    end
  end

  // COVER POINTS
  cover_emulator_full :
  cover property (@(posedge clk_i) disable iff (!rst_ni) cfg_depth_i != '0 && !emu_sched_release_ok_o);

  cover_drop_nothing_pending :
  cover property (@(posedge clk_i) disable iff (!rst_ni) sched_emu_drop_i && !sched_emu_drop_later_i);

  cover_drop_meets_admission :
  cover property (@(posedge clk_i) disable iff (!rst_ni) sched_emu_drop_i && sched_emu_admit_i);

endmodule

bind sgt_throttle_emu sgt_throttle_emu_checker u_throttle_emu_checker (.*);
