// NAND die model

package ks_nand_pkg;
  import ks_pkg::*;

  localparam int unsigned CellsPerCw = MaxCols * MaxZ;
  localparam int unsigned CwBeats = CellsPerCw / BeatW;
  localparam int unsigned GaussBits = 16;
  localparam int unsigned GaussSize = 1 << GaussBits;
  localparam int unsigned MaxStates = 16;
  localparam int unsigned MaxPages = 4;

  typedef enum int {
    MediaTlc = 0,
    MediaQlc = 1
  } media_e;

  typedef beat_t plane_t[$];

  // Gray codes, page p in bit p, state 0 erased with every bit one
  localparam int TlcGray[8] = '{7, 3, 1, 0, 2, 6, 4, 5};
  localparam int QlcGray[16] = '{15, 14, 12, 13, 9, 8, 0, 4, 6, 2, 10, 11, 3, 1, 5, 7};

  // Per-die settings
  media_e die_media[MaxDies];
  real die_sigma[MaxDies];

  // Retention drift of the top state and sigma growth by bucket
  real tlc_drift[4] = '{0.0, 5.0, 10.0, 16.0};
  real qlc_drift[4] = '{0.0, 3.0, 6.0, 10.0};
  real sigma_growth[4] = '{1.0, 1.1, 1.2, 1.3};

  // Model seed mixed into every cell hash
  longint unsigned model_seed = 64'h4B53_4C44_0000_0001;

  // Programmed pages, forced planes and wordline buckets
  plane_t programmed[longint unsigned];
  plane_t forced[longint unsigned];
  int wordline_bucket[longint unsigned];

  real gauss[GaussSize];
  bit initialized = 0;

  // Inverse normal CDF by Acklam's rational approximation
  function automatic real inv_norm(real p);
    real a[6] = '{
        -3.969683028665376e+01,
        2.209460984245205e+02,
        -2.759285104469687e+02,
        1.383577518672690e+02,
        -3.066479806614716e+01,
        2.506628277459239e+00
    };
    real b[5] = '{
        -5.447609879822406e+01,
        1.615858368580409e+02,
        -1.556989798598866e+02,
        6.680131188771972e+01,
        -1.328068155288572e+01
    };
    real c[6] = '{
        -7.784894002430293e-03,
        -3.223964580411365e-01,
        -2.400758277161838e+00,
        -2.549671010638994e+00,
        4.374664141464968e+00,
        2.938163982698783e+00
    };
    real d[4] = '{
        7.784695709041462e-03,
        3.224671290700398e-01,
        2.445134137142996e+00,
        3.754408661907416e+00
    };
    real q, r;
    if (p < 0.02425) begin
      q = $sqrt(-2.0 * $ln(p));
      return (((((c[0] * q + c[1]) * q + c[2]) * q + c[3]) * q + c[4]) * q + c[5]) /
          ((((d[0] * q + d[1]) * q + d[2]) * q + d[3]) * q + 1.0);
    end
    if (p > 1.0 - 0.02425) begin
      q = $sqrt(-2.0 * $ln(1.0 - p));
      return -(((((c[0] * q + c[1]) * q + c[2]) * q + c[3]) * q + c[4]) * q + c[5]) /
          ((((d[0] * q + d[1]) * q + d[2]) * q + d[3]) * q + 1.0);
    end
    q = p - 0.5;
    r = q * q;
    return (((((a[0] * r + a[1]) * r + a[2]) * r + a[3]) * r + a[4]) * r + a[5]) * q /
        (((((b[0] * r + b[1]) * r + b[2]) * r + b[3]) * r + b[4]) * r + 1.0);
  endfunction

  // Mix 64 bits (splitmix64 finalizer)
  function automatic longint unsigned mix64(longint unsigned x);
    longint unsigned z;
    z = x + 64'h9E37_79B9_7F4A_7C15;
    z = (z ^ (z >> 30)) * 64'hBF58_476D_1CE4_E5B9;
    z = (z ^ (z >> 27)) * 64'h94D0_49BB_1331_11EB;
    return z ^ (z >> 31);
  endfunction

  function automatic longint unsigned page_key(int die, int row, int cw, int page);
    return (longint'(die) << 40) | (longint'(row) << 12) | (longint'(cw) << 4) | longint'(page);
  endfunction

  function automatic longint unsigned wordline_key(int die, int row, int cw);
    return page_key(die, row, cw, 0) >> 4;
  endfunction

  // Build the tables and set every die to TLC at the given sigma
  function automatic void init(real sigma);
    for (int k = 0; k < GaussSize; k++) begin
      gauss[k] = inv_norm((real'(k) + 0.5) / real'(GaussSize));
    end
    for (int d = 0; d < MaxDies; d++) begin
      die_media[d] = MediaTlc;
      die_sigma[d] = sigma;
    end
    programmed.delete();
    forced.delete();
    wordline_bucket.delete();
    initialized = 1;
  endfunction

  function automatic int num_states(int die);
    return die_media[die] == MediaQlc ? 16 : 8;
  endfunction

  function automatic int num_pages(int die);
    return die_media[die] == MediaQlc ? 4 : 3;
  endfunction

  function automatic int gray_code(int die, int state);
    return die_media[die] == MediaQlc ? QlcGray[state] : TlcGray[state];
  endfunction

  // Mean threshold voltage of a fresh state, in DAC steps
  function automatic real state_mean(int die, int state);
    real gap;
    gap = die_media[die] == MediaQlc ? 16.0 : 32.0;
    if (state == 0) return -2.0 * gap;
    return gap * real'(state);
  endfunction

  // Program a codeword into one page of a wordline
  function automatic void program_page(int die, int row, int cw, int page, const ref beat_t data[$],
                                       input int bucket = 0);
    programmed[page_key(die, row, cw, page)] = data;
    wordline_bucket[wordline_key(die, row, cw)] = bucket;
  endfunction

  function automatic void erase_wordline(int die, int row, int cw);
    for (int p = 0; p < MaxPages; p++) begin
      programmed.delete(page_key(die, row, cw, p));
      forced.delete(page_key(die, row, cw, p));
    end
    wordline_bucket.delete(wordline_key(die, row, cw));
  endfunction

  // Return this exact plane for every read of the page
  function automatic void force_plane(int die, int row, int cw, int page, const ref beat_t data[$]);
    forced[page_key(die, row, cw, page)] = data;
  endfunction

  function automatic void unforce_plane(int die, int row, int cw, int page);
    forced.delete(page_key(die, row, cw, page));
  endfunction

  // Offsets that move a page's read levels to the middle of the drifted states
  function automatic offsets_t tracking_offsets(int die, int page, int bucket);
    offsets_t o;
    int states;
    int n;
    real drift;
    o = '0;
    states = num_states(die);
    drift = die_media[die] == MediaQlc ? qlc_drift[bucket] : tlc_drift[bucket];
    n = 0;
    for (int s = 1; s < states && n < NumOffsets; s++) begin
      if (((gray_code(die, s) ^ gray_code(die, s - 1)) >> page) & 1) begin
        o[n] = OffsetW'(-$rtoi(drift * (real'(2 * s - 1) / 2.0) / real'(states - 1) + 0.5));
        n++;
      end
    end
    return o;
  endfunction

  // Read one page at the given offsets
  function automatic void read_plane(int die, int row, int cw, int page, offsets_t offsets,
                                     int beats, ref beat_t plane[$]);
    longint unsigned key;
    longint unsigned wl_seed;
    int states, pages, bucket, nthr;
    real vth[4];
    real mean[MaxStates];
    real sigma[MaxStates];
    int state_of_code[MaxStates];
    bit is_programmed[MaxPages];
    bit any_programmed;
    beat_t page_data[MaxPages][CwBeats];
    beat_t beat;
    real drift;

    plane.delete();
    key = page_key(die, row, cw, page);
    if (forced.exists(key)) begin
      for (int b = 0; b < beats; b++) begin
        plane.push_back(b < forced[key].size() ? forced[key][b] : '0);
      end
      return;
    end

    states = num_states(die);
    pages = num_pages(die);
    bucket = wordline_bucket.exists(wordline_key(die, row, cw)) ?
        wordline_bucket[wordline_key(die, row, cw)] : 0;
    drift = die_media[die] == MediaQlc ? qlc_drift[bucket] : tlc_drift[bucket];

    // Place the states and the page's read levels
    // Scale sigma with the state gap so that both media see similar error rates
    for (int s = 0; s < states; s++) begin
      state_of_code[gray_code(die, s)] = s;
      mean[s] = state_mean(die, s);
      sigma[s] = die_sigma[die] * state_mean(die, 1) / 32.0 * sigma_growth[bucket];
      if (s == 0) sigma[s] = 2.0 * die_sigma[die] * state_mean(die, 1) / 32.0;
      else mean[s] -= drift * real'(s) / real'(states - 1);
    end
    nthr = 0;
    if (page < pages) begin
      for (int s = 1; s < states; s++) begin
        if (((gray_code(die, s) ^ gray_code(die, s - 1)) >> page) & 1) begin
          vth[nthr] = (state_mean(die, s - 1) + state_mean(die, s)) / 2.0 + real'(offsets[nthr]);
          nthr++;
        end
      end
    end
    any_programmed = 0;
    for (int p = 0; p < MaxPages; p++) begin
      is_programmed[p] = p < pages && programmed.exists(page_key(die, row, cw, p));
      any_programmed |= is_programmed[p];
      for (int b = 0; b < CwBeats; b++) begin
        page_data[p][b] = '1;
        if (is_programmed[p] && b < programmed[page_key(die, row, cw, p)].size()) begin
          page_data[p][b] = programmed[page_key(die, row, cw, p)][b];
        end
      end
    end

    wl_seed = mix64(model_seed ^ (wordline_key(die, row, cw) * 64'hD6E8_FEB8_6659_FD93));
    for (int b = 0; b < beats; b++) begin
      beat = '0;
      for (int j = 0; j < BeatW; j++) begin
        int i;
        longint unsigned h;
        int code;
        int s;
        int above;
        real vt;
        i = b * BeatW + j;
        if (i >= CellsPerCw) break;
        h = mix64(wl_seed ^ longint'(i));

        // Find the cell's state from every page of the wordline
        code = 0;
        for (int p = 0; p < pages; p++) begin
          bit v;
          if (is_programmed[p]) begin
            v = page_data[p][b][j];
          end else if (any_programmed) begin
            v = h[GaussBits+p];
          end else begin
            v = 1'b1;
          end
          code |= int'(v) << p;
        end
        s = state_of_code[code];

        // Sense against the page's read levels
        vt = mean[s] + sigma[s] * gauss[h[GaussBits-1:0]];
        above = 0;
        for (int t = 0; t < nthr; t++) begin
          if (vt > vth[t]) above++;
        end
        beat[j] = (page < pages) ? ~above[0] : h[GaussBits+4];
      end
      plane.push_back(beat);
    end
  endfunction

endpackage
