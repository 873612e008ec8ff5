// Free-slot placement of special triggers and the calibration slot claim.
module sgt_sched_special
  import sgt_pkg::*;
  import sgt_ctrl_pkg::*;
(
    input  logic                         clk_i,
    input  logic                         rst_ni,
    input  logic                         run_start_i,
    input  coarse_t                      now_i,
    input  logic    [     SPACING_W-1:0] cfg_spacing_i,
    input  logic    [CALIB_OFFSET_W-1:0] cfg_calib_offset_i,
    input  logic                         cfg_trigger_enable_i,
    // requests
    input  logic                         special_sched_req_i,
    input  logic                         special_sched_calib_req_i,
    // conditions of a free slot
    input  logic                         throttle_sched_special_ok_i,
    input  logic                         record_sched_log_full_i,
    input  logic                         pending_empty_i,
    input  logic                         head_valid_i,
    input  logic    [        SLOT_W-1:0] head_slot_i,
    input  logic                         fire_i,
    // timeline of the admission stage
    input  logic                         admit_i,
    input  logic    [        SLOT_W-1:0] admit_slot_i,
    input  coarse_t                      admit_slot_spaced_i,
    input  logic                         last_far_i,
    input  coarse_t                      last_spaced_i,
    input  logic                         calib_done_i,
    // placement and claim
    output logic                         place_o,
    output logic                         calib_claim_o,
    output coarse_t                      calib_slot_o,
    output coarse_t                      calib_held_slot_o,
    output logic                         calib_busy_o,
    output logic                         calib_due_o,
    output logic                         admit_calib_near_o
);

  localparam int unsigned GAP_W = SPACING_W;
  localparam int unsigned CALIB_MARGIN = 8;
  localparam int unsigned CLAIM_LEAD = CALIB_MARGIN + 1;  // margin seen from the next cycle
  localparam int unsigned RELEASE_LEAD = 2;

  typedef logic [SLOT_W-1:0] slot_t;
  typedef logic signed [SLOT_W-1:0] slot_diff_t;

  // STROBE GAP
  // The gap is now + 1 minus the slot of the last strobe. Run start leaves it alone, because a
  // strobe just before the run start still needs its spacing on the wire.
  logic [GAP_W-1:0] gap_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      gap_q <= '1;
    end else if (fire_i) begin
      gap_q <= GAP_W'(1);
    end else if (gap_q != '1) begin
      gap_q <= gap_q + 1'b1;
    end
  end

  // FREE SLOT
  // A slot is spaced when it lies at least the spacing past now + 1, modulo 2^SLOT_W. Because now_i
  // arrives late, the spacing is taken off in the same carry chain as the distance, and the carries
  // of the two sums into bit SLOT_W differ exactly when the slot is spaced.
  function automatic logic slot_spaced(slot_t slot, slot_t now, logic [SPACING_W-1:0] spacing);
    logic [  SLOT_W:0] ahead = {1'b0, slot} + {1'b0, ~now};
    logic [SLOT_W+1:0] room = {2'b0, slot} + {2'b0, ~now} + {2'b0, ~slot_t'(spacing)} + 1'b1;
    return room[SLOT_W] ^ ahead[SLOT_W];
  endfunction

  logic    head_spaced;
  logic    calib_spaced;
  logic    head_clear;
  logic    calib_clear;
  logic    calib_busy_q;
  coarse_t calib_slot_q;

  assign head_spaced = slot_spaced(head_slot_i, SLOT_W'(now_i), cfg_spacing_i);
  assign calib_spaced = slot_spaced(SLOT_W'(calib_slot_q), SLOT_W'(now_i), cfg_spacing_i);
  assign head_clear = pending_empty_i || (head_valid_i && head_spaced);
  assign calib_clear = !calib_busy_q || calib_spaced;

  // Specials go out only while triggers are enabled, and requests wait otherwise.
  assign place_o = special_sched_req_i && cfg_trigger_enable_i && !run_start_i &&
      throttle_sched_special_ok_i &&
      !record_sched_log_full_i && gap_q >= cfg_spacing_i && head_clear && calib_clear;

  // CALIBRATION CLAIM
  // The claim comes after the admission of its cycle, so the slot is taken from the timeline with
  // that admission and both compares run before the admission decision selects one.
  localparam int unsigned LEAD_W = CALIB_OFFSET_W + 1;

  typedef logic [LEAD_W-1:0] lead_t;

  logic    [GAP_W-1:0] gap_shortfall;  // SPACING - gap
  lead_t               offset_lead;  // CALIB_OFFSET + 9
  lead_t               gap_lead;  // SPACING + 1 - gap
  lead_t               early_lead;
  coarse_t             early_q;  // now + max(CALIB_OFFSET + 8, SPACING - gap of the previous cycle)
  logic                early_valid_q;
  logic                early_wins_admit;
  logic                early_wins_last;
  coarse_t             claim_slot;
  logic                claim;

  // A run start clears the last slot but not the strobe gap, so the floor keeps a claim SPACING
  // after a strobe of the ended run. The gap is that of the cycle before the claim, which misses a
  // strobe fired in that cycle, but such a strobe belongs to the run and the last slot holds it.
  assign offset_lead = lead_t'(cfg_calib_offset_i) + lead_t'(CLAIM_LEAD);
  assign gap_shortfall = cfg_spacing_i - gap_q;
  assign gap_lead = gap_q > cfg_spacing_i ? '0 : lead_t'(gap_shortfall) + lead_t'(1);
  assign early_lead = gap_lead > offset_lead ? gap_lead : offset_lead;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      early_q       <= '0;
      early_valid_q <= 1'b0;
    end else begin
      early_q       <= now_i + coarse_t'(early_lead);
      early_valid_q <= !run_start_i;
    end
  end

  assign early_wins_admit = $signed(early_q - admit_slot_spaced_i) >= 0;
  assign early_wins_last  = $signed(early_q - last_spaced_i) >= 0;

  always_comb begin
    if (admit_i) begin
      claim_slot = early_wins_admit ? early_q : admit_slot_spaced_i;
    end else if (!last_far_i) begin
      claim_slot = early_wins_last ? early_q : last_spaced_i;
    end else begin
      claim_slot = early_q;
    end
  end

  assign claim = special_sched_calib_req_i && cfg_trigger_enable_i && !calib_busy_q && !run_start_i &&
      early_valid_q &&
      !place_o;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      calib_busy_q <= 1'b0;
      calib_slot_q <= '0;
    end else if (run_start_i) begin
      calib_busy_q <= 1'b0;
    end else if (claim) begin
      calib_busy_q <= 1'b1;
      calib_slot_q <= claim_slot;
    end else if (calib_done_i) begin
      calib_busy_q <= 1'b0;
    end
  end

  // CALIBRATION RELEASE
  logic calib_due_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      calib_due_q <= 1'b0;
    end else begin
      calib_due_q <= calib_busy_q && !run_start_i && !calib_done_i &&
          SLOT_W'(calib_slot_q) == SLOT_W'(now_i) + slot_t'(RELEASE_LEAD);
    end
  end

  // ADMISSION NEAR THE CLAIM
  slot_diff_t calib_offset;

  assign calib_offset = slot_diff_t'(admit_slot_i - slot_t'(calib_slot_q));
  assign admit_calib_near_o = calib_busy_q &&
      calib_offset < slot_diff_t'(cfg_spacing_i) && calib_offset > -slot_diff_t'(cfg_spacing_i);

  assign calib_claim_o = claim;
  assign calib_slot_o = claim ? claim_slot : calib_slot_q;
  assign calib_held_slot_o = calib_slot_q;
  assign calib_busy_o = calib_busy_q;
  assign calib_due_o = calib_due_q;

endmodule
