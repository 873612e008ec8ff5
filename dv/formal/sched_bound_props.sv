// Pending queue bound of the scheduler at reduced limits, bound into the scheduler proof wrapper.
`include "invariant.svh"

module sched_bound_props
  import sgt_pkg::*;
#(
    parameter int unsigned DEPTH           = 8,
    parameter int unsigned PREFETCH        = 4,
    parameter int unsigned LATENCY_LIMIT   = 32,
    parameter int unsigned REFERENCE_AHEAD = 11   // reference minus now at admission, at most
) (
    input logic                           clk_i,
    input logic                           rst_ni,
    input coarse_t                        now_i,
    input logic       [    LATENCY_W-1:0] cfg_latency_i,
    input logic                           cond_sched_valid_i,
    input candidate_t                     cond_sched_cand_i,
    input logic                           admit_valid_s1,
    input coarse_t                        admit_slot,
    input logic                           pending_full,
    input coarse_t                        last_admit_q,
    input logic                           last_admit_valid_q,
    input logic                           last_admit_far,
    input logic       [              7:0] queue_count,
    input logic       [              7:0] prefetch_count,
    input logic       [              7:0] stored_count,
    input logic       [              7:0] s2_position,
    input logic       [              7:0] s1_position,
    input logic       [              7:0] rows_position,
    input logic                           read_s1,
    input logic                           read_s2,
    input logic                           push_valid,
    input logic       [$clog2(DEPTH)-1:0] read_ptr,
    input logic       [       SLOT_W-1:0] prefetch_slot     [PREFETCH],
    input logic       [       SLOT_W-1:0] s2_slot,
    input logic       [       SLOT_W-1:0] s1_slot,
    input logic       [       SLOT_W-1:0] row_slot          [   DEPTH],
    input logic       [       SLOT_W-1:0] push_slot,
    input logic       [       SLOT_W-1:0] head_slot
);

  localparam int unsigned ADDR_W = $clog2(DEPTH);
  localparam int unsigned LEAD = LATENCY_LIMIT + REFERENCE_AHEAD;  // slot minus now at admission
  localparam int unsigned BOUND = (LEAD - 2) / SPACING_MIN + 1;

  typedef logic [7:0] count_t;
  typedef logic [SLOT_W-1:0] slot_t;
  typedef logic signed [SLOT_W:0] slot_lead_t;
  typedef logic signed [COARSE_W-1:0] coarse_diff_t;

  // The limits must give a bound below the depth, or the full branch is reachable.
  if (BOUND >= DEPTH) begin : g_limits
    $error("pending bound %0d not below the depth %0d", BOUND, DEPTH);
  end

  // ENVIRONMENT
  // LATENCY and the reference lead stay within the reduced limits. The offer comes one cycle
  // before the admission, so its reference may lie one cycle further ahead.
  coarse_t offer_reference;

  assign offer_reference = cond_sched_cand_i.ref_time[TIME_W-1:FINE_W];

  always_comb begin
    assume (cfg_latency_i <= LATENCY_W'(LATENCY_LIMIT));
    assume (!cond_sched_valid_i ||
            coarse_diff_t'(offer_reference - now_i) <= coarse_diff_t'(REFERENCE_AHEAD + 1));
  end

  // LEADS
  // The admission stage lies at most LEAD ahead, and the last admitted slot, while anything is
  // held, at most LEAD - 1 ahead, since now has moved on by one since its admission.
  logic bound_lead_ok;

  always_comb begin
    bound_lead_ok = 1'b1;
    if (rst_ni) begin
      bound_lead_ok &= !admit_valid_s1 || coarse_diff_t'(admit_slot - now_i) <= coarse_diff_t'(LEAD);
      bound_lead_ok &= (queue_count == '0 || (last_admit_valid_q && !last_admit_far &&
                        coarse_diff_t'(last_admit_q - now_i) <= coarse_diff_t'(LEAD - 1)));
    end
  end

  // RANKS
  // An entry with n entries behind it lies at least n x SPACING_MIN before the last admitted slot.
  // The rank is kept per entry because a release keeps every remaining rank, while a bound on the
  // whole span from the head would have to add up the queue at each release.
  function automatic logic ranked(count_t position, slot_t slot);
    automatic slot_lead_t behind = slot_lead_t'($signed(last_admit_q[SLOT_W-1:0] - slot));
    automatic slot_lead_t rank = slot_lead_t'(queue_count - position - 1'b1);
    return behind >= rank * slot_lead_t'(SPACING_MIN);
  endfunction

  // slot minus now on the low bits of a pending entry
  function automatic slot_lead_t slot_ahead(slot_t slot);
    return slot_lead_t'($signed(slot - SLOT_W'(now_i)));
  endfunction

  logic bound_rank_ok;

  always_comb begin
    bound_rank_ok = 1'b1;
    if (rst_ni) begin
      for (int k = 0; k < PREFETCH; k++) begin
        if (count_t'(k) < prefetch_count) begin
          bound_rank_ok &= ranked(count_t'(k), prefetch_slot[k]);
        end
      end
      bound_rank_ok &= !read_s2 || ranked(s2_position, s2_slot);
      bound_rank_ok &= !read_s1 || ranked(s1_position, s1_slot);
      for (int a = 0; a < DEPTH; a++) begin
        automatic logic [ADDR_W-1:0] offset = ADDR_W'(a) - read_ptr;
        if (count_t'(offset) < stored_count) begin
          bound_rank_ok &= ranked(rows_position + count_t'(offset), row_slot[a]);
        end
      end
      bound_rank_ok &= !push_valid || ranked(queue_count - 1'b1, push_slot);

      // The head lies at least one cycle ahead, so the queue holds at most BOUND entries and the
      // admission never finds it full.
      bound_rank_ok &= queue_count == '0 || slot_ahead(head_slot) >= 1;
      bound_rank_ok &= queue_count <= count_t'(BOUND);
      bound_rank_ok &= !pending_full;
    end
  end

  `INVARIANT(101, g_bound_lead, bound_lead_ok)
  `INVARIANT(102, g_bound_rank, bound_rank_ok)

`ifdef COVER
  // The bound is reached, so the limits leave it tight.
  cover_bound_reached :
  cover property (@(posedge clk_i) rst_ni && queue_count == count_t'(BOUND));
`endif

endmodule

bind sched_props sched_bound_props #(
    .DEPTH(DEPTH)
) u_bound (
    .admit_valid_s1(u_sched.cand_valid_s1),
    .pending_full  (u_sched.pending_full),
    .*
);
