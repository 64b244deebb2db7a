// Program path flow tests

class prog_flow_tests extends prog_tests;

  static bit toggling = 0;
  static bit toggler_done = 1;
  static bit watching = 0;
  static bit watcher_done = 1;
  static int unsigned clear_windows = 0;
  static int unsigned cycles_clear = 0;
  static int unsigned pdesc_high_clear = 0;
  static int unsigned desc_high_clear = 0;
  static int unsigned pdesc_high_at_write = 0;
  static int unsigned desc_high_at_write = 0;

  // Look for a logged entry of a program tag
  static function bit logged(err_code_e code, logic [TagW-1:0] tag);
    foreach (ks_ref_pkg::log_seen[i]) begin
      if (ks_ref_pkg::log_seen[i].code == code && ks_ref_pkg::log_seen[i].info[15:0] == tag) begin
        return 1;
      end
    end
    return 0;
  endfunction

  static function prog_desc_t failing_desc(int number, string name, int die, int beat,
                                           logic [1:0] resp);
    prog_desc_t d;
    d = prog_desc(number, name, die);
    u_mem.set_read_error(d.src + 32 * longint'(beat), resp);
    return d;
  endfunction

  // Follow the CONTROL writes at the APB pins. Both descriptor readies must be low from the cycle
  // after the pready_o cycle of a write that clears ENABLE up to the pready_o cycle of the write
  // that sets it again. In the clearing write's own pready_o cycle they may still be high.
  static task watch_enable();
    bit enabled = 1;
    watcher_done = 0;
    while (watching) begin
      bit written;
      @(posedge clk);
      written = psel && penable && pready && pwrite && paddr == RegControl;
      if (!enabled) begin
        cycles_clear++;
        if (pdesc_ready !== 1'b0) pdesc_high_clear++;
        if (desc_ready !== 1'b0) desc_high_clear++;
      end else if (written && !pwdata[0]) begin
        clear_windows++;
        if (pdesc_ready === 1'b1) pdesc_high_at_write++;
        if (desc_ready === 1'b1) desc_high_at_write++;
      end
      if (written) enabled = pwdata[0];
    end
    watcher_done = 1;
  endtask

  // Clear and set CONTROL.ENABLE at random until told to stop
  static task toggle_enable();
    toggler_done = 0;
    while (toggling) begin
      repeat ($urandom_range(700, 150)) @(posedge clk);
      reg_write(RegControl, 32'h0);
      repeat ($urandom_range(300, 20)) @(posedge clk);
      reg_write(RegControl, 32'h1);
    end
    toggler_done = 1;
  endtask

  // CONTROL.ENABLE stops program descriptors, and jobs already taken still finish
  static task test_program_enable();
    prog_desc_t first[$];
    prog_desc_t mixed[$];
    prog_desc_t bad[$];
    int unsigned taken;
    longint unsigned start;
    int from;
    set_noise();
    start_program();
    load_enc(0, enc_big());
    load_enc(1, "enc_z32");
    prog_backpressure();
    watching = 1;
    fork
      watch_enable();
    join_none

    // Clear the enable once the block has taken three of ten descriptors
    note("program_enable: enable cleared with jobs in flight");
    for (int i = 0; i < 10; i++) begin
      first.push_back(prog_submit(i % 2, i % 2 ? "enc_z32" : enc_big(), DiesClean + i % 4));
    end
    start = cycle;
    while (u_pdesc.sent < 3 && cycle - start < 20_000) @(posedge clk);
    reg_write(RegControl, 32'h0);

    // Count a descriptor taken in the write's own pready_o cycle
    @(posedge clk);
    taken = u_pdesc.sent;
    require(taken < first.size(), "descriptors still waiting when the enable is cleared");

    // Wait until every taken job has completed, and at least 3,000 cycles
    start = cycle;
    while ((prog_live() > 0 || cycle - start < 3000) && cycle - start < 100_000) @(posedge clk);
    note($sformatf(
         "program_enable: %0d descriptors taken, %0d completions while the enable was clear",
         taken,
         prog_completions
         ));
    require(u_pdesc.sent == taken, "no program descriptor taken while CONTROL.ENABLE is clear");
    require(prog_live() == 0, "every job taken before the clear completes while it is clear");
    require(prog_completions == taken, "one completion for each descriptor taken");

    // Set it again, and the rest are taken
    reg_write(RegControl, 32'h1);
    wait_programs(200_000, "programs after the enable");
    require(count_prog(first, ProgOk) == first.size(), "every program of the first batch OK");

    // Toggle the enable under traffic with read errors
    note("program_enable: enable toggled under traffic");
    toggling = 1;
    fork
      toggle_enable();
    join_none
    for (int i = 0; i < 24; i++) begin
      if (i % 5 == 3) begin
        prog_desc_t d;
        d = failing_desc(
            i % 2,
            i % 2 ? "enc_z32" : enc_big(),
            DiesClean + i % 4,
            0,
            i % 2 ? RespSlvErr : RespDecErr
        );
        prog_push(d);
        bad.push_back(d);
      end else begin
        mixed.push_back(prog_submit(i % 2, i % 2 ? "enc_z32" : enc_big(), DiesClean + i % 4));
      end
      if (i % 6 == 5) repeat ($urandom_range(900, 100)) @(posedge clk);
    end
    wait_programs(400_000, "programs while the enable toggles");
    toggling = 0;
    wait (toggler_done);
    watching = 0;
    wait (watcher_done);
    note($sformatf(
         "program_enable: %0d windows, %0d cycles with the enable clear, readies high in the write cycle %0d (pdesc) and %0d (desc)",
         clear_windows,
         cycles_clear,
         pdesc_high_at_write,
         desc_high_at_write
         ));
    require(clear_windows >= 4, "the enable was cleared at least three times under traffic");
    require(pdesc_high_clear == 0, $sformatf(
            "pdesc_ready_o low from the cycle after the clearing write (%0d cycles high)",
            pdesc_high_clear));
    require(desc_high_clear == 0, $sformatf(
            "desc_ready_o low from the cycle after the clearing write (%0d cycles high)",
            desc_high_clear));
    require(pdesc_high_at_write > 0 && desc_high_at_write > 0,
            "each ready still high in the pready_o cycle of a clearing write at least once");
    require(count_prog(mixed, ProgOk) == mixed.size(), "every good program OK while toggling");
    require(count_prog(bad, ProgReadError) == bad.size(), "every failed read READ_ERROR");

    // Read every good page back
    from = first_tag();
    foreach (mixed[i]) void'(read_back(int'(mixed[i].profile), mixed[i]));
    wait_jobs(200_000, "read back");
    require(count_where(from, first_tag(), StatusOk) == mixed.size(), "every page reads back OK");
    u_mem.clear_read_errors();
    check_prog_idle("program_enable");
  endtask

  // Completions held at the port: planes still leave, and the profile and the log follow the
  // queueing, not the handshake
  static task test_program_cpl_held();
    prog_desc_t misaligned;
    prog_desc_t bad;
    prog_desc_t good;
    prog_desc_t later[$];
    longint unsigned start;
    int unsigned beats;
    int from;
    set_noise();
    start_program();
    load_enc(0, enc_big());
    load_enc(1, "enc_z32");
    prog_backpressure();
    u_pcpl.hold = 1;
    beats = ref_fetch_beats(get_profile("enc_z32"));
    require(beats > 0, "enc_z32 has a data part to read");

    // Queue a misaligned job, a failing job and a good job
    note("program_cpl_held: completions held");
    misaligned = prog_desc(0, enc_big(), DiesClean);
    misaligned.src += 8;
    prog_push(misaligned);
    bad = failing_desc(1, "enc_z32", DiesClean + 1, int'(beats) - 1, RespSlvErr);
    prog_push(bad);
    good  = prog_submit(1, "enc_z32", DiesClean + 2);

    // Wait for the failed read's last beat and the good plane's last beat
    start = cycle;
    while (!(prog_jobs[int'(bad.tag)].accepted &&
             prog_jobs[int'(bad.tag)].beats_back == prog_jobs[int'(bad.tag)].fetch_beats &&
             prog_jobs[int'(good.tag)].sent) && cycle - start < 100_000) begin
      @(posedge clk);
    end
    require(prog_jobs[int'(good.tag)].sent, "the good plane is sent while completions are held");
    require(prog_jobs[int'(bad.tag)].beats_back == prog_jobs[int'(bad.tag)].fetch_beats,
            "every beat of the failed read arrives while completions are held");
    repeat (100) @(posedge clk);
    require(prog_completions == 0 && pcpl_valid === 1'b1,
            "the first completion waits at the held port");

    // Every completion is queued, so no profile is in use and both entries are logged
    check_prog_stats("completions held");
    reg_expect(RegProfValid, 32'h0000_0003, '1, "PROF_VALID with every completion queued");
    drain_log();
    require(logged(ErrDescriptor, misaligned.tag),
            "ErrDescriptor logged before its completion leaves");
    require(logged(ErrProgRead, bad.tag), "ErrProgRead logged before its completion leaves");

    // The OPEN is accepted while the completions still wait. On a refusal, carry on with the
    // profile as loaded, so that the rest of the test is still checked.
    begin
      logic [31:0] rdata;
      bit slverr;
      reg_write(RegProfGeom, geom_word(4, 24, 32));
      apb_op(1, RegProfCmd, prof_cmd(1, CmdOpen), rdata, slverr);
      if (slverr) begin
        fail("apb: OPEN of profile 1 refused with every completion queued");
        expect_log(ErrProfileBusy, 24'd1);
      end else begin
        on_prof_open(1);
        reg_write(RegProfCmd, prof_cmd(1, CmdAbort));
        on_prof_abort(1);
        load_enc(1, "enc_z32");
      end
    end
    for (int i = 0; i < 2; i++)
      later.push_back(prog_submit(i, i ? "enc_z32" : enc_big(), DiesClean));
    repeat (500) @(posedge clk);
    require(prog_completions == 0, "no completion leaves while the port is held");
    u_pcpl.hold = 0;
    wait_programs(200_000, "held completions");
    require(prog_jobs[int'(misaligned.tag)].cpl.status == ProgDescError, "misaligned DESC_ERROR");
    require(prog_jobs[int'(bad.tag)].cpl.status == ProgReadError, "failed read READ_ERROR");
    require(prog_ok(good) && count_prog(later, ProgOk) == 2, "good programs OK");
    check_prog_stats("completions released");

    // Reset with completions held, reads in flight and a plane part sent
    note("program_cpl_held: reset with completions held");
    u_mem.r_latency_min = 40;
    u_mem.r_latency_max = 300;
    u_pcpl.hold = 1;
    for (int i = 0; i < 8; i++) begin
      if (i == 2) begin
        prog_push(failing_desc(1, "enc_z32", DiesClean, 0, RespDecErr));
      end else begin
        void'(prog_submit(i % 2, i % 2 ? "enc_z32" : enc_big(), DiesClean + i % 4));
      end
    end
    start = cycle;
    while (!(pcpl_valid === 1'b1 && u_mem.read_outstanding() > 0 && u_chan.prog_plane.size() > 0)
           && cycle - start < 100_000) begin
      @(posedge clk);
    end
    require(pcpl_valid === 1'b1 && u_mem.read_outstanding() > 0,
            "a completion waits and a read burst is open at the reset");
    note($sformatf(
         "program_cpl_held: reset with %0d read bursts and %0d plane beats in flight",
         u_mem.read_outstanding(),
         u_chan.prog_plane.size()
         ));

    // Reset, then present a program descriptor and an access in the first cycle after it
    @(negedge clk);
    rst_n = 0;
    repeat (3) @(negedge clk);
    u_pcpl.hold = 0;
    u_mem.clear_read_errors();
    u_apb.idle_max = 0;
    u_pdesc.gap_percent = 0;
    void'(prog_submit(1, "enc_z32", DiesClean));
    begin
      apb_cmd_t cmd;
      int unsigned id;
      cmd.write = 0;
      cmd.addr = RegProfValid;
      cmd.data = '0;
      id = apb_issued++;
      apb_queue.push_back(cmd);
      @(negedge clk);
      rst_n = 1;
      wait (apb_done > id);
      if (apb_slverr || apb_rdata !== 32'h0) begin
        fail($sformatf(
             "reset: first access read PROF_VALID 0x%08x (slverr %0d)", apb_rdata, apb_slverr));
      end
    end
    u_apb.idle_max = 3;
    u_pdesc.gap_percent = 20;
    wait_programs(100_000, "after reset");
    check_prog_idle("after reset");

    // Traffic after the reset is checked as usual
    load_enc(0, enc_big());
    load_enc(1, "enc_z32");
    prog_backpressure();
    later.delete();
    for (int i = 0; i < 6; i++) begin
      later.push_back(prog_submit(i % 2, i % 2 ? "enc_z32" : enc_big(), DiesClean + i % 4));
    end
    wait_programs(200_000, "programs after reset");
    require(count_prog(later, ProgOk) == later.size(), "programs after reset OK");
    from = first_tag();
    foreach (later[i]) void'(read_back(int'(later[i].profile), later[i]));
    wait_jobs(200_000, "read back");
    require(count_where(from, first_tag(), StatusOk) == later.size(),
            "pages programmed after reset read back OK");
    check_prog_idle("program_cpl_held");
  endtask

  // Descriptors with a bad die or source acquire nothing, so their profile can be reopened
  static task test_program_no_acquire();
    prog_desc_t held [$];
    prog_desc_t errs [$];
    prog_desc_t good;
    set_noise();
    start_program();
    load_enc(0, enc_big());
    load_enc(1, "enc_z32");
    load_enc(2, "enc_z32");
    prog_backpressure();

    // Hold two jobs of profile 0 at the channel
    u_chan.stall_programs = 1;
    for (int i = 0; i < 2; i++) held.push_back(prog_submit(0, enc_big(), DiesClean + i));
    wait_in_use(16'h0001, "program_no_acquire held jobs");

    // Queue causes 3 and 2 on profile 1 behind them, then a good job on profile 2
    note("program_no_acquire: bad descriptors queued on profile 1");
    for (int i = 0; i < 2; i++) begin
      prog_desc_t d;
      d = prog_desc(1, "enc_z32", DiesClean + i);
      d.src += i ? 16 : 4;
      prog_push(d);
      errs.push_back(d);
      if (NumDies < 128) begin
        d = prog_desc(1, "enc_z32", NumDies + i);
        if (i == 1) d.src += 8;
        prog_push(d);
        errs.push_back(d);
      end
    end
    good = prog_submit(2, "enc_z32", DiesClean + 2);

    // The good job's acquire shows that the bad descriptors ahead of it have been checked
    wait_in_use(16'h0004, "program_no_acquire good job behind the bad descriptors");
    require(prog_completions == 0, "nothing completes ahead of the held jobs");
    reg_expect(RegProfValid, 32'h0005_0007, '1, "PROF_VALID with bad descriptors on profile 1");

    // Reopen profile 1 while they wait, and load it again
    reg_write(RegProfGeom, geom_word(4, 24, 32));
    reg_write(RegProfCmd, prof_cmd(1, CmdOpen));
    on_prof_open(1);
    reg_write(RegProfCmd, prof_cmd(1, CmdAbort));
    on_prof_abort(1);
    load_enc(1, "enc_z32");
    repeat (500) @(posedge clk);
    require(prog_completions == 0, "nothing completes while the channel is stalled");

    // Release the channel
    u_chan.stall_programs = 0;
    wait_programs(200_000, "held and bad descriptors");
    require(count_prog(errs, ProgDescError) == errs.size(), "every bad descriptor DESC_ERROR");
    require(count_prog(held, ProgOk) == held.size() && prog_ok(good), "every good program OK");
    check_prog_idle("program_no_acquire");
  endtask

  // Read errors on data parts that end on a beat boundary or put the CRC across one
  static task test_program_boundary_error();
    string names[$];
    set_noise();
    start_program();
    load_enc(0, "enc_z32");
    load_enc(2, "enc_empty");
    names = '{"enc_z96_k11", "enc_z48"};
    if (BuildMaxZ >= 256) names.push_front("enc_z144_k130");
    prog_backpressure();
    u_mem.r_exokay_percent = 10;

    // An all-zero codeword has N zeros, so lower the erased threshold below them
    reg_write(RegErasedThresh, 32'h10);
    foreach (names[k]) begin
      prog_desc_t good[$];
      prog_desc_t bad[$];
      prog_desc_t d;
      int unsigned beats;
      int from;
      note($sformatf("program_boundary_error: %s", names[k]));
      load_enc(1, names[k]);
      beats = ref_fetch_beats(get_profile(names[k]));

      // Fail the last fetched beat, then an empty data part and a good job
      bad.push_back(failing_desc(1, names[k], DiesClean, int'(beats) - 1, RespSlvErr));
      prog_push(bad[$]);
      good.push_back(prog_submit(2, "enc_empty", DiesClean + 1));
      good.push_back(prog_submit(1, names[k], DiesClean + 2));

      // Fail the first and last beats of one codeword, so the first one's response is logged
      d = failing_desc(1, names[k], DiesClean + 3, 0, RespDecErr);
      u_mem.set_read_error(d.src + 32 * longint'(beats - 1), RespSlvErr);
      prog_push(d);
      bad.push_back(d);
      good.push_back(prog_submit(0, "enc_z32", DiesClean));

      // Fail a middle beat, followed by the empty data part again
      bad.push_back(failing_desc(1, names[k], DiesClean + 1, int'(beats) / 2, RespDecErr));
      prog_push(bad[$]);
      good.push_back(prog_submit(2, "enc_empty", DiesClean + 2));
      good.push_back(prog_submit(1, names[k], DiesClean + 3));
      wait_programs(200_000, names[k]);
      require(count_prog(bad, ProgReadError) == bad.size(), {names[k], " failed reads READ_ERROR"});
      require(count_prog(good, ProgOk) == good.size(), {names[k], " other programs OK"});

      // The OPEN is accepted, because the failed jobs released the profile too
      reg_write(RegProfGeom, geom_word(4, 24, 32));
      reg_write(RegProfCmd, prof_cmd(1, CmdOpen));
      on_prof_open(1);
      reg_write(RegProfCmd, prof_cmd(1, CmdAbort));
      on_prof_abort(1);
      load_enc(1, names[k]);

      // Read the good pages back
      from = first_tag();
      foreach (good[i]) void'(read_back(int'(good[i].profile), good[i]));
      wait_jobs(200_000, {names[k], " read back"});
      require(count_where(from, first_tag(), StatusOk) == good.size(), {
              names[k], " pages read back OK"});
    end
    u_mem.clear_read_errors();
    u_mem.r_exokay_percent = 0;
    reg_write(RegErasedThresh, 32'h100);
    check_prog_idle("program_boundary_error");
  endtask

  // Drop a job from the model's read and send queues, because the block refused it after all
  static function void unexpect_job(prog_job j);
    foreach (fetch_order[i]) begin
      if (fetch_order[i] == j) begin
        fetch_order.delete(i);
        break;
      end
    end
    foreach (unsent[i]) begin
      if (unsent[i] == j) begin
        unsent.delete(i);
        break;
      end
    end
  endfunction

  // A program descriptor and an OPEN of its profile swept across each other
  static task test_program_open_race();
    int opened;
    int refused;
    set_noise();
    start_program();
    load_enc(0, enc_big());
    load_enc(1, "enc_z32");
    prog_backpressure();
    u_pdesc.gap_percent = 0;
    u_apb.idle_max = 0;
    opened = 0;
    refused = 0;
    for (int offset = -12; offset <= 20; offset++) begin
      prog_desc_t d;
      prog_job j;
      apb_cmd_t cmd;
      int unsigned id;
      longint unsigned start;
      bit open_taken;

      // Hold the completion, so that the model learns the winner before checking it
      u_pcpl.hold = 1;
      reg_write(RegProfGeom, geom_word(4, 24, 32));
      d = prog_desc(1, "enc_z32", DiesClean + (offset & 3));
      j = prog_add(d);
      cmd.write = 1;
      cmd.addr = RegProfCmd;
      cmd.data = prof_cmd(1, CmdOpen);

      // Offer the descriptor ahead of the OPEN for a negative offset, after it otherwise
      if (offset < 0) begin
        u_pdesc.push(d);
        repeat (-offset) @(posedge clk);
      end
      id = apb_issued++;
      apb_queue.push_back(cmd);
      if (offset >= 0) begin
        repeat (offset) @(posedge clk);
        u_pdesc.push(d);
      end
      start = cycle;
      while ((apb_done <= id || !j.accepted) && cycle - start < 5000) @(posedge clk);
      require(apb_done > id && j.accepted, $sformatf(
              "offset %0d: the OPEN and the descriptor are both served", offset));
      open_taken = !apb_slverr;

      // Tell the model which of the two was served first
      if (open_taken) begin
        opened++;
        on_prof_open(1);
        if (j.cause == DescOk) begin
          j.cause = DescBadProfile;
          unexpect_job(j);
        end
      end else begin
        refused++;
        expect_log(ErrProfileBusy, 24'd1);
      end
      u_pcpl.hold = 0;
      wait_programs(50_000, $sformatf("offset %0d", offset));
      require(j.completed && j.cpl.status == (open_taken ? ProgDescError : ProgOk), $sformatf(
              "offset %0d: the descriptor ends %s, because the OPEN was %s",
              offset,
              open_taken ? "DESC_ERROR" : "OK",
              open_taken ? "accepted" : "refused"
              ));

      // Load the profile again after an accepted OPEN
      if (open_taken) begin
        reg_write(RegProfCmd, prof_cmd(1, CmdAbort));
        on_prof_abort(1);
        load_enc(1, "enc_z32");
      end

      // Drain the log, which takes up to two entries an offset
      drain_log();
    end
    note($sformatf(
         "program_open_race: the OPEN was accepted at %0d offsets and refused at %0d",
         opened,
         refused
         ));
    require(opened > 0 && refused > 0, "the sweep crosses the meeting point of the two");
    u_apb.idle_max = 3;
    u_pdesc.gap_percent = 20;
    check_prog_idle("program_open_race");
  endtask

endclass
