// Encodable profiles and the program acquire port

function automatic string prog_text(input enc_acquire_rsp_t rsp);
  return $sformatf(
      "ok %0b valid %0b encodable %0b gen %0d (%0d,%0d,%0d) a %0d b %0d r %0d",
      rsp.ok,
      rsp.valid,
      rsp.encodable,
      rsp.gen,
      rsp.geom.mb,
      rsp.geom.nb,
      rsp.geom.z,
      rsp.parity.shift_a,
      rsp.parity.shift_b,
      rsp.parity.row_r
  );
endfunction

// Decide from the whole entry list whether the parity part, block columns kb
// to nb - 1, has the encoder's structure, and give its shifts and row r
function automatic bit spec_encodable(input geom_t geom, input entry_t entries[$],
                                      output parity_info_t parity);
  int unsigned mb;
  int unsigned kb;
  int unsigned rows[MaxRows][$];
  int unsigned shifts[MaxRows][$];
  int top;
  int bottom;
  int middle;
  parity = '0;
  mb = geom.mb;
  kb = int'(geom.nb) - int'(geom.mb);
  if (mb < 3) return 1'b0;
  foreach (entries[i]) begin
    if (entries[i].col >= kb) begin
      rows[entries[i].col-kb].push_back(entries[i].row);
      shifts[entries[i].col-kb].push_back(entries[i].shift);
    end
  end

  // Column kb: rows 0 and mb - 1 with one shift a, one row r between them
  if (rows[0].size() != 3) return 1'b0;
  top = -1;
  bottom = -1;
  middle = -1;
  for (int k = 0; k < 3; k++) begin
    if (rows[0][k] == 0) top = k;
    else if (rows[0][k] == mb - 1) bottom = k;
    else middle = k;
  end
  if (top < 0 || bottom < 0 || middle < 0) return 1'b0;
  if (shifts[0][top] != shifts[0][bottom]) return 1'b0;
  if (rows[0][middle] == 0 || rows[0][middle] >= mb - 1) return 1'b0;

  // Column kb + j: rows j - 1 and j, both of shift 0
  for (int unsigned j = 1; j < mb; j++) begin
    bit upper;
    bit lower;
    if (rows[j].size() != 2) return 1'b0;
    upper = 1'b0;
    lower = 1'b0;
    for (int k = 0; k < 2; k++) begin
      if (shifts[j][k] != 0) return 1'b0;
      if (rows[j][k] == j - 1) upper = 1'b1;
      if (rows[j][k] == j) lower = 1'b1;
    end
    if (!upper || !lower) return 1'b0;
  end
  parity = '{
      shift_a: shift_t'(shifts[0][top]),
      shift_b: shift_t'(shifts[0][middle]),
      row_r: block_row_t'(rows[0][middle])
  };
  return 1'b1;
endfunction

