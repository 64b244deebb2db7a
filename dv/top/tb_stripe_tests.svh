// Stripe rebuild tests

class stripe_tests extends top_tests;

  // How the job's own codeword fails
  typedef enum int {
    OwnGarbage,
    OwnErrorBeat,
    OwnShortPlane,
    OwnTimeout,
    OwnErased,
    OwnClean
  } own_fault_e;

  // Rows far from the ones other tests hand out, one tracker group each
  localparam int StripeRowBase = 24'h60_0000;

  // Retry table that recovers a die shifted by ShiftedBy steps
  localparam real ShiftedBy = 20.0;

  static int next_stripe_row = 0;
  static ks_ref_stripe_pkg::stripe_group small_groups[$];
  static ks_ref_stripe_pkg::stripe_group big_groups[$];

  static function string own_text(own_fault_e own);
    case (own)
      OwnGarbage: return "uncorrectable plane";
      OwnErrorBeat: return "error beat";
      OwnShortPlane: return "short plane";
      OwnTimeout: return "read that never returns";
      OwnErased: return "erased page";
      default: return "clean read";
    endcase
  endfunction

  static function void garbage_plane(ref_profile p, output beat_t plane[$]);
    plane.delete();
    for (int b = 0; b < int'(p.plane_beats()); b++) plane.push_back(stim_beat());
  endfunction

  static function void erased_page(ref_profile p, output beat_t plane[$]);
    plane.delete();
    for (int b = 0; b < int'(p.plane_beats()); b++) plane.push_back('1);
  endfunction

  // Every die TLC and clean, so that a member reads as its test intends
  static function void clean_dies();
    for (int d = 0; d < int'(NumDies); d++) begin
      ks_nand_vt_pkg::die_media[d] = ks_nand_vt_pkg::MediaTlc;
      ks_nand_vt_pkg::die_sigma[d] = 2.5;
      ks_nand_vt_pkg::die_shift[d] = 0.0;
    end
  endfunction

  static function void shift_die(int die);
    ks_nand_vt_pkg::die_shift[die] = ShiftedBy;
    ks_nand_vt_pkg::die_sigma[die] = 3.0;
  endfunction

  // LLR sets of a profile for every page type and bucket
  static task load_llr(input int number);
    int seven[8] = '{15, 10, 6, 2, -2, -6, -10, -15};
    int three[4] = '{15, 5, -5, -15};
    for (int page = 0; page < int'(NumPageTypes); page++) begin
      reg_write(AddrLlrAddr, 32'((number << 8) | (page << 6)));
      for (int bucket = 0; bucket < 4; bucket++) begin
        for (int i = 0; i < 8; i++) reg_write(AddrLlrData, i < 4 ? 32'(three[i]) & 32'h1F : 0);
        for (int i = 0; i < 8; i++) reg_write(AddrLlrData, 32'(seven[i]) & 32'h1F);
      end
    end
  endtask

  // Settings shared by the stripe tests
  static task configure(input int budget);
    reg_write(AddrReadBudget, 32'(budget));
    reg_write(AddrValleyCtrl, {15'b0, 1'b0, 8'd4, 4'b0, 4'd8});
    for (int page = 0; page < 3; page++) begin
      reg_write(AddrRetryTable + 12'(4 * (8 * page)), {4{8'(-int'(ShiftedBy))}});
      reg_write(AddrRetryTable + 12'(4 * (8 * page + 1)), {4{8'(int'(ShiftedBy))}});
    end
    load_llr(0);
    load_llr(1);
  endtask

  // Bring the block up with the stripe model installed
  static task start_stripe(input int budget = 4);
    ks_ref_stripe_pkg::install();
    clean_dies();
    start_block();
    configure(budget);
    u_chan.latency_min = '{200, 400};
    u_chan.latency_max = '{600, 900};
    if (small_groups.size() == 0) begin
      ks_ref_stripe_pkg::load_groups(cases_dir, "z32", get_profile("z32"), small_groups);
      ks_ref_stripe_pkg::load_groups(cases_dir, big_name, get_profile(big_name), big_groups);
      ks_ref_stripe_pkg::check_groups(small_groups, "stripe_z32");
      ks_ref_stripe_pkg::check_groups(big_groups, {"stripe_", big_name});
    end
  endtask

  // Index of the n-th group of a width
  static function int group_of(bit big, int width, int nth = 0);
    int seen = 0;
    if (big) begin
      foreach (big_groups[g]) begin
        if (big_groups[g].width == width) begin
          if (seen == nth) return g;
          seen++;
        end
      end
    end else begin
      foreach (small_groups[g]) begin
        if (small_groups[g].width == width) begin
          if (seen == nth) return g;
          seen++;
        end
      end
    end
    $fatal(1, "no stripe group %0d of width %0d", nth, width);
    return -1;
  endfunction

  // Program every member of a group, make the job's own codeword fail and queue the job
  static function desc_t submit_stripe(bit big, int group, int index, int first_die,
                                       own_fault_e own, int bad_member = -1, bit push = 1);
    ks_ref_stripe_pkg::stripe_group g;
    desc_t d;
    ref_word_t cw[];
    beat_t plane[$];
    int row;
    g   = big ? big_groups[group] : small_groups[group];
    row = StripeRowBase + 8 * next_stripe_row;
    next_stripe_row++;
    d = '0;
    d.tag = TagW'(next_tag);
    d.die = DieW'(first_die + index);
    d.row = RowAddrW'(row);
    d.cw_index = CwIndexW'(stim_range(3));
    d.page_type = PageTypeW'(stim_range(2));
    d.profile = big ? ProfileW'(0) : ProfileW'(1);
    d.dest = alloc_dest(g.profile.payload_bytes());
    d.bucket = BucketW'(stim_range(3));
    d.offsets = small_offsets();
    d.stripe_width = StripeWidthW'(g.width);
    d.member_index = MemberW'(index);
    d.stripe_first_die = DieW'(first_die);

    // Program the members on their dies
    for (int k = 0; k < int'(g.width); k++) begin
      g.member(k, cw);
      plane.delete();
      foreach (cw[b]) plane.push_back(cw[b]);
      ks_nand_pkg::erase_wordline(first_die + k, row, d.cw_index);
      ks_nand_pkg::program_page(first_die + k, row, d.cw_index, d.page_type, plane, 0);
    end
    if (bad_member >= 0) begin
      garbage_plane(g.profile, plane);
      ks_nand_pkg::force_plane(first_die + bad_member, row, d.cw_index, d.page_type, plane);
    end

    // Spoil the job's own read; a fault on read 0 of the row hits only the job's first read
    case (own)
      OwnGarbage: begin
        garbage_plane(g.profile, plane);
        ks_nand_pkg::force_plane(d.die, row, d.cw_index, d.page_type, plane);
      end
      OwnErrorBeat: u_chan.set_fault(row, FaultErrorBeat, 0, 0);
      OwnShortPlane: u_chan.set_fault(row, FaultShortPlane, 0, 0, 0);
      OwnTimeout: u_chan.hold_read(row, 0);
      OwnErased: begin
        erased_page(g.profile, plane);
        ks_nand_pkg::force_plane(d.die, row, d.cw_index, d.page_type, plane);
      end
      default: ;
    endcase
    g.member(index, cw);
    new_job(d, cw);
    note($sformatf(
         "stripe: tag 0x%04x width %0d index %0d first die %0d row 0x%06x, own codeword: %s%s",
         d.tag,
         g.width,
         index,
         first_die,
         row,
         own_text(
             own
         ),
         bad_member >= 0 ? $sformatf(
             ", member %0d unreadable", bad_member
         ) : ""
         ));
    if (push) u_desc.push(d);
    return d;
  endfunction

  static function bit done(desc_t d);
    return jobs[int'(d.tag)].completed || jobs[int'(d.tag)].dropped;
  endfunction

  static task wait_done(input desc_t d, input longint unsigned limit = 400_000);
    longint unsigned start;
    start = cycle;
    while (!done(
        d
    )) begin
      @(posedge clk);
      if (cycle - start > limit) begin
        fail($sformatf("tag 0x%04x not completed after %0d cycles", d.tag, limit));
        break;
      end
    end
  endtask

  // Check one job's completion status and step
  static function void expect_cpl(desc_t d, status_e status, step_e step);
    ref_job j;
    j = jobs[int'(d.tag)];
    if (!j.completed) begin
      fail($sformatf("tag 0x%04x has not completed", d.tag));
    end else if (j.cpl.status != status || j.cpl.step != step) begin
      fail($sformatf(
           "tag 0x%04x completed with status %0d step %0d, expected status %0d step %0d",
           d.tag,
           j.cpl.status,
           j.cpl.step,
           status,
           step
           ));
    end
  endfunction

  static function ks_ref_stripe_pkg::stripe_run run_of(desc_t d);
    if (!ks_ref_stripe_pkg::runs.exists(int'(d.tag))) return null;
    return ks_ref_stripe_pkg::runs[int'(d.tag)];
  endfunction

  static function int members_read_of(desc_t d);
    ks_ref_stripe_pkg::stripe_run run;
    run = run_of(d);
    return run == null ? 0 : run.members.size();
  endfunction

  static function bit members_busy(desc_t d);
    ks_ref_stripe_pkg::stripe_run run;
    run = run_of(d);
    if (run == null) return 0;
    foreach (run.members[k]) if (ks_ref_stripe_pkg::read_outstanding(run.members[k])) return 1;
    return 0;
  endfunction

  // Print when each member of a stripe read and how it ended
  static function void show_run(desc_t d);
    ks_ref_stripe_pkg::stripe_run run;
    run = run_of(d);
    if (run == null) return;
    foreach (run.members[k]) begin
      ks_ref_stripe_pkg::member_run m;
      m = run.members[k];
      note($sformatf(
           "  member %0d ctx %0d: %0d reads from cycle %0d to %0d, %s",
           k,
           m.ctx,
           m.job.reads.size(),
           m.first_issue,
           m.last_end,
           m.finished ? $sformatf(
               "ended with status %0d", m.status
           ) : "stopped or running"
           ));
    end
  endfunction

  // Count members whose first read came well after the stripe job completed
  static function int late_members(desc_t d, longint unsigned slack);
    ks_ref_stripe_pkg::stripe_run run;
    int n = 0;
    run = run_of(d);
    if (run == null || !jobs[int'(d.tag)].completed) return 0;
    foreach (run.members[k]) begin
      if (run.members[k].first_issue > jobs[int'(d.tag)].cpl_cycle + slack) n++;
    end
    return n;
  endfunction

  // Read the statistics counters and compare them with the models' counts
  static task check_stripe_stats(input string what);
    note($sformatf("%s: checking the statistics counters", what));
    repeat (50) @(posedge clk);
    for (int s = 0; s < 6; s++) begin
      reg_expect(AddrStatCplBase + 12'(4 * s), 32'(stat_cpl[s]), '1, $sformatf("STAT_CPL %0d", s));
    end
    for (int k = 0; k < 7; k++) begin
      reg_expect(AddrStatStepBase + 12'(4 * k), 32'(stat_step[k]), '1, $sformatf("STAT_STEP %0d", k
                 ));
    end
    reg_expect(AddrStatReads, 32'(stat_reads), '1, "STAT_READS");
    reg_expect(AddrStatSoftReads, 32'(stat_soft_reads), '1, "STAT_SOFT_READS");
    reg_expect(AddrStatRebuilds, 32'(ks_ref_stripe_pkg::stat_rebuilds), '1, "STAT_REBUILDS");
    reg_expect(AddrStatTimeouts, 32'(stat_timeouts), '1, "STAT_TIMEOUTS");

    // Stopped members make an unknown number of decodes and lookups
    if (!ks_ref_stripe_pkg::stats_exact) begin
      note($sformatf("%s: decode sums and lookups not compared after a failed stripe", what));
    end else begin
      logic [31:0] hits;
      logic [31:0] misses;
      reg_expect(AddrStatHardIter, 32'(stat_hard_iter), '1, "STAT_HARD_ITER");
      reg_expect(AddrStatHardCorr, 32'(stat_hard_corr), '1, "STAT_HARD_CORR");
      reg_expect(AddrStatSoftIter, 32'(stat_soft_iter), '1, "STAT_SOFT_ITER");
      reg_expect(AddrStatSoftCorr, 32'(stat_soft_corr), '1, "STAT_SOFT_CORR");
      reg_read(AddrStatTrackerHits, hits);
      reg_read(AddrStatTrackerMisses, misses);
      if (longint'(hits) < stat_hits_min || longint'(hits) > stat_hits_max) begin
        fail($sformatf(
             "stat: STAT_TRACKER_HITS %0d outside [%0d, %0d]", hits, stat_hits_min, stat_hits_max));
      end
      if (longint'(hits) + longint'(misses) != stat_lookups) begin
        fail($sformatf(
             "stat: %0d tracker hits and %0d misses for %0d lookups", hits, misses, stat_lookups));
      end
    end
  endtask

  static task finish_stripe(input string what);
    wait_jobs(600_000, what);

    // Let stopped members drain before looking for reads left open
    wait_channel_idle();
    ks_ref_stripe_pkg::check_members_idle(what);
    check_stripe_stats(what);
    check_idle(what);
    note($sformatf(
         "%s: %0d member reads, %0d rebuilds, %0d stripes failed",
         what,
         ks_ref_stripe_pkg::members_read,
         ks_ref_stripe_pkg::stat_rebuilds,
         ks_ref_stripe_pkg::stripes_failed
         ));
  endtask

  // One failing codeword rebuilt from stripes of odd and even widths
  static task test_stripe_one();
    desc_t d[$];
    int widths[4] = '{2, 3, 4, 5};
    start_stripe(4);
    foreach (widths[w]) begin
      int g;
      g = group_of(0, widths[w]);
      d.push_back(submit_stripe(0, g, (w * 3) % widths[w], 2 * w, OwnGarbage));
    end
    d.push_back(submit_stripe(1, group_of(1, 3), 1, 9, OwnGarbage));
    d.push_back(submit_stripe(1, group_of(1, 4), 3, 12, OwnGarbage));
    d.push_back(submit_stripe(1, group_of(1, 2), 0, 17, OwnErrorBeat));
    wait_jobs(600_000, "stripe_one");
    foreach (d[i]) expect_cpl(d[i], StatusOk, StepStripe);
    finish_stripe("stripe_one");
  endtask

  // Stripes of 31 and 32 members take turns through the member contexts
  static task test_stripe_wide();
    desc_t a, b;
    bit seen_ctx[int];
    start_stripe(4);
    a = submit_stripe(0, group_of(0, 32), 5, 0, OwnErrorBeat);
    b = submit_stripe(0, group_of(0, 31), 30, 1, OwnGarbage);
    wait_jobs(900_000, "stripe_wide");
    expect_cpl(a, StatusOk, StepStripe);
    expect_cpl(b, StatusOk, StepStripe);
    require(members_read_of(a) == 31 && members_read_of(b) == 30,
            "every member of both stripes read");
    foreach (ks_ref_stripe_pkg::runs[t]) begin
      foreach (ks_ref_stripe_pkg::runs[t].members[k]) begin
        seen_ctx[ks_ref_stripe_pkg::runs[t].members[k].ctx] = 1;
      end
    end
    note($sformatf(
         "stripe_wide: members used %0d of %0d member contexts", seen_ctx.size(), MemberCtx));
    require(seen_ctx.size() == MemberCtx, "every member context used");
    finish_stripe("stripe_wide");
  endtask

  // A second failing member ends the job at once, and the next stripe is served after the drain
  static task test_stripe_two_fail();
    desc_t a, b, c, erased, flash;
    beat_t plane[$];
    start_stripe(1);
    a = submit_stripe(0, group_of(0, 32), 3, 0, OwnErrorBeat, 0);
    b = submit_stripe(0, group_of(0, 5), 2, 1, OwnErrorBeat);
    c = submit_stripe(0, group_of(0, 4), 0, 5, OwnGarbage, 2);
    wait_done(a);
    note($sformatf("stripe_two_fail: first stripe ended with %0d members read", members_read_of(a)
         ));
    show_run(a);
    require(members_read_of(a) < 31, "member requests stop after the failure");
    wait_jobs(600_000, "stripe_two_fail");
    if (late_members(a, 300) > 0) begin
      fail($sformatf(
           "stripe_two_fail: %0d members first read more than 300 cycles after the failure",
           late_members(
               a, 300
           )
           ));
    end
    expect_cpl(a, StatusUncorrectable, StepStripe);
    expect_cpl(b, StatusOk, StepStripe);
    expect_cpl(c, StatusUncorrectable, StepStripe);
    require(jobs[int'(a.tag)].cpl.reads == 1, "failed stripe job reports its own read only");

    // A member that ends ERASED or FLASH_ERROR fails the stripe as well
    erased = submit_stripe(0, group_of(0, 3, 2), 0, 20, OwnErrorBeat, -1, 0);
    erased_page(get_profile("z32"), plane);
    ks_nand_pkg::force_plane(22, int'(erased.row), erased.cw_index, erased.page_type, plane);
    u_desc.push(erased);
    flash = submit_stripe(0, group_of(0, 4, 3), 0, 24, OwnGarbage, -1, 0);
    u_chan.set_fault(int'(flash.row), FaultErrorBeat, 0, 1);
    u_desc.push(flash);
    wait_jobs(600_000, "stripe_two_fail members ending ERASED and FLASH_ERROR");
    expect_cpl(erased, StatusUncorrectable, StepStripe);
    expect_cpl(flash, StatusUncorrectable, StepStripe);
    finish_stripe("stripe_two_fail");
  endtask

  // The job's own read fails at the flash and goes to rebuild, not FLASH_ERROR
  static task test_stripe_own_die();
    desc_t d[$];
    desc_t timed, clean, spoilt, blank;
    start_stripe(12);
    reg_write(AddrReadTimeout, 32'd1);
    spoilt = submit_stripe(0, group_of(0, 4, 1), 2, 24, OwnErrorBeat);
    u_mem.add_error_range(spoilt.dest, spoilt.dest + 32, 2'b10);
    d.push_back(submit_stripe(0, group_of(0, 4), 1, 2, OwnErrorBeat));
    d.push_back(submit_stripe(0, group_of(0, 3), 2, 7, OwnShortPlane));
    timed = submit_stripe(0, group_of(0, 5), 4, 11, OwnTimeout);
    d.push_back(timed);
    d.push_back(submit_stripe(0, group_of(0, 2), 1, 17, OwnGarbage));
    clean = submit_stripe(0, group_of(0, 6), 0, 20, OwnClean);
    blank = submit_stripe(0, group_of(0, 5, 1), 1, 26, OwnErased);
    wait_done(timed, 600_000);

    // Let the abandoned read end, so that its context is freed
    u_chan.release_row(int'(timed.row));
    wait_jobs(600_000, "stripe_own_die");
    wait_channel_idle();
    foreach (d[i]) expect_cpl(d[i], StatusOk, StepStripe);
    expect_cpl(clean, StatusOk, StepFirstRead);
    expect_cpl(spoilt, StatusWriteError, StepStripe);
    u_mem.clear_errors();
    require(members_read_of(clean) == 0, "no member read for a job that decodes");
    expect_cpl(blank, StatusErased, StepFirstRead);
    require(members_read_of(blank) == 0, "no member read for an erased page");
    require(stat_timeouts == 1, "one read timeout");
    finish_stripe("stripe_own_die");
  endtask

  // A member that needs a retry read of its own
  static task test_stripe_member_rec();
    desc_t a, b, host;
    ks_ref_stripe_pkg::stripe_run run;
    start_stripe(12);
    shift_die(6);
    a = submit_stripe(0, group_of(0, 4), 0, 4, OwnErrorBeat);
    b = submit_stripe(0, group_of(0, 6), 5, 2, OwnGarbage);
    host = submit(1, "z32", 3, 6);
    wait_jobs(600_000, "stripe_member_rec");
    expect_cpl(a, StatusOk, StepStripe);
    expect_cpl(b, StatusOk, StepStripe);
    expect_cpl(host, StatusOk, StepRetry);
    run = run_of(a);
    if (run != null && run.members.exists(2)) begin
      note($sformatf(
           "stripe_member_rec: member on the shifted die made %0d reads",
           run.members[2].job.reads.size()
           ));
      require(run.members[2].job.reads.size() >= 2, "member recovered by its own retry read");
    end else begin
      fail("stripe_member_rec: member 2 of the first stripe was never read");
    end
    finish_stripe("stripe_member_rec");
  endtask

  // Stripe jobs that reach rebuild while another runs are served in order
  static task test_stripe_queue();
    desc_t a, b, c;
    longint unsigned start;
    start_stripe(4);
    a = submit_stripe(0, group_of(0, 16), 7, 0, OwnErrorBeat);
    start = cycle;
    while (ks_ref_stripe_pkg::run_order.size() == 0 && cycle - start < 100_000) @(posedge clk);
    b = submit_stripe(0, group_of(0, 4, 1), 3, 20, OwnErrorBeat);
    c = submit_stripe(0, group_of(0, 3, 1), 0, 24, OwnGarbage);
    wait_jobs(600_000, "stripe_queue");
    expect_cpl(a, StatusOk, StepStripe);
    expect_cpl(b, StatusOk, StepStripe);
    expect_cpl(c, StatusOk, StepStripe);
    require(jobs[int'(b.tag)].reads[0].r.end_cycle < jobs[int'(a.tag)].cpl_cycle,
            "second stripe job waited behind the first");
    if (ks_ref_stripe_pkg::run_order.size() != 3) begin
      fail($sformatf(
           "stripe_queue: %0d stripes served, expected 3", ks_ref_stripe_pkg::run_order.size()));
    end else begin
      int served[3];
      foreach (served[i]) served[i] = int'(ks_ref_stripe_pkg::run_order[i].host.desc.tag);
      if (served[0] != int'(a.tag) || served[1] != int'(b.tag) || served[2] != int'(c.tag)) begin
        fail($sformatf(
             "stripe_queue: served 0x%04x 0x%04x 0x%04x, expected 0x%04x 0x%04x 0x%04x",
             served[0],
             served[1],
             served[2],
             a.tag,
             b.tag,
             c.tag
             ));
      end
    end
    finish_stripe("stripe_queue");
  endtask

  // An open of the profile is refused while stopped members still hold it
  static task test_stripe_reload();
    desc_t a, b;
    ref_profile p;
    int refused;
    bit opened;
    longint unsigned start;
    start_stripe(1);
    p = get_profile("z32");

    // Members 2 and 3 read slowly, so that they are still running when member 1 fails
    ks_nand_vt_pkg::die_media[6] = ks_nand_vt_pkg::MediaQlc;
    ks_nand_vt_pkg::die_media[7] = ks_nand_vt_pkg::MediaQlc;
    u_chan.latency_min[1] = 15_000;
    u_chan.latency_max[1] = 16_000;
    a = submit_stripe(0, group_of(0, 4, 2), 0, 4, OwnGarbage, 1);
    wait_done(a);
    expect_cpl(a, StatusUncorrectable, StepStripe);
    note($sformatf("stripe_reload: stripe failed, member reads outstanding %0d", members_busy(a)));

    // Try the open until it is accepted
    refused = 0;
    opened  = 0;
    start   = cycle;
    while (!opened && cycle - start < 100_000) begin
      logic [31:0] rdata;
      bit slverr;
      reg_write(RegProfGeom, geom_word(p.mb, p.nb, p.z));
      apb_op(1, RegProfCmd, prof_cmd(1, CmdOpen), rdata, slverr);
      if (slverr) begin
        expect_log(ErrProfileBusy, 24'd1);
        if (refused == 0) begin
          reg_expect(RegProfValid, 32'h0002_0000, 32'h0002_0000,
                     "PROF_VALID use bit while refused");
        end
        refused++;
        repeat (500) @(posedge clk);
      end else begin
        opened = 1;
        on_prof_open(1);
        if (members_busy(a)) fail("stripe_reload: open accepted while a member still reads");
      end
    end
    note($sformatf("stripe_reload: open refused %0d times before it was accepted", refused));
    require(opened, "open accepted once the members have drained");
    require(refused > 0, "open refused while members held the profile");

    // Finish the reload and use the profile again
    if (opened) begin
      foreach (p.entry_row[e]) begin
        reg_write(RegProfEntry, entry_word(p.entry_row[e], p.entry_col[e], p.entry_shift[e]));
      end
      reg_write(RegProfCmd, prof_cmd(1, CmdCommit));
      on_prof_commit(1, p);
    end
    u_chan.latency_min[1] = 400;
    u_chan.latency_max[1] = 900;
    b = submit_stripe(0, group_of(0, 5, 2), 3, 8, OwnErrorBeat);
    wait_jobs(600_000, "stripe_reload");
    expect_cpl(b, StatusOk, StepStripe);
    finish_stripe("stripe_reload");
  endtask

  // Reset while members read, then a descriptor and an access in the first cycle after it
  static task test_stripe_reset();
    desc_t a, b;
    longint unsigned start;
    start_stripe(4);
    a = submit_stripe(0, group_of(0, 16, 0), 2, 3, OwnErrorBeat);
    start = cycle;
    while (!(members_read_of(
        a
    ) > 4 && members_busy(
        a
    )) && cycle - start < 200_000) begin
      @(posedge clk);
    end
    note($sformatf(
         "stripe_reset: reset with %0d members read and %0d reads in flight",
         members_read_of(
             a
         ),
         u_chan.in_flight()
         ));
    require(members_busy(a), "member reads in flight at the reset");
    @(negedge clk);
    rst_n = 0;
    repeat (3) @(negedge clk);
    u_apb.idle_max = 0;
    u_desc.gap_percent = 0;
    b = submit_stripe(0, group_of(0, 3, 2), 1, 10, OwnErrorBeat);
    begin
      apb_cmd_t cmd;
      int unsigned id;
      cmd.write = 0;
      cmd.addr = RegId;
      cmd.data = '0;
      id = apb_issued++;
      apb_queue.push_back(cmd);
      @(negedge clk);
      rst_n = 1;
      wait (apb_done > id);
      if (apb_slverr || apb_rdata !== 32'h4B53_4C44) begin
        fail($sformatf("reset: first access read 0x%08x (slverr %0d)", apb_rdata, apb_slverr));
      end
    end
    u_apb.idle_max = 3;
    u_desc.gap_percent = 20;
    wait_jobs(20_000, "after reset");
    expect_cpl(b, StatusDescError, StepNone);
    check_idle("after reset");

    // A stripe after the reset is rebuilt as usual
    load_profile(0, get_profile(big_name));
    load_profile(1, get_profile("z32"));
    configure(4);
    b = submit_stripe(0, group_of(0, 16, 0), 9, 3, OwnGarbage);
    wait_jobs(600_000, "stripe_reset");
    expect_cpl(b, StatusOk, StepStripe);
    finish_stripe("stripe_reset");
  endtask

  // Stripe jobs inside random traffic
  static task test_stripe_mix();
    desc_t stripes[$];
    int from;
    start_stripe(6);
    set_noise();
    log_drain_on = 1;
    from = first_tag();
    for (int i = 0; i < 48; i++) begin
      if (i % 8 == 3) begin
        int width, index, first;
        own_fault_e own;
        bit big;
        big   = i == 19;
        width = big ? 3 : stim_range(6, 3);
        index = stim_range(width - 1);
        first = stim_range(int'(NumDies) - width, 16);
        own   = own_fault_e'(stim_range(2));
        stripes.push_back(submit_stripe(
                          big, group_of(big, width, big ? 0 : stim_range(3)), index, first, own
                          ));
      end else begin
        case (stim_range(
            3
        ))
          0: void'(submit(1, "z32", i, group_die(DiesClean)));
          1: void'(submit(1, "z32", i, group_die(DiesMild)));
          2: void'(submit(0, big_name, i, group_die(DiesMild)));
          default: void'(submit(1, "z32", i, group_die(DiesNoisy)));
        endcase
      end
      repeat ($urandom_range(300)) @(posedge clk);
    end
    wait_jobs(900_000, "stripe_mix");
    foreach (stripes[i]) expect_cpl(stripes[i], StatusOk, StepStripe);
    require(count_where(from, first_tag(), StatusOk) >= 40, "most jobs of the mix OK");
    log_drain_on = 0;
    finish_stripe("stripe_mix");
  endtask

  // A member payload whose CRC fails leaves no trace, and the member's later payload counts
  static task test_stripe_member_crc();
    desc_t d[2];
    int groups[2] = '{13, 17};
    int index[2] = '{0, 1};
    int first[2] = '{2, 8};
    int unsigned pairs[$];
    int forced[$];
    ref_cw_set wrong;
    longint unsigned start;
    start_stripe(12);
    wrong = ref_load_cw({cases_dir, "/stripe_z32_wrong.cw"});
    ref_load_index({cases_dir, "/stripe_z32_wrong.idx"}, pairs);
    foreach (d[i]) d[i] = submit_stripe(0, groups[i], index[i], first[i], OwnErrorBeat, -1, 0);

    // Make the first read of each listed member return a plane that decodes to a wrong codeword
    for (int w = 0; w < int'(wrong.count); w++) begin
      foreach (d[i]) begin
        if (int'(pairs[2*w]) == groups[i] && int'(pairs[2*w+1]) != index[i]) begin
          ref_word_t plane[];
          beat_t q[$];
          wrong.get(w, plane);
          foreach (plane[b]) q.push_back(plane[b]);
          ks_nand_pkg::force_plane(first[i] + int'(pairs[2*w+1]), int'(d[i].row), d[i].cw_index,
                                   d[i].page_type, q);
          forced.push_back(i);
          forced.push_back(int'(pairs[2*w+1]));
        end
      end
    end
    foreach (d[i]) u_desc.push(d[i]);

    // Put the clean page back once the member's first read has been taken
    start = cycle;
    while (forced.size() > 0 && cycle - start < 400_000) begin
      @(posedge clk);
      for (int f = 0; f < forced.size(); f += 2) begin
        ks_ref_stripe_pkg::stripe_run run;
        int i, k;
        i   = forced[f];
        k   = forced[f+1];
        run = run_of(d[i]);
        if (run != null && run.members.exists(k)) begin
          ks_nand_pkg::unforce_plane(first[i] + k, int'(d[i].row), d[i].cw_index, d[i].page_type);
          forced.delete(f + 1);
          forced.delete(f);
          f -= 2;
        end
      end
    end
    wait_jobs(600_000, "stripe_member_crc");
    foreach (d[i]) begin
      expect_cpl(d[i], StatusOk, StepStripe);
      show_run(d[i]);
    end
    finish_stripe("stripe_member_crc");
  endtask

  // Whether a job's escalation has ended in a hand-over to stripe rebuild
  static function bit at_rebuild(desc_t d);
    ref_job j;
    ref_branch options[$];
    action_t a;
    j = jobs[int'(d.tag)];
    if (j.reads.size() == 0 || j.reads[$].r.outcome == ReadPending) return 0;
    expand(j, options);
    if (options.size() == 0) return 0;
    a = replay(j, options[0]);
    return a.kind == ActFinish && a.to_stripe;
  endfunction

  // RECOVERY_PER_DIE = 1 and a member on a die whose place is taken by host contexts
  static task test_stripe_fairness();
    localparam int Crowded = 5;
    desc_t a, b, c, e, f, z;
    ks_ref_stripe_pkg::stripe_run run;
    longint unsigned start;
    start_stripe(12);
    reg_write(AddrRecoveryPerDie, 32'd1);
    reset_per_die_seen();
    shift_die(Crowded);

    // Hold the member reads of a first stripe, so that the stripe unit stays busy
    z = submit_stripe(0, group_of(0, 8), 7, 16, OwnErrorBeat);
    start = cycle;
    while (!(jobs[int'(z.tag)].reads.size() > 0 &&
             jobs[int'(z.tag)].reads[0].r.outcome != ReadPending) && cycle - start < 100_000) begin
      @(posedge clk);
    end
    u_chan.hold_row(int'(z.row));

    // Two stripe jobs of the crowded die escalate one at a time and then wait for rebuild
    b = submit_stripe(0, group_of(0, 3, 3), 0, Crowded, OwnGarbage);
    c = submit_stripe(0, group_of(0, 3, 4), 0, Crowded, OwnGarbage);

    // Plain jobs of the crowded die need a retry read and wait for the place
    e = submit(1, "z32", 5, Crowded);
    f = submit(1, "z32", 6, Crowded);

    // This stripe has a member on the crowded die that needs a retry read too
    a = submit_stripe(0, group_of(0, 4, 3), 3, Crowded - 2, OwnErrorBeat);
    start = cycle;
    while (!(at_rebuild(b) && at_rebuild(c)) && cycle - start < 300_000) @(posedge clk);
    repeat (3000) @(posedge clk);
    note(
        "stripe_fairness: both stripe jobs of the crowded die wait for rebuild, releasing the first stripe");
    require(!done(b) && !done(c), "stripe jobs of the crowded die waiting for rebuild");
    u_chan.release_row(int'(z.row));
    wait_jobs(900_000, "stripe_fairness");
    expect_cpl(z, StatusOk, StepStripe);
    expect_cpl(a, StatusOk, StepStripe);
    expect_cpl(b, StatusOk, StepStripe);
    expect_cpl(c, StatusOk, StepStripe);

    // A plain job may also succeed at history, from the other one's tracker update
    foreach (jobs[t]) begin
      if ((t == int'(e.tag) || t == int'(f.tag)) && !(jobs[t].completed &&
          jobs[t].cpl.status == StatusOk && jobs[t].cpl.step inside {StepHistory, StepRetry})) begin
        fail($sformatf(
             "stripe_fairness: plain job 0x%04x did not complete OK by history or retry", t));
      end
    end

    // Check the member recovered while a stripe job of its die waited for rebuild
    run = run_of(a);
    if (run != null && run.members.exists(2) && run.members[2].job.reads.size() >= 2) begin
      longint unsigned retry_at;
      bit waited;
      retry_at = run.members[2].job.reads[1].r.issue_cycle;
      waited   = 0;
      foreach (jobs[t]) begin
        if ((t == int'(b.tag) || t == int'(c.tag)) && jobs[t].reads.size() > 0 &&
            jobs[t].reads[$].r.end_cycle < retry_at && jobs[t].cpl_cycle > retry_at) begin
          waited = 1;
        end
      end
      note($sformatf(
           "stripe_fairness: member on the crowded die retried at cycle %0d%s",
           retry_at,
           waited ? " while a stripe job of that die waited for rebuild" : ""
           ));
      require(waited, "member recovery while a stripe job of its die waits for rebuild");
    end else begin
      fail("stripe_fairness: member on the crowded die did not make a recovery read");
    end
    show_run(a);
    finish_stripe("stripe_fairness");
  endtask

  // Sum of the tracker lookups answered so far
  static task read_lookups(output longint unsigned count);
    logic [31:0] hits;
    logic [31:0] misses;
    reg_read(AddrStatTrackerHits, hits);
    reg_read(AddrStatTrackerMisses, misses);
    count = longint'(hits) + longint'(misses);
  endtask

  // Members stopped while they wait for a slot end without a read and give their contexts back
  static task test_stripe_stop_slot();
    localparam int Width = MemberCtx + 1;
    desc_t fillers[$];
    desc_t a, b;
    longint unsigned base, count, start;
    int read_at_stop;
    bit seen_ctx[int];
    ks_ref_stripe_pkg::stripe_run run;
    start_stripe(1);

    // Leave three unreserved slots and no member reserve
    reg_write(RegSlotReserve, {7'b0, 9'd0, 7'b0, 9'(NumSlots - 3)});

    // Hold two plain reads, so that one unreserved slot is left
    for (int i = 0; i < 2; i++) begin
      desc_t d;
      d = submit(1, "z32", i, 20 + i, 0, 0);
      u_chan.hold_row(int'(d.row));
      u_desc.push(d);
      fillers.push_back(d);
    end
    wait_reads_held(2);
    read_lookups(base);
    note($sformatf("stripe_stop_slot: two unreserved slots held, %0d lookups so far", base));

    // Hold the first member read, then end it with an error beat that fails the stripe
    a = submit_stripe(0, group_of(0, Width), 0, 0, OwnGarbage, -1, 0);
    u_chan.set_fault(int'(a.row), FaultErrorBeat, 0, 1);
    u_chan.hold_read(int'(a.row), 1);
    u_desc.push(a);
    wait_reads_held(3);

    // Wait for the lookups of the job and of every member, which come before their slot requests
    start = cycle;
    count = 0;
    while (count < base + 2 + Width - 1 && cycle - start < 100_000) begin
      repeat (20) @(posedge clk);
      read_lookups(count);
    end
    require(count == base + 2 + Width - 1, $sformatf(
            "%0d lookups before the member read ends, expected %0d", count, base + 2 + Width - 1));
    require(members_read_of(a) == 1, "one member read while the others wait for the slot");
    note($sformatf(
         "stripe_stop_slot: %0d members wait for a slot, letting the held member read fail",
         Width - 2
         ));
    u_chan.release_row(int'(a.row));
    wait_done(a);
    expect_cpl(a, StatusUncorrectable, StepStripe);
    require(jobs[int'(a.tag)].cpl.reads == 1, "failed stripe job reports its own read only");

    // Allow one read of a member granted before the stop, and none of the others
    start = cycle;
    while (members_busy(a) && cycle - start < 100_000) @(posedge clk);
    show_run(a);
    read_at_stop = members_read_of(a);
    note($sformatf(
         "stripe_stop_slot: %0d of %0d members read, the rest stopped before their grant",
         read_at_stop,
         Width - 1
         ));
    require(read_at_stop <= 2, $sformatf("%0d members read, at most 2 expected", read_at_stop));

    // Check the stopped members gave their slots and contexts back
    repeat (200) @(posedge clk);
    reg_expect(RegSlotStatus, NumSlots - 2, 32'h3FF, "SLOT_STATUS with only the plain reads held");
    reg_expect(RegStatus, 32'd2, 32'h03FF_03FF, "STATUS with only the plain jobs busy");
    foreach (fillers[i]) u_chan.release_row(int'(fillers[i].row));
    wait_jobs(400_000, "stripe_stop_slot plain jobs");
    foreach (fillers[i]) expect_cpl(fillers[i], StatusOk, StepFirstRead);
    reg_write(RegSlotReserve, 32'h0008_0008);

    // Run a second stripe on every member context
    b = submit_stripe(0, group_of(0, Width), 1, 10, OwnGarbage);
    wait_jobs(600_000, "stripe_stop_slot");
    expect_cpl(b, StatusOk, StepStripe);
    require(members_read_of(b) == Width - 1, "every member of the second stripe read");
    require(members_read_of(a) == read_at_stop, "no member of the failed stripe read later");
    run = run_of(b);
    if (run != null) foreach (run.members[k]) seen_ctx[run.members[k].ctx] = 1;
    require(seen_ctx.size() == MemberCtx, $sformatf(
            "second stripe used %0d of %0d member contexts", seen_ctx.size(), MemberCtx));
    finish_stripe("stripe_stop_slot");
  endtask

  // Wait until a hard decode result has reached the statistics
  static task wait_hard_decode(input logic [31:0] old_sum, output logic [31:0] new_sum);
    longint unsigned start;
    start   = cycle;
    new_sum = old_sum;
    while (new_sum == old_sum && cycle - start < 100_000) begin
      repeat (20) @(posedge clk);
      reg_read(AddrStatHardIter, new_sum);
    end
    require(new_sum != old_sum, "hard decode result counted");
  endtask

  // Jobs whose budget is spent wait for a recovery place, then finish or go to rebuild
  static task test_stripe_late_place();
    localparam int Die = 24;
    desc_t first, plain, striped;
    beat_t plane[$];
    logic [31:0] iter_sum;
    logic [31:0] iter_next;
    start_stripe(2);
    reg_write(AddrRecoveryPerDie, 32'h1);
    reset_per_die_seen();
    garbage_plane(get_profile("z32"), plane);

    // Hold the only place of the die with the first job's soft read
    first = submit(1, "z32", 0, Die, 0, 0);
    ks_nand_pkg::force_plane(Die, int'(first.row), first.cw_index, first.page_type, plane);
    u_chan.hold_read(int'(first.row), SoftRead);
    u_desc.push(first);
    wait_reads_held(1);
    note("stripe_late_place: first job holds the place with its soft read held");

    // Start later jobs of the die with a budget of one read
    reg_write(AddrReadBudget, 32'h1);
    reg_read(AddrStatHardIter, iter_sum);
    plain = submit(1, "z32", 1, Die, 0, 0);
    garbage_plane(get_profile("z32"), plane);
    ks_nand_pkg::force_plane(Die, int'(plain.row), plain.cw_index, plain.page_type, plane);
    u_desc.push(plain);
    wait_hard_decode(iter_sum, iter_next);
    iter_sum = iter_next;
    striped  = submit_stripe(0, group_of(0, 3, 1), 0, Die, OwnGarbage);
    wait_hard_decode(iter_sum, iter_next);
    note("stripe_late_place: both later jobs failed their first decode and wait for the place");
    repeat (500) @(posedge clk);
    require(!done(plain) && !done(striped), "jobs with a spent budget wait for the place");
    require(jobs[int'(plain.tag)].reads.size() == 1 && jobs[int'(striped.tag)].reads.size() == 1,
            "waiting jobs made one read each");

    // Let the first job end, so that the place passes to each waiter in turn
    u_chan.release_row(int'(first.row));
    wait_jobs(600_000, "stripe_late_place");
    expect_cpl(first, StatusUncorrectable, StepSoftDecode);
    expect_cpl(plain, StatusUncorrectable, StepFirstRead);
    expect_cpl(striped, StatusOk, StepStripe);
    require(
        jobs[int'(first.tag)].cpl.reads == 2 && jobs[int'(plain.tag)].cpl.reads == 1 &&
            jobs[int'(striped.tag)].cpl.reads == 1,
        "reads of the three jobs");
    require(jobs[int'(first.tag)].cpl_cycle < jobs[int'(plain.tag)].cpl_cycle,
            "waiter completes after the job that held the place");
    require(members_read_of(striped) == 2, "both members of the stripe read");
    require(recovery_peak(Die) <= 1, "one job of the die in recovery at a time");
    reg_write(AddrRecoveryPerDie, 32'h4);
    finish_stripe("stripe_late_place");
  endtask

  // Member verdicts of wide stripes among a steady stream of host payloads
  static task test_stripe_verdicts();
    localparam int Rounds = 8;
    localparam int HostLimit = 2 * MemberCtx;
    int widths[4] = '{32, 31, 32, 16};
    int nth[4] = '{0, 0, 1, 0};
    desc_t stripes[$];
    desc_t host_open[$];
    int from;
    int hosts;
    bit running;
    longint unsigned meets_before;
    start_stripe(2);

    // Shorten the reads and spread the write responses, so that host verdicts land at any
    // distance from the member verdicts
    u_chan.latency_min = '{60, 120};
    u_chan.latency_max = '{240, 360};
    u_mem.b_delay_max = 60;
    log_drain_on = 1;
    from = first_tag();
    meets_before = verdict_meets;

    // Queue the stripe jobs, whose own reads end in an error beat
    for (int r = 0; r < Rounds; r++) begin
      foreach (widths[w]) begin
        int index;
        int first;
        index = stim_range(widths[w] - 1);
        first = stim_range(int'(NumDies) - widths[w]);
        stripes.push_back(submit_stripe(0, group_of(0, widths[w], nth[w]), index, first,
                                        OwnErrorBeat));
      end
    end

    // Keep a few host jobs in flight until every stripe job has completed. Too many would take
    // the decoders from the members and make member payloads rare.
    hosts   = 0;
    running = 1;
    while (running) begin
      for (int i = 0; i < host_open.size(); i++) begin
        if (done(host_open[i])) begin
          host_open.delete(i);
          i--;
        end
      end
      if (host_open.size() < HostLimit) begin
        host_open.push_back(submit(1, "z32", hosts));
        hosts++;
        if (hosts % 500 == 0) begin
          note($sformatf("stripe_verdicts: %0d host jobs queued, %0d verdict meetings so far", hosts,
                         verdict_meets - meets_before));
        end
      end else begin
        @(posedge clk);
      end
      running = 0;
      foreach (stripes[i]) if (!done(stripes[i])) running = 1;
    end
    wait_jobs(600_000, "stripe_verdicts");
    foreach (stripes[i]) expect_cpl(stripes[i], StatusOk, StepStripe);
    require(count_where(from, first_tag(), StatusOk) == first_tag() - from, "every job OK");
    note($sformatf(
         "stripe_verdicts: %0d stripes, %0d host jobs, %0d member reads, %0d host and member verdicts met",
         stripes.size(),
         hosts,
         ks_ref_stripe_pkg::members_read,
         verdict_meets - meets_before
         ));
    u_mem.b_delay_max = 12;
    log_drain_on = 0;
    finish_stripe("stripe_verdicts");
  endtask

  // Counters that the stop rounds compare, in one snapshot
  typedef struct {
    logic [31:0] uncorrectable;
    logic [31:0] reads;
    logic [31:0] soft_reads;
    logic [31:0] hard_iter;
    logic [31:0] hard_corr;
    logic [31:0] soft_iter;
    logic [31:0] soft_corr;
    logic [31:0] rebuilds;
    logic [31:0] timeouts;
    longint unsigned lookups;
  } stop_counts_t;

  static task read_stop_counts(output stop_counts_t c);
    reg_read(AddrStatCplBase + 12'(4 * int'(StatusUncorrectable)), c.uncorrectable);
    reg_read(AddrStatReads, c.reads);
    reg_read(AddrStatSoftReads, c.soft_reads);
    reg_read(AddrStatHardIter, c.hard_iter);
    reg_read(AddrStatHardCorr, c.hard_corr);
    reg_read(AddrStatSoftIter, c.soft_iter);
    reg_read(AddrStatSoftCorr, c.soft_corr);
    reg_read(AddrStatRebuilds, c.rebuilds);
    reg_read(AddrStatTimeouts, c.timeouts);
    read_lookups(c.lookups);
  endtask

  static function void expect_delta(string what, longint unsigned start_value,
                                    longint unsigned end_value, longint unsigned want);
    if (end_value - start_value != want) begin
      fail($sformatf(
           "stripe_stop_decode: %s rose by %0d, expected %0d", what, end_value - start_value, want
           ));
    end
  endfunction

  // One stripe of width 3 or 4 whose members 1 to width - 2 fail their decodes and whose last
  // member, on a held die, reads an erased page. The held read is let go while the failing
  // decodes run, so the ERASED member fails the stripe and the others are stopped in flight.
  static task stop_round(input string what, input int width, input int first_die,
                         input bit use_soft);
    ks_ref_stripe_pkg::stripe_run run;
    stop_counts_t at_start, at_stop, at_end;
    beat_t plane[$];
    desc_t a;
    longint unsigned start;
    longint unsigned want_hard_iter, want_hard_corr, want_soft_iter, want_soft_corr;
    int mark;
    int fails_before;
    int decoding;
    int last;
    int reads_each;
    ref_job own;
    decoding = width - 2;
    last = width - 1;
    reads_each = use_soft ? 2 : 1;
    read_stop_counts(at_start);
    mark = member_finishes.size();
    fails_before = int'(stopped_decode_fails);

    // Spoil the members and hold the last one's die
    a = submit_stripe(0, group_of(0, width, use_soft ? 1 : 0), 0, first_die, OwnErrorBeat, -1, 0);
    for (int k = 1; k <= decoding; k++) begin
      garbage_plane(get_profile("z32"), plane);
      ks_nand_pkg::force_plane(first_die + k, int'(a.row), a.cw_index, a.page_type, plane);
    end
    erased_page(get_profile("z32"), plane);
    ks_nand_pkg::force_plane(first_die + last, int'(a.row), a.cw_index, a.page_type, plane);
    u_chan.hold_die(first_die + last);
    u_desc.push(a);

    // Wait until every failing member has ended its last read, which starts its last decode
    start = cycle;
    forever begin
      bit ready;
      run   = run_of(a);
      ready = run != null && run.members.exists(last);
      for (int k = 1; k <= decoding && ready; k++) begin
        ready = run.members.exists(k) && run.members[k].job.reads.size() == reads_each &&
            !ks_ref_stripe_pkg::read_outstanding(run.members[k]);
      end
      if (ready) break;
      if (cycle - start > 200_000) begin
        fail($sformatf("%s: failing members did not end their reads", what));
        break;
      end
      @(posedge clk);
    end
    repeat (50) @(posedge clk);
    read_stop_counts(at_stop);
    if (use_soft)
      expect_delta("STAT_SOFT_ITER before the stop", at_start.soft_iter, at_stop.soft_iter, 0);
    else expect_delta("STAT_HARD_ITER before the stop", at_start.hard_iter, at_stop.hard_iter, 0);
    note($sformatf(
         "%s: %0d members decoding %s reads, letting the erased member read",
         what,
         decoding,
         use_soft ? "soft" : "hard"
         ));

    // Fail the stripe with the completion port held
    u_cpl.hold = 1;
    u_chan.release_die(first_die + last);
    start = cycle;
    while (member_finishes.size() < mark + width - 1 && cycle - start < 400_000) @(posedge clk);
    require(member_finishes.size() == mark + width - 1, $sformatf(
            "%s: %0d member finishes, expected %0d", what, member_finishes.size() - mark, width - 1
            ));
    repeat (50) @(posedge clk);
    require(!done(a), "stripe job held at the completion port");
    reg_expect(AddrStatCplBase + 12'(4 * int'(StatusUncorrectable)), at_start.uncorrectable, '1,
               "STAT_CPL UNCORRECTABLE while the completion is held");
    u_cpl.hold = 0;
    wait_done(a);
    show_run(a);

    // Check the job's completion
    expect_cpl(a, StatusUncorrectable, StepStripe);
    own = jobs[int'(a.tag)];
    if (own.completed) begin
      if (own.cpl.reads != 1 || own.cpl.iterations != 0 || own.cpl.corrected != 0 ||
          own.cpl.syndrome_weight != 0) begin
        fail($sformatf(
             "%s: completion reads %0d iterations %0d corrected %0d syndrome weight %0d, expected 1 0 0 0",
             what,
             own.cpl.reads,
             own.cpl.iterations,
             own.cpl.corrected,
             own.cpl.syndrome_weight
             ));
      end
      if (own.reads.size() != 1 || own.cpl.offsets != own.reads[0].r.req.offsets) begin
        fail($sformatf(
             "%s: completion offsets 0x%08x are not those of the job's own read",
             what,
             own.cpl.offsets
             ));
      end
    end

    // Check each member read once per step it reached and finished once
    run = run_of(a);
    require(run != null && run.members.size() == width - 1, $sformatf("%s: every member read", what
            ));
    want_hard_iter = 0;
    want_hard_corr = 0;
    want_soft_iter = 0;
    want_soft_corr = 0;
    if (run != null) begin
      foreach (run.members[k]) begin
        ks_ref_stripe_pkg::member_run m;
        int want_reads;
        int seen;
        status_e want_status;
        m = run.members[k];
        want_reads = k == last ? 1 : reads_each;
        if (m.job.reads.size() != want_reads) begin
          fail(
              $sformatf(
              "%s: member %0d made %0d reads, expected %0d", what, k, m.job.reads.size(), want_reads
              ));
        end
        want_status = k == last ? StatusErased : StatusUncorrectable;
        seen = 0;
        for (int i = mark; i < member_finishes.size(); i++) begin
          if (int'(member_finishes[i].ctx) != m.ctx) continue;
          seen++;
          if (member_finishes[i].status != want_status) begin
            fail($sformatf(
                 "%s: member %0d on context %0d finished with status %0d, expected %0d",
                 what,
                 k,
                 m.ctx,
                 member_finishes[i].status,
                 want_status
                 ));
          end
        end
        if (seen != 1) begin
          fail($sformatf("%s: member %0d on context %0d finished %0d times", what, k, m.ctx, seen));
        end

        // Work out the decodes of each stopped member from the model
        if (k != last) begin
          for (int r = 0; r < m.job.reads.size() && r < want_reads; r++) begin
            ks_ref_pkg::ref_decode dec;
            dec = ks_ref_pkg::decode_of(m.job, m.job.reads[r], ks_ref_pkg::history.size() - 1,
                                        r == 0);
            if (dec.converged || dec.erased) begin
              fail($sformatf(
                   "%s: member %0d read %0d %s in the model, the test needs a failure",
                   what,
                   k,
                   r,
                   dec.erased ? "is erased" : "converges"
                   ));
            end
            if (dec.is_soft) begin
              want_soft_iter += dec.iterations;
              want_soft_corr += dec.corrected;
            end else begin
              want_hard_iter += dec.iterations;
              want_hard_corr += dec.corrected;
            end
          end
        end
      end
    end
    expect_delta("stopped decodes taken", fails_before, stopped_decode_fails, decoding);

    // Check the counters: one lookup of each member and of the job, a second one only for a
    // member that failed a decode before it was stopped, and no read after the stop
    read_stop_counts(at_end);
    expect_delta("STAT_CPL UNCORRECTABLE", at_start.uncorrectable, at_end.uncorrectable, 1);
    expect_delta("STAT_READS", at_start.reads, at_end.reads, 1 + decoding * reads_each + 1);
    expect_delta("STAT_SOFT_READS", at_start.soft_reads, at_end.soft_reads,
                 use_soft ? decoding : 0);
    expect_delta("STAT_HARD_ITER", at_start.hard_iter, at_end.hard_iter, want_hard_iter);
    expect_delta("STAT_HARD_CORR", at_start.hard_corr, at_end.hard_corr, want_hard_corr);
    expect_delta("STAT_SOFT_ITER", at_start.soft_iter, at_end.soft_iter, want_soft_iter);
    expect_delta("STAT_SOFT_CORR", at_start.soft_corr, at_end.soft_corr, want_soft_corr);
    expect_delta("STAT_REBUILDS", at_start.rebuilds, at_end.rebuilds, 0);
    expect_delta("STAT_TIMEOUTS", at_start.timeouts, at_end.timeouts, 0);
    expect_delta("tracker lookups", at_start.lookups, at_end.lookups,
                 1 + (width - 1) + (use_soft ? decoding : 0));
    note($sformatf(
         "%s: stopped decodes sum %0d hard and %0d soft iterations",
         what,
         want_hard_iter,
         want_soft_iter
         ));
  endtask

  // Members stopped while their decodes run end at the decode result without another read
  static task test_stripe_stop_decode();
    start_stripe(4);
    u_cpl.ready_percent = 30;

    // Lengthen every failing decode to its limit of 255 iterations
    reg_write(AddrHardCtrl, 32'd255);
    reg_write(AddrSoftCtrl, 32'h0000_0BFF);
    stop_round("stripe_stop_decode hard", 4, 0, 0);

    // Send each failing member straight from its first read to a soft read
    reg_write(AddrReadBudget, 32'd2);
    reg_write(AddrRetryCount, 32'd0);
    reg_write(AddrValleyCtrl, 32'h0000_0400);
    stop_round("stripe_stop_decode soft", 3, 8, 1);
    u_cpl.ready_percent = 70;
    finish_stripe("stripe_stop_decode");
  endtask

  // Count the members of a stripe that have made their tracker lookup and no read yet. The job
  // itself makes two lookups, and before the stop only the unreadable member has failed a decode.
  static task members_waiting(input desc_t d, input longint unsigned base, output int waiting);
    longint unsigned count;
    read_lookups(count);
    waiting = int'(count - base) - 2 - members_read_of(d);
  endtask

  // A stripe of width 32 from die 0 whose member bad, 1 to 3, never decodes. Its read is held
  // until two reads per member context have been made, so that the stop finds member contexts
  // that have read before. With narrow set, the running members share one free slot, and every
  // new read is then held until the slot is taken and all the other members wait for it. Only
  // the slot that the unreadable member frees can be granted before the stop.
  static task stop_seq_round(input string what, input bit narrow);
    localparam int Width = 32;
    desc_t filler, a, b;
    longint unsigned base, start;
    int bad;
    int waiting;
    bit seen_ctx[int];
    ks_ref_stripe_pkg::stripe_run run;

    // Leave three unreserved slots and take one with a held plain read
    if (narrow) begin
      reg_write(RegSlotReserve, {7'b0, 9'd0, 7'b0, 9'(NumSlots - 3)});
      filler = submit(1, "z32", 0, 0, 0, 0);
      u_chan.hold_row(int'(filler.row));
      u_desc.push(filler);
      wait_reads_held(1);
    end
    read_lookups(base);

    // Queue the failing stripe with the unreadable member's die held
    bad = 1 + stim_range(2);
    a   = submit_stripe(0, group_of(0, Width), 0, 0, OwnGarbage, bad, 0);
    u_chan.hold_die(bad);
    u_desc.push(a);

    // Wait for two reads per member context
    start = cycle;
    while (members_read_of(a) < 2 * int'(MemberCtx) && cycle - start < 200_000) @(posedge clk);
    require(members_read_of(a) >= 2 * int'(MemberCtx), $sformatf(
            "%s: %0d members read before the stop", what, members_read_of(a)));

    // Hold the next member read in the last free slot and let the others queue for it
    if (narrow) begin
      u_chan.hold_all = 1;
      wait_reads_held(3);
      members_waiting(a, base, waiting);
      while (waiting < int'(MemberCtx) - 2 && cycle - start < 200_000) begin
        repeat (10) @(posedge clk);
        members_waiting(a, base, waiting);
      end
      require(waiting == int'(MemberCtx) - 2, $sformatf(
              "%s: %0d members wait for a slot at the stop, expected %0d",
              what,
              waiting,
              int'(MemberCtx) - 2
              ));
    end else begin
      members_waiting(a, base, waiting);
    end
    note($sformatf(
         "%s: %0d members read and %0d looked up without a read, letting member %0d read",
         what,
         members_read_of(a),
         waiting,
         bad
         ));

    // Fail the stripe
    u_chan.release_die(bad);
    wait_done(a);
    expect_cpl(a, StatusUncorrectable, StepStripe);
    require(jobs[int'(a.tag)].cpl.reads == 1, $sformatf(
            "%s: failed stripe job reports its own read only", what));

    // Let the stopped members drain and give the slots back
    if (narrow) u_chan.release_all();
    start = cycle;
    while (members_busy(a) && cycle - start < 100_000) @(posedge clk);
    show_run(a);
    if (narrow) begin
      wait_jobs(200_000, {what, " plain job"});
      expect_cpl(filler, StatusOk, StepFirstRead);
      reg_write(RegSlotReserve, 32'h0008_0008);
    end

    // Run a clean stripe on the same dies and member contexts
    b = submit_stripe(0, group_of(0, Width), 0, 0, OwnGarbage);
    wait_jobs(600_000, what);
    expect_cpl(b, StatusOk, StepStripe);
    require(members_read_of(b) == Width - 1, $sformatf(
            "%s: every member of the clean stripe read", what));
    run = run_of(b);
    if (run != null) foreach (run.members[k]) seen_ctx[run.members[k].ctx] = 1;
    require(seen_ctx.size() == MemberCtx, $sformatf(
            "%s: clean stripe used %0d of %0d member contexts", what, seen_ctx.size(), MemberCtx));
  endtask

  // Members stopped at their slot grants leave no gap in the read numbers of their contexts
  static task test_stripe_stop_seq();
    start_stripe(1);
    u_chan.latency_min = '{10, 10};
    u_chan.latency_max = '{600, 600};
    stop_seq_round("stripe_stop_seq default reserves", 0);
    stop_seq_round("stripe_stop_seq members queued for a slot", 1);
    finish_stripe("stripe_stop_seq");
  endtask

endclass
