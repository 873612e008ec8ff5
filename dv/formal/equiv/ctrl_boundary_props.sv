// Boundary outputs of the control block against the model that drives the merge equivalence.
module ctrl_boundary_props
  import sgt_pkg::*;
#(
    parameter bit NEXT_TIME = 1'b1
) (
    input logic      clk_i,
    input logic      rst_ni,
    input logic      boundary_start,
    input logic      decision_apply,
    input logic      commit_pending_q,
    input logic      boundary_valid_q,
    input coarse_t   boundary_time_q,
    input coarse_t   now_q,
    input coarse_t   now_next,
    input logic      ctrl_merge_boundary_valid_o,
    input sgt_time_t ctrl_merge_boundary_time_o
);
  // MODEL
  coarse_t model_now_q;
  coarse_t model_time_q;
  logic model_valid_q;
  logic model_closed_q;
  logic model_start;
  coarse_t model_next_time;

  ctrl_boundary_model u_model (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .start_i    (boundary_start),
      .close_i    (decision_apply),
      .now_next_i (now_next),
      .now_q      (model_now_q),
      .time_q     (model_time_q),
      .valid_q    (model_valid_q),
      .closed_q   (model_closed_q),
      .start_o    (model_start),
      .next_time_o(model_next_time)
  );

  // MODEL MATCHES THE CONTROL BLOCK
  always_comb begin
    if (rst_ni) begin
      a_start : assert (model_start == boundary_start);
      a_now : assert (model_now_q == now_q);
      a_valid : assert (model_valid_q == boundary_valid_q);
      a_valid_out : assert (ctrl_merge_boundary_valid_o == model_valid_q);
      a_time : assert (model_time_q == boundary_time_q);
      if (NEXT_TIME) begin
        a_time_out : assert (ctrl_merge_boundary_time_o == coarse_to_time(model_next_time));
      end else begin
        a_time_out_old : assert (ctrl_merge_boundary_time_o == coarse_to_time(model_time_q));
      end
    end
  end

  // INDUCTION INVARIANTS
  // No commit is pending while a boundary is open or in the cycle after a switch, so every start
  // finds the model idle.
  always_comb begin
    if (rst_ni) begin
      a_pending_not_open : assert (!(commit_pending_q && boundary_valid_q));
      a_pending_after_close : assert (!(commit_pending_q && model_closed_q));
    end
  end

  // REACHABILITY
  always_comb begin
    if (rst_ni) begin
      c_start : cover (boundary_start);
      c_close : cover (boundary_valid_q && decision_apply);
    end
  end
endmodule

bind sgt_ctrl ctrl_boundary_props #(
    .NEXT_TIME(`NEXT_TIME)
) u_ctrl_boundary_props (
    .clk_i                      (clk_i),
    .rst_ni                     (rst_ni),
    .boundary_start             (boundary_start),
    .decision_apply             (decision_apply),
    .commit_pending_q           (commit_pending_q),
    .boundary_valid_q           (boundary_valid_q),
    .boundary_time_q            (boundary_time_q),
    .now_q                      (now_q),
    .now_next                   (now_next),
    .ctrl_merge_boundary_valid_o(ctrl_merge_boundary_valid_o),
    .ctrl_merge_boundary_time_o (ctrl_merge_boundary_time_o)
);
