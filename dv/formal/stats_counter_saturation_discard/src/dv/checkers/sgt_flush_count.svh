// FLUSH COUNT
// The flush step of a statistics counter packs {open count, arrival, outcome}, and its count is
// open + arrival - outcome modulo 2^open_width, as the flush unit used to report it. The step is
// given zero-extended to 34 bits, which holds an open count as wide as the counter.
`ifndef SGT_FLUSH_COUNT_SVH
`define SGT_FLUSH_COUNT_SVH

function automatic logic [31:0] sgt_flush_count(logic [33:0] flush_step, int unsigned open_width);
  logic [33:0] open_count;
  logic [33:0] count;
  logic [33:0] mask;

  open_count = flush_step >> 2;
  count = open_count + 34'(flush_step[1]) - 34'(flush_step[0]);
  mask = (34'd1 << open_width) - 34'd1;
  return 32'(count & mask);
endfunction

`endif
