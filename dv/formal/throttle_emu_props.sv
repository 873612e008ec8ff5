// Proof wrapper of one buffer emulator against a reference derandomizer.
module throttle_emu_props
  import sgt_pkg::*;
  import sgt_ctrl_pkg::*;
#(
    parameter int unsigned DEPTH_MAX   = 4,
    parameter int unsigned READOUT_MAX = 4,
    parameter int unsigned LEAD_MAX    = 64,
    parameter int unsigned RESERVED    = 3   // pending reservations of the projection and drop proofs
) (
    input logic                     clk_i,
    input logic                     run_start_i,
    input logic [  EMU_DEPTH_W-1:0] cfg_depth_i,
    input logic [EMU_READOUT_W-1:0] cfg_readout_i,
    input logic [   EMU_LEAD_W-1:0] sched_emu_lead_i,
    input logic                     sched_emu_admit_i,
    input logic                     sched_emu_special_i,
    input logic                     sched_emu_strobe_i,
    input logic                     sched_emu_drop_i,
    input logic                     sched_emu_drop_later_i
);

  localparam int unsigned SETTLE = 4;  // cycles until a setting applies and its hold ends
  localparam int unsigned HELD_W = EMU_DEPTH_W + 1;
  localparam int unsigned LEFT_W = EMU_READOUT_W + 1;

  typedef logic [EMU_BACKLOG_W-1:0] backlog_t;
  typedef logic [HELD_W-1:0] held_t;
  typedef logic [LEFT_W-1:0] left_t;

  logic     rst_ni;
  logic     admit_ok;
  logic     admit_plain_ok;
  logic     admit_special_ok;
  logic     release_ok;
  backlog_t proj_backlog;
  backlog_t rel_backlog;

  sgt_throttle_emu u_emu (
      .clk_i                       (clk_i),
      .rst_ni                      (rst_ni),
      .run_start_i                 (run_start_i),
      .cfg_depth_i                 (cfg_depth_i),
      .cfg_readout_i               (cfg_readout_i),
      .sched_emu_lead_i            (sched_emu_lead_i),
      .sched_emu_admit_i           (sched_emu_admit_i),
      .emu_sched_admit_ok_o        (admit_plain_ok),
      .emu_sched_admit_special_ok_o(admit_special_ok),
      .sched_emu_special_i         (sched_emu_special_i),
      .sched_emu_strobe_i          (sched_emu_strobe_i),
      .sched_emu_drop_i            (sched_emu_drop_i),
      .sched_emu_drop_later_i      (sched_emu_drop_later_i),
      .emu_sched_release_ok_o      (release_ok),
      .emu_proj_backlog_o          (proj_backlog),
      .emu_rel_backlog_o           (rel_backlog)
  );

  // The scheduler selects the projection after a special of the same cycle.
  assign admit_ok = sched_emu_special_i ? admit_special_ok : admit_plain_ok;

  // RESET AND HISTORY
  logic init_q = 1'b1;
  logic [2:0] settle_q;
  logic settled;
  logic [EMU_DEPTH_W-1:0] depth_q;
  logic [EMU_READOUT_W-1:0] readout_q;
  logic [EMU_LEAD_W-1:0] lead_q;
  held_t depth;
  left_t readout;

  always_ff @(posedge clk_i) begin
    init_q <= 1'b0;
    depth_q <= cfg_depth_i;
    readout_q <= cfg_readout_i;
    lead_q <= sched_emu_lead_i;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      settle_q <= '0;
    end else if (!settled) begin
      settle_q <= settle_q + 1'b1;
    end
  end

  assign rst_ni = !init_q;
  assign settled = settle_q == 3'(SETTLE);
  assign depth = held_t'(cfg_depth_i);
  assign readout = left_t'(cfg_readout_i);

  // ENVIRONMENT
  // Depth and readout are held from reset, and nothing happens before they apply. The port rules
  // of the scheduler hold: a special comes with its strobe and never with a drop, a release
  // either strobes or drops, and an admission follows the projection.
  always_comb begin
    assume (init_q || cfg_depth_i == depth_q);
    assume (init_q || cfg_readout_i == readout_q);
    assume (cfg_depth_i >= EMU_DEPTH_W'(1) && cfg_depth_i <= EMU_DEPTH_W'(DEPTH_MAX));
    assume (cfg_readout_i >= EMU_READOUT_W'(1) && cfg_readout_i <= EMU_READOUT_W'(READOUT_MAX));
    assume (sched_emu_lead_i <= EMU_LEAD_W'(LEAD_MAX));
    assume (settled || !(sched_emu_admit_i || sched_emu_special_i || sched_emu_strobe_i ||
                         sched_emu_drop_i || run_start_i));
    assume (!sched_emu_special_i || sched_emu_strobe_i);
    assume (!(sched_emu_strobe_i && sched_emu_drop_i));
    assume (!sched_emu_admit_i || admit_ok);
  end

  // REFERENCE DERANDOMIZER
  // held_q events are buffered and the oldest finishes its readout in left_q cycles. A strobe in
  // this cycle delivers its event in the next one, after the readout that ends there.
  held_t held_q;
  left_t left_q;
  held_t held_drained;
  left_t left_drained;

  always_comb begin
    if (held_q != '0 && left_q == left_t'(1)) begin
      held_drained = held_q - 1'b1;
      left_drained = held_drained != '0 ? readout : '0;
    end else begin
      held_drained = held_q;
      left_drained = held_q != '0 ? left_q - 1'b1 : '0;
    end
  end

  // Run start clears the emulator, so the derandomizer is taken to be empty then as well.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      held_q <= '0;
      left_q <= '0;
    end else if (run_start_i) begin
      held_q <= '0;
      left_q <= '0;
    end else if (sched_emu_strobe_i) begin
      held_q <= held_drained + 1'b1;
      left_q <= held_drained == '0 ? readout : left_drained;
    end else begin
      held_q <= held_drained;
      left_q <= left_drained;
    end
  end

  // The exact state is the reference: the last finish time minus now. The settings and the
  // registered lead sit in the emulator's registers once settled.
  typedef logic signed [EMU_BACKLOG_W:0] wide_t;

  backlog_t limit;
  backlog_t lead;

  assign limit = backlog_t'(depth - 1'b1) * backlog_t'(readout);
  assign lead = backlog_t'(lead_q);

  // EARLIER FORMS OF THE CHECKS
  // In every state the registered release check must equal the compare of the exact backlog with the
  // limit plus one of the cycle before, and the answer after a special the compare of the floored
  // projection.
  backlog_t limit_next_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      limit_next_q <= backlog_t'(1);
    end else begin
      limit_next_q <= backlog_t'(u_emu.limit_q) + backlog_t'(1);
    end
  end

  always_comb begin
    if (rst_ni) begin
      assert (release_ok == (!u_emu.enabled_q || rel_backlog <= limit_next_q));
      assert (admit_special_ok == (!u_emu.enabled_q ||
                                   wide_t'(u_emu.proj_floor) <= u_emu.admit_bound_special_q));
    end
  end

  always_comb begin
    if (rst_ni) begin
      assert (settle_q <= 3'(SETTLE));
      assert (settled || (held_q == '0 && rel_backlog == '0 && proj_backlog == '0 &&
                          u_emu.res_q == '0));
      // A readout other than the reset value 1 begins a hold when it applies, which ends two
      // cycles later because nothing went out before it.
      assert (u_emu.hold_q == '0);
      assert (settle_q < 3'(1) || u_emu.readout_first_q == backlog_t'(readout));
      assert (settle_q < 3'(2) || !u_emu.readout_change_first_q);
      assert (settle_q < 3'(3) || !u_emu.readout_change_q);
    end
    if (rst_ni && settled) begin
      assert (u_emu.enabled_q && u_emu.enabled_first_q);
      assert (backlog_t'(u_emu.limit_q) == limit && limit_next_q == limit + 1'b1);
      assert (u_emu.readout_first_q == backlog_t'(readout));
      assert (u_emu.bound_readout_q == cfg_readout_i);
      assert (u_emu.readout_less_q == backlog_t'(readout) - 1'b1);
      assert (u_emu.readout_more_q == backlog_t'(readout) + 1'b1);
      assert (u_emu.readout_twice_less_q == backlog_t'(readout) + backlog_t'(readout) - 1'b1);
      assert (u_emu.lead_q == lead);
      assert (u_emu.lead_done_q == lead + backlog_t'(readout) - 1'b1);
      assert (u_emu.lead_short_q == wide_t'(lead) - wide_t'(readout));
      assert (u_emu.admit_bound_q == lead + limit);
      assert (u_emu.admit_bound_special_q == wide_t'(lead) + wide_t'(limit) - wide_t'(readout));
      assert (held_q <= depth);
      assert (held_q == '0 ? (left_q == '0 && rel_backlog == '0) : (left_q >= left_t'(1) &&
              left_q <= readout && rel_backlog ==
              backlog_t'(held_q - 1'b1) * backlog_t'(readout) + backlog_t'(left_q)));
    end
  end

`ifdef PROOF_RELEASE
  // A strobe that the exact state passes, physics or special, finds room in the derandomizer.
  always_comb begin
    assume (!sched_emu_strobe_i || release_ok);
    if (rst_ni && settled) begin
      assert (!release_ok || held_drained < depth);
    end
  end

`ifdef COVER
  cover property (@(posedge clk_i) rst_ni && settled && sched_emu_strobe_i && depth == held_t'(3) &&
                  held_drained == depth - 1'b1);
  cover property (@(posedge clk_i) rst_ni && settled && !release_ok && !run_start_i);
`endif
`endif

`ifdef PROOF_PROJECTION
`define RESERVATIONS
`endif
`ifdef PROOF_DROP
`define RESERVATIONS
`endif

`ifdef RESERVATIONS
  // RESERVATIONS
  // The scheduler releases every admitted reservation at its slot, admits in slot order, and places
  // a special only in a free slot, so ahead of every pending reservation.
  typedef logic [EMU_LEAD_W-1:0] due_t;  // cycles to the release cycle S - 1
  typedef logic [$clog2(RESERVED+1)-1:0] reserved_t;

  due_t      due_q   [RESERVED];
  reserved_t reserved_q;
  logic      release_now;
  due_t      admit_due;

  assign release_now = reserved_q != '0 && due_q[0] == '0;
  assign admit_due = lead_q - 1'b1;

  // The exact finish time of the reservations is the exact state followed through the pending
  // reservations in slot order, and each reservation was admissible behind the ones before it
  // while nothing dropped. The finish time of the reservations alone starts from an idle
  // derandomizer. Both are taken as backlogs, minus now.
  backlog_t projected;
  backlog_t alone;
  logic     admissible;

  always_comb begin
    projected  = rel_backlog;
    alone      = '0;
    admissible = 1'b1;
    for (int k = 0; k < RESERVED; k++) begin
      if (reserved_t'(k) < reserved_q) begin
        admissible &= projected <= backlog_t'(due_q[k]) + 1'b1 + limit;
        projected = (projected > backlog_t'(due_q[k]) + 1'b1 ? projected :
            backlog_t'(due_q[k]) + 1'b1) + backlog_t'(readout);
        alone = (alone > backlog_t'(due_q[k]) + 1'b1 ? alone : backlog_t'(due_q[k]) + 1'b1) +
            backlog_t'(readout);
      end
    end
  end

  always_comb begin
    if (rst_ni) begin
      assert (settled || reserved_q == '0);
    end
    if (rst_ni && settled) begin
      for (int k = 0; k < RESERVED; k++) begin
        if (reserved_t'(k) < reserved_q) begin
          assert (due_q[k] < due_t'(LEAD_MAX));
        end
        if (reserved_t'(k + 1) < reserved_q) begin
          assert (due_q[k+1] > due_q[k]);
        end
      end
    end
  end

  always_comb begin
    assume (!sched_emu_admit_i || (lead_q >= EMU_LEAD_W'(2) && reserved_q < reserved_t'(RESERVED) &&
            (reserved_q == '0 || admit_due > due_q[reserved_q-1'b1])));
    assume (!sched_emu_special_i || !release_now);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      reserved_q <= '0;
      for (int k = 0; k < RESERVED; k++) begin
        due_q[k] <= '0;
      end
    end else if (run_start_i) begin
      reserved_q <= '0;
    end else begin
      automatic reserved_t count = reserved_q;
      automatic due_t due[RESERVED];
      for (int k = 0; k < RESERVED; k++) begin
        due[k] = due_q[k];
      end
      if (release_now) begin
        for (int k = 0; k < RESERVED - 1; k++) begin
          due[k] = due[k+1];
        end
        count = count - 1'b1;
      end
      for (int k = 0; k < RESERVED; k++) begin
        due[k] = due[k] - 1'b1;
      end
      if (sched_emu_admit_i) begin
        due[count] = admit_due - 1'b1;
        count = count + 1'b1;
      end
      reserved_q <= count;
      for (int k = 0; k < RESERVED; k++) begin
        due_q[k] <= due[k];
      end
    end
  end
`endif

`ifdef PROOF_PROJECTION
  // Without drops, and with specials only while nothing is pending, every admission that the
  // projection passes also passes its release and finds room in the derandomizer, and the
  // projection is exact.
  always_comb begin
    assume (!sched_emu_drop_i);
    assume (sched_emu_strobe_i == (release_now || sched_emu_special_i));
    assume (!sched_emu_special_i || (reserved_q == '0 && release_ok));
    assume (!run_start_i);
    if (rst_ni && settled) begin
      assert (proj_backlog == projected);
      assert (admissible);
      assert (!release_now || release_ok);
      assert (!sched_emu_strobe_i || held_drained < depth);
    end
  end

`ifdef COVER
  cover property (@(posedge clk_i) rst_ni && settled && release_now && depth == held_t'(2) &&
                  held_drained == depth - 1'b1 && reserved_q == reserved_t'(RESERVED));
  cover property (@(posedge clk_i) rst_ni && settled && !admit_ok && reserved_q != '0);
`endif
`endif

`ifdef PROOF_DROP
  // DROPS
  // A release strobes when the exact state passes it and is dropped otherwise or at will, and a
  // special may be placed with reservations pending. The projection never falls below the exact
  // finish time of the pending reservations, and the reservation state never below the finish time
  // of the pending reservations alone.
  //
  // The overestimate grows by R at most at each drop with a later reservation pending and at each
  // special placed with reservations pending, and never grows otherwise: over_q is its bound,
  // counted from the last cycle in which the projection was exact. After an admission the
  // projection stays within the limit, plus R per later special, of the finish time of that
  // admission, which the exact finish time does not go below until the admitted reservation is
  // dropped with nothing pending: last_q is that finish time minus now, and specials_q counts the
  // specials since the admission up to 3.
  //
  // The proof is unbounded, k-induction at depth 4 with settings of D <= 4, R <= 4 and leads up to
  // 64. Two helpers close the induction: the reservation state lies at or below the projection, and
  // the projection at most AHEAD above the exact state, so no sum leaves the 26 bits. The cover task
  // reaches a drop with two reservations pending after it and an admission that the projection
  // refuses while the exact finish time would pass it, the shape of the worked case of the
  // interface.
  localparam backlog_t AHEAD = backlog_t'(LEAD_MAX + DEPTH_MAX * READOUT_MAX);
  localparam backlog_t OVER_MAX = backlog_t'(1) << (EMU_BACKLOG_W - 2);

  logic           drop_alone;
  logic           grows;
  backlog_t       over;
  backlog_t       specials_ahead;
  backlog_t       over_q;
  backlog_t       last_q;
  logic           last_live_q;
  logic     [1:0] specials_q;

  assign drop_alone = sched_emu_drop_i && !sched_emu_drop_later_i && !sched_emu_admit_i;
  assign grows = (sched_emu_special_i && reserved_q != '0) ||
      (sched_emu_drop_i && sched_emu_drop_later_i);
  assign over = proj_backlog == projected ? '0 : over_q;
  assign specials_ahead = specials_q == 2'd0 ? '0 : specials_q == 2'd1 ? backlog_t'(readout) :
      backlog_t'(readout) + backlog_t'(readout);

  always_comb begin
    assume (!sched_emu_drop_i || release_now);
    assume (sched_emu_strobe_i == ((release_now && !sched_emu_drop_i) || sched_emu_special_i));
    assume (!sched_emu_strobe_i || release_ok);
    assume (sched_emu_drop_later_i == (reserved_q > reserved_t'(1)));
    if (rst_ni) begin
      assert (settled || (over_q == '0 && last_q == '0 && !last_live_q && specials_q == '0));
    end
    if (rst_ni && settled) begin
      assert (proj_backlog >= projected);
      assert (u_emu.res_q >= alone);
      assert (proj_backlog >= u_emu.res_q);
      assert (proj_backlog <= rel_backlog + AHEAD);
      assert (over_q == OVER_MAX || proj_backlog - projected <= over_q);
      if (last_live_q) begin
        assert (projected >= last_q);
        assert (specials_q == 2'd3 || proj_backlog <= last_q + limit + specials_ahead);
        assert (reserved_q == '0 || last_q == backlog_t'(due_q[reserved_q-1'b1]) + 1'b1 +
                backlog_t'(readout));
      end else begin
        assert (reserved_q == '0 && proj_backlog == projected);
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      over_q      <= '0;
      last_q      <= '0;
      last_live_q <= 1'b0;
      specials_q  <= '0;
    end else if (run_start_i) begin
      over_q      <= '0;
      last_q      <= '0;
      last_live_q <= 1'b0;
      specials_q  <= '0;
    end else begin
      if (drop_alone) begin
        over_q <= '0;
      end else if (grows) begin
        over_q <= over >= OVER_MAX - backlog_t'(readout) ? OVER_MAX : over + backlog_t'(readout);
      end else begin
        over_q <= over;
      end
      if (sched_emu_admit_i) begin
        last_q      <= lead + backlog_t'(readout) - 1'b1;
        last_live_q <= 1'b1;
        specials_q  <= '0;
      end else begin
        last_q <= last_q == '0 ? '0 : last_q - 1'b1;
        if (drop_alone) begin
          last_live_q <= 1'b0;
        end
        if (sched_emu_special_i && specials_q != 2'd3) begin
          specials_q <= specials_q + 1'b1;
        end
      end
    end
  end

`ifdef COVER
  // The shape of the worked case: a drop with two reservations pending after it, then with two
  // pending a candidate that the projection refuses though the exact finish time would admit it,
  // and a drop with nothing pending in the cycle of an admission.
  cover property (@(posedge clk_i) rst_ni && settled && sched_emu_drop_i &&
                  reserved_q == reserved_t'(3) && readout == left_t'(4));
  cover property (@(posedge clk_i) rst_ni && settled && reserved_q == reserved_t'(2) && !admit_ok &&
                  projected <= lead + limit);
  cover property (@(posedge clk_i) rst_ni && settled && sched_emu_drop_i && sched_emu_admit_i &&
                  !sched_emu_drop_later_i);
`endif
`endif

endmodule
