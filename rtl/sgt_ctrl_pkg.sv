// Widths and limits of the throttle, special and statistics registers.
package sgt_ctrl_pkg;

  // THROTTLE AND SPECIAL SETTINGS
  localparam int unsigned PERIOD_W = 24;
  localparam int unsigned MARK_W = 8;
  localparam int unsigned NUM_EMULATORS = 4;
  localparam int unsigned EMU_DEPTH_W = 7;
  localparam int unsigned EMU_READOUT_W = 16;
  localparam int unsigned NUM_PERIODIC = 2;
  localparam int unsigned CALIB_OFFSET_W = 16;
  localparam logic [31:0] EMU_DEPTH_MAX = 32'd64;
  localparam logic [31:0] EMU_READOUT_MAX = 32'd65535;
  localparam logic [31:0] CALIB_OFFSET_MAX = 32'd65535;

  // SPECIAL STATISTICS
  localparam int unsigned NUM_TYPE_CODES = 16;
  localparam int unsigned FLUSH_COUNT_W = 12;

endpackage
