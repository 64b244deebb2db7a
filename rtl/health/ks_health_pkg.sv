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

  // One table entry. The way keeps the whole key, so the walk can rebuild a
  // request from the entry alone. A line is 248 bits and fills four 64-bit
  // macros.
  localparam int unsigned TableKeyW = DieW + BlockW;

  typedef logic [TableKeyW-1:0] table_key_t;

  typedef struct packed {
    logic valid;
    table_key_t key;
    sense_count_t count;
    logic requested;
    logic pending;
    refresh_reason_e reason;
    logic [PageTypeW-1:0] page_type;
  } table_entry_t;

  typedef struct packed {
    sense_count_t floor;
    table_entry_t [HealthWays-1:0] way;
  } table_line_t;

  localparam int unsigned TableWayW = $clog2(HealthWays);

  typedef logic [TableWayW-1:0] table_way_t;

  // Work of one table pipeline slot
  typedef enum logic [1:0] {
    SlotSense  = 2'd0,
    SlotDecode = 2'd1,
    SlotErase  = 2'd2,
    SlotWalk   = 2'd3
  } table_slot_e;

  // One event on its way into the table
  typedef struct packed {
    health_op_e kind;
    die_t die;
    logic [BlockW-1:0] block;
    logic [PageTypeW-1:0] page_type;
    logic [StrobeW-1:0] strobes;
    health_score_t score;
  } health_op_t;

  // Add strobes to a count, one bit wider to flag a sum past the largest count
  function automatic logic [SenseCountW:0] add_strobes(sense_count_t count,
                                                       logic [StrobeW-1:0] strobes);
    return {1'b0, count} + (SenseCountW + 1)'(strobes);
  endfunction

  function automatic sense_count_t saturate_count(logic [SenseCountW:0] sum);
    return sum[SenseCountW] ? '1 : sum[SenseCountW-1:0];
  endfunction

endpackage
