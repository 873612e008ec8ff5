// Record buffer: two banks of 128-bit rows in eight 1024x64 macros, one write and one read port.
module sgt_record_buffer
  import sgt_pkg::*;
  import sgt_record_pkg::*;
(
    input  logic                          clk_i,
    input  logic                          rst_ni,
    // write port, one row with a beat enable per half
    input  logic                          assembler_buffer_write_i,
    input  logic [RECORD_ROW_W-1:0]       assembler_buffer_row_i,
    input  logic [             1:0]       assembler_buffer_enable_i,
    input  logic [             1:0][63:0] assembler_buffer_data_i,
    output logic                          buffer_assembler_grant_o,
    // read port, data RECORD_READ_LATENCY cycles after the grant
    input  logic                          output_buffer_read_i,
    input  logic [RECORD_ROW_W-1:0]       output_buffer_row_i,
    output logic                          buffer_output_grant_o,
    output logic [             1:0][63:0] buffer_output_data_o
);

  localparam int unsigned NUM_BANKS = 2;
  localparam int unsigned NUM_SEGMENTS = 2;
  localparam int unsigned NUM_MACROS = NUM_BANKS * NUM_SEGMENTS * 2;

  // Row bit 0 picks the bank, the top row bit the macro pair inside it.
  function automatic logic [1:0] row_place(logic [RECORD_ROW_W-1:0] row);
    return {row[RECORD_ROW_W-1], row[0]};
  endfunction

  logic                                 write_bank;
  logic                                 read_bank;
  logic                                 conflict;
  logic                                 write_first_q;
  logic                                 write_go;
  logic                                 read_go;
  logic [                    1:0]       write_place;
  logic [                    1:0]       read_place;
  logic [RECORD_MACRO_ADDR_W-1:0]       write_addr;
  logic [RECORD_MACRO_ADDR_W-1:0]       read_addr;
  logic [         NUM_MACROS-1:0]       macro_req;
  logic [         NUM_MACROS-1:0]       macro_we;
  logic [RECORD_MACRO_ADDR_W-1:0]       macro_addr    [NUM_MACROS];
  logic [                   63:0]       macro_wdata   [NUM_MACROS];
  logic [                   63:0]       macro_rdata   [NUM_MACROS];
  logic [                    1:0]       read_place_s1;
  logic [                    1:0]       read_place_s2;
  logic [                    1:0][63:0] read_data_s3;

  // ARBITRATION
  // The winner of a bank conflict alternates, so neither port waits more than one cycle.
  assign write_bank = assembler_buffer_row_i[0];
  assign read_bank = output_buffer_row_i[0];
  assign conflict = assembler_buffer_write_i && output_buffer_read_i && (write_bank == read_bank);
  assign write_go = assembler_buffer_write_i && (!conflict || write_first_q);
  assign read_go = output_buffer_read_i && (!conflict || !write_first_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      write_first_q <= 1'b0;
    end else if (conflict) begin
      write_first_q <= !write_first_q;
    end
  end

  assign buffer_assembler_grant_o = write_go;
  assign buffer_output_grant_o = read_go;

  // MACROS
  assign write_place = row_place(assembler_buffer_row_i);
  assign read_place = row_place(output_buffer_row_i);
  assign write_addr = assembler_buffer_row_i[RECORD_ROW_W-2:1];
  assign read_addr = output_buffer_row_i[RECORD_ROW_W-2:1];

  always_comb begin
    for (int m = 0; m < NUM_MACROS; m++) begin
      macro_we[m] = write_go && (write_place == 2'(m / 2)) && assembler_buffer_enable_i[m%2];
      macro_req[m] = macro_we[m] || (read_go && (read_place == 2'(m / 2)));
      macro_addr[m] = macro_we[m] ? write_addr : read_addr;
      macro_wdata[m] = assembler_buffer_data_i[m%2];
    end
  end

  for (genvar m = 0; m < NUM_MACROS; m++) begin : g_macro
    sgt_sram_1p #(
        .DEPTH(RECORD_MACRO_DEPTH),
        .WIDTH(64)
    ) u_sram (
        .clk_i  (clk_i),
        .req_i  (macro_req[m]),
        .we_i   (macro_we[m]),
        .addr_i (macro_addr[m]),
        .wdata_i(macro_wdata[m]),
        .rdata_o(macro_rdata[m])
    );
  end

  // READ DATA
  always_ff @(posedge clk_i) begin
    read_place_s1   <= read_place;
    read_place_s2   <= read_place_s1;
    read_data_s3[0] <= macro_rdata[{read_place_s2, 1'b0}];
    read_data_s3[1] <= macro_rdata[{read_place_s2, 1'b1}];
  end

  assign buffer_output_data_o = read_data_s3;

endmodule
