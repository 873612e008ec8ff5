// SOURCE FIFO POINTERS
// The next write, commit and read pointers of a source FIFO, kept from its ports alone.
`ifndef SGT_SKEW_FIFO_POINTERS_SVH
`define SGT_SKEW_FIFO_POINTERS_SVH

typedef struct packed {
  sgt_pkg::fifo_seq_t write;
  sgt_pkg::fifo_seq_t commit;
  sgt_pkg::fifo_seq_t read;
} sgt_skew_fifo_pointers_t;

function automatic sgt_skew_fifo_pointers_t sgt_skew_fifo_pointers_next(
    sgt_skew_fifo_pointers_t pointers, logic write, logic commit, logic abort, logic [1:0] pop);
  sgt_skew_fifo_pointers_t next;

  next = pointers;
  if (abort) begin
    next.write = pointers.commit;
  end else if (write) begin
    next.write = pointers.write + sgt_pkg::fifo_seq_t'(1);
  end
  if (commit) begin
    next.commit = pointers.write;
  end
  next.read = pointers.read + sgt_pkg::fifo_seq_t'(pop);
  return next;
endfunction

`endif
