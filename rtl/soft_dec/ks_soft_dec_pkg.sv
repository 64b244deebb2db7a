// Soft decoder internal types

package ks_soft_dec_pkg;
  import ks_pkg::*;

  localparam int unsigned ColAddrW = $clog2(MaxCols);
  localparam int unsigned CircAddrW = $clog2(MaxEntries);
  localparam int unsigned CircCountW = $clog2(MaxEntries + 1);
  localparam int unsigned DegW = $clog2(MaxCols + 1);
  localparam int unsigned EdgeIdxW = $clog2(MaxCols);
  localparam int unsigned SubW = 2;
  localparam int unsigned RotW = 8;
  localparam int unsigned WidthW = 9;
  localparam int unsigned ZUnit = 16;
  localparam int unsigned ZUnitsW = 5;
  localparam int unsigned BeatsW = $clog2(MaxCols + 1);
  localparam int unsigned MagW = MsgW - 1;

  // The minimum search takes |Q| clipped to 63. From N = 8 up this changes no
  // message, because norm(63) already saturates at 31.
  localparam int unsigned AbsW = MsgW;
  localparam int unsigned ProductW = AbsW + NormW;

  // Channel values enter the APP times four
  localparam int unsigned ChanShift = 2;

  // Bounds of |A| and |Q|: a channel value of 16 times four plus a message of
  // 31 from each of at most MaxRows block rows, and Q one message more. They
  // fit AppW bits, so the sums need no saturation.
  localparam int unsigned MsgMax = (1 << (MsgW - 1)) - 1;
  localparam int unsigned AppBound = ((1 << (LlrW - 1)) << ChanShift) + MaxRows * MsgMax;
  localparam int unsigned QBound = AppBound + MsgMax;

  // Per-lane check storage: normalized minima, index of min1, sign product
  typedef struct packed {
    logic sign;
    logic [EdgeIdxW-1:0] index;
    logic [MagW-1:0] min2;
    logic [MagW-1:0] min1;
  } check_t;

  localparam int unsigned CheckW = $bits(check_t);

  // Row minima before normalization, as phase one hands them over
  typedef struct packed {
    logic sign;
    logic [EdgeIdxW-1:0] index;
    logic [AbsW-1:0] min2;
    logic [AbsW-1:0] min1;
  } row_minima_t;

  // norm(m) = min(31, (m x N + 8) >> 4), m at most 63
  function automatic logic [MagW-1:0] normalize(logic [AbsW-1:0] magnitude,
                                                logic [NormW-1:0] factor);
    logic [ProductW:0] rounded;
    rounded = ((ProductW + 1)'(magnitude) * (ProductW + 1)'(factor) + (ProductW + 1)'(8)) >> 4;
    return rounded > (ProductW + 1)'(31) ? MagW'(31) : MagW'(rounded);
  endfunction

  // Circulant as kept in the list copy, with its shift split by m
  typedef struct packed {
    block_col_t col;
    logic [RotW-1:0] shift_div;
    logic [SubW-1:0] shift_mod;
  } circ_entry_t;

  // Block-row bank of the list copy
  typedef enum logic [2:0] {
    BankFree,
    BankFill,
    BankHold,
    BankReady,
    BankEmit
  } bank_state_e;

  // Column groups of a row in processing order: absent from the previous
  // block row, in it but not in the one before, and in both
  typedef enum logic [1:0] {
    GroupFresh,
    GroupRecent,
    GroupOlder
  } col_group_e;

  // One phase-one edge: the APP word, its rotation and where its state lives
  typedef struct packed {
    block_col_t col;
    logic [SubW-1:0] word;
    logic [RotW-1:0] rot;
    logic [CircAddrW-1:0] circ;
    logic [SubW-1:0] sub;
    block_row_t row;
    logic [EdgeIdxW-1:0] index;
    logic first;
    logic last;
    logic iter_first;
    logic layer_first;
    logic layer_last;
    logic [IterW-1:0] iter;
    logic syndrome;
    logic pair;
    logic [SubW-1:0] word2;
    logic [RotW-1:0] rot2;
  } edge_t;

  // What phase two needs of an edge besides its values
  typedef struct packed {
    block_col_t col;
    logic [SubW-1:0] word;
    logic [RotW-1:0] rot;
    logic [CircAddrW-1:0] circ;
    logic [SubW-1:0] sub;
    logic [EdgeIdxW-1:0] index;
    logic last;
  } update_t;

  // Sub-layer results handed from phase one to phase two
  typedef struct packed {
    block_row_t row;
    logic [SubW-1:0] sub;
    logic odd;
    logic iter_first;
    logic layer_first;
    logic layer_last;
    logic [IterW-1:0] iter;
  } layer_t;

  // Sub-layer count m: the smallest divisor of z that leaves at most lanes rows
  function automatic int unsigned split_of(int unsigned z, int unsigned lanes);
    for (int unsigned m = 1; m <= 16; m++) begin
      if (z % m == 0 && z / m <= lanes) begin
        return m;
      end
    end
    return 16;
  endfunction

  // Largest m of any legal z of a build
  function automatic int unsigned max_split(int unsigned max_z, int unsigned lanes);
    int unsigned result = 1;
    for (int unsigned z = 32; z <= max_z; z += ZUnit) begin
      if (split_of(z, lanes) > result) begin
        result = split_of(z, lanes);
      end
    end
    return result;
  endfunction

  // Largest power of two up to 16 that divides every sub-circulant size
  function automatic int unsigned rot_grain(int unsigned max_z, int unsigned lanes);
    int unsigned grain = 16;
    for (int unsigned z = 32; z <= max_z; z += ZUnit) begin
      while ((z / split_of(z, lanes)) % grain != 0) begin grain = grain / 2;
          end
    end
    return grain;
  endfunction

endpackage
