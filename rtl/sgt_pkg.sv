// Shared widths, types and codes of the Suir-GT core.
package sgt_pkg;

  // TIME
  localparam int unsigned COARSE_W = 40;
  localparam int unsigned FINE_W = 8;
  localparam int unsigned TIME_W = COARSE_W + FINE_W;
  localparam int unsigned PAYLOAD_W = 16;
  localparam int unsigned OFFSET_W = 24;  // signed, fine steps
  localparam int unsigned CYCLES_W = 24;  // timeouts and windows in cycles

  typedef logic [COARSE_W-1:0] coarse_t;
  typedef logic [TIME_W-1:0] sgt_time_t;
  typedef logic signed [TIME_W-1:0] time_diff_t;

  // SOURCES
  localparam int unsigned MAX_SOURCES = 16;
  localparam int unsigned LOCAL_SOURCES = 8;
  localparam int unsigned SOURCE_W = 4;
  localparam int unsigned FLAGS_PER_SOURCE = 4;  // presence, multiplicity, threshold 0, threshold 1
  localparam int unsigned NUM_FLAGS = MAX_SOURCES * FLAGS_PER_SOURCE;
  localparam int unsigned FLAG_PRESENCE = 0;
  localparam int unsigned FLAG_MULT = 1;
  localparam int unsigned FLAG_THRESH0 = 2;
  localparam int unsigned FLAG_THRESH1 = 3;
  localparam int unsigned HALF_WIDTH_W = 10;
  localparam int unsigned HALF_WIDTH_MAX = 768;
  localparam int unsigned OFFSET_LIMIT = 2_457_600;

  // LINK FRAMING
  localparam int unsigned LINK_W = 32;
  localparam logic [3:0] LINK_KIND_HEADER = 4'h1;
  localparam logic [3:0] LINK_KIND_HEARTBEAT = 4'h2;
  localparam int unsigned LINK_MAX_PRIMS = 14;
  localparam int unsigned LINK_SEQ_W = 16;
  localparam int unsigned LINK_ID_W = 8;
  localparam int unsigned AHEAD_MARGIN_CYCLES = 64;
  localparam int unsigned LINK_KIND_W = 4;
  localparam int unsigned LINK_SPLIT_W = TIME_W - LINK_W;  // time bits outside the first word

  typedef struct packed {
    logic [LINK_KIND_W-1:0] kind;
    logic [LINK_W-LINK_KIND_W-LINK_ID_W-LINK_SEQ_W-1:0] reserved;
    logic [LINK_ID_W-1:0] source;
    logic [LINK_SEQ_W-1:0] seq;
  } link_header_t;

  typedef struct packed {
    logic [LINK_KIND_W-1:0] kind;
    logic [LINK_W-LINK_KIND_W-LINK_SPLIT_W-1:0] reserved;
    logic [LINK_SPLIT_W-1:0] watermark_high;
  } link_heartbeat_t;

  typedef struct packed {
    logic [LINK_SPLIT_W-1:0] time_low;
    logic [PAYLOAD_W-1:0] payload;
  } link_word_b_t;

  typedef enum logic [2:0] {
    LINK_ERR_CRC       = 3'd0,
    LINK_ERR_MALFORMED = 3'd1,
    LINK_ERR_ORDER     = 3'd2,
    LINK_ERR_RANGE     = 3'd3,
    LINK_ERR_OVERFLOW  = 3'd4,
    LINK_ERR_SEQUENCE  = 3'd5,
    LINK_ERR_DOWN      = 3'd6
  } link_err_e;
  localparam int unsigned NUM_LINK_ERR = 7;

  // PRIMITIVE AND FIFO
  typedef struct packed {
    sgt_time_t stamp;
    logic [PAYLOAD_W-1:0] payload;
  } prim_t;

  localparam int unsigned FIFO_DEPTH = 1024;
  localparam int unsigned FIFO_ADDR_W = 10;
  localparam int unsigned FIFO_SEQ_W = FIFO_ADDR_W + 1;  // address plus wrap bit
  typedef logic [FIFO_SEQ_W-1:0] fifo_seq_t;

  typedef struct packed {
    prim_t prim;
    fifo_seq_t seq;
  } fifo_entry_t;

  localparam int unsigned GAP_QUEUE_DEPTH = 4;
  typedef struct packed {
    logic valid;
    logic open;  // end not yet known
    sgt_time_t start;
    sgt_time_t stop;
  } gap_t;

  // WINDOW
  localparam int unsigned WINDOW_DEPTH = 8;
  localparam int unsigned COUNT_W = 4;  // 0..8
  typedef struct packed {
    logic valid;
    fifo_seq_t seq;
    sgt_time_t stamp;
    logic [PAYLOAD_W-1:0] payload;
    logic thresh1;
    logic thresh0;
  } win_entry_t;

  typedef struct packed {
    fifo_seq_t first;
    logic [COUNT_W-1:0] count;
  } range_t;

  // CONDITIONS
  localparam int unsigned NUM_CONDITIONS = 16;
  localparam int unsigned PRESCALE_W = 24;
  typedef enum logic [1:0] {
    CODE_IGNORE  = 2'd0,
    CODE_REQUIRE = 2'd1,
    CODE_VETO    = 2'd2,
    CODE_IGNORE3 = 2'd3
  } cond_code_e;

  // OUTCOMES
  typedef enum logic [3:0] {
    OUT_NOMATCH      = 4'd0,
    OUT_PRESCALED    = 4'd1,
    OUT_ACCEPTED     = 4'd2,
    OUT_INHIBIT      = 4'd3,
    OUT_LATE         = 4'd4,
    OUT_SPACING      = 4'd5,
    OUT_EMULATOR     = 4'd6,
    OUT_FULL         = 4'd7,
    OUT_LOCK         = 4'd8,
    OUT_ERROR        = 4'd9,
    OUT_CHOKE        = 4'd10,
    OUT_AUTOCHOKE    = 4'd11,
    OUT_BACKPRESSURE = 4'd12,
    OUT_FLUSH        = 4'd13
  } outcome_e;
  localparam int unsigned NUM_CAUSES = 11;  // inhibit .. flush
  localparam int unsigned CAUSE_BASE = 3;  // cause bit k is outcome CAUSE_BASE + k
  typedef logic [NUM_CAUSES-1:0] cause_mask_t;

  // PIN TAGS (references in flight between merge start and resolution)
  localparam int unsigned PIN_DEPTH = 32;
  localparam int unsigned PIN_TAG_W = 5;
  typedef logic [PIN_TAG_W-1:0] pin_tag_t;

  // CANDIDATE (condition stage to scheduler and record builder)
  typedef struct packed {
    sgt_time_t ref_time;
    logic spare;
    pin_tag_t tag;
    logic [NUM_CONDITIONS-1:0] matched;
    logic [NUM_CONDITIONS-1:0] accepted;
    logic [MAX_SOURCES-1:0] late;
    logic [MAX_SOURCES-1:0] incomplete;
    logic [MAX_SOURCES-1:0] truncated;
    range_t [MAX_SOURCES-1:0] ranges;
  } candidate_t;

  // STATISTICS EPOCH OF A REFERENCE
  // Live from the last spill end on, bank before it, and lost before the spill end ahead of that or
  // once its bank is replaced. A spill end moves every class one step older.
  typedef struct packed {
    logic ended;
    logic lost;
  } epoch_class_t;

  localparam epoch_class_t EPOCH_LIVE = '{ended: 1'b0, lost: 1'b0};
  localparam epoch_class_t EPOCH_BANK = '{ended: 1'b1, lost: 1'b0};

  function automatic epoch_class_t epoch_older(epoch_class_t epoch);
    return '{ended: 1'b1, lost: epoch.ended || epoch.lost};
  endfunction

  // SCHEDULER
  localparam int unsigned LATENCY_W = 14;
  localparam int unsigned LATENCY_MIN = 192;
  localparam int unsigned LATENCY_MAX = 9600;
  localparam int unsigned SPACING_W = 8;
  localparam int unsigned SPACING_MIN = 6;
  localparam int unsigned SPACING_DEFAULT = 8;
  localparam int unsigned SLOT_W = 24;  // low bits of a slot, enough for now + LATENCY_MAX
  localparam int unsigned PENDING_DEPTH = 2048;
  localparam int unsigned PENDING_ADDR_W = 11;
  localparam int unsigned EVENT_W = 32;
  localparam int unsigned LANE_EVENT_W = 14;
  localparam int unsigned NUM_LANES = 4;
  localparam int unsigned LANE_FRAME_W = 20;
  localparam int unsigned LANE_FRAME_CYCLES = 5;

  // THROTTLE
  localparam int unsigned EMU_LEAD_W = 16;  // slot minus now of an admission candidate
  localparam int unsigned EMU_BACKLOG_W = 26;  // finish time minus now
  localparam int unsigned AUTOCHOKE_BUCKET_W = 9;

  // RECORD BUFFER
  localparam int unsigned RECORD_DEPTH = 8192;  // 64-bit beats
  localparam int unsigned RECORD_ADDR_W = 13;
  localparam int unsigned RECORD_HEADER_BEATS = 4;
  localparam int unsigned RECORD_MAX_PRIMS = MAX_SOURCES * WINDOW_DEPTH;
  localparam int unsigned RECORD_LEN_W = 8;  // beats, header included
  localparam int unsigned CAPTURE_DEPTH = 8;

  typedef struct packed {
    logic [SLOT_W-1:0] slot;
    logic [NUM_CONDITIONS-1:0] accepted;
    logic [RECORD_ADDR_W-1:0] record_addr;
    logic [RECORD_LEN_W-1:0] record_len;
    logic [2:0] spare;
  } pending_t;

  // TRIGGER TYPES (lane frames and records)
  typedef enum logic [3:0] {
    TYPE_PHYSICS     = 4'h1,
    TYPE_PERIODIC_A  = 4'h2,
    TYPE_PERIODIC_B  = 4'h3,
    TYPE_RANDOM      = 4'h4,
    TYPE_CALIBRATION = 4'h5,
    TYPE_SPILL_START = 4'h6,
    TYPE_SPILL_STOP  = 4'h7,
    TYPE_SCALER      = 4'h8,
    TYPE_CHOKE_ON    = 4'h9,
    TYPE_CHOKE_OFF   = 4'hA,
    TYPE_ERROR_ON    = 4'hB,
    TYPE_ERROR_OFF   = 4'hC
  } trigger_type_e;

  // RECORD HEADER, four beats
  typedef struct packed {
    logic [EVENT_W-1:0] event_number;
    trigger_type_e trigger_type;
    logic reserved;
    cause_mask_t dead_causes;
    logic [15:0] dead_count;
  } header_beat0_t;

  typedef struct packed {
    logic [MAX_SOURCES-1:0] truncated;
    sgt_time_t ref_time;
  } header_beat1_t;

  typedef struct packed {
    logic [NUM_CONDITIONS-1:0] matched;
    logic [NUM_CONDITIONS-1:0] accepted;
    logic [MAX_SOURCES-1:0] late;
    logic [MAX_SOURCES-1:0] incomplete;
  } header_beat2_t;

  // TIME HELPERS
  function automatic time_diff_t time_diff(sgt_time_t a, sgt_time_t b);
    return time_diff_t'(a - b);
  endfunction

  function automatic logic time_after(sgt_time_t a, sgt_time_t b);
    return time_diff(a, b) > 0;
  endfunction

  function automatic sgt_time_t coarse_to_time(coarse_t c);
    return {c, {FINE_W{1'b0}}};
  endfunction

endpackage
