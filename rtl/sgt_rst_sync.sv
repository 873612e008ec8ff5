// Reset synchronizer with asynchronous assertion and synchronous release.
module sgt_rst_sync (
    input  logic clk_i,
    input  logic rst_ni,
    output logic rst_no
);

  logic release_q1;
  logic release_q2;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      release_q1 <= 1'b0;
      release_q2 <= 1'b0;
    end else begin
      release_q1 <= 1'b1;
      release_q2 <= release_q1;
    end
  end

  assign rst_no = release_q2;

endmodule
