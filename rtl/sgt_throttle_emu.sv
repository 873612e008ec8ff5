// Buffer emulator: projected, exact and reservation readout finish times of one derandomizer.
module sgt_throttle_emu
  import sgt_pkg::*;
  import sgt_ctrl_pkg::*;
(
    input  logic                     clk_i,
    input  logic                     rst_ni,
    input  logic                     run_start_i,
    input  logic [  EMU_DEPTH_W-1:0] cfg_depth_i,
    input  logic [EMU_READOUT_W-1:0] cfg_readout_i,
    // admission
    input  logic [   EMU_LEAD_W-1:0] sched_emu_lead_i,
    input  logic                     sched_emu_admit_i,
    output logic                     emu_sched_admit_ok_o,
    output logic                     emu_sched_admit_special_ok_o,
    // strobes, specials and drops
    input  logic                     sched_emu_special_i,
    input  logic                     sched_emu_strobe_i,
    input  logic                     sched_emu_drop_i,
    input  logic                     sched_emu_drop_later_i,
    output logic                     emu_sched_release_ok_o,
    // state as finish time minus now
    output logic [EMU_BACKLOG_W-1:0] emu_proj_backlog_o,
    output logic [EMU_BACKLOG_W-1:0] emu_rel_backlog_o
);

  localparam int unsigned LIMIT_W = EMU_DEPTH_W - 1 + EMU_READOUT_W;
  localparam int unsigned WIDE_W = EMU_BACKLOG_W + 1;

  typedef logic [EMU_BACKLOG_W-1:0] backlog_t;
  typedef logic signed [WIDE_W-1:0] wide_t;
  typedef logic [EMU_READOUT_W-1:0] readout_t;

  localparam backlog_t HOLD_LEAD = backlog_t'(3);  // a hold is chosen two cycles ahead, past now + 1

  // SETTINGS
  // The limit is a registered product of the depth and the bound readout. Every path takes a setting
  // through two registers, so a new depth or readout applies to the projection and to the exact state
  // in the same cycle, two cycles after it switches.
  logic                   enabled_first_q;
  logic                   enabled_q;
  logic     [LIMIT_W-1:0] limit_q;
  backlog_t               readout_first_q;
  backlog_t               readout_less_q;
  backlog_t               readout_more_q;
  backlog_t               readout_twice_less_q;
  readout_t               bound_readout;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      enabled_first_q      <= 1'b0;
      enabled_q            <= 1'b0;
      limit_q              <= '0;
      readout_first_q      <= backlog_t'(1);
      readout_less_q       <= '0;
      readout_more_q       <= backlog_t'(2);
      readout_twice_less_q <= backlog_t'(1);
    end else begin
      enabled_first_q      <= cfg_depth_i != '0;
      enabled_q            <= enabled_first_q;
      limit_q              <= LIMIT_W'(cfg_depth_i - 1'b1) * LIMIT_W'(bound_readout);
      readout_first_q      <= backlog_t'(cfg_readout_i);
      readout_less_q       <= readout_first_q - backlog_t'(1);
      readout_more_q       <= readout_first_q + backlog_t'(1);
      readout_twice_less_q <= {readout_first_q[EMU_BACKLOG_W-2:0], 1'b0} - backlog_t'(1);
    end
  end

  // CANDIDATE THRESHOLDS
  // These are registered from the first setting stage, so in the admission cycle they match the
  // second stage that the state update uses.
  backlog_t lead_q;
  backlog_t lead_done_q;  // lead + R - 1
  wide_t    lead_short_q;  // lead - R
  backlog_t admit_bound_q;  // lead + limit
  wide_t    admit_bound_special_q;  // lead + limit - R

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lead_q                <= '0;
      lead_done_q           <= '0;
      lead_short_q          <= '0;
      admit_bound_q         <= '0;
      admit_bound_special_q <= '0;
    end else begin
      lead_q <= backlog_t'(sched_emu_lead_i);
      lead_done_q <= backlog_t'(sched_emu_lead_i) + readout_first_q - backlog_t'(1);
      lead_short_q <= wide_t'(sched_emu_lead_i) - wide_t'(readout_first_q);
      admit_bound_q <= backlog_t'(sched_emu_lead_i) + backlog_t'(limit_q);
      admit_bound_special_q <= wide_t'(sched_emu_lead_i) + wide_t'(limit_q) -
          wide_t'(readout_first_q);
    end
  end

  // STATE
  // The reservation state is the finish time of the reservations alone, without the strobes and
  // specials of the exact state. It bounds the finish time of the reservations after a dropped one,
  // so a drop with a later reservation pending sets the projection to max(F_proj - R, F_res), and a
  // drop with none sets it to the exact state and empties the reservation state.
  backlog_t proj_q;
  backlog_t rel_q;
  backlog_t res_q;
  backlog_t proj_d;
  backlog_t rel_d;
  backlog_t res_d;

  backlog_t proj_floor;
  backlog_t rel_floor;
  backlog_t proj_decay;
  backlog_t rel_decay;
  backlog_t rel_strobe;
  backlog_t res_decay;
  backlog_t proj_special;
  backlog_t proj_special_admit;
  backlog_t proj_admit;
  backlog_t proj_later;
  backlog_t proj_later_admit;
  backlog_t rel_admit;
  backlog_t res_grown;
  backlog_t res_admit;
  wide_t    proj_short;
  wide_t    proj_less;
  logic     proj_over_lead;
  logic     proj_over_res;

  assign proj_floor = proj_q == '0 ? backlog_t'(1) : proj_q;
  assign rel_floor = rel_q == '0 ? backlog_t'(1) : rel_q;
  assign proj_decay = proj_q == '0 ? '0 : proj_q - 1'b1;
  assign rel_decay = rel_q == '0 ? '0 : rel_q - 1'b1;
  assign res_decay = res_q == '0 ? '0 : res_q - 1'b1;

  assign proj_less = wide_t'(proj_q) - wide_t'(1);
  assign proj_short = wide_t'(proj_q) - wide_t'(readout_more_q);
  assign res_grown = res_q + readout_less_q;

  // Every value below is taken one cycle on, so each is one less than the finish time minus now.
  assign proj_special = proj_floor + readout_less_q;
  assign proj_special_admit = wide_t'(proj_floor) >= lead_short_q ?
      proj_floor + readout_twice_less_q : lead_done_q;
  assign proj_admit = proj_q >= lead_q ? proj_q + readout_less_q : lead_done_q;
  assign rel_admit = rel_q >= lead_q ? rel_q + readout_less_q : lead_done_q;
  assign res_admit = res_q >= lead_q ? res_grown : lead_done_q;

  // A drop with a later reservation pending: max(F_proj - R, F_res). With an admission in the same
  // cycle, added after the drop, this is max(F_proj, F_res + R, S + R), taken from three compares
  // in parallel.
  assign proj_later = proj_short >= wide_t'(res_decay) ? backlog_t'(proj_short) : res_decay;
  assign proj_over_lead = proj_less >= wide_t'(lead_done_q);
  assign proj_over_res = proj_less >= wide_t'(res_grown);
  assign proj_later_admit = proj_over_lead && proj_over_res ? backlog_t'(proj_less) : res_admit;

  assign rel_strobe = rel_floor + readout_less_q;

  always_comb begin
    rel_d = sched_emu_strobe_i ? rel_strobe : rel_decay;

    // special, then the drop, then the admission
    if (sched_emu_special_i) begin
      proj_d = sched_emu_admit_i ? proj_special_admit : proj_special;
    end else if (sched_emu_drop_i && sched_emu_drop_later_i) begin
      proj_d = sched_emu_admit_i ? proj_later_admit : proj_later;
    end else if (sched_emu_drop_i) begin
      proj_d = sched_emu_admit_i ? rel_admit : rel_d;
    end else if (sched_emu_admit_i) begin
      proj_d = proj_admit;
    end else begin
      proj_d = proj_decay;
    end

    // A drop with nothing pending empties the reservation state.
    if (sched_emu_drop_i && !sched_emu_drop_later_i) begin
      res_d = sched_emu_admit_i ? lead_done_q : '0;
    end else begin
      res_d = sched_emu_admit_i ? res_admit : res_decay;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      proj_q <= '0;
      rel_q  <= '0;
      res_q  <= '0;
    end else if (run_start_i) begin
      proj_q <= '0;
      rel_q  <= '0;
      res_q  <= '0;
    end else begin
      proj_q <= proj_d;
      rel_q  <= rel_d;
      res_q  <= res_d;
    end
  end

  // READOUT BOUND
  // The limit takes the bound readout, which is the smallest readout since a hold began. A hold
  // starts in the cycle a new readout applies and lasts at least two cycles and until now + 1
  // reaches the exact finish time of that cycle, so the events read out at an older setting are
  // gone before the bound rises. The bound is chosen two cycles ahead for the limit multiplier. The
  // exact state of the change cycle is not known then, so the first two cycles always hold.
  logic     readout_change;
  logic     readout_change_first_q;
  logic     readout_change_q;
  logic     hold_ahead;
  backlog_t hold_q;  // exact finish time of the last change minus now
  backlog_t hold_base;
  readout_t bound_readout_q;

  assign readout_change = cfg_readout_i != readout_t'(readout_first_q);
  assign hold_base = readout_change_q ? rel_q : hold_q;
  assign hold_ahead = readout_change || readout_change_first_q || hold_base > HOLD_LEAD;
  assign bound_readout = hold_ahead && bound_readout_q < cfg_readout_i ? bound_readout_q :
      cfg_readout_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      readout_change_first_q <= 1'b0;
      readout_change_q       <= 1'b0;
      hold_q                 <= '0;
      bound_readout_q        <= readout_t'(1);
    end else begin
      readout_change_first_q <= readout_change;
      readout_change_q       <= readout_change_first_q;
      hold_q                 <= hold_base == '0 ? '0 : hold_base - 1'b1;
      bound_readout_q        <= bound_readout;
    end
  end

  // CHECKS
  // The release check is registered from both next exact states against the next limit, so the
  // strobe only selects and the scheduler reads the check from a flop.
  backlog_t limit_next;
  logic     admit_fits;
  logic     admit_fits_special;
  logic     release_fits_strobe;
  logic     release_fits_decay;
  logic     release_ok_q;  // the exact state admits a strobe at now + 1

  assign limit_next = backlog_t'(limit_q) + backlog_t'(1);
  assign release_fits_strobe = rel_strobe <= limit_next;
  assign release_fits_decay = rel_decay <= limit_next;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      release_ok_q <= 1'b1;
    end else if (run_start_i) begin
      release_ok_q <= 1'b1;
    end else begin
      release_ok_q <= !enabled_first_q ||
          (sched_emu_strobe_i ? release_fits_strobe : release_fits_decay);
    end
  end

  assign admit_fits = proj_q <= admit_bound_q;
  // The floor of an empty projection is taken after the compare, so the zero test does not delay it.
  assign admit_fits_special = !admit_bound_special_q[WIDE_W-1] && (proj_q == '0 ?
      admit_bound_special_q != '0 :
      proj_q <= backlog_t'(admit_bound_special_q));

  assign emu_sched_admit_ok_o = !enabled_q || admit_fits;
  assign emu_sched_admit_special_ok_o = !enabled_q || admit_fits_special;
  assign emu_sched_release_ok_o = release_ok_q;

  assign emu_proj_backlog_o = proj_q;
  assign emu_rel_backlog_o = rel_q;

endmodule
