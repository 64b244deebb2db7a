// NAND die model

package ks_nand_pkg;
  import ks_pkg::*;
  import ks_nand_vt_pkg::*;

  localparam int unsigned MaxPages = ks_nand_vt_pkg::MaxPages;
  localparam int unsigned CwBeats = ks_nand_vt_pkg::CwBeats;

  typedef beat_t plane_t[$];

  // Programmed pages, forced planes and wordline buckets
  plane_t programmed[longint unsigned];
  plane_t forced[longint unsigned];
  int wordline_bucket[longint unsigned];

  function automatic longint unsigned page_key(int die, int row, int cw, int page);
    return (longint'(die) << 40) | (longint'(row) << 12) | (longint'(cw) << 4) | longint'(page);
  endfunction

  // Set every die to TLC at the given noise and forget every page
  function automatic void init(real sigma);
    ks_nand_vt_pkg::init(sigma);
    programmed.delete();
    forced.delete();
    wordline_bucket.delete();
  endfunction

  function automatic int num_pages(int die);
    return ks_nand_vt_pkg::num_pages(die);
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

  // Return this exact plane for every strobe of every read of the page
  function automatic void force_plane(int die, int row, int cw, int page, const ref beat_t data[$]);
    forced[page_key(die, row, cw, page)] = data;
  endfunction

  function automatic void unforce_plane(int die, int row, int cw, int page);
    forced.delete(page_key(die, row, cw, page));
  endfunction

  function automatic int bucket_of(int die, int row, int cw);
    return wordline_bucket.exists(wordline_key(die, row, cw)) ?
        wordline_bucket[wordline_key(die, row, cw)] : 0;
  endfunction

  // Offsets that centre a page's read levels on its drifted states
  function automatic offsets_t tracking_offsets(int die, int page, int bucket, int row = 0);
    return centre_offsets(die, row, page, bucket);
  endfunction

  // Read S strobe planes of one page, plane k at offset + (k - (S - 1) / 2) x spacing
  function automatic void read_planes(int die, int row, int cw, int page, offsets_t offsets,
                                      int strobes, int spacing, int beats, output beat_t planes[$]);
    longint unsigned key;
    beat_t pages[];
    int unsigned written;
    planes.delete();
    key = page_key(die, row, cw, page);
    if (forced.exists(key)) begin
      for (int k = 0; k < strobes; k++) begin
        for (int b = 0; b < beats; b++)
        planes.push_back(b < forced[key].size() ? forced[key][b] : '0);
      end
      return;
    end

    // Gather the wordline's written pages
    pages   = new[MaxPages * CwBeats];
    written = 0;
    for (int p = 0; p < num_pages(die); p++) begin
      longint unsigned pk;
      pk = page_key(die, row, cw, p);
      if (!programmed.exists(pk)) continue;
      written |= 1 << p;
      for (int b = 0; b < CwBeats; b++) begin
        pages[p*CwBeats+b] = b < programmed[pk].size() ? programmed[pk][b] : '1;
      end
    end
    sense(die, row, cw, page, bucket_of(die, row, cw), pages, written, offsets, strobes, spacing,
          beats, planes);
  endfunction

  // Read one page at the given offsets
  function automatic void read_plane(int die, int row, int cw, int page, offsets_t offsets,
                                     int beats, output beat_t plane[$]);
    read_planes(die, row, cw, page, offsets, 1, 0, beats, plane);
  endfunction

endpackage
