// Replays a port trace of the top bench on the netlist of the reduced Central build and checks the strobes.
`timescale 1ns / 1ps
module sgt_gate_top_bench;

  localparam real HALF_PERIOD = 5.2085;
  localparam int MAX_STROBES = 65536;

  // DUT
  reg          clk_i = 1'b0;
  reg          rst_ni;
  reg          run_start_i;
  reg  [ 15:0] link_valid_i;
  reg  [ 15:0] link_ctrl_i;
  reg  [ 31:0] link_word       [16];
  reg  [ 15:0] choke_i;
  reg  [ 15:0] error_i;
  reg          spill_start_i;
  reg          spill_stop_i;
  reg          eb_release_i;
  reg          psel_i;
  reg          penable_i;
  reg          pwrite_i;
  reg  [ 15:0] paddr_i;
  reg  [ 31:0] pwdata_i;
  reg  [  3:0] pstrb_i;
  reg          m_axis_tready_i;
  reg          pready_traced;
  wire [511:0] link_data_i;
  wire [ 31:0] prdata_o;
  wire         pready_o;
  wire         pslverr_o;
  wire         m_axis_tvalid_o;
  wire [ 63:0] m_axis_tdata_o;
  wire         m_axis_tlast_o;
  wire         strobe_o;
  wire [  3:0] lane_o;
  wire         calib_pulse_o;

  for (genvar s = 0; s < 16; s++) begin : g_link
    assign link_data_i[32*s+:32] = link_word[s];
  end

  sgt_central dut (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .run_start_i    (run_start_i),
      .link_valid_i   (link_valid_i),
      .link_ctrl_i    (link_ctrl_i),
      .link_data_i    (link_data_i),
      .choke_i        (choke_i),
      .error_i        (error_i),
      .spill_start_i  (spill_start_i),
      .spill_stop_i   (spill_stop_i),
      .eb_release_i   (eb_release_i),
      .psel_i         (psel_i),
      .penable_i      (penable_i),
      .pwrite_i       (pwrite_i),
      .paddr_i        (paddr_i),
      .pwdata_i       (pwdata_i),
      .pstrb_i        (pstrb_i),
      .pprot_i        (3'd0),
      .prdata_o       (prdata_o),
      .pready_o       (pready_o),
      .pslverr_o      (pslverr_o),
      .m_axis_tvalid_o(m_axis_tvalid_o),
      .m_axis_tready_i(m_axis_tready_i),
      .m_axis_tdata_o (m_axis_tdata_o),
      .m_axis_tlast_o (m_axis_tlast_o),
      .strobe_o       (strobe_o),
      .lane_o         (lane_o),
      .calib_pulse_o  (calib_pulse_o)
  );

  // EXPECTED STROBES
  reg [63:0] expected[MAX_STROBES];
  reg [19:0] expected_frame[MAX_STROBES];
  integer expected_count = 0;
  integer next_strobe = 0;

  // CHECKS
  integer cycle = 0;
  integer strobes_seen = 0;
  integer strobe_errors = 0;
  integer unknown_errors = 0;
  integer pready_errors = 0;
  integer ports_file;
  integer strobes_file;
  integer fields;
  reg [63:0] value;
  reg [19:0] frame;
  reg [19:0] lanes_due;
  integer frame_cycle = -1;
  integer lane_errors = 0;
  reg [8*512-1:0] prefix;
  reg strobe_due;

  task automatic report(input [8*200-1:0] message);
    $display("FAIL gate_top cycle %0d: %0s", cycle, message);
  endtask

  initial begin
    if (!$value$plusargs("gate_files=%s", prefix)) begin
      $display("FAIL gate_top: no +gate_files=<prefix>");
      $finish;
    end
    ports_file   = $fopen({prefix, ".ports"}, "r");
    strobes_file = $fopen({prefix, ".strobes"}, "r");
    if (ports_file == 0 || strobes_file == 0) begin
      $display("FAIL gate_top: no port trace or strobe list at %0s", prefix);
      $finish;
    end
    while ($fscanf(
        strobes_file, "%d %h\n", value, frame
    ) == 2) begin
      expected[expected_count] = value;
      expected_frame[expected_count] = frame;
      expected_count = expected_count + 1;
    end
    $fclose(strobes_file);
    if (expected_count == 0) begin
      $display("FAIL gate_top: empty strobe list");
      $finish;
    end

    // One trace line per cycle: inputs apply in the low phase, outputs are sampled before the rising edge.
    while (!$feof(
        ports_file
    )) begin
      fields = $fscanf(
          ports_file,
          "%h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h\n",
          rst_ni,
          run_start_i,
          link_valid_i,
          link_ctrl_i,
          link_word[0],
          link_word[1],
          link_word[2],
          link_word[3],
          link_word[4],
          link_word[5],
          link_word[6],
          link_word[7],
          link_word[8],
          link_word[9],
          link_word[10],
          link_word[11],
          link_word[12],
          link_word[13],
          link_word[14],
          link_word[15],
          choke_i,
          error_i,
          spill_start_i,
          spill_stop_i,
          eb_release_i,
          psel_i,
          penable_i,
          pwrite_i,
          paddr_i,
          pwdata_i,
          pstrb_i,
          m_axis_tready_i,
          pready_traced
      );
      if (fields == -1) break;
      if (fields != 33) begin
        report("unparsed trace line");
        unknown_errors = unknown_errors + 1;
        break;
      end
      #(HALF_PERIOD - 0.01);

      // Control outputs are known from the cycle after the first one in reset.
      if (cycle > 0 && ^{strobe_o, lane_o, calib_pulse_o, pready_o, pslverr_o, m_axis_tvalid_o} === 1'bx) begin
        if (unknown_errors < 10)
          $display(
              "FAIL gate_top cycle %0d: unknown control output, strobe %b lanes %b calibration %b pready %b pslverr %b tvalid %b",
              cycle,
              strobe_o,
              lane_o,
              calib_pulse_o,
              pready_o,
              pslverr_o,
              m_axis_tvalid_o
          );
        unknown_errors = unknown_errors + 1;
      end

      // The trace stays in step with the bench's APB master only if PREADY comes in the same cycles.
      if (psel_i && penable_i && pready_o !== pready_traced) begin
        if (pready_errors < 10) report("PREADY not in the cycle of the traced transfer");
        pready_errors = pready_errors + 1;
      end

      strobe_due = next_strobe < expected_count && expected[next_strobe] == cycle;
      if (strobe_o !== strobe_due) begin
        if (strobe_errors < 10)
          $display(
              "FAIL gate_top cycle %0d: strobe_o %b, the model %0s",
              cycle,
              strobe_o,
              strobe_due ? "reserves this slot" : "has no slot here"
          );
        strobe_errors = strobe_errors + 1;
      end
      if (strobe_o === 1'b1) strobes_seen = strobes_seen + 1;

      // The lane frame of the model goes out four bits a cycle from the strobe cycle on.
      if (strobe_due) begin
        lanes_due   = expected_frame[next_strobe];
        frame_cycle = 0;
      end
      if (cycle > 0 && lane_o !== (frame_cycle >= 0 ? lanes_due[3:0] : 4'd0)) begin
        if (lane_errors < 10)
          $display(
              "FAIL gate_top cycle %0d: lanes %b, the model %b",
              cycle,
              lane_o,
              frame_cycle >= 0 ? lanes_due[3:0] : 4'd0
          );
        lane_errors = lane_errors + 1;
      end
      if (frame_cycle >= 0) begin
        lanes_due   = lanes_due >> 4;
        frame_cycle = frame_cycle == 4 ? -1 : frame_cycle + 1;
      end
      if (strobe_due) next_strobe = next_strobe + 1;

      if (cycle % 1000 == 0) begin
        $display("gate_top cycle %0d", cycle);
        $fflush;
      end
      #0.01 clk_i = 1'b1;
      #HALF_PERIOD clk_i = 1'b0;
      cycle = cycle + 1;
    end
    $fclose(ports_file);

    if (next_strobe != expected_count) begin
      $display("FAIL gate_top: trace ends before %0d of the model's strobes",
               expected_count - next_strobe);
      strobe_errors = strobe_errors + 1;
    end
    if (strobe_errors == 0 && lane_errors == 0 && unknown_errors == 0 && pready_errors == 0)
      $display(
          "PASS gate_top: %0d cycles, %0d strobes at T + L and their lane frames as the model, no other strobe, control outputs known",
          cycle,
          strobes_seen
      );
    else
      $display(
          "FAIL gate_top: %0d cycles, %0d strobe mismatches, %0d lane mismatches, %0d unknown control samples, %0d PREADY mismatches",
          cycle,
          strobe_errors,
          lane_errors,
          unknown_errors,
          pready_errors
      );
    $finish;
  end

endmodule
