// Central build: sixteen sources, distribution lanes and the record stream.
module sgt_central
  import sgt_pkg::*;
#(
    parameter int unsigned NUM_SOURCES = MAX_SOURCES
) (
    input  logic                         clk_i,
    input  logic                         rst_ni,
    input  logic                         run_start_i,
    // links
    input  logic [MAX_SOURCES-1:0]       link_valid_i,
    input  logic [MAX_SOURCES-1:0]       link_ctrl_i,
    input  logic [MAX_SOURCES-1:0][31:0] link_data_i,
    // detector and accelerator inputs
    input  logic [MAX_SOURCES-1:0]       choke_i,
    input  logic [MAX_SOURCES-1:0]       error_i,
    input  logic                         spill_start_i,
    input  logic                         spill_stop_i,
    input  logic                         eb_release_i,
    // APB4
    input  logic                         psel_i,
    input  logic                         penable_i,
    input  logic                         pwrite_i,
    input  logic [           15:0]       paddr_i,
    input  logic [           31:0]       pwdata_i,
    input  logic [            3:0]       pstrb_i,
    input  logic [            2:0]       pprot_i,
    output logic [           31:0]       prdata_o,
    output logic                         pready_o,
    output logic                         pslverr_o,
    // records
    output logic                         m_axis_tvalid_o,
    input  logic                         m_axis_tready_i,
    output logic [           63:0]       m_axis_tdata_o,
    output logic                         m_axis_tlast_o,
    // distribution
    output logic                         strobe_o,
    output logic [  NUM_LANES-1:0]       lane_o,
    output logic                         calib_pulse_o
);

  // A build below sixteen sources (the gate-level test) leaves the links above NUM_SOURCES open.
  logic [LINK_W-1:0] link_data[NUM_SOURCES];

  for (genvar s = 0; s < NUM_SOURCES; s++) begin : g_link
    assign link_data[s] = link_data_i[s];
  end

  sgt_core #(
      .NUM_SOURCES(NUM_SOURCES),
      .LOCAL_BUILD(1'b0)
  ) u_core (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .run_start_i    (run_start_i),
      .spill_start_i  (spill_start_i),
      .spill_stop_i   (spill_stop_i),
      .link_valid_i   (link_valid_i[NUM_SOURCES-1:0]),
      .link_ctrl_i    (link_ctrl_i[NUM_SOURCES-1:0]),
      .link_data_i    (link_data),
      .choke_i        (choke_i),
      .error_i        (error_i),
      .eb_release_i   (eb_release_i),
      .psel_i         (psel_i),
      .penable_i      (penable_i),
      .pwrite_i       (pwrite_i),
      .paddr_i        (paddr_i),
      .pwdata_i       (pwdata_i),
      .pstrb_i        (pstrb_i),
      .prdata_o       (prdata_o),
      .pready_o       (pready_o),
      .pslverr_o      (pslverr_o),
      .m_axis_tvalid_o(m_axis_tvalid_o),
      .m_axis_tready_i(m_axis_tready_i),
      .m_axis_tdata_o (m_axis_tdata_o),
      .m_axis_tlast_o (m_axis_tlast_o),
      .strobe_o       (strobe_o),
      .lane_o         (lane_o),
      .calib_pulse_o  (calib_pulse_o),
      .tx_valid_o     (),
      .tx_ctrl_o      (),
      .tx_data_o      ()
  );

endmodule
