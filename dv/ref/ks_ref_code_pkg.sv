// Reference code model and hard decoder

package ks_ref_code_pkg;
  import ks_pkg::*;

  // Classes share this file, and fields that $fscanf fills or that only the
  // testbenches read look undriven or unused to the linter
  /* verilator lint_off DECLFILENAME */
  /* verilator lint_off UNDRIVEN */
  /* verilator lint_off UNUSEDSIGNAL */

  // API
  //   class ref_profile                     mb, nb, z, kb, entries in load order
  //     n_bits(), k_bits(), plane_beats(), payload_beats(), payload_bytes()
  //     geom(), colmap(col), colmap_beat(col, number, gen)
  //   class ref_cw_set                      count, beats, get(index, plane)
  //   ref_profile ref_load_profile(string path)
  //   ref_cw_set ref_load_cw(string path)
  //   void ref_load_index(string path, output int unsigned index[$])
  //   int unsigned ref_syndrome_weight(ref_profile p, ref_word_t plane[])
  //   logic [31:0] ref_crc32(byte unsigned data[])
  //   void ref_payload_bytes(ref_profile p, ref_word_t plane[], output byte unsigned data[])
  //   void ref_payload_beats(ref_profile p, ref_word_t plane[], output ref_word_t beats[])
  //   ref_word_t ref_payload_mask(ref_profile p, int unsigned beat)
  //   ref_word_t ref_lane_mask(int unsigned width)     low width bits set
  //   bit ref_payload_crc_ok(ref_profile p, ref_word_t plane[])
  //   bit ref_is_codeword(ref_profile p, ref_word_t plane[])
  //   void ref_add_errors(ref_profile p, inout ref_word_t plane[], input int unsigned count)
  //   ref_thresh_t ref_default_thresh()
  //   ref_hard_result_t ref_hard_decode(ref_profile p, ref_word_t channel[],
  //                                     int unsigned max_iter, ref_thresh_t thresh)
  //   hard_result_t ref_to_hard_result(ctx_t ctx, ref_hard_result_t r)
  //   bit ref_parity_structure(ref_profile p, output int unsigned shift_a, shift_b, row_r)
  //   parity_info_t ref_parity_info(ref_profile p)      zero when not encodable
  //   int unsigned ref_data_bytes(ref_profile p)        D = K / 8 - 4
  //   int unsigned ref_fetch_beats(ref_profile p)       ceil(D / 32)
  //   void ref_frame_payload(ref_profile p, byte unsigned data[], output byte unsigned payload[])
  //   void ref_encode(ref_profile p, byte unsigned payload[], output ref_word_t plane[])
  //
  // A plane holds codeword bit i at bit i mod 256 of beat i / 256. Bits past
  // N are ignored on input and zero on output. Element d - 1 of a
  // ref_thresh_t holds T(d), as on the decoder's thresh_i port, and
  // ref_add_errors draws its bits with the caller's $urandom.
  //
  // The larger routines are kept out of line with Verilator's no_inline_task,
  // because a testbench that calls them from many places otherwise takes
  // minutes to compile.

  typedef logic [BeatW-1:0] ref_word_t;
  typedef logic [MaxRows-1:0][ThreshW-1:0] ref_thresh_t;

  typedef struct {
    bit converged;
    int unsigned iterations;
    int unsigned corrected;
    int unsigned initial_weight;
    int unsigned final_weight;
    ref_word_t bits[];
  } ref_hard_result_t;

  localparam int unsigned CountSlices = 4;

  class ref_profile;
    string name;
    int unsigned mb;
    int unsigned nb;
    int unsigned z;
    int unsigned kb;
    int unsigned entry_row[$];
    int unsigned entry_col[$];
    int unsigned entry_shift[$];
    int unsigned col_degree[MaxCols];
    int unsigned col_row[MaxCols][MaxRows];
    int unsigned col_shift[MaxCols][MaxRows];

    function new(string profile_name, int unsigned rows, int unsigned cols, int unsigned lift);
      name = profile_name;
      mb = rows;
      nb = cols;
      z = lift;
      kb = cols - rows;
      foreach (col_degree[c]) col_degree[c] = 0;
    endfunction

    // Append a circulant and keep its column sorted by block row
    function void add_entry(int unsigned row, int unsigned col, int unsigned shift);
      int unsigned at;
      entry_row.push_back(row);
      entry_col.push_back(col);
      entry_shift.push_back(shift);
      at = col_degree[col];
      while (at > 0 && col_row[col][at-1] > row) begin
        col_row[col][at]   = col_row[col][at-1];
        col_shift[col][at] = col_shift[col][at-1];
        at--;
      end
      col_row[col][at]   = row;
      col_shift[col][at] = shift;
      col_degree[col]++;
    endfunction

    function int unsigned n_bits();
      return nb * z;
    endfunction

    function int unsigned k_bits();
      return kb * z;
    endfunction

    function int unsigned plane_beats();
      return (n_bits() + BeatW - 1) / BeatW;
    endfunction

    function int unsigned payload_beats();
      return (k_bits() + BeatW - 1) / BeatW;
    endfunction

    function int unsigned payload_bytes();
      return k_bits() / 8;
    endfunction

    function geom_t geom();
      geom_t g;
      g.mb = BlockRowW'(mb);
      g.nb = BlockColW'(nb);
      g.z  = ZW'(z);
      return g;
    endfunction

    function colmap_t colmap(int unsigned col);
      colmap_t m = '0;
      m.degree = DegreeW'(col_degree[col]);
      for (int unsigned i = 0; i < col_degree[col]; i++) begin
        m.row[i]   = BlockRowW'(col_row[col][i]);
        m.shift[i] = ShiftW'(col_shift[col][i]);
      end
      return m;
    endfunction

    function colmap_beat_t colmap_beat(int unsigned col, profile_t number, gen_t gen);
      colmap_beat_t b;
      b.profile = number;
      b.gen = gen;
      b.geom = geom();
      b.col = BlockColW'(col);
      b.last = (col == nb - 1);
      b.map = colmap(col);
      return b;
    endfunction
  endclass

  class ref_cw_set;
    int unsigned count;
    int unsigned beats;
    ref_word_t   word  [$];

    function void get(int unsigned index, output ref_word_t plane[]);
      if (index >= count) $fatal(1, "codeword %0d of %0d requested", index, count);
      plane = new[beats];
      foreach (plane[b]) plane[b] = word[index*beats+b];
    endfunction
  endclass

  // Skip the generated-by line of a case file
  function automatic int ref_open_case(string path);
    /*verilator no_inline_task*/
    int fd;
    string line;
    fd = $fopen(path, "r");
    if (fd == 0) $fatal(1, "cannot open %s", path);
    if ($fgets(line, fd) == 0 || line.substr(0, 0) != "#")
      $fatal(1, "%s: missing generated-by line", path);
    return fd;
  endfunction

  function automatic ref_profile ref_load_profile(string path);
    ref_profile p;
    int fd;
    int unsigned mb, nb, z, row, col, shift;
    fd = ref_open_case(path);
    if ($fscanf(fd, "%d %d %d", mb, nb, z) != 3) $fatal(1, "%s: bad geometry line", path);
    if (mb < 1 || mb > MaxRows || nb <= mb || nb > MaxCols || z < 32 || z > MaxZ || z % 16 != 0)
      $fatal(1, "%s: geometry %0d %0d %0d out of range", path, mb, nb, z);
    p = new(path, mb, nb, z);
    while ($fscanf(
        fd, "%d %d %d", row, col, shift
    ) == 3) begin
      if (row >= mb || col >= nb || shift >= z)
        $fatal(1, "%s: entry %0d %0d %0d out of range", path, row, col, shift);
      p.add_entry(row, col, shift);
    end
    if (!$feof(fd)) $fatal(1, "%s: unparsed text after entry %0d", path, p.entry_row.size());
    $fclose(fd);
    return p;
  endfunction

  function automatic ref_cw_set ref_load_cw(string path);
    /*verilator no_inline_task*/
    ref_cw_set s = new();
    int fd;
    ref_word_t beat;
    fd = ref_open_case(path);
    if ($fscanf(fd, " count %d beats %d", s.count, s.beats) != 2)
      $fatal(1, "%s: bad count line", path);
    for (int unsigned i = 0; i < s.count * s.beats; i++) begin
      if ($fscanf(fd, "%h", beat) != 1) $fatal(1, "%s: beat %0d missing", path, i);
      s.word.push_back(beat);
    end
    $fclose(fd);
    return s;
  endfunction

  function automatic void ref_load_index(string path, output int unsigned index[$]);
    /*verilator no_inline_task*/
    int fd;
    int unsigned value;
    index = {};
    fd = ref_open_case(path);
    while ($fscanf(fd, "%d", value) == 1) index.push_back(value);
    $fclose(fd);
  endfunction

  // Mask of the low width bits
  function automatic ref_word_t ref_lane_mask(int unsigned width);
    /*verilator no_inline_task*/
    logic [2*BeatW-1:0] wide;
    wide = (2 * BeatW)'(1) << width;
    wide = wide - 1;
    return wide[BeatW-1:0];
  endfunction

  // Rotate so that bit k takes bit (k + s) mod z
  function automatic ref_word_t ref_rot_down(ref_word_t v, int unsigned s, int unsigned z);
    /*verilator no_inline_task*/
    logic [2*BeatW-1:0] wide;
    if (s == 0) return v;
    wide = {{BeatW{1'b0}}, v};
    wide = (wide >> s) | (wide << (z - s));
    return wide[BeatW-1:0] & ref_lane_mask(z);
  endfunction

  // Rotate so that bit j takes bit (j - s) mod z
  function automatic ref_word_t ref_rot_up(ref_word_t v, int unsigned s, int unsigned z);
    /*verilator no_inline_task*/
    return (s == 0) ? v : ref_rot_down(v, z - s, z);
  endfunction

  // Split a plane into block-column vectors, bit j of column c at bit j
  function automatic void ref_plane_to_cols(ref_profile p, const ref ref_word_t plane[],
                                            output ref_word_t cols[]);
    /*verilator no_inline_task*/
    logic [2*BeatW-1:0] pair;
    int unsigned start, beat;
    ref_word_t mask = ref_lane_mask(p.z);
    if (plane.size() < ((p.nb * p.z + BeatW - 1) / BeatW))
      $fatal(1, "plane of %0d beats for %s", plane.size(), p.name);
    cols = new[p.nb];
    for (int unsigned c = 0; c < p.nb; c++) begin
      start = c * p.z;
      beat = start / BeatW;
      pair[BeatW-1:0] = plane[beat];
      pair[2*BeatW-1:BeatW] = (beat + 1 < plane.size()) ? plane[beat+1] : '0;
      pair = pair >> (start % BeatW);
      cols[c] = pair[BeatW-1:0] & mask;
    end
  endfunction

  function automatic void ref_cols_to_plane(ref_profile p, const ref ref_word_t cols[],
                                            output ref_word_t plane[]);
    /*verilator no_inline_task*/
    logic [2*BeatW-1:0] pair;
    int unsigned start, beat;
    plane = new[((p.nb * p.z + BeatW - 1) / BeatW)];
    foreach (plane[b]) plane[b] = '0;
    for (int unsigned c = 0; c < p.nb; c++) begin
      start = c * p.z;
      beat  = start / BeatW;
      pair  = {{BeatW{1'b0}}, cols[c]} << (start % BeatW);
      plane[beat] |= pair[BeatW-1:0];
      if (beat + 1 < plane.size()) plane[beat+1] |= pair[2*BeatW-1:BeatW];
    end
  endfunction

  function automatic void ref_syndrome_cols(ref_profile p, const ref ref_word_t cols[],
                                            output ref_word_t synd[MaxRows]);
    /*verilator no_inline_task*/
    foreach (synd[r]) synd[r] = '0;
    foreach (p.entry_row[e])
    synd[p.entry_row[e]] ^= ref_rot_down(cols[p.entry_col[e]], p.entry_shift[e], p.z);
  endfunction

  function automatic int unsigned ref_weight(ref_profile p, const ref ref_word_t synd[MaxRows]);
    /*verilator no_inline_task*/
    int unsigned w = 0;
    for (int unsigned r = 0; r < p.mb; r++) w += $countones(synd[r]);
    return w;
  endfunction

  function automatic int unsigned ref_syndrome_weight(ref_profile p, ref_word_t plane[]);
    /*verilator no_inline_task*/
    ref_word_t cols[];
    ref_word_t synd[MaxRows];
    ref_plane_to_cols(p, plane, cols);
    ref_syndrome_cols(p, cols, synd);
    return ref_weight(p, synd);
  endfunction

  function automatic logic [31:0] ref_crc32(byte unsigned data[]);
    /*verilator no_inline_task*/
    logic [31:0] crc = 32'hFFFF_FFFF;
    foreach (data[i]) begin
      crc ^= {24'h0, data[i]};
      repeat (8) crc = crc[0] ? ((crc >> 1) ^ 32'hEDB8_8320) : (crc >> 1);
    end
    return ~crc;
  endfunction

  function automatic void ref_payload_bytes(ref_profile p, ref_word_t plane[],
                                            output byte unsigned data[]);
    /*verilator no_inline_task*/
    data = new[(p.kb * p.z / 8)];
    foreach (data[j]) data[j] = plane[j/BeatBytes][8*(j%BeatBytes)+:8];
  endfunction

  // Bits of a payload beat that carry payload
  function automatic ref_word_t ref_payload_mask(ref_profile p, int unsigned beat);
    /*verilator no_inline_task*/
    int unsigned left = (p.kb * p.z) - beat * BeatW;
    return (left >= BeatW) ? '1 : ref_lane_mask(left);
  endfunction

  function automatic void ref_payload_beats(ref_profile p, ref_word_t plane[],
                                            output ref_word_t beats[]);
    /*verilator no_inline_task*/
    beats = new[((p.kb * p.z + BeatW - 1) / BeatW)];
    foreach (beats[b]) beats[b] = plane[b] & ref_payload_mask(p, b);
  endfunction

  function automatic bit ref_payload_crc_ok(ref_profile p, ref_word_t plane[]);
    /*verilator no_inline_task*/
    byte unsigned data[];
    byte unsigned body[];
    logic [31:0] stored;
    ref_payload_bytes(p, plane, data);
    body = new[data.size() - 4];
    foreach (body[j]) body[j] = data[j];
    for (int i = 0; i < 4; i++) stored[8*i+:8] = data[data.size()-4+i];
    return ref_crc32(body) == stored;
  endfunction

  function automatic bit ref_is_codeword(ref_profile p, ref_word_t plane[]);
    /*verilator no_inline_task*/
    return ref_syndrome_weight(p, plane) == 0;
  endfunction

  // Flip count distinct codeword bits chosen with $urandom
  function automatic void ref_add_errors(ref_profile p, inout ref_word_t plane[],
                                         input int unsigned count);
    /*verilator no_inline_task*/
    bit taken[int unsigned];
    int unsigned bit_index;
    if (count > (p.nb * p.z)) $fatal(1, "%0d errors in %0d bits", count, (p.nb * p.z));
    repeat (count) begin
      do bit_index = $urandom_range((p.nb * p.z) - 1); while (taken.exists(bit_index));
      taken[bit_index] = 1;
      plane[bit_index/BeatW][bit_index%BeatW] ^= 1'b1;
    end
  endfunction

  // Reset values of HARD_THRESH1 and HARD_THRESH0
  function automatic ref_thresh_t ref_default_thresh();
    /*verilator no_inline_task*/
    return ref_thresh_t'(48'hCBA9_8765_4322);
  endfunction

  // Add one aligned vector into a bit-sliced per-lane counter
  function automatic void ref_count_add(inout ref_word_t count[CountSlices],
                                        input ref_word_t addend);
    /*verilator no_inline_task*/
    ref_word_t carry = addend;
    for (int k = 0; k < CountSlices && carry != '0; k++) begin
      ref_word_t next = count[k] & carry;
      count[k] ^= carry;
      carry = next;
    end
  endfunction

  // Lanes whose bit-sliced count is at least limit
  function automatic ref_word_t ref_count_at_least(const ref ref_word_t count[CountSlices],
                                                   input int unsigned limit);
    /*verilator no_inline_task*/
    ref_word_t greater = '0;
    ref_word_t equal = '1;
    for (int k = CountSlices - 1; k >= 0; k--) begin
      if (limit[k]) begin
        equal &= count[k];
      end else begin
        greater |= equal & count[k];
        equal &= ~count[k];
      end
    end
    return greater | equal;
  endfunction

  function automatic ref_hard_result_t ref_hard_decode(ref_profile p, ref_word_t channel[],
                                                       int unsigned max_iter, ref_thresh_t thresh);
    /*verilator no_inline_task*/
    ref_hard_result_t r;
    ref_word_t y[];
    ref_word_t x[];
    ref_word_t flips[];
    ref_word_t synd[MaxRows];
    ref_word_t count[CountSlices];
    ref_word_t mask;
    int unsigned relax;
    int unsigned limit;
    int unsigned degree;
    bit any_flip;

    // Start from the channel word
    mask = ref_lane_mask(p.z);
    ref_plane_to_cols(p, channel, y);
    x = new[p.nb] (y);
    flips = new[p.nb];
    ref_syndrome_cols(p, x, synd);
    r.initial_weight = ref_weight(p, synd);
    r.final_weight = r.initial_weight;
    r.iterations = 0;
    r.converged = (r.initial_weight == 0);
    relax = 0;

    while (!r.converged && r.iterations < max_iter) begin
      r.iterations++;

      // Decide every bit from x and S at the start of the iteration
      any_flip = 0;
      for (int unsigned c = 0; c < p.nb; c++) begin
        degree   = p.col_degree[c];
        flips[c] = '0;
        if (degree == 0) continue;
        count[0] = x[c] ^ y[c];
        for (int k = 1; k < CountSlices; k++) count[k] = '0;
        for (int unsigned i = 0; i < degree; i++)
        ref_count_add(count, ref_rot_up(synd[p.col_row[c][i]], p.col_shift[c][i], p.z));
        limit = int'(thresh[degree-1]);
        limit = (limit > relax) ? limit - relax : 1;
        flips[c] = ref_count_at_least(count, limit) & mask;
        if (flips[c] != '0) any_flip = 1;
      end

      // Apply the flips together and update S
      for (int unsigned c = 0; c < p.nb; c++) x[c] ^= flips[c];
      foreach (p.entry_row[e])
      synd[p.entry_row[e]] ^= ref_rot_down(flips[p.entry_col[e]], p.entry_shift[e], p.z);
      if (!any_flip && relax < 15) relax++;
      r.final_weight = ref_weight(p, synd);
      r.converged = (r.final_weight == 0);
    end

    r.corrected = 0;
    for (int unsigned c = 0; c < p.nb; c++) r.corrected += $countones(x[c] ^ y[c]);
    ref_cols_to_plane(p, x, r.bits);
    return r;
  endfunction

  function automatic hard_result_t ref_to_hard_result(ctx_t ctx, ref_hard_result_t r);
    /*verilator no_inline_task*/
    hard_result_t h;
    h.ctx = ctx;
    h.converged = r.converged;
    h.iterations = IterW'(r.iterations);
    h.corrected = CorrW'(r.corrected);
    h.initial_weight = SyndW'(r.initial_weight);
    h.final_weight = SyndW'(r.final_weight);
    return h;
  endfunction

  // Shifts a and b and row r of an encodable parity part
  function automatic bit ref_parity_structure(ref_profile p, output int unsigned shift_a,
                                              output int unsigned shift_b,
                                              output int unsigned row_r);
    /*verilator no_inline_task*/
    int unsigned first = p.kb;
    shift_a = 0;
    shift_b = 0;
    row_r   = 0;
    if (p.mb < 3 || p.col_degree[first] != 3) return 0;
    if (p.col_row[first][0] != 0 || p.col_row[first][2] != p.mb - 1) return 0;
    if (p.col_row[first][1] == 0 || p.col_row[first][1] >= p.mb - 1) return 0;
    if (p.col_shift[first][0] != p.col_shift[first][2]) return 0;
    for (int unsigned j = 1; j < p.mb; j++) begin
      if (p.col_degree[first+j] != 2) return 0;
      if (p.col_row[first+j][0] != j - 1 || p.col_row[first+j][1] != j) return 0;
      if (p.col_shift[first+j][0] != 0 || p.col_shift[first+j][1] != 0) return 0;
    end
    shift_a = p.col_shift[first][0];
    shift_b = p.col_shift[first][1];
    row_r   = p.col_row[first][1];
    return 1;
  endfunction

  function automatic parity_info_t ref_parity_info(ref_profile p);
    /*verilator no_inline_task*/
    parity_info_t info = '0;
    int unsigned shift_a, shift_b, row_r;
    if (ref_parity_structure(p, shift_a, shift_b, row_r)) begin
      info.shift_a = ShiftW'(shift_a);
      info.shift_b = ShiftW'(shift_b);
      info.row_r   = BlockRowW'(row_r);
    end
    return info;
  endfunction

  function automatic int unsigned ref_data_bytes(ref_profile p);
    /*verilator no_inline_task*/
    return p.kb * p.z / 8 - 4;
  endfunction

  function automatic int unsigned ref_fetch_beats(ref_profile p);
    /*verilator no_inline_task*/
    return (ref_data_bytes(p) + BeatBytes - 1) / BeatBytes;
  endfunction

  // Append the CRC-32 of the data part, least significant byte first
  function automatic void ref_frame_payload(ref_profile p, byte unsigned data[],
                                            output byte unsigned payload[]);
    /*verilator no_inline_task*/
    logic [31:0] crc;
    int unsigned size = ref_data_bytes(p);
    if (data.size() != size)
      $fatal(1, "%s: data part of %0d bytes, not %0d", p.name, data.size(), size);
    crc = ref_crc32(data);
    payload = new[size + 4];
    foreach (data[j]) payload[j] = data[j];
    for (int unsigned i = 0; i < 4; i++) payload[size+i] = crc[8*i+:8];
  endfunction

  // Encode a payload with the dual-diagonal equations of an encodable profile
  function automatic void ref_encode(ref_profile p, byte unsigned payload[],
                                     output ref_word_t plane[]);
    /*verilator no_inline_task*/
    ref_word_t start [];
    ref_word_t cols  [];
    ref_word_t lambda[MaxRows];
    ref_word_t sum;
    int unsigned shift_a, shift_b, row_r;
    if (!ref_parity_structure(p, shift_a, shift_b, row_r)) $fatal(1, "%s is not encodable", p.name);
    if (payload.size() != (p.kb * p.z / 8))
      $fatal(1, "%s: payload of %0d bytes, not %0d", p.name, payload.size(), (p.kb * p.z / 8));

    // Split the payload into block columns
    start = new[((p.nb * p.z + BeatW - 1) / BeatW)];
    foreach (start[b]) start[b] = '0;
    foreach (payload[j]) start[j/BeatBytes][8*(j%BeatBytes)+:8] = payload[j];
    ref_plane_to_cols(p, start, cols);

    // Sum each block row over its payload circulants
    foreach (lambda[i]) lambda[i] = '0;
    foreach (p.entry_row[e]) begin
      if (p.entry_col[e] < p.kb)
        lambda[p.entry_row[e]] ^= ref_rot_down(cols[p.entry_col[e]], p.entry_shift[e], p.z);
    end

    // Solve p_0, then walk the dual diagonal
    sum = '0;
    for (int unsigned i = 0; i < p.mb; i++) sum ^= lambda[i];
    cols[p.kb]   = ref_rot_up(sum, shift_b, p.z);
    cols[p.kb+1] = lambda[0] ^ ref_rot_down(cols[p.kb], shift_a, p.z);
    for (int unsigned j = 1; j + 1 < p.mb; j++) begin
      cols[p.kb+j+1] = cols[p.kb+j] ^ lambda[j];
      if (j == row_r) cols[p.kb+j+1] ^= ref_rot_down(cols[p.kb], shift_b, p.z);
    end
    ref_cols_to_plane(p, cols, plane);
  endfunction

  /* verilator lint_on UNUSEDSIGNAL */
  /* verilator lint_on UNDRIVEN */
  /* verilator lint_on DECLFILENAME */

endpackage
