// Program path tests

class prog_tests extends rec_tests;

  localparam longint unsigned SrcBase = 64'h0000_0456_0000_0000;
  localparam logic [1:0] RespSlvErr = 2'b10;
  localparam logic [1:0] RespDecErr = 2'b11;
  localparam int unsigned CyclesPerCwMax = 211;

  static int unsigned next_prog_tag = 1;
  static longint unsigned prog_count = 0;
  static longint unsigned next_src = SrcBase;

  // Encodable profiles of the build
  static function string enc_big();
    return BuildMaxZ >= 256 ? "enc_z256" : "enc_z128";
  endfunction

  static function string enc_big_b();
    return BuildMaxZ >= 256 ? "enc_z256_b" : "enc_dense";
  endfunction

  // Bring the block up for program traffic, with the read profiles loaded when asked
  static task start_program(input bit load = 0);
    start_block(load);
    check_rready = 1;
    reg_expect(AddrProfEncodable, 32'h0, '1, "PROF_ENCODABLE after reset");
  endtask

  static task expect_encodable(input string what);
    reg_expect(AddrProfEncodable, {16'b0, encodable_mask()}, '1, what);
  endtask

  static task load_enc(input int number, input string name);
    load_profile(number, get_profile(name));
    expect_encodable($sformatf("PROF_ENCODABLE after loading %s", name));
  endtask

  // Draw a program descriptor and fill its data part, up to the end of its last beat
  static function prog_desc_t prog_desc(int number, string name, int die);
    prog_desc_t  d;
    ref_profile  p;
    draw_stream  s;
    int unsigned beats;
    p = get_profile(name);
    s = new(seed_of(StreamProgram, next_prog_tag, prog_count));
    d = '0;
    d.tag = TagW'(next_prog_tag);
    d.profile = ProfileW'(number);
    d.die = DieW'(die < 0 ? s.range(GroupSize - 1) : die);
    d.row = RowAddrW'(next_row);
    next_row++;
    d.cw_index = CwIndexW'(s.range(3));
    d.page_type = PageTypeW'(s.range(ks_nand_pkg::num_pages(int'(d.die) % NumDies) - 1));
    beats = ref_fetch_beats(p);
    d.src = next_src + 32 * longint'(s.range(127));
    next_src = d.src + 32 * longint'(beats) + 64;
    for (int b = 0; b < int'(beats); b++) mem_write(d.src + 32 * longint'(b), s.beat(), '1);
    next_prog_tag = (next_prog_tag + 1) % 65536;
    prog_count++;
    return d;
  endfunction

  // Register a program job and queue its descriptor
  static function prog_desc_t prog_submit(int number, string name, int die = -1);
    prog_desc_t d;
    d = prog_desc(number, name, die);
    void'(prog_add(d));
    u_pdesc.push(d);
    return d;
  endfunction

  static function void prog_push(prog_desc_t d);
    void'(prog_add(d));
    u_pdesc.push(d);
  endfunction

  // Queue a read of a programmed page, expecting the reference codeword of its program
  static function desc_t read_back(int number, prog_desc_t pd);
    desc_t   d;
    prog_job j;
    j = prog_jobs[int'(pd.tag)];
    d = '0;
    d.tag = TagW'(next_tag);
    d.die = pd.die;
    d.row = pd.row;
    d.cw_index = pd.cw_index;
    d.page_type = pd.page_type;
    d.profile = ProfileW'(number);
    d.dest = alloc_dest(j.profile.payload_bytes());
    new_job(d, j.plane);
    u_desc.push(d);
    return d;
  endfunction

  static function bit prog_ok(prog_desc_t d);
    return prog_jobs[int'(d.tag)].completed && prog_jobs[int'(d.tag)].cpl.status == ProgOk;
  endfunction

  static function int count_prog(prog_desc_t list[$], prog_status_e status);
    int n = 0;
    foreach (list[i]) begin
      if (prog_jobs[int'(list[i].tag)].completed && prog_jobs[int'(list[i].tag)].cpl.status ==
          status) begin
        n++;
      end
    end
    return n;
  endfunction

  static task wait_programs(input longint unsigned limit = 400_000, input string what = "programs");
    longint unsigned start;
    start = cycle;
    while (u_pdesc.queued() > 0 || prog_live() > 0) begin
      @(posedge clk);
      if (cycle - start > limit) begin
        fail($sformatf(
             "%s: %0d program descriptors queued and %0d jobs live after %0d cycles",
             what,
             u_pdesc.queued(),
             prog_live(),
             limit
             ));
        break;
      end
    end
    note($sformatf(
         "%s done: %0d program completions so far (OK %0d, DESC_ERROR %0d, READ_ERROR %0d)",
         what,
         prog_completions,
         prog_status_count[ProgOk],
         prog_status_count[ProgDescError],
         prog_status_count[ProgReadError]
         ));
  endtask

  static task wait_all(input string what);
    wait_programs(400_000, what);
    wait_jobs(400_000, what);
  endtask

  // Poll PROF_VALID until the use bits of a mask are all set
  static task wait_in_use(input logic [15:0] mask, input string what);
    logic [31:0] data;
    longint unsigned start;
    start = cycle;
    do begin
      repeat (20) @(posedge clk);
      reg_read(RegProfValid, data);
    end while ((data[31:16] & mask) != mask && cycle - start < 20000);
    if ((data[31:16] & mask) != mask) begin
      fail($sformatf("%s: PROF_VALID 0x%08x, use bits 0x%04x never set", what, data, mask));
    end
  endtask

  static task check_prog_stats(input string what);
    for (int s = 0; s < 3; s++) begin
      reg_expect(AddrStatProgCplBase + 12'(4 * s), 32'(stat_prog_cpl[s]), '1, $sformatf(
                 "%s STAT_PROG_CPL %0d", what, s));
    end
  endtask

  static task check_prog_idle(input string what);
    check_idle(what);
    if (u_chan.prog_waiting.size() != 0 || u_chan.prog_plane.size() != 0) begin
      fail($sformatf(
           "%s: %0d program requests wait at the channel, %0d plane beats held",
           what,
           u_chan.prog_waiting.size(),
           u_chan.prog_plane.size()
           ));
    end
    if (u_mem.read_outstanding() != 0) begin
      fail($sformatf("%s: %0d read bursts outstanding", what, u_mem.read_outstanding()));
    end
    check_prog_stats(what);
  endtask

  // Backpressure on every program stream
  static function void prog_backpressure();
    u_chan.preq_ready_percent = 60;
    u_chan.pd_ready_percent = 70;
    u_mem.ar_ready_percent = 60;
    u_mem.r_latency_min = 10;
    u_mem.r_latency_max = 120;
    u_mem.r_gap_percent = 25;
    u_mem.r_gap_fixed = -1;
    u_pcpl.ready_percent = 60;
    u_pdesc.gap_percent = 30;
  endfunction

  // Random payloads on several lifting factors, read back through the read path
  static task test_program_readback();
    string names[$];
    prog_desc_t batch[$];
    prog_desc_t later[$];
    int from;
    set_noise();
    start_program();
    if (BuildMaxZ >= 256) names = '{"enc_z256", "enc_z32", "enc_z48", "enc_z144"};
    else names = '{"enc_z128", "enc_z32", "enc_z48", "enc_z96_k11"};
    foreach (names[i]) load_enc(i, names[i]);
    prog_backpressure();

    // Program a first batch
    note("program_readback: first batch");
    for (int i = 0; i < 12; i++) batch.push_back(prog_submit(i % 4, names[i%4], DiesClean + i % 4));
    wait_programs(200_000, "first batch");

    // Read the first batch back while a second batch is programmed
    note("program_readback: reading back while programming");
    from = first_tag();
    foreach (batch[i]) void'(read_back(int'(batch[i].profile), batch[i]));
    for (int i = 0; i < 12; i++) begin
      later.push_back(prog_submit((i + 1) % 4, names[(i+1)%4], DiesClean + i % 4));
    end
    wait_all("second batch");
    foreach (later[i]) void'(read_back(int'(later[i].profile), later[i]));
    wait_jobs(200_000, "read back");

    require(count_prog(batch, ProgOk) + count_prog(later, ProgOk) == 24, "24 programs OK");
    require(count_where(from, first_tag(), StatusOk) == 24, "24 pages read back OK");
    check_prog_idle("program_readback");
  endtask

  // A small lifting factor between large ones, two profiles in turn, reads and recovery beside
  static task test_program_interleave();
    string order[$];
    int number[string];
    prog_desc_t programs[$];
    int from;
    int rec_from;
    start_recovery();
    check_rready = 1;
    number[enc_big()] = 2;
    number[enc_big_b()] = 3;
    number["enc_z32"] = 4;
    foreach (number[name]) load_enc(number[name], name);
    prog_backpressure();
    u_mem.r_latency_max = 60;

    // Reads that need recovery, queued first so that they run beside the programs
    rec_from = first_tag();
    for (int i = 0; i < 4; i++) void'(submit_at(1, "z32", i, DieRetry, new_group(), PageRetry));
    for (int i = 0; i < 3; i++) begin
      void'(submit_at(1, "z32", 4 + i, DieValley, new_group(), PageValley));
    end
    for (int i = 0; i < 2; i++) void'(submit_at(1, "z32", 7 + i, DieSoft, new_group(), PageSoft));

    // A Z = 32 program between large programs of two profiles in turn
    order = '{
        enc_big(),
        enc_big_b(),
        enc_big(),
        "enc_z32",
        enc_big_b(),
        enc_big(),
        enc_big_b(),
        "enc_z32",
        "enc_z32",
        enc_big(),
        enc_big_b()
    };
    for (int round = 0; round < 2; round++) begin
      foreach (order[i]) begin
        programs.push_back(prog_submit(number[order[i]], order[i], DieClean));
        if (i % 3 == 2) void'(submit(1, "z32", 40 + i, DieClean));
      end
    end
    wait_programs(400_000, "interleaved programs");

    // Read every programmed page back while recovery still runs
    from = first_tag();
    foreach (programs[i]) void'(read_back(int'(programs[i].profile), programs[i]));
    wait_all("read back");
    require(count_prog(programs, ProgOk) == programs.size(), "every interleaved program OK");
    require(count_where(from, first_tag(), StatusOk) == programs.size(),
            "every programmed page reads back OK");
    require(count_step(rec_from, from, StepRetry) + count_step(rec_from, from, StepValley
            ) + count_step(rec_from, from, StepSoftDecode) >= 4,
            "reads escalated beside the programs");
    check_prog_idle("program_interleave");
  endtask

  // Error responses on the first, middle and last beats of a data part
  static task test_program_read_error();
    prog_desc_t good[$];
    prog_desc_t bad[$];
    string names[2];
    int failed;
    int from;
    set_noise();
    start_program();
    names = '{enc_big(), "enc_z32"};
    load_enc(0, names[0]);
    load_enc(1, names[1]);
    prog_backpressure();
    u_mem.r_exokay_percent = 10;

    // Each failing job is followed by good jobs of both profiles
    failed = 0;
    for (int p = 0; p < 2; p++) begin
      for (int resp = 0; resp < 2; resp++) begin
        for (int pos = 0; pos < 3; pos++) begin
          prog_desc_t  d;
          int unsigned beats;
          int unsigned beat;
          beats = ref_fetch_beats(get_profile(names[p]));
          beat = pos == 0 ? 0 : pos == 1 ? beats / 2 : beats - 1;
          d = prog_desc(p, names[p], DiesClean + failed % GroupSize);
          u_mem.set_read_error(d.src + 32 * longint'(beat), resp == 0 ? RespSlvErr : RespDecErr);
          prog_push(d);
          bad.push_back(d);
          failed++;
          good.push_back(prog_submit(1 - p, names[1-p], DiesClean + failed % GroupSize));
          if (pos == 1) good.push_back(prog_submit(p, names[p], DiesClean));
        end
      end
    end

    // Two failing beats in one codeword log the first one's response
    begin
      prog_desc_t d;
      d = prog_desc(0, names[0], DiesClean);
      u_mem.set_read_error(d.src + 32 * 2, RespDecErr);
      u_mem.set_read_error(d.src + 32 * 5, RespSlvErr);
      prog_push(d);
      bad.push_back(d);
      good.push_back(prog_submit(0, names[0], DiesClean + 1));
    end
    wait_programs(400_000, "programs with read errors");
    require(count_prog(bad, ProgReadError) == bad.size(), "every failed read completes READ_ERROR");
    require(count_prog(good, ProgOk) == good.size(), "every other program completes OK");

    // Each later plane must have landed at its own request's address
    from = first_tag();
    foreach (good[i]) void'(read_back(int'(good[i].profile), good[i]));
    wait_jobs(300_000, "read back");
    require(count_where(from, first_tag(), StatusOk) == good.size(),
            "every good program reads back OK");
    note($sformatf(
         "program_read_error: %0d R beats, %0d with an error response",
         u_mem.read_beats,
         u_mem.read_error_beats
         ));
    check_prog_idle("program_read_error");

    // Clear the counters, then count one good and one failed program
    reg_write(AddrStatClear, 32'h1);
    check_prog_stats("after STAT_CLEAR");
    begin
      prog_desc_t d;
      d = prog_desc(1, names[1], DiesClean);
      u_mem.set_read_error(d.src, RespSlvErr);
      prog_push(d);
      void'(prog_submit(0, names[0], DiesClean));
    end
    wait_programs(100_000, "programs after STAT_CLEAR");
    require(stat_prog_cpl[ProgOk] == 1 && stat_prog_cpl[ProgReadError] == 1,
            "one OK and one READ_ERROR completion counted after STAT_CLEAR");
    u_mem.clear_read_errors();
    u_mem.r_exokay_percent = 0;
    check_prog_idle("program_read_error");
  endtask

  // Every DESC_ERROR cause, each completed in order behind jobs in flight
  static task test_program_desc_error();
    prog_desc_t errs[$];
    prog_desc_t good[$];
    longint unsigned done_before;
    ref_profile bad_prof;
    set_noise();
    start_program();
    load_enc(0, enc_big());
    load_enc(1, "enc_z32");
    bad_prof = get_profile("enc_bad");
    load_profile(2, bad_prof);
    load_enc(4, "enc_z32");
    expect_encodable("PROF_ENCODABLE with a profile that is not encodable");

    // Leave profile 4 open for loading and profile 3 never loaded
    reg_write(RegProfGeom, geom_word(4, 24, 32));
    reg_write(RegProfCmd, prof_cmd(4, CmdOpen));
    on_prof_open(4);
    expect_encodable("PROF_ENCODABLE with profile 4 open");

    // Hold large jobs in flight ahead of the errors
    u_chan.stall_programs = 1;
    for (int i = 0; i < 3; i++) good.push_back(prog_submit(0, enc_big(), DiesClean + i));
    done_before = prog_completions;

    // Queue every cause, alone and with a later cause that must not be the one logged
    for (int c = 0; c < 2; c++) begin
      prog_desc_t d;
      if (NumDies < 128) begin
        d = prog_desc(0, enc_big(), NumDies + c);
        prog_push(d);
        errs.push_back(d);
        d = prog_desc(3, "enc_z32", NumDies + 7);
        d.src += 4;
        prog_push(d);
        errs.push_back(d);
      end
      d = prog_desc(1, "enc_z32", DiesClean);
      d.src += c == 0 ? 4 : 31;
      prog_push(d);
      errs.push_back(d);
      d = prog_desc(3, "enc_z32", DiesClean);
      d.src += 16;
      prog_push(d);
      errs.push_back(d);
      good.push_back(prog_submit(1, "enc_z32", DiesClean));
      d = prog_desc(3, "enc_z32", DiesClean);
      prog_push(d);
      errs.push_back(d);
      d = prog_desc(4, "enc_z32", DiesClean);
      prog_push(d);
      errs.push_back(d);
      d = prog_desc(2, "enc_z32", DiesClean);
      prog_push(d);
      errs.push_back(d);
      good.push_back(prog_submit(1, "enc_z32", DiesClean));
    end

    // Nothing may complete while the first jobs are held
    repeat (3000) @(posedge clk);
    require(prog_completions == done_before, "no completion passes the held jobs");
    u_chan.stall_programs = 0;
    wait_programs(200_000, "descriptor errors");
    require(count_prog(errs, ProgDescError) == errs.size(), "every bad descriptor DESC_ERROR");
    require(count_prog(good, ProgOk) == good.size(), "every good descriptor OK");

    // Close the open load
    reg_write(RegProfCmd, prof_cmd(4, CmdAbort));
    on_prof_abort(4);
    expect_encodable("PROF_ENCODABLE after the abort");
    check_prog_idle("program_desc_error");
  endtask

  // An OPEN refused while program jobs hold the profile, accepted once they complete
  static task test_program_profile_open();
    prog_desc_t held[$];
    prog_desc_t after[$];
    ref_profile reloaded;
    int from;
    set_noise();
    start_program();
    load_enc(0, enc_big());
    load_enc(1, "enc_z32");
    u_chan.stall_programs = 1;
    for (int i = 0; i < 3; i++) begin
      held.push_back(prog_submit(0, enc_big(), DiesClean + i));
      held.push_back(prog_submit(1, "enc_z32", DiesClean + i));
    end
    wait_in_use(16'h0003, "program_profile_open");
    reg_expect(RegProfValid, 32'h0003_0003, '1, "PROF_VALID with program jobs held");

    // Refused opens change nothing
    reg_write(RegProfGeom, geom_word(4, 24, 32));
    reg_write_refused(RegProfCmd, prof_cmd(0, CmdOpen), ErrProfileBusy, 24'd0,
                      "open of a profile held by program jobs");
    reg_write_refused(RegProfCmd, prof_cmd(1, CmdOpen), ErrProfileBusy, 24'd1,
                      "open of a profile held by program jobs");
    reg_expect(RegProfStatus, 32'h0, 32'h10, "no load open after the refusals");
    expect_encodable("PROF_ENCODABLE after refused opens");
    require(prog_completions == 0, "no program completes while the channel is stalled");

    // Release the jobs, then reopen profile 0 with another matrix
    u_chan.stall_programs = 0;
    wait_programs(200_000, "held programs");
    repeat (50) @(posedge clk);
    reg_expect(RegProfValid, 32'h0000_0003, '1, "PROF_VALID after the programs");
    reloaded = get_profile(enc_big_b());
    reg_write(RegProfGeom, geom_word(reloaded.mb, reloaded.nb, reloaded.z));
    reg_write(RegProfCmd, prof_cmd(0, CmdOpen));
    on_prof_open(0);
    expect_encodable("PROF_ENCODABLE with profile 0 open");
    foreach (reloaded.entry_row[e]) begin
      reg_write(RegProfEntry, entry_word(
                reloaded.entry_row[e], reloaded.entry_col[e], reloaded.entry_shift[e]));
    end
    reg_write(RegProfCmd, prof_cmd(0, CmdCommit));
    on_prof_commit(0, reloaded);
    expect_encodable("PROF_ENCODABLE after the reload");

    // An abort leaves profile 1 neither valid nor encodable
    reg_write(RegProfGeom, geom_word(4, 24, 32));
    reg_write(RegProfCmd, prof_cmd(1, CmdOpen));
    on_prof_open(1);
    reg_write(RegProfCmd, prof_cmd(1, CmdAbort));
    on_prof_abort(1);
    expect_encodable("PROF_ENCODABLE after the abort");

    // Programs on the reloaded profile encode with its new matrix
    for (int i = 0; i < 4; i++) after.push_back(prog_submit(0, enc_big_b(), DiesClean + i));
    after.push_back(prog_desc(1, "enc_z32", DiesClean));
    prog_push(after[$]);
    wait_programs(200_000, "programs after the reload");
    require(count_prog(after, ProgOk) == 4, "reloaded profile programs OK");
    require(count_prog(after, ProgDescError) == 1, "aborted profile refused");
    from = first_tag();
    for (int i = 0; i < 4; i++) void'(read_back(0, after[i]));
    wait_jobs(200_000, "read back");
    require(count_where(from, first_tag(), StatusOk) == 4, "reloaded pages read back OK");
    check_prog_idle("program_profile_open");
  endtask

  // Reset in mid-program and mid-read, then traffic checked as usual
  static task test_program_reset();
    set_noise();
    for (int round = 0; round < 2; round++) begin
      prog_desc_t programs[$];
      int from;
      start_program(1);
      load_enc(2, enc_big());
      load_enc(3, "enc_z32");
      u_mem.r_latency_min = 40;
      u_mem.r_latency_max = 400;
      u_chan.preq_ready_percent = 40;
      u_chan.pd_ready_percent = round == 0 ? 60 : 20;
      for (int i = 0; i < 8; i++) begin
        void'(submit(i % 2, i % 2 ? "z32" : big_name, i, group_die(DiesMild)));
        void'(prog_submit(2 + i % 2, i % 2 ? "enc_z32" : enc_big(), DiesClean + i % 4));
      end

      // Wait for reads and read bursts in flight, and in the second round a plane cut short
      while (!(u_chan.in_flight() > 1 && u_mem.read_outstanding() > 0 &&
               (round == 0 || u_chan.prog_plane.size() > 0)) && cycle < watchdog_limit) begin
        @(posedge clk);
      end
      note($sformatf(
           "program_reset: reset with %0d reads, %0d read bursts and %0d plane beats in flight",
           u_chan.in_flight(),
           u_mem.read_outstanding(),
           u_chan.prog_plane.size()
           ));

      // Reset, then present both descriptors and an access in the first cycle after it
      @(negedge clk);
      rst_n = 0;
      repeat (3) @(negedge clk);
      u_apb.idle_max = 0;
      u_desc.gap_percent = 0;
      u_pdesc.gap_percent = 0;
      void'(submit(0, big_name, 1, group_die(DiesClean)));
      void'(prog_submit(2, enc_big(), DiesClean));
      begin
        apb_cmd_t cmd;
        int unsigned id;
        cmd.write = 0;
        cmd.addr = RegVersion;
        cmd.data = '0;
        id = apb_issued++;
        apb_queue.push_back(cmd);
        @(negedge clk);
        rst_n = 1;
        wait (apb_done > id);
        if (apb_slverr || apb_rdata !== SpecVersion) begin
          fail($sformatf(
               "reset: first access read VERSION 0x%08x (slverr %0d)", apb_rdata, apb_slverr));
        end
      end
      u_apb.idle_max = 3;
      u_desc.gap_percent = 20;
      u_pdesc.gap_percent = 20;
      wait_all("after reset");
      check_prog_idle("after reset");

      // Traffic after the reset is checked as usual
      load_profile(0, get_profile(big_name));
      load_profile(1, get_profile("z32"));
      load_enc(2, enc_big());
      load_enc(3, "enc_z32");
      prog_backpressure();
      for (int i = 0; i < 8; i++) begin
        programs.push_back(prog_submit(2 + i % 2, i % 2 ? "enc_z32" : enc_big(), DiesClean + i % 4
                           ));
        void'(submit(i % 2, i % 2 ? "z32" : big_name, 20 + i, group_die(DiesClean)));
      end
      wait_programs(200_000, "programs after reset");
      from = first_tag();
      foreach (programs[i]) void'(read_back(int'(programs[i].profile), programs[i]));
      wait_all("read back after reset");
      require(count_prog(programs, ProgOk) == programs.size(), "programs after reset OK");
      require(count_where(from, first_tag(), StatusOk) == programs.size(),
              "pages programmed after reset read back OK");
      check_prog_idle("program_reset");
    end
  endtask

  // Cycles per codeword with a new descriptor always waiting and no backpressure
  static task measure_rate(input int numbers[$], input string names[$], input string what,
                           output real per_cw);
    localparam int Jobs = 48;
    localparam int Warmup = 8;
    int first;
    longint unsigned span;
    u_chan.preq_ready_percent = 100;
    u_chan.pd_ready_percent = 100;
    u_mem.ar_ready_percent = 100;
    u_mem.r_latency_min = 200;
    u_mem.r_latency_max = 200;
    u_mem.r_gap_fixed = 0;
    u_mem.shortest_r_latency = 64'hFFFF_FFFF_FFFF_FFFF;
    u_pcpl.ready_percent = 100;
    u_pdesc.gap_percent = 0;
    first = plane_end_cycles.size();
    for (int i = 0; i < Jobs; i++) begin
      void'(prog_submit(numbers[i%numbers.size()], names[i%names.size()], DiesClean));
    end
    wait_programs(100_000, what);
    if (plane_end_cycles.size() != first + Jobs) begin
      fail($sformatf("%s: %0d planes of %0d jobs", what, plane_end_cycles.size() - first, Jobs));
      per_cw = 0.0;
      return;
    end
    span   = plane_end_cycles[first+Jobs-1] - plane_end_cycles[first+Warmup-1];
    per_cw = real'(span) / real'(Jobs - Warmup);
    if (u_mem.shortest_r_latency < 200) begin
      fail($sformatf("%s: an R beat came %0d cycles after its burst", what, u_mem.shortest_r_latency
           ));
    end
    note($sformatf(
         "%s: %0.1f cycles per codeword over %0d codewords (limit %0d)",
         what,
         per_cw,
         Jobs - Warmup,
         CyclesPerCwMax
         ));
    if (per_cw > real'(CyclesPerCwMax)) begin
      fail($sformatf("%s: %0.1f cycles per codeword, above %0d", what, per_cw, CyclesPerCwMax));
    end
  endtask

  static task test_program_throughput();
    real one;
    real two;
    start_program();
    load_enc(0, "enc_z256");
    load_enc(1, "enc_z256_b");
    measure_rate('{0}, '{"enc_z256"}, "program_throughput one profile", one);
    measure_rate('{0, 1}, '{"enc_z256", "enc_z256_b"}, "program_throughput two profiles", two);
    $display("program_throughput: %0.1f cycles per codeword on one profile, %0.1f on two in turn",
             one, two);
    check_prog_idle("program_throughput");
  endtask

  // Data parts that end on a beat boundary or are empty, each followed by more jobs and an OPEN
  static task test_program_boundary();
    string names[$];
    prog_desc_t programs[$];
    int from;
    set_noise();
    start_program();
    load_enc(0, "enc_z32");
    names = '{"enc_empty", "enc_z96_k11", "enc_z48"};
    if (BuildMaxZ >= 256) names.push_front("enc_z144_k130");
    prog_backpressure();

    // An all-zero codeword has N zeros, so lower the erased threshold below them
    reg_write(RegErasedThresh, 32'h10);
    foreach (names[k]) begin
      prog_desc_t mine[$];
      note($sformatf("program_boundary: %s", names[k]));
      load_enc(1, names[k]);
      for (int i = 0; i < 3; i++) mine.push_back(prog_submit(1, names[k], DiesClean + i));
      for (int i = 0; i < 2; i++) mine.push_back(prog_submit(0, "enc_z32", DiesClean + i));
      mine.push_back(prog_submit(1, names[k], DiesClean + 3));
      wait_programs(200_000, names[k]);
      require(count_prog(mine, ProgOk) == mine.size(), {names[k], " programs OK"});

      // The OPEN is accepted, because every job released the profile
      reg_write(RegProfGeom, geom_word(4, 24, 32));
      reg_write(RegProfCmd, prof_cmd(1, CmdOpen));
      on_prof_open(1);
      reg_write(RegProfCmd, prof_cmd(1, CmdAbort));
      on_prof_abort(1);
      load_enc(1, names[k]);
      from = first_tag();
      foreach (mine[i]) void'(read_back(int'(mine[i].profile), mine[i]));
      wait_jobs(200_000, {names[k], " read back"});
      require(count_where(from, first_tag(), StatusOk) == mine.size(), {
              names[k], " pages read back OK"});
      foreach (mine[i]) programs.push_back(mine[i]);
    end
    reg_write(RegErasedThresh, 32'h100);
    check_prog_idle("program_boundary");
  endtask

endclass
