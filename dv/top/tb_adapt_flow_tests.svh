// LLR adaptation over whole flows

class adapt_flow_tests extends adapt_tests;

  // Convergence frames: a Z = 128 profile on the lower page, as the accuracy run reads page 0
  localparam int ConvergeProfile = 2;
  localparam int PageLower = 0;
  localparam int ConvergeFrames = 12;

  // Gain that maps 16 x log2 of a likelihood ratio onto the scale of the generated tables
  localparam int ConvergeGain = 8'h14;
  localparam int LearnUpdates = 4;
  localparam int LearnMost = 30;

  // Largest distance allowed between an adapted value and the generated one
  localparam int GeneratedSlack = 3;

  // Soft index counts by written bit of the convergence frames
  static longint unsigned index_counts[2][8];

  static function string converge_name();
    return "cli_z128";
  endfunction

  // Soft read of a job, or null when it made none
  static function ref_read soft_read_of(int tag);
    if (!jobs.exists(tag)) return null;
    foreach (jobs[tag].reads[r]) begin
      if (jobs[tag].reads[r].r.req.strobes > 1) return jobs[tag].reads[r];
    end
    return null;
  endfunction

  static function bit soft_ok(int tag);
    return jobs.exists(tag) && jobs[tag].completed && jobs[tag].cpl.status == StatusOk &&
        jobs[tag].cpl.step == StepSoftDecode;
  endfunction

  // Counts a converged frame adds to its key, from the model's read and the written codeword
  static function ks_ref_adapt_pkg::adapt_line_t frame_line(int tag);
    ref_job j;
    ref_read rr;
    byte unsigned index[];
    byte unsigned payload_index[];
    bit decoded[];
    int unsigned k;
    j  = jobs[tag];
    rr = soft_read_of(tag);
    k  = j.profile.k_bits();
    soft_index_of(j, rr, index);
    payload_index = new[k];
    decoded = new[k];
    for (int unsigned n = 0; n < k; n++) begin
      payload_index[n] = index[n];
      decoded[n] = j.codeword[n/BeatW][n%BeatW];
    end
    return ks_ref_adapt_pkg::frame_counts(payload_index, decoded, k);
  endfunction

  // Read one key's 16 counts through the bin window
  static task read_line(input int key, output ks_ref_adapt_pkg::adapt_line_t line);
    reg_write(RegAdaptBinAddr, 32'(16 * key));
    for (int i = 0; i < 8; i++) begin
      logic [31:0] data;
      reg_read(RegAdaptBinData, data);
      line.bits[i] = longint'(data);
      reg_read(RegAdaptBinData, data);
      line.ones[i] = longint'(data);
    end
  endtask

  // Read one LLR set and require that the model allows no other value for any entry
  static task check_exact_set(input int profile, input int page, input bit seven, input string what,
                              output int values[8]);
    check_set(profile, page, 0, seven, what, values);
    for (int i = 0; i < 8; i++) begin
      bit either;
      int other;
      void'(u_adapt.llr_expected(llr_index(profile, page, 0, seven, i), either, other));
      if (either) fail($sformatf("%s: entry %0d may hold either of two values", what, i));
    end
  endtask

  static function bit same_entries(int a[8], int b[8], int first, int last);
    for (int i = first; i <= last; i++) if (a[i] != b[i]) return 0;
    return 1;
  endfunction

  // Convergence frames

  static function desc_t converge_job(int die);
    return
        submit_at(ConvergeProfile, converge_name(), stim_range(1000), die, new_group(), PageLower);
  endfunction

  // Add the soft indices of a range of jobs to the counts by written bit
  static function void count_indices(int from, int to);
    for (int t = from; t < to; t++) begin
      ref_read rr;
      byte unsigned index[];
      rr = soft_read_of(t);
      if (rr == null) continue;
      soft_index_of(jobs[t], rr, index);
      for (int unsigned n = 0; n < jobs[t].profile.n_bits(); n++) begin
        index_counts[jobs[t].codeword[n/BeatW][n%BeatW]][index[n]]++;
      end
    end
  endfunction

  // LLR set that the accuracy flow's generator derives from the same counts
  static function void generated_set(output int values[8], output real floats[8]);
    real zeros;
    real ones;
    real largest;
    zeros = 0.0;
    ones = 0.0;
    largest = 0.0;
    for (int i = 0; i < 8; i++) begin
      zeros += real'(index_counts[0][i]);
      ones += real'(index_counts[1][i]);
    end
    for (int i = 0; i < 8; i++) begin
      floats[i] = $ln(((real'(index_counts[0][i]) + 0.5) / zeros) /
                      ((real'(index_counts[1][i]) + 0.5) / ones));
      if (floats[i] > largest) largest = floats[i];
      if (-floats[i] > largest) largest = -floats[i];
    end
    for (int i = 0; i < 8; i++) begin
      int v;
      v = int'($floor(15.0 / largest * floats[i] + 0.5));
      values[i] = v > 15 ? 15 : v < -16 ? -16 : v;
    end
  endfunction

  // Run a batch of frames at once and count the jobs that did not end OK
  static task converge_batch(input string what, output int errors);
    int from;
    int soft_frames;
    from = first_tag();
    for (int i = 0; i < ConvergeFrames; i++) void'(converge_job(i % 2 ? DieSoft : DieSoftB));
    wait_jobs(QuietLimit * 4, what);
    errors = 0;
    soft_frames = 0;
    for (int t = from; t < first_tag(); t++) begin
      if (soft_read_of(t) != null) soft_frames++;
      if (!soft_ok(t)) errors++;
    end
    count_indices(from, first_tag());
    require(soft_frames == ConvergeFrames, $sformatf(
            "%s: %0d of %0d jobs made a soft read", what, soft_frames, ConvergeFrames));
    note($sformatf("%s: %0d frame errors in %0d soft frames", what, errors, ConvergeFrames));
  endtask

  // Frame errors at the accuracy run's middle raw BER from a table of magnitudes 1, before and
  // after adaptation
  static task test_adapt_converge();
    int flat[8] = '{1, 1, 1, 1, -1, -1, -1, -1};
    int flat_three[4] = '{1, 1, -1, -1};
    int key;
    int errors_before;
    int errors_after;
    int learn_from;
    int learned;
    int learn_added;
    int learn_dropped;
    int adapted[8];
    int generated[8];
    real floats[8];
    string text;
    foreach (index_counts[v, i]) index_counts[v][i] = 0;
    start_adapt(7, 4, MiddleBer);
    ks_nand_vt_pkg::set_die_ber(DieSoft, PageLower, MiddleBer);
    ks_nand_vt_pkg::set_die_ber(DieSoftB, PageLower, MiddleBer);
    load_profile(ConvergeProfile, get_profile(converge_name()));
    load_llr(ConvergeProfile, flat, flat_three);
    key = key_of(0, PageLower, 0, 1);
    configure_adapt(16'(1 << ConvergeProfile), 12, 16, ConvergeGain, '0, 0, 0);

    // Measure the flat table with the unit disabled
    converge_batch("adapt_converge before", errors_before);
    check_adapt_stats("adapt_converge before");

    // Learn from the frames that converge, one at a time so that each decodes with a known set
    reg_write(RegAdaptCtrl, 32'h1);
    learn_from = first_tag();
    learned = 0;
    while (u_adapt.update_count < LearnUpdates && learned < LearnMost) begin
      desc_t d;
      longint unsigned updates_before;
      updates_before = u_adapt.update_count;
      d = converge_job(learned % 2 ? DieSoft : DieSoftB);
      wait_tag(d);
      if (u_adapt.update_count != updates_before) wait_quiet("adapt_converge update");
      learned++;
    end
    count_indices(learn_from, first_tag());
    learn_added   = 0;
    learn_dropped = 0;
    for (int t = learn_from; t < first_tag(); t++) begin
      if (soft_ok(t)) learn_added++;
      else learn_dropped++;
    end
    note($sformatf(
         "adapt_converge: %0d learning frames, %0d added, %0d dropped, %0d updates",
         learned,
         learn_added,
         learn_dropped,
         u_adapt.update_count
         ));
    require(u_adapt.update_count >= LearnUpdates, $sformatf(
            "%0d updates after %0d learning frames", u_adapt.update_count, learned));

    // Disable the unit, then read the adapted set, the bins and the counters
    reg_write(RegAdaptCtrl, 32'h0);
    wait_quiet("adapt_converge disabled");
    check_exact_set(ConvergeProfile, PageLower, 1, "adapt_converge adapted", adapted);
    check_bins(key, "adapt_converge");
    reg_expect(RegStatAdaptFrames, 32'(learn_added), '1, "STAT_ADAPT_FRAMES of learning frames");
    reg_expect(RegStatAdaptDropped, 32'(learn_dropped), '1,
               "STAT_ADAPT_DROPPED of learning frames");
    reg_expect(RegStatAdaptUpdates, 32'(u_adapt.update_count), '1, "STAT_ADAPT_UPDATES");

    // Measure the adapted table on the same kind of frames, with no update running
    converge_batch("adapt_converge after", errors_after);

    // Compare with the set that the generator derives from every frame of the test
    generated_set(generated, floats);
    text = "";
    foreach (adapted[i]) text = {text, $sformatf(" %0d/%0d", adapted[i], generated[i])};
    $display("adapt_converge: raw BER %0.4f, %0d frame errors of %0d before adaptation, %0d after",
             MiddleBer, errors_before, ConvergeFrames, errors_after);
    $display("adapt_converge: adapted/generated set, index 0 to 7:%s", text);
    text = "";
    foreach (floats[i]) text = {text, $sformatf(" %0.2f", floats[i])};
    $display("adapt_converge: float LLRs of the test's frames:%s", text);
    for (int i = 0; i < 8; i++) begin
      int distance;
      distance = adapted[i] > generated[i] ? adapted[i] - generated[i] : generated[i] - adapted[i];
      require((adapted[i] > 0) == (generated[i] > 0) && distance <= GeneratedSlack, $sformatf(
              "adapted value %0d of index %0d within %0d of the generated %0d",
              adapted[i],
              i,
              GeneratedSlack,
              generated[i]
              ));
    end
    require(
        errors_after < errors_before, $sformatf(
        "frame errors fall after adaptation (%0d before, %0d after)", errors_before, errors_after));
    finish_adapt("adapt_converge");
  endtask

  // Soft-decoded stripe members, one stripe with a second failing member, then soft host jobs
  static task test_adapt_stripe();
    localparam int Hosts = 8;
    desc_t a;
    desc_t b;
    int from;
    int key;
    int members_ok;
    int added;
    int dropped;
    int nonzero;
    real member_sigma;
    ks_ref_adapt_pkg::adapt_line_t want;
    from = first_tag();
    stripe_tests::start_stripe(2);
    reg_write(AddrHardCtrl, 32'h0);
    set_strobes(7);

    // Members decode their soft reads, and the hard decoder never corrects them
    member_sigma = ks_nand_vt_pkg::sigma_for_ber(ks_nand_vt_pkg::MediaTlc, PageSoft, AdaptBer);
    for (int die = 8; die < 22; die++) ks_nand_vt_pkg::die_sigma[die] = member_sigma;
    ks_nand_vt_pkg::set_die_ber(DieSoft, PageSoft, AdaptBer);
    wait_adapt_sweep("adapt_stripe");

    // A window no key reaches, so that the bins hold plain sums
    configure_adapt(16'h0003, 22, 16, ConvergeGain);
    key = key_of(0, PageSoft, 0, 1);
    a = stripe_tests::submit_stripe(0, stripe_tests::group_of(0, 5), 1, 8, stripe_tests::OwnGarbage,
                                    3);
    b = stripe_tests::submit_stripe(0, stripe_tests::group_of(0, 6), 0, 16,
                                    stripe_tests::OwnGarbage);
    stripe_tests::wait_done(a, 600_000);
    stripe_tests::wait_done(b, 600_000);
    stripe_tests::show_run(a);
    stripe_tests::show_run(b);
    stripe_tests::expect_cpl(a, StatusUncorrectable, StepStripe);
    stripe_tests::expect_cpl(b, StatusOk, StepStripe);

    // Count member frames that converged and went to stripe rebuild
    members_ok = 0;
    foreach (ks_ref_stripe_pkg::runs[t]) begin
      foreach (ks_ref_stripe_pkg::runs[t].members[k]) begin
        ks_ref_stripe_pkg::member_run m;
        m = ks_ref_stripe_pkg::runs[t].members[k];
        if (m.finished && m.status == StatusOk && m.job.final_action.cpl.step == StepSoftDecode)
          members_ok++;
      end
    end
    note($sformatf(
         "adapt_stripe: %0d member frames converged, %0d member soft reads",
         members_ok,
         u_adapt.member_soft_reads
         ));
    require(members_ok >= int'(AdaptQueueDepth), $sformatf(
            "%0d converged member frames, at least the queue's %0d", members_ok, AdaptQueueDepth));

    // Soft host jobs, twice as many as the queue holds, must all complete
    for (int i = 0; i < Hosts; i++) begin
      void'(submit_at(1, "z32", stim_range(1000), DieSoft, new_group(), PageSoft));
    end
    wait_jobs(QuietLimit, "adapt_stripe host jobs");
    wait_quiet("adapt_stripe");

    // Work out the counters and the key's bins from the host jobs alone
    added = 0;
    dropped = 0;
    want = ks_ref_adapt_pkg::empty_line();
    for (int t = from; t < first_tag(); t++) begin
      if (soft_read_of(t) == null) continue;
      if (soft_ok(t)) begin
        added++;
        want = ks_ref_adapt_pkg::add_line(want, frame_line(t));
      end else begin
        dropped++;
      end
    end
    note($sformatf("adapt_stripe: host frames %0d added, %0d dropped", added, dropped));
    require(added >= Hosts - 2, $sformatf("%0d of %0d soft host jobs decoded OK", added, Hosts));
    reg_expect(RegStatAdaptFrames, 32'(added), '1, "STAT_ADAPT_FRAMES of host frames");
    reg_expect(RegStatAdaptDropped, 32'(dropped), '1, "STAT_ADAPT_DROPPED of host frames");
    reg_expect(RegStatAdaptUpdates, 32'h0, '1, "STAT_ADAPT_UPDATES");
    reg_expect(RegAdaptStatus, 32'h0, 32'h0000_0703, "ADAPT_STATUS with no frame held");

    // Every key but the host jobs' one must read zero
    nonzero = 0;
    reg_write(RegAdaptBinAddr, 32'h0);
    for (int k = 0; k < 128; k++) begin
      for (int i = 0; i < 8; i++) begin
        logic [31:0] bits;
        logic [31:0] ones;
        reg_read(RegAdaptBinData, bits);
        reg_read(RegAdaptBinData, ones);
        if (k != key && (bits != 0 || ones != 0)) nonzero++;
        if (k == key && (longint'(bits) != want.bits[i] || longint'(ones) != want.ones[i])) begin
          fail($sformatf(
               "adapt_stripe: key 0x%02x index %0d reads %0d/%0d, host frames give %0d/%0d",
               k,
               i,
               ones,
               bits,
               want.ones[i],
               want.bits[i]
               ));
        end
      end
    end
    require(nonzero == 0, $sformatf("%0d counts of other keys nonzero", nonzero));
    stripe_tests::finish_stripe("adapt_stripe");
    finish_adapt("adapt_stripe");
  endtask

  // Run frames one at a time until one updates the key, and work out the set it must write from
  // the bins read just before that frame
  static task frames_to_update(input int key, input bit seven, input int loaded[8],
                               input string what, output int want[8], input int number = 1,
                               input string name = "z32", input int gain = ConvergeGain,
                               input int min_count = 16, input int die = DieSoft);
    int frames;
    longint unsigned updates_before;
    ks_ref_adapt_pkg::adapt_line_t line;
    llr_set_t values;
    logic [NumSoftIndex-1:0] written;
    frames = 0;
    updates_before = u_adapt.update_count;
    while (u_adapt.update_count == updates_before && frames < 40) begin
      desc_t d;
      read_line(key, line);
      d = submit_at(number, name, stim_range(1000), die, new_group(), PageSoft);
      wait_tag(d);
      frames++;
      if (u_adapt.update_count != updates_before) begin
        require(soft_ok(int'(d.tag)), {what, ": the frame that updated decoded OK"});
        line = ks_ref_adapt_pkg::add_line(line, frame_line(int'(d.tag)));
      end
    end
    require(u_adapt.update_count == updates_before + 1, $sformatf(
            "%s: one update after %0d frames", what, frames));
    require(u_adapt.update_keys[$] == key, $sformatf("%s: update of key 0x%02x", what, key));
    ks_ref_adapt_pkg::update_values(line, seven, gain, min_count, values, written);
    for (int i = 0; i < 8; i++) want[i] = written[i] ? int'(values[i]) : loaded[i];
    wait_quiet(what);
    note($sformatf(
         "%s: key 0x%02x updated after %0d frames from%s",
         what,
         key,
         frames,
         ks_ref_adapt_pkg::line_text(
             line
         )
         ));
  endtask

  // Z = 32 frames on the client build's 32 soft lanes, up to an update of each strobe set
  static task test_adapt_client();
    int seven_key;
    int three_key;
    int loaded_seven[8];
    int loaded_three[8];
    int want_seven[8];
    int want_three[8];
    int seven[8];
    int three[8];
    if (SoftLanes != 32) begin
      fail("adapt_client: runs on the client build only");
      return;
    end
    start_adapt(7, 4, AdaptBer);
    seven_key = key_of(0, PageSoft, 0, 1);
    three_key = key_of(0, PageSoft, 0, 0);
    check_exact_set(1, PageSoft, 1, "adapt_client loaded seven", loaded_seven);
    check_exact_set(1, PageSoft, 0, "adapt_client loaded three", loaded_three);
    configure_adapt(16'h0002, 12, 16, ConvergeGain);

    // Seven strobes
    frames_to_update(seven_key, 1, loaded_seven, "adapt_client seven", want_seven);
    check_bins(seven_key, "adapt_client seven");
    check_exact_set(1, PageSoft, 1, "adapt_client adapted seven", seven);
    require(seven == want_seven, "seven-strobe set as the update rule gives from the bins read");
    require(seven != loaded_seven, "the update changed the seven-strobe set");

    // Three strobes
    set_strobes(3);
    frames_to_update(three_key, 0, loaded_three, "adapt_client three", want_three);
    check_bins(three_key, "adapt_client three");
    check_bins(seven_key, "adapt_client seven after the three-strobe frames");
    check_exact_set(1, PageSoft, 0, "adapt_client adapted three", three);
    require(three == want_three, "three-strobe set as the update rule gives from the bins read");
    require(!same_entries(three, loaded_three, 0, 3), "the update changed the three-strobe set");
    require(same_entries(three, loaded_three, 4, 7), "indices 4 to 7 of the three-strobe set kept");
    check_exact_set(1, PageSoft, 1, "adapt_client seven after three", seven);
    require(seven == want_seven, "the three-strobe update left the seven-strobe set");
    set_strobes(7);
    finish_adapt("adapt_client");
  endtask

endclass
