// Record of the heads one source's FIFO has given to the merge, indexed by sequence number.
module sgt_merge_popped_record
  import sgt_pkg::*;
#(
    parameter int unsigned DEPTH = 16
) (
    input  logic                    clk_i,
    input  logic                    rst_ni,
    input  logic                    run_start_i,
    input  fifo_entry_t [      1:0] fifo_merge_head_i,
    input  logic        [      1:0] merge_fifo_pop_o,
    output logic        [DEPTH-1:0] popped_valid_o,
    output fifo_seq_t               popped_seq_o     [DEPTH],
    output sgt_time_t               popped_stamp_o   [DEPTH]
);

  typedef logic [$clog2(DEPTH)-1:0] slot_t;

  /* verilator lint_off SYNCASYNCNET */  // assertions sample the asynchronous reset as a disable
  default clocking cb @(posedge clk_i);
  endclocking
  default disable iff (!rst_ni);
  /* verilator lint_on SYNCASYNCNET */

  // RECORD
  // Run start empties the record. The FIFO numbers its entries from 0 again after it, so an entry
  // of the run that ended is never the one just before an entry of the new run, and the slot of
  // the number before 0 could still hold an old entry with that number.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      popped_valid_o <= '0;
    end else if (run_start_i) begin
      popped_valid_o <= '0;
    end else begin
      for (int k = 0; k < 2; k++) begin
        if (k < int'(merge_fifo_pop_o)) begin
          popped_valid_o[slot_t'(fifo_merge_head_i[k].seq)] <= 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    for (int k = 0; k < 2; k++) begin
      if (k < int'(merge_fifo_pop_o)) begin
        popped_seq_o[slot_t'(fifo_merge_head_i[k].seq)]   <= fifo_merge_head_i[k].seq;
        popped_stamp_o[slot_t'(fifo_merge_head_i[k].seq)] <= fifo_merge_head_i[k].prim.stamp;
      end
    end
  end

  // POP ORDER
  // The record is complete back to the first pop of the run only if the heads leave in sequence
  // order from 0, which the users of the record rely on.
  fifo_seq_t next_seq_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      next_seq_q <= '0;
    end else if (run_start_i) begin
      next_seq_q <= '0;
    end else begin
      next_seq_q <= next_seq_q + fifo_seq_t'(merge_fifo_pop_o);
    end
  end

  a_pop_in_sequence :
  assert property (!run_start_i && merge_fifo_pop_o != 2'd0 |->
                   fifo_merge_head_i[0].seq == next_seq_q && (merge_fifo_pop_o != 2'd2 ||
                   fifo_merge_head_i[1].seq == next_seq_q + 1'b1));

endmodule
