// Decision horizon over the enabled watermarks and late-source tracking.
module sgt_horizon
  import sgt_pkg::*;
#(
    parameter int unsigned NUM_SOURCES = 16
) (
    input  logic                        clk_i,
    input  logic                        rst_ni,
    input  logic                        run_start_i,
    input  coarse_t                     now_i,
    input  logic      [NUM_SOURCES-1:0] cfg_enable_i,
    input  logic      [   CYCLES_W-1:0] cfg_late_timeout_i            [NUM_SOURCES],
    input  sgt_time_t                   fifo_horizon_watermark_i      [NUM_SOURCES],
    input  logic      [NUM_SOURCES-1:0] fifo_horizon_watermark_valid_i,
    input  logic      [NUM_SOURCES-1:0] fifo_horizon_commit_i,
    output sgt_time_t                   horizon_merge_time_o,
    output logic                        horizon_merge_valid_o,
    output logic      [NUM_SOURCES-1:0] horizon_merge_late_o,
    output logic      [NUM_SOURCES-1:0] horizon_ctrl_late_declared_o,
    output logic      [NUM_SOURCES-1:0] horizon_ctrl_rejoined_o
);

  localparam int unsigned FAN_IN = 4;
  localparam int unsigned GROUPS = (NUM_SOURCES + FAN_IN - 1) / FAN_IN;
  localparam int unsigned LEAVES = GROUPS * FAN_IN;
  localparam int unsigned SETTLE_W = 2;
  localparam logic [SETTLE_W-1:0] REJOIN_SETTLE = SETTLE_W'(3);  // tree latency

  // A valid watermark lies less than 2^(CYCLES_W+2) cycles from now, so its age fits AGE_W signed
  // bits. The age minus a late timeout needs one bit more.
  localparam int unsigned AGE_W = CYCLES_W + 2 + FINE_W + 1;
  localparam int unsigned UPPER_W = TIME_W - AGE_W;
  localparam int unsigned NEAR_W = AGE_W + 1;
  localparam int unsigned LIMIT_W = NEAR_W - FINE_W;
  localparam int unsigned KEY_W = AGE_W + 1;

  typedef logic [AGE_W-1:0] age_t;
  typedef logic [UPPER_W-1:0] upper_t;
  typedef logic [NEAR_W-1:0] near_t;
  typedef logic [KEY_W-1:0] key_t;  // member, then the age offset to unsigned

  typedef struct packed {
    key_t key;
    sgt_time_t stamp;
  } leaf_t;

  // LATE STATE
  logic [NUM_SOURCES-1:0] late_q;
  logic [NUM_SOURCES-1:0] committed_q;
  logic [SETTLE_W-1:0] rejoin_left_q[NUM_SOURCES];
  logic [NUM_SOURCES-1:0] declared_q;
  logic [NUM_SOURCES-1:0] rejoined_q;
  logic [LIMIT_W-1:0] limit_q[NUM_SOURCES];
  logic [NUM_SOURCES-1:0] over_limit;
  logic [NUM_SOURCES-1:0] rejoining;
  logic run_settle_q;

  // AGES
  near_t age_near[NUM_SOURCES];
  logic [NUM_SOURCES-1:0] age_borrow;
  near_t limit_gap[NUM_SOURCES];
  age_t age_saturated[NUM_SOURCES];
  logic [NUM_SOURCES-1:0] age_in_range;
  logic [NUM_SOURCES-1:0] age_too_old;
  logic [NUM_SOURCES-1:0] age_too_new;
  logic [NUM_SOURCES-1:0] limit_passed;

  // TREE
  logic [NUM_SOURCES-1:0] tree_member;
  logic [NUM_SOURCES-1:0] merge_member;
  leaf_t [LEAVES-1:0] leaf_s0;
  leaf_t [GROUPS-1:0] group_s1;
  /* verilator lint_off UNUSEDSIGNAL */  // the key of the final winner is not needed
  leaf_t horizon_s1;
  /* verilator lint_on UNUSEDSIGNAL */
  logic horizon_member_s2;
  sgt_time_t horizon_stamp_s2;
  logic [NUM_SOURCES-1:0] cover_s0;
  logic [NUM_SOURCES-1:0] cover_s1;
  logic [NUM_SOURCES-1:0] cover_s2;

  // Oldest member, ties to the lower index. A non-member has key 0, so a group without members
  // gives its first leaf, as a search over members only would.
  function automatic leaf_t reduce(leaf_t [FAN_IN-1:0] leaves);
    logic [FAN_IN-1:0][FAN_IN-1:0] holds;
    logic [FAN_IN-1:0] wins;
    leaf_t result;
    holds = '0;
    for (int unsigned a = 0; a < FAN_IN; a++) begin
      for (int unsigned b = a + 1; b < FAN_IN; b++) begin
        holds[a][b] = leaves[a].key >= leaves[b].key;
      end
    end
    result = '0;
    for (int unsigned a = 0; a < FAN_IN; a++) begin
      wins[a] = 1'b1;
      for (int unsigned b = 0; b < FAN_IN; b++) begin
        if (b < a) begin
          wins[a] &= !holds[b][a];
        end else if (b > a) begin
          wins[a] &= holds[a][b];
        end
      end
      if (wins[a]) begin
        result |= leaves[a];
      end
    end
    return result;
  endfunction

  if (GROUPS > FAN_IN) begin : g_too_many_sources
    $error("sgt_horizon: the two-stage tree takes at most 16 sources");
  end

  // SATURATED AGES
  // The age {now, 8'h00} - W is formed on the low NEAR_W bits. Its high part, the high part of now
  // minus that of W minus the borrow, is in range when it is all zeros or all ones with the age's
  // sign, which equality with now's high part plus -1, 0 or +1 decides.
  upper_t now_upper;
  upper_t now_upper_less;
  upper_t now_upper_more;

  assign now_upper = now_i[COARSE_W-1-:UPPER_W];
  assign now_upper_less = now_upper - upper_t'(1);
  assign now_upper_more = now_upper + upper_t'(1);

  always_comb begin
    for (int unsigned s = 0; s < NUM_SOURCES; s++) begin
      upper_t upper;
      logic   upper_equal;
      logic   upper_zero;
      logic   upper_ones;
      upper_t upper_gap;
      upper = fifo_horizon_watermark_i[s][TIME_W-1-:UPPER_W];
      age_near[s] = near_t'(coarse_to_time(now_i)) - fifo_horizon_watermark_i[s][NEAR_W-1:0];
      age_borrow[s] = age_near[s][AGE_W] ^ now_i[AGE_W-FINE_W] ^ fifo_horizon_watermark_i[s][AGE_W];

      upper_equal = upper == now_upper;
      upper_zero = age_borrow[s] ? upper == now_upper_less : upper_equal;
      upper_ones = age_borrow[s] ? upper_equal : upper == now_upper_more;
      upper_gap = now_upper - upper;

      age_in_range[s] = age_near[s][AGE_W-1] ? upper_ones : upper_zero;
      age_too_new[s] = !age_in_range[s] && (upper_equal ? age_borrow[s] : upper_gap[UPPER_W-1]);
      age_too_old[s] = !age_in_range[s] && !age_too_new[s];
      age_saturated[s] = age_in_range[s] ? age_near[s][AGE_W-1:0]
                       : {age_too_new[s], {(AGE_W - 1) {age_too_old[s]}}};
    end
  end

  // LIMIT COMPARE
  always_comb begin
    for (int unsigned s = 0; s < NUM_SOURCES; s++) begin
      limit_gap[s] = near_t'({limit_q[s], {FINE_W{1'b0}}}) - fifo_horizon_watermark_i[s][NEAR_W-1:0];
      limit_passed[s] = !limit_gap[s][NEAR_W-1] && limit_gap[s] != '0;
      over_limit[s] = age_too_old[s] || (age_in_range[s] && limit_passed[s]);
      rejoining[s] = rejoin_left_q[s] != '0;
    end
  end

  // LATE DECLARATION AND REJOIN
  // The limit is formed for the next cycle's coarse time, so that the compare against the
  // current watermark is exact. It is wrong only in the first cycle after reset or run start,
  // when no source is declared. Only its low bits are kept, because the compare is narrow.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int unsigned s = 0; s < NUM_SOURCES; s++) begin
        limit_q[s] <= '0;
      end
    end else begin
      for (int unsigned s = 0; s < NUM_SOURCES; s++) begin
        limit_q[s] <= LIMIT_W'(now_i + coarse_t'(1) - coarse_t'(cfg_late_timeout_i[s]));
      end
    end
  end

  // A source whose watermark is valid and within its timeout again after a commit enters the tree
  // first and leaves the late state only when its watermark has reached the horizon output, so the
  // lagging tree is never above it. The frontier is not compared, because a source that lags more
  // than the others would never pass it.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      late_q       <= '0;
      committed_q  <= '0;
      declared_q   <= '0;
      rejoined_q   <= '0;
      run_settle_q <= 1'b1;
      for (int unsigned s = 0; s < NUM_SOURCES; s++) begin
        rejoin_left_q[s] <= '0;
      end
    end else if (run_start_i) begin
      late_q       <= '0;
      committed_q  <= '0;
      declared_q   <= '0;
      rejoined_q   <= '0;
      run_settle_q <= 1'b1;
      for (int unsigned s = 0; s < NUM_SOURCES; s++) begin
        rejoin_left_q[s] <= '0;
      end
    end else begin
      run_settle_q <= 1'b0;
      for (int unsigned s = 0; s < NUM_SOURCES; s++) begin
        declared_q[s] <= 1'b0;
        rejoined_q[s] <= 1'b0;
        // The commit flag is read only while late, and a declaration clears it, so a disabled
        // source leaves it as it is.
        if (!cfg_enable_i[s]) begin
          late_q[s]        <= 1'b0;
          rejoin_left_q[s] <= '0;
        end else if (!late_q[s]) begin
          if (!run_settle_q && (!fifo_horizon_watermark_valid_i[s] || over_limit[s])) begin
            late_q[s]      <= 1'b1;
            committed_q[s] <= 1'b0;
            declared_q[s]  <= 1'b1;
          end
        end else begin
          if (fifo_horizon_commit_i[s]) begin
            committed_q[s] <= 1'b1;
          end
          if (!fifo_horizon_watermark_valid_i[s] || over_limit[s]) begin
            rejoin_left_q[s] <= '0;
          end else if (rejoining[s]) begin
            rejoin_left_q[s] <= rejoin_left_q[s] - SETTLE_W'(1);
            if (rejoin_left_q[s] == SETTLE_W'(1)) begin
              late_q[s]      <= 1'b0;
              committed_q[s] <= 1'b0;
              rejoined_q[s]  <= 1'b1;
            end
          end else if (committed_q[s]) begin
            rejoin_left_q[s] <= REJOIN_SETTLE;
          end
        end
      end
    end
  end

  assign horizon_merge_late_o = late_q;
  assign horizon_ctrl_late_declared_o = declared_q;
  assign horizon_ctrl_rejoined_o = rejoined_q;

  // TREE MEMBERS
  assign tree_member = cfg_enable_i & fifo_horizon_watermark_valid_i & (~late_q | rejoining);
  assign merge_member = cfg_enable_i & fifo_horizon_watermark_valid_i & ~late_q;

  // LEAVES
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      leaf_s0  <= '0;
      cover_s0 <= '0;
    end else if (run_start_i) begin
      leaf_s0  <= '0;
      cover_s0 <= '0;
    end else begin
      for (int unsigned s = 0; s < LEAVES; s++) begin
        if (s < NUM_SOURCES) begin
          leaf_s0[s].key   <= tree_member[s] ? {1'b1, !age_saturated[s][AGE_W-1],
                                                age_saturated[s][AGE_W-2:0]} : '0;
          leaf_s0[s].stamp <= fifo_horizon_watermark_i[s];
        end else begin
          leaf_s0[s] <= '0;
        end
      end
      cover_s0 <= tree_member;
    end
  end

  // GROUP MINIMUM
  // A source counts as covered at the output only if it stayed in the tree through every stage.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      group_s1 <= '0;
      cover_s1 <= '0;
    end else if (run_start_i) begin
      group_s1 <= '0;
      cover_s1 <= '0;
    end else begin
      for (int unsigned g = 0; g < GROUPS; g++) begin
        group_s1[g] <= reduce(leaf_s0[g*FAN_IN+:FAN_IN]);
      end
      cover_s1 <= cover_s0 & tree_member;
    end
  end

  // FINAL MINIMUM
  leaf_t [FAN_IN-1:0] group_padded;

  always_comb begin
    group_padded = '0;
    for (int unsigned g = 0; g < GROUPS; g++) begin
      group_padded[g] = group_s1[g];
    end
    horizon_s1 = reduce(group_padded);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      horizon_member_s2 <= 1'b0;
      horizon_stamp_s2  <= '0;
      cover_s2          <= '0;
    end else if (run_start_i) begin
      horizon_member_s2 <= 1'b0;
      horizon_stamp_s2  <= '0;
      cover_s2          <= '0;
    end else begin
      horizon_member_s2 <= horizon_s1.key[KEY_W-1];
      horizon_stamp_s2  <= horizon_s1.stamp;
      cover_s2          <= cover_s1 & tree_member;
    end
  end

  // OUTPUT
  // A source that joined the merge view without passing through the tree (a newly enabled source)
  // holds the horizon invalid until the tree has seen it.
  assign horizon_merge_time_o = horizon_stamp_s2;
  assign horizon_merge_valid_o = horizon_member_s2 && (merge_member != '0)
                                 && ((merge_member & ~(cover_s2 & tree_member)) == '0);

endmodule
