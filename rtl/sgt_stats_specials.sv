// Special trigger counters by kind and type code, with their read select.
module sgt_stats_specials
  import sgt_ctrl_pkg::*;
#(
    localparam int unsigned SPECIAL_KINDS = 4,
    localparam int unsigned TYPE_W        = $clog2(NUM_TYPE_CODES)
) (
    input  logic                      clk_i,
    input  logic                      rst_ni,
    input  logic                      latch_decided_i,
    input  logic [NUM_TYPE_CODES-1:0] special_event_i[SPECIAL_KINDS],
    // read select
    input  logic [               1:0] read_kind_i,
    input  logic [        TYPE_W-1:0] read_type_i,
    output logic [              31:0] read_live_o,
    output logic [              31:0] read_bank_o
);

  typedef logic [31:0] counter_t;

  counter_t special_live[SPECIAL_KINDS][NUM_TYPE_CODES];
  counter_t special_bank[SPECIAL_KINDS][NUM_TYPE_CODES];

  // COUNTERS
  for (genvar k = 0; k < SPECIAL_KINDS; k++) begin : g_special_kind
    for (genvar t = 0; t < NUM_TYPE_CODES; t++) begin : g_special_type
      sgt_stats_counter #(
          .BANK_STEPS(1'b0)
      ) u_counter (
          .clk_i       (clk_i),
          .rst_ni      (rst_ni),
          .latch_i     (latch_decided_i),
          .live_step_i (special_event_i[k][t]),
          .bank_step_i (1'b0),
          .flush_i     (1'b0),
          .flush_step_i(1'b0),
          .live_o      (special_live[k][t]),
          .bank_o      (special_bank[k][t])
      );
    end
  end

  // READ SELECT
  assign read_live_o = special_live[read_kind_i][read_type_i];
  assign read_bank_o = special_bank[read_kind_i][read_type_i];

endmodule
