// Reference soft decoder self-test

module tb_ref_soft;
  import ks_pkg::*;
  import ks_ref_code_pkg::*;
  import ks_ref_soft_pkg::*;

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

  // Check the normalization against hand values
  task automatic check_norm();
    bit ok = 1;
    if (ref_soft_norm(0, 12) != 0) ok = 0;
    if (ref_soft_norm(1, 12) != 1) ok = 0;
    if (ref_soft_norm(2, 4) != 1) ok = 0;
    if (ref_soft_norm(1, 7) != 0) ok = 0;
    if (ref_soft_norm(40, 12) != 30) ok = 0;
    if (ref_soft_norm(42, 12) != 31) ok = 0;
    if (ref_soft_norm(127, 16) != 31) ok = 0;
    if (ref_soft_norm(127, 0) != 0) ok = 0;
    check(ok, "normalization rounding and clip");
    check(!ref_soft_hard_bit(3, 7) && ref_soft_hard_bit(4, 7) && !ref_soft_hard_bit(1, 3
          ) && ref_soft_hard_bit(2, 3), "hard-read bit of a soft index");
  endtask

  // Decode the generated frames and compare with the Python model
  task automatic check_cross(string name, string prof_name);
    ref_profile  p;
    ref_soft_set set;
    int unsigned bad = 0;
    p   = ref_load_profile({cases_dir, "/", prof_name, ".prof"});
    set = ref_load_soft({cases_dir, "/soft_", name, ".xchk.sfr"});
    foreach (set.frames[i]) begin
      ref_soft_frame f = set.frames[i];
      byte unsigned index[];
      ref_soft_result_t r;
      logic [31:0] crc;
      ref_soft_index(p, f.plane0, f.plane1, f.plane2, index);
      r   = ref_soft_decode(p, index, f.strobes, f.llr, f.max_iter, f.norm);
      crc = ref_plane_crc(p, r.bits);
      if (r.converged != f.exp_converged || r.iterations != f.exp_iterations ||
          r.corrected != f.exp_corrected || r.final_weight != f.exp_weight || crc != f.exp_crc) begin
        bad++;
        $display(
            "  %s frame %0d (S %0d limit %0d N %0d): expected conv %0d iter %0d corr %0d weight %0d crc %h, model conv %0d iter %0d corr %0d weight %0d crc %h",
            name, i, f.strobes, f.max_iter, f.norm, f.exp_converged, f.exp_iterations,
            f.exp_corrected, f.exp_weight, f.exp_crc, r.converged, r.iterations, r.corrected,
            r.final_weight, crc);
      end
    end
    check(bad == 0 && set.frames.size() > 0, $sformatf(
          "%s: %0d frames agree with the Python model", name, set.frames.size()));
  endtask

  // Frames that must decode to a codeword whose payload CRC fails
  task automatic check_wrong(string name);
    ref_profile  p;
    ref_soft_set set;
    int unsigned bad = 0;
    p   = ref_load_profile({cases_dir, "/", name, ".prof"});
    set = ref_load_soft({cases_dir, "/soft_", name, "_wrong.sfr"});
    foreach (set.frames[i]) begin
      ref_soft_frame f = set.frames[i];
      byte unsigned index[];
      ref_soft_result_t r;
      ref_soft_index(p, f.plane0, f.plane1, f.plane2, index);
      r = ref_soft_decode(p, index, f.strobes, f.llr, f.max_iter, f.norm);
      if (!r.converged || ref_payload_crc_ok(p, r.bits) || !ref_is_codeword(p, r.bits)) bad++;
    end
    check(bad == 0 && set.frames.size() > 0, $sformatf(
          "%s: %0d wrong-codeword frames decode with a failing CRC", name, set.frames.size()));
  endtask

  // A frame range of a file loads the same frames as the whole file
  task automatic check_range(string name);
    ref_soft_set all = ref_load_soft({cases_dir, "/soft_", name, ".xchk.sfr"});
    ref_soft_set part = ref_load_soft({cases_dir, "/soft_", name, ".xchk.sfr"}, 5, 4);
    bit ok = (part.frames.size() == 4 && part.first == 5);
    foreach (part.frames[i]) begin
      if (part.frames[i].cw_index != all.frames[i+5].cw_index ||
          part.frames[i].plane2 != all.frames[i+5].plane2 ||
          part.frames[i].exp_crc != all.frames[i+5].exp_crc)
        ok = 0;
    end
    check(ok, $sformatf("%s: frames 5 to 8 load alone", name));
  endtask

  // Clean soft reads of codewords converge at once
  task automatic check_clean(string name);
    ref_profile p;
    ref_cw_set set;
    ref_word_t plane[];
    byte unsigned index[];
    ref_soft_result_t r;
    llr_set_t llr = '{-5'sd16, -5'sd11, -5'sd7, -5'sd2, 5'sd2, 5'sd7, 5'sd11, 5'sd15};
    int unsigned bad = 0;
    p   = ref_load_profile({cases_dir, "/", name, ".prof"});
    set = ref_load_cw({cases_dir, "/", name, ".cw"});
    for (int unsigned i = 0; i < 4 && i < set.count; i++) begin
      set.get(i, plane);
      ref_soft_read(p, plane, 7, 0, index);
      r = ref_soft_decode(p, index, 7, llr, 20, 12);
      if (!r.converged || r.iterations != 1 || r.corrected != 0) bad++;
      r = ref_soft_decode(p, index, 7, llr, 0, 12);
      if (!r.converged || r.iterations != 0 || r.corrected != 0) bad++;
    end
    check(bad == 0, $sformatf("%s: clean reads converge in one iteration, or none at limit 0", name
          ));
  endtask

  initial begin
    automatic
    string
    names[$] = '{
        "dense_z32",
        "hazard_z64",
        "hazard_z256",
        "cli_z80",
        "cli_z96",
        "cli_z112",
        "ent_z256",
        "z32",
        "z48",
        "cli_z128"
    };
    passed = 0;
    failed = 0;
    if (!$value$plusargs("cases=%s", cases_dir)) cases_dir = "dv/tests/cases";
    check_norm();
    foreach (names[i]) begin
      automatic
      string
      prof = (names[i].substr(
          0, 3
      ) == "ent_" || names[i].substr(
          0, 0
      ) == "z" || names[i] == "cli_z128") ? names[i] : {"soft_", names[i]};
      $display("cross-check %s", names[i]);
      check_cross(names[i], prof);
    end
    check_range("z32");
    check_range("ent_z256");
    check_wrong("z32");
    check_wrong("ent_z256");
    check_clean("ent_z256");
    check_clean("z48");
    $display("%0d passed, %0d failed", passed, failed);
    $finish;
  end

endmodule
