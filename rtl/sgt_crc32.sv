// CRC-32 (reflected 0xEDB88320) advanced over one 32-bit link word.
module sgt_crc32 (
    input  logic [31:0] crc_i,
    input  logic [31:0] data_i,
    output logic [31:0] crc_o
);

  localparam int unsigned CRC_W = 32;
  localparam logic [CRC_W-1:0] POLYNOMIAL = 32'hEDB8_8320;

  // Bit-serial form unrolled to an XOR tree. Data bit 0 goes first, which is byte 0
  // least significant bit first as in zlib.
  always_comb begin
    logic [CRC_W-1:0] state;
    state = crc_i;
    for (int bit_index = 0; bit_index < CRC_W; bit_index++) begin
      state = {1'b0, state[CRC_W-1:1]} ^ ((state[0] ^ data_i[bit_index]) ? POLYNOMIAL : '0);
    end
    crc_o = state;
  end

endmodule
