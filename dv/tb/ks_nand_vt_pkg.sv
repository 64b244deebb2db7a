// NAND cell threshold voltages

package ks_nand_vt_pkg;
  import ks_pkg::*;

  localparam int unsigned CellsPerCw = MaxCols * MaxZ;
  localparam int unsigned CwBeats = CellsPerCw / BeatW;
  localparam int unsigned GaussBits = 16;
  localparam int unsigned GaussSize = 1 << GaussBits;
  localparam int unsigned MaxStates = 16;
  localparam int unsigned MaxPages = 4;
  localparam int unsigned MaxThresholds = 4;
  localparam int unsigned MaxStrobes = 7;

  typedef enum int {
    MediaTlc = 0,
    MediaQlc = 1
  } media_e;

  // Gray codes with page p in bit p; state 0 is erased and reads all ones
  localparam int TlcGray[8] = '{7, 3, 1, 0, 2, 6, 4, 5};
  localparam int QlcGray[16] = '{15, 14, 12, 13, 9, 8, 0, 4, 6, 2, 10, 11, 3, 1, 5, 7};

  // Per-die media, noise and common shift of every programmed state, in DAC steps
  media_e die_media[MaxDies];
  real die_sigma[MaxDies];
  real die_shift[MaxDies];

  // Retention drift of the top state by die and block, in DAC steps
  real block_drift[longint unsigned];
  int unsigned block_shift = 10;

  // Retention drift of the top state and noise growth by descriptor bucket
  real tlc_drift[4] = '{0.0, 5.0, 10.0, 16.0};
  real qlc_drift[4] = '{0.0, 3.0, 6.0, 10.0};
  real sigma_growth[4] = '{1.0, 1.1, 1.2, 1.3};

  // Noise growth per DAC step of block drift
  real drift_growth = 0.02;

  longint unsigned model_seed = 64'h4B53_4C44_0000_0001;

  real gauss[GaussSize];
  bit tables_built = 0;

  // One wordline's states and sensing levels
  typedef struct {
    int  states;
    real mean[MaxStates];
    real sigma[MaxStates];
    int  state_of_code[MaxStates];
  } layout_t;

  // Inverse normal CDF (Acklam's rational approximation)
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

  // Normal CDF through erfc (Chebyshev fit, fractional error below 1.2e-7)
  function automatic real norm_cdf(real x);
    real z, t, e;
    z = (x < 0.0 ? -x : x) / $sqrt(2.0);
    t = 1.0 / (1.0 + 0.5 * z);
    e = t * $exp(-z * z - 1.26551223 + t * (1.00002368 + t * (0.37409196 + t * (0.09678418 +
        t * (-0.18628806 + t * (0.27886807 + t * (-1.13520398 + t * (1.48851587 +
        t * (-0.82215223 + t * 0.17087277)))))))));
    return x < 0.0 ? 0.5 * e : 1.0 - 0.5 * e;
  endfunction

  // Mix 64 bits (splitmix64 finalizer)
  function automatic longint unsigned mix64(longint unsigned x);
    longint unsigned z;
    z = x + 64'h9E37_79B9_7F4A_7C15;
    z = (z ^ (z >> 30)) * 64'hBF58_476D_1CE4_E5B9;
    z = (z ^ (z >> 27)) * 64'h94D0_49BB_1331_11EB;
    return z ^ (z >> 31);
  endfunction

  function automatic longint unsigned wordline_key(int die, int row, int cw);
    return (longint'(die) << 36) | (longint'(row) << 8) | longint'(cw);
  endfunction

  function automatic longint unsigned block_key(int die, int row);
    return (longint'(die) << 32) | longint'(row >> block_shift);
  endfunction

  // Set every die to TLC at one noise level with no shift or retention drift
  function automatic void init(real sigma);
    if (!tables_built) begin
      for (int k = 0; k < GaussSize; k++) begin
        gauss[k] = inv_norm((real'(k) + 0.5) / real'(GaussSize));
      end
      tables_built = 1;
    end
    for (int d = 0; d < MaxDies; d++) begin
      die_media[d] = MediaTlc;
      die_sigma[d] = sigma;
      die_shift[d] = 0.0;
    end
    block_drift.delete();
  endfunction

  function automatic int media_states(media_e media);
    return media == MediaQlc ? 16 : 8;
  endfunction

  function automatic int media_pages(media_e media);
    return media == MediaQlc ? 4 : 3;
  endfunction

  function automatic int media_gray(media_e media, int state);
    return media == MediaQlc ? QlcGray[state] : TlcGray[state];
  endfunction

  function automatic int num_states(int die);
    return media_states(die_media[die]);
  endfunction

  function automatic int num_pages(int die);
    return media_pages(die_media[die]);
  endfunction

  function automatic int gray_code(int die, int state);
    return media_gray(die_media[die], state);
  endfunction

  // Mean threshold voltage of a fresh state, in DAC steps
  function automatic real fresh_mean(media_e media, int state);
    real gap;
    gap = media == MediaQlc ? 16.0 : 32.0;
    if (state == 0) return -2.0 * gap;
    return gap * real'(state);
  endfunction

  // Nominal read levels of a page type, one per Gray transition, in ascending order
  function automatic int page_levels(media_e media, int page, output real level[MaxThresholds]);
    int n;
    n = 0;
    foreach (level[t]) level[t] = 0.0;
    if (page >= media_pages(media)) return 0;
    for (int s = 1; s < media_states(media); s++) begin
      if (((media_gray(media, s) ^ media_gray(media, s - 1)) >> page) & 1) begin
        level[n] = (fresh_mean(media, s - 1) + fresh_mean(media, s)) / 2.0;
        n++;
      end
    end
    return n;
  endfunction

  function automatic int num_thresholds(int die, int page);
    real level[MaxThresholds];
    return page_levels(die_media[die], page, level);
  endfunction

  // Retention drift of the top state of a wordline
  function automatic real total_drift(int die, int row, int bucket);
    real drift;
    drift = die_media[die] == MediaQlc ? qlc_drift[bucket] : tlc_drift[bucket];
    if (block_drift.exists(block_key(die, row))) drift += block_drift[block_key(die, row)];
    return drift;
  endfunction

  // Place the states of one wordline
  function automatic layout_t layout_of(media_e media, real sigma, real shift, real drift,
                                        real growth);
    layout_t l;
    real unit;
    l.states = media_states(media);
    unit = fresh_mean(media, 1) / 32.0;
    for (int s = 0; s < l.states; s++) begin
      l.state_of_code[media_gray(media, s)] = s;
      l.mean[s] = fresh_mean(media, s);
      l.sigma[s] = sigma * unit * growth;
      if (s == 0) begin
        l.sigma[s] = 2.0 * sigma * unit;
      end else begin
        l.mean[s] -= drift * real'(s) / real'(l.states - 1);
        l.mean[s] += shift;
      end
    end
    return l;
  endfunction

  function automatic layout_t wordline_layout(int die, int row, int bucket);
    real drift, growth, extra;
    drift  = total_drift(die, row, bucket);
    extra  = block_drift.exists(block_key(die, row)) ? block_drift[block_key(die, row)] : 0.0;
    growth = sigma_growth[bucket] + drift_growth * extra;
    return layout_of(die_media[die], die_sigma[die], die_shift[die], drift, growth);
  endfunction

  // Set the retention drift of one block
  function automatic void set_retention(int die, int row, real drift);
    block_drift[block_key(die, row)] = drift;
  endfunction

  // Offsets that put each read level of a page midway between its drifted states
  function automatic offsets_t centre_offsets(int die, int row, int page, int bucket);
    offsets_t o;
    layout_t l;
    int n;
    o = '0;
    l = wordline_layout(die, row, bucket);
    n = 0;
    for (int s = 1; s < l.states && n < NumOffsets; s++) begin
      if (((gray_code(die, s) ^ gray_code(die, s - 1)) >> page) & 1) begin
        real ideal, nominal, delta;
        ideal = (l.mean[s-1] + l.mean[s]) / 2.0;
        nominal = (fresh_mean(die_media[die], s - 1) + fresh_mean(die_media[die], s)) / 2.0;
        delta = ideal - nominal;
        o[n] = OffsetW'(delta < 0.0 ? -$rtoi(-delta + 0.5) : $rtoi(delta + 0.5));
        n++;
      end
    end
    return o;
  endfunction

  // Expected raw bit error rate of a hard read, over uniformly used states
  function automatic real raw_ber_of(media_e media, int page, real sigma, real shift, real drift,
                                     offsets_t offsets, real growth = 1.0);
    layout_t l;
    real level[MaxThresholds];
    int n;
    real errors;
    l = layout_of(media, sigma, shift, drift, growth);
    n = page_levels(media, page, level);
    for (int t = 0; t < n; t++) level[t] += real'(offsets[t]);
    errors = 0.0;
    for (int s = 0; s < l.states; s++) begin
      int want;
      want = (media_gray(media, s) >> page) & 1;
      for (int k = 0; k <= n; k++) begin
        real low, high;
        int bit_read;
        low = k == 0 ? 0.0 : norm_cdf((level[k-1] - l.mean[s]) / l.sigma[s]);
        high = k == n ? 1.0 : norm_cdf((level[k] - l.mean[s]) / l.sigma[s]);
        bit_read = 1 - (k & 1);
        if (bit_read != want) errors += high - low;
      end
    end
    return errors / real'(l.states);
  endfunction

  // Noise level at which a centred hard read of a fresh page sees the given raw BER
  function automatic real sigma_for_ber(media_e media, int page, real ber);
    real low, high, mid;
    offsets_t zero;
    zero = '0;
    low  = 0.01;
    high = 40.0;
    repeat (60) begin
      mid = (low + high) / 2.0;
      if (raw_ber_of(media, page, mid, 0.0, 0.0, zero) < ber) low = mid;
      else high = mid;
    end
    return (low + high) / 2.0;
  endfunction

  // Set one die's noise for a raw BER on a page type, with no shift
  function automatic void set_die_ber(int die, int page, real ber);
    die_sigma[die] = sigma_for_ber(die_media[die], page, ber);
    die_shift[die] = 0.0;
  endfunction

  // Hash of one cell; bits 15:0 pick its noise, bits 16 up fill unwritten pages
  function automatic longint unsigned cell_hash(longint unsigned wl_seed, int cell_index);
    return mix64(wl_seed ^ longint'(cell_index));
  endfunction

  function automatic longint unsigned wordline_seed(int die, int row, int cw);
    return mix64(model_seed ^ (wordline_key(die, row, cw) * 64'hD6E8_FEB8_6659_FD93));
  endfunction

  // Sense one wordline page with S strobes around every read level of the page.
  // pages holds MaxPages x CwBeats beats, page p from beat p x CwBeats, and a page whose
  // bit is clear in written is random unless no page is written (erased wordline).
  // Plane k of the result is the strobe at offset + (k - (S - 1) / 2) x spacing.
  function automatic void sense(int die, int row, int cw, int page, int bucket,
                                const ref beat_t pages[], input int unsigned written,
                                input offsets_t offsets, input int strobes, input int spacing,
                                input int beats, output beat_t planes[$]);
    layout_t l;
    real level[MaxThresholds];
    real strobe_level[MaxStrobes][MaxThresholds];
    int n, page_count;
    longint unsigned wl_seed;
    planes.delete();
    l = wordline_layout(die, row, bucket);
    n = page_levels(die_media[die], page, level);
    page_count = num_pages(die);
    for (int k = 0; k < strobes; k++) begin
      for (int t = 0; t < n; t++) begin
        strobe_level[k][t] = level[t] + real'(offsets[t]) + real'((k - (strobes - 1) / 2) * spacing);
      end
    end
    wl_seed = wordline_seed(die, row, cw);
    for (int b = 0; b < strobes * beats; b++) planes.push_back('0);
    for (int b = 0; b < beats; b++) begin
      for (int j = 0; j < BeatW; j++) begin
        int cell_index, code, state;
        longint unsigned h;
        real vt;
        cell_index = b * BeatW + j;
        if (cell_index >= CellsPerCw) break;
        h = cell_hash(wl_seed, cell_index);

        // Find the cell's state from every page of the wordline
        code = 0;
        for (int p = 0; p < page_count; p++) begin
          bit v;
          if ((written >> p) & 1) v = pages[p*CwBeats+b][j];
          else if (written != 0) v = h[GaussBits+p];
          else v = 1'b1;
          code |= int'(v) << p;
        end
        state = l.state_of_code[code];
        vt = l.mean[state] + l.sigma[state] * gauss[h[GaussBits-1:0]];

        // Count the page's levels below the cell at each strobe
        for (int k = 0; k < strobes; k++) begin
          int above;
          above = 0;
          for (int t = 0; t < n; t++) if (vt > strobe_level[k][t]) above++;
          planes[k*beats+b][j] = page < page_count ? ~above[0] : h[GaussBits+4];
        end
      end
    end
  endfunction

  // Hard read of one codeword written alone on a page type, the other pages random
  function automatic void hard_read(int die, int row, int cw, int page, int bucket,
                                    const ref beat_t data[$], input offsets_t offsets,
                                    output beat_t plane[$]);
    beat_t pages[];
    pages = new[MaxPages * CwBeats];
    foreach (data[b]) if (b < CwBeats) pages[page*CwBeats+b] = data[b];
    sense(die, row, cw, page, bucket, pages, 1 << page, offsets, 1, 0, CwBeats, plane);
  endfunction

  // Soft indices (strobes that read one) of one codeword written alone on a page type
  function automatic void soft_indices(
      int die, int row, int cw, int page, int bucket, const ref beat_t data[$],
      input offsets_t offsets, input int strobes, input int spacing, output byte unsigned index[]);
    beat_t pages[];
    beat_t planes[$];
    int beats;
    pages = new[MaxPages * CwBeats];
    foreach (data[b]) if (b < CwBeats) pages[page*CwBeats+b] = data[b];
    beats = data.size() == 0 || data.size() > CwBeats ? CwBeats : data.size();
    sense(die, row, cw, page, bucket, pages, 1 << page, offsets, strobes, spacing, beats, planes);
    index = new[beats * BeatW];
    foreach (index[i]) begin
      index[i] = 0;
      for (int k = 0; k < strobes; k++) index[i] += planes[k*beats+i/BeatW][i%BeatW];
    end
  endfunction

endpackage
