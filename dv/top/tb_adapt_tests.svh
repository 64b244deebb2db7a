// LLR adaptation tests

class adapt_tests extends rec_tests;

  localparam logic [ApbAddrW-1:0] RegAdaptCtrl = 12'h180;
  localparam logic [ApbAddrW-1:0] RegAdaptStatus = 12'h184;
  localparam logic [ApbAddrW-1:0] RegAdaptMask = 12'h188;
  localparam logic [ApbAddrW-1:0] RegAdaptGroups = 12'h18C;
  localparam logic [ApbAddrW-1:0] RegAdaptWindow = 12'h190;
  localparam logic [ApbAddrW-1:0] RegAdaptMin = 12'h194;
  localparam logic [ApbAddrW-1:0] RegAdaptGain = 12'h198;
  localparam logic [ApbAddrW-1:0] RegAdaptBinAddr = 12'h1A0;
  localparam logic [ApbAddrW-1:0] RegAdaptBinData = 12'h1A4;
  localparam logic [ApbAddrW-1:0] RegStatAdaptFrames = 12'h390;
  localparam logic [ApbAddrW-1:0] RegStatAdaptDropped = 12'h394;
  localparam logic [ApbAddrW-1:0] RegStatAdaptUpdates = 12'h398;

  // Channel noise of the adaptation dies, as raw BER of a centred hard read
  localparam real AdaptBer = 0.010;
  localparam real QlcBer = 0.006;

  // Middle raw BER of the accuracy run
  localparam real MiddleBer = 0.0150;

  localparam longint unsigned QuietLimit = 400_000;

  static int seven_cur = 1;

  // Keys and table indices

  static function int key_of(int group, int page, int bucket, bit seven);
    return (group << 5) | (page << 3) | (bucket << 1) | int'(seven);
  endfunction

  static function int llr_index(int profile, int page, int bucket, bit seven, int i);
    return (profile << 8) | (page << 6) | (bucket << 4) | (int'(seven) << 3) | i;
  endfunction

  static function string name_of(int number);
    return number == 0 ? big_name : "z32";
  endfunction

  // Register helpers

  static task wait_adapt_sweep(input string what, input longint unsigned limit = 4000);
    logic [31:0] status;
    longint unsigned start;
    start = cycle;
    do begin
      reg_read(RegAdaptStatus, status);
      if (cycle - start > limit) begin
        fail($sformatf("%s: ADAPT_STATUS.SWEEP still 1 after %0d cycles", what, limit));
        return;
      end
    end while (status[0]);
  endtask

  static task configure_adapt(input logic [15:0] mask, input int window, input int min_count,
                              input int gain, input logic [31:0] groups = '0,
                              input bit decay_clear = 0, input bit enable = 1);
    reg_write(RegAdaptGroups, groups);
    reg_write(RegAdaptMask, {16'b0, mask});
    reg_write(RegAdaptWindow, 32'(window));
    reg_write(RegAdaptMin, 32'(min_count));
    reg_write(RegAdaptGain, 32'(gain));
    reg_write(RegAdaptCtrl, {29'b0, decay_clear, 1'b0, enable});
    note($sformatf(
         "adapt: mask 0x%04x groups 0x%08x window %0d min %0d gain 0x%02x decay %0d enable %0d",
         mask,
         groups,
         window,
         min_count,
         gain,
         decay_clear,
         enable
         ));
  endtask

  // Bring the block up for soft frames: a hard decoder that never corrects, so that every job
  // makes one hard read and one soft read, and dies at a fixed raw BER
  static task start_adapt(input int strobes = 7, input int spacing = 4, input real ber = AdaptBer);
    start_recovery();
    set_policy(2, 0, 0, 4, 0, -64, 63, strobes, spacing);
    reg_write(AddrHardCtrl, 32'h0);
    seven_cur = strobes == 7;
    ks_nand_vt_pkg::set_die_ber(DieSoft, PageSoft, ber);
    ks_nand_vt_pkg::set_die_ber(DieSoftB, PageSoft, ber);
    u_chan.latency_min = '{100, 200};
    u_chan.latency_max = '{300, 500};
    wait_adapt_sweep("start");
    note($sformatf("adapt: block up, S = %0d spacing %0d, dies %0d and %0d at raw BER %0.4f",
                   strobes, spacing, DieSoft, DieSoftB, ber));
  endtask

  static task set_strobes(input int strobes, input int spacing = 4);
    reg_write(AddrSoftRead, {20'b0, 4'(spacing), 5'b0, 3'(strobes)});
    seven_cur = strobes == 7;
  endtask

  // Frames

  static function desc_t soft_job(int number, int die = DieSoft, int page = PageSoft,
                                  bit push = 1);
    return submit_at(number, name_of(number), stim_range(1000), die, new_group(), page, push);
  endfunction

  static function bit frame_open();
    return u_adapt.frames_open() > 0;
  endfunction

  // Wait until the unit holds nothing and every update window has closed
  static task wait_quiet(input string what, input longint unsigned limit = QuietLimit);
    logic [31:0] status;
    longint unsigned start;
    start = cycle;
    while (!u_adapt.quiet()) begin
      repeat (64) @(posedge clk);
      if (cycle - start > limit) begin
        fail($sformatf("%s: adaptation model not quiet after %0d cycles (%0d frames open)", what,
                       limit, u_adapt.frames_open()));
        return;
      end
    end
    do begin
      reg_read(RegAdaptStatus, status);
      if (cycle - start > limit) begin
        fail($sformatf("%s: ADAPT_STATUS 0x%08x still busy after %0d cycles", what, status, limit
             ));
        return;
      end
    end while (status[1] || status[10:8] != 0 || status[0]);
  endtask

  // Run one job to its completion, then let any update it started settle
  static task run_one(input int number, input int die = DieSoft, input int page = PageSoft,
                      output desc_t d);
    longint unsigned updates_before;
    updates_before = u_adapt.update_count;
    d = soft_job(number, die, page);
    wait_tag(d);
    if (u_adapt.update_count != updates_before) wait_quiet("update");
  endtask

  // Bits a frame of a profile adds to its key
  static function longint unsigned frame_bits(int number);
    return longint'(get_profile(name_of(number)).k_bits());
  endfunction

  static function longint unsigned key_total(int key);
    return ks_ref_adapt_pkg::line_total(u_adapt.model.key_lines[key]);
  endfunction

  // Run frames one at a time until the next passed frame would start an update of the key
  static task fill_to_edge(input int number, input int key, input int window,
                           input int die = DieSoft, input int page = PageSoft);
    desc_t d;
    int guard;
    guard = 0;
    while (key_total(key) + frame_bits(number) < (64'd1 << window) && guard < 200) begin
      run_one(number, die, page, d);
      guard++;
    end
    note($sformatf("adapt: key 0x%02x holds %0d bits, the next frame reaches 2^%0d",
                   key, key_total(key), window));
  endtask

  // Run frames one at a time until the model counts a number of further updates
  static task run_until_updates(input int number, input int more, input int die = DieSoft,
                                input int page = PageSoft, input int most = 60);
    desc_t d;
    int n;
    longint unsigned target;
    n = 0;
    target = u_adapt.update_count + more;
    while (u_adapt.update_count < target && n < most) begin
      run_one(number, die, page, d);
      n++;
    end
    require(u_adapt.update_count >= target, $sformatf(
            "%0d updates in %0d frames, wanted %0d", u_adapt.update_count + more - target, n, more));
  endtask

  // Checks against the model

  static task check_bins(input int key, input string what);
    longint unsigned checked;
    checked = u_adapt.bin_reads_checked;
    reg_write(RegAdaptBinAddr, 32'(16 * key));
    for (int a = 0; a < 16; a++) begin
      logic [31:0] data;
      longint unsigned want;
      reg_read(RegAdaptBinData, data);
      want = u_adapt.model.bin_value(11'(16 * key + a));
      if (longint'(data) != want) begin
        fail($sformatf("%s: key 0x%02x %s of index %0d reads %0d, model %0d", what, key,
                       a % 2 ? "ones" : "bits", a / 2, data, want));
      end
    end
    require(u_adapt.bin_reads_checked == checked + 16, $sformatf(
            "%s: the bin reads of key 0x%02x were checked at the ports", what, key));
  endtask

  static task check_all_bins(input string what);
    longint unsigned checked;
    int nonzero;
    checked = u_adapt.bin_reads_checked;
    nonzero = 0;
    reg_write(RegAdaptBinAddr, 32'h0);
    for (int a = 0; a < 2048; a++) begin
      logic [31:0] data;
      reg_read(RegAdaptBinData, data);
      if (data != 0) nonzero++;
    end
    require(u_adapt.bin_reads_checked == checked + 2048, {what, ": every bin read checked"});
    note($sformatf("%s: all 128 keys read through ADAPT_BIN_DATA, %0d counts nonzero", what,
                   nonzero));
  endtask

  // Read one LLR set back through LLR_DATA and compare it with the model's table
  static task check_set(input int profile, input int page, input int bucket, input bit seven,
                        input string what, output int values[8]);
    string text;
    text = "";
    for (int i = 0; i < 8; i++) begin
      logic [31:0] data;
      int want;
      int other;
      bit either;
      int index;
      index = llr_index(profile, page, bucket, seven, i);
      reg_write(AddrLlrAddr, 32'(index));
      reg_read(AddrLlrData, data);
      values[i] = int'(signed'(data[4:0]));
      want = u_adapt.llr_expected(index, either, other);
      if (values[i] != want && !(either && values[i] == other)) begin
        fail($sformatf("%s: LLR entry 0x%03x (profile %0d page %0d bucket %0d S %0d index %0d) reads %0d, model %0d%s",
                       what, index, profile, page, bucket, seven ? 7 : 3, i, values[i], want,
                       either ? $sformatf(" or %0d", other) : ""));
      end
      if (data[4:0] == 5'h10) fail($sformatf("%s: LLR entry 0x%03x reads -16", what, index));
      text = {text, $sformatf(" %3d", values[i])};
    end
    note($sformatf("%s: profile %0d page %0d bucket %0d S %0d set:%s", what, profile, page, bucket,
                   seven ? 7 : 3, text));
  endtask

  static task check_adapt_stats(input string what);
    reg_expect(RegStatAdaptFrames, 32'(u_adapt.frames_stat()), '1, {what, " STAT_ADAPT_FRAMES"});
    reg_expect(RegStatAdaptDropped, 32'(u_adapt.dropped_stat()), '1, {what,
                                                                        " STAT_ADAPT_DROPPED"});
    reg_expect(RegStatAdaptUpdates, 32'(u_adapt.updates_stat()), '1, {what,
                                                                        " STAT_ADAPT_UPDATES"});
    note($sformatf("%s: %0d frames added, %0d dropped, %0d updates", what, u_adapt.frames_stat(),
                   u_adapt.dropped_stat(), u_adapt.updates_stat()));
  endtask

  static task check_adapt_status(input string what);
    reg_expect(RegAdaptStatus, {9'b0, 7'(u_adapt.model.last_key), 16'h0}, '1, {
               what, " ADAPT_STATUS"});
  endtask

  static task finish_adapt(input string what);
    wait_jobs(QuietLimit, what);
    wait_quiet(what);
    check_adapt_stats(what);
    check_adapt_status(what);
    u_adapt.summary();
    require(u_adapt.unsure == 0, "the adaptation model was sure of every outcome");
    check_idle(what);
  endtask

  // Tests

  // Frames of one key up to two updates, with the whole table and every bin checked
  static task test_adapt_basic();
    int key;
    int loaded[8];
    int after[8];
    int other[8];
    start_adapt();
    key = key_of(0, PageSoft, 0, 1);
    check_set(1, PageSoft, 0, 1, "adapt_basic loaded", loaded);
    configure_adapt(16'h0002, 12, 32, 8'h2A);
    run_until_updates(1, 2);
    wait_quiet("adapt_basic");
    check_bins(key, "adapt_basic");
    check_all_bins("adapt_basic");
    check_set(1, PageSoft, 0, 1, "adapt_basic adapted", after);
    require(after != loaded, "the update changed the set of profile 1");

    // Sets of other keys and of a profile outside the mask keep their values
    check_set(1, PageSoft, 0, 0, "adapt_basic three strobes", other);
    check_set(1, PageRetry, 0, 1, "adapt_basic page 0", other);
    check_set(0, PageSoft, 0, 1, "adapt_basic profile 0", other);
    require(other == '{15, 10, 6, 2, -2, -6, -10, -15}, "profile 0 keeps its loaded set");
    require(u_adapt.model.frames_added >= 7, "frames added to the bins");
    finish_adapt("adapt_basic");
  endtask

  // A gain that drives indices to both limits, on a seven- and a three-strobe key
  static task test_adapt_clip();
    int values[8];
    int key7;
    int key3;
    bit high;
    bit low;
    start_adapt();
    key7 = key_of(0, PageSoft, 0, 1);
    key3 = key_of(0, PageSoft, 0, 0);
    configure_adapt(16'h0002, 12, 1, 8'hFF);
    run_until_updates(1, 1);
    wait_quiet("adapt_clip seven");
    check_bins(key7, "adapt_clip seven");
    check_set(1, PageSoft, 0, 1, "adapt_clip seven", values);
    high = 0;
    low = 0;
    foreach (values[i]) begin
      if (values[i] == 15) high = 1;
      if (values[i] == -15) low = 1;
    end
    require(high && low, "the seven-strobe set reaches +15 and -15");

    // Three strobes: indices 4 to 7 hold values that no update may touch
    set_strobes(3);
    reg_write(AddrLlrAddr, 32'(llr_index(1, PageSoft, 0, 0, 4)));
    for (int i = 4; i < 8; i++) reg_write(AddrLlrData, 32'(i - 10) & 32'h1F);
    run_until_updates(1, 1);
    wait_quiet("adapt_clip three");
    check_bins(key3, "adapt_clip three");
    check_set(1, PageSoft, 0, 0, "adapt_clip three", values);
    require(values[4] == -6 && values[5] == -5 && values[6] == -4 && values[7] == -3,
            "entries 4 to 7 of the three-strobe set keep their values");
    high = 0;
    low = 0;
    for (int i = 0; i < 4; i++) begin
      if (values[i] == 15) high = 1;
      if (values[i] == -15) low = 1;
    end
    require(high && low, "the three-strobe set reaches +15 and -15");
    note($sformatf("adapt_clip: %0d values clipped high and %0d low in the model",
                   u_adapt.model.hit_clip_high, u_adapt.model.hit_clip_low));
    set_strobes(7);
    finish_adapt("adapt_clip");
  endtask

  // Hold a frame's write responses, then release them and wait for its update to run
  static task start_held_update(input int number, input string what, output desc_t d,
                                output bit running);
    logic [31:0] status;
    longint unsigned start;
    u_mem.hold_b = 1;
    d = soft_job(number);
    start = cycle;
    while (!u_adapt.payload_written(int'(d.tag))) begin
      @(posedge clk);
      if (jobs[int'(d.tag)].completed || cycle - start > 200_000) begin
        fail($sformatf("%s: the payload of tag 0x%04x was not written", what, d.tag));
        u_mem.hold_b = 0;
        running = 0;
        return;
      end
    end
    u_mem.hold_b = 0;
    running = 0;
    start = cycle;
    do begin
      reg_read(RegAdaptStatus, status);
      running = status[1];
    end while (!running && cycle - start < 300);
    note($sformatf("%s: update %s %0d cycles after the responses were released", what,
                   running ? "seen running" : "not seen running", cycle - start));
  endtask

  // A mask bit cleared while an update runs, then the profile's set loaded by software
  static task test_adapt_mask();
    int key;
    int soft_values[8] = '{9, 7, 5, 3, -3, -5, -7, -9};
    int values[8];
    int adapted[8];
    desc_t d;
    bit running;
    longint unsigned cleared_at;
    start_adapt();
    load_profile(14, get_profile("z32"));
    default_llr(14);
    key = key_of(0, PageSoft, 0, 1);
    configure_adapt(16'h4002, 12, 16, 8'h2A);
    fill_to_edge(1, key, 12);
    start_held_update(1, "adapt_mask", d, running);
    require(running, "the mask bit is cleared while the update runs");

    // Profile 14 is the last of the group to be written, well after the update starts
    reg_write(RegAdaptMask, 32'h0002);
    cleared_at = cycle;
    reg_write(AddrLlrAddr, 32'(llr_index(14, PageSoft, 0, 1, 0)));
    foreach (soft_values[i]) reg_write(AddrLlrData, 32'(soft_values[i]) & 32'h1F);
    note($sformatf("adapt_mask: mask bit 14 cleared at cycle %0d, profile 14 loaded by cycle %0d",
                   cleared_at, cycle));
    wait_tag(d);
    wait_quiet("adapt_mask");
    check_set(14, PageSoft, 0, 1, "adapt_mask profile 14", values);
    require(values == soft_values, "the software values of profile 14 stand");
    check_set(1, PageSoft, 0, 1, "adapt_mask profile 1", adapted);
    require(u_adapt.model.updates == 1, "one update");

    // The next update leaves profile 14 alone
    run_until_updates(1, 1);
    wait_quiet("adapt_mask second update");
    check_set(14, PageSoft, 0, 1, "adapt_mask profile 14 after a second update", values);
    require(values == soft_values, "profile 14 keeps the software values");
    finish_adapt("adapt_mask");
  endtask

  // Wait until a frame's payload has been taken, its verdict held by the write responses
  static task wait_payload(input desc_t d, input string what);
    longint unsigned start;
    start = cycle;
    while (!u_adapt.payload_written(int'(d.tag))) begin
      @(posedge clk);
      if (jobs[int'(d.tag)].completed || cycle - start > 200_000) begin
        fail($sformatf("%s: no payload of tag 0x%04x", what, d.tag));
        return;
      end
    end
  endtask

  // Clear and disable with frames waiting for their verdicts, then frames that fail theirs
  static task test_adapt_drop();
    int key;
    desc_t held[$];
    desc_t fifth;
    desc_t d;
    longint unsigned dropped;
    longint unsigned start;
    ref_cw_set wrong;
    ref_cw_set good;
    int unsigned index[$];
    ref_word_t plane[];
    ref_word_t cw[];
    start_adapt();
    key = key_of(0, PageSoft, 0, 1);
    configure_adapt(16'h0002, 22, 1, 8'h2A);

    // Four frames wait for their verdicts and a fifth for a queue entry
    note("adapt_drop: clear with four frames waiting for verdicts and one for an entry");
    u_mem.hold_b = 1;
    for (int i = 0; i < 4; i++) begin
      d = soft_job(1);
      wait_payload(d, "adapt_drop");
      held.push_back(d);
    end
    reg_expect(RegAdaptStatus, 32'h0000_0400, 32'h0000_0703, "ADAPT_STATUS with four held");

    // The four held jobs take every recovery place of their die, so the fifth reads another
    fifth = soft_job(1, DieSoftB);
    start = cycle;
    while (!u_adapt.read_done(int'(fifth.tag))) begin
      @(posedge clk);
      if (cycle - start > 200_000) break;
    end
    repeat (6000) @(posedge clk);
    require(u_adapt.payload_held(int'(fifth.tag)),
            "the fifth frame's payload waits for a queue entry");
    reg_write(RegAdaptCtrl, 32'h3);
    start = cycle;
    while (u_adapt.payload_held(int'(fifth.tag)) && cycle - start < 5000) @(posedge clk);
    require(cycle - start < 5000, "the fifth frame's payload leaves after the clear");
    repeat (200) @(posedge clk);
    reg_expect(RegStatAdaptDropped, 32'h5, '1, "STAT_ADAPT_DROPPED after the clear");
    u_mem.hold_b = 0;
    wait_jobs(QuietLimit, "adapt_drop clear");
    wait_quiet("adapt_drop clear");
    check_bins(key, "adapt_drop after the clear");
    check_adapt_stats("adapt_drop after the clear");
    require(u_adapt.model.frames_added == 0 && u_adapt.model.frames_dropped == 5,
            "five frames dropped by the clear and none added");

    // Two frames are added, then a disable drops three waiting ones and keeps the bins
    note("adapt_drop: disable with three frames waiting for verdicts");
    for (int i = 0; i < 2; i++) run_one(1, DieSoft, PageSoft, d);
    wait_quiet("adapt_drop adds");
    held.delete();
    u_mem.hold_b = 1;
    for (int i = 0; i < 3; i++) begin
      d = soft_job(1);
      wait_payload(d, "adapt_drop");
      held.push_back(d);
    end
    reg_write(RegAdaptCtrl, 32'h0);
    u_mem.hold_b = 0;
    wait_jobs(QuietLimit, "adapt_drop disable");
    wait_quiet("adapt_drop disable");
    check_bins(key, "adapt_drop after the disable");
    check_adapt_stats("adapt_drop after the disable");
    require(u_adapt.model.frames_added == 2 && u_adapt.model.frames_dropped == 8,
            "two frames added, three more dropped by the disable");

    // Frames whose verdict fails or that do not converge
    note("adapt_drop: a CRC failure, a write error and a frame that does not converge");
    reg_write(RegAdaptCtrl, 32'h1);
    dropped = u_adapt.model.frames_dropped;
    wrong = ref_load_cw({cases_dir, "/z32_wrong.cw"});
    ref_load_index({cases_dir, "/z32_wrong.idx"}, index);
    good = get_codewords("z32");
    wrong.get(0, plane);
    good.get(index[0], cw);
    void'(submit_forced(1, "z32", plane, cw));
    d = soft_job(1);
    u_mem.add_error_range(d.dest, d.dest + 32);
    begin
      beat_t garbage[$];
      ref_word_t noise[];
      stripe_tests::garbage_plane(get_profile("z32"), garbage);
      noise = new[garbage.size()];
      foreach (garbage[b]) noise[b] = garbage[b];
      good.get(3, cw);
      void'(submit_forced(1, "z32", noise, cw));
    end
    wait_jobs(QuietLimit, "adapt_drop failures");
    u_mem.clear_errors();
    wait_quiet("adapt_drop failures");
    require(count_where(first_tag() - 3, first_tag(), StatusOk) == 0, "none of the three ends OK");
    require(u_adapt.model.frames_dropped == dropped + 3, $sformatf(
            "three more frames dropped, model counts %0d", u_adapt.model.frames_dropped - dropped));

    // Later frames pair with their own verdicts
    for (int i = 0; i < 3; i++) run_one(1, DieSoft, PageSoft, d);
    wait_quiet("adapt_drop later frames");
    check_bins(key, "adapt_drop at the end");
    finish_adapt("adapt_drop");
  endtask

  // Reset in mid-update, with register accesses in the first cycle after it
  static task test_adapt_reset();
    int key;
    int values[8];
    desc_t d;
    bit running;
    start_adapt();
    key = key_of(0, PageSoft, 0, 1);
    configure_adapt(16'h0002, 12, 16, 8'h2A);
    fill_to_edge(1, key, 12);
    start_held_update(1, "adapt_reset", d, running);
    require(running, "reset comes while the update runs");
    @(negedge clk);
    rst_n = 0;
    repeat (3) @(negedge clk);
    u_apb.idle_max = 0;
    begin
      apb_cmd_t cmd;
      int unsigned first;
      longint unsigned released;
      cmd.write = 0;
      cmd.addr = RegAdaptStatus;
      cmd.data = '0;
      first = apb_issued++;
      apb_queue.push_back(cmd);
      cmd.addr = RegAdaptBinData;
      apb_issued++;
      apb_queue.push_back(cmd);
      @(negedge clk);
      rst_n = 1;
      released = cycle;
      wait (apb_done > first);
      if (apb_slverr || apb_rdata !== 32'h1) begin
        fail($sformatf("adapt_reset: first access read ADAPT_STATUS 0x%08x (slverr %0d)",
                       apb_rdata, apb_slverr));
      end
      wait (apb_done > first + 1);
      if (apb_slverr || apb_rdata !== 32'h0) begin
        fail($sformatf("adapt_reset: ADAPT_BIN_DATA after reset read 0x%08x (slverr %0d)",
                       apb_rdata, apb_slverr));
      end
      note($sformatf("adapt_reset: bin read after reset answered %0d cycles after rst_ni rose",
                     cycle - released));
      require(cycle - released >= 2 + 128, "the bin read waits for the sweep after reset");
    end
    u_apb.idle_max = 3;
    reg_expect(RegAdaptCtrl, 32'h0, '1, "ADAPT_CTRL after reset");
    reg_expect(RegAdaptStatus, 32'h0, '1, "ADAPT_STATUS after the sweep");
    reg_expect(RegAdaptMask, 32'h0, '1, "ADAPT_MASK after reset");
    reg_expect(RegAdaptGroups, 32'h0, '1, "ADAPT_GROUPS after reset");
    reg_expect(RegAdaptWindow, 32'h10, '1, "ADAPT_WINDOW after reset");
    reg_expect(RegAdaptMin, 32'h100, '1, "ADAPT_MIN after reset");
    reg_expect(RegAdaptGain, 32'h20, '1, "ADAPT_GAIN after reset");
    reg_expect(RegAdaptBinAddr, 32'h1, '1, "ADAPT_BIN_ADDR after one bin read");
    check_adapt_stats("adapt_reset after reset");
    check_bins(key, "adapt_reset after reset");
    check_set(1, PageSoft, 0, 1, "adapt_reset after reset", values);
    require(values == '{0, 0, 0, 0, 0, 0, 0, 0}, "the LLR table is cleared by reset");

    // Adaptation runs again after the reset
    load_profile(0, get_profile(big_name));
    load_profile(1, get_profile("z32"));
    set_policy(2, 0, 0, 4, 0, -64, 63, 7, 4);
    reg_write(AddrHardCtrl, 32'h0);
    default_llr(1);
    configure_adapt(16'h0002, 12, 16, 8'h2A);
    run_until_updates(1, 1);
    wait_quiet("adapt_reset again");
    check_bins(key, "adapt_reset again");
    check_set(1, PageSoft, 0, 1, "adapt_reset adapted after reset", values);
    finish_adapt("adapt_reset");
  endtask

  // Two profiles in two media groups, on a TLC and a QLC die
  static task test_adapt_groups();
    int qlc;
    int key_tlc;
    int key_qlc;
    int tlc_set[8];
    int qlc_set[8];
    int other[8];
    desc_t d;
    int n;
    start_adapt();
    qlc = int'(NumDies) / 2 + 3;
    ks_nand_vt_pkg::die_media[qlc] = ks_nand_vt_pkg::MediaQlc;
    ks_nand_vt_pkg::set_die_ber(qlc, PageSoft, QlcBer);
    load_profile(2, get_profile("z32"));
    default_llr(2);
    key_tlc = key_of(1, PageSoft, 0, 1);
    key_qlc = key_of(2, PageSoft, 0, 1);
    configure_adapt(16'h0006, 12, 16, 8'h2A, (2 << 4) | (1 << 2));
    n = 0;
    while ((key_total(key_tlc) == 0 || u_adapt.update_keys.size() < 4) && n < 80) begin
      run_one(1, DieSoft, PageSoft, d);
      run_one(2, qlc, PageSoft, d);
      n += 2;
    end
    wait_quiet("adapt_groups");
    begin
      bit seen_tlc;
      bit seen_qlc;
      seen_tlc = 0;
      seen_qlc = 0;
      foreach (u_adapt.update_keys[i]) begin
        if (u_adapt.update_keys[i] == key_tlc) seen_tlc = 1;
        if (u_adapt.update_keys[i] == key_qlc) seen_qlc = 1;
        if (u_adapt.update_keys[i] != key_tlc && u_adapt.update_keys[i] != key_qlc) begin
          fail($sformatf("adapt_groups: update of key 0x%02x", u_adapt.update_keys[i]));
        end
      end
      require(seen_tlc && seen_qlc, "both keys updated");
    end
    check_bins(key_tlc, "adapt_groups TLC");
    check_bins(key_qlc, "adapt_groups QLC");
    check_bins(key_of(0, PageSoft, 0, 1), "adapt_groups group 0");
    check_set(1, PageSoft, 0, 1, "adapt_groups TLC profile", tlc_set);
    check_set(2, PageSoft, 0, 1, "adapt_groups QLC profile", qlc_set);
    check_set(0, PageSoft, 0, 1, "adapt_groups profile in group 0", other);
    require(other == '{15, 10, 6, 2, -2, -6, -10, -15}, "group 0 keeps its loaded set");
    if (tlc_set == qlc_set) note("adapt_groups: the two media adapted to the same set");
    finish_adapt("adapt_groups");
  endtask

  // Random soft traffic of two keys while updates run
  static task test_adapt_race();
    int values[8];
    int jobs_left;
    start_adapt();
    configure_adapt(16'h0002, 12, 16, 8'h2A);
    u_chan.latency_min = '{100, 100};
    u_chan.latency_max = '{900, 1200};
    for (int i = 0; i < 80; i++) begin
      int page;
      page = $urandom_range(3) == 0 ? PageRetry : PageSoft;
      void'(soft_job(1, i % 2 ? DieSoft : DieSoftB, page));
      repeat ($urandom_range(1500)) @(posedge clk);
    end
    wait_jobs(QuietLimit * 4, "adapt_race");
    wait_quiet("adapt_race");
    note($sformatf("adapt_race: %0d updates, %0d soft reads requested inside an update window",
                   u_adapt.update_count, u_adapt.window_frames));
    require(u_adapt.update_count >= 4, "updates while traffic runs");
    require(u_adapt.window_frames >= 3, "soft frames inside update windows");
    check_bins(key_of(0, PageSoft, 0, 1), "adapt_race page 1");
    check_bins(key_of(0, PageRetry, 0, 1), "adapt_race page 0");
    check_set(1, PageSoft, 0, 1, "adapt_race page 1", values);
    check_set(1, PageRetry, 0, 1, "adapt_race page 0", values);
    finish_adapt("adapt_race");
  endtask

  // Hard-decode rate with the unit counting every profile's soft frames, at
  // the largest window so that no update changes a set during the run
  static task test_throughput_adapt();
    fork
      begin
        wait (!rst_n);
        wait (rst_n);
        wait_adapt_sweep("throughput_adapt");
        configure_adapt(16'hFFFF, 22, 256, 8'h20);
        note("throughput_adapt: adaptation enabled for every profile");
      end
    join_none
    test_throughput();
    require(u_adapt.updates_stat() == 0, "no update at the largest window");
    finish_adapt("throughput_adapt");
  endtask

endclass
