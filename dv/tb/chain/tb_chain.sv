// A Local build whose outbound link feeds one source of a Central build, with flat ports for the C++ bench.
module tb_chain
  import sgt_pkg::*;
(
    input  logic                               clk_i,
    // link between the builds
    input  logic [                        3:0] chain_source_i,
    input  logic                               chain_connect_i,
    // Central build
    input  logic                               central_rst_ni,
    input  logic                               central_run_start_i,
    input  logic [            MAX_SOURCES-1:0] central_link_valid_i,
    input  logic [            MAX_SOURCES-1:0] central_link_ctrl_i,
    input  logic [MAX_SOURCES-1:0][LINK_W-1:0] central_link_data_i,
    input  logic                               central_psel_i,
    input  logic                               central_penable_i,
    input  logic                               central_pwrite_i,
    input  logic [                       15:0] central_paddr_i,
    input  logic [                       31:0] central_pwdata_i,
    input  logic [                        3:0] central_pstrb_i,
    output logic [                       31:0] central_prdata_o,
    output logic                               central_pready_o,
    output logic                               central_pslverr_o,
    output logic                               central_m_axis_tvalid_o,
    input  logic                               central_m_axis_tready_i,
    output logic [                       63:0] central_m_axis_tdata_o,
    output logic                               central_m_axis_tlast_o,
    output logic                               central_strobe_o,
    output logic [              NUM_LANES-1:0] central_lane_o,
    output logic                               central_calib_pulse_o,
    // Local build
    input  logic                                 local_rst_ni,
    input  logic                                 local_run_start_i,
    input  logic [LOCAL_SOURCES-1:0]             local_link_valid_i,
    input  logic [LOCAL_SOURCES-1:0]             local_link_ctrl_i,
    input  logic [LOCAL_SOURCES-1:0][LINK_W-1:0] local_link_data_i,
    input  logic                                 local_psel_i,
    input  logic                                 local_penable_i,
    input  logic                                 local_pwrite_i,
    input  logic [                         15:0] local_paddr_i,
    input  logic [                         31:0] local_pwdata_i,
    input  logic [                          3:0] local_pstrb_i,
    output logic [                         31:0] local_prdata_o,
    output logic                                 local_pready_o,
    output logic                                 local_pslverr_o,
    output logic                                 local_tx_valid_o,
    output logic                                 local_tx_ctrl_o,
    output logic [                   LINK_W-1:0] local_tx_data_o
);

  // LINK BETWEEN THE BUILDS
  logic [MAX_SOURCES-1:0]             link_valid;
  logic [MAX_SOURCES-1:0]             link_ctrl;
  logic [MAX_SOURCES-1:0][LINK_W-1:0] link_data;

  always_comb begin
    link_valid = central_link_valid_i;
    link_ctrl  = central_link_ctrl_i;
    link_data  = central_link_data_i;
    link_valid[chain_source_i] = local_tx_valid_o & chain_connect_i;
    link_ctrl[chain_source_i]  = local_tx_ctrl_o;
    link_data[chain_source_i]  = local_tx_data_o;
  end

  // BUILDS
  sgt_central u_central (
      .clk_i          (clk_i),
      .rst_ni         (central_rst_ni),
      .run_start_i    (central_run_start_i),
      .link_valid_i   (link_valid),
      .link_ctrl_i    (link_ctrl),
      .link_data_i    (link_data),
      .choke_i        ('0),
      .error_i        ('0),
      .spill_start_i  (1'b0),
      .spill_stop_i   (1'b0),
      .eb_release_i   (1'b0),
      .psel_i         (central_psel_i),
      .penable_i      (central_penable_i),
      .pwrite_i       (central_pwrite_i),
      .paddr_i        (central_paddr_i),
      .pwdata_i       (central_pwdata_i),
      .pstrb_i        (central_pstrb_i),
      .pprot_i        (3'b000),
      .prdata_o       (central_prdata_o),
      .pready_o       (central_pready_o),
      .pslverr_o      (central_pslverr_o),
      .m_axis_tvalid_o(central_m_axis_tvalid_o),
      .m_axis_tready_i(central_m_axis_tready_i),
      .m_axis_tdata_o (central_m_axis_tdata_o),
      .m_axis_tlast_o (central_m_axis_tlast_o),
      .strobe_o       (central_strobe_o),
      .lane_o         (central_lane_o),
      .calib_pulse_o  (central_calib_pulse_o)
  );

  sgt_local u_local (
      .clk_i        (clk_i),
      .rst_ni       (local_rst_ni),
      .run_start_i  (local_run_start_i),
      .link_valid_i (local_link_valid_i),
      .link_ctrl_i  (local_link_ctrl_i),
      .link_data_i  (local_link_data_i),
      .spill_start_i(1'b0),
      .spill_stop_i (1'b0),
      .psel_i       (local_psel_i),
      .penable_i    (local_penable_i),
      .pwrite_i     (local_pwrite_i),
      .paddr_i      (local_paddr_i),
      .pwdata_i     (local_pwdata_i),
      .pstrb_i      (local_pstrb_i),
      .pprot_i      (3'b000),
      .prdata_o     (local_prdata_o),
      .pready_o     (local_pready_o),
      .pslverr_o    (local_pslverr_o),
      .tx_valid_o   (local_tx_valid_o),
      .tx_ctrl_o    (local_tx_ctrl_o),
      .tx_data_o    (local_tx_data_o)
  );

endmodule
