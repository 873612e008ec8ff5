// Fixed-latency scheduler: admission onto the strobe timeline, pending queue and release.
module sgt_sched
  import sgt_pkg::*;
  import sgt_ctrl_pkg::*;
#(
    parameter int unsigned QUEUE_DEPTH = PENDING_DEPTH
) (
    input  logic                               clk_i,
    input  logic                               rst_ni,
    input  logic                               run_start_i,
    input  coarse_t                            now_i,
    input  logic          [     LATENCY_W-1:0] cfg_latency_i,
    input  logic          [     SPACING_W-1:0] cfg_spacing_i,
    input  logic          [CALIB_OFFSET_W-1:0] cfg_calib_offset_i,
    input  logic                               cfg_trigger_enable_i,
    // candidates from the condition evaluator, with their statistics epoch
    input  logic                               cond_sched_valid_i,
    input  candidate_t                         cond_sched_cand_i,
    input  epoch_class_t                       stats_sched_epoch_i,
    input  logic                               stats_sched_spill_end_i,
    // record space and capture
    input  logic                               record_sched_capture_ready_i,
    input  logic          [   RECORD_ADDR_W:0] record_sched_free_beats_i,
    input  logic          [ RECORD_ADDR_W-1:0] record_sched_alloc_addr_i,
    output logic                               sched_record_capture_o,
    output candidate_t                         sched_record_capture_cand_o,
    output logic          [ RECORD_ADDR_W-1:0] sched_record_capture_addr_o,
    output logic          [  RECORD_LEN_W-1:0] sched_record_capture_len_o,
    // throttle: emulator projection at admission, release checks and strobe events
    output logic          [    EMU_LEAD_W-1:0] sched_throttle_lead_o,
    output logic                               sched_throttle_admit_o,
    input  logic                               throttle_sched_admit_ok_i,
    input  logic                               throttle_sched_admit_special_ok_i,
    output logic                               sched_throttle_special_o,
    output logic                               sched_throttle_strobe_o,
    output logic                               sched_throttle_physics_o,
    output logic                               sched_throttle_drop_o,
    output logic                               sched_throttle_drop_later_o,
    input  logic                               throttle_sched_special_ok_i,
    input  logic                               throttle_sched_drop_i,
    input  outcome_e                           throttle_sched_cause_i,
    // special triggers
    input  logic                               special_sched_req_i,
    input  trigger_type_e                      special_sched_type_i,
    output logic                               sched_special_place_o,
    input  logic                               special_sched_calib_req_i,
    output logic                               sched_special_calib_claim_o,
    output coarse_t                            sched_special_calib_slot_o,
    output logic                               sched_special_calib_busy_o,
    input  logic                               record_sched_backpressure_i,
    input  logic                               record_sched_log_full_i,
    // release to the record builder and the distribution encoder
    output logic                               sched_record_release_o,
    output logic                               sched_record_release_dropped_o,
    output logic          [ RECORD_ADDR_W-1:0] sched_record_release_addr_o,
    output logic          [  RECORD_LEN_W-1:0] sched_record_release_len_o,
    output trigger_type_e                      sched_record_release_type_o,
    output logic          [       EVENT_W-1:0] sched_record_release_event_o,
    output logic          [              15:0] sched_record_release_dead_count_o,
    output cause_mask_t                        sched_record_release_dead_causes_o,
    output coarse_t                            sched_record_release_slot_o,
    output logic                               sched_dist_fire_o,
    output trigger_type_e                      sched_dist_type_o,
    output logic          [       EVENT_W-1:0] sched_dist_event_o,
    // admission deaths release their pins
    output logic                               sched_merge_resolve_o,
    output pin_tag_t                           sched_merge_resolve_tag_o,
    // outcome events of candidates, at admission and at release
    output logic                               sched_ctrl_outcome_valid_o,
    output outcome_e                           sched_ctrl_outcome_o,
    output logic          [NUM_CONDITIONS-1:0] sched_ctrl_accepted_o,
    output logic                               sched_ctrl_strobe_o,
    // statistics epochs, specials and the run-start flush
    output epoch_class_t                       sched_stats_epoch_o,
    output logic                               sched_stats_bank_open_o,
    output logic                               sched_stats_special_o,
    output logic                               sched_stats_special_drop_o,
    output trigger_type_e                      sched_stats_special_type_o,
    output logic                               sched_stats_flush_o,
    output logic          [ FLUSH_COUNT_W-1:0] sched_stats_flush_open_o          [NUM_CONDITIONS],
    output logic          [NUM_CONDITIONS-1:0] sched_stats_flush_up_o,
    output logic          [NUM_CONDITIONS-1:0] sched_stats_flush_down_o,
    output logic          [ FLUSH_COUNT_W-1:0] sched_stats_flush_open_all_o,
    output logic                               sched_stats_flush_up_all_o,
    output logic                               sched_stats_flush_down_all_o
);

  localparam int unsigned RELEASE_MARGIN = 8;
  localparam int unsigned RELEASE_LEAD = 2;  // head slot compared two cycles ahead
  localparam int unsigned AGE_W = 16;
  localparam int unsigned DEAD_COUNT_W = 16;
  localparam int unsigned DEATH_DEPTH = PIN_DEPTH;
  localparam int unsigned DEATH_PTR_W = $clog2(DEATH_DEPTH);
  localparam int unsigned DEATH_COUNT_W = DEATH_PTR_W + 1;
  localparam int unsigned PAIR_W = COUNT_W + 1;
  localparam int unsigned QUAD_W = COUNT_W + 2;
  localparam int unsigned OCTET_W = COUNT_W + 3;

  typedef logic [RECORD_LEN_W-1:0] record_len_t;
  typedef logic [DEATH_COUNT_W-1:0] death_count_t;

  typedef struct packed {
    pin_tag_t                  tag;
    outcome_e                  cause;
    logic [NUM_CONDITIONS-1:0] accepted;
  } death_t;

  function automatic cause_mask_t cause_bit(outcome_e cause);
    cause_mask_t mask;
    for (int k = 0; k < NUM_CAUSES; k++) begin
      mask[k] = cause == outcome_e'(CAUSE_BASE + k);
    end
    return mask;
  endfunction

  // RECORD LENGTH AND SLOT
  logic        [      PAIR_W-1:0] count_pair      [8];
  logic        [      QUAD_W-1:0] count_quad      [4];
  logic        [     OCTET_W-1:0] count_octet     [2];
  logic        [RECORD_LEN_W-1:0] count_total;
  record_len_t                    cand_len;
  coarse_t                        cand_slot;

  logic                           cand_valid_s1;
  candidate_t                     cand_s1;
  coarse_t                        slot_s1;
  coarse_t                        slot_spaced_s1;
  record_len_t                    len_s1;
  logic                           near_special_s1;
  logic        [  EMU_LEAD_W-1:0] cand_lead;

  always_comb begin
    for (int i = 0; i < 8; i++) begin
      count_pair[i] = PAIR_W'(cond_sched_cand_i.ranges[2*i].count) +
          PAIR_W'(cond_sched_cand_i.ranges[2*i+1].count);
    end
    for (int i = 0; i < 4; i++) begin
      count_quad[i] = QUAD_W'(count_pair[2*i]) + QUAD_W'(count_pair[2*i+1]);
    end
    for (int i = 0; i < 2; i++) begin
      count_octet[i] = OCTET_W'(count_quad[2*i]) + OCTET_W'(count_quad[2*i+1]);
    end
    count_total = RECORD_LEN_W'(count_octet[0]) + RECORD_LEN_W'(count_octet[1]);
  end

  assign cand_len = record_len_t'(RECORD_HEADER_BEATS) + count_total;
  assign cand_slot = cond_sched_cand_i.ref_time[TIME_W-1:FINE_W] + coarse_t'(cfg_latency_i);

  // The lead is the slot minus now of the next cycle, taken on the low bits only. A candidate whose
  // true lead does not fit dies late before the emulators are asked.
  assign cand_lead = EMU_LEAD_W'(cond_sched_cand_i.ref_time[TIME_W-1:FINE_W]) +
      EMU_LEAD_W'(cfg_latency_i) + ~EMU_LEAD_W'(now_i);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cand_valid_s1 <= 1'b0;
    end else begin
      cand_valid_s1 <= cond_sched_valid_i && !run_start_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (cond_sched_valid_i) begin
      cand_s1 <= cond_sched_cand_i;
      slot_s1 <= cand_slot;
      slot_spaced_s1  <= cond_sched_cand_i.ref_time[TIME_W-1:FINE_W] + coarse_t'(cfg_latency_i) +
          coarse_t'(cfg_spacing_i);
      len_s1 <= cand_len;
      near_special_s1 <= cand_lead <= EMU_LEAD_W'(cfg_spacing_i);
    end
  end

  // ADMISSION
  coarse_t              late_diff;
  coarse_t              spacing_diff;
  coarse_t              last_slot_q;
  logic                 last_valid_q;
  logic     [AGE_W-1:0] last_age_q;
  logic                 last_far;
  logic                 admit_late;
  logic                 admit_spacing;
  logic                 admit_emulator;
  logic                 admit_full;
  logic                 admit_calib_near;
  logic                 place;
  logic                 admit_active;
  logic                 admit;
  logic                 death;
  outcome_e             death_cause;
  logic                 pending_full;
  logic                 pending_empty;
  death_t               death_entry;
  logic                 calib_fire;

  // ~now is -now - 1, so the difference is slot - now - (RELEASE_MARGIN + 1) in one carry chain
  assign late_diff = slot_s1 + ~now_i - coarse_t'(RELEASE_MARGIN);
  assign spacing_diff = slot_s1 - last_slot_q - coarse_t'(cfg_spacing_i);
  assign last_far = !last_valid_q || last_age_q == '1;

  assign admit_late = late_diff[COARSE_W-1];
  // A special placed in this cycle takes slot now + 1 ahead of the candidate.
  assign admit_spacing = (!last_far && spacing_diff[COARSE_W-1]) || (place && near_special_s1) ||
      admit_calib_near;
  // The throttle answers for both projections, with and without a special of this cycle, so the
  // late special decision only selects.
  assign admit_emulator = place || calib_fire ? !throttle_sched_admit_special_ok_i :
      !throttle_sched_admit_ok_i;
  assign admit_full = pending_full || !record_sched_capture_ready_i ||
      record_sched_free_beats_i < (RECORD_ADDR_W + 1)'(len_s1);

  assign admit_active = cand_valid_s1 && !run_start_i;
  assign admit = admit_active && !admit_late && !admit_spacing && !admit_emulator && !admit_full;
  assign death = admit_active && !admit;

  always_comb begin
    if (admit_late) begin
      death_cause = OUT_LATE;
    end else if (admit_spacing) begin
      death_cause = OUT_SPACING;
    end else if (admit_emulator) begin
      death_cause = OUT_EMULATOR;
    end else begin
      death_cause = OUT_FULL;
    end
  end

  assign death_entry = '{tag: cand_s1.tag, cause: death_cause, accepted: cand_s1.accepted};

  // TIMELINE
  // The last slot ages out after 2^16 cycles, so a stored time never gets old enough for the
  // modular difference to wrap. A special is placed ahead of every pending reservation, so it
  // becomes the last slot only on an empty queue and when no candidate is admitted behind it. A
  // calibration that fires is a special too. Its claim keeps every reservation at least the
  // spacing away, so a queue that is not empty already holds a later slot.
  // A calibration fires only with its claim held, so its slot is taken from the claim register
  // rather than through the claim mux, which waits for the admission.
  coarse_t calib_held_slot;
  logic    take_admit;
  logic    take_place;
  logic    take_calib;

  assign take_admit = admit;
  assign take_place = !admit && place && pending_empty;
  assign take_calib = !admit && !place && calib_fire && pending_empty;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      last_valid_q <= 1'b0;
      last_slot_q  <= '0;
      last_age_q   <= '0;
    end else if (run_start_i) begin
      last_valid_q <= 1'b0;
      last_age_q   <= '0;
    end else if (take_admit) begin
      last_valid_q <= 1'b1;
      last_slot_q  <= slot_s1;
      last_age_q   <= '0;
    end else if (take_place) begin
      last_valid_q <= 1'b1;
      last_slot_q  <= now_i + coarse_t'(1);
      last_age_q   <= '0;
    end else if (take_calib) begin
      last_valid_q <= 1'b1;
      last_slot_q  <= calib_held_slot;
      last_age_q   <= '0;
    end else if (last_age_q != '1) begin
      last_age_q <= last_age_q + 1'b1;
    end
  end

  // SPACED LAST SLOT
  // The copy for the calibration claim follows a SPACING switch one cycle late. Its four sums come
  // from registers and are joined by an AND-OR select, because synthesis merges sums that share the
  // spacing and feed one mux into a single adder behind the late admission.
  coarse_t last_spaced_q;
  coarse_t spaced_admit;
  coarse_t spaced_place;
  coarse_t spaced_calib;
  coarse_t spaced_last;
  coarse_t last_spaced_d;

  assign spaced_admit = slot_s1 + coarse_t'(cfg_spacing_i);
  assign spaced_place = now_i + coarse_t'(1) + coarse_t'(cfg_spacing_i);
  assign spaced_calib = calib_held_slot + coarse_t'(cfg_spacing_i);
  assign spaced_last = last_slot_q + coarse_t'(cfg_spacing_i);
  assign last_spaced_d = ({COARSE_W{take_admit}} & spaced_admit) |
      ({COARSE_W{take_place}} & spaced_place) | ({COARSE_W{take_calib}} & spaced_calib) |
      ({COARSE_W{!take_admit && !take_place && !take_calib}} & spaced_last);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      last_spaced_q <= '0;
    end else if (!run_start_i) begin
      last_spaced_q <= last_spaced_d;
    end
  end

  // CAPTURE
  assign sched_record_capture_o = admit;
  assign sched_record_capture_cand_o = cand_s1;
  assign sched_record_capture_addr_o = record_sched_alloc_addr_i;
  assign sched_record_capture_len_o = len_s1;

  // PENDING QUEUE
  pending_t pending_entry;
  logic     head_valid;
  /* verilator lint_off UNUSEDSIGNAL */  // the spare bits of the head entry are never read
  pending_t head;
  /* verilator lint_on UNUSEDSIGNAL */
  logic     release_active;

  assign pending_entry = '{
          slot: slot_s1[SLOT_W-1:0],
          accepted: cand_s1.accepted,
          record_addr: record_sched_alloc_addr_i,
          record_len: len_s1,
          spare: '0
      };

  logic pending_several;

  sgt_sched_pending #(
      .DEPTH(QUEUE_DEPTH)
  ) u_pending (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .flush_i     (run_start_i),
      .push_i      (admit),
      .push_entry_i(pending_entry),
      .pop_i       (release_active),
      .full_o      (pending_full),
      .empty_o     (pending_empty),
      .several_o   (pending_several),
      .head_valid_o(head_valid),
      .head_o      (head)
  );

  // SPECIAL TRIGGERS
  logic fire;
  logic calib_due;
  logic calib_active;
  logic calib_drop;

  sgt_sched_special u_special (
      .clk_i                      (clk_i),
      .rst_ni                     (rst_ni),
      .run_start_i                (run_start_i),
      .now_i                      (now_i),
      .cfg_spacing_i              (cfg_spacing_i),
      .cfg_calib_offset_i         (cfg_calib_offset_i),
      .cfg_trigger_enable_i       (cfg_trigger_enable_i),
      .special_sched_req_i        (special_sched_req_i),
      .special_sched_calib_req_i  (special_sched_calib_req_i),
      .throttle_sched_special_ok_i(throttle_sched_special_ok_i),
      .record_sched_log_full_i    (record_sched_log_full_i),
      .pending_empty_i            (pending_empty),
      .head_valid_i               (head_valid),
      .head_slot_i                (head.slot),
      .fire_i                     (fire),
      .admit_i                    (admit),
      .admit_slot_i               (slot_s1[SLOT_W-1:0]),
      .admit_slot_spaced_i        (slot_spaced_s1),
      .last_far_i                 (last_far),
      .last_spaced_i              (last_spaced_q),
      .calib_done_i               (calib_active),
      .place_o                    (place),
      .calib_claim_o              (sched_special_calib_claim_o),
      .calib_slot_o               (sched_special_calib_slot_o),
      .calib_held_slot_o          (calib_held_slot),
      .calib_busy_o               (sched_special_calib_busy_o),
      .calib_due_o                (calib_due),
      .admit_calib_near_o         (admit_calib_near)
  );

  // RELEASE
  logic                  release_due;
  logic                  release_q;
  logic                  release_pass;
  logic                  physics_fire;
  logic                  drop;
  outcome_e              drop_cause;
  logic     [SLOT_W-1:0] due_slot;

  assign due_slot = SLOT_W'(now_i + coarse_t'(RELEASE_LEAD));
  assign release_due = head_valid && !run_start_i && head.slot == due_slot;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      release_q <= 1'b0;
    end else begin
      release_q <= release_due;
    end
  end

  // The calibration at its claimed slot takes the release checks of a physics trigger. Admission
  // keeps every reservation at least the spacing away, so the two never share a release cycle.
  assign release_active = release_q && !run_start_i;
  assign calib_active = calib_due && !run_start_i;
  assign release_pass = !throttle_sched_drop_i && !record_sched_backpressure_i &&
      !record_sched_log_full_i;
  assign physics_fire = release_active && release_pass;
  assign drop = release_active && !release_pass;
  assign calib_fire = calib_active && release_pass;
  assign calib_drop = calib_active && !release_pass;
  assign fire = physics_fire || calib_fire || place;
  assign drop_cause = throttle_sched_drop_i ? throttle_sched_cause_i : OUT_BACKPRESSURE;

  // EVENT NUMBER
  logic [EVENT_W-1:0] event_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      event_q <= '0;
    end else if (run_start_i) begin
      event_q <= '0;
    end else if (fire) begin
      event_q <= event_q + 1'b1;
    end
  end

  // DEAD COUNT
  // Both saturated increments come straight from the register, so the late admission decision
  // only selects between them.
  logic        [DEAD_COUNT_W-1:0] dead_count_q;
  cause_mask_t                    dead_causes_q;
  logic        [DEAD_COUNT_W-1:0] dead_plus_one;
  logic        [DEAD_COUNT_W-1:0] dead_plus_two;
  cause_mask_t                    death_mask;
  cause_mask_t                    drop_mask;

  assign death_mask = death ? cause_bit(death_cause) : '0;
  assign drop_mask = drop ? cause_bit(drop_cause) : '0;
  assign dead_plus_one = dead_count_q == '1 ? '1 : dead_count_q + 1'b1;
  assign dead_plus_two = dead_count_q >= DEAD_COUNT_W'(2 ** DEAD_COUNT_W - 2) ? '1 :
      dead_count_q + DEAD_COUNT_W'(2);

  // A death decided in a strobe cycle belongs to the next strobe.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      dead_count_q  <= '0;
      dead_causes_q <= '0;
    end else if (run_start_i) begin
      dead_count_q  <= '0;
      dead_causes_q <= '0;
    end else if (fire) begin
      dead_count_q  <= DEAD_COUNT_W'(death);
      dead_causes_q <= death_mask;
    end else if (death || drop) begin
      dead_count_q  <= death && drop ? dead_plus_two : dead_plus_one;
      dead_causes_q <= dead_causes_q | death_mask | drop_mask;
    end
  end

  // DEATH QUEUE
  // The outcome port carries one event per cycle and a release owns it in its cycle, so deaths
  // wait here. Every waiting death still holds its pin, so PIN_DEPTH entries always suffice.
  death_t                         death_queue_q         [DEATH_DEPTH];
  logic         [DEATH_PTR_W-1:0] death_read_q;
  logic         [DEATH_PTR_W-1:0] death_write_q;
  death_count_t                   death_count_q;
  logic                           death_empty;
  logic                           report_load;
  logic                           report_from_queue;
  logic                           report_from_admission;
  logic                           death_push;
  logic                           death_pop;
  logic                           report_valid_q;
  death_t                         report_q;

  assign death_empty = death_count_q == '0;
  assign report_load = !release_due && !run_start_i;
  assign report_from_queue = report_load && !death_empty;
  assign report_from_admission = report_load && death_empty && death;
  assign death_push = death && !report_from_admission;
  assign death_pop = report_from_queue;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      death_read_q  <= '0;
      death_write_q <= '0;
      death_count_q <= '0;
    end else if (run_start_i) begin
      death_read_q  <= '0;
      death_write_q <= '0;
      death_count_q <= '0;
    end else begin
      if (death_push) begin
        death_write_q <= death_write_q + 1'b1;
      end
      if (death_pop) begin
        death_read_q <= death_read_q + 1'b1;
      end
      if (death_push != death_pop) begin
        death_count_q <= death_push ? death_count_q + 1'b1 : death_count_q - 1'b1;
      end
    end
  end

  // The entry at the write pointer is free unless the queue is full, so it takes the death entry
  // of every candidate and the push only moves the pointer. The late admission then drives no write
  // enable of the queue.
  logic death_slot_free;

  assign death_slot_free = cand_valid_s1 &&
      (death_count_q != death_count_t'(DEATH_DEPTH) || death_pop);

  always_ff @(posedge clk_i) begin
    if (death_slot_free) begin
      death_queue_q[death_write_q] <= death_entry;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      report_valid_q <= 1'b0;
      report_q <= '{tag: '0, cause: OUT_LATE, accepted: '0};
    end else begin
      report_valid_q <= report_from_queue || report_from_admission;
      if (report_from_queue) begin
        report_q <= death_queue_q[death_read_q];
      end else if (report_from_admission) begin
        report_q <= death_entry;
      end
    end
  end

  // OUTPUTS
  trigger_type_e fire_type;

  always_comb begin
    if (place) begin
      fire_type = special_sched_type_i;
    end else if (calib_active) begin
      fire_type = TYPE_CALIBRATION;
    end else begin
      fire_type = TYPE_PHYSICS;
    end
  end

  // A dropped calibration has no record, so only a physics drop reaches the release log.
  assign sched_record_release_o = release_active || calib_fire || place;
  assign sched_record_release_dropped_o = drop;
  assign sched_record_release_addr_o = release_active ? head.record_addr : '0;
  assign sched_record_release_len_o = release_active ? head.record_len :
      RECORD_LEN_W'(RECORD_HEADER_BEATS);
  assign sched_record_release_type_o = fire_type;
  assign sched_record_release_event_o = event_q;
  assign sched_record_release_dead_count_o = dead_count_q;
  assign sched_record_release_dead_causes_o = dead_causes_q;
  assign sched_record_release_slot_o = now_i + coarse_t'(1);

  assign sched_dist_fire_o = fire;
  assign sched_dist_type_o = fire_type;
  assign sched_dist_event_o = event_q;

  assign sched_throttle_lead_o = cand_lead;
  assign sched_throttle_admit_o = admit;
  assign sched_throttle_special_o = place || calib_fire;
  assign sched_throttle_strobe_o = fire;
  assign sched_throttle_physics_o = physics_fire;
  assign sched_throttle_drop_o = drop;
  assign sched_throttle_drop_later_o = pending_several;

  assign sched_special_place_o = place;

  assign sched_stats_special_o = place || calib_fire;
  assign sched_stats_special_drop_o = calib_drop;
  assign sched_stats_special_type_o = fire_type;

  assign sched_merge_resolve_o = report_valid_q;
  assign sched_merge_resolve_tag_o = report_q.tag;

  assign sched_ctrl_outcome_valid_o = release_active || report_valid_q;
  assign sched_ctrl_outcome_o = !release_active ? report_q.cause :
      release_pass ? OUT_ACCEPTED : drop_cause;
  assign sched_ctrl_accepted_o = release_active ? head.accepted : report_q.accepted;
  assign sched_ctrl_strobe_o = fire;

  // FLUSH COUNTS
  sgt_sched_flush u_flush (
      .clk_i                       (clk_i),
      .rst_ni                      (rst_ni),
      .run_start_i                 (run_start_i),
      .stats_sched_spill_end_i     (stats_sched_spill_end_i),
      .cond_sched_valid_i          (cond_sched_valid_i),
      .cond_sched_accepted_i       (cond_sched_cand_i.accepted),
      .stats_sched_epoch_i         (stats_sched_epoch_i),
      .stage_valid_i               (cand_valid_s1),
      .admit_i                     (admit),
      .death_i                     (death),
      .outcome_valid_i             (sched_ctrl_outcome_valid_o),
      .outcome_release_i           (release_active),
      .outcome_accepted_i          (sched_ctrl_accepted_o),
      .sched_stats_epoch_o         (sched_stats_epoch_o),
      .sched_stats_bank_open_o     (sched_stats_bank_open_o),
      .sched_stats_flush_o         (sched_stats_flush_o),
      .sched_stats_flush_open_o    (sched_stats_flush_open_o),
      .sched_stats_flush_up_o      (sched_stats_flush_up_o),
      .sched_stats_flush_down_o    (sched_stats_flush_down_o),
      .sched_stats_flush_open_all_o(sched_stats_flush_open_all_o),
      .sched_stats_flush_up_all_o  (sched_stats_flush_up_all_o),
      .sched_stats_flush_down_all_o(sched_stats_flush_down_all_o)
  );

endmodule
