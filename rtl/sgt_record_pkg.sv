// Internal types of the record builder.
package sgt_record_pkg;
  import sgt_pkg::*;

  // BUFFER GEOMETRY
  localparam int unsigned RECORD_ROW_W = RECORD_ADDR_W - 1;  // two beats per row
  localparam int unsigned RECORD_MACRO_DEPTH = 1024;
  localparam int unsigned RECORD_MACRO_ADDR_W = 10;
  localparam int unsigned RECORD_READ_LATENCY = 3;  // grant to data, cycles

  // RECORD NUMBERS
  // Numbers follow the buffer allocation, so at most 2048 are live and 12 bits order them.
  localparam int unsigned RECORD_NUMBER_W = 12;
  typedef logic [RECORD_NUMBER_W-1:0] record_number_t;

  // QUEUES
  localparam int unsigned CAPTURE_PTR_W = $clog2(CAPTURE_DEPTH);
  localparam int unsigned LOG_DEPTH = 32;
  localparam int unsigned LOG_MARGIN = 4;

  typedef struct packed {
    header_beat1_t beat1;
    header_beat2_t beat2;
    range_t [MAX_SOURCES-1:0] ranges;
    pin_tag_t tag;
    logic [RECORD_ADDR_W-1:0] addr;
    record_number_t number;
  } capture_entry_t;

  typedef struct packed {
    logic dropped;
    logic abandoned;  // released, but run start cut its copy short
    trigger_type_e trigger_type;
    logic [EVENT_W-1:0] event_number;
    logic [15:0] dead_count;
    cause_mask_t dead_causes;
    coarse_t slot;
    logic [RECORD_ADDR_W:0] len;  // total of merged dropped records
    logic [RECORD_ROW_W-1:0] row_first;
    logic [RECORD_ROW_W-1:0] row_last;
    logic first_odd;
    logic last_odd;
    record_number_t number;
  } log_entry_t;

  // True when the record comes before done, so its copy is finished.
  function automatic logic record_copied(record_number_t number, record_number_t done);
    record_number_t distance;
    distance = done - number - record_number_t'(1);
    return !distance[RECORD_NUMBER_W-1];
  endfunction

endpackage
