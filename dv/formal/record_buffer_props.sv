// Proof wrapper of the record buffer at full size with the behavioural SRAM model.
module record_buffer_props
  import sgt_pkg::*;
  import sgt_record_pkg::*;
(
    input logic                          clk_i,
    input logic                          rst_ni,
    input logic                          write_i,
    input logic [RECORD_ROW_W-1:0]       write_row_i,
    input logic [             1:0]       write_enable_i,
    input logic [             1:0][63:0] write_data_i,
    input logic                          read_i,
    input logic [RECORD_ROW_W-1:0]       read_row_i
);

  logic write_grant;
  logic read_grant;
  logic [1:0][63:0] read_data;

  sgt_record_buffer u_buffer (
      .clk_i                    (clk_i),
      .rst_ni                   (rst_ni),
      .assembler_buffer_write_i (write_i),
      .assembler_buffer_row_i   (write_row_i),
      .assembler_buffer_enable_i(write_enable_i),
      .assembler_buffer_data_i  (write_data_i),
      .buffer_assembler_grant_o (write_grant),
      .output_buffer_read_i     (read_i),
      .output_buffer_row_i      (read_row_i),
      .buffer_output_grant_o    (read_grant),
      .buffer_output_data_o     (read_data)
  );

  // RESET AND HISTORY
  logic init_q = 1'b1;

  always_ff @(posedge clk_i) begin
    init_q <= 1'b0;
  end

  logic write_wait_q;
  logic read_wait_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      write_wait_q <= 1'b0;
      read_wait_q  <= 1'b0;
    end else begin
      write_wait_q <= write_i && !write_grant;
      read_wait_q  <= read_i && !read_grant;
    end
  end

  // ENVIRONMENT
  // Requests, rows, enables and data are free.
  assume property (@(posedge clk_i) rst_ni == !init_q);

  // ARBITRATION
  // A port that asks again after a refusal is granted, so it waits at most one cycle. A grant needs
  // a request, and the two grants of a cycle go to different banks.
  always_comb assert (!rst_ni || !write_wait_q || !write_i || write_grant);
  always_comb assert (!rst_ni || !read_wait_q || !read_i || read_grant);
  always_comb assert (!rst_ni || !(write_grant && read_grant) || write_row_i[0] != read_row_i[0]);
  always_comb assert (!rst_ni || !write_grant || write_i);
  always_comb assert (!rst_ni || !read_grant || read_i);

  // No macro takes a read and a write in one cycle, and a macro only writes its enabled half.
  for (genvar m = 0; m < 8; m++) begin : g_macro
    logic read_here;
    logic write_here;

    assign read_here = read_grant && {read_row_i[RECORD_ROW_W-1], read_row_i[0]} == 2'(m / 2);
    assign write_here = write_grant && {write_row_i[RECORD_ROW_W-1], write_row_i[0]} == 2'(m / 2)
        && write_enable_i[m%2];

    always_comb assert (!rst_ni || !(read_here && write_here));
    always_comb assert (!rst_ni || u_buffer.macro_we[m] == write_here);
    always_comb assert (!rst_ni || u_buffer.macro_req[m] == (write_here || read_here));
  end

  // WATCHED ROW
  // A read of the watched row returns, three cycles after its grant, the halves last written to it.
  logic [RECORD_ROW_W-1:0] watch;  // any row, held from the initial state
  logic [1:0] known_q;
  logic [1:0][63:0] stored_q;
  logic [3:1] watch_read_q;
  logic [1:0] known_s[4];
  logic [1:0][63:0] stored_s[4];

  always_ff @(posedge clk_i) begin
    watch <= watch;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      known_q <= '0;
      stored_q <= '0;
      watch_read_q <= '0;
    end else begin
      watch_read_q <= {watch_read_q[2:1], read_grant && read_row_i == watch};
      for (int h = 0; h < 2; h++) begin
        if (write_grant && write_row_i == watch && write_enable_i[h]) begin
          known_q[h]  <= 1'b1;
          stored_q[h] <= write_data_i[h];
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    known_s[1]  <= known_q;
    stored_s[1] <= stored_q;
    for (int k = 2; k <= 3; k++) begin
      known_s[k]  <= known_s[k-1];
      stored_s[k] <= stored_s[k-1];
    end
  end

  for (genvar h = 0; h < 2; h++) begin : g_half
    always_comb assert (!rst_ni || !watch_read_q[3] || !known_s[3][h]
        || read_data[h] == stored_s[3][h]);
  end

  // INDUCTION HELPERS
  logic [1:0] watch_place;
  logic [RECORD_MACRO_ADDR_W-1:0] watch_addr;

  assign watch_place = {watch[RECORD_ROW_W-1], watch[0]};
  assign watch_addr  = watch[RECORD_ROW_W-2:1];

  always_comb assert (!rst_ni || !watch_read_q[1] || u_buffer.read_place_s1 == watch_place);
  always_comb assert (!rst_ni || !watch_read_q[2] || u_buffer.read_place_s2 == watch_place);

  for (genvar m = 0; m < 8; m++) begin : g_cell
    logic [63:0] word;
    logic [63:0] latch;
    logic [63:0] output_q;

    assign word = u_buffer.g_macro[m].u_sram.u_model.array_q[watch_addr];
    assign latch = u_buffer.g_macro[m].u_sram.u_model.rdata_q;
    assign output_q = u_buffer.g_macro[m].u_sram.rdata_q;

    always_comb assert (!rst_ni || watch_place != 2'(m / 2) || !known_q[m%2]
        || word == stored_q[m%2]);
    always_comb assert (!rst_ni || watch_place != 2'(m / 2) || !watch_read_q[1]
        || !known_s[1][m%2] || latch == stored_s[1][m%2]);
    always_comb assert (!rst_ni || watch_place != 2'(m / 2) || !watch_read_q[2]
        || !known_s[2][m%2] || output_q == stored_s[2][m%2]);
  end

endmodule
