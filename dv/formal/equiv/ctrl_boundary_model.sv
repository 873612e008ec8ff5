// Model of the boundary outputs of the control block, shared by the merge and control proofs.
module ctrl_boundary_model
  import sgt_pkg::*;
(
    input  logic    clk_i,
    input  logic    rst_ni,
    input  logic    start_i,      // spill start asks for a boundary
    input  logic    close_i,      // decision switch
    input  coarse_t now_next_i,   // time of the next cycle
    output coarse_t now_q,
    output coarse_t time_q,
    output logic    valid_q,
    output logic    closed_q,
    output logic    start_o,
    output coarse_t next_time_o
);
  // A boundary opens on start unless one is open or closed in the cycle before, and keeps the time
  // of the cycle of the start until it closes.
  assign start_o = start_i && !valid_q && !closed_q;
  assign next_time_o = valid_q ? time_q : (start_o ? now_q : now_next_i);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      now_q <= '0;
      time_q <= '0;
      valid_q <= 1'b0;
      closed_q <= 1'b0;
    end else begin
      now_q <= now_next_i;
      closed_q <= close_i;
      if (close_i) valid_q <= 1'b0;
      else if (start_o) valid_q <= 1'b1;
      if (start_o) time_q <= now_q;
    end
  end
endmodule
