// Record assembler: writes header beats and copies in-window primitives into the record buffer.
module sgt_record_assembler
  import sgt_pkg::*;
  import sgt_record_pkg::*;
#(
    parameter int unsigned NUM_SOURCES = 16
) (
    input  logic                                    clk_i,
    input  logic                                    rst_ni,
    input  logic                                    run_start_i,
    input  record_number_t                          log_assembler_restart_number_i,
    // capture queue head
    input  logic                                    capture_assembler_valid_i,
    input  capture_entry_t                          capture_assembler_entry_i,
    output logic                                    assembler_capture_pop_o,
    // source FIFO capture read ports
    output logic           [ NUM_SOURCES-1:0]       record_fifo_req_o,
    output fifo_seq_t                               record_fifo_seq_o             [NUM_SOURCES],
    input  logic           [ NUM_SOURCES-1:0]       fifo_record_gnt_i,
    input  logic           [ NUM_SOURCES-1:0]       fifo_record_valid_i,
    input  prim_t                                   fifo_record_prim_i            [NUM_SOURCES],
    // record buffer write port
    output logic                                    assembler_buffer_write_o,
    output logic           [RECORD_ROW_W-1:0]       assembler_buffer_row_o,
    output logic           [             1:0]       assembler_buffer_enable_o,
    output logic           [             1:0][63:0] assembler_buffer_data_o,
    input  logic                                    buffer_assembler_grant_i,
    // copy progress
    output record_number_t                          assembler_done_number_o,
    output logic                                    record_merge_resolve_o,
    output pin_tag_t                                record_merge_resolve_tag_o
);

  localparam int unsigned RING_DEPTH = 8;
  localparam int unsigned RING_PTR_W = 3;
  localparam int unsigned QUIET_W = 4;
  // Capture returns granted before a run start may still arrive, so no new request is made until
  // they are over. The source FIFO read latency must stay below this many cycles.
  localparam logic [QUIET_W-1:0] QUIET_CYCLES = '1;

  typedef enum logic [1:0] {
    PHASE_BEAT1,
    PHASE_BEAT2,
    PHASE_BEAT3,
    PHASE_PRIMS
  } phase_e;

  typedef struct packed {
    logic [63:0] data;
    logic [RECORD_ADDR_W-1:0] addr;
    logic [SOURCE_W-1:0] source;
    logic waiting;  // source FIFO data not yet returned
    logic last;  // final beat of its record
    pin_tag_t tag;
    record_number_t number;
  } slot_t;

  function automatic logic [SOURCE_W-1:0] lowest_source(logic [NUM_SOURCES-1:0] mask);
    logic [SOURCE_W-1:0] index;
    index = '0;
    for (int s = NUM_SOURCES - 1; s >= 0; s--) begin
      if (mask[s]) begin
        index = SOURCE_W'(s);
      end
    end
    return index;
  endfunction

  function automatic logic [RING_DEPTH-1:0] first_from(logic [RING_DEPTH-1:0] mask,
                                                       logic [RING_PTR_W-1:0] start);
    logic [RING_DEPTH-1:0] onehot;
    logic found;
    logic [RING_PTR_W-1:0] index;
    onehot = '0;
    found  = 1'b0;
    for (int k = 0; k < RING_DEPTH; k++) begin
      index = start + RING_PTR_W'(k);
      if (!found && mask[index]) begin
        onehot[index] = 1'b1;
        found = 1'b1;
      end
    end
    return onehot;
  endfunction

  // WORKING RECORD
  logic                                     active_q;
  phase_e                                   phase_q;
  /* verilator lint_off UNUSEDSIGNAL */  // the address is taken straight from the queue at load
  capture_entry_t                           work_q;
  /* verilator lint_on UNUSEDSIGNAL */
  logic           [RECORD_ADDR_W-1:0]       beat_addr_q;
  logic           [     SOURCE_W-1:0]       source_q;
  fifo_seq_t                                seq_q;
  logic           [      COUNT_W-1:0]       left_q;
  logic           [  NUM_SOURCES-1:0]       sources_left_q;
  logic           [      QUIET_W-1:0]       quiet_q;

  // RING AND WRITE COMBINING
  slot_t                                    slot_q            [RING_DEPTH];
  logic           [   RING_DEPTH-1:0]       slot_valid_q;
  logic           [   RING_PTR_W-1:0]       head_q;
  logic           [   RING_PTR_W-1:0]       tail_q;
  logic           [     RING_PTR_W:0]       ring_count_q;
  logic                                     wreg_valid_q;
  logic           [ RECORD_ROW_W-1:0]       wreg_row_q;
  logic           [              1:0]       wreg_enable_q;
  logic           [              1:0][63:0] wreg_data_q;
  logic                                     wreg_sealed_q;
  pin_tag_t                                 wreg_tag_q;
  record_number_t                           wreg_number_q;
  record_number_t                           done_q;
  logic                                     resolve_q;
  pin_tag_t                                 resolve_tag_q;

  logic           [  NUM_SOURCES-1:0]       sources_nonzero;
  logic           [     SOURCE_W-1:0]       first_source;
  logic           [     SOURCE_W-1:0]       next_source;
  logic                                     ring_space;
  logic                                     header_issue;
  logic                                     prim_request;
  logic                                     prim_grant;
  logic                                     allocate;
  logic                                     finish;
  logic                                     finish_header;
  logic                                     finish_prims;
  logic                                     load;
  logic                                     load_idle;
  logic                                     load_granted;
  logic           [RECORD_ADDR_W-1:0]       beat_addr_idle;
  logic           [RECORD_ADDR_W-1:0]       beat_addr_granted;
  slot_t                                    new_slot;
  logic           [             63:0]       beat3;
  logic           [   RING_DEPTH-1:0]       fill;
  logic           [             63:0]       fill_data         [RING_DEPTH];
  /* verilator lint_off UNUSEDSIGNAL */  // the source only steers capture returns
  slot_t                                    head_slot;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                                     head_ready;
  logic                                     flush_want;
  logic                                     flush_go;
  logic                                     combine;
  logic                                     wreg_load;
  logic                                     drain;

  // ISSUE
  always_comb begin
    sources_nonzero = '0;
    beat3 = '0;
    for (int s = 0; s < NUM_SOURCES; s++) begin
      sources_nonzero[s] = work_q.ranges[s].count != '0;
      beat3[COUNT_W*s+:COUNT_W] = work_q.ranges[s].count;
    end
  end

  assign first_source = lowest_source(sources_nonzero);
  assign next_source = lowest_source(sources_left_q);
  assign ring_space = ring_count_q != (RING_PTR_W + 1)'(RING_DEPTH);
  assign header_issue = active_q && (phase_q != PHASE_PRIMS) && ring_space && !run_start_i;
  assign prim_request = active_q && (phase_q == PHASE_PRIMS) && ring_space && (quiet_q == '0) &&
      !run_start_i;
  assign prim_grant = |(fifo_record_gnt_i & record_fifo_req_o);
  assign allocate = header_issue || prim_grant;

  // LOAD AND BEAT ADDRESS
  // The FIFO grant arrives late, so the load and the next beat address are formed for both of its
  // values from registers, and the grant only selects between them.
  assign finish_header = header_issue && (phase_q == PHASE_BEAT3) && (sources_nonzero == '0);
  assign finish_prims = prim_request && (left_q == COUNT_W'(1)) && (sources_left_q == '0);
  assign finish = finish_header || (prim_grant && finish_prims);

  assign load_idle = (!active_q || finish_header) && capture_assembler_valid_i && !run_start_i;
  assign load_granted = load_idle || (finish_prims && capture_assembler_valid_i);
  assign load = prim_grant ? load_granted : load_idle;
  assign assembler_capture_pop_o = load;

  always_comb begin
    if (load_idle) begin
      beat_addr_idle = capture_assembler_entry_i.addr + 1'b1;
    end else if (header_issue) begin
      beat_addr_idle = beat_addr_q + 1'b1;
    end else begin
      beat_addr_idle = beat_addr_q;
    end
    if (load_granted) begin
      beat_addr_granted = capture_assembler_entry_i.addr + 1'b1;
    end else begin
      beat_addr_granted = beat_addr_q + 1'b1;
    end
  end

  always_comb begin
    for (int s = 0; s < NUM_SOURCES; s++) begin
      record_fifo_req_o[s] = prim_request && (source_q == SOURCE_W'(s));
      record_fifo_seq_o[s] = seq_q;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      active_q <= 1'b0;
      phase_q <= PHASE_BEAT1;
      beat_addr_q <= '0;
      source_q <= '0;
      seq_q <= '0;
      left_q <= '0;
      sources_left_q <= '0;
      quiet_q <= '0;
    end else if (run_start_i) begin
      active_q <= 1'b0;
      phase_q  <= PHASE_BEAT1;
      quiet_q  <= QUIET_CYCLES;
    end else begin
      if (quiet_q != '0) begin
        quiet_q <= quiet_q - 1'b1;
      end

      beat_addr_q <= prim_grant ? beat_addr_granted : beat_addr_idle;

      if (header_issue) begin
        case (phase_q)
          PHASE_BEAT1: phase_q <= PHASE_BEAT2;
          PHASE_BEAT2: phase_q <= PHASE_BEAT3;
          default: begin
            phase_q <= PHASE_PRIMS;
            source_q <= first_source;
            seq_q <= work_q.ranges[first_source].first;
            left_q <= work_q.ranges[first_source].count;
            sources_left_q <= sources_nonzero & ~(NUM_SOURCES'(1) << first_source);
          end
        endcase
      end

      if (prim_grant) begin
        if (left_q == COUNT_W'(1)) begin
          source_q <= next_source;
          seq_q <= work_q.ranges[next_source].first;
          left_q <= work_q.ranges[next_source].count;
          sources_left_q <= sources_left_q & ~(NUM_SOURCES'(1) << next_source);
        end else begin
          seq_q  <= seq_q + 1'b1;
          left_q <= left_q - 1'b1;
        end
      end

      if (finish || !active_q) begin
        active_q <= load;
        phase_q  <= PHASE_BEAT1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (load) begin
      work_q <= capture_assembler_entry_i;
    end
  end

  // RING ALLOCATION
  always_comb begin
    new_slot.addr = beat_addr_q;
    new_slot.source = source_q;
    new_slot.waiting = prim_grant;
    new_slot.last = finish;
    new_slot.tag = work_q.tag;
    new_slot.number = work_q.number;
    case (phase_q)
      PHASE_BEAT1: new_slot.data = work_q.beat1;
      PHASE_BEAT2: new_slot.data = work_q.beat2;
      PHASE_BEAT3: new_slot.data = beat3;
      default: new_slot.data = '0;
    endcase
  end

  // CAPTURE RETURNS
  // Each source returns in grant order, so its data belongs to its oldest waiting slot.
  always_comb begin
    logic [RING_DEPTH-1:0] waiting_mask;
    logic [RING_DEPTH-1:0] onehot;
    fill = '0;
    for (int i = 0; i < RING_DEPTH; i++) begin
      fill_data[i] = '0;
    end
    for (int s = 0; s < NUM_SOURCES; s++) begin
      for (int i = 0; i < RING_DEPTH; i++) begin
        waiting_mask[i] = slot_valid_q[i] && slot_q[i].waiting &&
            (slot_q[i].source == SOURCE_W'(s));
      end
      onehot = first_from(waiting_mask, head_q);
      for (int i = 0; i < RING_DEPTH; i++) begin
        if (fifo_record_valid_i[s] && onehot[i]) begin
          fill[i] = 1'b1;
          fill_data[i] = fifo_record_prim_i[s];
        end
      end
    end
  end

  // WRITE COMBINING
  // A row is written when both beats are in, when its record ends, or when the next beat moves on.
  assign head_slot = slot_q[head_q];
  assign head_ready = slot_valid_q[head_q] && !head_slot.waiting;
  assign flush_want = wreg_valid_q && ((&wreg_enable_q) || wreg_sealed_q ||
      (head_ready && (head_slot.addr[RECORD_ADDR_W-1:1] != wreg_row_q)));
  assign flush_go = flush_want && buffer_assembler_grant_i && !run_start_i;
  assign combine = head_ready && wreg_valid_q && !flush_want;
  assign wreg_load = head_ready && (!wreg_valid_q || flush_go);
  assign drain = (combine || wreg_load) && !run_start_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      slot_valid_q <= '0;
      head_q <= '0;
      tail_q <= '0;
      ring_count_q <= '0;
    end else if (run_start_i) begin
      slot_valid_q <= '0;
      head_q <= '0;
      tail_q <= '0;
      ring_count_q <= '0;
    end else begin
      if (allocate) begin
        slot_valid_q[tail_q] <= 1'b1;
        tail_q <= tail_q + 1'b1;
      end
      if (drain) begin
        slot_valid_q[head_q] <= 1'b0;
        head_q <= head_q + 1'b1;
      end
      ring_count_q <= ring_count_q + (RING_PTR_W + 1)'(allocate) - (RING_PTR_W + 1)'(drain);
    end
  end

  // The free tail slot takes the new slot in every cycle, so that the late grant does not reach
  // the enables of the whole slot. A slot that is not valid is never read.
  always_ff @(posedge clk_i) begin
    for (int i = 0; i < RING_DEPTH; i++) begin
      if (!slot_valid_q[i] && (tail_q == RING_PTR_W'(i))) begin
        slot_q[i] <= new_slot;
      end else if (fill[i]) begin
        slot_q[i].data <= fill_data[i];
        slot_q[i].waiting <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wreg_valid_q  <= 1'b0;
      wreg_enable_q <= '0;
      wreg_sealed_q <= 1'b0;
    end else if (run_start_i) begin
      wreg_valid_q  <= 1'b0;
      wreg_enable_q <= '0;
      wreg_sealed_q <= 1'b0;
    end else if (wreg_load) begin
      wreg_valid_q  <= 1'b1;
      wreg_enable_q <= head_slot.addr[0] ? 2'b10 : 2'b01;
      wreg_sealed_q <= head_slot.last;
    end else if (combine) begin
      wreg_enable_q[head_slot.addr[0]] <= 1'b1;
      wreg_sealed_q <= head_slot.last;
    end else if (flush_go) begin
      wreg_valid_q  <= 1'b0;
      wreg_enable_q <= '0;
      wreg_sealed_q <= 1'b0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (wreg_load) begin
      wreg_row_q <= head_slot.addr[RECORD_ADDR_W-1:1];
      wreg_tag_q <= head_slot.tag;
      wreg_number_q <= head_slot.number;
    end
    if (wreg_load || combine) begin
      wreg_data_q[head_slot.addr[0]] <= head_slot.data;
    end
  end

  assign assembler_buffer_write_o = flush_want && !run_start_i;
  assign assembler_buffer_row_o = wreg_row_q;
  assign assembler_buffer_enable_o = wreg_enable_q;
  assign assembler_buffer_data_o = wreg_data_q;

  // COPY DONE
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      done_q <= '0;
      resolve_q <= 1'b0;
      resolve_tag_q <= '0;
    end else if (run_start_i) begin
      done_q <= log_assembler_restart_number_i;
      resolve_q <= 1'b0;
    end else begin
      resolve_q <= flush_go && wreg_sealed_q;
      if (flush_go && wreg_sealed_q) begin
        done_q <= wreg_number_q + 1'b1;
        resolve_tag_q <= wreg_tag_q;
      end
    end
  end

  assign assembler_done_number_o = done_q;
  assign record_merge_resolve_o = resolve_q;
  assign record_merge_resolve_tag_o = resolve_tag_q;

endmodule
