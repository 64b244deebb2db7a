// Recovery and soft read tests

class rec_tests extends top_tests;

  // Dies of the recovery tests, all TLC
  localparam int DieRetry = 1;
  localparam int DieValley = 2;
  localparam int DieSoft = 3;
  localparam int DieSoftB = 5;
  localparam int DieClean = 6;
  localparam int DieEdge = 7;

  // Page types, each with its own retry table
  localparam int PageRetry = 0;
  localparam int PageSoft = 1;
  localparam int PageValley = 2;

  // Rows far above the ones that submit() hands out, eight wordlines a group
  localparam int RowBase = 24'h40_0000;

  static int next_group = 0;

  static function void set_die(int die, real sigma, real shift);
    ks_nand_vt_pkg::die_media[die] = ks_nand_vt_pkg::MediaTlc;
    ks_nand_vt_pkg::die_sigma[die] = sigma;
    ks_nand_vt_pkg::die_shift[die] = shift;
  endfunction

  // First row of a fresh wordline group, so that its tracker key is new
  static function int new_group();
    next_group++;
    return RowBase + 8 * next_group;
  endfunction

  static function offsets_t all_offsets(int value);
    offsets_t o;
    for (int k = 0; k < NumOffsets; k++) o[k] = OffsetW'(value);
    return o;
  endfunction

  // Program a codeword at a chosen die, row and page type and queue its job
  static function desc_t submit_at(int number, string name, int index, int die, int row, int page,
                                   bit push = 1);
    desc_t d;
    ref_profile p;
    ref_cw_set set;
    ref_word_t cw[];
    beat_t q[$];
    p   = get_profile(name);
    set = get_codewords(name);
    set.get(index % set.count, cw);
    d = '0;
    d.tag = TagW'(next_tag);
    d.die = DieW'(die);
    d.row = RowAddrW'(row);
    d.cw_index = CwIndexW'(index % 4);
    d.page_type = PageTypeW'(page);
    d.profile = ProfileW'(number);
    d.dest = alloc_dest(p.payload_bytes());
    foreach (cw[b]) q.push_back(cw[b]);
    ks_nand_pkg::erase_wordline(d.die, d.row, d.cw_index);
    ks_nand_pkg::program_page(d.die, d.row, d.cw_index, d.page_type, q, 0);
    new_job(d, cw);
    if (push) u_desc.push(d);
    return d;
  endfunction

  static task wait_tag(input desc_t d, input longint unsigned limit = 400_000);
    longint unsigned start;
    start = cycle;
    while (!(jobs[int'(d.tag)].completed || jobs[int'(d.tag)].dropped)) begin
      @(posedge clk);
      if (cycle - start > limit) begin
        fail($sformatf("tag 0x%04x not completed after %0d cycles", d.tag, limit));
        break;
      end
    end
  endtask

  static function cpl_t cpl_of(desc_t d);
    return jobs[int'(d.tag)].cpl;
  endfunction

  // Recovery policy registers
  static task set_policy(input int budget = 12, input int retry_count = 8, input int valley_max = 8,
                         input int step = 4, input int score = 0, input int offset_min = -64,
                         input int offset_max = 63, input int strobes = 7, input int spacing = 4);
    reg_write(AddrReadBudget, 32'(budget));
    reg_write(AddrRetryCount, 32'(retry_count));
    reg_write(AddrValleyCtrl, {15'b0, 1'(score), 8'(step), 4'b0, 4'(valley_max)});
    reg_write(AddrValleyRange, {16'b0, 8'(offset_max), 8'(offset_min)});
    reg_write(AddrSoftRead, {20'b0, 4'(spacing), 5'b0, 3'(strobes)});
  endtask

  // Write a retry table row, entry e at a common offset value[e]
  static task set_retry(input int page, input int value[8]);
    for (int e = 0; e < 8; e++) begin
      reg_write(AddrRetryTable + 12'(4 * (8 * page + e)), all_offsets(value[e]));
    end
  endtask

  // LLR sets of a profile for every page type in bucket 0
  static task load_llr(input int number, input int seven[8], input int three[4]);
    for (int page = 0; page < NumPageTypes; page++) begin
      reg_write(AddrLlrAddr, 32'((number << 8) | (page << 6) | (1 << 3)));
      for (int i = 0; i < 8; i++) reg_write(AddrLlrData, 32'(seven[i]) & 32'h1F);
      reg_write(AddrLlrAddr, 32'((number << 8) | (page << 6)));
      for (int i = 0; i < 8; i++) reg_write(AddrLlrData, i < 4 ? 32'(three[i]) & 32'h1F : 0);
    end
  endtask

  static task default_llr(input int number);
    int seven[8] = '{15, 10, 6, 2, -2, -6, -10, -15};
    int three[4] = '{15, 5, -5, -15};
    load_llr(number, seven, three);
  endtask

  // Bring the block up with the recovery dies and soft-read settings
  static task start_recovery();
    int retry_page [8] = '{-20, 20, 0, 0, 0, 0, 0, 0};
    int valley_page[8] = '{30, 40, 0, 0, 0, 0, 0, 0};
    int soft_page  [8] = '{-4, 12, -6, 14, -5, 13, -3, 11};
    start_block();
    set_die(DieRetry, 3.0, 20.0);
    set_die(DieValley, 3.0, -12.0);
    set_die(DieSoft, 8.0, 4.0);
    set_die(DieSoftB, 8.0, 4.0);
    set_die(DieClean, 3.0, 0.0);
    set_die(DieEdge, 3.0, 24.0);
    set_policy();
    set_retry(PageRetry, retry_page);
    set_retry(PageValley, valley_page);
    set_retry(PageSoft, soft_page);
    default_llr(1);
    default_llr(0);
    u_chan.latency_min = '{200, 400};
    u_chan.latency_max = '{600, 900};
  endtask

  static function int count_step(int from, int to, step_e step);
    int n = 0;
    for (int t = from; t < to; t++) begin
      if (jobs.exists(
              t
          ) && jobs[t].completed && jobs[t].cpl.status == StatusOk &&
              jobs[t].cpl.step == step) begin
        n++;
      end
    end
    return n;
  endfunction

  static function int most_reads(int from, int to);
    int n = 0;
    for (int t = from; t < to; t++) begin
      if (jobs.exists(t) && jobs[t].completed && int'(jobs[t].cpl.reads) > n) n = jobs[t].cpl.reads;
    end
    return n;
  endfunction

  // Read every statistics counter and compare it with the model's counts
  static task check_stats(input string what);
    logic [31:0] data;
    note($sformatf("%s: checking the statistics counters", what));
    for (int s = 0; s < 6; s++) begin
      reg_expect(AddrStatCplBase + 12'(4 * s), 32'(stat_cpl[s]), '1, $sformatf("STAT_CPL %0d", s));
    end
    for (int k = 0; k < 7; k++) begin
      reg_expect(AddrStatStepBase + 12'(4 * k), 32'(stat_step[k]), '1, $sformatf("STAT_STEP %0d", k
                 ));
    end
    reg_expect(AddrStatReads, 32'(stat_reads), '1, "STAT_READS");
    reg_expect(AddrStatSoftReads, 32'(stat_soft_reads), '1, "STAT_SOFT_READS");
    reg_expect(AddrStatHardIter, 32'(stat_hard_iter), '1, "STAT_HARD_ITER");
    reg_expect(AddrStatHardCorr, 32'(stat_hard_corr), '1, "STAT_HARD_CORR");
    reg_expect(AddrStatSoftIter, 32'(stat_soft_iter), '1, "STAT_SOFT_ITER");
    reg_expect(AddrStatSoftCorr, 32'(stat_soft_corr), '1, "STAT_SOFT_CORR");
    reg_expect(AddrStatRebuilds, 32'h0, '1, "STAT_REBUILDS");
    reg_expect(AddrStatTimeouts, 32'(stat_timeouts), '1, "STAT_TIMEOUTS");
    for (int s = 0; s < 3; s++) begin
      reg_expect(AddrStatProgCplBase + 12'(4 * s), 32'(stat_prog_cpl[s]), '1, $sformatf(
                 "STAT_PROG_CPL %0d", s));
    end
    begin
      logic [31:0] hits;
      logic [31:0] misses;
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

  // New registers: reset values, read-back and refused values
  static task test_rec_regs();
    typedef struct {
      logic [ApbAddrW-1:0] addr;
      logic [31:0] reset_value;
      logic [31:0] mask;
      logic [31:0] good;
      string name;
    } reg_case_t;
    reg_case_t cases[9] = '{
        '{AddrSoftCtrl, 32'h0000_0B14, 32'h0000_1FFF, 32'h0000_1005, "SOFT_CTRL"},
        '{AddrReadBudget, 32'h0000_000C, 32'h0000_000F, 32'h0000_0007, "READ_BUDGET"},
        '{AddrRetryCount, 32'h0000_0008, 32'h0000_000F, 32'h0000_0003, "RETRY_COUNT"},
        '{AddrValleyCtrl, 32'h0001_0208, 32'h0001_FF0F, 32'h0000_7F05, "VALLEY_CTRL"},
        '{AddrValleyRange, 32'h0000_3FC0, 32'h0000_FFFF, 32'h0000_2080, "VALLEY_RANGE"},
        '{AddrRecoveryPerDie, 32'h0000_0004, 32'h0000_000F, 32'h0000_000F, "RECOVERY_PER_DIE"},
        '{AddrSoftRead, 32'h0000_0207, 32'h0000_0F07, 32'h0000_0F03, "SOFT_READ"},
        '{AddrTrackerCtrl, 32'h0000_0001, 32'h0000_0001, 32'h0000_0000, "TRACKER_CTRL"},
        '{AddrTrackerSplit, 32'h0000_030A, 32'h0000_1F1F, 32'h0000_1717, "TRACKER_SPLIT"}
    };
    start_block(0);

    // Reset values, read-back and reserved bits
    note("rec_regs: reset values and read-back");
    foreach (cases[i]) begin
      reg_expect(cases[i].addr, cases[i].reset_value, '1, {cases[i].name, " reset"});
      reg_write(cases[i].addr, cases[i].good | ~cases[i].mask);
      reg_expect(cases[i].addr, cases[i].good, '1, {cases[i].name, " read-back"});
      reg_write(cases[i].addr, cases[i].reset_value);
    end
    // The tracker sweeps its table for 1,025 cycles after reset
    begin
      logic [31:0] data;
      longint unsigned start;
      reg_read(AddrTrackerStatus, data);
      require(data == 32'h1, "TRACKER_STATUS.BUSY during the sweep after reset");
      start = cycle;
      while (data[0] && cycle - start < 5000) reg_read(AddrTrackerStatus, data);
      require(data == 32'h0, "TRACKER_STATUS clear after the sweep");
      require(cycle - reset_release_cycle <= 1025 + 40, $sformatf(
              "tracker sweep after reset took about %0d cycles", cycle - reset_release_cycle));
    end
    for (int e = 0; e < NumPageTypes * NumRetry; e++) begin
      logic [31:0] pattern;
      reg_expect(AddrRetryTable + 12'(4 * e), 32'h0, '1, "RETRY_TABLE reset");
      pattern = stim_word();
      reg_write(AddrRetryTable + 12'(4 * e), pattern);
      reg_expect(AddrRetryTable + 12'(4 * e), pattern, '1, "RETRY_TABLE read-back");
    end
    for (int s = 0; s < 6; s++) reg_expect(AddrStatCplBase + 12'(4 * s), 0, '1, "STAT_CPL reset");
    for (int k = 0; k < 7; k++) reg_expect(AddrStatStepBase + 12'(4 * k), 0, '1, "STAT_STEP reset");
    for (logic [ApbAddrW-1:0] a = AddrStatReads; a <= AddrStatTimeouts; a += 4) begin
      reg_expect(a, 32'h0, '1, "statistics counter reset");
    end
    reg_expect(AddrStatClear, 32'h0, '1, "STAT_CLEAR reads 0");

    // Refused values keep the register and log the address
    note("rec_regs: refused values");
    begin
      logic [ApbAddrW-1:0] addr[$];
      logic [31:0] value[$];
      addr = '{
          AddrReadBudget,
          AddrReadBudget,
          AddrReadBudget,
          AddrReadBudget,
          AddrRetryCount,
          AddrRetryCount,
          AddrValleyCtrl,
          AddrValleyCtrl,
          AddrValleyRange,
          AddrRecoveryPerDie,
          AddrSoftRead,
          AddrSoftRead,
          AddrSoftRead,
          AddrSoftCtrl,
          AddrSoftCtrl,
          AddrTrackerSplit,
          AddrTrackerSplit
      };
      value = '{
          32'h0,
          32'hD,
          32'hE,
          32'hF,
          32'h9,
          32'hF,
          32'h0001_0008,
          32'h0000_8008,
          32'h0000_F010,
          32'h0,
          32'h0000_0201,
          32'h0000_0205,
          32'h0000_0200,
          32'h0000_1114,
          32'h0000_1F14,
          32'h0000_0018,
          32'h0000_0B0A
      };
      foreach (addr[i]) begin
        logic [31:0] old_value;
        reg_read(addr[i], old_value);
        reg_write_refused(addr[i], value[i], ErrApbValue, {12'b0, addr[i]}, $sformatf(
                          "value 0x%08x", value[i]));
        reg_expect(addr[i], old_value, '1, "register kept after a refused write");
        if (i % 8 == 7) drain_log();
      end
      reg_write(AddrReadBudget, 32'h1);
      reg_expect(AddrReadBudget, 32'h1, '1, "READ_BUDGET of one");
      reg_write(AddrReadBudget, 32'hC);
      reg_write(AddrSoftCtrl, 32'h0000_1014);
      reg_expect(AddrSoftCtrl, 32'h0000_1014, '1, "SOFT_CTRL with N = 16");
      reg_write(AddrSoftCtrl, 32'h0000_0B14);
      reg_write(AddrValleyRange, 32'h0000_0505);
      reg_expect(AddrValleyRange, 32'h0000_0505, '1, "VALLEY_RANGE of one point");
      reg_write(AddrValleyRange, 32'h0000_3FC0);
      reg_write(AddrTrackerSplit, 32'h0000_0000);
      reg_expect(AddrTrackerSplit, 32'h0000_0000, '1, "TRACKER_SPLIT of zero bits");
      reg_write(AddrTrackerSplit, 32'h0000_030A);
      drain_log_all();
      check_log();
    end

    // Read-only counters refuse writes
    note("rec_regs: read-only registers");
    reg_write_refused(AddrTrackerStatus, 32'h1, ErrApbReadOnly, {12'b0, AddrTrackerStatus},
                      "TRACKER_STATUS write");
    reg_write_refused(AddrStatReads, 32'h1, ErrApbReadOnly, {12'b0, AddrStatReads},
                      "STAT_READS write");
    reg_write_refused(AddrStatCplBase, 32'h1, ErrApbReadOnly, {12'b0, AddrStatCplBase},
                      "STAT_CPL write");
    drain_log_all();
    check_log();

    // Tracker clear: BUSY while it runs, CLEAR reads 0
    note("rec_regs: tracker clear");
    begin
      logic [31:0] data;
      bit seen_busy;
      longint unsigned start;
      reg_write(AddrTrackerCtrl, 32'h3);
      seen_busy = 0;
      start = cycle;
      forever begin
        reg_read(AddrTrackerStatus, data);
        if (data[0]) seen_busy = 1;
        if (!data[0] || cycle - start > 20_000) break;
      end
      require(seen_busy, "TRACKER_STATUS.BUSY seen after a clear");
      require(!data[0], $sformatf("tracker clear done within %0d cycles", cycle - start));
      note($sformatf("rec_regs: tracker clear took about %0d cycles", cycle - start));
      reg_expect(AddrTrackerCtrl, 32'h1, '1, "TRACKER_CTRL after a clear");
    end
    check_idle("rec_regs");
  endtask

  // A codeword that needs every step but stripe rebuild finishes within 12 reads
  static task test_recovery_bound();
    desc_t seed_job;
    desc_t jobs_b[$];
    int from;
    int group;
    int largest;
    start_recovery();
    from = first_tag();

    // Limit the hard decoder to two iterations, so that hard reads of these pages rarely converge,
    // and walk in steps of 2 DAC steps, so that the valley lies two steps from the first read
    reg_write(AddrHardCtrl, 32'h2);
    set_policy(.step(2));

    // Seed the tracker of one key with a job that is itself recovered by the soft decoder
    group = new_group();
    seed_job = submit_at(1, "z32", 0, DieSoft, group, PageSoft);

    // Jobs of the same key read first at the descriptor offsets, held until the seed is done
    for (int i = 1; i < 8; i++) begin
      desc_t d;
      d = submit_at(1, "z32", i, DieSoft, group + i, PageSoft, 0);
      u_chan.hold_read(int'(d.row), 0);
      u_desc.push(d);
      jobs_b.push_back(d);
    end

    // Jobs of fresh keys on a second die run alongside
    for (int i = 0; i < 12; i++) void'(submit_at(1, "z32", 8 + i, DieSoftB, new_group(), PageSoft));
    wait_tag(seed_job);
    note($sformatf("recovery_bound: seed job done, %s", cpl_text(cpl_of(seed_job))));
    require(cpl_of(seed_job).status == StatusOk && cpl_of(seed_job).step == StepSoftDecode,
            "seed job recovered by the soft decoder");
    repeat (UpdateSlack + 100) @(posedge clk);
    foreach (jobs_b[i]) u_chan.release_row(int'(jobs_b[i].row));
    wait_jobs(2_000_000, "recovery_bound");

    // Every job within 12 reads of its own whatever its status, every job OK, most by soft
    // decode, the held ones after a history read
    begin
      int by_soft;
      by_soft = 0;
      for (int t = from; t < first_tag(); t++) begin
        cpl_t c;
        c = jobs[t].cpl;
        note($sformatf("recovery_bound: %s, %0d flash requests", cpl_text(c), jobs[t].reads.size()));
        if (!jobs[t].completed) begin
          fail($sformatf("recovery_bound: tag 0x%04x did not complete", t));
          continue;
        end
        if (c.reads > 12 || jobs[t].reads.size() > 12) begin
          fail($sformatf(
               "recovery_bound: tag 0x%04x made %0d reads (completion says %0d), above the bound of 12",
               t,
               jobs[t].reads.size(),
               c.reads
               ));
        end
        if (c.status != StatusOk) begin
          fail($sformatf("recovery_bound: %s, expected OK", cpl_text(c)));
        end
        if (c.step == StepSoftDecode) by_soft++;
      end
      note($sformatf(
           "recovery_bound: %0d of %0d jobs needed the soft decode", by_soft, first_tag() - from));
      require(by_soft * 4 >= (first_tag() - from) * 3, "most jobs need every step");
    end
    // A held job reads next at the tracker's offsets, the seed's or those of a held job that
    // finished before its lookup
    foreach (jobs_b[i]) begin
      ref_job j;
      j = jobs[int'(jobs_b[i].tag)];
      if (j.read_steps.size() < 2 || j.read_steps[1] != StepHistory) begin
        fail($sformatf("recovery_bound: tag 0x%04x made no history read", jobs_b[i].tag));
      end
    end
    largest = most_reads(from, first_tag());
    $display("recovery_bound: largest read count %0d of a budget of 12 (%0d jobs, %0d OK)",
             largest, first_tag() - from, count_where(from, first_tag(), StatusOk));
    require(largest >= 10, "jobs went through every step");
    reg_write(AddrHardCtrl, 32'h10);
    set_policy();
    check_idle("recovery_bound");
  endtask

  // Each step succeeds for some jobs, and the tracker answers later jobs of a key
  static task test_rec_steps();
    desc_t first;
    desc_t history_job;
    desc_t later;
    int from;
    int group;
    start_recovery();
    from = first_tag();

    // Retry: the second retry entry matches the die's shift
    group = new_group();
    first = submit_at(1, "z32", 0, DieRetry, group, PageRetry);
    history_job = submit_at(1, "z32", 1, DieRetry, group + 1, PageRetry, 0);
    u_chan.hold_read(int'(history_job.row), 0);
    u_desc.push(history_job);
    for (int i = 0; i < 6; i++) void'(submit_at(1, "z32", 2 + i, DieRetry, new_group(), PageRetry));

    // Valley and soft decode
    for (int i = 0; i < 6; i++)
      void'(submit_at(1, "z32", 8 + i, DieValley, new_group(), PageValley));
    for (int i = 0; i < 4; i++) void'(submit_at(1, "z32", 14 + i, DieSoft, new_group(), PageSoft));

    // History: a job of the same key, read first before the retry success and held past it
    wait_tag(first);
    note($sformatf("rec_steps: first retry job done, %s", cpl_text(cpl_of(first))));
    repeat (UpdateSlack + 100) @(posedge clk);
    u_chan.release_row(int'(history_job.row));
    wait_tag(history_job);

    // A later job of the key reads first at the tracker's offsets
    later = submit_at(1, "z32", 20, DieRetry, group + 2, PageRetry);
    wait_jobs(1_000_000, "rec_steps");
    require(cpl_of(first).status == StatusOk && cpl_of(first).step == StepRetry,
            "retry step succeeds");
    require(cpl_of(history_job).status == StatusOk && cpl_of(history_job).step == StepHistory,
            "history step succeeds");
    require(cpl_of(later).status == StatusOk && cpl_of(later).step == StepFirstRead && cpl_of(later
            ).offsets == cpl_of(first).offsets && cpl_of(later).reads == 1,
            "tracker hit on a later job of the key");
    require(count_step(from, first_tag(), StepRetry) >= 4, "retry successes");
    require(count_step(from, first_tag(), StepValley) >= 3, "valley successes");
    require(count_step(from, first_tag(), StepSoftDecode) >= 2, "soft decode successes");
    for (int s = StepFirstRead; s <= StepSoftDecode; s++) begin
      note($sformatf(
           "rec_steps: %0d jobs OK at step %0d", count_step(from, first_tag(), step_e'(s)), s));
    end
    check_idle("rec_steps");
  endtask

  // Valley search at the ends of the offset range and of the read budget
  static task test_valley_edges();
    int from;
    int zero_page[8] = '{0, 0, 0, 0, 0, 0, 0, 0};
    int spread[8] = '{-41, -37, -33, -29, 41, 45, 49, 53};
    start_recovery();
    from = first_tag();
    set_retry(PageValley, zero_page);

    // Range ends: the walk stops at the last point inside [-8, 8]
    note("valley_edges: offset range [-8, 8]");
    set_policy(.offset_min(-8), .offset_max(8));
    set_die(DieEdge, 3.0, 16.0);
    set_die(DieValley, 3.0, -16.0);
    for (int i = 0; i < 3; i++) begin
      void'(submit_at(1, "z32", i, DieEdge, new_group(), PageValley));
      void'(submit_at(1, "z32", 3 + i, DieValley, new_group(), PageValley));
    end
    wait_jobs(600_000, "valley range");

    // Budget of 6: no retry, and the walk stops with one read left for the soft read
    note("valley_edges: budget of 6");
    set_policy(.budget(6), .offset_min(-64), .offset_max(63));
    set_die(DieEdge, 8.0, 20.0);
    for (int i = 0; i < 3; i++) void'(submit_at(1, "z32", 6 + i, DieEdge, new_group(), PageValley));
    wait_jobs(600_000, "valley budget");

    // Budget of 8: the retry step stops with VALLEY_MIN + 1 reads left. The entries are odd, so
    // no valley point from an even best point meets them.
    note("valley_edges: budget of 8 with a full retry table");
    set_retry(PageValley, spread);
    set_policy(.budget(8));
    for (int i = 0; i < 3; i++) void'(submit_at(1, "z32", 9 + i, DieEdge, new_group(), PageValley));
    wait_jobs(600_000, "retry budget");

    for (int t = from; t < first_tag(); t++) begin
      int retries;
      retries = 0;
      foreach (jobs[t].read_steps[r]) if (jobs[t].read_steps[r] == StepRetry) retries++;
      if (t >= from + 9 && retries != 2) begin
        fail($sformatf(
             "valley_edges: tag 0x%04x made %0d retry reads with a budget of 8", t, retries));
      end
    end

    // Coverage of the range ends and of a walk cut by the budget
    begin
      bit low_end;
      bit high_end;
      bit budget_cut;
      low_end = 0;
      high_end = 0;
      budget_cut = 0;
      for (int t = from; t < from + 6; t++) begin
        foreach (jobs[t].reads[r]) begin
          if (jobs[t].read_steps.size() > r && jobs[t].read_steps[r] == StepValley) begin
            if (jobs[t].reads[r].r.req.offsets == all_offsets(8)) high_end = 1;
            if (jobs[t].reads[r].r.req.offsets == all_offsets(-8)) low_end = 1;
          end
        end
      end
      for (int t = from + 6; t < from + 9; t++) begin
        int valley;
        valley = 0;
        foreach (jobs[t].read_steps[r]) if (jobs[t].read_steps[r] == StepValley) valley++;
        if (valley == 4 && jobs[t].reads.size() == 6) budget_cut = 1;
      end
      require(high_end && low_end, "valley walks reach both ends of the range");
      require(budget_cut, "a valley walk stops with one read left for the soft read");
    end
    set_policy();
    check_idle("valley_edges");
  endtask

  // A valley search whose best point is the low end of the range probes upward first
  static task test_valley_start();
    int from;
    int low_page[8] = '{-8, 0, 0, 0, 0, 0, 0, 0};
    bit upward;
    start_recovery();
    from = first_tag();
    set_retry(PageValley, low_page);
    set_policy(.step(2), .offset_min(-8), .offset_max(8));
    set_die(DieValley, 3.0, -24.0);

    // Read first at 0, then the retry entry at -8, which scores better
    note("valley_start: best point at the low end of [-8, 8]");
    for (int i = 0; i < 4; i++) void'(submit_at(1, "z32", i, DieValley, new_group(), PageValley));
    wait_jobs(600_000, "valley start");

    // Below -8 lies outside the range, so the first valley read is one step above it
    upward = 0;
    for (int t = from; t < first_tag(); t++) begin
      foreach (jobs[t].read_steps[r]) begin
        if (jobs[t].read_steps[r] != StepValley || jobs[t].reads.size() <= r) continue;
        if (jobs[t].reads[r].r.req.offsets == all_offsets(-6)) upward = 1;
        break;
      end
    end
    require(upward, "a valley search from the low end of the range starts upward");
    set_policy();
    check_idle("valley_start");
  endtask

  // Valley moves of the largest step over the whole offset range
  static task test_valley_wide();
    int from;
    int middle;
    int zero_page[8] = '{0, 0, 0, 0, 0, 0, 0, 0};
    int low_page[8] = '{-8, 0, 0, 0, 0, 0, 0, 0};
    bit minus_end;
    bit plus_end;
    bit upward;
    start_recovery();
    from = first_tag();

    // From 0 both probes land inside [-128, 127], at -127 and 127
    note("valley_wide: step 127 over [-128, 127] from 0");
    set_retry(PageValley, zero_page);
    set_policy(.step(127), .offset_min(-128), .offset_max(127));
    set_die(DieValley, 3.0, -16.0);
    for (int i = 0; i < 3; i++) void'(submit_at(1, "z32", i, DieValley, new_group(), PageValley));
    wait_jobs(600_000, "valley wide from 0");
    middle = first_tag();

    // From -8 the downward probe would leave the range, so the first valley read is at 119
    note("valley_wide: step 127 from -8");
    set_retry(PageValley, low_page);
    set_die(DieValley, 3.0, -24.0);
    for (int i = 0; i < 3; i++)
      void'(submit_at(1, "z32", 3 + i, DieValley, new_group(), PageValley));
    wait_jobs(600_000, "valley wide from -8");

    // Check the first valley read of every job
    minus_end = 0;
    plus_end = 0;
    upward = 0;
    for (int t = from; t < first_tag(); t++) begin
      foreach (jobs[t].read_steps[r]) begin
        if (jobs[t].read_steps[r] != StepValley || jobs[t].reads.size() <= r) continue;
        if (t < middle && jobs[t].reads[r].r.req.offsets == all_offsets(-127)) minus_end = 1;
        if (t < middle && jobs[t].reads[r].r.req.offsets == all_offsets(127)) plus_end = 1;
        if (t >= middle && jobs[t].reads[r].r.req.offsets == all_offsets(119)) upward = 1;
      end
    end
    require(minus_end && plus_end, "valley probes of step 127 reach -127 and 127 from 0");
    require(upward, "a valley search from -8 with step 127 probes upward to 119");
    set_policy();
    check_idle("valley_wide");
  endtask

  // Per-die fairness with one place per die, the rest in order of failure
  static task test_fairness();
    desc_t held[$];
    int order[$];
    longint unsigned second_issue[$];
    int from;
    start_recovery();
    from = first_tag();
    reg_write(AddrRecoveryPerDie, 32'h1);
    reset_per_die_seen();

    // Five jobs of one die fail their first reads one after another
    for (int i = 0; i < 5; i++) begin
      desc_t d;
      d = submit_at(1, "z32", i, DieSoft, new_group(), PageSoft, 0);
      u_chan.hold_read(int'(d.row), 0);
      u_desc.push(d);
      held.push_back(d);
    end

    // Two jobs of another die recover alongside
    for (int i = 0; i < 2; i++) void'(submit_at(1, "z32", 5 + i, DieSoftB, new_group(), PageSoft));
    wait_reads_held(5);
    foreach (held[i]) begin
      u_chan.release_row(int'(held[i].row));
      repeat (3000) @(posedge clk);
    end
    wait_jobs(2_000_000, "fairness");

    // Second reads leave in the order of the first reads' ends
    foreach (held[i]) begin
      ref_job j;
      j = jobs[int'(held[i].tag)];
      if (j.reads.size() < 2) begin
        fail($sformatf("fairness: tag 0x%04x made no recovery read", held[i].tag));
        continue;
      end
      if (i > 0 && j.reads[1].r.issue_cycle < second_issue[$]) begin
        fail($sformatf(
             "fairness: tag 0x%04x entered recovery before an earlier failure", held[i].tag));
      end
      second_issue.push_back(j.reads[1].r.issue_cycle);
    end
    require(recovery_peak(DieSoft) == 1, $sformatf(
            "one context of the die in recovery at a time (%0d)", recovery_peak(DieSoft)));
    require(recovery_peak(DieSoftB) == 1, $sformatf(
            "one context of the other die in recovery at a time (%0d)", recovery_peak(DieSoftB)));
    begin
      bit overlap;
      overlap = 0;
      foreach (recovery_from[DieSoft][i]) begin
        foreach (recovery_from[DieSoftB][k]) begin
          if (recovery_from[DieSoftB][k] < recovery_to[DieSoft][i] &&
              recovery_to[DieSoftB][k] > recovery_from[DieSoft][i]) begin
            overlap = 1;
          end
        end
      end
      require(overlap, "the two dies recover at the same time");
    end
    reg_write(AddrRecoveryPerDie, 32'h4);
    check_idle("fairness");
  endtask

  // Recovery and soft reads that end in a flash error, a wrong-length plane or a timeout
  static task test_rec_flash_errors();
    desc_t e[$];
    desc_t filler[$];
    desc_t reuse;
    int from;
    int beats;
    start_recovery();
    from  = first_tag();
    beats = get_profile("z32").plane_beats();
    reg_write(AddrReadTimeout, 32'h3);

    // One fault on each kind of read
    for (int k = 0; k < 7; k++) begin
      desc_t d;
      d = submit_at(1, "z32", k, DieSoft, new_group(), PageSoft, 0);
      case (k)
        0: u_chan.set_fault(int'(d.row), FaultErrorBeat, 1, 2);
        1: u_chan.set_fault(int'(d.row), FaultErrorBeat, 3 * beats + 1, SoftRead);
        2: u_chan.set_fault(int'(d.row), FaultShortPlane, 0, SoftRead, 1);
        3: u_chan.set_fault(int'(d.row), FaultLongPlane, 2, SoftRead, 5);
        4: u_chan.set_fault(int'(d.row), FaultShortPlane, 1, 3, 0);
        5: u_chan.hold_read(int'(d.row), SoftRead);
        default: u_chan.hold_read(int'(d.row), 2);
      endcase
      u_desc.push(d);
      e.push_back(d);
    end
    foreach (e[k]) wait_tag(e[k]);
    foreach (e[k]) begin
      require(jobs[int'(e[k].tag)].completed && cpl_of(e[k]).status == StatusFlashError, $sformatf(
              "fault case %0d ends FLASH_ERROR", k));
    end
    require(cpl_of(e[1]).step == StepSoftRead && cpl_of(e[2]).step == StepSoftRead && cpl_of(e[5]
            ).step == StepSoftRead, "soft read failures report the soft read step");
    require(cpl_of(e[6]).reads == 3, "timeout of the third read ends the job at that read");
    u_chan.release_row(int'(e[5].row));
    u_chan.release_row(int'(e[6].row));
    wait_channel_idle();

    // A short plane 1 of a seven-strobe read, with every other context busy
    note("rec_flash_errors: context reuse after a short soft plane");
    reg_write(AddrReadTimeout, 32'h3E8);
    u_chan.hold_all = 0;
    for (int i = 0; i < int'(HostCtx) - 1; i++) begin
      desc_t d;
      d = submit_at(1, "z32", i, DieClean, new_group(), PageRetry, 0);
      u_chan.hold_row(int'(d.row));
      u_desc.push(d);
      filler.push_back(d);
    end
    wait_reads_held(HostCtx - 1);
    begin
      desc_t d;
      d = submit_at(1, "z32", 40, DieSoft, new_group(), PageSoft, 0);
      u_chan.set_fault(int'(d.row), FaultShortPlane, 0, SoftRead, 1);
      u_desc.push(d);
      wait_tag(d);
      reuse = submit_at(1, "z32", 41, DieSoft, new_group(), PageSoft);
      wait_tag(reuse);
      require(cpl_of(d).status == StatusFlashError, "short soft plane ends FLASH_ERROR");
      require(jobs[int'(reuse.tag)].ctx == jobs[int'(d.tag)].ctx, $sformatf(
              "next job took context %0d, the failed job had %0d",
              jobs[int'(reuse.tag)].ctx,
              jobs[int'(d.tag)].ctx
              ));
    end
    u_chan.release_all();
    wait_jobs(1_000_000, "rec_flash_errors");
    wait_channel_idle();
    check_idle("rec_flash_errors");
  endtask

  // Strobe count and LLR entries changed while soft reads are in flight
  static task test_soft_settings();
    desc_t first[$];
    int from;
    int seven_b[8] = '{12, 8, 5, 1, -1, -5, -8, -12};
    int three_b[4] = '{14, 6, -6, -14};
    int sevens;
    int threes;
    start_recovery();
    from = first_tag();
    reg_write(AddrHardCtrl, 32'h4);
    // Spread the held jobs over two dies, so that no die runs out of recovery places
    for (int i = 0; i < 6; i++) begin
      desc_t d;
      d = submit_at(1, "z32", i, i % 2 ? DieSoft : DieSoftB, new_group(), PageSoft, 0);
      u_chan.hold_read(int'(d.row), SoftRead);
      u_desc.push(d);
      first.push_back(d);
    end
    wait_reads_held(6, 300_000);
    note("soft_settings: six seven-strobe reads held, switching to three strobes");
    reg_write(AddrSoftRead, 32'h0000_0403);
    load_llr(1, seven_b, three_b);
    repeat (200) @(posedge clk);
    u_chan.release_all();
    for (int i = 0; i < 6; i++) void'(submit_at(1, "z32", 6 + i, DieSoft, new_group(), PageSoft));
    wait_jobs(2_000_000, "soft_settings");
    sevens = 0;
    threes = 0;
    for (int t = from; t < first_tag(); t++) begin
      foreach (jobs[t].reads[r]) begin
        if (jobs[t].reads[r].r.req.strobes == 7) sevens++;
        if (jobs[t].reads[r].r.req.strobes == 3) threes++;
      end
    end
    require(sevens == 6 && threes == 6, $sformatf(
            "%0d seven-strobe and %0d three-strobe reads", sevens, threes));
    require(count_step(from, first_tag(), StepSoftDecode) >= 6, "soft decodes of both kinds");
    reg_write(AddrSoftRead, 32'h0000_0407);
    reg_write(AddrHardCtrl, 32'h10);
    check_idle("soft_settings");
  endtask

  // Soft reads of one- to three-beat planes interleaved beat by beat
  static task test_soft_interleave();
    int from;
    string names[3] = '{"z32_n8", "z32_n16", "z32"};
    start_recovery();
    load_profile(2, get_profile("z32_n8"));
    load_profile(3, get_profile("z32_n16"));
    default_llr(2);
    default_llr(3);

    // A one-beat plane holds 256 bits, so lower the erased threshold well below N / 2
    reg_write(AddrErasedThresh, 32'h10);
    u_chan.beat_valid_percent = 100;
    u_chan.req_ready_percent = 100;
    u_chan.latency_min = '{50, 50};
    u_chan.latency_max = '{120, 120};
    from = first_tag();
    for (int i = 0; i < 60; i++) begin
      int n;
      n = i % 3;
      void'(submit_at(
          n == 2 ? 1 : 2 + n, names[n], i, i % 2 ? DieSoft : DieSoftB, new_group(), PageSoft
      ));
    end
    wait_jobs(2_000_000, "soft_interleave");
    begin
      int soft_by_beats[4];
      foreach (soft_by_beats[b]) soft_by_beats[b] = 0;
      for (int t = from; t < first_tag(); t++) begin
        foreach (jobs[t].reads[r]) begin
          if (jobs[t].reads[r].r.req.strobes > 1)
            soft_by_beats[jobs[t].reads[r].r.req.plane_beats]++;
        end
      end
      for (int b = 1; b <= 3; b++) begin
        require(soft_by_beats[b] >= 10, $sformatf(
                "%0d soft reads of %0d-beat planes", soft_by_beats[b], b));
      end
    end
    reg_write(AddrErasedThresh, 32'h100);
    check_idle("soft_interleave");
  endtask

  // Soft-read input rate while hard traffic runs
  static task test_soft_rate();
    localparam int HardInFlight = 8;
    localparam longint unsigned Limit = 3_000_000;
    int soft_tags[$];
    int hard_tags[$];
    int index;
    int soft_left;
    longint unsigned start;
    longint unsigned offered;
    longint unsigned taken;
    longint unsigned beside;
    real rate;
    real beside_share;
    desc_t d;
    start_recovery();
    u_chan.beat_valid_percent = 100;
    u_chan.req_ready_percent = 100;
    soft_beats_offered = 0;
    soft_beats_taken = 0;
    soft_beats_beside_hard = 0;
    for (int i = 0; i < 40; i++) begin
      if (i % 4 == 0) begin
        d = submit_at(0, big_name, i, DieSoft, new_group(), PageSoft);
        soft_tags.push_back(int'(d.tag));
      end else begin
        d = submit_at(0, big_name, i, DieClean, new_group(), PageRetry);
        hard_tags.push_back(int'(d.tag));
      end
    end

    // Keep hard jobs in flight while a soft read is at the channel. The first hard jobs end long
    // before the recovery of the soft jobs reaches its soft read, so without this top-up the
    // soft planes would stream beside other soft reads or alone.
    index = 40;
    start = cycle;
    do begin
      @(posedge clk);
      soft_left = 0;
      foreach (soft_tags[i]) if (!jobs[soft_tags[i]].completed) soft_left++;
      for (int i = hard_tags.size() - 1; i >= 0; i--) begin
        if (jobs[hard_tags[i]].completed) hard_tags.delete(i);
      end
      if (u_chan.soft_in_flight() > 0 && hard_tags.size() < HardInFlight) begin
        d = submit_at(0, big_name, index, DieClean, new_group(), PageRetry);
        hard_tags.push_back(int'(d.tag));
        index++;
      end
    end while (soft_left > 0 && cycle - start <= Limit);
    note($sformatf("soft_rate: soft jobs done, %0d hard jobs submitted beside them", index - 40));
    wait_jobs(Limit, "soft_rate");

    offered = soft_beats_offered;
    taken = soft_beats_taken;
    beside = soft_beats_beside_hard;
    rate = offered == 0 ? 0.0 : real'(taken) / real'(offered);
    beside_share = offered == 0 ? 0.0 : real'(beside) / real'(offered);
    $display("soft_rate: %0d soft-plane beats taken in %0d cycles offered, %0.3f per cycle", taken,
             offered, rate);
    $display("soft_rate: %0.3f of the offered cycles had a hard read sending beats", beside_share);
    require(taken > 1000, "soft planes streamed");
    require(beside_share >= 0.5, $sformatf(
            "hard traffic beside %0.3f of the soft-plane beats, at least 0.5", beside_share));
    require(rate >= 0.9, $sformatf("soft-plane input rate %0.3f, at least 0.9", rate));
    check_idle("soft_rate");
  endtask

  // Statistics counters against the model, then STAT_CLEAR
  static task test_rec_stats();
    int from;
    int zero_page[8] = '{0, 0, 0, 0, 0, 0, 0, 0};
    start_recovery();
    from = first_tag();
    reg_write(AddrReadTimeout, 32'h3);
    for (int i = 0; i < 24; i++) begin
      desc_t d;
      case (i % 6)
        0: void'(submit_at(1, "z32", i, DieRetry, new_group(), PageRetry));
        1: void'(submit_at(1, "z32", i, DieValley, new_group(), PageValley));
        2: void'(submit_at(1, "z32", i, DieSoft, new_group(), PageSoft));
        3: void'(submit_at(1, "z32", i, DieClean, new_group(), PageRetry));
        4: begin
          d = submit_at(1, "z32", i, DieClean, new_group(), PageRetry, 0);
          u_chan.set_fault(int'(d.row), FaultErrorBeat, 1);
          u_desc.push(d);
        end
        default: begin
          d = submit_at(1, "z32", i, DieClean, new_group(), PageRetry, 0);
          u_chan.hold_row(int'(d.row));
          u_desc.push(d);
        end
      endcase
    end
    wait_jobs(1_000_000, "rec_stats");
    u_chan.release_all();
    wait_channel_idle();
    repeat (200) @(posedge clk);
    check_stats("rec_stats");
    require(stat_timeouts >= 4 && stat_step[StepRetry] > 0 && stat_step[StepSoftDecode] > 0,
            "timeouts, retry and soft decode successes counted");

    // Clear, then count a few more
    reg_write(AddrStatClear, 32'h1);
    check_stats("after STAT_CLEAR");
    for (int i = 0; i < 4; i++)
      void'(submit_at(1, "z32", 30 + i, DieRetry, new_group(), PageRetry));
    wait_jobs(400_000, "rec_stats after clear");
    repeat (200) @(posedge clk);
    check_stats("rec_stats after clear");
    reg_write(AddrReadTimeout, 32'h3E8);
    check_idle("rec_stats");
  endtask

  // Reads that end inside the read-timeout window. Events of one context in consecutive cycles
  // are rare here, so enough reads are sent to meet them on more than one seed.
  static task test_timeout_window();
    localparam int Jobs = 360;
    int from;
    int beats;
    start_block();
    set_die(DieClean, 3.0, 0.0);
    reg_write(AddrReadTimeout, 32'h1);
    u_chan.latency_min = '{900, 900};
    u_chan.latency_max = '{1500, 1500};
    u_chan.req_ready_percent = 100;
    u_chan.beat_valid_percent = 100;
    drain_log_often(1);
    from  = first_tag();
    beats = get_profile("z32").plane_beats();
    for (int i = 0; i < Jobs; i++) begin
      desc_t d;
      d = submit(1, "z32", i, DieClean, 0, 0);
      if (i % 3 == 1) u_chan.set_fault(int'(d.row), FaultErrorBeat, stim_range(beats - 1));
      if (i % 3 == 2) u_chan.set_fault(int'(d.row), FaultShortPlane, 0);
      u_desc.push(d);
      repeat ($urandom_range(60, 10)) @(posedge clk);
    end
    wait_jobs(1_000_000, "timeout_window");
    wait_channel_idle();
    drain_log_often(0);
    begin
      int in_window;
      in_window = 0;
      for (int t = from; t < first_tag(); t++) begin
        flash_read r;
        if (jobs[t].reads.size() == 0) continue;
        r = jobs[t].reads[0].r;
        if (r.end_cycle - r.issue_cycle > TimeoutUnit && r.end_cycle - r.issue_cycle <=
            2 * TimeoutUnit + HostCtx + MemberCtx + 8) begin
          in_window++;
        end
      end
      note($sformatf("timeout_window: %0d reads ended inside the window", in_window));
      require(in_window >= Jobs / 4, "reads ending inside the timeout window");
    end
    require(count_where(from, first_tag(), StatusFlashError) >= Jobs / 6,
            "timeouts and flash errors");
    require(count_where(from, first_tag(), StatusOk) >= 10, "reads decoded inside the window");
    reg_write(AddrReadTimeout, 32'h3E8);
    check_idle("timeout_window");
  endtask

endclass
