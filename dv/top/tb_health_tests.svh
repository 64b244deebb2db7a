// Media health monitor tests

class health_tests extends stripe_tests;

  localparam logic [ApbAddrW-1:0] AddrHealthCtrl = 12'h0D0;
  localparam logic [ApbAddrW-1:0] AddrHealthStatus = 12'h0D4;
  localparam logic [ApbAddrW-1:0] AddrHealthRd = 12'h0D8;
  localparam logic [ApbAddrW-1:0] AddrHealthRet = 12'h0DC;
  localparam logic [ApbAddrW-1:0] AddrHealthStep0 = 12'h0E0;
  localparam logic [ApbAddrW-1:0] AddrHealthStep1 = 12'h0E4;
  localparam logic [ApbAddrW-1:0] AddrHealthTerm = 12'h0E8;
  localparam logic [ApbAddrW-1:0] AddrHealthErase = 12'h0EC;
  localparam logic [ApbAddrW-1:0] AddrSplit = 12'h0C4;
  localparam logic [ApbAddrW-1:0] AddrStatRefreshRd = 12'h380;
  localparam logic [ApbAddrW-1:0] AddrStatRefreshRet = 12'h384;
  localparam logic [ApbAddrW-1:0] AddrStatRefreshLost = 12'h388;
  localparam logic [ApbAddrW-1:0] AddrStatErases = 12'h38C;

  localparam logic [31:0] StepW0Reset = 32'h3020_1000;
  localparam logic [31:0] StepW1Reset = 32'hFFC0_8060;
  localparam logic [31:0] TermWReset = 32'hFF04_0810;

  // Next free wordline of each block the tests read
  static int next_wordline[longint unsigned];

  // Block whose key falls in the set of base for i below 16, when base is a multiple of 16
  // below 256
  static function int same_set_block(int base, int i);
    return base + i * (int'(HealthSets) + 1);
  endfunction

  static function longint unsigned block_key(int die, int block);
    return (longint'(die) << 24) | longint'(block);
  endfunction

  // Row of the next unread wordline of a block, so that no two live jobs share a row
  static function int fresh_row(int die, int block, int wl_bits = 10);
    longint unsigned key;
    int wordline;
    key = block_key(die, block);
    wordline = next_wordline.exists(key) ? next_wordline[key] : 0;
    next_wordline[key] = wordline + 1;
    return (block << wl_bits) | (wordline % (1 << wl_bits));
  endfunction

  // Queue one job of profile 1 at a chosen die, row and page type
  static function desc_t submit_at(int die, int row, int page, bit zero_offsets = 0, bit push = 1);
    desc_t d;
    ref_profile p;
    ref_cw_set set;
    ref_word_t cw[];
    beat_t q[$];
    p   = get_profile("z32");
    set = get_codewords("z32");
    set.get(stim_range(set.count - 1), cw);
    next_row = row;
    d = base_desc(1, die, page, alloc_dest(p.payload_bytes()));
    d.offsets = zero_offsets ? '0 : small_offsets();
    foreach (cw[b]) q.push_back(cw[b]);
    ks_nand_pkg::erase_wordline(d.die, d.row, d.cw_index);
    ks_nand_pkg::program_page(d.die, d.row, d.cw_index, d.page_type, q, 0);
    new_job(d, cw);
    if (push) u_desc.push(d);
    return d;
  endfunction

  static function desc_t read_block(int die, int block, int page = -1);
    return submit_at(die, fresh_row(die, block), page < 0 ? stim_range(2) : page);
  endfunction

  // Register helpers
  static task wait_sweep(input string what, input longint unsigned limit = 4000);
    logic [31:0] status;
    longint unsigned start;
    start = cycle;
    do begin
      reg_read(AddrHealthStatus, status);
      if (cycle - start > limit) begin
        fail($sformatf("%s: HEALTH_STATUS.SWEEP still 1 after %0d cycles", what, limit));
        return;
      end
    end while (status[0]);
  endtask

  static task wait_walk(input string what, input longint unsigned limit = 20000);
    logic [31:0] status;
    longint unsigned start;
    start = cycle;
    do begin
      reg_read(AddrHealthStatus, status);
      if (cycle - start > limit) begin
        fail($sformatf("%s: HEALTH_STATUS.WALK still 1 after %0d cycles", what, limit));
        return;
      end
    end while (status[1]);
  endtask

  static task set_health(input int rd, input int ret, input logic [31:0] step0 = StepW0Reset,
                         input logic [31:0] step1 = StepW1Reset,
                         input logic [31:0] term = TermWReset);
    reg_write(AddrHealthRd, 32'(rd));
    reg_write(AddrHealthRet, 32'(ret));
    reg_write(AddrHealthStep0, step0);
    reg_write(AddrHealthStep1, step1);
    reg_write(AddrHealthTerm, term);
  endtask

  static task erase_block(input int die, input int block);
    reg_write(AddrHealthErase, {8'(block >> 16), 16'(block), 1'b0, 7'(die)});
  endtask

  // Bring the block up with every die clean and the monitor enabled
  static task start_health(input int rd, input int ret, input bit enable = 1);
    next_wordline.delete();
    clean_dies();
    start_block();
    u_health.hold = 0;
    u_health.ready_percent = 100;
    wait_sweep("start");
    set_health(rd, ret);
    if (enable) reg_write(AddrHealthCtrl, 32'h1);
    note($sformatf(
         "health: monitor %0s, read-disturb threshold %0d, retention threshold %0d",
         enable ? "enabled" : "disabled",
         rd,
         ret
         ));
  endtask

  // Wait until every predicted request has left
  static task wait_requests(input string what, input longint unsigned limit = 100_000);
    longint unsigned start;
    start = cycle;
    while (!u_health.quiet()) begin
      @(posedge clk);
      if (cycle - start > limit) begin
        fail($sformatf(
             "%s: %0d predicted requests and %0d pending never came at the refresh port",
             what,
             u_health.expected.size(),
             u_health.pending_count()
             ));
        return;
      end
    end
  endtask

  static task check_health_stats(input string what);
    logic [31:0] status;
    repeat (40) @(posedge clk);
    reg_expect(AddrStatRefreshRd, 32'(u_health.stat_rd), '1, {what, " STAT_REFRESH_RD"});
    reg_expect(AddrStatRefreshRet, 32'(u_health.stat_ret), '1, {what, " STAT_REFRESH_RET"});
    reg_expect(AddrStatRefreshLost, 32'(u_health.stat_lost + u_health.stragglers.size()), '1, {
               what, " STAT_REFRESH_LOST"});
    reg_expect(AddrStatErases, 32'(u_health.stat_erases), '1, {what, " STAT_ERASES"});
    reg_read(AddrHealthStatus, status);
    if (status[27:8] !== 20'(u_health.floor_max)) begin
      fail($sformatf(
           "%s: HEALTH_STATUS.FLOOR reads %0d, expected %0d", what, status[27:8], u_health.floor_max
           ));
    end
  endtask

  // Drain the refresh port and compare every count with the model
  static task finish_health(input string what);
    wait_jobs(600_000, what);
    u_health.hold = 0;
    u_health.ready_percent = 100;
    wait_requests(what);
    check_health_stats(what);
    if (u_health.unsure != 0) begin
      fail($sformatf(
           "%s: %0d model decisions depended on timing the ports do not show", what, u_health.unsure
           ));
    end
    note($sformatf(
         "%s: %0d requests seen (%0d from the walk), %0d raised, %0d lost, %0d kept pending, %0d evictions, %0d erase hits, %0d events dropped, %0d member events",
         what,
         u_health.requests_seen,
         u_health.arrived_walk,
         u_health.raised_total,
         u_health.lost_sure,
         u_health.pending_raised,
         u_health.evictions,
         u_health.erase_hits,
         u_health.events_dropped,
         u_health.member_events
         ));
    check_idle(what);
  endtask

  // Reset values, read-back, refusals and the statistics counters of the monitor
  static task test_health_regs();
    logic [31:0] data;
    bit slverr;
    start_block(0);
    reg_expect(RegCap2, 32'h0200_0000, 32'h0200_0000, "CAP2.HEALTH");
    reg_expect(AddrHealthCtrl, 32'h0, '1, "HEALTH_CTRL");
    reg_expect(AddrHealthStatus, 32'h1, '1, "HEALTH_STATUS in the sweep after reset");
    wait_sweep("health_regs");
    reg_expect(AddrHealthStatus, 32'h0, '1, "HEALTH_STATUS");
    reg_expect(AddrHealthRd, 32'h0001_86A0, '1, "HEALTH_RD_THRESH");
    reg_expect(AddrHealthRet, 32'h0000_0200, '1, "HEALTH_RET_THRESH");
    reg_expect(AddrHealthStep0, StepW0Reset, '1, "HEALTH_STEP_W0");
    reg_expect(AddrHealthStep1, StepW1Reset, '1, "HEALTH_STEP_W1");
    reg_expect(AddrHealthTerm, TermWReset, '1, "HEALTH_TERM_W");
    reg_expect(AddrHealthErase, 32'h0, '1, "HEALTH_ERASE");
    for (logic [ApbAddrW-1:0] a = AddrStatRefreshRd; a <= AddrStatErases; a += 4) begin
      reg_expect(a, 32'h0, '1, "health statistics after reset");
    end

    // Read back every writable field with two patterns
    for (int pattern = 0; pattern < 2; pattern++) begin
      logic [31:0] value;
      value = pattern == 0 ? 32'hA5A5_5A5A : 32'h5A5A_A5A5;
      reg_write(AddrHealthRd, value);
      reg_expect(AddrHealthRd, value, 32'h000F_FFFF, "HEALTH_RD_THRESH read-back");
      reg_write(AddrHealthRet, value);
      reg_expect(AddrHealthRet, value, 32'h0000_FFFF, "HEALTH_RET_THRESH read-back");
      reg_write(AddrHealthStep0, value);
      reg_expect(AddrHealthStep0, value, '1, "HEALTH_STEP_W0 read-back");
      reg_write(AddrHealthStep1, ~value);
      reg_expect(AddrHealthStep1, ~value, '1, "HEALTH_STEP_W1 read-back");
      reg_write(AddrHealthTerm, value);
      reg_expect(AddrHealthTerm, value, '1, "HEALTH_TERM_W read-back");
      reg_write(AddrHealthCtrl, 32'(pattern == 0));
      reg_expect(AddrHealthCtrl, 32'(pattern == 0), 32'h3, "HEALTH_CTRL read-back");
    end

    // Clear reads 0, starts a sweep and writes ENABLE with it
    reg_write(AddrHealthCtrl, 32'h3);
    reg_expect(AddrHealthCtrl, 32'h1, 32'h3, "HEALTH_CTRL after a clear");
    reg_expect(AddrHealthStatus, 32'h1, 32'h1, "HEALTH_STATUS.SWEEP after a clear");
    wait_sweep("health_regs clear");
    reg_write(AddrHealthCtrl, 32'h0);

    // Status and statistics are read-only
    reg_write_refused(AddrHealthStatus, 32'hFFFF_FFFF, ErrApbReadOnly, {12'b0, AddrHealthStatus},
                      "HEALTH_STATUS write");
    for (logic [ApbAddrW-1:0] a = AddrStatRefreshRd; a <= AddrStatErases; a += 4) begin
      reg_write_refused(a, 32'h1, ErrApbReadOnly, {12'b0, a}, "health statistics write");
    end

    // Erase notifications: counted, read as 0, a die out of range refused. The tracker discards
    // a notification during its own sweep after reset, which outlasts the monitor's in the client
    // build, so wait for it first.
    begin
      logic [31:0] busy;
      do reg_read(AddrTrackerStatus, busy); while (busy[0]);
    end
    for (int i = 0; i < 3; i++) begin
      longint unsigned start;
      start = cycle;
      erase_block(i, 24'h00_1234 + i);
      note($sformatf("health_regs: erase write took %0d cycles", cycle - start));
    end
    reg_expect(AddrHealthErase, 32'h0, '1, "HEALTH_ERASE after writes");
    reg_expect(AddrHealthStatus, 32'h2, 32'h2, "HEALTH_STATUS.WALK after erases");
    if (NumDies < 128) begin
      reg_write_refused(AddrHealthErase, {24'h1, 1'b0, 7'(NumDies)}, ErrApbValue, {
                        12'b0, AddrHealthErase}, "HEALTH_ERASE of a die out of range");
    end
    wait_walk("health_regs");
    reg_expect(AddrStatErases, 32'd3, '1, "STAT_ERASES");
    reg_write(AddrStatClear, 32'h1);
    reg_expect(AddrStatErases, 32'd0, '1, "STAT_ERASES after STAT_CLEAR");
    drain_log_all();
    check_log();
    check_health_stats("health_regs");
  endtask

  // H1: eight hot blocks of one set read in turn
  static task test_health_hot_set();
    int die;
    int threshold;
    int rounds;
    logic [31:0] status;
    threshold = 12;
    rounds = 3 * threshold;
    die = 5;
    start_health(threshold, 16'hFFFF);
    for (int round = 0; round < rounds; round++) begin
      for (int i = 0; i < 8; i++) void'(read_block(die, same_set_block(32, i)));
    end
    note($sformatf("health_hot_set: %0d reads of eight blocks in one set queued", 8 * rounds));
    finish_health("health_hot_set");
    for (int i = 0; i < 8; i++) begin
      longint unsigned key;
      key = block_key(die, same_set_block(32, i));
      if (!u_health.raised_since.exists(key) && u_health.true_senses.exists(key)) begin
        fail($sformatf("health_hot_set: block 0x%06x never requested", same_set_block(32, i)));
      end
    end
    reg_read(AddrHealthStatus, status);
    note($sformatf("health_hot_set: largest floor %0d", status[27:8]));
    require(u_health.evictions > 0, "entries evicted from the hot set");
    require(u_health.floor_max > 0, "the floor of the hot set rose");
    require(u_health.stat_rd >= 8, "a request for every hot block");
  endtask

  // H2: the refresh port held through more than 16 requests, then a pending entry evicted
  static task test_health_held();
    int die;
    die = 9;
    start_health(2, 16'hFFFF);
    u_health.hold = 1;

    // Twenty-four blocks in sets of their own raise a request each
    for (int i = 0; i < 24; i++) begin
      void'(read_block(die, 40 + i));
      void'(read_block(die, 40 + i));
    end
    wait_jobs(200_000, "health_held first blocks");
    repeat (50) @(posedge clk);
    require(u_health.requests_seen == 0, "no request taken while the port is held");
    require(u_health.expected.size() == 16, "16 requests queued while the port is held");
    require(u_health.pending_count() == 8, "eight requests kept pending");

    // Four pending blocks in one set, then a fifth block evicts one of them
    for (int i = 0; i < 4; i++) begin
      void'(read_block(die, same_set_block(160, i)));
      void'(read_block(die, same_set_block(160, i)));
    end
    wait_jobs(200_000, "health_held one set");
    for (int i = 0; i < 3; i++) void'(read_block(die, same_set_block(160, 4)));
    wait_jobs(200_000, "health_held fifth block");
    repeat (50) @(posedge clk);
    require(u_health.lost_evicted >= 1, "a pending request lost with its entry");
    note($sformatf(
         "health_held: %0d queued, %0d pending, %0d lost before the port opens",
         u_health.expected.size(),
         u_health.pending_count(),
         u_health.lost_sure
         ));

    // Open the port and expect every request once
    u_health.hold = 0;
    finish_health("health_held");
    require(u_health.arrived_walk >= 8, "pending requests sent by the walk");
  endtask

  // Drop the main model's tracker entries of an erased block, as the walk drops them
  static function void forget_tracker_block(int die, int block);
    longint unsigned keys[$];
    foreach (ks_ref_pkg::trk_done[k]) begin
      logic [32:0] key;
      key = 33'(k);
      if (int'(key[32:26]) == die &&
          int'(key[23:0] >> (ks_ref_pkg::trk_wl_bits - ks_ref_pkg::trk_group_shift)) == block) begin
        keys.push_back(k);
      end
    end
    foreach (keys[i]) ks_ref_pkg::trk_done.delete(keys[i]);
  endfunction

  // H3: tracker entries of an erased block are walked away and its next read scores no offset
  static task test_health_erase_tracker();
    int die;
    int block;
    int other;
    int row;
    desc_t d;
    die   = 12;
    block = 77;
    other = 78;
    start_stripe(12);
    wait_sweep("health_erase_tracker");
    set_health(100000, 0);
    reg_write(AddrHealthCtrl, 32'h1);

    // Recover two groups and page types of the block, and a neighbour, at the retry entry of
    // -20 steps, so that the tracker holds negative offsets
    shift_die(die);
    ks_nand_vt_pkg::die_shift[die] = -ShiftedBy;
    row = block << 10;
    void'(submit_at(die, row | 8, 0));
    void'(submit_at(die, row | 16, 1));
    void'(submit_at(die, (other << 10) | 8, 0));
    wait_jobs(200_000, "health_erase_tracker recovery");
    foreach (jobs[t]) begin
      note($sformatf(
           "health_erase_tracker: tag 0x%04x status %0d step %0d offset %0d",
           t,
           jobs[t].cpl.status,
           jobs[t].cpl.step,
           signed'(jobs[t].cpl.offsets[0])
           ));
    end

    // A later read of the key hits at the tracker's offsets, with an offset term
    d = submit_at(die, row | 9, 0);
    wait_jobs(200_000, "health_erase_tracker hit");
    require(
        jobs[int'(d.tag)].cpl.step == StepFirstRead && signed'(jobs[int'(d.tag)].cpl.offsets[0]) < 0,
        "read of the key at the tracker's negative offsets before the erase");

    // Erase the block and wait for the walk, with fresh data on the die
    erase_block(die, block);
    wait_walk("health_erase_tracker");
    forget_tracker_block(die, block);
    ks_nand_vt_pkg::die_shift[die] = 0.0;
    ks_nand_vt_pkg::die_sigma[die] = 2.5;
    d = submit_at(die, row | 10, 0, 1);
    wait_jobs(200_000, "health_erase_tracker after the walk");
    require(jobs[int'(d.tag)].cpl.offsets == '0,
            "first read after the walk at the descriptor's offsets");
    require(jobs[int'(d.tag)].cpl.step == StepFirstRead,
            "read after the walk OK at the first read");
    d = submit_at(die, row | 17, 1, 1);
    wait_jobs(200_000, "health_erase_tracker second group");
    require(jobs[int'(d.tag)].cpl.offsets == '0, "second group of the block misses after the walk");

    // The neighbour keeps its entry
    shift_die(die);
    ks_nand_vt_pkg::die_shift[die] = -ShiftedBy;
    d = submit_at(die, (other << 10) | 9, 0);
    wait_jobs(200_000, "health_erase_tracker neighbour");
    require(signed'(jobs[int'(d.tag)].cpl.offsets[0]) < 0, "neighbour block still hits");
    finish_health("health_erase_tracker");
    require(u_health.stat_ret >= 3, "retention requests before and after the erase");
  endtask

  // H4: an erase while the monitor is disabled still clears the entry
  static task test_health_erase_disabled();
    int die;
    int block;
    int threshold;
    die = 3;
    block = 200;
    threshold = 6;
    start_health(threshold, 16'hFFFF);
    for (int i = 0; i < threshold; i++) void'(read_block(die, block));
    wait_jobs(200_000, "health_erase_disabled first pass");
    wait_requests("health_erase_disabled first pass");
    require(u_health.stat_rd == 1, "first read-disturb request");

    // Disable, erase and enable again
    reg_write(AddrHealthCtrl, 32'h0);
    erase_block(die, block);
    repeat (20) @(posedge clk);
    reg_write(AddrHealthCtrl, 32'h1);
    for (int i = 0; i < threshold; i++) void'(read_block(die, block));
    wait_jobs(200_000, "health_erase_disabled second pass");
    wait_requests("health_erase_disabled second pass");
    require(u_health.stat_rd == 2, "second read-disturb request after the erase");
    require(u_health.erase_hits == 1, "erase applied while disabled");
    finish_health("health_erase_disabled");
  endtask

  // H5: TRACKER_SPLIT written in mid-traffic changes the monitor's W only at the next clear
  static task test_health_split();
    int die;
    int threshold;
    die = 20;
    threshold = 10;
    start_health(threshold, 16'hFFFF);

    // Blocks 0x100 and 0x101 under W = 10 form block 0x80 under W = 11
    for (int i = 0; i < 6; i++) void'(submit_at(die, fresh_row(die, 16'h100), stim_range(2)));
    repeat (300) @(posedge clk);
    reg_write(AddrSplit, 32'h0000_030B);
    note("health_split: TRACKER_SPLIT.WL_BITS written to 11 while reads run");
    for (int i = 0; i < 6; i++) void'(submit_at(die, fresh_row(die, 16'h101), stim_range(2)));
    wait_jobs(200_000, "health_split before the clear");
    wait_requests("health_split before the clear");
    require(u_health.stat_rd == 0, "no request while counts follow W = 10");

    // A clear takes W = 11
    reg_write(AddrHealthCtrl, 32'h3);
    wait_sweep("health_split");
    for (int i = 0; i < 6; i++) void'(submit_at(die, fresh_row(die, 16'h100), stim_range(2)));
    for (int i = 0; i < 6; i++) void'(submit_at(die, fresh_row(die, 16'h101), stim_range(2)));
    wait_jobs(200_000, "health_split after the clear");
    wait_requests("health_split after the clear");
    require(u_health.stat_rd == 1, "one request for the block under W = 11");
    reg_write(AddrSplit, 32'h0000_030A);
    finish_health("health_split");
  endtask

  // H6: back-to-back reads of one block keep the flash request rate
  static task measure_block_reads(input bit enable, output longint unsigned span);
    longint unsigned first_read;
    longint unsigned reads_before;
    reg_write(AddrHealthCtrl, 32'(enable));
    reads_before = u_chan.reads_issued;
    for (int i = 0; i < 64; i++) void'(submit_at(2, fresh_row(2, 300), 0));
    wait (u_chan.reads_issued > reads_before);
    first_read = cycle;
    wait (u_chan.reads_issued >= reads_before + 64);
    span = cycle - first_read;
    wait_jobs(200_000, "health_same_block");
  endtask

  static task test_health_same_block();
    longint unsigned span_off;
    longint unsigned span_on;
    start_health(40, 16'hFFFF, 0);
    u_chan.req_ready_percent = 100;
    u_chan.latency_min = '{300, 400};
    u_chan.latency_max = '{300, 400};
    u_desc.gap_percent = 0;
    measure_block_reads(0, span_off);
    measure_block_reads(1, span_on);
    note($sformatf(
         "health_same_block: 64 reads of one block in %0d cycles disabled, %0d enabled",
         span_off,
         span_on
         ));
    require(span_on <= span_off + span_off / 20 + 8,
            "flash request rate with the monitor enabled within 5 % of the rate without it");
    finish_health("health_same_block");
    require(u_health.stat_rd == 1, "the block's request raised during the run");
  endtask

  // H7: members stopped by a second failure make no decode event
  static task test_health_stripe();
`ifdef KS_GATE
    fail("health_stripe needs the member decode events, which the netlist does not keep");
`else
    desc_t a;
    ks_ref_stripe_pkg::stripe_run run;
    int first_die;
    int width;
    longint unsigned late_events;
    first_die = 0;
    width = 32;
    start_stripe(1);
    wait_sweep("health_stripe");

    // Any uncorrectable decode reaches the retention threshold, a clean one does not
    set_health(100000, 200);
    reg_write(AddrHealthCtrl, 32'h1);
    a = submit_stripe(0, group_of(0, width), 3, first_die, OwnErrorBeat, 0);
    wait_done(a);
    show_run(a);
    wait_jobs(600_000, "health_stripe");
    expect_cpl(a, StatusUncorrectable, StepStripe);

    // Every retention request is for the job's block or the failing member's block
    late_events = 0;
    foreach (u_health.member_cycles[i]) begin
      if (u_health.member_cycles[i] > jobs[int'(a.tag)].cpl_cycle) late_events++;
    end
    repeat (200) @(posedge clk);
    u_health.hold = 0;
    wait_requests("health_stripe");
    note($sformatf(
         "health_stripe: %0d member decode events, %0d retention requests",
         u_health.member_events,
         u_health.stat_ret
         ));
    foreach (u_health.ret_blocks[i]) begin
      int die;
      die = int'(u_health.ret_blocks[i] >> 24);
      if (die != first_die + 3 && die != first_die) begin
        fail($sformatf(
             "health_stripe: retention request for die %0d, a member that was stopped", die));
      end
    end
    run = run_of(a);
    foreach (run.members[k]) begin
      ks_ref_stripe_pkg::member_run m;
      m = run.members[k];
      if (m.last_end > jobs[int'(a.tag)].cpl_cycle) begin
        foreach (u_health.member_dies[i]) begin
          if (u_health.member_dies[i] == first_die + k) begin
            fail($sformatf("health_stripe: member %0d read past the failure and made an event", k));
          end
        end
      end
    end
    require(u_health.member_events >= 1, "the failing member's own decode made an event");
    require(u_health.member_events < width - 1, "stopped members made no event");
    require(late_events == 0, "no member event after the stripe job completed");
    finish_stripe("health_stripe");
    finish_health("health_stripe");
`endif
  endtask

  // Random backpressure on the refresh port with both reasons raised
  static task test_health_refresh_bp();
    int ready[4] = '{30, 3, 20, 3};
    start_stripe(12);
    wait_sweep("health_refresh_bp");
    set_health(6, 100, 32'h2850_0C02, 32'hF0A0_7044, 32'hC803_112A);
    reg_write(AddrHealthCtrl, 32'h1);

    // Blocks on eight dies are read three times a round. Four dies recover at the retry entry
    // of -20 steps, which scores a retention request on the first decode of each block.
    for (int d = 16; d < 20; d++) begin
      shift_die(d);
      ks_nand_vt_pkg::die_shift[d] = -ShiftedBy;
    end
    for (int round = 0; round < 4; round++) begin
      u_health.ready_percent = ready[round];
      u_health.hold = round == 1;
      for (int i = 0; i < 40; i++) begin
        if (i % 2 == 0) repeat (3) void'(read_block(4 + (i / 2) % 8, 900 + i));
        else void'(read_block(16 + (i / 2) % 4, 900 + i));
      end
      repeat ($urandom_range(6000, 5000)) @(posedge clk);

      // Hold on until a request is kept pending
      for (int wait_cycles = 0; u_health.hold && wait_cycles < 40000; wait_cycles++) begin
        if (u_health.pending_count() > 0) break;
        @(posedge clk);
      end
      u_health.hold = 0;
      repeat ($urandom_range(1000, 500)) @(posedge clk);
    end
    wait_jobs(600_000, "health_refresh_bp");
    note($sformatf(
         "health_refresh_bp: %0d requests seen so far, %0d kept pending",
         u_health.requests_seen,
         u_health.pending_raised
         ));
    finish_health("health_refresh_bp");
    require(u_health.stat_rd > 0 && u_health.stat_ret > 0, "both reasons sent");
    require(u_health.stalls > 20, "requests held by backpressure");
    require(u_health.arrived_walk > 0, "requests kept pending and sent by the walk");
  endtask

  // Reset with requests queued and reads in flight, then an access in the first cycle after it
  static task test_health_reset();
    int die;
    die = 7;
    for (int round = 0; round < 2; round++) begin
      start_health(2, 16'hFFFF);
      u_health.ready_percent = 10;
      for (int i = 0; i < 30; i++) begin
        void'(read_block(die, 500 + i));
        void'(read_block(die, 500 + i));
      end
      while (u_health.expected.size() < 4 && cycle < watchdog_limit) @(posedge clk);
      note($sformatf(
           "health_reset: reset with %0d requests queued and %0d reads in flight",
           u_health.expected.size(),
           u_chan.in_flight()
           ));
      @(negedge clk);
      rst_n = 0;
      repeat (3) @(negedge clk);
      u_apb.idle_max = 0;
      begin
        apb_cmd_t cmd;
        int unsigned id;
        cmd.write = 0;
        cmd.addr = AddrHealthStatus;
        cmd.data = '0;
        id = apb_issued++;
        apb_queue.push_back(cmd);
        @(negedge clk);
        rst_n = 1;
        wait (apb_done > id);
        if (apb_slverr || apb_rdata !== 32'h1) begin
          fail($sformatf(
               "health_reset: first access read HEALTH_STATUS 0x%08x (slverr %0d)",
               apb_rdata,
               apb_slverr
               ));
        end
      end
      u_apb.idle_max = 3;
      u_health.ready_percent = 100;
      wait_jobs(20000, "health_reset after reset");
      repeat (100) @(posedge clk);
      reg_expect(AddrHealthCtrl, 32'h0, '1, "HEALTH_CTRL after reset");
      reg_expect(AddrHealthRd, 32'h0001_86A0, '1, "HEALTH_RD_THRESH after reset");
      for (logic [ApbAddrW-1:0] a = AddrStatRefreshRd; a <= AddrStatErases; a += 4) begin
        reg_expect(a, 32'h0, '1, "health statistics after reset");
      end
      wait_sweep("health_reset");

      // Traffic after the reset is predicted as usual
      load_profile(0, get_profile(big_name));
      load_profile(1, get_profile("z32"));
      set_health(3, 16'hFFFF);
      reg_write(AddrHealthCtrl, 32'h1);
      for (int i = 0; i < 10; i++) begin
        for (int k = 0; k < 3; k++) void'(read_block(die, 700 + 16 * round + i));
      end
      finish_health("health_reset");
      require(u_health.stat_rd == 10, "ten requests after the reset");
    end
  endtask

  // A clear with requests queued and pending and reads going on
  static task test_health_clear();
    int die;
    logic [31:0] status;
    die = 11;
    start_health(2, 16'hFFFF);
    u_health.hold = 1;
    for (int i = 0; i < 22; i++) begin
      void'(read_block(die, 100 + i));
      void'(read_block(die, 100 + i));
    end
    wait_jobs(200_000, "health_clear fill");
    repeat (50) @(posedge clk);
    require(u_health.pending_count() == 6, "six requests pending before the clear");

    // Clear while new reads go on, then let the queued requests out
    for (int i = 0; i < 40; i++) void'(read_block(die, 200 + (i % 8)));
    repeat (400) @(posedge clk);
    reg_write(AddrHealthCtrl, 32'h3);
    reg_read(AddrHealthStatus, status);
    if (!status[0]) fail("health_clear: HEALTH_STATUS.SWEEP not set after the clear");
    if (status[27:8] != 0) fail("health_clear: FLOOR not 0 after the clear");
    repeat (200) @(posedge clk);
    u_health.hold = 0;
    for (int i = 0; i < 40; i++) void'(read_block(die, 200 + (i % 8)));
    wait_jobs(200_000, "health_clear");
    finish_health("health_clear");
    require(u_health.stat_lost >= 6, "pending requests counted lost at the clear");
    require(u_health.events_dropped > 0, "events dropped during the sweep");
  endtask

  // Erases meeting reads of the same block, the sweep and a full tracker queue
  static task test_health_meet();
    int die;
    longint unsigned start;
    longint unsigned longest;
    die = 30;
    start_health(4, 16'hFFFF);

    // Erases back to back while reads of the same blocks stream
    for (int round = 0; round < 4; round++) begin
      for (int i = 0; i < 60; i++) void'(read_block(die, 400 + (i % 3)));
      repeat ($urandom_range(500, 200)) @(posedge clk);
      for (int e = 0; e < 8; e++) erase_block(die, 400 + (e % 3));
      wait_walk("health_meet");
    end
    wait_jobs(200_000, "health_meet erase and reads");
    note($sformatf(
         "health_meet: %0d erases taken while a read event waited", u_health.erase_contended));
    require(u_health.erase_contended > 0, "an erase taken ahead of a waiting read event");

    // An erase during the sweep is dropped by the monitor and still walked by the tracker
    for (int i = 0; i < 4; i++) void'(read_block(die, 420));
    wait_jobs(200_000, "health_meet before the clear");
    reg_write(AddrHealthCtrl, 32'h3);
    erase_block(die, 420);
    reg_expect(AddrHealthStatus, 32'h3, 32'h3, "sweep and walk both running");
    wait_walk("health_meet sweep");
    wait_sweep("health_meet");
    require(u_health.erase_hits > 0, "an erase found its block");

    // Nine erases back to back: the ninth waits for room in the tracker's queue
    longest = 0;
    for (int i = 0; i < 10; i++) begin
      start = cycle;
      erase_block(die, 430 + i);
      if (i == 0 && u_health.erase_waits != 2) begin
        fail($sformatf(
             "health_meet: erase write took %0d wait states, expected 2", u_health.erase_waits));
      end
      if (cycle - start > longest) longest = cycle - start;
    end
    note($sformatf("health_meet: longest erase write %0d cycles", longest));
    require(longest > 100, "an erase write waited for the tracker's queue");
    wait_walk("health_meet full queue", 40000);
    finish_health("health_meet");
  endtask

  // Senses and refresh requests of one block, taken at the ports alone, so that the test also
  // runs on the gate netlist
  static bit port_watch = 0;
  static int watch_die;
  static int watch_block;
  static longint unsigned watch_senses;
  static longint unsigned watch_crossed;
  static int unsigned watch_threshold;
  static refresh_req_t watch_requests[$];
  static longint unsigned watch_request_cycles[$];

  static task watch_ports();
    while (port_watch) begin
      @(posedge clk);
      if (rst_n && freq_valid && freq_ready && int'(freq.die) == watch_die &&
          int'(freq.row >> 10) == watch_block) begin
        watch_senses += freq.strobes;
        if (watch_crossed == 0 && watch_senses >= watch_threshold) watch_crossed = cycle;
      end
      if (rst_n && refresh_valid && refresh_ready) begin
        watch_requests.push_back(refresh);
        watch_request_cycles.push_back(cycle);
      end
    end
  endtask

  // Reads of one block up to its read-disturb request, checked at the refresh port
  static task test_health_disturb();
    int page;
    int extra_reads;
    refresh_req_t r;
    watch_die = 6;
    watch_block = 345;
    watch_threshold = 8;
    watch_senses = 0;
    watch_crossed = 0;
    watch_requests.delete();
    watch_request_cycles.delete();
    page = 1;
    start_health(watch_threshold, 16'hFFFF);
    port_watch = 1;
    fork
      watch_ports();
    join_none

    // One read short of the threshold, queued together
    for (int i = 0; i < int'(watch_threshold) - 1; i++) begin
      void'(read_block(watch_die, watch_block, page));
    end
    wait_jobs(200_000, "health_disturb below the threshold");
    repeat (200) @(posedge clk);
    note($sformatf(
         "health_disturb: %0d senses of die %0d block 0x%06x below the threshold of %0d",
         watch_senses,
         watch_die,
         watch_block,
         watch_threshold
         ));
    require(watch_senses == watch_threshold - 1, "one sense per read of the clean block");
    require(watch_requests.size() == 0, "no refresh request below the threshold");

    // Read one at a time until the senses reach the threshold
    for (int n = 0; n < 4 && watch_senses < watch_threshold; n++) begin
      void'(read_block(watch_die, watch_block, page));
      wait_jobs(200_000, "health_disturb at the threshold");
    end
    for (int wait_cycles = 0; watch_requests.size() == 0 && wait_cycles < 2000; wait_cycles++) begin
      @(posedge clk);
    end

    // Exactly one request, with the block's count of senses
    if (watch_requests.size() != 1) begin
      fail($sformatf(
           "health_disturb: %0d refresh requests after %0d senses, expected 1",
           watch_requests.size(),
           watch_senses
           ));
    end else begin
      r = watch_requests[0];
      note($sformatf(
           "health_disturb: request for die %0d block 0x%06x page type %0d, %s, count %0d, score %0d, %0d cycles after the sense that reached the threshold",
           r.die,
           r.block,
           r.page_type,
           r.reason.name(),
           r.count,
           r.score,
           watch_request_cycles[0] - watch_crossed
           ));
      if (int'(r.die) != watch_die || int'(r.block) != watch_block) begin
        fail($sformatf(
             "health_disturb: request for die %0d block 0x%06x, expected die %0d block 0x%06x",
             r.die,
             r.block,
             watch_die,
             watch_block
             ));
      end
      if (r.reason != ReasonReadDisturb) begin
        fail($sformatf("health_disturb: reason %s, expected READ_DISTURB", r.reason.name()));
      end
      if (int'(r.page_type) != page) begin
        fail($sformatf("health_disturb: page type %0d, expected %0d", r.page_type, page));
      end
      if (longint'(r.count) != watch_senses) begin
        fail($sformatf("health_disturb: count %0d, expected %0d senses", r.count, watch_senses));
      end
      if (r.score != 0) fail($sformatf("health_disturb: score %0d, expected 0", r.score));
      require(watch_request_cycles[0] > watch_crossed,
              "request after the sense that reached the threshold");
    end

    // Further reads of the requested block raise nothing more
    extra_reads = 4;
    for (int i = 0; i < extra_reads; i++) void'(read_block(watch_die, watch_block, page));
    wait_jobs(200_000, "health_disturb past the threshold");
    repeat (200) @(posedge clk);
    require(watch_requests.size() == 1, "no second request for a requested block");
    reg_expect(AddrStatRefreshRd, 32'd1, '1, "health_disturb STAT_REFRESH_RD");
    reg_expect(AddrStatRefreshRet, 32'd0, '1, "health_disturb STAT_REFRESH_RET");
    port_watch = 0;
    finish_health("health_disturb");
  endtask

  // The hard-decode rate with the monitor enabled and the refresh port held low throughout
  static task test_throughput_health();
    u_health.hold = 1;
    fork
      begin
        wait (!rst_n);
        wait (rst_n);
        wait_sweep("throughput_health");
        set_health(4, 40);
        reg_write(AddrHealthCtrl, 32'h1);
        note("throughput_health: monitor enabled, refresh port held");
      end
    join_none
    test_throughput();
    note($sformatf(
         "throughput_health: %0d requests queued, %0d kept pending, %0d lost, none taken",
         u_health.expected.size(),
         u_health.pending_count(),
         u_health.lost_sure
         ));
    require(u_health.requests_seen == 0, "refresh port held throughout");
    require(u_health.raised_total > 16, "requests raised while the port was held");
    finish_health("throughput_health");
  endtask

endclass
