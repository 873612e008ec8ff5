// Proof wrapper of the scheduler with an eight-entry pending queue.
`include "invariant.svh"

module sched_props
  import sgt_pkg::*;
  import sgt_ctrl_pkg::*;
#(
    parameter  int unsigned DEPTH   = 8,
    localparam int unsigned INDEX_W = $clog2(DEPTH) + 2  // admission number, wraps
) (
    input logic                               clk_i,
    input logic                               run_start_i,
    input coarse_t                            now_i,
    input logic          [     LATENCY_W-1:0] cfg_latency_i,
    input logic          [     SPACING_W-1:0] cfg_spacing_i,
    input logic          [CALIB_OFFSET_W-1:0] cfg_calib_offset_i,
    input logic                               cfg_trigger_enable_i,
    input logic                               cond_sched_valid_i,
    input candidate_t                         cond_sched_cand_i,
    input epoch_class_t                       stats_sched_epoch_i,
    input logic                               stats_sched_spill_end_i,
    input logic                               record_sched_capture_ready_i,
    input logic          [   RECORD_ADDR_W:0] record_sched_free_beats_i,
    input logic          [ RECORD_ADDR_W-1:0] record_sched_alloc_addr_i,
    input logic                               throttle_sched_admit_ok_i,
    input logic                               throttle_sched_admit_special_ok_i,
    input logic                               throttle_sched_special_ok_i,
    input logic                               throttle_sched_drop_i,
    input outcome_e                           throttle_sched_cause_i,
    input logic                               special_sched_req_i,
    input trigger_type_e                      special_sched_type_i,
    input logic                               special_sched_calib_req_i,
    input logic                               record_sched_backpressure_i,
    input logic                               record_sched_log_full_i,
    input logic          [       INDEX_W-1:0] track_index_i
);

  localparam int unsigned ADDR_W = $clog2(DEPTH);
  localparam int unsigned COUNT_W = ADDR_W + 1;
  localparam int unsigned PREFETCH = 4;
  localparam int unsigned GAP_MAX = 255;
  localparam int unsigned LEAD_MAX = 2 ** 14;  // slot minus now of a candidate
  localparam int unsigned AGE_W = 16;

  typedef logic [SLOT_W-1:0] slot_t;
  typedef logic signed [COARSE_W-1:0] coarse_diff_t;

  logic rst_ni;
  logic sched_record_capture;
  candidate_t sched_record_capture_cand;
  logic [RECORD_ADDR_W-1:0] sched_record_capture_addr;
  logic [RECORD_LEN_W-1:0] sched_record_capture_len;
  logic [EMU_LEAD_W-1:0] sched_throttle_lead;
  logic sched_throttle_admit;
  logic sched_throttle_special;
  logic sched_throttle_strobe;
  logic sched_throttle_physics;
  logic sched_throttle_drop;
  logic sched_throttle_drop_later;
  logic sched_special_place;
  logic sched_special_calib_claim;
  coarse_t sched_special_calib_slot;
  logic sched_special_calib_busy;
  logic sched_record_release;
  logic sched_record_release_dropped;
  logic [RECORD_ADDR_W-1:0] sched_record_release_addr;
  logic [RECORD_LEN_W-1:0] sched_record_release_len;
  trigger_type_e sched_record_release_type;
  logic [EVENT_W-1:0] sched_record_release_event;
  logic [15:0] sched_record_release_dead_count;
  cause_mask_t sched_record_release_dead_causes;
  coarse_t sched_record_release_slot;
  logic sched_dist_fire;
  trigger_type_e sched_dist_type;
  logic [EVENT_W-1:0] sched_dist_event;
  logic sched_merge_resolve;
  pin_tag_t sched_merge_resolve_tag;
  logic sched_ctrl_outcome_valid;
  outcome_e sched_ctrl_outcome;
  logic [NUM_CONDITIONS-1:0] sched_ctrl_accepted;
  logic sched_ctrl_strobe;
  epoch_class_t sched_stats_epoch;
  logic sched_stats_bank_open;
  logic sched_stats_special;
  logic sched_stats_special_drop;
  trigger_type_e sched_stats_special_type;
  logic sched_stats_flush;
  logic [FLUSH_COUNT_W-1:0] sched_stats_flush_open[NUM_CONDITIONS];
  logic [NUM_CONDITIONS-1:0] sched_stats_flush_up;
  logic [NUM_CONDITIONS-1:0] sched_stats_flush_down;
  logic [FLUSH_COUNT_W-1:0] sched_stats_flush_open_all;
  logic sched_stats_flush_up_all;
  logic sched_stats_flush_down_all;

  sgt_sched #(
      .QUEUE_DEPTH(DEPTH)
  ) u_sched (
      .clk_i                             (clk_i),
      .rst_ni                            (rst_ni),
      .run_start_i                       (run_start_i),
      .now_i                             (now_i),
      .cfg_latency_i                     (cfg_latency_i),
      .cfg_spacing_i                     (cfg_spacing_i),
      .cfg_calib_offset_i                (cfg_calib_offset_i),
      .cfg_trigger_enable_i              (cfg_trigger_enable_i),
      .cond_sched_valid_i                (cond_sched_valid_i),
      .cond_sched_cand_i                 (cond_sched_cand_i),
      .stats_sched_epoch_i               (stats_sched_epoch_i),
      .stats_sched_spill_end_i           (stats_sched_spill_end_i),
      .record_sched_capture_ready_i      (record_sched_capture_ready_i),
      .record_sched_free_beats_i         (record_sched_free_beats_i),
      .record_sched_alloc_addr_i         (record_sched_alloc_addr_i),
      .sched_record_capture_o            (sched_record_capture),
      .sched_record_capture_cand_o       (sched_record_capture_cand),
      .sched_record_capture_addr_o       (sched_record_capture_addr),
      .sched_record_capture_len_o        (sched_record_capture_len),
      .sched_throttle_lead_o             (sched_throttle_lead),
      .sched_throttle_admit_o            (sched_throttle_admit),
      .throttle_sched_admit_ok_i         (throttle_sched_admit_ok_i),
      .throttle_sched_admit_special_ok_i (throttle_sched_admit_special_ok_i),
      .sched_throttle_special_o          (sched_throttle_special),
      .sched_throttle_strobe_o           (sched_throttle_strobe),
      .sched_throttle_physics_o          (sched_throttle_physics),
      .sched_throttle_drop_o             (sched_throttle_drop),
      .sched_throttle_drop_later_o       (sched_throttle_drop_later),
      .throttle_sched_special_ok_i       (throttle_sched_special_ok_i),
      .throttle_sched_drop_i             (throttle_sched_drop_i),
      .throttle_sched_cause_i            (throttle_sched_cause_i),
      .special_sched_req_i               (special_sched_req_i),
      .special_sched_type_i              (special_sched_type_i),
      .sched_special_place_o             (sched_special_place),
      .special_sched_calib_req_i         (special_sched_calib_req_i),
      .sched_special_calib_claim_o       (sched_special_calib_claim),
      .sched_special_calib_slot_o        (sched_special_calib_slot),
      .sched_special_calib_busy_o        (sched_special_calib_busy),
      .record_sched_backpressure_i       (record_sched_backpressure_i),
      .record_sched_log_full_i           (record_sched_log_full_i),
      .sched_record_release_o            (sched_record_release),
      .sched_record_release_dropped_o    (sched_record_release_dropped),
      .sched_record_release_addr_o       (sched_record_release_addr),
      .sched_record_release_len_o        (sched_record_release_len),
      .sched_record_release_type_o       (sched_record_release_type),
      .sched_record_release_event_o      (sched_record_release_event),
      .sched_record_release_dead_count_o (sched_record_release_dead_count),
      .sched_record_release_dead_causes_o(sched_record_release_dead_causes),
      .sched_record_release_slot_o       (sched_record_release_slot),
      .sched_dist_fire_o                 (sched_dist_fire),
      .sched_dist_type_o                 (sched_dist_type),
      .sched_dist_event_o                (sched_dist_event),
      .sched_merge_resolve_o             (sched_merge_resolve),
      .sched_merge_resolve_tag_o         (sched_merge_resolve_tag),
      .sched_ctrl_outcome_valid_o        (sched_ctrl_outcome_valid),
      .sched_ctrl_outcome_o              (sched_ctrl_outcome),
      .sched_ctrl_accepted_o             (sched_ctrl_accepted),
      .sched_ctrl_strobe_o               (sched_ctrl_strobe),
      .sched_stats_epoch_o               (sched_stats_epoch),
      .sched_stats_bank_open_o           (sched_stats_bank_open),
      .sched_stats_special_o             (sched_stats_special),
      .sched_stats_special_drop_o        (sched_stats_special_drop),
      .sched_stats_special_type_o        (sched_stats_special_type),
      .sched_stats_flush_o               (sched_stats_flush),
      .sched_stats_flush_open_o          (sched_stats_flush_open),
      .sched_stats_flush_up_o            (sched_stats_flush_up),
      .sched_stats_flush_down_o          (sched_stats_flush_down),
      .sched_stats_flush_open_all_o      (sched_stats_flush_open_all),
      .sched_stats_flush_up_all_o        (sched_stats_flush_up_all),
      .sched_stats_flush_down_all_o      (sched_stats_flush_down_all)
  );

  // RESET AND HISTORY
  logic init_q = 1'b1;
  coarse_t now_q;
  logic [SPACING_W-1:0] spacing_q;
  logic [CALIB_OFFSET_W-1:0] calib_offset_q;
  logic [INDEX_W-1:0] track_index_q;

  always_ff @(posedge clk_i) begin
    init_q <= 1'b0;
    now_q <= now_i;
    spacing_q <= cfg_spacing_i;
    calib_offset_q <= cfg_calib_offset_i;
    track_index_q <= track_index_i;
  end

  assign rst_ni = !init_q;

  // ENVIRONMENT
  // The coarse counter counts every cycle, a run start presets it to the next value, and a
  // candidate's slot lies less than 2^14 cycles from now, as LATENCY_MAX and the merge make sure.
  // SPACING and CALIB_OFFSET are held. The range counts of a candidate are zero, which loses
  // nothing because the record space input is free.
  coarse_t cand_slot;

  assign cand_slot = cond_sched_cand_i.ref_time[TIME_W-1:FINE_W] + coarse_t'(cfg_latency_i);

  always_comb begin
    assume (init_q || now_i == now_q + coarse_t'(1));
    assume (init_q || cfg_spacing_i == spacing_q);
    assume (init_q || cfg_calib_offset_i == calib_offset_q);
    assume (init_q || track_index_i == track_index_q);
    assume (cfg_spacing_i >= SPACING_W'(SPACING_MIN));
    assume (cond_sched_cand_i.ranges == '0);
    assume (!cond_sched_valid_i || (coarse_diff_t'(cand_slot - now_i) < coarse_diff_t'(LEAD_MAX) &&
                                    coarse_diff_t'(cand_slot - now_i) > -coarse_diff_t'(LEAD_MAX)));
  end

  // STROBE GAPS
  // Cycles since the previous strobe, within the run and across run starts, saturating.
  logic [SPACING_W-1:0] gap_run_q;
  logic [SPACING_W-1:0] gap_all_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      gap_run_q <= SPACING_W'(GAP_MAX);
      gap_all_q <= SPACING_W'(GAP_MAX);
    end else begin
      if (sched_dist_fire) begin
        gap_all_q <= SPACING_W'(1);
      end else if (gap_all_q != SPACING_W'(GAP_MAX)) begin
        gap_all_q <= gap_all_q + 1'b1;
      end
      if (run_start_i) begin
        gap_run_q <= SPACING_W'(GAP_MAX);
      end else if (sched_dist_fire) begin
        gap_run_q <= SPACING_W'(1);
      end else if (gap_run_q != SPACING_W'(GAP_MAX)) begin
        gap_run_q <= gap_run_q + 1'b1;
      end
    end
  end

  // ADMISSIONS AND RELEASES
  // Ghost counts since the run start, the last admitted slot and one tracked reservation, the
  // admission numbered track_index_i. A last slot older than 2^16 cycles lies in the past.

  logic                              admit;
  logic                              release_active;
  logic                              physics_fire;
  logic                              drop;
  coarse_t                           admit_slot;
  logic          [  INDEX_W-1:0]     admitted_q;
  logic          [  INDEX_W-1:0]     released_q;
  logic          [  COUNT_W-1:0]     waiting_q;
  coarse_t                           last_admit_q;
  logic                              last_admit_valid_q;
  logic          [     AGE_W-1:0]     last_admit_age_q;
  logic                              last_admit_far;
  logic                              track_in_q;
  coarse_t                           track_slot_q;
  logic                              track_admit;
  logic                              track_release;

  assign admit = u_sched.admit;
  assign release_active = u_sched.release_active;
  assign physics_fire = u_sched.physics_fire;
  assign drop = u_sched.drop;
  assign admit_slot = u_sched.slot_s1;
  assign last_admit_far = last_admit_age_q == '1;
  assign track_admit = admit && admitted_q == track_index_i;
  assign track_release = release_active && released_q == track_index_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      admitted_q <= '0;
      released_q <= '0;
      waiting_q <= '0;
      last_admit_q <= '0;
      last_admit_valid_q <= 1'b0;
      last_admit_age_q <= '0;
      track_in_q <= 1'b0;
      track_slot_q <= '0;
    end else if (run_start_i) begin
      admitted_q <= '0;
      released_q <= '0;
      waiting_q <= '0;
      last_admit_valid_q <= 1'b0;
      track_in_q <= 1'b0;
    end else begin
      if (admit) begin
        admitted_q <= admitted_q + 1'b1;
        last_admit_q <= admit_slot;
        last_admit_valid_q <= 1'b1;
        last_admit_age_q <= '0;
      end else if (!last_admit_far) begin
        last_admit_age_q <= last_admit_age_q + 1'b1;
      end
      if (release_active) begin
        released_q <= released_q + 1'b1;
      end
      if (admit != release_active) begin
        waiting_q <= admit ? waiting_q + 1'b1 : waiting_q - 1'b1;
      end
      if (track_admit) begin
        track_in_q   <= 1'b1;
        track_slot_q <= admit_slot;
      end else if (track_release) begin
        track_in_q <= 1'b0;
      end
    end
  end

  // PROOF GROUPS
  // Each group below is one numbered invariant at the end of the file.
  logic spacing_ok;
  logic order_ok;
  logic release_ok;
  logic queue_ok;
  logic view_ok;
  logic lead_ok;
  logic track_ok;
  logic prefetch_ok;
  logic reads_ok;
  logic rows_ok;
  logic chain_ok;
  logic first_ok;
  logic push_ok;
  logic tail_ok;
  logic gap_ok;
  logic calib_ok;
  logic apart_ok;
  logic stored_ok;

  // No two strobes of a run closer than SPACING, physics, specials and calibration together. A
  // special and a calibration also keep the gap to a strobe before the run start.
  always_comb begin
    spacing_ok = 1'b1;
    if (rst_ni) begin
      spacing_ok &= !sched_dist_fire || gap_run_q >= cfg_spacing_i;
      spacing_ok &= !sched_special_place || gap_all_q >= cfg_spacing_i;
      spacing_ok &= !u_sched.calib_fire || gap_all_q >= cfg_spacing_i;
    end
  end

  // Admitted slots strictly increase within a run, by at least SPACING.
  always_comb begin
    order_ok = 1'b1;
    if (rst_ni) begin
      order_ok &= (!admit || !last_admit_valid_q || last_admit_far ||
              coarse_diff_t'(admit_slot - last_admit_q) >= coarse_diff_t'(cfg_spacing_i));
    end
  end

  // The tracked reservation leaves exactly once, in the cycle before its slot.
  always_comb begin
    release_ok = 1'b1;
    if (rst_ni) begin
      release_ok &= !track_release || (track_in_q && track_slot_q == now_i + coarse_t'(1));
      release_ok &= (!track_in_q || track_slot_q != now_i + coarse_t'(1) || track_release ||
                     run_start_i);
    end
  end

  // TIMELINE HELPERS
  typedef logic signed [COARSE_W:0] lead_t;
  typedef logic signed [SLOT_W:0] slot_lead_t;

  function automatic lead_t ahead(coarse_t slot, logic [AGE_W-1:0] age);
    return lead_t'(coarse_diff_t'(slot - now_i)) + lead_t'({1'b0, age});
  endfunction

  // slot minus now on the low bits of a pending entry
  function automatic slot_lead_t slot_ahead(slot_t slot);
    return slot_lead_t'($signed(slot - SLOT_W'(now_i)));
  endfunction

  always_comb begin
    lead_ok = 1'b1;
    if (rst_ni) begin
      lead_ok &= (!u_sched.cand_valid_s1 ||
              (coarse_diff_t'(admit_slot - now_i) < coarse_diff_t'(LEAD_MAX - 1) &&
               coarse_diff_t'(admit_slot - now_i) > -coarse_diff_t'(LEAD_MAX + 1)));
      lead_ok &= (!u_sched.cand_valid_s1 ||
              u_sched.slot_spaced_s1 == admit_slot + coarse_t'(cfg_spacing_i));
      lead_ok &= (!u_sched.cand_valid_s1 || u_sched.near_special_s1 ==
              (EMU_LEAD_W'(admit_slot - now_i) <= EMU_LEAD_W'(cfg_spacing_i)));
      lead_ok &= (!u_sched.last_valid_q || u_sched.last_far ||
              ahead(u_sched.last_slot_q, u_sched.last_age_q) < lead_t'(LEAD_MAX));
      lead_ok &= (!u_sched.last_valid_q || u_sched.last_far ||
              ahead(u_sched.last_slot_q, u_sched.last_age_q) > -lead_t'(LEAD_MAX + 2));
      lead_ok &= (!last_admit_valid_q || last_admit_far ||
              ahead(last_admit_q, last_admit_age_q) < lead_t'(LEAD_MAX));
      lead_ok &= (!last_admit_valid_q || last_admit_far ||
              ahead(last_admit_q, last_admit_age_q) > -lead_t'(LEAD_MAX + 2));
      lead_ok &= (!last_admit_valid_q || (u_sched.last_valid_q &&
              u_sched.last_age_q <= last_admit_age_q &&
              (last_admit_far || coarse_diff_t'(u_sched.last_slot_q - last_admit_q) >= 0)));
      lead_ok &= (!u_sched.last_valid_q ||
              u_sched.last_spaced_q == u_sched.last_slot_q + coarse_t'(cfg_spacing_i));
      lead_ok &= u_sched.u_special.gap_q == gap_all_q;
    end
  end


  // QUEUE VIEW
  // The pending entries in queue order: prefetch, the two reads in flight, the SRAM rows from the
  // read pointer on and the push register.
  typedef logic [7:0] count_t;  // wide enough that no sum wraps

  count_t             queue_count;
  count_t             prefetch_count;
  count_t             stored_count;
  count_t             flight_count;
  logic               read_s1;
  logic               read_s2;
  logic               bank_s1;
  logic               bank_s2;
  logic               push_valid;
  logic [ ADDR_W-1:0] read_ptr;
  logic [ ADDR_W-1:0] write_ptr;
  logic               release_q;
  slot_t              row_slot [DEPTH];  // by SRAM address
  slot_t              latch_slot[2];  // macro output latch of each bank
  slot_t              out_slot [2];  // output register of each bank
  slot_t              prefetch_slot[PREFETCH];

  assign queue_count = count_t'(u_sched.u_pending.queue_count_q);
  assign prefetch_count = count_t'(u_sched.u_pending.prefetch_count_q);
  assign stored_count = count_t'(u_sched.u_pending.stored_count_q);
  assign read_s1 = u_sched.u_pending.read_valid_s1;
  assign read_s2 = u_sched.u_pending.read_valid_s2;
  assign bank_s1 = u_sched.u_pending.read_bank_s1;
  assign bank_s2 = u_sched.u_pending.read_bank_s2;
  assign flight_count = count_t'(read_s1) + count_t'(read_s2);
  assign push_valid = u_sched.u_pending.push_valid_q;
  assign read_ptr = u_sched.u_pending.read_ptr_q;
  assign write_ptr = u_sched.u_pending.write_ptr_q;
  assign release_q = u_sched.release_q;

  for (genvar a = 0; a < DEPTH; a++) begin : g_row
    if (a % 2 == 0) begin : g_even
      assign row_slot[a] = pending_t'(u_sched.u_pending.g_bank[0].u_sram.u_model.array_q[a/2]).slot;
    end else begin : g_odd
      assign row_slot[a] = pending_t'(u_sched.u_pending.g_bank[1].u_sram.u_model.array_q[a/2]).slot;
    end
  end

  assign latch_slot[0] = pending_t'(u_sched.u_pending.g_bank[0].u_sram.u_model.rdata_q).slot;
  assign latch_slot[1] = pending_t'(u_sched.u_pending.g_bank[1].u_sram.u_model.rdata_q).slot;
  assign out_slot[0] = pending_t'(u_sched.u_pending.g_bank[0].u_sram.rdata_q).slot;
  assign out_slot[1] = pending_t'(u_sched.u_pending.g_bank[1].u_sram.rdata_q).slot;

  for (genvar k = 0; k < PREFETCH; k++) begin : g_prefetch
    assign prefetch_slot[k] = u_sched.u_pending.prefetch_q[k].slot;
  end

  // head, tail and neighbours by location, and the queue position of each location
  slot_t  prefetch_last;
  slot_t  s2_slot;
  slot_t  s1_slot;
  slot_t  first_row;
  slot_t  last_row;
  slot_t  push_slot;
  slot_t  before_rows;  // the entry ahead of the first SRAM row
  slot_t  before_push;
  slot_t  head_slot;
  slot_t  tail_slot;
  logic   before_rows_valid;
  logic   before_push_valid;
  count_t s2_position;
  count_t s1_position;
  count_t rows_position;

  assign prefetch_last = prefetch_slot[2'(prefetch_count - 1'b1)];
  assign s2_slot = out_slot[bank_s2];
  assign s1_slot = latch_slot[bank_s1];
  assign first_row = row_slot[read_ptr];
  assign last_row = row_slot[write_ptr - 1'b1];
  assign push_slot = u_sched.u_pending.push_entry_q.slot;
  assign before_rows = read_s1 ? s1_slot : read_s2 ? s2_slot : prefetch_last;
  assign before_rows_valid = read_s1 || read_s2 || prefetch_count != '0;
  assign before_push = stored_count != '0 ? last_row : before_rows;
  assign before_push_valid = stored_count != '0 || before_rows_valid;
  assign head_slot = prefetch_count != '0 ? prefetch_slot[0] : read_s2 ? s2_slot :
      read_s1 ? s1_slot : stored_count != '0 ? first_row : push_slot;
  assign tail_slot = push_valid ? push_slot : before_push;
  assign s2_position = prefetch_count;
  assign s1_position = prefetch_count + count_t'(read_s2);
  assign rows_position = prefetch_count + flight_count;

  // QUEUE INVARIANTS
  logic [INDEX_W-1:0] track_position;
  logic               deferred_q;  // an SRAM read waited for a write to its bank

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      deferred_q <= 1'b0;
    end else begin
      deferred_q <= !run_start_i && stored_count != '0 && u_sched.u_pending.read_room &&
          !u_sched.u_pending.read;
    end
  end

  assign track_position = track_index_i - released_q;

  always_comb begin
    view_ok = 1'b1;
    if (rst_ni) begin
      view_ok &= queue_count == prefetch_count + flight_count + stored_count + count_t'(push_valid);
      view_ok &= queue_count == count_t'(waiting_q);
      view_ok &= queue_count <= count_t'(DEPTH);
      view_ok &= prefetch_count <= count_t'(PREFETCH);
      view_ok &= prefetch_count + flight_count <= count_t'(PREFETCH);
      view_ok &= write_ptr - read_ptr == ADDR_W'(stored_count);
      view_ok &= !read_s1 || bank_s1 == !read_ptr[0];
      view_ok &= !read_s2 || bank_s2 == (read_ptr[0] ^ !read_s1);
      view_ok &= admitted_q - released_q == INDEX_W'(waiting_q);
      view_ok &= track_in_q == (INDEX_W'(track_position) < INDEX_W'(waiting_q));
      view_ok &= (!release_q || (prefetch_count != '0 &&
                             prefetch_slot[0] == SLOT_W'(now_i) + slot_t'(1)));
    end
  end

  function automatic logic track_at(count_t position);
    return track_in_q && count_t'(track_position) == position;
  endfunction

  always_comb begin
    track_ok = 1'b1;
    if (rst_ni) begin
      track_ok &= (!track_in_q || (coarse_diff_t'(track_slot_q - now_i) > 0 &&
              coarse_diff_t'(track_slot_q - now_i) < coarse_diff_t'(LEAD_MAX)));
      for (int k = 0; k < PREFETCH; k++) begin
        track_ok &= (!track_at(count_t'(k)) || count_t'(k) >= prefetch_count ||
                prefetch_slot[k] == track_slot_q[SLOT_W-1:0]);
      end
      track_ok &= !track_at(s2_position) || !read_s2 || s2_slot == track_slot_q[SLOT_W-1:0];
      track_ok &= !track_at(s1_position) || !read_s1 || s1_slot == track_slot_q[SLOT_W-1:0];
      for (int a = 0; a < DEPTH; a++) begin
        automatic logic [ADDR_W-1:0] offset = ADDR_W'(a) - read_ptr;
        track_ok &= (!track_at(rows_position + count_t'(offset)) || count_t'(offset) >= stored_count ||
                row_slot[a] == track_slot_q[SLOT_W-1:0]);
      end
      track_ok &= (!track_at(queue_count - 1'b1) || !push_valid ||
              push_slot == track_slot_q[SLOT_W-1:0]);
      track_ok &= !release_q || (prefetch_count != '0 && slot_ahead(head_slot) == 1);
      track_ok &= (queue_count == '0 || (last_admit_valid_q && !last_admit_far &&
              tail_slot == last_admit_q[SLOT_W-1:0] &&
              u_sched.last_valid_q && !u_sched.last_far &&
              u_sched.last_slot_q == last_admit_q));
      track_ok &= (queue_count != '0 || !last_admit_valid_q || last_admit_far ||
              coarse_diff_t'(last_admit_q - now_i) <= 0);
      track_ok &= (queue_count != '0 || !u_sched.last_valid_q || u_sched.last_far ||
              coarse_diff_t'(u_sched.last_slot_q - now_i) <= 0);
      // A head outside the prefetch is far enough ahead to reach it two cycles before its slot.
      track_ok &= (queue_count == '0 || prefetch_count != '0 || slot_ahead(head_slot) >= (
              read_s2 ? 3 : read_s1 ? 4 : stored_count != '0 ? (deferred_q ? 5 : 6) : 7));
      track_ok &= !deferred_q || write_ptr[0] != read_ptr[0] || stored_count == '0;
    end
  end

  // Order and time of each held entry, by location: a prefetch entry, a read in flight, an SRAM
  // row or the push register. Every entry lies at least SPACING after the one before it.
  // Two entries are compared by their own difference on the low bits, which stays the same while
  // now moves on. The lead bounds keep that difference from wrapping. Every entry also lies at or
  // before the last admitted slot.
  function automatic logic spaced(slot_t earlier, slot_t later);
    return $signed(later - earlier) >= $signed(slot_lead_t'(cfg_spacing_i));
  endfunction

  // a slot at most LEAD_MAX before a later one, on the low bits
  function automatic logic behind(slot_t slot, slot_t later);
    automatic slot_lead_t distance = slot_lead_t'($signed(later - slot));
    return distance >= 0 && distance < slot_lead_t'(LEAD_MAX);
  endfunction

  function automatic logic not_after_tail(slot_t slot);
    return behind(slot, last_admit_q[SLOT_W-1:0]);
  endfunction

  function automatic logic timely(slot_t slot);
    return slot_ahead(slot) >= 2 && slot_ahead(slot) < slot_lead_t'(LEAD_MAX);
  endfunction

  always_comb begin
    prefetch_ok = 1'b1;
    reads_ok = 1'b1;
    rows_ok = 1'b1;
    chain_ok = 1'b1;
    first_ok = 1'b1;
    push_ok = 1'b1;
    tail_ok = 1'b1;
    if (rst_ni) begin
      for (int k = 0; k < PREFETCH; k++) begin
        if (count_t'(k) < prefetch_count) begin
          prefetch_ok &= (k == 0 && release_q) || timely(prefetch_slot[k]);
        end
        if (count_t'(k + 1) < prefetch_count) begin
          prefetch_ok &= spaced(prefetch_slot[k], prefetch_slot[(k+1)%PREFETCH]);
        end
      end
      reads_ok &= !read_s2 || (timely(s2_slot) && (prefetch_count == '0 ||
                  spaced(prefetch_last, s2_slot)));
      reads_ok &= !read_s1 || (timely(s1_slot) && (read_s2 ? spaced(s2_slot, s1_slot) :
                  prefetch_count == '0 || spaced(prefetch_last, s1_slot)));
      for (int a = 0; a < DEPTH; a++) begin
        automatic logic [ADDR_W-1:0] offset = ADDR_W'(a) - read_ptr;
        if (count_t'(offset) < stored_count) begin
          rows_ok &= timely(row_slot[a]);
          if (offset != '0) begin
            chain_ok &= spaced(row_slot[(a+DEPTH-1)%DEPTH], row_slot[a]);
          end
        end
      end
      first_ok &= stored_count == '0 || !before_rows_valid || spaced(before_rows, first_row);
      push_ok &= !push_valid || (timely(push_slot) &&
                 (!before_push_valid || spaced(before_push, push_slot)));
      for (int k = 0; k < PREFETCH; k++) begin
        if (count_t'(k) < prefetch_count) begin
          tail_ok &= not_after_tail(prefetch_slot[k]);
        end
      end
      tail_ok &= !read_s2 || not_after_tail(s2_slot);
      tail_ok &= !read_s1 || not_after_tail(s1_slot);
      for (int a = 0; a < DEPTH; a++) begin
        automatic logic [ADDR_W-1:0] offset = ADDR_W'(a) - read_ptr;
        if (count_t'(offset) < stored_count) begin
          tail_ok &= not_after_tail(row_slot[a]);
        end
      end
      tail_ok &= !push_valid || not_after_tail(push_slot);
    end
  end

  // Strobes against the calibration claim and the pending queue. The gap of the run places the last
  // strobe of the run at now + 1 - gap_run_q until it saturates.
  localparam int unsigned CALIB_LEAD_MAX = 2 ** 17;

  logic    calib_busy;
  logic    calib_due;
  coarse_t calib_slot;
  logic    gap_open;
  logic    gap_all_open;

  // The claim floor is now plus the later of CALIB_OFFSET + 8 and SPACING minus the gap of the
  // previous cycle.
  typedef logic signed [CALIB_OFFSET_W+1:0] floor_t;

  logic [SPACING_W-1:0] gap_all_past_q;
  floor_t               offset_floor;
  floor_t               gap_floor;
  floor_t               early_floor;

  always_ff @(posedge clk_i) begin
    gap_all_past_q <= gap_all_q;
  end

  assign offset_floor = floor_t'(cfg_calib_offset_i) + floor_t'(8);
  assign gap_floor = floor_t'(cfg_spacing_i) - floor_t'(gap_all_past_q);
  assign early_floor = gap_floor > offset_floor ? gap_floor : offset_floor;

  assign calib_busy = u_sched.u_special.calib_busy_q;
  assign calib_due = u_sched.u_special.calib_due_q;
  assign calib_slot = u_sched.u_special.calib_slot_q;
  assign gap_open = gap_run_q != SPACING_W'(GAP_MAX);
  assign gap_all_open = gap_all_q != SPACING_W'(GAP_MAX);

  function automatic lead_t after_strobe(coarse_t slot);
    return lead_t'(coarse_diff_t'(slot - now_i)) - lead_t'(1) + lead_t'({1'b0, gap_run_q});
  endfunction

  // the same across run starts
  function automatic lead_t after_any_strobe(coarse_t slot);
    return lead_t'(coarse_diff_t'(slot - now_i)) - lead_t'(1) + lead_t'({1'b0, gap_all_q});
  endfunction

  // At its claim a calibration lies at least SPACING after every held reservation, and these stay
  // at or before the last admitted slot of that cycle. The count follows how many of them are still
  // held at the head of the queue. A reservation admitted later keeps SPACING to it on its own.
  logic               calib_claim;
  logic [COUNT_W-1:0] calib_before_q;
  slot_t              calib_tail_q;

  assign calib_claim = u_sched.u_special.claim;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      calib_before_q <= '0;
      calib_tail_q   <= '0;
    end else if (run_start_i) begin
      calib_before_q <= '0;
    end else if (calib_claim) begin
      calib_before_q <= waiting_q - COUNT_W'(release_active);
      calib_tail_q   <= last_admit_q[SLOT_W-1:0];
    end else if (release_active && calib_before_q != '0) begin
      calib_before_q <= calib_before_q - 1'b1;
    end
  end

  // the admission's own test of a slot near the calibration
  function automatic logic apart(slot_t slot, slot_t calib);
    automatic slot_lead_t offset = slot_lead_t'($signed(slot - calib));
    return offset >= slot_lead_t'(cfg_spacing_i) || offset <= -slot_lead_t'(cfg_spacing_i);
  endfunction

  function automatic logic clear_of_calib(count_t position, slot_t slot);
    if (position < count_t'(calib_before_q)) begin
      return behind(slot, calib_tail_q);
    end
    return apart(slot, calib_slot[SLOT_W-1:0]);
  endfunction

  always_comb begin
    gap_ok = 1'b1;
    calib_ok = 1'b1;
    apart_ok = 1'b1;
    stored_ok = 1'b1;
    if (rst_ni) begin
      gap_ok &= gap_all_q == SPACING_W'(1) || (gap_all_past_q == SPACING_W'(GAP_MAX) ?
                gap_all_q == SPACING_W'(GAP_MAX) : gap_all_q == gap_all_past_q + 1'b1);
      gap_ok &= !gap_open || gap_run_q == gap_all_q;
      gap_ok &= gap_all_q != SPACING_W'(1) || gap_run_q == SPACING_W'(1);
      gap_ok &= !gap_open || (u_sched.last_valid_q && !u_sched.last_far &&
                after_strobe(u_sched.last_slot_q) >= 0);
      gap_ok &= !gap_open || queue_count == '0 ||
                slot_ahead(head_slot) - 1 + slot_lead_t'(gap_run_q) >= slot_lead_t'(cfg_spacing_i);
      calib_ok &= !u_sched.u_special.early_valid_q ||
                  u_sched.u_special.early_q == now_i + coarse_t'(early_floor);
      calib_ok &= !calib_due || calib_busy;
      calib_ok &= !calib_busy || (coarse_diff_t'(calib_slot - now_i) > 0 &&
                  coarse_diff_t'(calib_slot - now_i) < coarse_diff_t'(CALIB_LEAD_MAX) &&
                  calib_due == (calib_slot == now_i + coarse_t'(1)));
      calib_ok &= !calib_busy || !gap_open || after_strobe(calib_slot) >= lead_t'(cfg_spacing_i);
      calib_ok &= !calib_busy || !gap_all_open ||
                  after_any_strobe(calib_slot) >= lead_t'(cfg_spacing_i);
      apart_ok &= !calib_busy || count_t'(calib_before_q) <= queue_count;
      apart_ok &= !calib_busy || calib_before_q == '0 ||
                  (spaced(calib_tail_q, calib_slot[SLOT_W-1:0]) &&
                   $signed(calib_slot[SLOT_W-1:0] - calib_tail_q) < $signed(SLOT_W'(CALIB_LEAD_MAX)));
      for (int k = 0; k < PREFETCH; k++) begin
        if (count_t'(k) < prefetch_count) begin
          apart_ok &= !calib_busy || clear_of_calib(count_t'(k), prefetch_slot[k]);
        end
      end
      apart_ok &= !calib_busy || !read_s2 || clear_of_calib(s2_position, s2_slot);
      apart_ok &= !calib_busy || !read_s1 || clear_of_calib(s1_position, s1_slot);
      for (int a = 0; a < DEPTH; a++) begin
        automatic logic [ADDR_W-1:0] offset = ADDR_W'(a) - read_ptr;
        if (count_t'(offset) < stored_count) begin
          stored_ok &= !calib_busy || clear_of_calib(rows_position + count_t'(offset), row_slot[a]);
        end
      end
      stored_ok &= !calib_busy || !push_valid || clear_of_calib(queue_count - 1'b1, push_slot);
    end
  end

  // A release always takes a reservation and either strobes or drops it, and the pending queue
  // never overflows.
  always_comb begin
    queue_ok = 1'b1;
    if (rst_ni) begin
      queue_ok &= !release_active || waiting_q != '0;
      queue_ok &= !release_active || (physics_fire != drop);
      queue_ok &= waiting_q <= count_t'(DEPTH);
      queue_ok &= !admit || waiting_q < count_t'(DEPTH);
    end
  end

  // INVARIANT GROUPS
  // Each task of sched.sby asserts its groups and assumes the rest one cycle earlier (see
  // invariant.svh). The queue task asserts groups 4 and 5 and assumes no other group.
  `INVARIANT(1, g_spacing, spacing_ok)
  `INVARIANT(2, g_order, order_ok)
  `INVARIANT(3, g_release, release_ok)
  `INVARIANT(4, g_queue, queue_ok)
  `INVARIANT(5, g_view, view_ok)
  `INVARIANT(6, g_lead, lead_ok)
  `INVARIANT(7, g_track, track_ok)
  `INVARIANT(8, g_prefetch_entries, prefetch_ok)
  `INVARIANT(9, g_reads, reads_ok)
  `INVARIANT(10, g_rows, rows_ok)
  `INVARIANT(11, g_chain, chain_ok)
  `INVARIANT(12, g_first, first_ok)
  `INVARIANT(13, g_push, push_ok)
  `INVARIANT(14, g_tail, tail_ok)
  `INVARIANT(15, g_gap, gap_ok)
  `INVARIANT(16, g_calib, calib_ok)
  `INVARIANT(17, g_apart, apart_ok)
  `INVARIANT(18, g_stored, stored_ok)

endmodule
