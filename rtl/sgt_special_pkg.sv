// Widths and constants of the special trigger generator.
package sgt_special_pkg;

  import sgt_ctrl_pkg::NUM_TYPE_CODES;

  // SETTINGS
  localparam int unsigned SPILL_TIME_W = 32;  // START, STOP, SPILL_PERIOD, SPILL_LENGTH
  localparam int unsigned RANDOM_W = 32;

  // RANDOM GENERATOR
  // Galois form of x^32 + x^22 + x^2 + x + 1, shifting right. The state moves by RANDOM_STEPS
  // generator steps per cycle so that the states compared in neighbouring cycles share no bits.
  localparam logic [RANDOM_W-1:0] RANDOM_SEED = 32'h0000_0001;
  localparam logic [RANDOM_W-1:0] RANDOM_TAPS = 32'h8020_0003;
  localparam int unsigned RANDOM_STEPS = 32;

  // REQUEST MASKS
  typedef logic [NUM_TYPE_CODES-1:0] type_mask_t;

endpackage
