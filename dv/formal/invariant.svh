// INVARIANT GROUPS
// A task lists the groups it asserts in PROVE_GROUPS (for example -D PROVE_GROUPS=100,101), and 0
// asserts every group. An invariant outside the list is assumed to have held one cycle earlier,
// through a register that copies it. Each task so proves its groups from the whole set one step
// before, and the whole set holds in every cycle when every group is asserted in some task. A task
// that defines PROVE_ALONE assumes no group, so its groups are proved from reset alone.
`ifndef SGT_INVARIANT_SVH
`define SGT_INVARIANT_SVH

`ifndef PROVE_GROUPS
`define PROVE_GROUPS 0
`endif

`define PROVING(group) ((group) inside {`PROVE_GROUPS})

`ifdef PROVE_ALONE
`define ASSUMING 1'b0
`else
`define ASSUMING 1'b1
`endif

`define INVARIANT(group, label, condition) \
  if (1) begin : label \
    logic held_q = 1'b1; \
    always_ff @(posedge clk_i) held_q <= (condition); \
    if (`PROVING(0) || `PROVING(group)) begin : g_assert \
      always_comb assert (condition); \
    end else if (`ASSUMING) begin : g_assume \
      assume property (@(posedge clk_i) held_q); \
    end \
  end

`endif
