// Single-port SRAM with a registered read port, mapped to an IHP macro or the behavioural model.
module sgt_sram_1p #(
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

  logic [WIDTH-1:0] macro_rdata;
  logic [WIDTH-1:0] rdata_q;

  // MACRO
`ifdef SGT_IHP_SRAM
  localparam logic [WIDTH-1:0] ALL_BITS = '1;
  localparam logic [WIDTH-1:0] NO_BITS = '0;
  localparam logic [ADDR_W-1:0] NO_ADDR = '0;

  if (DEPTH == 512 && WIDTH == 64) begin : g_512x64
    RM_IHPSG13_1P_512x64_c2_bm_bist u_macro (
        .A_CLK      (clk_i),
        .A_MEN      (req_i),
        .A_WEN      (we_i),
        .A_REN      (!we_i),
        .A_ADDR     (addr_i),
        .A_DIN      (wdata_i),
        .A_DLY      (1'b1),
        .A_DOUT     (macro_rdata),
        .A_BM       (ALL_BITS),
        .A_BIST_CLK (1'b0),
        .A_BIST_EN  (1'b0),
        .A_BIST_MEN (1'b0),
        .A_BIST_WEN (1'b0),
        .A_BIST_REN (1'b0),
        .A_BIST_ADDR(NO_ADDR),
        .A_BIST_DIN (NO_BITS),
        .A_BIST_BM  (NO_BITS)
    );
  end else if (DEPTH == 1024 && WIDTH == 64) begin : g_1024x64
    RM_IHPSG13_1P_1024x64_c2_bm_bist u_macro (
        .A_CLK      (clk_i),
        .A_MEN      (req_i),
        .A_WEN      (we_i),
        .A_REN      (!we_i),
        .A_ADDR     (addr_i),
        .A_DIN      (wdata_i),
        .A_DLY      (1'b1),
        .A_DOUT     (macro_rdata),
        .A_BM       (ALL_BITS),
        .A_BIST_CLK (1'b0),
        .A_BIST_EN  (1'b0),
        .A_BIST_MEN (1'b0),
        .A_BIST_WEN (1'b0),
        .A_BIST_REN (1'b0),
        .A_BIST_ADDR(NO_ADDR),
        .A_BIST_DIN (NO_BITS),
        .A_BIST_BM  (NO_BITS)
    );
  end else begin : g_unsupported
    $error("sgt_sram_1p: no IHP macro of this size");
  end
`else
  sgt_sram_model #(
      .DEPTH(DEPTH),
      .WIDTH(WIDTH)
  ) u_model (
      .clk_i  (clk_i),
      .req_i  (req_i),
      .we_i   (we_i),
      .addr_i (addr_i),
      .wdata_i(wdata_i),
      .rdata_o(macro_rdata)
  );
`endif

  // OUTPUT REGISTER
  // No enable and no reset, so that nothing sits between the macro output and this flop.
  always_ff @(posedge clk_i) begin
    rdata_q <= macro_rdata;
  end

  assign rdata_o = rdata_q;

endmodule
