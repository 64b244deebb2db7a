// Health monitor internal types

package ks_health_pkg;
  import ks_pkg::*;

  // Cycles from the arbiter's take to the table input, and to the request push
  localparam int unsigned OpLatency = 3;
  localparam int unsigned RaiseLatency = 8;

  // Cycles between a clear pulse and the first set swept
  localparam int unsigned SweepLag = 8;

  // Depth of each event FIFO
  localparam int unsigned EventDepth = 4;

  // W copy after reset, the reset value of TRACKER_SPLIT.WL_BITS
  localparam logic [SplitW-1:0] WlBitsReset = 5'd10;

  typedef enum logic [1:0] {
    OpSense  = 2'd0,
    OpDecode = 2'd1,
    OpErase  = 2'd2
  } health_op_e;

  // One event on its way into the table
  typedef struct packed {
    health_op_e kind;
    die_t die;
    logic [BlockW-1:0] block;
    logic [PageTypeW-1:0] page_type;
    logic [StrobeW-1:0] strobes;
    health_score_t score;
  } health_op_t;

endpackage
