// Reference code model self-test

module tb_ref_code;
  import ks_pkg::*;
  import ks_ref_code_pkg::*;

  string cases_dir;
  int unsigned passed;
  int unsigned failed;

  task automatic check(bit ok, string what);
    if (ok) begin
      passed++;
      $display("PASS %s", what);
    end else begin
      failed++;
      $display("FAIL %s", what);
    end
  endtask

  // Check the CRC against the standard check value
  task automatic check_crc();
    byte unsigned data[];
    string text = "123456789";
    data = new[text.len()];
    foreach (data[i]) data[i] = text[i];
    check(ref_crc32(data) == 32'hCBF4_3926, "crc32 check value");
  endtask

  // Check rotations and the plane to column split at every lane count
  task automatic check_rotations();
    bit ok = 1;
    ref_word_t v;
    for (int unsigned z = 32; z <= MaxZ; z += 16) begin
      repeat (4) begin
        int unsigned s = $urandom_range(z - 1);
        v = {$urandom, $urandom, $urandom, $urandom, $urandom, $urandom, $urandom, $urandom};
        v &= ref_lane_mask(z);
        if (ref_rot_up(ref_rot_down(v, s, z), s, z) != v) ok = 0;
        if (ref_rot_down(v, s, z) [0] != v[s]) ok = 0;
        if (ref_rot_up(v, s, z) [s] != v[0]) ok = 0;
      end
    end
    check(ok, "rotations");
  endtask

  // Check codewords, column maps and the payload CRC of a profile
  task automatic check_codewords(string name);
    ref_profile p;
    ref_cw_set set;
    ref_word_t plane[];
    ref_word_t beats[];
    colmap_t map;
    int unsigned bad_synd = 0;
    int unsigned bad_crc = 0;
    bit map_ok = 1;
    p   = ref_load_profile({cases_dir, "/", name, ".prof"});
    set = ref_load_cw({cases_dir, "/", name, ".cw"});
    check(set.beats == p.plane_beats(), $sformatf("%s plane length %0d", name, set.beats));
    for (int unsigned i = 0; i < set.count; i++) begin
      set.get(i, plane);
      if (!ref_is_codeword(p, plane)) bad_synd++;
      if (!ref_payload_crc_ok(p, plane)) bad_crc++;
      ref_payload_beats(p, plane, beats);
      if (beats.size() != p.payload_beats()) bad_crc++;
    end
    check(bad_synd == 0, $sformatf("%s %0d codewords have zero syndrome", name, set.count));
    check(bad_crc == 0, $sformatf("%s %0d payload CRCs match", name, set.count));
    for (int unsigned c = 0; c < p.nb; c++) begin
      map = p.colmap(c);
      if (int'(map.degree) != p.col_degree[c]) map_ok = 0;
      for (int unsigned i = 1; i < int'(map.degree); i++)
      if (map.row[i] <= map.row[i-1]) map_ok = 0;
      for (int unsigned i = int'(map.degree); i < MaxRows; i++)
      if (map.row[i] != 0 || map.shift[i] != 0) map_ok = 0;
    end
    check(map_ok, $sformatf("%s column maps ascending", name));
  endtask

  // Decode noisy planes and compare with the Python twin's results
  task automatic check_cross(string name);
    ref_profile p;
    ref_cw_set set;
    ref_word_t plane[];
    ref_hard_result_t r;
    byte unsigned data[];
    int fd;
    int unsigned index, max_iter, iters, corr, iw, fw, line;
    bit conv;
    logic [47:0] thresh;
    logic [31:0] final_crc;
    string text;
    p   = ref_load_profile({cases_dir, "/", name, ".prof"});
    set = ref_load_cw({cases_dir, "/", name, ".xchk.cw"});
    fd  = $fopen({cases_dir, "/", name, ".xchk.res"}, "r");
    if (fd == 0 || $fgets(text, fd) == 0 || text.substr(0, 0) != "#") begin
      check(0, {name, " cross-check results readable"});
      return;
    end
    line = 0;
    while ($fscanf(
        fd,
        "%d %d %h %d %d %d %d %d %h",
        index,
        max_iter,
        thresh,
        conv,
        iters,
        corr,
        iw,
        fw,
        final_crc
    ) == 9) begin
      set.get(line, plane);
      if (index >= set.count)
        check(0, $sformatf("%s line %0d names codeword %0d", name, line, index));
      r = ref_hard_decode(p, plane, max_iter, ref_thresh_t'(thresh));
      data = new[p.n_bits() / 8];
      foreach (data[j]) data[j] = r.bits[j/BeatBytes][8*(j%BeatBytes)+:8];
      check(
          r.converged == conv && r.iterations == iters && r.corrected == corr &&
                r.initial_weight == iw && r.final_weight == fw && ref_crc32(
          data) == final_crc, $sformatf(
          "%s plane %0d limit %0d thresh %h: conv %0d/%0d iter %0d/%0d corr %0d/%0d iw %0d/%0d fw %0d/%0d",
          name,
          line,
          max_iter,
          thresh,
          r.converged,
          conv,
          r.iterations,
          iters,
          r.corrected,
          corr,
          r.initial_weight,
          iw,
          r.final_weight,
          fw
          ));
      line++;
    end
    if (!$feof(fd)) check(0, $sformatf("%s cross-check line %0d parsed", name, line));
    $fclose(fd);
    check(line == set.count, $sformatf("%s %0d cross-check planes", name, line));
  endtask

  // Decode light random errors back to the codeword
  task automatic check_random(string name, int unsigned errors, int unsigned frames);
    ref_profile p;
    ref_cw_set set;
    ref_word_t plane[];
    ref_word_t noisy[];
    ref_hard_result_t r;
    int unsigned good = 0;
    int unsigned iter_sum = 0;
    p   = ref_load_profile({cases_dir, "/", name, ".prof"});
    set = ref_load_cw({cases_dir, "/", name, ".cw"});
    for (int unsigned i = 0; i < frames; i++) begin
      set.get(i % set.count, plane);
      noisy = new[plane.size()] (plane);
      ref_add_errors(p, noisy, errors);
      r = ref_hard_decode(p, noisy, 16, ref_default_thresh());
      iter_sum += r.iterations;
      if (r.converged && r.bits == plane && r.corrected == errors) good++;
    end
    check(good * 10 >= frames * 9, $sformatf(
          "%s %0d errors: %0d of %0d frames decode to the codeword, %0.2f iterations",
          name,
          errors,
          good,
          frames,
          real'(iter_sum) / frames
          ));
  endtask

  // Check that the miscorrection planes decode to a codeword with a bad CRC
  task automatic check_wrong(string name);
    ref_profile p;
    ref_cw_set set;
    ref_cw_set wrong;
    ref_word_t plane[];
    ref_word_t original[];
    ref_hard_result_t r;
    int unsigned index[$];
    p = ref_load_profile({cases_dir, "/", name, ".prof"});
    set = ref_load_cw({cases_dir, "/", name, ".cw"});
    wrong = ref_load_cw({cases_dir, "/", name, "_wrong.cw"});
    ref_load_index({cases_dir, "/", name, "_wrong.idx"}, index);
    check(index.size() == wrong.count && wrong.count > 0, $sformatf(
          "%s_wrong %0d planes indexed", name, wrong.count));
    for (int unsigned i = 0; i < wrong.count && i < index.size(); i++) begin
      wrong.get(i, plane);
      set.get(index[i], original);
      r = ref_hard_decode(p, plane, 16, ref_default_thresh());
      check(r.converged && r.iterations > 0 && ref_is_codeword(p, r.bits
            ) && r.bits != original && !ref_payload_crc_ok(p, r.bits), $sformatf(
            "%s_wrong plane %0d converges in %0d iterations to a wrong codeword",
            name,
            i,
            r.iterations
            ));
    end
  endtask

  // Check the stripe groups
  task automatic check_stripe();
    ref_profile p;
    ref_cw_set set;
    ref_word_t plane[];
    byte unsigned data[];
    byte unsigned acc[];
    bit ok = 1;
    p   = ref_load_profile({cases_dir, "/z32.prof"});
    set = ref_load_cw({cases_dir, "/z32.stripe.cw"});
    for (int unsigned g = 0; g < set.count / 8; g++) begin
      acc = new[p.payload_bytes() - 4];
      foreach (acc[j]) acc[j] = 0;
      for (int unsigned m = 0; m < 8; m++) begin
        set.get(g * 8 + m, plane);
        if (!ref_is_codeword(p, plane) || !ref_payload_crc_ok(p, plane)) ok = 0;
        ref_payload_bytes(p, plane, data);
        foreach (acc[j]) acc[j] ^= data[j];
      end
      foreach (acc[j]) if (acc[j] != 0) ok = 0;
    end
    check(ok && set.count == 32, "z32.stripe groups of 8 XOR to zero with valid CRCs");
  endtask

  initial begin
    static
    string
    names[$] = '{
        "ent_z256",
        "ent_z256_b",
        "z32",
        "z32_b",
        "cli_z128",
        "z48",
        "dense_z32",
        "mixed_z64"
    };
    passed = 0;
    failed = 0;
    if (!$value$plusargs("cases=%s", cases_dir)) cases_dir = "dv/tests/cases";
    void'($urandom(1234));

    check_crc();
    check_rotations();
    foreach (names[i]) check_codewords(names[i]);
    foreach (names[i]) check_cross(names[i]);
    check_random("z32", 2, 64);
    check_random("cli_z128", 6, 32);
    check_random("ent_z256", 16, 16);
    check_wrong("z32");
    check_wrong("ent_z256");
    check_stripe();

    $display("%0d passed, %0d failed", passed, failed);
    $finish;
  end

endmodule
