// LLR adaptation internal types

package ks_adapt_pkg;
  import ks_pkg::*;

  // Frame tracking, population counts and queue

  // Bit-planes of a soft index, and the payload bits of one beat (0 to 256)
  localparam int unsigned IndexPlanes = SoftIndexW;
  localparam int unsigned BeatBitsW = $clog2(BeatW + 1);

  // Queue entry number
  localparam int unsigned AdaptEntryW = $clog2(AdaptQueueDepth);

  // Verdict register and delay stages ahead of the match
  localparam int unsigned VerdictStages = 3;

  // Bits of one population count of a beat
  localparam int unsigned BeatCountW = $clog2(BeatW + 1);

  typedef beat_t [IndexPlanes-1:0] beat_index_t;
  typedef logic [BeatBitsW-1:0] beat_bits_t;
  typedef logic [AdaptEntryW-1:0] adapt_entry_t;
  typedef logic [BeatCountW-1:0] beat_count_t;

  // Counts of one beat, in the order of frame_counts_t
  typedef struct packed {
    beat_count_t [NumSoftIndex-1:0] ones;
    beat_count_t [NumSoftIndex-1:0] bits;
  } beat_counts_t;

  // Rows of the index buffer: one codeword of MaxCols columns of max_z bits
  function automatic int unsigned index_rows(int unsigned max_z);
    return (MaxCols * max_z + BeatW - 1) / BeatW;
  endfunction

endpackage
