// Proof wrapper of the record output stage at full size.
module record_output_props
  import sgt_pkg::*;
  import sgt_record_pkg::*;
(
    input logic                                    clk_i,
    input logic                                    rst_ni,
    input logic                                    run_start_i,
    input logic           [ RECORD_ADDR_W:0]       cfg_high_mark_i,
    input logic           [ RECORD_ADDR_W:0]       cfg_low_mark_i,
    input logic                                    sched_record_release_i,
    input logic                                    sched_record_release_dropped_i,
    input logic           [RECORD_LEN_W-1:0]       sched_record_release_len_i,
    input trigger_type_e                           sched_record_release_type_i,
    input logic                                    log_output_valid_i,
    input log_entry_t                              log_output_entry_i,
    input record_number_t                          assembler_output_done_number_i,
    input logic                                    buffer_output_grant_i,
    input logic           [             1:0][63:0] buffer_output_data_i,
    input logic                                    m_axis_tready_i
);

  localparam int unsigned BEAT_FIFO_DEPTH = 8;

  typedef logic [3:0] count_t;

  logic backpressure;
  logic log_pop;
  logic buffer_read;
  logic [RECORD_ROW_W-1:0] buffer_row;
  logic [RECORD_ADDR_W:0] free_len;
  logic tvalid;
  logic [63:0] tdata;
  logic tlast;
  logic record;

  sgt_record_output u_output (
      .clk_i                         (clk_i),
      .rst_ni                        (rst_ni),
      .run_start_i                   (run_start_i),
      .cfg_high_mark_i               (cfg_high_mark_i),
      .cfg_low_mark_i                (cfg_low_mark_i),
      .sched_record_release_i        (sched_record_release_i),
      .sched_record_release_dropped_i(sched_record_release_dropped_i),
      .sched_record_release_len_i    (sched_record_release_len_i),
      .sched_record_release_type_i   (sched_record_release_type_i),
      .record_sched_backpressure_o   (backpressure),
      .log_output_valid_i            (log_output_valid_i),
      .log_output_entry_i            (log_output_entry_i),
      .output_log_pop_o              (log_pop),
      .assembler_output_done_number_i(assembler_output_done_number_i),
      .output_buffer_read_o          (buffer_read),
      .output_buffer_row_o           (buffer_row),
      .buffer_output_grant_i         (buffer_output_grant_i),
      .buffer_output_data_i          (buffer_output_data_i),
      .output_capture_free_len_o     (free_len),
      .m_axis_tvalid_o               (tvalid),
      .m_axis_tready_i               (m_axis_tready_i),
      .m_axis_tdata_o                (tdata),
      .m_axis_tlast_o                (tlast),
      .record_ctrl_record_o          (record)
  );

  // RESET AND HISTORY
  logic init_q = 1'b1;
  logic stall_q;
  logic [63:0] tdata_q;
  logic tlast_q;

  always_ff @(posedge clk_i) begin
    init_q <= 1'b0;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stall_q <= 1'b0;
      tdata_q <= '0;
      tlast_q <= 1'b0;
    end else begin
      stall_q <= tvalid && !m_axis_tready_i;
      tdata_q <= tdata;
      tlast_q <= tlast;
    end
  end

  // ENVIRONMENT
  assume property (@(posedge clk_i) rst_ni == !init_q);

  // STREAM
  // TVALID stays high until TREADY, TDATA and TLAST hold meanwhile, and TVALID is low in reset.
  always_comb assert (!rst_ni || !stall_q || (tvalid && tdata == tdata_q && tlast == tlast_q));
  always_comb assert (rst_ni || !tvalid);

  // BEAT FIFO
  // Beats are issued against credits, so the FIFO is never written beyond its eight entries.
  count_t fifo_count;
  count_t in_flight;
  count_t room;

  assign fifo_count = u_output.fifo_count_q;
  assign room = count_t'(BEAT_FIFO_DEPTH) - fifo_count + count_t'(u_output.fifo_pop);

  always_comb begin
    in_flight = '0;
    for (int k = 1; k <= RECORD_READ_LATENCY; k++) begin
      if (u_output.item_valid_q[k]) begin
        in_flight = in_flight + count_t'(u_output.item_q[k-1].take[0])
            + count_t'(u_output.item_q[k-1].take[1]);
      end
    end
  end

  always_comb assert (!rst_ni || fifo_count <= count_t'(BEAT_FIFO_DEPTH));
  always_comb assert (!rst_ni || count_t'(u_output.push_count) <= room);

  // INDUCTION HELPERS
  always_comb assert (!rst_ni || u_output.reserved_q == fifo_count + in_flight);
  always_comb assert (!rst_ni || u_output.reserved_q <= count_t'(BEAT_FIFO_DEPTH));
  always_comb assert (!rst_ni || fifo_count[2:0]
      == u_output.fifo_write_ptr_q - u_output.fifo_read_ptr_q);

  logic issue;

  assign issue = u_output.immediate_issue || u_output.read_issue;

`ifdef PROOF_ORDER
  // RECORD ORDER
  // Each log entry that is sent issues exactly one beat-0 item, with the entry's fields, and then
  // exactly one item with TLAST, before the next entry is taken. Dropped physics entries issue
  // nothing.
  header_beat0_t entry_beat0;
  logic entry_sent;
  logic first_issue;
  logic last_issue;
  logic pending_q;
  logic in_record_q;
  logic [63:0] expect_beat0_q;

  always_comb begin
    entry_beat0.event_number = log_output_entry_i.event_number;
    entry_beat0.trigger_type = log_output_entry_i.trigger_type;
    entry_beat0.reserved = 1'b0;
    entry_beat0.dead_causes = log_output_entry_i.dead_causes;
    entry_beat0.dead_count = log_output_entry_i.dead_count;
  end

  assign entry_sent = log_output_entry_i.trigger_type != TYPE_PHYSICS
      || !log_output_entry_i.dropped;
  assign first_issue = issue && u_output.item.take[0] && !u_output.item.from_buffer
      && pending_q;
  assign last_issue = issue && u_output.item.last != 2'b00;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pending_q <= 1'b0;
      in_record_q <= 1'b0;
      expect_beat0_q <= '0;
    end else begin
      if (first_issue) begin
        pending_q   <= 1'b0;
        in_record_q <= 1'b1;
      end
      if (last_issue) begin
        in_record_q <= 1'b0;
      end
      if (log_pop) begin
        pending_q <= entry_sent;
        expect_beat0_q <= entry_beat0;
      end
    end
  end

  always_comb assert (!rst_ni || !log_pop || (!pending_q && (!in_record_q || last_issue)));
  always_comb assert (!rst_ni || !issue || pending_q || in_record_q);
  always_comb assert (!rst_ni || !pending_q || !issue || first_issue);
  always_comb assert (!rst_ni || !first_issue || u_output.item.data[0] == expect_beat0_q);
  always_comb assert (!rst_ni || !last_issue || in_record_q || first_issue);
  always_comb assert (!rst_ni || !issue || u_output.item.last != 2'b11);

  // INDUCTION HELPERS OF THE ORDER
  // Steps are first (0), second (1) and rows (2).
  logic cur_sent;
  logic [63:0] cur_beat0;

  assign cur_sent = u_output.cur_q.trigger_type != TYPE_PHYSICS || !u_output.cur_q.dropped;
  assign cur_beat0 = {
    u_output.cur_q.event_number,
    u_output.cur_q.trigger_type,
    1'b0,
    u_output.cur_q.dead_causes,
    u_output.cur_q.dead_count
  };

  always_comb assert (!rst_ni || pending_q == (u_output.cur_valid_q && cur_sent
      && u_output.step_q == 2'd0));
  always_comb assert (!rst_ni || in_record_q == (u_output.cur_valid_q
      && u_output.step_q != 2'd0));
  always_comb assert (!rst_ni || !(pending_q || in_record_q) || cur_beat0 == expect_beat0_q);
  always_comb assert (!rst_ni || u_output.step_q != 2'd1
      || u_output.cur_q.trigger_type != TYPE_PHYSICS || u_output.cur_q.abandoned);
  always_comb assert (!rst_ni || u_output.step_q != 2'd3);
  always_comb assert (!rst_ni || u_output.step_q == 2'd0 || cur_sent);
`endif

`ifdef PROOF_BEATS
  // Beats leave the pipeline as issued three cycles earlier, and the stream carries them in that
  // order, each once.
  localparam int unsigned SHADOW_DEPTH = 16;

  typedef struct packed {
    logic [63:0] data;
    logic last;
  } shadow_beat_t;

  logic [RECORD_READ_LATENCY:1] issued_valid_q;
  logic [1:0] issued_take_q[RECORD_READ_LATENCY+1];
  logic [1:0] issued_last_q[RECORD_READ_LATENCY+1];
  logic issued_buffer_q[RECORD_READ_LATENCY+1];
  logic [1:0][63:0] issued_data_q[RECORD_READ_LATENCY+1];
  shadow_beat_t shadow_q[SHADOW_DEPTH];
  shadow_beat_t shadow_head;
  logic [3:0] shadow_head_q;
  logic [4:0] shadow_count_q;
  shadow_beat_t exit_beat[2];
  logic [1:0] exit_take;
  logic [4:0] shadow_count_d;
  logic [3:0] shadow_tail;
  logic handshake;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      issued_valid_q <= '0;
    end else begin
      issued_valid_q <= {issued_valid_q[RECORD_READ_LATENCY-1:1], issue};
    end
  end

  always_ff @(posedge clk_i) begin
    issued_take_q[1] <= u_output.item.take;
    issued_last_q[1] <= u_output.item.last;
    issued_buffer_q[1] <= u_output.item.from_buffer;
    issued_data_q[1] <= u_output.item.data;
    for (int k = 2; k <= RECORD_READ_LATENCY; k++) begin
      issued_take_q[k] <= issued_take_q[k-1];
      issued_last_q[k] <= issued_last_q[k-1];
      issued_buffer_q[k] <= issued_buffer_q[k-1];
      issued_data_q[k] <= issued_data_q[k-1];
    end
  end

  always_comb begin
    for (int h = 0; h < 2; h++) begin
      exit_beat[h].data = issued_buffer_q[RECORD_READ_LATENCY] ? buffer_output_data_i[h]
          : issued_data_q[RECORD_READ_LATENCY][h];
      exit_beat[h].last = issued_last_q[RECORD_READ_LATENCY][h];
    end
    exit_take = issued_valid_q[RECORD_READ_LATENCY] ? issued_take_q[RECORD_READ_LATENCY] : 2'b00;
  end

  assign handshake = tvalid && m_axis_tready_i;
  assign shadow_tail = shadow_head_q + shadow_count_q[3:0];
  assign shadow_count_d = shadow_count_q + 5'(exit_take[0]) + 5'(exit_take[1])
      - 5'(handshake && shadow_count_q != '0);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      shadow_head_q  <= '0;
      shadow_count_q <= '0;
    end else begin
      if (handshake && shadow_count_q != '0) begin
        shadow_head_q <= shadow_head_q + 1'b1;
      end
      shadow_count_q <= shadow_count_d;
    end
  end

  always_ff @(posedge clk_i) begin
    if (exit_take[0]) begin
      shadow_q[shadow_tail] <= exit_beat[0];
    end
    if (exit_take[1]) begin
      shadow_q[shadow_tail+4'(exit_take[0])] <= exit_beat[1];
    end
  end

  assign shadow_head = shadow_q[shadow_head_q];

  always_comb assert (!rst_ni || !handshake || shadow_count_q != '0);
  always_comb assert (!rst_ni || !handshake || (tdata == shadow_head.data
      && tlast == shadow_head.last));
  always_comb assert (!rst_ni || shadow_count_q <= 5'(BEAT_FIFO_DEPTH + 1));

  // INDUCTION HELPERS OF THE BEATS
  always_comb assert (!rst_ni || issued_valid_q == u_output.item_valid_q);

  for (genvar k = 1; k <= RECORD_READ_LATENCY; k++) begin : g_stage
    always_comb assert (!rst_ni || !issued_valid_q[k] || (u_output.item_q[k-1].take
        == issued_take_q[k] && u_output.item_q[k-1].last == issued_last_q[k]
        && u_output.item_q[k-1].from_buffer == issued_buffer_q[k]
        && u_output.item_q[k-1].data == issued_data_q[k]));
  end

  always_comb assert (!rst_ni || shadow_count_q == 5'(fifo_count) + 5'(tvalid));
  always_comb assert (!rst_ni || !tvalid || (tdata == shadow_head.data
      && tlast == shadow_head.last));

  for (genvar k = 0; k < BEAT_FIFO_DEPTH; k++) begin : g_slot
    logic [2:0] slot;
    logic [3:0] place;
    shadow_beat_t expected;

    assign slot = u_output.fifo_read_ptr_q + 3'(k);
    assign place = shadow_head_q + 4'(tvalid) + 4'(k);
    assign expected = shadow_q[place];

    always_comb assert (!rst_ni || count_t'(k) >= fifo_count
        || (u_output.beat_fifo_q[slot].data == expected.data
        && u_output.beat_fifo_q[slot].last == expected.last));
  end
`endif

endmodule
