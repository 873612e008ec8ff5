// Throttle: detector choke and error, autochoke, event-builder lock and buffer emulators.
module sgt_throttle
  import sgt_pkg::*;
  import sgt_ctrl_pkg::*;
(
    input  logic                         clk_i,
    input  logic                         rst_ni,
    input  logic                         run_start_i,
    // detector and event-builder inputs, asynchronous
    input  logic     [  MAX_SOURCES-1:0] choke_i,
    input  logic     [  MAX_SOURCES-1:0] error_i,
    input  logic                         eb_release_i,
    // settings and commands
    input  logic     [  MAX_SOURCES-1:0] cfg_choke_enable_i,
    input  logic     [  MAX_SOURCES-1:0] cfg_error_enable_i,
    input  logic     [     PERIOD_W-1:0] cfg_autochoke_period_i,
    input  logic     [       MARK_W-1:0] cfg_autochoke_high_i,
    input  logic     [       MARK_W-1:0] cfg_autochoke_low_i,
    input  logic                         cfg_lock_enable_i,
    input  logic     [  EMU_DEPTH_W-1:0] cfg_emu_depth_i                  [NUM_EMULATORS],
    input  logic     [EMU_READOUT_W-1:0] cfg_emu_readout_i                [NUM_EMULATORS],
    input  logic                         ctrl_lock_release_i,
    // scheduler
    input  logic     [   EMU_LEAD_W-1:0] sched_throttle_lead_i,
    input  logic                         sched_throttle_admit_i,
    output logic                         throttle_sched_admit_ok_o,
    output logic                         throttle_sched_admit_special_ok_o,
    input  logic                         sched_throttle_special_i,
    input  logic                         sched_throttle_strobe_i,
    input  logic                         sched_throttle_physics_i,
    input  logic                         sched_throttle_drop_i,
    input  logic                         sched_throttle_drop_later_i,
    output logic                         throttle_sched_special_ok_o,
    output logic                         throttle_sched_drop_o,
    output outcome_e                     throttle_sched_cause_o,
    // special trigger generator
    output logic                         throttle_special_choke_o,
    output logic                         throttle_special_error_o
);

  // SYNCHRONIZERS
  logic [MAX_SOURCES-1:0] choke_sync;
  logic [MAX_SOURCES-1:0] error_sync;
  logic                   release_sync;

  sgt_sync #(
      .WIDTH(MAX_SOURCES)
  ) u_choke_sync (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .data_i(choke_i),
      .data_o(choke_sync)
  );

  sgt_sync #(
      .WIDTH(MAX_SOURCES)
  ) u_error_sync (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .data_i(error_i),
      .data_o(error_sync)
  );

  sgt_sync #(
      .WIDTH(1)
  ) u_release_sync (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .data_i(eb_release_i),
      .data_o(release_sync)
  );

  logic choke;
  logic error;

  assign choke = |(choke_sync & cfg_choke_enable_i);
  assign error = |(error_sync & cfg_error_enable_i);

  // EVENT-BUILDER LOCK
  // The scheduler reports a strobe in the cycle before its slot. A release in that slot cycle leaves
  // the lock set, because the event builder has not yet seen that event, so the strobe is held for one
  // cycle. A release already counts for the checks of its own cycle.
  logic strobe_slot_q;
  logic release_sync_q;
  logic release_edge;
  logic lock_q;
  logic lock;

  assign release_edge = release_sync && !release_sync_q;
  assign lock = lock_q && !release_edge && !ctrl_lock_release_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      release_sync_q <= 1'b0;
      strobe_slot_q  <= 1'b0;
      lock_q         <= 1'b0;
    end else begin
      release_sync_q <= release_sync;
      strobe_slot_q  <= sched_throttle_strobe_i;
      if (run_start_i || !cfg_lock_enable_i) begin
        lock_q <= 1'b0;
      end else if (sched_throttle_strobe_i || strobe_slot_q) begin
        lock_q <= 1'b1;
      end else if (release_edge || ctrl_lock_release_i) begin
        lock_q <= 1'b0;
      end
    end
  end

  // AUTOCHOKE
  logic [          PERIOD_W-1:0] leak_count_q;
  logic [AUTOCHOKE_BUCKET_W-1:0] bucket_q;
  logic [AUTOCHOKE_BUCKET_W-1:0] bucket_d;
  logic                          autochoke_q;
  logic                          autochoke_on;
  logic                          leak;

  assign autochoke_on = cfg_autochoke_period_i != '0;
  assign leak = autochoke_on && leak_count_q >= cfg_autochoke_period_i - 1'b1;

  always_comb begin
    bucket_d = bucket_q;
    if (sched_throttle_physics_i && !leak && bucket_q != '1) begin
      bucket_d = bucket_q + 1'b1;
    end else if (leak && !sched_throttle_physics_i && bucket_q != '0) begin
      bucket_d = bucket_q - 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      leak_count_q <= '0;
      bucket_q     <= '0;
      autochoke_q  <= 1'b0;
    end else if (run_start_i || !autochoke_on) begin
      leak_count_q <= '0;
      bucket_q     <= '0;
      autochoke_q  <= 1'b0;
    end else begin
      leak_count_q <= leak ? '0 : leak_count_q + 1'b1;
      bucket_q     <= bucket_d;
      if (bucket_d > AUTOCHOKE_BUCKET_W'(cfg_autochoke_high_i)) begin
        autochoke_q <= 1'b1;
      end else if (bucket_d < AUTOCHOKE_BUCKET_W'(cfg_autochoke_low_i)) begin
        autochoke_q <= 1'b0;
      end
    end
  end

  // EMULATORS
  logic [NUM_EMULATORS-1:0] emu_admit_ok;
  logic [NUM_EMULATORS-1:0] emu_admit_special_ok;
  logic [NUM_EMULATORS-1:0] emu_release_ok;

  for (genvar k = 0; k < NUM_EMULATORS; k++) begin : g_emulator
    /* verilator lint_off UNUSEDSIGNAL */  // the backlogs are read by the checker only
    logic [EMU_BACKLOG_W-1:0] proj_backlog;
    logic [EMU_BACKLOG_W-1:0] rel_backlog;
    /* verilator lint_on UNUSEDSIGNAL */

    sgt_throttle_emu u_emu (
        .clk_i                       (clk_i),
        .rst_ni                      (rst_ni),
        .run_start_i                 (run_start_i),
        .cfg_depth_i                 (cfg_emu_depth_i[k]),
        .cfg_readout_i               (cfg_emu_readout_i[k]),
        .sched_emu_lead_i            (sched_throttle_lead_i),
        .sched_emu_admit_i           (sched_throttle_admit_i),
        .emu_sched_admit_ok_o        (emu_admit_ok[k]),
        .emu_sched_admit_special_ok_o(emu_admit_special_ok[k]),
        .sched_emu_special_i         (sched_throttle_special_i),
        .sched_emu_strobe_i          (sched_throttle_strobe_i),
        .sched_emu_drop_i            (sched_throttle_drop_i),
        .sched_emu_drop_later_i      (sched_throttle_drop_later_i),
        .emu_sched_release_ok_o      (emu_release_ok[k]),
        .emu_proj_backlog_o          (proj_backlog),
        .emu_rel_backlog_o           (rel_backlog)
    );
  end

  // RELEASE CHECKS
  logic emulator_full;

  assign emulator_full = !(&emu_release_ok);

  always_comb begin
    throttle_sched_drop_o  = 1'b1;
    throttle_sched_cause_o = OUT_EMULATOR;
    if (emulator_full) begin
      throttle_sched_cause_o = OUT_EMULATOR;
    end else if (lock) begin
      throttle_sched_cause_o = OUT_LOCK;
    end else if (error) begin
      throttle_sched_cause_o = OUT_ERROR;
    end else if (choke) begin
      throttle_sched_cause_o = OUT_CHOKE;
    end else if (autochoke_q) begin
      throttle_sched_cause_o = OUT_AUTOCHOKE;
    end else begin
      throttle_sched_drop_o = 1'b0;
    end
  end

  assign throttle_sched_admit_ok_o = &emu_admit_ok;
  assign throttle_sched_admit_special_ok_o = &emu_admit_special_ok;
  assign throttle_sched_special_ok_o = !lock && !emulator_full;

  assign throttle_special_choke_o = choke;
  assign throttle_special_error_o = error;

endmodule
