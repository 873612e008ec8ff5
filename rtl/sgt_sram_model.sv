// Behavioural model of an IHP single-port SRAM macro.
module sgt_sram_model #(
    parameter  int unsigned DEPTH  = 512,
    parameter  int unsigned WIDTH  = 64,
    localparam int unsigned ADDR_W = $clog2(DEPTH)
) (
    input  logic              clk_i,
    input  logic              req_i,
    input  logic              we_i,
    input  logic [ADDR_W-1:0] addr_i,
    input  logic [ WIDTH-1:0] wdata_i,
    output logic [ WIDTH-1:0] rdata_o
);

  logic [WIDTH-1:0] array_q [DEPTH];
  logic [WIDTH-1:0] rdata_q;

  // ARRAY
  always_ff @(posedge clk_i) begin
    if (req_i && we_i) begin
      array_q[addr_i] <= wdata_i;
    end
  end

  // OUTPUT LATCH
  // The macro keeps its last read word on the output until the next read.
  always_ff @(posedge clk_i) begin
    if (req_i && !we_i) begin
      rdata_q <= array_q[addr_i];
    end
  end

  assign rdata_o = rdata_q;

endmodule
