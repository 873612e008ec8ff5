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
    input logic                     emu_sched_admit_special_ok_o,
    input logic                     sched_emu_special_i,
    input logic                     sched_emu_strobe_i,
    input logic                     sched_emu_drop_i,
    input logic                     sched_emu_drop_later_i,
    input logic                     emu_sched_release_ok_o,
    input logic [EMU_BACKLOG_W-1:0] emu_proj_backlog_o,
    input logic [EMU_BACKLOG_W-1:0] emu_rel_backlog_o,
    input logic [   EMU_LEAD_W-1:0] sched_emu_lead_i
);

  localparam int unsigned SETTLE = 4;

  // PORT RULES
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      sched_emu_admit_i |-> (sched_emu_special_i ? emu_sched_admit_special_ok_o :
      emu_sched_admit_ok_o))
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
  int unsigned readout_stable_q;
  logic [EMU_DEPTH_W-1:0] depth_q;
  logic [EMU_DEPTH_W-1:0] depth_used_q;  // the setting two cycles back
  logic [EMU_READOUT_W-1:0] readout_q;
  logic [EMU_READOUT_W-1:0] readout_used_q;  // the setting two cycles back

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      now_q <= 0;
      finish_q.delete();
      last_finish_q <= 0;
      stable_q <= 0;
      readout_stable_q <= 0;
      depth_q <= '0;
      depth_used_q <= '0;
      readout_q <= EMU_READOUT_W'(1);
      readout_used_q <= EMU_READOUT_W'(1);
    end else begin
      depth_q <= cfg_depth_i;
      depth_used_q <= depth_q;
      readout_q <= cfg_readout_i;
      readout_used_q <= readout_q;
      if (cfg_depth_i != depth_q) begin
        stable_q <= 0;
      end else if (stable_q < SETTLE) begin
        stable_q <= stable_q + 1;
      end
      if (cfg_readout_i != readout_q) begin
        readout_stable_q <= 0;
      end else if (readout_stable_q < SETTLE) begin
        readout_stable_q <= readout_stable_q + 1;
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
        // Check against the depth that applies, two cycles after it switches: a strobe in the
        // cycle a depth leaves 0 still passes the disabled emulator. A readout change needs no wait,
        // because the bound readout stays at or below the readout of every buffered event.
        if (depth_used_q != '0) begin
          assert (finish_q.size() < int'(depth_used_q))
          else
            $error(
                "derandomizer of depth %0d holds %0d events at a strobe",
                depth_used_q,
                finish_q.size()
            );
        end
        finish_q.push_back(finish);
        last_finish_q <= finish;
      end
    end
  end

  // REFERENCE DERANDOMIZER
  // The same counter as the formal proof: held events, the oldest finishing in left cycles. It
  // is checked while the settings have held since both it and the exact state were last empty,
  // because events of an old readout time do not fit the finish-time rule.
  localparam int unsigned RING = 4096;  // more than the pending reservations of the scheduler

  int unsigned held_q;
  int unsigned left_q;
  int unsigned held_drained;
  int unsigned left_drained;
  int unsigned readout_now;
  logic reference_valid_q;
  logic settings_held;
  logic release_cycle;

  assign readout_now = int'(readout_used_q);
  // A new readout applies two cycles late, so an admission right after a change still adds the old one.
  assign settings_held = stable_q >= SETTLE && readout_stable_q >= SETTLE && cfg_depth_i == depth_q &&
      cfg_readout_i == readout_q;
  assign release_cycle = (sched_emu_strobe_i && !sched_emu_special_i) || sched_emu_drop_i;

  always_comb begin
    if (held_q != 0 && left_q == 1) begin
      held_drained = held_q - 1;
      left_drained = held_drained != 0 ? readout_now : 0;
    end else begin
      held_drained = held_q;
      left_drained = held_q != 0 ? left_q - 1 : 0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      held_q <= 0;
      left_q <= 0;
      reference_valid_q <= 1'b0;
    end else if (run_start_i) begin
      held_q <= 0;
      left_q <= 0;
      reference_valid_q <= settings_held;
    end else begin
      if (sched_emu_strobe_i) begin
        held_q <= held_drained + 1;
        left_q <= held_drained == 0 ? readout_now : left_drained;
      end else if (!reference_valid_q && emu_rel_backlog_o == '0) begin
        held_q <= 0;
        left_q <= 0;
      end else begin
        held_q <= held_drained;
        left_q <= left_drained;
      end
      if (!settings_held) begin
        reference_valid_q <= 1'b0;
      end else if (!reference_valid_q && emu_rel_backlog_o == '0 && !sched_emu_strobe_i) begin
        reference_valid_q <= 1'b1;
      end
    end
  end

  assert property (@(posedge clk_i) disable iff (!rst_ni)
      reference_valid_q && settings_held |-> longint'(emu_rel_backlog_o) ==
      (held_q == 0 ? 0 : longint'(held_q - 1) * longint'(readout_now) + longint'(left_q)))
  else $error("exact backlog %0d for %0d events, %0d cycles left", emu_rel_backlog_o, held_q, left_q);

  assert property (@(posedge clk_i) disable iff (!rst_ni)
      reference_valid_q && settings_held && cfg_depth_i != '0 && emu_sched_release_ok_o |->
      held_drained < int'(cfg_depth_i))
  else $error("exact state passes a strobe into %0d of %0d events", held_drained, cfg_depth_i);

  assert property (@(posedge clk_i) disable iff (!rst_ni)
      reference_valid_q && settings_held && cfg_depth_i != '0 && sched_emu_strobe_i |->
      held_drained < int'(cfg_depth_i))
  else $error("strobe into a full derandomizer of depth %0d", cfg_depth_i);

  // PROJECTION
  // Reservations in admission order. While no special has been placed with a reservation pending
  // since a cycle that began with the ring empty and the projection at or above the exact state,
  // every reservation that the projection admitted also passes the exact state at its release. A
  // drop only lowers the exact finish time of the reservations after it, so drops may come. After a
  // raise of R the strobes of reservations admitted at the smaller R can leave the exact state above
  // the projection with the ring empty, so an empty ring alone does not start a clean stretch.
  longint slot_ring_q[RING];
  int unsigned ring_read_q;
  int unsigned ring_write_q;
  int unsigned reserved_q;
  logic clean_q;
  logic [EMU_LEAD_W-1:0] lead_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ring_read_q <= 0;
      ring_write_q <= 0;
      reserved_q <= 0;
      clean_q <= 1'b0;
      lead_q <= '0;
    end else begin
      automatic int unsigned reserved = reserved_q;
      automatic logic clean = clean_q;
      lead_q <= sched_emu_lead_i;
      if (run_start_i) begin
        ring_read_q <= 0;
        ring_write_q <= 0;
        reserved = 0;
      end else begin
        if (sched_emu_special_i && reserved != 0) begin
          clean = 1'b0;
        end
        if (release_cycle && reserved != 0) begin
          ring_read_q <= (ring_read_q + 1) % RING;
          reserved--;
        end
        if (sched_emu_admit_i) begin
          slot_ring_q[ring_write_q] <= now_q + longint'(lead_q);
          ring_write_q <= (ring_write_q + 1) % RING;
          reserved++;
        end
      end
      if (!settings_held || !reference_valid_q) begin
        clean = 1'b0;
      end else if (reserved_q == 0 && emu_proj_backlog_o >= emu_rel_backlog_o) begin
        clean = 1'b1;
      end
      reserved_q <= reserved;
      clean_q <= clean;
    end
  end

  assert property (@(posedge clk_i) disable iff (!rst_ni)
      release_cycle && clean_q && reserved_q != 0 && settings_held && cfg_depth_i != '0 &&
      !run_start_i |-> emu_sched_release_ok_o)
  else $error("reservation for slot %0d admitted by the projection fails the exact state",
              slot_ring_q[ring_read_q]);

  // EXACT FINISH TIME OF THE RESERVATIONS
  // The exact state followed through the pending reservations in slot order, F = max(F, S) + R. It
  // is defined while R has held since the ring was last empty with the projection at or above the
  // exact state, and the projection never falls below it. A strobe of a reservation leaves it as it
  // is, an admission adds its slot, and a drop or a special takes it again from the ring.
  longint chain_q;
  logic chain_valid_q;
  logic readout_held;
  logic chain_valid;
  longint chain_now;

  assign readout_held = readout_stable_q >= SETTLE && cfg_readout_i == readout_q;
  assign chain_valid = readout_held && (chain_valid_q || (reserved_q == 0 &&
                                                          emu_proj_backlog_o >= emu_rel_backlog_o));
  assign chain_now = chain_valid_q ? chain_q : last_finish_q;

  function automatic longint chain_from(longint finish, int unsigned first, int unsigned count,
                                        longint readout);
    for (int unsigned k = 0; k < count; k++) begin
      automatic longint slot = slot_ring_q[(first+k)%RING];
      finish = (finish > slot ? finish : slot) + readout;
    end
    return finish;
  endfunction

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      chain_q <= 0;
      chain_valid_q <= 1'b0;
    end else if (run_start_i) begin
      chain_q <= now_q + 1;
      chain_valid_q <= readout_held;
    end else if (!chain_valid) begin
      chain_valid_q <= 1'b0;
    end else begin
      automatic longint readout = longint'(readout_used_q);
      automatic longint chain = chain_now;
      automatic longint slot = now_q + 1;
      if (sched_emu_special_i) begin
        chain = chain_from((last_finish_q > slot ? last_finish_q : slot) + readout, ring_read_q,
                           reserved_q, readout);
      end
      if (sched_emu_drop_i && reserved_q != 0) begin
        chain = chain_from(last_finish_q, (ring_read_q + 1) % RING, reserved_q - 1, readout);
      end
      if (sched_emu_admit_i) begin
        slot = now_q + longint'(lead_q);
        chain = (chain > slot ? chain : slot) + readout;
      end
      chain_q <= chain;
      chain_valid_q <= 1'b1;
    end
  end

  assert property (@(posedge clk_i) disable iff (!rst_ni)
      chain_valid |-> longint'(emu_proj_backlog_o) >= (chain_now > now_q ? chain_now - now_q : 0))
  else $error("projected backlog %0d below the exact finish time %0d of %0d reservations",
              emu_proj_backlog_o, chain_now > now_q ? chain_now - now_q : 0, reserved_q);

  // COVER POINTS
  cover_emulator_full :
  cover property (@(posedge clk_i) disable iff (!rst_ni) cfg_depth_i != '0 && !emu_sched_release_ok_o);

  cover_drop_nothing_pending :
  cover property (@(posedge clk_i) disable iff (!rst_ni) sched_emu_drop_i && !sched_emu_drop_later_i);

  cover_drop_meets_admission :
  cover property (@(posedge clk_i) disable iff (!rst_ni) sched_emu_drop_i && sched_emu_admit_i);

endmodule

bind sgt_throttle_emu sgt_throttle_emu_checker u_throttle_emu_checker (.*);
