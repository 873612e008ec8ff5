// Invariants of the scheduler, bound into every sgt_sched instance.
module sgt_sched_checker
  import sgt_pkg::*;
  import sgt_ctrl_pkg::*;
#(
    parameter int unsigned QUEUE_DEPTH = PENDING_DEPTH
) (
    input logic                                clk_i,
    input logic                                rst_ni,
    input logic                                run_start_i,
    input coarse_t                             now_i,
    input logic          [      LATENCY_W-1:0] cfg_latency_i,
    input logic          [      SPACING_W-1:0] cfg_spacing_i,
    input logic          [ CALIB_OFFSET_W-1:0] cfg_calib_offset_i,
    input logic                                cond_sched_valid_i,
    /* verilator lint_off UNUSEDSIGNAL */  // only tags, times, vectors and counts are checked
    input candidate_t                          cond_sched_cand_i,
    input epoch_class_t                        stats_sched_epoch_i,
    input logic                                stats_sched_spill_end_i,
    input logic                                record_sched_capture_ready_i,
    input logic          [    RECORD_ADDR_W:0] record_sched_free_beats_i,
    input logic          [  RECORD_ADDR_W-1:0] record_sched_alloc_addr_i,
    input logic                                sched_record_capture_o,
    input candidate_t                          sched_record_capture_cand_o,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic          [  RECORD_ADDR_W-1:0] sched_record_capture_addr_o,
    input logic          [   RECORD_LEN_W-1:0] sched_record_capture_len_o,
    input logic                                throttle_sched_admit_ok_i,
    input logic                                throttle_sched_admit_special_ok_i,
    input logic                                throttle_sched_special_ok_i,
    input logic                                throttle_sched_drop_i,
    input outcome_e                            throttle_sched_cause_i,
    input logic                                record_sched_backpressure_i,
    input logic                                record_sched_log_full_i,
    input logic                                sched_record_release_o,
    input logic                                sched_record_release_dropped_o,
    input logic          [  RECORD_ADDR_W-1:0] sched_record_release_addr_o,
    input logic          [   RECORD_LEN_W-1:0] sched_record_release_len_o,
    input trigger_type_e                       sched_record_release_type_o,
    input logic          [        EVENT_W-1:0] sched_record_release_event_o,
    input logic          [               15:0] sched_record_release_dead_count_o,
    input cause_mask_t                         sched_record_release_dead_causes_o,
    input logic                                sched_dist_fire_o,
    input trigger_type_e                       sched_dist_type_o,
    input logic          [        EVENT_W-1:0] sched_dist_event_o,
    input logic                                sched_merge_resolve_o,
    input pin_tag_t                            sched_merge_resolve_tag_o,
    input logic                                sched_ctrl_outcome_valid_o,
    input outcome_e                            sched_ctrl_outcome_o,
    input logic          [ NUM_CONDITIONS-1:0] sched_ctrl_accepted_o,
    input logic                                sched_ctrl_strobe_o,
    input epoch_class_t                        sched_stats_epoch_o,
    input logic                                sched_stats_bank_open_o,
    input logic                                special_sched_req_i,
    input trigger_type_e                       special_sched_type_i,
    input logic                                sched_special_place_o,
    input logic                                special_sched_calib_req_i,
    input logic                                sched_special_calib_claim_o,
    input coarse_t                             sched_special_calib_slot_o,
    input logic                                sched_special_calib_busy_o,
    input logic                                sched_stats_special_o,
    input logic                                sched_stats_special_drop_o,
    input trigger_type_e                       sched_stats_special_type_o,
    input logic                                sched_stats_flush_o,
    input logic          [  FLUSH_COUNT_W-1:0] sched_stats_flush_open_o          [NUM_CONDITIONS],
    input logic          [ NUM_CONDITIONS-1:0] sched_stats_flush_up_o,
    input logic          [ NUM_CONDITIONS-1:0] sched_stats_flush_down_o,
    input logic          [  FLUSH_COUNT_W-1:0] sched_stats_flush_open_all_o,
    input logic                                sched_stats_flush_up_all_o,
    input logic                                sched_stats_flush_down_all_o,
    // internal
    input logic                                death,
    input outcome_e                            death_cause,
    input logic                                death_push,
    input logic          [$clog2(PIN_DEPTH):0] death_count_q,
    input logic                                head_valid,
    input logic                                release_active,
    input logic                                physics_fire,
    input logic                                place,
    input logic                                calib_active,
    input logic                                calib_fire,
    input logic                                calib_drop,
    input coarse_t                             calib_held_slot,
    input logic                                pending_empty,
    input coarse_t                             last_slot_q,
    input logic                                last_valid_q,
    input logic          [               15:0] last_age_q,
    input logic                                last_far,
    input logic                                cand_valid_s1,
    input coarse_t                             slot_s1,
    input logic                                near_special_s1,
    input coarse_t                             early_q,
    input logic                                early_valid_q
);

  localparam int RELEASE_MARGIN = 8;
  localparam int unsigned DEAD_MAX = 2 ** 16 - 1;

  typedef struct {
    coarse_t                   slot;
    logic [NUM_CONDITIONS-1:0] accepted;
    logic [RECORD_ADDR_W-1:0]  record_addr;
    logic [RECORD_LEN_W-1:0]   record_len;
    epoch_class_t              epoch;
  } reservation_t;

  function automatic logic is_release_cause(outcome_e cause);
    return cause inside {OUT_EMULATOR, OUT_LOCK, OUT_ERROR, OUT_CHOKE, OUT_AUTOCHOKE};
  endfunction

  // CONFIGURATION
  assert property (@(posedge clk_i) disable iff (!rst_ni) cfg_spacing_i >= SPACING_W'(SPACING_MIN))
  else $error("spacing below the minimum");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
      cfg_latency_i >= LATENCY_W'(LATENCY_MIN) && cfg_latency_i <= LATENCY_W'(LATENCY_MAX))
  else $error("latency outside its range");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
      throttle_sched_drop_i |-> is_release_cause(
      throttle_sched_cause_i
  ))
  else $error("throttle drop without a release cause");

  // PORT RULES
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      sched_ctrl_outcome_valid_o == (release_active || sched_merge_resolve_o))
  else $error("outcome event without a release or a death");

  assert property (@(posedge clk_i) disable iff (!rst_ni) !(release_active && sched_merge_resolve_o))
  else $error("release and death share the outcome port");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
      sched_merge_resolve_o |-> sched_ctrl_outcome_o inside
      {OUT_LATE, OUT_SPACING, OUT_EMULATOR, OUT_FULL})
  else $error("admission death with a cause that admission does not check");

  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(
      {release_active, calib_active, place}
  ))
  else $error("physics release, calibration release and special placement meet");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
      sched_dist_fire_o == (sched_record_release_o && !sched_record_release_dropped_o))
  else $error("fire does not match a passing release");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
      sched_dist_fire_o == (physics_fire || calib_fire || place))
  else $error("fire without a physics release, a calibration or a special");

  assert property (@(posedge clk_i) disable iff (!rst_ni) sched_ctrl_strobe_o == sched_dist_fire_o)
  else $error("strobe event does not follow the fire");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
      sched_dist_fire_o |-> sched_dist_type_o == sched_record_release_type_o &&
      sched_dist_event_o == sched_record_release_event_o)
  else $error("fire and release log disagree on type or event");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
      physics_fire |-> sched_ctrl_outcome_o == OUT_ACCEPTED && sched_dist_type_o == TYPE_PHYSICS)
  else $error("passing physics release with a wrong outcome or type");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
      place |-> sched_dist_type_o == special_sched_type_i && sched_dist_type_o != TYPE_PHYSICS &&
      special_sched_req_i && throttle_sched_special_ok_i && !record_sched_log_full_i)
  else $error("special placed without its request, type, lock, emulator or log space");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
      calib_fire |-> sched_dist_type_o == TYPE_CALIBRATION)
  else $error("calibration strobe with a wrong type");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
      calib_active |-> sched_special_calib_busy_o && !sched_special_calib_claim_o &&
      sched_special_calib_slot_o == calib_held_slot)
  else $error("calibration released without its claim held");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
      sched_record_release_o && sched_record_release_dropped_o |-> release_active &&
      sched_ctrl_outcome_o == (throttle_sched_drop_i ? throttle_sched_cause_i : OUT_BACKPRESSURE))
  else $error("dropped release with a wrong cause");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (release_active || calib_active) && sched_dist_fire_o |->
      !throttle_sched_drop_i && !record_sched_backpressure_i && !record_sched_log_full_i)
  else $error("release passed a failing check");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
      sched_record_capture_o |->
      (place || calib_fire ? throttle_sched_admit_special_ok_i : throttle_sched_admit_ok_i))
  else $error("admission past an emulator projection that refuses it");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
      sched_stats_special_o == (place || calib_fire) && sched_stats_special_drop_o == calib_drop)
  else $error("special statistics event does not match the strobe or drop");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
      sched_stats_special_o |-> sched_stats_special_type_o == sched_dist_type_o)
  else $error("special statistics event with a wrong type");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
      sched_stats_special_drop_o |-> sched_stats_special_type_o == TYPE_CALIBRATION)
  else $error("dropped special that is not a calibration");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
      sched_special_calib_claim_o |-> special_sched_calib_req_i && !sched_special_calib_busy_o)
  else $error("calibration claim without a request or with one in flight");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
      sched_special_place_o == place && sched_stats_flush_o == run_start_i)
  else $error("placement or flush pulse does not follow its cause");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
      sched_record_capture_o |-> record_sched_capture_ready_i &&
      record_sched_free_beats_i >= (RECORD_ADDR_W + 1)'(sched_record_capture_len_o) &&
      sched_record_capture_addr_o == record_sched_alloc_addr_i)
  else $error("capture without room");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (sched_record_capture_o || sched_record_release_o) |-> !run_start_i)
  else $error("capture or release in the run-start cycle");

  // LAST-SLOT AGE
  // The spacing check reads the last slot only while its age is below saturation, so the slot it
  // compares is never more than 2^16 cycles old and the signed difference cannot wrap.
  logic signed [COARSE_W-1:0] last_behind;
  logic signed [COARSE_W-1:0] last_age_wide;

  assign last_behind   = now_i - last_slot_q;
  assign last_age_wide = COARSE_W'(last_age_q);

  assert property (@(posedge clk_i) disable iff (!rst_ni)
      last_far == (!last_valid_q || last_age_q == '1))
  else $error("last slot used past its age");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
      last_valid_q && !last_far |-> last_behind <= last_age_wide)
  else $error("last slot %0h older than its age %0d at now %0h", last_slot_q, last_age_q, now_i);

  assert property (@(posedge clk_i) disable iff (!rst_ni)
      last_age_q == '1 && !run_start_i && !sched_record_capture_o && !(place && pending_empty) |=>
      last_age_q == '1)
  else $error("saturated last-slot age moved without an update");

  assert property (@(posedge clk_i) disable iff (!rst_ni) run_start_i |=> last_far)
  else $error("last slot kept across a run start");

  // QUEUES
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(death_push && death_count_q == ($clog2(
      PIN_DEPTH
  ) + 1)'(PIN_DEPTH)))
  else $error("death queue overflow");

  assert property (@(posedge clk_i) disable iff (!rst_ni) release_active |-> head_valid)
  else $error("release from an empty pending queue");

  // RECORD LENGTH
  logic [RECORD_LEN_W-1:0] expected_len;

  always_comb begin
    expected_len = RECORD_LEN_W'(RECORD_HEADER_BEATS);
    for (int s = 0; s < MAX_SOURCES; s++) begin
      expected_len += RECORD_LEN_W'(sched_record_capture_cand_o.ranges[s].count);
    end
  end

  assert property (@(posedge clk_i) disable iff (!rst_ni)
      sched_record_capture_o |-> sched_record_capture_len_o == expected_len)
  else $error("record length is not the header plus the range counts");

  // DEAD COUNT
  // Deaths are taken at the admission decision, drops at release, and a death in a strobe cycle
  // counts toward the next strobe.
  int unsigned dead_count_q;
  cause_mask_t dead_causes_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      dead_count_q  <= 0;
      dead_causes_q <= '0;
    end else if (run_start_i) begin
      dead_count_q  <= 0;
      dead_causes_q <= '0;
    end else begin
      automatic int unsigned count = dead_count_q;
      automatic cause_mask_t causes = dead_causes_q;
      if (sched_dist_fire_o) begin
        assert (sched_record_release_dead_count_o == 16'(dead_count_q) &&
                sched_record_release_dead_causes_o == dead_causes_q)
        else
          $error(
              "dead count %0d causes %0h, expected %0d and %0h",
              sched_record_release_dead_count_o,
              sched_record_release_dead_causes_o,
              dead_count_q,
              dead_causes_q
          );
        count  = 0;
        causes = '0;
      end
      if (sched_record_release_o && sched_record_release_dropped_o) begin
        count++;
        causes[int'(sched_ctrl_outcome_o)-CAUSE_BASE] = 1'b1;
      end
      if (death) begin
        count++;
        causes[int'(death_cause)-CAUSE_BASE] = 1'b1;
      end
      dead_count_q  <= count > DEAD_MAX ? DEAD_MAX : count;
      dead_causes_q <= causes;
    end
  end

  // FLUSH COUNTS
  // The statistics add the arrival and outcome bits of the run-start cycle to the open counts.
  logic [FLUSH_COUNT_W-1:0] flush_count [NUM_CONDITIONS];
  logic [FLUSH_COUNT_W-1:0] flush_total;

  for (genvar c = 0; c < NUM_CONDITIONS; c++) begin : g_flush_count
    assign flush_count[c] = sched_stats_flush_open_o[c] + FLUSH_COUNT_W'(sched_stats_flush_up_o[c])
        - FLUSH_COUNT_W'(sched_stats_flush_down_o[c]);
  end

  assign flush_total = sched_stats_flush_open_all_o + FLUSH_COUNT_W'(sched_stats_flush_up_all_o)
      - FLUSH_COUNT_W'(sched_stats_flush_down_all_o);

  // SHADOW TIMELINE
  // Admitted slots are rebuilt from the captured candidate and the latency of its input cycle.
  reservation_t                      shadow_q            [        $];
  logic         [     PIN_DEPTH-1:0] outstanding_q;
  logic         [     LATENCY_W-1:0] latency_q;
  coarse_t                           shadow_last_slot_q;
  logic                              shadow_last_valid_q;
  coarse_t                           special_slot_q;
  logic                              special_valid_q;
  logic         [       EVENT_W-1:0] strobes_q;
  int unsigned                       since_fire_q;
  int unsigned                       spacing_age_q;
  logic         [     SPACING_W-1:0] spacing_q;
  logic                              calib_busy_q;
  coarse_t                           calib_slot_q;
  logic         [NUM_CONDITIONS-1:0] tag_accepted_q      [PIN_DEPTH];
  epoch_class_t                      tag_epoch_q         [PIN_DEPTH];
  sgt_time_t                         last_ref_q;
  logic                              last_ref_valid_q;

  // EPOCH OF EACH CANDIDATE
  // A spill end makes every candidate one epoch older, the one arriving in its cycle included.
  always_ff @(posedge clk_i) begin
    for (int t = 0; t < PIN_DEPTH; t++) begin
      if (cond_sched_valid_i && cond_sched_cand_i.tag == pin_tag_t'(t)) begin
        tag_epoch_q[t] <= stats_sched_spill_end_i ? epoch_older(stats_sched_epoch_i) :
            stats_sched_epoch_i;
      end else if (stats_sched_spill_end_i) begin
        tag_epoch_q[t] <= epoch_older(tag_epoch_q[t]);
      end
    end
  end

  // The outcome queues class their candidates by position, which needs arrivals in reference order.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      last_ref_valid_q <= 1'b0;
      last_ref_q <= '0;
    end else if (run_start_i) begin
      last_ref_valid_q <= 1'b0;
    end else if (cond_sched_valid_i) begin
      assert (!last_ref_valid_q || !time_after(last_ref_q, cond_sched_cand_i.ref_time))
      else $error("candidate at %h after one at %h", cond_sched_cand_i.ref_time, last_ref_q);
      last_ref_valid_q <= 1'b1;
      last_ref_q <= cond_sched_cand_i.ref_time;
    end
  end

  // The spacing is held to the setting once it has been stable for longer than any reservation.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      spacing_q <= '0;
      spacing_age_q <= 0;
    end else begin
      spacing_q <= cfg_spacing_i;
      if (cfg_spacing_i != spacing_q) begin
        spacing_age_q <= 0;
      end else if (spacing_age_q < LATENCY_MAX + 2 * 256) begin
        spacing_age_q <= spacing_age_q + 1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    latency_q <= cfg_latency_i;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      shadow_q.delete();
      outstanding_q <= '0;
      shadow_last_valid_q <= 1'b0;
      shadow_last_slot_q <= '0;
      special_valid_q <= 1'b0;
      special_slot_q <= '0;
      strobes_q <= '0;
      since_fire_q <= 32'hffff;
      calib_busy_q <= 1'b0;
      calib_slot_q <= '0;
    end else begin
      automatic logic [PIN_DEPTH-1:0] outstanding = outstanding_q;
      automatic logic bank_open = 1'b0;

      // candidates of the bank epoch in the scheduler
      foreach (shadow_q[i]) bank_open |= shadow_q[i].epoch == EPOCH_BANK;
      for (int t = 0; t < PIN_DEPTH; t++) begin
        bank_open |= outstanding_q[t] && tag_epoch_q[t] == EPOCH_BANK;
      end
      assert (sched_stats_bank_open_o == bank_open)
      else $error("bank open flag %0b, expected %0b", sched_stats_bank_open_o, bank_open);

      // strobe spacing in cycles, across run start too
      if (sched_dist_fire_o) begin
        assert (since_fire_q >= SPACING_MIN)
        else $error("two strobes %0d cycles apart", since_fire_q);
        if (spacing_age_q >= LATENCY_MAX + 2 * 256) begin
          assert (since_fire_q >= int'(cfg_spacing_i))
          else $error("two strobes %0d cycles apart at spacing %0d", since_fire_q, cfg_spacing_i);
        end
        since_fire_q <= 1;
      end else if (since_fire_q != 32'hffff) begin
        since_fire_q <= since_fire_q + 1;
      end

      if (run_start_i) begin
        // flush counts of the live epoch: reservations, the candidate arriving now and deaths not
        // yet reported
        automatic logic arrive_live = cond_sched_valid_i && stats_sched_epoch_i == EPOCH_LIVE;
        automatic
        logic
        resolve_live = sched_merge_resolve_o && tag_epoch_q[sched_merge_resolve_tag_o] == EPOCH_LIVE;
        automatic int unsigned total = int'(arrive_live) - int'(resolve_live);
        foreach (shadow_q[i]) total += int'(shadow_q[i].epoch == EPOCH_LIVE);
        for (int t = 0; t < PIN_DEPTH; t++) begin
          total += int'(outstanding_q[t] && tag_epoch_q[t] == EPOCH_LIVE);
        end
        for (int c = 0; c < NUM_CONDITIONS; c++) begin
          automatic int unsigned count = 0;
          foreach (shadow_q[i]) count += int'(shadow_q[i].epoch == EPOCH_LIVE && shadow_q[i].accepted[c]);
          for (int t = 0; t < PIN_DEPTH; t++) begin
            count += int'(outstanding_q[t] && tag_epoch_q[t] == EPOCH_LIVE && tag_accepted_q[t][c]);
          end
          count += int'(arrive_live && cond_sched_cand_i.accepted[c]);
          count -= int'(resolve_live && sched_ctrl_accepted_o[c]);
          assert (flush_count[c] == FLUSH_COUNT_W'(count))
          else
            $error("flush count of condition %0d is %0d, expected %0d", c, flush_count[c], count);
        end
        assert (flush_total == FLUSH_COUNT_W'(total))
        else $error("flush total %0d, expected %0d", flush_total, total);
        shadow_q.delete();
        outstanding_q <= '0;
        shadow_last_valid_q <= 1'b0;
        special_valid_q <= 1'b0;
        strobes_q <= '0;
        calib_busy_q <= 1'b0;
      end else begin
        // calibration: claimed once, released or dropped in the cycle before its slot
        if (calib_active) begin
          assert (calib_busy_q && calib_slot_q == now_i + 1'b1)
          else $error("calibration released at now %0h for slot %0h", now_i, calib_slot_q);
          calib_busy_q <= 1'b0;
        end else if (calib_busy_q) begin
          assert (calib_slot_q != now_i + 1'b1)
          else $error("calibration slot %0h passed without a release", calib_slot_q);
        end
        if (sched_special_calib_claim_o) begin
          automatic coarse_t floor = now_i + coarse_t'(cfg_calib_offset_i) + coarse_t'(8);
          assert ($signed(sched_special_calib_slot_o - floor) >= 0)
          else $error("calibration slot inside its pre-pulse margin");
          // the claim sees the admission of its cycle and the SPACING of the cycle before
          if (sched_record_capture_o || shadow_last_valid_q) begin
            automatic
            coarse_t
            last = sched_record_capture_o ?
                sched_record_capture_cand_o.ref_time[TIME_W-1:FINE_W] + coarse_t'(latency_q) :
                shadow_last_slot_q;
            assert ($signed(sched_special_calib_slot_o - last) >= $signed(40'(spacing_q)))
            else
              $error(
                  "calibration slot %0h too near the reservation at %0h",
                  sched_special_calib_slot_o,
                  last
              );
          end
          if (special_valid_q) begin
            assert ($signed(sched_special_calib_slot_o - special_slot_q) >= $signed(40'(spacing_q)))
            else
              $error(
                  "calibration slot %0h too near the special at %0h",
                  sched_special_calib_slot_o,
                  special_slot_q
              );
          end
          calib_busy_q <= 1'b1;
          calib_slot_q <= sched_special_calib_slot_o;
        end
        if (calib_busy_q && !calib_active) begin
          assert (sched_special_calib_busy_o)
          else $error("calibration in flight but not busy");
        end

        // special placement in a free slot
        if (place) begin
          if (shadow_q.size() != 0) begin
            assert ($signed(shadow_q[0].slot - now_i - 1'b1) >= $signed(40'(cfg_spacing_i)))
            else
              $error(
                  "special at %0h too near the reservation at %0h", now_i + 1'b1, shadow_q[0].slot
              );
          end
          if (calib_busy_q) begin
            assert ($signed(calib_slot_q - now_i - 1'b1) >= $signed(40'(cfg_spacing_i)))
            else
              $error("special at %0h too near the calibration at %0h", now_i + 1'b1, calib_slot_q);
          end
          special_slot_q  <= now_i + 1'b1;
          special_valid_q <= 1'b1;
        end

        // release in the cycle before the slot, in queue order
        if (release_active) begin
          assert (shadow_q.size() != 0)
          else $fatal(1, "release with no reservation");
          if (shadow_q.size() != 0) begin
            assert (shadow_q[0].slot == now_i + 1'b1)
            else $error("release at now %0h for slot %0h", now_i, shadow_q[0].slot);
            assert (shadow_q[0].record_addr == sched_record_release_addr_o &&
                    shadow_q[0].record_len == sched_record_release_len_o &&
                    shadow_q[0].accepted == sched_ctrl_accepted_o &&
                    shadow_q[0].epoch == sched_stats_epoch_o)
            else $error("release entry differs from its reservation");
            void'(shadow_q.pop_front());
          end
        end else if (shadow_q.size() != 0) begin
          assert (shadow_q[0].slot != now_i + 1'b1)
          else $error("slot %0h passed without a release", shadow_q[0].slot);
        end

        if (sched_dist_fire_o) begin
          assert (sched_dist_event_o == strobes_q)
          else $error("event number %0d, expected %0d", sched_dist_event_o, strobes_q);
          strobes_q <= strobes_q + 1'b1;
        end

        // deaths
        if (sched_merge_resolve_o) begin
          assert (outstanding[sched_merge_resolve_tag_o])
          else $error("death of tag %0d that is not in the scheduler", sched_merge_resolve_tag_o);
          assert (tag_epoch_q[sched_merge_resolve_tag_o] == sched_stats_epoch_o)
          else $error("death of tag %0d reported in another epoch", sched_merge_resolve_tag_o);
          outstanding[sched_merge_resolve_tag_o] = 1'b0;
        end

        // admissions
        if (sched_record_capture_o) begin
          automatic
          coarse_t
          slot = sched_record_capture_cand_o.ref_time[TIME_W-1:FINE_W] + coarse_t'(latency_q);
          assert (outstanding[sched_record_capture_cand_o.tag])
          else
            $error(
                "admission of tag %0d that is not in the scheduler", sched_record_capture_cand_o.tag
            );
          outstanding[sched_record_capture_cand_o.tag] = 1'b0;
          assert ($signed(slot - now_i) > 40'(RELEASE_MARGIN))
          else $error("admitted slot %0h inside the release margin of %0h", slot, now_i);
          if (shadow_last_valid_q) begin
            assert ($signed(slot - shadow_last_slot_q) >= $signed(40'(cfg_spacing_i)))
            else $error("admitted slot %0h after %0h breaks the spacing", slot, shadow_last_slot_q);
          end
          if (place) begin
            assert ($signed(slot - now_i - 1'b1) >= $signed(40'(cfg_spacing_i)))
            else $error("admitted slot %0h too near the special placed at %0h", slot, now_i + 1'b1);
          end else if (special_valid_q) begin
            assert ($signed(slot - special_slot_q) >= $signed(40'(cfg_spacing_i)))
            else $error("admitted slot %0h too near the special at %0h", slot, special_slot_q);
          end
          if (calib_busy_q) begin
            assert ($signed(
                slot - calib_slot_q
            ) >= $signed(
                40'(cfg_spacing_i)
            ) || $signed(
                calib_slot_q - slot
            ) >= $signed(
                40'(cfg_spacing_i)
            ))
            else $error("admitted slot %0h too near the calibration at %0h", slot, calib_slot_q);
          end
          assert (shadow_q.size() < QUEUE_DEPTH)
          else $error("pending queue overflow");
          shadow_q.push_back('{slot: slot, accepted: sched_record_capture_cand_o.accepted,
                             record_addr: sched_record_capture_addr_o,
                             record_len: sched_record_capture_len_o,
                             epoch: tag_epoch_q[sched_record_capture_cand_o.tag]});
          shadow_last_slot_q  <= slot;
          shadow_last_valid_q <= 1'b1;
        end

        // arrivals
        if (cond_sched_valid_i) begin
          assert (!outstanding[cond_sched_cand_i.tag])
          else $error("tag %0d arrives twice", cond_sched_cand_i.tag);
          outstanding[cond_sched_cand_i.tag] = 1'b1;
          tag_accepted_q[cond_sched_cand_i.tag] <= cond_sched_cand_i.accepted;
        end

        if (stats_sched_spill_end_i) begin
          foreach (shadow_q[i]) shadow_q[i].epoch = epoch_older(shadow_q[i].epoch);
        end
        outstanding_q <= outstanding;
      end
    end
  end

  // RESERVATION TIMELINE
  // The same rules as the formal proof of the scheduler, on ghost state with nonblocking updates:
  // strobe gaps in the run and across run starts, the last admitted slot of the run and a ring of
  // the pending reservations in admission order.
  localparam int unsigned GAP_LIMIT = 1 << 20;

  int unsigned gap_run_q;
  int unsigned gap_all_q;
  coarse_t admit_last_q;
  logic admit_last_valid_q;
  coarse_t capture_slot;
  coarse_t ring_q[QUEUE_DEPTH];
  int unsigned ring_read_q;
  int unsigned ring_write_q;
  int unsigned waiting_q;
  logic spacing_stable;
  logic front_due;

  assign capture_slot = sched_record_capture_cand_o.ref_time[TIME_W-1:FINE_W] +
      coarse_t'(latency_q);
  assign spacing_stable = spacing_age_q >= LATENCY_MAX + 2 * 256;
  assign front_due = waiting_q != 0 && ring_q[ring_read_q] == now_i + 1'b1;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      gap_run_q <= GAP_LIMIT;
      gap_all_q <= GAP_LIMIT;
      admit_last_q <= '0;
      admit_last_valid_q <= 1'b0;
      ring_read_q <= 0;
      ring_write_q <= 0;
      waiting_q <= 0;
    end else begin
      if (sched_dist_fire_o) begin
        gap_all_q <= 1;
      end else if (gap_all_q < GAP_LIMIT) begin
        gap_all_q <= gap_all_q + 1;
      end
      if (run_start_i) begin
        gap_run_q <= GAP_LIMIT;
        admit_last_valid_q <= 1'b0;
        ring_read_q <= 0;
        ring_write_q <= 0;
        waiting_q <= 0;
      end else begin
        if (sched_dist_fire_o) begin
          gap_run_q <= 1;
        end else if (gap_run_q < GAP_LIMIT) begin
          gap_run_q <= gap_run_q + 1;
        end
        if (sched_record_capture_o) begin
          admit_last_q <= capture_slot;
          admit_last_valid_q <= 1'b1;
          ring_q[ring_write_q] <= capture_slot;
          ring_write_q <= (ring_write_q + 1) % QUEUE_DEPTH;
        end
        if (release_active) begin
          ring_read_q <= (ring_read_q + 1) % QUEUE_DEPTH;
        end
        waiting_q <= waiting_q + int'(sched_record_capture_o) - int'(release_active && waiting_q != 0);
      end
    end
  end

  assert property (@(posedge clk_i) disable iff (!rst_ni)
      sched_dist_fire_o && spacing_stable |-> gap_run_q >= int'(cfg_spacing_i))
  else $error("two strobes of a run %0d cycles apart at spacing %0d", gap_run_q, cfg_spacing_i);

  assert property (@(posedge clk_i) disable iff (!rst_ni)
      place && spacing_stable |-> gap_all_q >= int'(cfg_spacing_i))
  else $error("special %0d cycles after the previous strobe at spacing %0d", gap_all_q, cfg_spacing_i);

  assert property (@(posedge clk_i) disable iff (!rst_ni)
      calib_fire && spacing_stable |-> gap_all_q >= int'(cfg_spacing_i))
  else
    $error("calibration %0d cycles after the previous strobe at spacing %0d", gap_all_q, cfg_spacing_i);

  assert property (@(posedge clk_i) disable iff (!rst_ni)
      sched_record_capture_o && admit_last_valid_q |-> $signed(capture_slot - admit_last_q) > 0)
  else $error("admitted slot %0h not after the previous one %0h", capture_slot, admit_last_q);

  assert property (@(posedge clk_i) disable iff (!rst_ni)
      release_active |-> waiting_q != 0 && ring_q[ring_read_q] == now_i + 1'b1)
  else $error("release at now %0h without a reservation for slot now + 1", now_i);

  assert property (@(posedge clk_i) disable iff (!rst_ni)
      front_due && !run_start_i |-> release_active)
  else $error("reservation for slot %0h passed without leaving", ring_q[ring_read_q]);

  assert property (@(posedge clk_i) disable iff (!rst_ni)
      release_active |-> physics_fire != sched_record_release_dropped_o)
  else $error("release that neither strobes nor drops once");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
      sched_record_capture_o |-> waiting_q < QUEUE_DEPTH)
  else $error("admission into a full pending queue of %0d", waiting_q);

  assert property (@(posedge clk_i) disable iff (!rst_ni) waiting_q <= QUEUE_DEPTH)
  else $error("pending queue holds %0d reservations", waiting_q);

  // A reference time is at most 64 cycles ahead of now at its range check, 14 cycles or more before
  // its admission, so a reservation lies at most LATENCY_MAX + 49 cycles ahead of now once admitted.
  // Pending slots lie between now + 1 and that, at least SPACING_MIN apart, so the queue never fills.
  localparam int unsigned REFERENCE_AHEAD_MAX = AHEAD_MARGIN_CYCLES - 14;
  localparam int unsigned PENDING_BOUND = (LATENCY_MAX + REFERENCE_AHEAD_MAX - 2) / SPACING_MIN + 1;

  logic signed [COARSE_W-1:0] capture_ahead;

  assign capture_ahead = sched_record_capture_cand_o.ref_time[TIME_W-1:FINE_W] - now_i;

  assert property (@(posedge clk_i) disable iff (!rst_ni)
      sched_record_capture_o |-> capture_ahead <= $signed(COARSE_W'(REFERENCE_AHEAD_MAX)))
  else $error("reference %0d cycles ahead of now at admission", capture_ahead);

  assert property (@(posedge clk_i) disable iff (!rst_ni) waiting_q <= PENDING_BOUND)
  else $error("pending queue holds %0d reservations, above its bound %0d", waiting_q, PENDING_BOUND);

  // PROOF HELPERS
  // The invariants that close the timeline proof, on the same ghost state. A gap below 255 places
  // the last strobe of the run at now + 1 - gap_run_q.
  localparam int unsigned GAP_OPEN = 255;
  localparam int unsigned CALIB_LEAD_MAX = 2 ** 17;
  localparam int unsigned LEAD_MAX = 2 ** 14;

  logic [CALIB_OFFSET_W-1:0] calib_offset_q;
  int unsigned gap_all_past_q;
  int early_lead;  // claim floor minus now
  logic gap_open;
  logic ring_apart;
  logic ring_behind_last;
  logic ring_behind_claim;
  int unsigned calib_before_q;  // reservations held since the claim
  coarse_t calib_tail_q;  // last admitted slot at the claim

  always_ff @(posedge clk_i) begin
    calib_offset_q <= cfg_calib_offset_i;
    gap_all_past_q <= gap_all_q;
  end

  // the later of the pre-pulse margin and SPACING after the strobe of the previous cycle's gap
  assign early_lead = int'(spacing_q) - int'(gap_all_past_q) > int'(calib_offset_q) + 8 ?
      int'(spacing_q) - int'(gap_all_past_q) : int'(calib_offset_q) + 8;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      calib_before_q <= 0;
      calib_tail_q   <= '0;
    end else if (run_start_i) begin
      calib_before_q <= 0;
    end else if (sched_special_calib_claim_o) begin
      calib_before_q <= waiting_q - int'(release_active && waiting_q != 0);
      calib_tail_q   <= admit_last_q;
    end else if (release_active && calib_before_q != 0) begin
      calib_before_q <= calib_before_q - 1;
    end
  end

  assign gap_open = gap_run_q < GAP_OPEN;

  always_comb begin
    ring_apart = 1'b1;
    ring_behind_last = 1'b1;
    ring_behind_claim = 1'b1;
    for (int i = 0; i < waiting_q; i++) begin
      automatic coarse_t slot = ring_q[(ring_read_q+i)%QUEUE_DEPTH];
      ring_apart &= $signed(slot - calib_slot_q) >= $signed(40'(cfg_spacing_i)) ||
          $signed(calib_slot_q - slot) >= $signed(40'(cfg_spacing_i));
      ring_behind_last &= $signed(admit_last_q - slot) >= 0 &&
          $signed(admit_last_q - slot) < $signed(40'(LEAD_MAX));
      if (i < calib_before_q) begin
        ring_behind_claim &= $signed(calib_tail_q - slot) >= 0 &&
            $signed(calib_tail_q - slot) < $signed(40'(LEAD_MAX));
      end
    end
  end

  assert property (@(posedge clk_i) disable iff (!rst_ni)
      cand_valid_s1 && cfg_spacing_i == spacing_q |->
      near_special_s1 == (EMU_LEAD_W'(slot_s1 - now_i) <= EMU_LEAD_W'(cfg_spacing_i)))
  else $error("near-special flag does not match the lead of slot %0h", slot_s1);

  assert property (@(posedge clk_i) disable iff (!rst_ni)
      gap_run_q < GAP_LIMIT |-> gap_run_q == gap_all_q)
  else $error("strobe gap of the run %0d differs from the gap %0d", gap_run_q, gap_all_q);

  assert property (@(posedge clk_i) disable iff (!rst_ni)
      gap_open |-> last_valid_q && !last_far &&
      $signed(last_slot_q + coarse_t'(gap_run_q) - now_i) > 0)
  else $error("last slot %0h before the strobe %0d cycles ago", last_slot_q, gap_run_q);

  assert property (@(posedge clk_i) disable iff (!rst_ni)
      waiting_q != 0 && gap_open && spacing_stable |->
      $signed(ring_q[ring_read_q] + coarse_t'(gap_run_q) - now_i - 1'b1) >=
      $signed(40'(cfg_spacing_i)))
  else $error("head slot %0h too near the strobe %0d cycles ago", ring_q[ring_read_q], gap_run_q);

  assert property (@(posedge clk_i) disable iff (!rst_ni)
      early_valid_q |-> early_q == now_i + coarse_t'(early_lead))
  else $error("calibration floor %0h does not follow now %0h", early_q, now_i);

  // A claim keeps SPACING to the last strobe, also one sent before the run start.
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      sched_special_calib_claim_o && gap_all_q < GAP_LIMIT |->
      $signed(sched_special_calib_slot_o + coarse_t'(gap_all_q) - now_i - 1'b1) >=
      $signed(40'(spacing_q)))
  else
    $error(
        "calibration slot %0h too near the strobe %0d cycles ago", sched_special_calib_slot_o, gap_all_q
    );

  assert property (@(posedge clk_i) disable iff (!rst_ni)
      calib_busy_q |-> $signed(calib_slot_q - now_i) > 0 &&
      $signed(calib_slot_q - now_i) < $signed(40'(CALIB_LEAD_MAX)))
  else $error("calibration slot %0h outside its lead at now %0h", calib_slot_q, now_i);

  assert property (@(posedge clk_i) disable iff (!rst_ni)
      calib_busy_q && gap_open && spacing_stable |->
      $signed(calib_slot_q + coarse_t'(gap_run_q) - now_i - 1'b1) >= $signed(40'(cfg_spacing_i)))
  else $error("calibration slot %0h too near the strobe %0d cycles ago", calib_slot_q, gap_run_q);

  assert property (@(posedge clk_i) disable iff (!rst_ni)
      calib_busy_q && spacing_stable |-> ring_apart)
  else $error("pending reservation too near the calibration slot %0h", calib_slot_q);

  assert property (@(posedge clk_i) disable iff (!rst_ni) ring_behind_last)
  else $error("pending reservation after the last admitted slot %0h", admit_last_q);

  // Reservations held at the claim stay at or before the last admitted slot of that cycle, which
  // lies at least SPACING before the calibration.
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      calib_busy_q |-> calib_before_q <= waiting_q && ring_behind_claim)
  else $error("reservation held at the claim after the slot %0h", calib_tail_q);

  assert property (@(posedge clk_i) disable iff (!rst_ni)
      calib_busy_q && calib_before_q != 0 && spacing_stable |->
      $signed(calib_slot_q - calib_tail_q) >= $signed(40'(cfg_spacing_i)) &&
      $signed(calib_slot_q - calib_tail_q) < $signed(40'(CALIB_LEAD_MAX)))
  else $error("calibration slot %0h too near the last slot %0h at its claim", calib_slot_q,
              calib_tail_q);

  // COVER POINTS
  cover_death_late :
  cover property (@(posedge clk_i) disable iff (!rst_ni) death && death_cause == OUT_LATE);

  cover_death_spacing :
  cover property (@(posedge clk_i) disable iff (!rst_ni) death && death_cause == OUT_SPACING);

  cover_death_emulator :
  cover property (@(posedge clk_i) disable iff (!rst_ni) death && death_cause == OUT_EMULATOR);

  cover_death_full_capture :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      death && death_cause == OUT_FULL && !record_sched_capture_ready_i);

  cover_death_full_buffer :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      death && death_cause == OUT_FULL &&
      record_sched_free_beats_i < (RECORD_ADDR_W + 1)'(sched_record_capture_len_o));

  cover_drop_choke :
  cover property (@(posedge clk_i) disable iff (!rst_ni) release_active && sched_record_release_dropped_o && sched_ctrl_outcome_o == OUT_CHOKE);

  cover_drop_error :
  cover property (@(posedge clk_i) disable iff (!rst_ni) release_active && sched_record_release_dropped_o && sched_ctrl_outcome_o == OUT_ERROR);

  cover_drop_autochoke :
  cover property (@(posedge clk_i) disable iff (!rst_ni) release_active && sched_record_release_dropped_o && sched_ctrl_outcome_o == OUT_AUTOCHOKE);

  cover_drop_lock :
  cover property (@(posedge clk_i) disable iff (!rst_ni) release_active && sched_record_release_dropped_o && sched_ctrl_outcome_o == OUT_LOCK);

  cover_drop_emulator :
  cover property (@(posedge clk_i) disable iff (!rst_ni) release_active && sched_record_release_dropped_o && sched_ctrl_outcome_o == OUT_EMULATOR);

  cover_drop_backpressure :
  cover property (@(posedge clk_i) disable iff (!rst_ni) release_active && sched_record_release_dropped_o && sched_ctrl_outcome_o == OUT_BACKPRESSURE);

  cover_special_placed :
  cover property (@(posedge clk_i) disable iff (!rst_ni) place);

  cover_calibration_strobe :
  cover property (@(posedge clk_i) disable iff (!rst_ni) calib_fire);

  cover_calibration_dropped :
  cover property (@(posedge clk_i) disable iff (!rst_ni) calib_drop);

  cover_flush_at_run_start :
  cover property (@(posedge clk_i) disable iff (!rst_ni) sched_stats_flush_o && flush_total != '0);

endmodule

bind sgt_sched sgt_sched_checker #(
    .QUEUE_DEPTH(QUEUE_DEPTH)
) u_sched_checker (
    .early_q      (u_special.early_q),
    .early_valid_q(u_special.early_valid_q),
    .*
);
