// Reference soft decoder

package ks_ref_soft_pkg;
  import ks_pkg::*;
  import ks_ref_code_pkg::*;

  // Fields that $fscanf fills or that only the testbenches read look
  // undriven or unused to the linter
  /* verilator lint_off DECLFILENAME */
  /* verilator lint_off UNDRIVEN */
  /* verilator lint_off UNUSEDSIGNAL */

  // API
  //   ref_soft_result_t ref_soft_decode(ref_profile p, byte unsigned index[],
  //       int unsigned strobes, llr_set_t llr, int unsigned max_iter, int unsigned norm)
  //   soft_result_t ref_to_soft_result(ctx_t ctx, ref_soft_result_t r)
  //   void ref_soft_index(ref_profile p, ref_word_t plane0[], plane1[], plane2[],
  //       output byte unsigned index[])
  //   void ref_soft_planes(ref_profile p, byte unsigned index[], int unsigned plane,
  //       output ref_word_t beats[])
  //   bit ref_soft_hard_bit(int unsigned index, int unsigned strobes)
  //   void ref_soft_read(ref_profile p, ref_word_t codeword[], int unsigned strobes,
  //       int unsigned error_permille, output byte unsigned index[])
  //   llr_key_t ref_llr_key(profile_t number, int unsigned page_type, int unsigned bucket,
  //       int unsigned strobes)
  //   ref_soft_set ref_load_soft(string path, int unsigned first = 0, int unsigned limit = all)
  //   int ref_soft_norm(int magnitude, int unsigned norm)
  //   int ref_soft_channel(llr_t value)
  //   logic [31:0] ref_plane_crc(ref_profile p, ref_word_t plane[])   CRC-32 of N / 8 bytes
  //
  // Soft index i(n) of bit n is the count of strobes that read one (0 to S).
  // The result's bits hold the final hard decisions as a plane, so the
  // payload helpers of ks_ref_code_pkg apply to it. The rule is the exact
  // layered normalized min-sum of the soft decoder specification, with the
  // check rows of one block row taken one after another, which is the same
  // because they share no bits. A limit of 0 runs no iteration.

  // Figures of the specification's decoding rule. The model keeps its own
  // copies so that a wrong design parameter cannot move the model with it, and
  // the soft decoder testbench checks the design's widths against them.
  localparam int SpecAppW = 10;
  localparam int SpecAppMax = 511;
  localparam int SpecMsgW = 6;
  localparam int SpecMsgMax = 31;
  localparam int SpecMagMax = 63;
  localparam int SpecChanW = 5;
  localparam int SpecChanMin = -16;
  localparam int SpecChanMax = 15;
  localparam int SpecChanScale = 4;
  localparam int SpecSoftIndexW = 3;
  localparam int SpecNormW = 5;
  localparam int SpecNormMax = 16;
  localparam int SpecNormRound = 8;
  localparam int SpecNormShift = 4;

  // Profile limits; a column has at most one circulant per block row, so
  // SpecMaxRows is also the largest column degree
  localparam int SpecMaxRows = 12;
  localparam int SpecMaxCols = 152;

  typedef struct {
    bit converged;
    int unsigned iterations;
    int unsigned corrected;
    int unsigned final_weight;
    ref_word_t bits[];
  } ref_soft_result_t;

  // Soft frame of a case file, with the results the Python model expects
  class ref_soft_frame;
    int unsigned cw_index;
    int unsigned strobes;
    int unsigned max_iter;
    int unsigned norm;
    llr_set_t llr;
    bit has_expected;
    bit exp_converged;
    int unsigned exp_iterations;
    int unsigned exp_corrected;
    int unsigned exp_weight;
    logic [31:0] exp_crc;
    ref_word_t plane0[];
    ref_word_t plane1[];
    ref_word_t plane2[];
  endclass

  class ref_soft_set;
    int unsigned   first;
    int unsigned   beats;
    ref_soft_frame frames[$];
  endclass

  function automatic int ref_sat(int v, int limit);
    return (v > limit) ? limit : (v < -limit) ? -limit : v;
  endfunction

  function automatic int ref_soft_norm(int magnitude, int unsigned norm);
    int v = (magnitude * int'(norm) + SpecNormRound) >>> SpecNormShift;
    return (v > SpecMsgMax) ? SpecMsgMax : v;
  endfunction

  // Read a channel value at the specification's width
  function automatic int ref_soft_channel(llr_t value);
    logic signed [SpecChanW-1:0] channel = value[SpecChanW-1:0];
    return int'(channel);
  endfunction

  function automatic bit ref_soft_hard_bit(int unsigned index, int unsigned strobes);
    return index > strobes / 2;
  endfunction

  function automatic llr_key_t ref_llr_key(profile_t number, int unsigned page_type,
                                           int unsigned bucket, int unsigned strobes);
    llr_key_t k;
    k.profile = number;
    k.page_type = PageTypeW'(page_type);
    k.bucket = BucketW'(bucket);
    k.seven = (strobes == 7);
    return k;
  endfunction

  // Join the bit-planes into one soft index per codeword bit
  function automatic void ref_soft_index(
      ref_profile p, const ref ref_word_t plane0[], const ref ref_word_t plane1[],
      const ref ref_word_t plane2[], output byte unsigned index[]);
    /*verilator no_inline_task*/
    int unsigned bits = (p.nb * p.z);
    index = new[bits];
    for (int unsigned n = 0; n < bits; n++) begin
      index[n] = {
        5'd0,
        plane2.size() > 0 ? plane2[n/BeatW][n%BeatW] : 1'b0,
        plane1[n/BeatW][n%BeatW],
        plane0[n/BeatW][n%BeatW]
      };
    end
  endfunction

  // Bit-plane of the soft indices, zero past N
  function automatic void ref_soft_planes(ref_profile p, const ref byte unsigned index[],
                                          input int unsigned plane, output ref_word_t beats[]);
    /*verilator no_inline_task*/
    beats = new[((p.nb * p.z + BeatW - 1) / BeatW)];
    foreach (beats[b]) beats[b] = '0;
    foreach (index[n]) beats[n/BeatW][n%BeatW] = index[n][plane];
  endfunction

  // Soft read of a codeword with $urandom noise. A bit reads on the wrong
  // side with error_permille per mille.
  function automatic void ref_soft_read(
      ref_profile p, const ref ref_word_t codeword[], input int unsigned strobes,
      input int unsigned error_permille, output byte unsigned index[]);
    /*verilator no_inline_task*/
    int unsigned bits = (p.nb * p.z);
    int unsigned half = (strobes + 1) / 2;
    int unsigned depth;
    bit value;
    index = new[bits];
    for (int unsigned n = 0; n < bits; n++) begin
      value = codeword[n/BeatW][n%BeatW];

      // Pick the depth into the side: wrong bits mostly at the weakest
      // level, right bits mostly at the confident end
      if ($urandom_range(999) < error_permille) begin
        value = !value;
        depth = half - 1 - (($urandom_range(3) == 0) ? 1 : 0);
      end else begin
        depth = ($urandom_range(3) == 0) ? $urandom_range(half - 1) : 0;
      end
      index[n] = byte'(value ? strobes - depth : depth);
    end
  endfunction

  // Syndrome weight of the hard decisions of the APP
  function automatic int unsigned ref_soft_weight(ref_profile p, const ref int app[],
                                                  output ref_word_t plane[]);
    /*verilator no_inline_task*/
    plane = new[((p.nb * p.z + BeatW - 1) / BeatW)];
    foreach (plane[b]) plane[b] = '0;
    foreach (app[n]) plane[n/BeatW][n%BeatW] = (app[n] < 0);
    return ref_syndrome_weight(p, plane);
  endfunction

  function automatic ref_soft_result_t ref_soft_decode(
      ref_profile p, const ref byte unsigned index[], input int unsigned strobes,
      input llr_set_t llr, input int unsigned max_iter, input int unsigned norm);
    /*verilator no_inline_task*/
    ref_soft_result_t r;
    int unsigned z = p.z;
    int unsigned bits = (p.nb * p.z);
    int unsigned edges = p.entry_row.size();
    int app[];
    int msg[];
    int unsigned col_base[];
    int unsigned shift[];
    int unsigned row_first[SpecMaxRows];
    int unsigned row_count[SpecMaxRows];
    int unsigned bit_of[SpecMaxCols];
    int q[SpecMaxCols];
    int unsigned first, count, e, e1, n;
    int m1, m2, mag1, mag2, magnitude, value, updated;
    bit parity, product, clean;

    // Locals sit here rather than in the loops, because a build with
    // --x-initial unique randomizes a loop-local variable on every pass
    if (index.size() < bits) $fatal(1, "%0d soft indices for %0d bits", index.size(), bits);
    if (p.mb > SpecMaxRows || p.nb > SpecMaxCols)
      $fatal(1, "%s: %0d x %0d is past the profile limits", p.name, p.mb, p.nb);
    if (norm > SpecNormMax) $fatal(1, "normalization factor %0d above %0d", norm, SpecNormMax);

    // Start from the channel values
    app = new[bits];
    for (int unsigned b = 0; b < bits; b++)
    app[b] = ref_soft_channel(llr[index[b][SpecSoftIndexW-1:0]]) * SpecChanScale;
    msg = new[edges * z];
    foreach (msg[i]) msg[i] = 0;

    // Find the edges of each block row
    col_base = new[edges];
    shift = new[edges];
    foreach (row_count[i]) row_count[i] = 0;
    for (int unsigned i = 0; i < edges; i++) begin
      col_base[i] = p.entry_col[i] * z;
      shift[i] = p.entry_shift[i];
      if (row_count[p.entry_row[i]] == 0) row_first[p.entry_row[i]] = i;
      row_count[p.entry_row[i]]++;
      if (i > 0 && p.entry_row[i] < p.entry_row[i-1])
        $fatal(1, "%s: entries not grouped by block row", p.name);
    end

    r.iterations = 0;
    clean = 0;
    while (max_iter > 0 && !clean && r.iterations < max_iter) begin
      r.iterations++;
      clean = 1;
      for (int unsigned row = 0; row < p.mb; row++) begin
        first = row_first[row];
        count = row_count[row];
        for (int unsigned k = 0; k < z; k++) begin
          m1 = SpecMagMax + 1;
          m2 = SpecMagMax + 1;
          e1 = 0;
          parity = 0;
          product = 0;

          // Phase one: subtract the old message and find the minima
          for (int unsigned i = 0; i < count; i++) begin
            e = first + i;
            n = col_base[e] + (k + shift[e]) % z;
            bit_of[i] = n;
            parity ^= (app[n] < 0);
            q[i] = ref_sat(app[n] - msg[e*z+k], SpecAppMax);
            magnitude = (q[i] < 0) ? -q[i] : q[i];
            if (magnitude > SpecMagMax) magnitude = SpecMagMax;
            product ^= (q[i] < 0);
            if (magnitude < m1) begin
              m2 = m1;
              m1 = magnitude;
              e1 = i;
            end else if (magnitude < m2) begin
              m2 = magnitude;
            end
          end
          if (count == 1) m2 = SpecMagMax;
          if (parity) clean = 0;

          // Phase two: new messages and APP write-back
          mag1 = ref_soft_norm(m1, norm);
          mag2 = ref_soft_norm(m2, norm);
          for (int unsigned i = 0; i < count; i++) begin
            e = first + i;
            n = bit_of[i];
            value = (i == e1) ? mag2 : mag1;
            if (product ^ (q[i] < 0)) value = -value;
            msg[e*z+k] = value;
            updated = ref_sat(q[i] + value, SpecAppMax);
            if ((updated < 0) != (app[n] < 0)) clean = 0;
            app[n] = updated;
          end
        end
      end
    end

    // Check the final decisions unless a clean iteration has proved them
    r.final_weight = ref_soft_weight(p, app, r.bits);
    if (clean && r.final_weight != 0)
      $fatal(1, "%s: clean iteration %0d leaves weight %0d", p.name, r.iterations, r.final_weight);
    r.converged = (r.final_weight == 0);

    r.corrected = 0;
    for (int unsigned b = 0; b < bits; b++)
    if ((app[b] < 0) != ref_soft_hard_bit(int'(index[b]), strobes)) r.corrected++;
    return r;
  endfunction

  function automatic soft_result_t ref_to_soft_result(ctx_t ctx, ref_soft_result_t r);
    /*verilator no_inline_task*/
    soft_result_t s;
    s.ctx = ctx;
    s.converged = r.converged;
    s.iterations = IterW'(r.iterations);
    s.corrected = CorrW'(r.corrected);
    s.final_weight = SyndW'(r.final_weight);
    return s;
  endfunction

  // CRC-32 of the N / 8 bytes of a plane
  function automatic logic [31:0] ref_plane_crc(ref_profile p, const ref ref_word_t plane[]);
    /*verilator no_inline_task*/
    byte unsigned data[];
    data = new[(p.nb * p.z) / 8];
    foreach (data[j]) data[j] = plane[j/BeatBytes][8*(j%BeatBytes)+:8];
    return ref_crc32(data);
  endfunction

  function automatic void ref_read_planes(int fd, string path, int unsigned beats,
                                          output ref_word_t plane[]);
    /*verilator no_inline_task*/
    ref_word_t beat;
    plane = new[beats];
    foreach (plane[b]) begin
      if ($fscanf(fd, "%h", beat) != 1) $fatal(1, "%s: beat %0d missing", path, b);
      plane[b] = beat;
    end
  endfunction

  // Load frames first to first + limit - 1 of a file; the frames before
  // them are skipped line by line without being parsed
  function automatic ref_soft_set ref_load_soft(string path, int unsigned first = 0,
                                                int unsigned limit = 32'hFFFF_FFFF);
    /*verilator no_inline_task*/
    ref_soft_set s = new();
    int fd;
    int unsigned count;
    string line;
    fd = $fopen(path, "r");
    if (fd == 0) $fatal(1, "cannot open %s", path);
    if ($fgets(line, fd) == 0 || line.substr(0, 0) != "#")
      $fatal(1, "%s: missing generated-by line", path);
    if ($fgets(line, fd) == 0 || $sscanf(line, "frames %d beats %d", count, s.beats) != 2)
      $fatal(1, "%s: bad count line", path);
    s.first = first;
    for (int unsigned i = 0; i < first && i < count; i++) begin
      for (int unsigned l = 0; l < 1 + MaxReadSlots * s.beats; l++)
      if ($fgets(line, fd) == 0) $fatal(1, "%s: file ends in frame %0d", path, i);
    end
    for (int unsigned i = first; i < count && i - first < limit; i++) begin
      ref_soft_frame f = new();
      int values[8];
      int unsigned conv;
      string kind;

      // A frame line carries the expected results, a read line does not
      if ($fscanf(fd, " %s", kind) != 1 || (kind != "frame" && kind != "read"))
        $fatal(1, "%s: bad header of frame %0d", path, i);
      if ($fscanf(
              fd,
              " %d %d %d %d %d %d %d %d %d %d %d %d",
              f.cw_index,
              f.strobes,
              f.max_iter,
              f.norm,
              values[0],
              values[1],
              values[2],
              values[3],
              values[4],
              values[5],
              values[6],
              values[7]
          ) != 12)
        $fatal(1, "%s: bad header of frame %0d", path, i);
      f.has_expected = (kind == "frame");
      if (f.has_expected && $fscanf(
              fd,
              " %d %d %d %d %h",
              conv,
              f.exp_iterations,
              f.exp_corrected,
              f.exp_weight,
              f.exp_crc
          ) != 5)
        $fatal(1, "%s: bad results of frame %0d", path, i);
      foreach (values[v]) begin
        if (values[v] < SpecChanMin || values[v] > SpecChanMax)
          $fatal(1, "%s: channel value %0d of frame %0d out of range", path, values[v], i);
        f.llr[v] = llr_t'(values[v]);
      end
      f.exp_converged = (conv != 0);
      ref_read_planes(fd, path, s.beats, f.plane0);
      ref_read_planes(fd, path, s.beats, f.plane1);
      ref_read_planes(fd, path, s.beats, f.plane2);
      s.frames.push_back(f);
    end
    $fclose(fd);
    return s;
  endfunction

  /* verilator lint_on UNUSEDSIGNAL */
  /* verilator lint_on UNDRIVEN */
  /* verilator lint_on DECLFILENAME */

endpackage
