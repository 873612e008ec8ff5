// Pending queue of reserved triggers: two single-port macros behind a head prefetch.
module sgt_sched_pending
  import sgt_pkg::*;
#(
    parameter  int unsigned DEPTH        = PENDING_DEPTH,
    localparam int unsigned QUEUE_ADDR_W = $clog2(DEPTH)
) (
    input  logic     clk_i,
    input  logic     rst_ni,
    input  logic     flush_i,
    input  logic     push_i,
    input  pending_t push_entry_i,
    input  logic     pop_i,
    output logic     full_o,
    output logic     empty_o,
    output logic     several_o,
    output logic     head_valid_o,
    output pending_t head_o
);

  localparam int unsigned NUM_BANKS = 2;
  localparam int unsigned BANK_DEPTH = DEPTH / NUM_BANKS;
  localparam int unsigned ROW_W = QUEUE_ADDR_W - 1;
  localparam int unsigned PENDING_W = $bits(pending_t);
  localparam int unsigned PREFETCH_DEPTH = 4;
  localparam int unsigned PREFETCH_COUNT_W = $clog2(PREFETCH_DEPTH + 1);

  typedef logic [QUEUE_ADDR_W:0] pending_count_t;
  typedef logic [QUEUE_ADDR_W-1:0] pending_ptr_t;
  typedef logic [PREFETCH_COUNT_W-1:0] prefetch_count_t;

  pending_count_t                  queue_count_q;
  pending_count_t                  stored_count_q;  // in SRAM, not yet requested
  pending_ptr_t                    write_ptr_q;
  pending_ptr_t                    read_ptr_q;

  logic                            push_valid_q;
  pending_t                        push_entry_q;

  logic                            read_valid_s1;
  logic                            read_valid_s2;
  logic                            read_bank_s1;
  logic                            read_bank_s2;

  pending_t                        prefetch_q                                    [PREFETCH_DEPTH];
  prefetch_count_t                 prefetch_count_q;

  logic                            bypass;
  logic                            write;
  logic                            write_bank;
  logic                            read_room;
  logic                            read;
  logic                            insert;
  pending_t                        insert_entry;
  prefetch_count_t                 insert_index;
  prefetch_count_t                 in_flight;

  logic            [NUM_BANKS-1:0] bank_req;
  logic            [NUM_BANKS-1:0] bank_we;
  logic            [    ROW_W-1:0] bank_addr                                     [     NUM_BANKS];
  logic            [PENDING_W-1:0] bank_rdata                                    [     NUM_BANKS];

  // OCCUPANCY
  assign full_o = queue_count_q == pending_count_t'(DEPTH);
  assign empty_o = queue_count_q == '0;
  assign several_o = queue_count_q > pending_count_t'(1);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      queue_count_q <= '0;
    end else if (flush_i) begin
      queue_count_q <= '0;
    end else if (push_i != pop_i) begin
      queue_count_q <= push_i ? queue_count_q + 1'b1 : queue_count_q - 1'b1;
    end
  end

  // PUSH REGISTER
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      push_valid_q <= 1'b0;
    end else begin
      push_valid_q <= push_i && !flush_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (push_i) begin
      push_entry_q <= push_entry_i;
    end
  end

  // ROUTING
  // A push goes straight to the prefetch only while nothing older sits in the SRAM or is being
  // read back, which keeps the queue in slot order. A write takes its bank and defers a read of the
  // same bank by one cycle; the next push then goes to the other bank.
  assign in_flight = prefetch_count_t'(read_valid_s1) + prefetch_count_t'(read_valid_s2);
  assign bypass = push_valid_q && stored_count_q == '0 && in_flight == '0 &&
      prefetch_count_q < prefetch_count_t'(PREFETCH_DEPTH);
  assign write = push_valid_q && !bypass;
  assign write_bank = write_ptr_q[0];
  assign read_room = prefetch_count_q + in_flight < prefetch_count_t'(PREFETCH_DEPTH);
  assign read = stored_count_q != '0 && read_room && !(write && write_bank == read_ptr_q[0]);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      write_ptr_q <= '0;
      read_ptr_q <= '0;
      stored_count_q <= '0;
    end else if (flush_i) begin
      write_ptr_q <= '0;
      read_ptr_q <= '0;
      stored_count_q <= '0;
    end else begin
      if (write) begin
        write_ptr_q <= write_ptr_q + 1'b1;
      end
      if (read) begin
        read_ptr_q <= read_ptr_q + 1'b1;
      end
      if (write != read) begin
        stored_count_q <= write ? stored_count_q + 1'b1 : stored_count_q - 1'b1;
      end
    end
  end

  // MACROS
  for (genvar bank = 0; bank < NUM_BANKS; bank++) begin : g_bank
    assign bank_we[bank] = write && write_bank == 1'(bank);
    assign bank_req[bank] = bank_we[bank] || (read && read_ptr_q[0] == 1'(bank));
    assign bank_addr[bank] = bank_we[bank] ? write_ptr_q[QUEUE_ADDR_W-1:1] :
        read_ptr_q[QUEUE_ADDR_W-1:1];

    sgt_sram_1p #(
        .DEPTH(BANK_DEPTH),
        .WIDTH(PENDING_W)
    ) u_sram (
        .clk_i  (clk_i),
        .req_i  (bank_req[bank]),
        .we_i   (bank_we[bank]),
        .addr_i (bank_addr[bank]),
        .wdata_i(push_entry_q),
        .rdata_o(bank_rdata[bank])
    );
  end

  // READ PIPELINE
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_valid_s1 <= 1'b0;
      read_valid_s2 <= 1'b0;
      read_bank_s1  <= 1'b0;
      read_bank_s2  <= 1'b0;
    end else begin
      read_valid_s1 <= read && !flush_i;
      read_valid_s2 <= read_valid_s1 && !flush_i;
      read_bank_s1  <= read_ptr_q[0];
      read_bank_s2  <= read_bank_s1;
    end
  end

  // HEAD PREFETCH
  assign insert = bypass || read_valid_s2;
  assign insert_entry = bypass ? push_entry_q : bank_rdata[read_bank_s2];
  assign insert_index = prefetch_count_q - prefetch_count_t'(pop_i);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      prefetch_count_q <= '0;
    end else if (flush_i) begin
      prefetch_count_q <= '0;
    end else if (insert != pop_i) begin
      prefetch_count_q <= insert ? prefetch_count_q + 1'b1 : prefetch_count_q - 1'b1;
    end
  end

  for (genvar slot = 0; slot < PREFETCH_DEPTH; slot++) begin : g_prefetch
    logic     load;
    pending_t load_entry;

    if (slot == PREFETCH_DEPTH - 1) begin : g_last
      assign load = insert && insert_index == prefetch_count_t'(slot);
      assign load_entry = insert_entry;
    end else begin : g_inner
      assign load = (insert && insert_index == prefetch_count_t'(slot)) || pop_i;
      assign load_entry = insert && insert_index == prefetch_count_t'(slot) ? insert_entry :
          prefetch_q[slot+1];
    end

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        prefetch_q[slot] <= '0;
      end else if (load) begin
        prefetch_q[slot] <= load_entry;
      end
    end
  end

  assign head_valid_o = prefetch_count_q != '0;
  assign head_o = prefetch_q[0];

endmodule