// Make a profile of the encoder's structure. Payload columns get exactly
// degree circulants each when degree is set, else each row gets up to
// payload_max of them. Entries of a row are shuffled, parity ones included.
task automatic encodable_code(input int unsigned mb, input int unsigned kb, input int unsigned z,
                              input int unsigned r, input int unsigned a, input int unsigned b,
                              input int unsigned degree, input int unsigned payload_max,
                              output geom_t geom, output entry_t entries[$]);
  entry_t line[MaxRows][$];
  entries.delete();
  geom = '{mb: 4'(mb), nb: 8'(mb + kb), z: 9'(z)};
  if (degree != 0) begin
    for (int unsigned c = 0; c < kb; c++) begin
      int unsigned picks[$];
      for (int unsigned row = 0; row < mb; row++) picks.push_back(row);
      picks.shuffle();
      for (int unsigned k = 0; k < degree && k < mb; k++) begin
        line[picks[k]].push_back('{row: picks[k], col: c, shift: $urandom_range(0, z - 1)});
      end
    end
  end else begin
    for (int unsigned row = 0; row < mb; row++) begin
      int unsigned cols[$];
      int unsigned count;
      for (int unsigned c = 0; c < kb; c++) cols.push_back(c);
      cols.shuffle();
      count = $urandom_range(0, payload_max < kb ? payload_max : kb);
      for (int unsigned k = 0; k < count; k++) begin
        line[row].push_back('{row: row, col: cols[k], shift: $urandom_range(0, z - 1)});
      end
    end
  end
  for (int unsigned row = 0; row < mb; row++) begin
    if (row == 0 || row == mb - 1) line[row].push_back('{row: row, col: kb, shift: a});
    if (row == r) line[row].push_back('{row: row, col: kb, shift: b});
    if (row >= 1) line[row].push_back('{row: row, col: kb + row, shift: 0});
    if (row + 1 < mb) line[row].push_back('{row: row, col: kb + row + 1, shift: 0});
    line[row].shuffle();
    entries = {entries, line[row]};
  end
endtask

// Make a random encodable profile of mb rows
task automatic random_encodable(input int unsigned mb, output geom_t geom,
                                output entry_t entries[$]);
  int unsigned kb;
  int unsigned z;
  kb = $urandom_range(1, 24);
  z = ZStep * $urandom_range(MinZ / ZStep, MAX_Z / ZStep);
  encodable_code(mb, kb, z, $urandom_range(1, mb - 2), $urandom_range(0, z - 1),
                 $urandom_range(0, z - 1), 0, 6, geom, entries);
endtask

function automatic int find_entry(input entry_t entries[$], input int unsigned row,
                                  input int unsigned col);
  foreach (entries[i]) begin
    if (entries[i].row == row && entries[i].col == col) return i;
  end
  return -1;
endfunction

// Insert an entry at a random place among the entries of its row
task automatic insert_entry(inout entry_t entries[$], input entry_t e);
  int first;
  int last;
  first = -1;
  last  = -1;
  foreach (entries[i]) begin
    if (entries[i].row == e.row) begin
      if (first < 0) first = i;
      last = i;
    end
  end
  if (first < 0) begin
    tb_fail($sformatf("no row %0d to insert into", e.row));
    return;
  end
  entries.insert($urandom_range(first, last + 1), e);
endtask

task automatic remove_entry(inout entry_t entries[$], input int unsigned row,
                            input int unsigned col);
  int index;
  index = find_entry(entries, row, col);
  tb_check(index >= 0, $sformatf("entry (%0d, %0d) present to remove", row, col));
  if (index >= 0) entries.delete(index);
endtask

task automatic move_entry(inout entry_t entries[$], input int unsigned row,
                          input int unsigned col, input int unsigned new_row);
  entry_t e;
  int index;
  index = find_entry(entries, row, col);
  tb_check(index >= 0 && find_entry(entries, new_row, col) < 0, $sformatf(
           "entry (%0d, %0d) can move to row %0d", row, col, new_row));
  if (index < 0) return;
  e = entries[index];
  entries.delete(index);
  e.row = new_row;
  insert_entry(entries, e);
endtask

task automatic set_shift(inout entry_t entries[$], input int unsigned row, input int unsigned col,
                         input int unsigned shift);
  int index;
  index = find_entry(entries, row, col);
  tb_check(index >= 0, $sformatf("entry (%0d, %0d) present to shift", row, col));
  if (index >= 0) entries[index].shift = shift;
endtask

// Read PROF_ENCODABLE and PROF_VALID, then acquire the profile once on each
// client and release what was granted. The model checks every answer.
task automatic check_profile(input int unsigned p);
  logic [31:0] rdata;
  reg_read(AddrProfEncodable, rdata);
  reg_read(AddrProfValid, rdata);
  acq_queue[ProgClient].push_back(4'(p));
  acq_queue[ReadClient].push_back(4'(p));
  drain("acquires of the profile");
  release_all(ProgClient);
  release_all(ReadClient);
  drain("releases of the profile");
endtask

// Load a profile, commit it and check it, with the encodable bit the case intends
task automatic load_and_check(input int unsigned p, input geom_t geom, input entry_t entries[$],
                              input bit want, input string what);
  parity_info_t parity;
  bit model_says;
  model_says = spec_encodable(geom, entries, parity);
  tb_check(model_says == want, $sformatf("%s: the case is %sencodable", what, want ? "" : "not "));
  load_profile(p, geom, entries, 1'b1);
  tb_check(prof_enc[p] == want && prof_valid[p], $sformatf(
           "%s: profile %0d committed, encodable %0b", what, p, want));
  check_profile(p);
  tb_check(prog_answers[$].valid && prog_answers[$].ok == want, $sformatf(
           "%s: program acquire answered valid, ok %0b", what, want));
endtask

// Break each rule of the structure once, on profiles of several sizes
task automatic test_enc_rules();
  geom_t geom;
  entry_t entries[$];
  entry_t base[$];
  int unsigned slot;
  slot = 0;

  for (int unsigned round = 0; round < 3; round++) begin
    int unsigned mb;
    int unsigned kb;
    int unsigned j;
    int unsigned other;
    parity_info_t parity;
    mb = round == 0 ? 4 : round == 1 ? MaxRows : $urandom_range(5, MaxRows - 1);
    $display("[%0d] enc_rules: round %0d with mb = %0d", cycle, round, mb);
    random_encodable(mb, geom, base);
    void'(spec_encodable(geom, base, parity));
    kb = int'(geom.nb) - mb;
    load_and_check(slot++ % NumProfiles, geom, base, 1'b1, "base profile");

    // Column kb without its third circulant, or with a fourth
    entries = base;
    remove_entry(entries, parity.row_r, kb);
    load_and_check(slot++ % NumProfiles, geom, entries, 1'b0, "third circulant missing");
    entries = base;
    other = parity.row_r == 1 ? 2 : 1;
    insert_entry(entries, '{row: other, col: kb, shift: $urandom_range(0, geom.z - 1)});
    load_and_check(slot++ % NumProfiles, geom, entries, 1'b0, "fourth circulant in column kb");
    entries = base;
    remove_entry(entries, 0, kb);
    load_and_check(slot++ % NumProfiles, geom, entries, 1'b0, "row 0 missing in column kb");
    entries = base;
    remove_entry(entries, mb - 1, kb);
    load_and_check(slot++ % NumProfiles, geom, entries, 1'b0, "last row missing in column kb");

    // Shift a of row 0 and the last row differ, the odd one out in either row
    entries = base;
    set_shift(entries, mb - 1, kb, (parity.shift_a + 1) % geom.z);
    load_and_check(slot++ % NumProfiles, geom, entries, 1'b0, "last row's shift differs from a");
    entries = base;
    set_shift(entries, 0, kb, (parity.shift_a + 1 + $urandom_range(0, geom.z - 2)) % geom.z);
    load_and_check(slot++ % NumProfiles, geom, entries, 1'b0, "row 0's shift differs");

    // Row r at 0 or mb - 1, with the shift a pair moved to the row between
    entries = base;
    set_shift(entries, 0, kb, (parity.shift_a + 1) % geom.z);
    set_shift(entries, parity.row_r, kb, parity.shift_a);
    load_and_check(slot++ % NumProfiles, geom, entries, 1'b0, "odd shift in row 0, so r = 0");
    entries = base;
    set_shift(entries, mb - 1, kb, (parity.shift_a + 1) % geom.z);
    set_shift(entries, parity.row_r, kb, parity.shift_a);
    load_and_check(slot++ % NumProfiles, geom, entries, 1'b0,
                   "odd shift in the last row, so r = mb - 1");

    // A dual-diagonal circulant with a shift, or in the wrong row
    j = $urandom_range(1, mb - 1);
    entries = base;
    set_shift(entries, j - 1, kb + j, $urandom_range(1, geom.z - 1));
    load_and_check(slot++ % NumProfiles, geom, entries, 1'b0, "upper diagonal shifted");
    entries = base;
    set_shift(entries, j, kb + j, $urandom_range(1, geom.z - 1));
    load_and_check(slot++ % NumProfiles, geom, entries, 1'b0, "lower diagonal shifted");
    entries = base;
    move_entry(entries, j - 1, kb + j, j + 1 < mb ? j + 1 : j - 2);
    load_and_check(slot++ % NumProfiles, geom, entries, 1'b0, "upper diagonal in the wrong row");
    entries = base;
    move_entry(entries, j, kb + j, j >= 2 ? j - 2 : j + 1);
    load_and_check(slot++ % NumProfiles, geom, entries, 1'b0, "lower diagonal in the wrong row");
    entries = base;
    remove_entry(entries, j, kb + j);
    load_and_check(slot++ % NumProfiles, geom, entries, 1'b0, "diagonal circulant missing");

    // An extra circulant in the first, a random and the last dual-diagonal column
    for (int unsigned k = 0; k < 3; k++) begin
      int unsigned column;
      int unsigned row;
      column = k == 0 ? 1 : k == 1 ? j : mb - 1;
      do row = $urandom_range(0, mb - 1); while (row == column || row == column - 1);
      entries = base;
      insert_entry(entries, '{row: row, col: kb + column, shift: k == 2 ? 0 : $urandom_range(
                   0, geom.z - 1)});
      load_and_check(slot++ % NumProfiles, geom, entries, 1'b0, $sformatf(
                     "extra circulant in parity column %0d", column));
    end
  end

  // Fewer than three block rows, with the nearest structure they can have
  $display("[%0d] enc_rules: mb below 3", cycle);
  for (int unsigned mb = 1; mb < 3; mb++) begin
    int unsigned kb;
    kb = $urandom_range(1, 10);
    geom = '{mb: 4'(mb), nb: 8'(mb + kb), z: 9'(MinZ)};
    entries.delete();
    for (int unsigned row = 0; row < mb; row++) begin
      entries.push_back('{row: row, col: $urandom_range(0, kb - 1), shift: 3});
      entries.push_back('{row: row, col: kb, shift: 5});
      if (mb == 2) entries.push_back('{row: row, col: kb + 1, shift: 0});
    end
    load_and_check(slot++ % NumProfiles, geom, entries, 1'b0, $sformatf("mb = %0d", mb));
  end

  // Row r at 0 or mb - 1 as a second circulant there, which the load refuses
  $display("[%0d] enc_rules: a second circulant in row 0 or the last row of column kb", cycle);
  for (int unsigned k = 0; k < 2; k++) begin
    int unsigned p;
    int unsigned row;
    int unsigned kb;
    entry_t twin;
    random_encodable($urandom_range(3, MaxRows), geom, base);
    kb = int'(geom.nb) - int'(geom.mb);
    row = k == 0 ? 0 : geom.mb - 1;
    p = slot++ % NumProfiles;
    reg_write(AddrProfGeom, geom_word(geom), "PROF_GEOM");
    prof_cmd(CmdOpen, p, 1'b0, "OPEN");
    foreach (base[i]) begin
      write_entry(base[i], "PROF_ENTRY");
      if (base[i].row == row && base[i].col == kb) begin
        logic [31:0] rdata;
        bit error;
        twin = '{row: row, col: kb, shift: (base[i].shift + 1) % geom.z};
        reg_access(1'b1, AddrProfEntry, {8'b0, 8'(twin.shift), 8'(twin.col), 4'b0, 4'(twin.row)},
                   rdata, error);
        tb_check(error, $sformatf("second circulant at (%0d, kb) refused", row));
      end
    end
    prof_cmd(CmdCommit, p, 1'b1, "COMMIT of the failed load");
    prof_cmd(CmdAbort, p, 1'b0, "ABORT");
    tb_check(!prof_enc[p] && !prof_valid[p], "failed load neither valid nor encodable");
    check_profile(p);
  end
endtask

// Encodable profiles of several shapes
task automatic test_enc_shapes();
  geom_t geom;
  entry_t entries[$];
  int unsigned slot;
  int unsigned z_large;
  z_large = MAX_Z >= 256 ? 256 : MAX_Z;
  slot = 0;

  $display("[%0d] enc_shapes: mb = 3 with one payload column and Z = 32", cycle);
  encodable_code(3, 1, MinZ, 1, 0, 0, 0, 1, geom, entries);
  load_and_check(slot++, geom, entries, 1'b1, "mb 3, kb 1, Z 32, a = b = 0");
  encodable_code(3, 1, MinZ, 1, MinZ - 1, MinZ - 1, 0, 1, geom, entries);
  load_and_check(slot++, geom, entries, 1'b1, "mb 3, kb 1, Z 32, a = b = Z - 1");
  encodable_code(3, 17, 48, 1, 7, 40, 0, 17, geom, entries);
  load_and_check(slot++, geom, entries, 1'b1, "mb 3, kb 17, Z 48");

  $display("[%0d] enc_shapes: r = 1 and r = mb - 2", cycle);
  encodable_code(MaxRows, 20, 64, 1, 9, 33, 0, 8, geom, entries);
  load_and_check(slot++, geom, entries, 1'b1, "mb 12, r = 1");
  encodable_code(MaxRows, 20, 64, MaxRows - 2, 9, 9, 0, 8, geom, entries);
  load_and_check(slot++, geom, entries, 1'b1, "mb 12, r = mb - 2, a = b");
  encodable_code(7, 30, 96, 5, 95, 0, 0, 10, geom, entries);
  load_and_check(slot++, geom, entries, 1'b1, "mb 7, r = mb - 2");
  encodable_code(5, 9, 112, 1, 0, 111, 0, 3, geom, entries);
  load_and_check(slot++, geom, entries, 1'b1, "mb 5, r = 1");

  $display("[%0d] enc_shapes: Z = 32 and Z = %0d, kb = 140 with payload degree 4", cycle,
           z_large);
  encodable_code(MaxRows, MaxCols - MaxRows, MinZ, 4, 3, 17, 4, 0, geom, entries);
  load_and_check(slot++, geom, entries, 1'b1, "mb 12, kb 140, Z 32, degree 4");
  encodable_code(MaxRows, MaxCols - MaxRows, z_large, 6, z_large - 1, 100, 4, 0, geom, entries);
  load_and_check(slot++, geom, entries, 1'b1, $sformatf("mb 12, kb 140, Z %0d, degree 4",
                                                        z_large));
  encodable_code(MaxRows, MaxCols - MaxRows, z_large, MaxRows - 2, 0, 1, MaxRows, 0, geom,
                 entries);
  load_and_check(slot++, geom, entries, 1'b1, "dense payload, 1,824 entries");
  encodable_code(4, 40, z_large, 2, 200 % z_large, 13, 0, 12, geom, entries);
  load_and_check(slot++, geom, entries, 1'b1, $sformatf("mb 4, Z %0d", z_large));

  // Z = 256 is outside the client build's limits, so its open is refused there
  if (MAX_Z < 256) begin
    int unsigned p;
    $display("[%0d] enc_shapes: Z = 256 refused by this build", cycle);
    p = slot - 1;
    encodable_code(4, 10, 256, 1, 3, 3, 0, 3, geom, entries);
    reg_write(AddrProfGeom, geom_word(geom), "PROF_GEOM");
    prof_cmd(CmdOpen, p, 1'b1, "OPEN with Z = 256");
    tb_check(prof_enc[p] && prof_valid[p], "refused OPEN leaves the profile encodable");
    check_profile(p);
  end

  // Fetch the maps and lists of the parity parts
  $display("[%0d] enc_shapes: maps and lists of the encodable profiles", cycle);
  for (int unsigned p = 0; p < slot; p++) begin
    map_queue[p%NUM_MAP_PORTS].push_back(p);
    list_queue.push_back(p);
  end
  drain("map and list fetches");

  $display("[%0d] enc_shapes: random shapes", cycle);
  for (int unsigned k = 0; k < 24; k++) begin
    random_encodable($urandom_range(3, MaxRows), geom, entries);
    load_and_check((slot + k) % NumProfiles, geom, entries, 1'b1, $sformatf(
                   "random shape %0d (%0d,%0d,%0d)", k, geom.mb, geom.nb, geom.z));
  end
endtask

// The encodable bit across OPEN, COMMIT, ABORT, refusals and reset
task automatic test_enc_life();
  geom_t geom;
  geom_t other_geom;
  entry_t entries[$];
  entry_t other[$];
  logic [31:0] rdata;
  bit error;

  $display("[%0d] enc_life: commit, then reopen and abort", cycle);
  random_encodable(6, geom, entries);
  load_and_check(3, geom, entries, 1'b1, "first load");
  random_code(1'b0, other_geom, other);
  load_profile(8, other_geom, other, 1'b1);
  tb_check(!prof_enc[8], "random code not encodable");
  reg_read(AddrProfEncodable, rdata);
  reg_write(AddrProfGeom, geom_word(geom), "PROF_GEOM");
  prof_cmd(CmdOpen, 3, 1'b0, "OPEN of the encodable profile");
  reg_read(AddrProfEncodable, rdata);
  tb_check(!prof_enc[3] && !prof_valid[3] && !rdata[3], "OPEN clears valid and encodable");
  check_profile(3);
  tb_check(!prog_answers[$].valid && !prog_answers[$].ok, "program acquire of an open profile");
  prof_cmd(CmdAbort, 3, 1'b0, "ABORT");
  reg_read(AddrProfEncodable, rdata);
  tb_check(!rdata[3], "ABORT leaves the bit clear");
  check_profile(3);

  $display("[%0d] enc_life: reload encodable, then not encodable, then encodable", cycle);
  load_and_check(3, geom, entries, 1'b1, "reload");
  set_shift(entries, 0, int'(geom.nb) - int'(geom.mb), 1);
  set_shift(entries, geom.mb - 1, int'(geom.nb) - int'(geom.mb), 2);
  load_and_check(3, geom, entries, 1'b0, "reload with differing shifts a");
  random_encodable(3, geom, entries);
  load_and_check(3, geom, entries, 1'b1, "reload with mb = 3");

  $display("[%0d] enc_life: refused OPENs leave the bit", cycle);
  acq_queue[ProgClient].push_back(3);
  drain("program use held");
  reg_write(AddrProfGeom, geom_word(geom), "PROF_GEOM");
  prof_cmd(CmdOpen, 3, 1'b1, "OPEN of a profile a program job holds");
  release_all(ProgClient);
  drain("program use released");
  prof_cmd(CmdOpen, 9, 1'b0, "OPEN of another profile");
  prof_cmd(CmdOpen, 3, 1'b1, "OPEN while another load is open");
  prof_cmd(CmdCommit, 0, 1'b1, "COMMIT of an empty load");
  prof_cmd(CmdAbort, 0, 1'b0, "ABORT");
  reg_write(AddrProfGeom, geom_word('{mb: 4'd3, nb: 8'd3, z: 9'(MinZ)}), "PROF_GEOM");
  prof_cmd(CmdOpen, 3, 1'b1, "OPEN with nb = mb");
  reg_write(AddrProfGeom, geom_word('{mb: 4'd3, nb: 8'd9, z: 9'd40}), "PROF_GEOM");
  prof_cmd(CmdOpen, 3, 1'b1, "OPEN with Z = 40");
  reg_read(AddrProfEncodable, rdata);
  tb_check(prof_enc[3] && rdata[3], "bit kept through the refused OPENs");
  check_profile(3);

  $display("[%0d] enc_life: refused COMMIT, then the last row and COMMIT", cycle);
  random_encodable(5, geom, entries);
  reg_write(AddrProfGeom, geom_word(geom), "PROF_GEOM");
  prof_cmd(CmdOpen, 5, 1'b0, "OPEN");
  foreach (entries[i]) begin
    if (entries[i].row < 4) write_entry(entries[i], "PROF_ENTRY");
  end
  prof_cmd(CmdCommit, 5, 1'b1, "COMMIT before the last row");
  reg_read(AddrProfEncodable, rdata);
  tb_check(!rdata[5] && rdata[3], "refused COMMIT changes no bit");
  foreach (entries[i]) begin
    if (entries[i].row == 4) write_entry(entries[i], "PROF_ENTRY");
  end
  prof_cmd(CmdCommit, 5, 1'b0, "COMMIT");
  tb_check(prof_enc[5], "profile encodable after the second COMMIT");
  check_profile(5);

  $display("[%0d] enc_life: failed load of an encodable structure", cycle);
  random_encodable(4, geom, entries);
  reg_write(AddrProfGeom, geom_word(geom), "PROF_GEOM");
  prof_cmd(CmdOpen, 5, 1'b0, "OPEN");
  reg_access(1'b1, AddrProfEntry, {8'b0, 8'd0, 8'd0, 4'b0, 4'd1}, rdata, error);
  tb_check(error, "first entry of row 1 refused");
  foreach (entries[i]) begin
    write_entry(entries[i], "PROF_ENTRY");
    if (i == 2) begin
      reg_access(1'b1, AddrProfEntry, {8'b0, 8'd0, 8'(geom.nb), 4'b0, 4'(entries[i].row)}, rdata,
                 error);
      tb_check(error, "entry in column nb refused");
    end
    if (entries[i].row == 2 && entries[i+1].row == 3) begin
      reg_access(1'b1, AddrProfEntry, {8'b0, 8'd0, 8'd0, 4'b0, 4'd1}, rdata, error);
      tb_check(error, "entry of a lower row refused");
      reg_access(1'b1, AddrProfEntry, {8'b0, 8'd0, 8'd0, 4'b0, 4'd4}, rdata, error);
      tb_check(error, "entry that skips a row refused");
    end
  end
  prof_cmd(CmdCommit, 5, 1'b1, "COMMIT of a failed load");
  reg_read(AddrProfStatus, rdata);
  prof_cmd(CmdAbort, 5, 1'b0, "ABORT");
  reg_read(AddrProfEncodable, rdata);
  tb_check(!rdata[5], "failed load not encodable");
  check_profile(5);

  $display("[%0d] enc_life: PROF_ENCODABLE and PROF_VALID refuse writes", cycle);
  reg_read(AddrProfCmd, rdata);
  reg_read(AddrProfEntry, rdata);
  reg_read(AddrProfGeom, rdata);
  reg_access(1'b1, AddrProfEncodable, 32'hFFFF_FFFF, rdata, error);
  tb_check(error, "PROF_ENCODABLE write refused");
  reg_access(1'b1, AddrProfValid, 32'hFFFF_FFFF, rdata, error);
  tb_check(error, "PROF_VALID write refused");
  reg_read(AddrProfEncodable, rdata);

  // Reset with a load open and uses held, then acquire from the first cycle
  $display("[%0d] enc_life: reset mid-load with uses held", cycle);
  acq_queue[ProgClient].push_back(3);
  acq_queue[ReadClient].push_back(3);
  drain("uses held before reset");
  random_encodable(8, geom, entries);
  reg_write(AddrProfGeom, geom_word(geom), "PROF_GEOM");
  prof_cmd(CmdOpen, 7, 1'b0, "OPEN");
  for (int unsigned i = 0; i < entries.size() / 2; i++) write_entry(entries[i], "PROF_ENTRY");
  apply_reset();
  acq_queue[ProgClient].push_back(3);
  acq_queue[ReadClient].push_back(3);
  reg_read(AddrProfEncodable, rdata);
  tb_check(rdata == '0, "no profile encodable after reset");
  drain("acquires after reset");
  reg_read(AddrProfValid, rdata);
  tb_check(rdata == '0, "no profile valid or in use after reset");
  load_and_check(3, geom, entries, 1'b1, "load after reset");
endtask

// Present one acquire on each client, or one, at an offset from a command
task automatic acquire_at(input longint unsigned at_cycle, input int unsigned p,
                          input bit both);
  acq_start[ProgClient] = at_cycle;
  acq_queue[ProgClient].push_back(4'(p));
  if (both) begin
    acq_start[ReadClient] = at_cycle;
    acq_queue[ReadClient].push_back(4'(p));
  end
endtask

// Random acquires and releases of both clients, with reloads and reads
task automatic test_enc_acquire();
  geom_t geom;
  entry_t entries[$];
  logic [31:0] rdata;
  int unsigned reloads;
  int unsigned busy;

  $display("[%0d] enc_acquire: loading profiles", cycle);
  for (int unsigned p = 0; p < 4; p++) begin
    random_encodable($urandom_range(3, MaxRows), geom, entries);
    load_profile(p, geom, entries, 1'b1);
  end
  for (int unsigned p = 4; p < 6; p++) begin
    random_code(1'b0, geom, entries);
    load_profile(p, geom, entries, 1'b1);
  end
  traffic_profiles = '{0, 1, 2, 3, 4, 5, 6, 7};

  // Both clients at full rate, the same profiles on both
  for (int unsigned phase = 0; phase < 3; phase++) begin
    $display("[%0d] enc_acquire: phase %0d of random acquires, releases and reloads", cycle,
             phase);
    acq_gap = phase == 2 ? 2 : 0;
    for (int unsigned c = 0; c < NumClients; c++) begin
      acq_pct[c] = phase == 1 ? 30 : 90;
      rel_pct[c] = phase == 1 ? 90 : 40;
    end
    reloads = 0;
    busy = 0;
    for (int unsigned k = 0; k < 30; k++) begin
      int unsigned p;
      bit error;
      repeat ($urandom_range(5, 60)) @(negedge clk);
      reg_read(AddrProfValid, rdata);
      reg_read(AddrProfEncodable, rdata);

      // Try to reload a profile in use; the model decides whether it is busy
      p = $urandom_range(0, 7);
      if (p < 4 || k % 3 == 0) random_encodable($urandom_range(3, MaxRows), geom, entries);
      else random_code(1'b0, geom, entries);
      reg_write(AddrProfGeom, geom_word(geom), "PROF_GEOM");
      reg_access(1'b1, AddrProfCmd, {22'b0, CmdOpen, 4'b0, 4'(p)}, rdata, error);
      if (error) begin
        busy++;
      end else begin
        reloads++;
        foreach (entries[i]) write_entry(entries[i], "PROF_ENTRY");
        prof_cmd(CmdCommit, p, 1'b0, "COMMIT of the reload");
      end
    end
    $display("[%0d] enc_acquire: %0d reloads, %0d refused as busy", cycle, reloads, busy);
    for (int unsigned c = 0; c < NumClients; c++) begin
      acq_pct[c] = 0;
      rel_pct[c] = 0;
    end
    drain("acquire traffic");
    release_all(ReadClient);
    release_all(ProgClient);
    drain("releases");
    reg_read(AddrProfValid, rdata);
    tb_check(rdata[31:16] == '0, "every use count back to zero");
  end
  tb_check(both_acquired > 0 && both_acquired_same > 0, $sformatf(
           "%0d cycles with both acquires, %0d of them granted on one profile", both_acquired,
           both_acquired_same));
  tb_check(both_released > 0 && both_released_same > 0, $sformatf(
           "%0d cycles with both releases, %0d of them on one profile", both_released,
           both_released_same));

  // Hold every context's use and the encoder's 64 on one profile
  $display("[%0d] enc_acquire: %0d read and 64 program uses of one profile", cycle, MaxCtx);
  random_encodable(4, geom, entries);
  load_and_check(10, geom, entries, 1'b1, "profile for the pile");
  for (int unsigned k = 0; k < MaxCtx; k++) acq_queue[ReadClient].push_back(10);
  for (int unsigned k = 0; k < 64; k++) acq_queue[ProgClient].push_back(10);
  drain("pile of uses");
  tb_check(prof_use[10] == MaxCtx + 64 && held[ReadClient].size() == MaxCtx &&
               held[ProgClient].size() == 64, $sformatf("%0d uses held", prof_use[10]));
  reg_read(AddrProfValid, rdata);
  reg_write(AddrProfGeom, geom_word(geom), "PROF_GEOM");
  prof_cmd(CmdOpen, 10, 1'b1, "OPEN of the piled profile");
  for (int unsigned k = 0; k < MaxCtx; k++) rel_queue[ReadClient].push_back(held[ReadClient].pop_front());
  drain("read uses released");
  prof_cmd(CmdOpen, 10, 1'b1, "OPEN with program uses left");
  release_all(ProgClient);
  drain("program uses released");
  reg_read(AddrProfValid, rdata);
  tb_check(rdata[31:16] == '0, "use count back to zero");
  prof_cmd(CmdOpen, 10, 1'b0, "OPEN once the count is zero");
  prof_cmd(CmdAbort, 10, 1'b0, "ABORT");
endtask

// Acquires at fixed offsets from an OPEN or a COMMIT of their profile
task automatic test_enc_race();
  geom_t geom;
  entry_t entries[$];
  logic [31:0] rdata;
  bit error;
  int unsigned p;
  int unsigned refused;
  p = 6;

  random_encodable(5, geom, entries);
  load_and_check(p, geom, entries, 1'b1, "profile for the races");
  acq_gap = 0;

  // Acquires from three cycles before to three after the OPEN arrives
  for (int offset = -3; offset <= 3; offset++) begin
    for (int unsigned both = 0; both < 2; both++) begin
      longint unsigned open_cycle;
      int unsigned answers;
      string clients;
      clients = both != 0 ? "program and read" : "program";
      $display("[%0d] enc_race: %s acquire %0d cycles from the OPEN", cycle, clients, offset);
      answers = prog_answers.size();
      reg_write(AddrProfGeom, geom_word(geom), "PROF_GEOM");

      // Present the OPEN on the falling edge three cycles on
      @(posedge clk);
      #1;
      open_cycle = cycle + 3;
      acquire_at(longint'(open_cycle) + offset, p, both);
      repeat (3) @(negedge clk);
      reg_access(1'b1, AddrProfCmd, {22'b0, CmdOpen, 4'b0, 4'(p)}, rdata, error);
      drain("acquires of the race");
      tb_check(error == (offset <= 0), $sformatf(
               "OPEN %s with the acquire %0d cycles from it", error ? "refused" : "accepted",
               offset));
      tb_check(prog_answers.size() == answers + 1 && prog_answers[$].ok == (offset <= 0),
               "program answer of the race");
      release_all(ProgClient);
      release_all(ReadClient);
      drain("releases of the race");
      if (!error) begin
        foreach (entries[i]) write_entry(entries[i], "PROF_ENTRY");
        prof_cmd(CmdCommit, p, 1'b0, "COMMIT after the race");
      end
    end
  end

  // Acquires from two cycles before to two after the COMMIT arrives
  for (int offset = -2; offset <= 2; offset++) begin
    $display("[%0d] enc_race: acquires %0d cycles from the COMMIT", cycle, offset);
    reg_write(AddrProfGeom, geom_word(geom), "PROF_GEOM");
    prof_cmd(CmdOpen, p, 1'b0, "OPEN");
    foreach (entries[i]) write_entry(entries[i], "PROF_ENTRY");
    @(posedge clk);
    #1;
    acquire_at(longint'(cycle) + 2 + offset, p, 1'b1);
    repeat (2) @(negedge clk);
    reg_access(1'b1, AddrProfCmd, {22'b0, CmdCommit, 8'b0}, rdata, error);
    drain("acquires around the COMMIT");
    tb_check(!error && prog_answers[$].ok == (offset > 0), $sformatf(
             "acquire %0d cycles from the COMMIT answered ok %0b", offset, prog_answers[$].ok));
    release_all(ProgClient);
    release_all(ReadClient);
    drain("releases");
  end

  // Random offsets with reads of the use counts between
  $display("[%0d] enc_race: random offsets", cycle);
  refused = 0;
  for (int unsigned k = 0; k < 20; k++) begin
    @(posedge clk);
    #1;
    acquire_at(longint'(cycle) + $urandom_range(0, 16), p, 1'($urandom_range(0, 1)));
    repeat (3) @(negedge clk);
    reg_write(AddrProfGeom, geom_word(geom), "PROF_GEOM");
    reg_access(1'b1, AddrProfCmd, {22'b0, CmdOpen, 4'b0, 4'(p)}, rdata, error);
    drain("random race");
    reg_read(AddrProfValid, rdata);
    release_all(ProgClient);
    release_all(ReadClient);
    drain("releases");
    if (error) begin
      refused++;
    end else begin
      foreach (entries[i]) write_entry(entries[i], "PROF_ENTRY");
      prof_cmd(CmdCommit, p, 1'b0, "COMMIT after the race");
    end
  end
  $display("[%0d] enc_race: %0d of 20 OPENs refused as busy, %0d commands served", cycle, refused,
           commands_served);
  acq_start[ProgClient] = 0;
  acq_start[ReadClient] = 0;
endtask
