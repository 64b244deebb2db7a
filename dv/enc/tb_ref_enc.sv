// Reference encoder self-test

module tb_ref_enc;
  import ks_pkg::*;
  import ks_ref_code_pkg::*;
  import ks_unit_tb_pkg::*;

  string cases_dir;
  int unsigned words_checked;

  // Check the parity structure of every profile against the generator's table
  task automatic check_table(output string names[$]);
    int fd;
    string line;
    string name;
    int unsigned encodable, shift_a, shift_b, row_r;
    int unsigned got_a, got_b, got_r;
    ref_profile p;
    fd = $fopen({cases_dir, "/enc.parity"}, "r");
    if (fd == 0) begin
      tb_fail({"cannot open ", cases_dir, "/enc.parity"});
      return;
    end
    if ($fgets(line, fd) == 0 || line.substr(0, 0) != "#") tb_fail("enc.parity has no header line");
    while ($fscanf(
        fd, "%s %d %d %d %d", name, encodable, shift_a, shift_b, row_r
    ) == 5) begin
      bit is_encodable;
      p = ref_load_profile({cases_dir, "/", name, ".prof"});
      is_encodable = ref_parity_structure(p, got_a, got_b, got_r);
      tb_check(
          32'(is_encodable) == encodable && got_a == shift_a && got_b == shift_b && got_r == row_r,
          $sformatf("%s encodable %0d a %0d b %0d r %0d", name, is_encodable, got_a, got_b, got_r));
      if (is_encodable) names.push_back(name);
    end
    $fclose(fd);
    tb_check(names.size() >= 10, $sformatf("%0d encodable profiles listed", names.size()));
  endtask

  // Re-encode every stored codeword from its own data part
  task automatic check_words(string name);
    ref_profile p;
    ref_cw_set set;
    ref_word_t plane[];
    ref_word_t mine[];
    byte unsigned payload[];
    byte unsigned data[];
    byte unsigned framed[];
    int unsigned bad_encode = 0;
    int unsigned bad_frame = 0;
    int unsigned bad_synd = 0;
    p   = ref_load_profile({cases_dir, "/", name, ".prof"});
    set = ref_load_cw({cases_dir, "/", name, ".cw"});
    tb_check(set.count > 0 && set.beats == p.plane_beats(), $sformatf(
             "%s holds %0d codewords of %0d beats", name, set.count, set.beats));
    for (int unsigned i = 0; i < set.count; i++) begin
      set.get(i, plane);
      ref_payload_bytes(p, plane, payload);
      data = new[ref_data_bytes(p)];
      foreach (data[j]) data[j] = payload[j];
      ref_frame_payload(p, data, framed);
      if (framed != payload) bad_frame++;
      ref_encode(p, framed, mine);
      if (mine != plane) bad_encode++;
      if (!ref_is_codeword(p, mine)) bad_synd++;
      words_checked++;
    end
    tb_check(bad_frame == 0, $sformatf(
             "%s: %0d payloads framed from their data parts", name, set.count));
    tb_check(bad_encode == 0, $sformatf("%s: %0d codewords encoded bit for bit", name, set.count));
    tb_check(bad_synd == 0, $sformatf("%s: %0d encoded words have zero syndrome", name, set.count));
  endtask

  // Random data parts and single-bit changes stay codewords and change the parity
  task automatic check_random(string name);
    ref_profile p;
    byte unsigned data[];
    byte unsigned payload[];
    ref_word_t plane[];
    ref_word_t other[];
    int unsigned bad = 0;
    int unsigned same = 0;
    p = ref_load_profile({cases_dir, "/", name, ".prof"});
    repeat (4) begin
      data = new[ref_data_bytes(p)];
      foreach (data[j]) data[j] = 8'($urandom);
      ref_frame_payload(p, data, payload);
      ref_encode(p, payload, plane);
      if (!ref_is_codeword(p, plane) || !ref_payload_crc_ok(p, plane)) bad++;
      payload[$urandom_range(payload.size()-1)] ^= 8'(1 << $urandom_range(7));
      ref_encode(p, payload, other);
      if (!ref_is_codeword(p, other)) bad++;
      if (other == plane) same++;
    end
    tb_check(bad == 0 && same == 0, $sformatf(
             "%s: random payloads encode to codewords (%0d bad, %0d unchanged)", name, bad, same));
  endtask

  // Check the data part sizes of the boundary cases
  task automatic check_sizes();
    string names[6] = '{
        "enc_z48",
        "enc_empty",
        "enc_z144_k130",
        "enc_z256",
        "enc_z96_k11",
        "enc_min"
    };
    int unsigned bytes[6] = '{62, 0, 2336, 4476, 128, 4};
    int unsigned beats[6] = '{2, 0, 73, 140, 4, 1};
    foreach (names[i]) begin
      ref_profile p = ref_load_profile({cases_dir, "/", names[i], ".prof"});
      tb_check(
          ref_data_bytes(p) == bytes[i] && ref_fetch_beats(p) == beats[i], $sformatf(
          "%s data part %0d bytes in %0d beats", names[i], ref_data_bytes(p), ref_fetch_beats(p)));
    end
  endtask

  // Profiles of the other generators have a parity part the encoder refuses
  task automatic check_refused();
    string names[4] = '{"ent_z256", "z32", "cli_z128", "dense_z32"};
    int unsigned shift_a, shift_b, row_r;
    foreach (names[i]) begin
      ref_profile p = ref_load_profile({cases_dir, "/", names[i], ".prof"});
      bit is_encodable = ref_parity_structure(p, shift_a, shift_b, row_r);
      tb_check(!is_encodable && shift_a + shift_b + row_r == 0 && ref_parity_info(p) == '0, {
               names[i], " is not encodable"});
    end
  endtask

  initial begin
    string names[$];
    if (!$value$plusargs("cases=%s", cases_dir)) cases_dir = "dv/tests/cases";
    void'($urandom(17));
    words_checked = 0;
    check_sizes();
    check_refused();
    check_table(names);
    foreach (names[i]) begin
      $display("== %s", names[i]);
      check_words(names[i]);
      check_random(names[i]);
    end
    $display("%0d profiles, %0d stored codewords re-encoded", names.size(), words_checked);
    tb_finish("ref_enc");
  end

endmodule
