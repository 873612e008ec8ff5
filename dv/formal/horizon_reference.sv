// Full-width age tree of the decision horizon, the reference of the equivalence proof.
module horizon_reference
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

  typedef struct packed {
    logic member;
    time_diff_t age;
    sgt_time_t stamp;
  } leaf_t;

  // LATE STATE
  logic [NUM_SOURCES-1:0] late_q;
  logic [NUM_SOURCES-1:0] committed_q;
  logic [SETTLE_W-1:0] rejoin_left_q[NUM_SOURCES];
  logic [NUM_SOURCES-1:0] declared_q;
  logic [NUM_SOURCES-1:0] rejoined_q;
  sgt_time_t limit_q[NUM_SOURCES];
  logic [NUM_SOURCES-1:0] over_limit;
  logic [NUM_SOURCES-1:0] rejoining;
  logic run_settle_q;

  // TREE
  logic [NUM_SOURCES-1:0] tree_member;
  logic [NUM_SOURCES-1:0] merge_member;
  leaf_t [LEAVES-1:0] leaf_s0;
  leaf_t [GROUPS-1:0] group_s1;
  /* verilator lint_off UNUSEDSIGNAL */  // the age of the final winner is not needed
  leaf_t horizon_s1;
  /* verilator lint_on UNUSEDSIGNAL */
  logic horizon_member_s2;
  sgt_time_t horizon_stamp_s2;
  logic [NUM_SOURCES-1:0] cover_s0;
  logic [NUM_SOURCES-1:0] cover_s1;
  logic [NUM_SOURCES-1:0] cover_s2;

  // Oldest member, ties to the lower index
  function automatic int unsigned oldest(leaf_t [FAN_IN-1:0] leaves);
    logic [FAN_IN-1:0] wins;
    int unsigned pick;
    for (int unsigned a = 0; a < FAN_IN; a++) begin
      wins[a] = leaves[a].member;
      for (int unsigned b = 0; b < FAN_IN; b++) begin
        if (b < a) begin
          wins[a] &= !leaves[b].member || leaves[a].age > leaves[b].age;
        end else if (b > a) begin
          wins[a] &= !leaves[b].member || leaves[a].age >= leaves[b].age;
        end
      end
    end
    pick = 0;
    for (int unsigned a = 0; a < FAN_IN; a++) begin
      if (wins[a]) begin
        pick = a;
      end
    end
    return pick;
  endfunction

  function automatic leaf_t reduce(leaf_t [FAN_IN-1:0] leaves);
    leaf_t result;
    result = leaves[oldest(leaves)];
    result.member = 1'b0;
    for (int unsigned a = 0; a < FAN_IN; a++) begin
      result.member |= leaves[a].member;
    end
    return result;
  endfunction

  if (GROUPS > FAN_IN) begin : g_too_many_sources
    $error("horizon_reference: the two-stage tree takes at most 16 sources");
  end

  // LATE DECLARATION AND REJOIN
  // The limit is formed for the next cycle's coarse time, so that the compare against the
  // current watermark is exact. It is wrong only in the first cycle after reset or run start,
  // when no source is declared.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int unsigned s = 0; s < NUM_SOURCES; s++) begin
        limit_q[s] <= '0;
      end
    end else begin
      for (int unsigned s = 0; s < NUM_SOURCES; s++) begin
        limit_q[s] <= coarse_to_time(now_i + coarse_t'(1) - coarse_t'(cfg_late_timeout_i[s]));
      end
    end
  end

  always_comb begin
    for (int unsigned s = 0; s < NUM_SOURCES; s++) begin
      over_limit[s] = time_after(limit_q[s], fifo_horizon_watermark_i[s]);
      rejoining[s]  = rejoin_left_q[s] != '0;
    end
  end

  // A source that meets the rejoin rule enters the tree first and leaves the late state only when
  // its watermark has reached the horizon output, so the lagging tree is never above it.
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
        if (!cfg_enable_i[s]) begin
          late_q[s]        <= 1'b0;
          committed_q[s]   <= 1'b0;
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

  // AGES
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
          leaf_s0[s].member <= tree_member[s];
          leaf_s0[s].age    <= time_diff(coarse_to_time(now_i), fifo_horizon_watermark_i[s]);
          leaf_s0[s].stamp  <= fifo_horizon_watermark_i[s];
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
      horizon_member_s2 <= horizon_s1.member;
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
