// LLR adaptation under random settings, resets and window edges

class adapt_more_tests extends adapt_flow_tests;

  // Random test: rounds of soft traffic, each followed by a full check in a quiet block
  localparam int RandomRounds = 5;
  localparam int RandomFrames = 30;

  // A soft read requested after a clear ends after the clear's sweep
  localparam int RandomLatencyMin = 500;

  // Cycles an action waits for a moment at which the ports decide its outcome
  localparam longint unsigned ActionWait = 40_000;

  // Frames of dense_z32 add 256 bits, so that 16 of them make exactly 2^12
  localparam int DenseProfile = 2;
  localparam int DenseBits = 256;

  // Raw BER at which the middle soft indices of a key are rare
  localparam real QuietBer = 0.002;

  localparam int MinLargest = 20'hFFFFF;

  static int actions_done[string];
  static int actions_busy[string];
  static int actions_skipped[string];
  static bit traffic_done;

  // Stop new flash data and write responses for a moment, so that no read ends and no verdict
  // comes while a register write lands
  static task freeze(output int beat_percent);
    beat_percent = u_chan.beat_valid_percent;
    u_chan.beat_valid_percent = 0;
    u_mem.hold_b = 1;
    repeat (6) @(posedge clk);
  endtask

  static task thaw(input int beat_percent);
    repeat (2) @(posedge clk);
    u_chan.beat_valid_percent = beat_percent;
    u_mem.hold_b = 0;
  endtask

  // Whether the ports decide the outcome of an action now
  static function bit action_decided(string kind, logic [15:0] new_mask);
    longint unsigned at;
    at = cycle;
    if (fd_tvalid || bvalid) return 0;
    if (!u_adapt.verdicts_decided(at)) return 0;
    case (kind)
      "clear":
      return u_adapt.dispatch_decided(at) && !u_adapt.update_open(at) &&
          u_adapt.sweep_at(at) == 0 && !u_adapt.read_open();
      "enable": return u_adapt.dispatch_decided(at);
      "reset_clear": return u_adapt.dispatch_decided(at) && u_adapt.sweep_at(at) == 0;
      "decay": return !u_adapt.update_open(at);
      "mask": begin
        for (int p = 0; p < 16; p++) begin
          if (new_mask[p] == u_adapt.cfg.mask[p]) continue;
          if (!u_adapt.dispatch_decided(at, p)) return 0;
          if (u_adapt.update_open(at, int'(u_adapt.cfg.group[p]))) return 0;
        end
        return 1;
      end
      default: return 1;
    endcase
  endfunction

  // Wait for a decided moment, then make one register write of an action
  static task gated_write(input string kind, input logic [ApbAddrW-1:0] addr,
                          input logic [31:0] data, output bit done,
                          input logic [15:0] new_mask = '0);
    longint unsigned start;
    int beat_percent;
    bit busy;
    start = cycle;
    done  = 0;
    while (cycle - start < ActionWait) begin
      if (action_decided(kind, new_mask)) begin
        freeze(beat_percent);
        if (action_decided(kind, new_mask)) begin
          busy = u_adapt.frames_open() > 0;
          reg_write(addr, data);
          thaw(beat_percent);
          actions_done[kind]++;
          if (busy) actions_busy[kind]++;
          done = 1;
          return;
        end
        thaw(beat_percent);
      end
      repeat (8) @(posedge clk);
    end
    actions_skipped[kind]++;
  endtask

  static function logic [31:0] ctrl_word(bit enable, bit clear, bit decay);
    return {29'b0, decay, clear, enable};
  endfunction

  // Read one key's bins, or one LLR set, and leave the check to the model at the ports
  static task peek_bins(input int key);
    logic [31:0] data;
    reg_write(RegAdaptBinAddr, 32'(16 * key));
    repeat (16) reg_read(RegAdaptBinData, data);
  endtask

  static task peek_set(input int profile, input int page);
    logic [31:0] data;
    for (int i = 0; i < 8; i++) begin
      reg_write(AddrLlrAddr, 32'(llr_index(profile, page, 0, 1, i)));
      reg_read(AddrLlrData, data);
    end
  endtask

  // One random action on the adaptation registers
  static task random_action();
    int pick;
    bit enable;
    bit decay;
    bit done;
    enable = u_adapt.cfg.enable;
    decay  = u_adapt.cfg.decay_clear;
    pick   = $urandom_range(99);
    if (!enable) pick = 10;
    if (pick < 7) begin
      gated_write("clear", RegAdaptCtrl, ctrl_word(enable, 1, decay), done);
      if (done) wait_adapt_sweep("adapt_random clear");
    end else if (pick < 13) begin
      gated_write("enable", RegAdaptCtrl, ctrl_word(!enable, 0, decay), done);
    end else if (pick < 20) begin
      gated_write("decay", RegAdaptCtrl, ctrl_word(enable, 0, !decay), done);
    end else if (pick < 27) begin
      gated_write("window", RegAdaptWindow, 32'($urandom_range(13, 12)), done);
    end else if (pick < 37) begin
      gated_write("gain", RegAdaptGain, 32'($urandom_range(255, 4)), done);
    end else if (pick < 45) begin
      gated_write("min", RegAdaptMin, 32'($urandom_range(400)), done);
    end else if (pick < 57) begin
      logic [15:0] mask;
      mask = $urandom_range(1) ? 16'h0006 : 16'(2 * $urandom_range(2, 1));
      if (mask == u_adapt.cfg.mask) mask = mask ^ 16'h0002;
      gated_write("mask", RegAdaptMask, {16'b0, mask}, done, mask);
    end else if (pick < 80) begin
      peek_bins(key_of(0, $urandom_range(1) ? PageSoft : PageRetry, 0, 1));
      actions_done["bins"]++;
    end else if (pick < 92) begin
      peek_set(1 + $urandom_range(1), $urandom_range(1) ? PageSoft : PageRetry);
      actions_done["set"]++;
    end else begin
      logic [31:0] status;
      reg_read(RegAdaptStatus, status);
      actions_done["status"]++;
    end
  endtask

  // Every bin, the adapted sets, the counters and the status against the model
  static task check_round(input string what);
    int values[8];
    wait_jobs(QuietLimit, what);
    wait_quiet(what);
    check_adapt_stats(what);
    check_adapt_status(what);
    check_all_bins(what);
    for (int p = 1; p <= 2; p++) begin
      check_set(p, PageSoft, 0, 1, $sformatf("%s profile %0d page %0d", what, p, PageSoft), values);
      check_set(p, PageRetry, 0, 1, $sformatf("%s profile %0d page %0d", what, p, PageRetry),
                values);
    end
  endtask

  static function string action_text();
    string text;
    text = "";
    foreach (actions_done[kind]) begin
      text = {
        text,
        $sformatf(
            " %s %0d (%0d with frames open, %0d skipped)",
            kind,
            actions_done[kind],
            actions_busy.exists(kind) ? actions_busy[kind] : 0,
            actions_skipped.exists(kind) ? actions_skipped[kind] : 0
        )
      };
    end
    foreach (actions_skipped[kind]) begin
      if (!actions_done.exists(kind)) text = {text, $sformatf(" %s skipped %0d", kind,
                                                               actions_skipped[kind])};
    end
    return text;
  endfunction

  // Random soft traffic of two profiles and two page types, with random clears, disables,
  // decay, window, gain, minimum and mask writes at moments that the ports decide
  static task test_adapt_random();
    int other[8];
    start_adapt();
    load_profile(2, get_profile("z32"));
    default_llr(2);
    u_chan.latency_min = '{RandomLatencyMin, RandomLatencyMin};
    u_chan.latency_max = '{1500, 2000};
    configure_adapt(16'h0006, 12, 16, 8'h2A);
    for (int round = 0; round < RandomRounds; round++) begin
      traffic_done = 0;
      fork
        begin
          for (int i = 0; i < RandomFrames; i++) begin
            int page;
            page = $urandom_range(3) == 0 ? PageRetry : PageSoft;
            void'(soft_job(1 + $urandom_range(1), $urandom_range(1) ? DieSoft : DieSoftB, page));
            repeat ($urandom_range(4000, 300)) @(posedge clk);
          end
          traffic_done = 1;
        end
        begin
          while (!traffic_done) begin
            repeat ($urandom_range(4000, 500)) @(posedge clk);
            random_action();
          end
        end
      join
      check_round($sformatf("adapt_random round %0d", round));
      note($sformatf("adapt_random round %0d: %0d updates so far, actions:%s", round,
                     u_adapt.update_count, action_text()));
    end
    $display("adapt_random: %0d frames added, %0d dropped, %0d updates, actions:%s",
             u_adapt.model.frames_added, u_adapt.model.frames_dropped, u_adapt.update_count,
             action_text());
    require(u_adapt.update_count >= 4, "updates during the random run");
    require(u_adapt.model.frames_added >= 20, "frames added during the random run");
    require(u_adapt.model.frames_dropped >= 1, "frames dropped during the random run");
    note($sformatf("adapt_random: %0d soft reads requested inside an update window",
                   u_adapt.window_frames));
    require(u_adapt.window_frames >= 1, "soft reads inside an update window");
    require(actions_busy.exists("clear") && actions_busy.exists("enable") &&
            actions_busy.exists("mask") && actions_busy.exists("decay") &&
            actions_busy.exists("window") && actions_busy.exists("gain"),
            "clears, disables, mask, decay, window and gain writes with frames open");
    check_set(0, PageSoft, 0, 1, "adapt_random profile 0", other);
    require(other == '{15, 10, 6, 2, -2, -6, -10, -15}, "profile 0 keeps its loaded set");
    finish_adapt("adapt_random");
  endtask

  // Reset with an ADAPT_STATUS read and an ADAPT_BIN_DATA read presented in the first cycle after
  // it, then check every adaptation register at its reset value
  static task reset_with_access(input string what);
    apb_cmd_t cmd;
    int unsigned first;
    longint unsigned released;
    @(negedge clk);
    rst_n = 0;
    repeat (3) @(negedge clk);
    u_apb.idle_max = 0;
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
      fail($sformatf("%s: first access read ADAPT_STATUS 0x%08x (slverr %0d)", what, apb_rdata,
                     apb_slverr));
    end
    wait (apb_done > first + 1);
    if (apb_slverr || apb_rdata !== 32'h0) begin
      fail($sformatf("%s: ADAPT_BIN_DATA after reset read 0x%08x (slverr %0d)", what, apb_rdata,
                     apb_slverr));
    end
    require(cycle - released >= 2 + 128, {what, ": the bin read waits for the sweep after reset"});
    u_apb.idle_max = 3;
    reg_expect(RegAdaptCtrl, 32'h0, '1, {what, " ADAPT_CTRL"});
    reg_expect(RegAdaptStatus, 32'h0, '1, {what, " ADAPT_STATUS after the sweep"});
    reg_expect(RegAdaptMask, 32'h0, '1, {what, " ADAPT_MASK"});
    reg_expect(RegAdaptGroups, 32'h0, '1, {what, " ADAPT_GROUPS"});
    reg_expect(RegAdaptWindow, 32'h10, '1, {what, " ADAPT_WINDOW"});
    reg_expect(RegAdaptMin, 32'h100, '1, {what, " ADAPT_MIN"});
    reg_expect(RegAdaptGain, 32'h20, '1, {what, " ADAPT_GAIN"});
    reg_expect(RegAdaptBinAddr, 32'h1, '1, {what, " ADAPT_BIN_ADDR after one bin read"});
    check_adapt_stats({what, " after reset"});
    check_all_bins({what, " after reset"});
    note($sformatf("%s: registers, counters and bins at their reset values", what));
  endtask

  // Adapt from scratch after a reset, to a set worked out from the bins read before the frame
  // that updates
  static task fresh_adaptation(input string what);
    int key;
    int loaded[8];
    int want[8];
    int values[8];
    load_profile(0, get_profile(big_name));
    load_profile(1, get_profile("z32"));
    set_policy(2, 0, 0, 4, 0, -64, 63, 7, 4);
    reg_write(AddrHardCtrl, 32'h0);
    default_llr(1);
    key = key_of(0, PageSoft, 0, 1);
    check_exact_set(1, PageSoft, 1, {what, " loaded"}, loaded);
    configure_adapt(16'h0002, 12, 16, ConvergeGain);
    frames_to_update(key, 1, loaded, {what, " fresh"}, want);
    check_bins(key, {what, " fresh"});
    check_exact_set(1, PageSoft, 1, {what, " adapted"}, values);
    require(values == want, {what, ": the adapted set equals the update rule on the bins read"});
    require(values != loaded, {what, ": the update changed the set"});
    check_adapt_stats({what, " fresh"});
  endtask

  // Soft traffic that stops submitting when told to
  static bit stop_traffic;

  static task start_traffic(input int gap_most);
    stop_traffic = 0;
    fork
      begin
        for (int i = 0; i < 60 && !stop_traffic; i++) begin
          void'(soft_job(1, i % 2 ? DieSoft : DieSoftB, $urandom_range(3) == 0 ? PageRetry :
                         PageSoft));
          repeat ($urandom_range(gap_most, 100)) @(posedge clk);
        end
      end
    join_none
  endtask

  // Reset in mid-traffic twice, first while an update runs and then while a clear sweeps
  static task test_adapt_reset_traffic();
    logic [31:0] status;
    longint unsigned start;
    bit seen;
    int beat_percent;
    start_adapt();
    configure_adapt(16'h0002, 12, 16, 8'h2A);

    // Reset while an update writes the sets of the 16 profiles of group 0
    note("adapt_reset_traffic: soft traffic until an update is seen running");
    start_traffic(900);
    start = cycle;
    seen = 0;
    while (!seen && cycle - start < 600_000) begin
      reg_read(RegAdaptStatus, status);
      seen = status[1] && u_desc.queued() == 0 && u_adapt.frames_open() > 1;
    end
    stop_traffic = 1;
    require(seen, "an update runs with frames open before the first reset");
    note($sformatf("adapt_reset_traffic: reset with the update running, %0d soft frames open, %0d reads in flight",
                   u_adapt.frames_open(), u_chan.in_flight()));
    reset_with_access("adapt_reset_traffic update");
    wait_jobs(QuietLimit, "adapt_reset_traffic after the first reset");
    fresh_adaptation("adapt_reset_traffic update");

    // Reset while a clear sweeps the bins, with frames counted and open
    note("adapt_reset_traffic: soft traffic, then a clear and a reset during its sweep");
    start_traffic(1500);
    start = cycle;
    seen = 0;
    while (!seen && cycle - start < 600_000) begin
      repeat (16) @(posedge clk);
      if (u_adapt.frames_open() == 0 || u_adapt.model.frames_added == 0 || u_desc.queued() != 0)
        continue;
      if (!action_decided("reset_clear", '0)) continue;
      freeze(beat_percent);
      if (action_decided("reset_clear", '0) && u_desc.queued() == 0) begin
        stop_traffic = 1;
        reg_write(RegAdaptCtrl, ctrl_word(1, 1, 0));
        reg_read(RegAdaptStatus, status);
        seen = status[0];
      end
      thaw(beat_percent);
    end
    stop_traffic = 1;
    require(seen, "SWEEP reads 1 after a clear with frames open");
    note($sformatf("adapt_reset_traffic: reset during the sweep, %0d soft frames open, %0d reads in flight",
                   u_adapt.frames_open(), u_chan.in_flight()));
    reset_with_access("adapt_reset_traffic sweep");
    wait_jobs(QuietLimit, "adapt_reset_traffic after the second reset");
    fresh_adaptation("adapt_reset_traffic sweep");
    finish_adapt("adapt_reset_traffic");
  endtask

  static function desc_t dense_job(int die = DieSoft);
    return submit_at(DenseProfile, "dense_z32", stim_range(1000), die, new_group(), PageSoft);
  endfunction

  // Run dense frames one at a time until the key holds a number of bits
  static task fill_dense(input int key, input longint unsigned bits, input string what);
    int guard;
    guard = 0;
    while (key_total(key) < bits && guard < 80) begin
      desc_t d;
      d = dense_job();
      wait_tag(d);
      wait_quiet(what);
      guard++;
    end
    require(key_total(key) >= bits, $sformatf("%s: key 0x%02x holds %0d bits, wanted %0d", what,
                                              key, key_total(key), bits));
  endtask

  // Window values at and outside their limits, and the minimum count at 0 and at its largest
  static task test_adapt_window_edges();
    int key;
    int loaded[8];
    int want[8];
    int values[8];
    int refused[4] = '{0, 11, 23, 31};
    longint unsigned updates_before;
    start_adapt();
    load_profile(DenseProfile, get_profile("dense_z32"));
    default_llr(DenseProfile);
    key = key_of(0, PageSoft, 0, 1);

    // Lower the erased threshold below the zeros of a 448-bit plane
    reg_write(RegErasedThresh, 32'h30);

    // Values outside 12 to 22 are refused and change nothing, reserved bits are ignored
    reg_write(RegAdaptWindow, 32'd12);
    foreach (refused[i]) begin
      reg_write_refused(RegAdaptWindow, 32'(refused[i]), ErrApbValue, {12'b0, RegAdaptWindow},
                        $sformatf("ADAPT_WINDOW %0d", refused[i]));
      reg_expect(RegAdaptWindow, 32'd12, '1, $sformatf("ADAPT_WINDOW after %0d", refused[i]));
    end
    reg_write(RegAdaptWindow, 32'hFFFF_FFF6);
    reg_expect(RegAdaptWindow, 32'd22, '1, "ADAPT_WINDOW 22 with reserved bits written");
    reg_write(RegAdaptMin, 32'hFFFF_FFFF);
    reg_expect(RegAdaptMin, 32'(MinLargest), '1, "ADAPT_MIN with reserved bits written");
    note("adapt_window_edges: windows 0, 11, 23 and 31 refused, 22 taken");

    // Fifteen frames leave the key one frame short of 2^12, and the sixteenth reaches it exactly
    configure_adapt(16'(1 << DenseProfile), 12, 16, 8'h2A);
    fill_dense(key, 15 * DenseBits, "adapt_window_edges below 2^12");
    require(key_total(key) == 15 * DenseBits, "the key holds exactly one frame less than 2^12");
    reg_expect(RegStatAdaptUpdates, 32'h0, '1, "no update one frame below 2^12");
    check_exact_set(DenseProfile, PageSoft, 1, "adapt_window_edges loaded", loaded);
    frames_to_update(key, 1, loaded, "adapt_window_edges at 2^12", want, DenseProfile,
                     "dense_z32", 8'h2A, 16);
    require(u_adapt.model.updates == 1, "one update when the key reaches exactly 2^12");
    check_exact_set(DenseProfile, PageSoft, 1, "adapt_window_edges at 2^12", values);
    require(values == want, "the set of the update at exactly 2^12");
    check_bins(key, "adapt_window_edges after the update at 2^12");
    check_adapt_stats("adapt_window_edges at 2^12");
    check_adapt_status("adapt_window_edges at 2^12");

    // Window 22: no update while the key grows past 2^13, then a lowered window updates it at
    // the next add
    reg_write(RegAdaptWindow, 32'd22);
    updates_before = u_adapt.model.updates;
    fill_dense(key, 40 * DenseBits, "adapt_window_edges at window 22");
    require(u_adapt.model.updates == updates_before, "no update below 2^22");
    check_adapt_stats("adapt_window_edges at window 22");
    reg_write(RegAdaptWindow, 32'd12);
    check_exact_set(DenseProfile, PageSoft, 1, "adapt_window_edges before the lowered window",
                    loaded);
    frames_to_update(key, 1, loaded, "adapt_window_edges lowered to 12", want, DenseProfile,
                     "dense_z32", 8'h2A, 16);
    check_exact_set(DenseProfile, PageSoft, 1, "adapt_window_edges lowered to 12", values);
    require(values == want, "the set of the update after the window was lowered");

    // Minimum count 0 writes every index, also one that no bit has, at a low raw BER that leaves
    // the middle indices rare
    reg_write(RegAdaptCtrl, ctrl_word(1, 1, 1));
    wait_adapt_sweep("adapt_window_edges clear");
    reg_write(RegAdaptCtrl, ctrl_word(1, 0, 0));
    ks_nand_vt_pkg::set_die_ber(DieSoft, PageSoft, QuietBer);
    reg_write(RegAdaptMin, 32'd0);
    check_exact_set(DenseProfile, PageSoft, 1, "adapt_window_edges before minimum 0", loaded);
    frames_to_update(key, 1, loaded, "adapt_window_edges minimum 0", want, DenseProfile,
                     "dense_z32", 8'h2A, 0);
    check_exact_set(DenseProfile, PageSoft, 1, "adapt_window_edges minimum 0", values);
    require(values == want, "the set of the update at minimum count 0");
    begin
      ks_ref_adapt_pkg::adapt_line_t line;
      int empty;
      read_line(key, line);
      empty = 0;
      for (int i = 0; i < 8; i++) if (line.bits[i] == 0) empty++;
      note($sformatf("adapt_window_edges: %0d indices hold no bit after the decay at minimum 0",
                     empty));
    end

    // The largest minimum keeps every entry, while the update is still counted and decays
    reg_write(RegAdaptMin, 32'(MinLargest));
    check_exact_set(DenseProfile, PageSoft, 1, "adapt_window_edges before the largest minimum",
                    loaded);
    frames_to_update(key, 1, loaded, "adapt_window_edges largest minimum", want, DenseProfile,
                     "dense_z32", 8'h2A, MinLargest);
    check_exact_set(DenseProfile, PageSoft, 1, "adapt_window_edges largest minimum", values);
    require(values == loaded, "the largest minimum count keeps the whole set");
    check_bins(key, "adapt_window_edges largest minimum");
    check_adapt_stats("adapt_window_edges largest minimum");
    check_adapt_status("adapt_window_edges largest minimum");
    finish_adapt("adapt_window_edges");
  endtask

endclass
