// Top-level tests

class top_tests extends top_env;

  // Die groups with their noise, all TLC
  localparam int DiesClean = 0;
  localparam int DiesMild = 4;
  localparam int DiesNoisy = 8;
  localparam int DiesBad = 12;
  localparam int GroupSize = 4;

  // Profile entry refusal case
  typedef struct {
    int n;
    int row[6];
    int col[6];
    int shift[6];
    err_code_e code;
  } entry_case_t;

  // Descriptor field case with the cause it must produce
  typedef struct {
    int profile;
    int die;
    int dest_add;
    int width;
    int member;
    int first_die;
    desc_cause_e cause;
  } desc_case_t;

  static function void set_noise();
    for (int d = 0; d < GroupSize; d++) begin
      ks_nand_vt_pkg::die_sigma[DiesClean+d] = 2.5;
      ks_nand_vt_pkg::die_sigma[DiesMild+d]  = 5.0;
      ks_nand_vt_pkg::die_sigma[DiesNoisy+d] = 6.5;
      ks_nand_vt_pkg::die_sigma[DiesBad+d]   = 9.0;
    end
  endfunction

  static function int group_die(int group);
    return group + stim_range(GroupSize - 1);
  endfunction

  static function int first_tag();
    return int'(next_tag);
  endfunction

  // Check every job of a tag range ended with the given status
  static function int count_where(int from, int to, status_e status, int min_iter = 0);
    int n = 0;
    for (int t = from; t < to; t++) begin
      if (jobs.exists(
              t
          ) && jobs[t].completed && jobs[t].cpl.status == status &&
              int'(jobs[t].cpl.iterations) >= min_iter) begin
        n++;
      end
    end
    return n;
  endfunction

  static task wait_reads_held(input int unsigned count, input longint unsigned limit = 200_000);
    longint unsigned start;
    start = cycle;
    while (u_chan.held_count() < count) begin
      @(posedge clk);
      if (cycle - start > limit) begin
        fail($sformatf("chan: %0d of %0d reads held", u_chan.held_count(), count));
        break;
      end
    end
  endtask

  // Registers, identification, reset values, error log and interrupt
  static task test_regs();
    logic [31:0] data;
    start_block(0);

    // Identification and capabilities
    reg_expect(RegId, 32'h4B53_4C44, '1, "ID");
    reg_expect(RegVersion, SpecVersion, '1, "VERSION");
    reg_expect(RegCap0, {16'(SoftLanes), 4'(NumHardDec), 3'b0, 9'(BuildMaxZ)}, '1, "CAP0");
    reg_expect(RegCap1, {6'b0, 10'(NumSlots), 4'(MemberCtx / 4), 2'b0, 10'(HostCtx)}, '1, "CAP1");
    reg_expect(RegCap2, {5'b0, 3'b111, 3'b0, 5'd16, 7'b0, 9'(NumDies)}, '1, "CAP2");

    // Reset values
    reg_expect(RegControl, 32'h1, '1, "CONTROL");
    reg_expect(RegStatus, 32'h0, '1, "STATUS");
    reg_expect(RegSlotStatus, NumSlots, '1, "SLOT_STATUS");
    reg_expect(RegIrqStatus, 32'h0, '1, "IRQ_STATUS");
    reg_expect(RegIrqEnable, 32'h0, '1, "IRQ_ENABLE");
    reg_expect(RegProfCmd, 32'h0, '1, "PROF_CMD");
    reg_expect(RegProfGeom, 32'h0, '1, "PROF_GEOM");
    reg_expect(RegProfEntry, 32'h0, '1, "PROF_ENTRY");
    reg_expect(RegProfStatus, 32'h0, '1, "PROF_STATUS");
    reg_expect(RegProfValid, 32'h0, '1, "PROF_VALID");
    reg_expect(AddrProfEncodable, 32'h0, '1, "PROF_ENCODABLE");
    reg_expect(RegLlrAddr, 32'h0, '1, "LLR_ADDR");
    reg_expect(RegHardCtrl, 32'h10, '1, "HARD_CTRL");
    reg_expect(RegHardThresh0, 32'h8765_4322, '1, "HARD_THRESH0");
    reg_expect(RegHardThresh1, 32'h0000_CBA9, '1, "HARD_THRESH1");
    reg_expect(RegErasedThresh, 32'h100, '1, "ERASED_THRESH");
    reg_expect(RegReadTimeout, 32'h3E8, '1, "READ_TIMEOUT");
    reg_expect(RegSlotReserve, 32'h0008_0008, '1, "SLOT_RESERVE");
    reg_expect(RegErrlogData, 32'h0, '1, "ERRLOG_DATA");
    reg_expect(RegErrlogStatus, 32'h0, '1, "ERRLOG_STATUS");
    require(irq === 1'b0, "irq_o low after reset");

    // Writable fields and reserved bits
    begin
      logic [ApbAddrW-1:0] addr[8] = '{
          RegControl,
          RegIrqEnable,
          RegProfGeom,
          RegHardCtrl,
          RegHardThresh0,
          RegHardThresh1,
          RegErasedThresh,
          RegReadTimeout
      };
      logic [31:0] mask[8] = '{
          32'h1,
          32'h3,
          32'h01FF_FF0F,
          32'hFF,
          32'hFFFF_FFFF,
          32'hFFFF,
          32'hFFFF,
          32'hFF_FFFF
      };
      logic [31:0] reset_value[8] = '{
          32'h1,
          32'h0,
          32'h0,
          32'h10,
          32'h8765_4322,
          32'hCBA9,
          32'h100,
          32'h3E8
      };
      foreach (addr[i]) begin
        logic [31:0] pattern;
        pattern = stim_word();
        reg_write(addr[i], 32'hFFFF_FFFF);
        reg_expect(addr[i], mask[i], '1, "all ones");
        reg_write(addr[i], pattern);
        reg_expect(addr[i], pattern & mask[i], '1, "pattern");
        reg_write(addr[i], reset_value[i]);
      end
    end

    // Slot reserves up to the limit that keeps one whole read unreserved
    note("regs: slot reserve limit");
    begin
      int unsigned spare = NumSlots - 3;
      reg_write(RegSlotReserve, {7'h7F, 9'(spare), 7'h7F, 9'd0});
      reg_expect(RegSlotReserve, {16'(spare), 16'd0}, '1, "member reserve at the limit");
      reg_write(RegSlotReserve, 32'(spare));
      reg_expect(RegSlotReserve, 32'(spare), '1, "recovery reserve at the limit");
      reg_write(RegSlotReserve, {16'd3, 16'(spare - 3)});
      reg_expect(RegSlotReserve, {16'd3, 16'(spare - 3)}, '1, "split reserve at the limit");
      reg_write_refused(RegSlotReserve, {16'd1, 16'(spare)}, ErrApbValue, {12'b0, RegSlotReserve},
                        "reserve one over the limit");
      reg_write_refused(RegSlotReserve, 32'h01FF_01FF, ErrApbValue, {12'b0, RegSlotReserve},
                        "largest reserves");
      reg_expect(RegSlotReserve, {16'd3, 16'(spare - 3)}, '1, "reserve kept after refusals");
      reg_write(RegSlotReserve, 32'h0008_0008);
      drain_log_all();
      check_log();
    end

    // LLR table through its address and data pair
    reg_write(RegLlrAddr, 32'h0000_1005);
    reg_expect(RegLlrAddr, 32'h5, '1, "LLR_ADDR reserved bits");
    reg_write(RegLlrData, 32'h0000_0013);
    reg_write(RegLlrData, 32'hFFFF_FFEA);
    reg_expect(RegLlrAddr, 32'h7, '1, "LLR_ADDR after two writes");
    reg_write(RegLlrAddr, 32'h5);
    reg_expect(RegLlrData, 32'h13, '1, "LLR entry 5");
    reg_write(RegLlrAddr, 32'h6);
    reg_expect(RegLlrData, 32'h0A, '1, "LLR entry 6");
    reg_write(RegLlrAddr, 32'hFFF);
    reg_write(RegLlrData, 32'h11);
    reg_write(RegLlrAddr, 32'hFFF);
    reg_expect(RegLlrData, 32'h11, '1, "LLR entry 4095");

    // Read-only registers refuse writes
    note("regs: read-only registers");
    begin
      logic [ApbAddrW-1:0] ro[11] = '{
          RegId,
          RegVersion,
          RegCap0,
          RegCap1,
          RegCap2,
          RegStatus,
          RegSlotStatus,
          RegProfStatus,
          RegProfValid,
          AddrProfEncodable,
          RegErrlogStatus
      };
      foreach (ro[i]) begin
        reg_write_refused(ro[i], stim_word(), ErrApbReadOnly, {12'b0, ro[i]}, "read-only write");
      end
      reg_expect(RegId, 32'h4B53_4C44, '1, "ID after write");
      drain_log_all();
      check_log();
    end

    // Unmapped and not-built addresses refuse both directions
    note("regs: unmapped addresses");
    begin
      logic [ApbAddrW-1:0] um[15] = '{
          12'h028,
          12'h03C,
          12'h058,
          12'h068,
          12'h0CC,
          12'h09C,
          12'h0B8,
          12'h0BC,
          12'h0F0,
          12'h1A8,
          12'h1FC,
          12'h208,
          12'h318,
          12'h37C,
          12'hFFC
      };
      foreach (um[i]) begin
        bit slverr;
        apb_op(0, um[i], '0, data, slverr);
        if (!slverr) fail($sformatf("apb: read of unmapped 0x%03x not refused", um[i]));
        expect_log(ErrApbUnmapped, {11'b0, 1'b0, um[i]});
        reg_write_refused(um[i], stim_word(), ErrApbUnmapped, {11'b0, 1'b1, um[i]},
                          "unmapped write");
        if (i % 6 == 5) drain_log();
      end
      drain_log_all();
      check_log();
    end

    // Interrupt from a new log entry
    note("regs: interrupt");
    reg_write(RegIrqStatus, 32'h3);
    reg_expect(RegIrqStatus, 32'h0, '1, "IRQ_STATUS after clear");
    reg_write_refused(RegId, 0, ErrApbReadOnly, {12'b0, RegId}, "read-only write");
    reg_expect(RegIrqStatus, 32'h1, '1, "IRQ_STATUS after an entry");
    repeat (4) @(posedge clk);
    require(irq === 1'b0, "irq_o low while disabled");
    reg_write(RegIrqEnable, 32'h1);
    repeat (4) @(posedge clk);
    require(irq === 1'b1, "irq_o high when enabled");
    reg_write(RegIrqStatus, 32'h1);
    repeat (4) @(posedge clk);
    require(irq === 1'b0, "irq_o low after clear");
    drain_log_all();
    check_log();

    // Overflow keeps the oldest 32 entries and counts the rest
    note("regs: error log overflow");
    for (int i = 0; i < 35; i++) begin
      bit slverr;
      logic [ApbAddrW-1:0] addr;
      addr = 12'h400 + 12'(4 * i);
      apb_op(0, addr, '0, data, slverr);
      if (!slverr) fail($sformatf("apb: read of unmapped 0x%03x not refused", addr));
      if (i < 32) expect_log(ErrApbUnmapped, {12'b0, addr});
    end
    reg_expect(RegErrlogStatus, {16'd3, 16'd32}, '1, "ERRLOG_STATUS when full");
    reg_expect(RegErrlogStatus, {16'd0, 16'd32}, '1, "ERRLOG_STATUS lost count cleared");
    reg_expect(RegIrqStatus, 32'h3, '1, "IRQ_STATUS after overflow");
    reg_write(RegIrqEnable, 32'h2);
    reg_write(RegIrqStatus, 32'h1);
    repeat (4) @(posedge clk);
    require(irq === 1'b1, "irq_o from overflow");
    reg_write(RegIrqStatus, 32'h2);
    repeat (4) @(posedge clk);
    require(irq === 1'b0, "irq_o low after overflow clear");
    drain_log_all();
    check_log();
    reg_expect(RegErrlogData, 32'h0, '1, "ERRLOG_DATA when empty");

    // CONTROL.ENABLE gates descriptors
    note("regs: CONTROL.ENABLE");
    reg_write(RegControl, 32'h0);
    begin
      desc_t d;
      int unsigned sent;
      ref_word_t none[];
      d = base_desc(9, 0, 0, alloc_dest(64));
      new_job(d, none);
      sent = u_desc.sent;
      u_desc.push(d);
      repeat (300) @(posedge clk);
      require(u_desc.sent == sent, "no descriptor taken while CONTROL.ENABLE is clear");
      require(desc_ready === 1'b0, "desc_ready_o low while CONTROL.ENABLE is clear");
      reg_write(RegControl, 32'h1);
      wait_jobs(5000, "enable");
    end
    check_idle("regs");
  endtask

  // Profile load, every refusal and the geometry limits of the build
  static task test_prof_load();
    ref_profile  z32_prof;
    ref_profile  largest;
    int unsigned bad_geom [$];
    z32_prof = get_profile("z32");
    start_block(0);

    // Plain loads
    load_profile(2, z32_prof);
    reg_expect(RegProfValid, 32'h0000_0004, '1, "PROF_VALID after a load");
    reg_expect(RegProfStatus, 32'h0, 32'h10, "PROF_STATUS after commit");

    // Largest geometry of the build
    largest = new("largest", 12, 152, BuildMaxZ);
    for (int r = 0; r < 12; r++) begin
      largest.add_entry(r, r, (7 * r) % BuildMaxZ);
      largest.add_entry(r, 140 + r, 0);
      if (r > 0) largest.add_entry(r, 139 + r, 0);
    end
    load_profile(3, largest);
    reg_expect(RegProfValid, 32'h0000_000C, '1, "PROF_VALID after the largest load");

    // Geometry refusals
    note("prof_load: geometry refusals");
    bad_geom = '{
        geom_word(0, 10, 32),
        geom_word(13, 20, 32),
        geom_word(4, 4, 32),
        geom_word(12, 153, 32),
        geom_word(4, 24, 16),
        geom_word(4, 24, 40),
        geom_word(4, 24, 0),
        geom_word(4, 24, BuildMaxZ + 16),
        geom_word(4, 24, 2 * BuildMaxZ),
        geom_word(4, 24, 264)
    };
    foreach (bad_geom[i]) begin
      reg_write(RegProfGeom, bad_geom[i]);
      reg_write_refused(RegProfCmd, prof_cmd(2, CmdOpen), ErrProfileGeometry, bad_geom[i][23:0],
                        "open with a bad geometry");
      reg_expect(RegProfStatus, 32'h0, 32'h10, "PROF_STATUS after a refused open");
    end
    reg_expect(RegProfValid, 32'h0000_000C, '1, "PROF_VALID after refused opens");
    drain_log();

    // Accepted corner geometries, closed with ABORT
    foreach (bad_geom[i]) bad_geom.delete();
    bad_geom = '{
        geom_word(1, 2, 32),
        geom_word(12, 152, BuildMaxZ),
        geom_word(3, 40, 48),
        geom_word(2, 9, BuildMaxZ - 16)
    };
    foreach (bad_geom[i]) begin
      reg_write(RegProfGeom, bad_geom[i]);
      reg_write(RegProfCmd, prof_cmd(5, CmdOpen));
      on_prof_open(5);
      reg_expect(RegProfStatus, 32'h15, 32'h07FF_003F, "PROF_STATUS after open");
      reg_write(RegProfCmd, prof_cmd(5, CmdAbort));
      on_prof_abort(5);
      reg_expect(RegProfStatus, 32'h0, 32'h10, "PROF_STATUS after abort");
    end

    // State refusals
    note("prof_load: state refusals");
    reg_write_refused(RegProfEntry, entry_word(0, 0, 0), ErrProfileState, entry_word(0, 0, 0
                      ) & 32'hFF_FFFF, "entry with no load open");
    reg_write(RegProfGeom, geom_word(4, 24, 32));
    reg_write(RegProfCmd, prof_cmd(4, CmdOpen));
    on_prof_open(4);
    reg_write_refused(RegProfCmd, prof_cmd(6, CmdOpen), ErrProfileState, prof_cmd(6, CmdOpen
                      ) & 32'hFF_FFFF, "open while another load is open");
    reg_write_refused(RegProfCmd, prof_cmd(4, CmdOpen), ErrProfileState, prof_cmd(4, CmdOpen
                      ) & 32'hFF_FFFF, "second open of the open profile");
    reg_expect(RegProfStatus, 32'h14, 32'h3F, "PROF_STATUS with profile 4 open");
    reg_write(RegProfCmd, prof_cmd(4, CmdAbort));
    on_prof_abort(4);
    drain_log();

    // Entry refusals, each in its own load
    note("prof_load: entry refusals");
    begin
      entry_case_t cases[$];
      entry_case_t c;
      c = '{1, '{1, 0, 0, 0, 0, 0}, '{0, 0, 0, 0, 0, 0}, '{0, 0, 0, 0, 0, 0}, ErrProfileEmptyRow};
      cases.push_back(c);
      c = '{2, '{0, 0, 0, 0, 0, 0}, '{0, 24, 0, 0, 0, 0}, '{0, 0, 0, 0, 0, 0}, ErrProfileEntry};
      cases.push_back(c);
      c = '{5, '{0, 1, 2, 3, 4, 0}, '{0, 1, 2, 3, 4, 0}, '{0, 0, 0, 0, 0, 0}, ErrProfileEntry};
      cases.push_back(c);
      c = '{2, '{0, 0, 0, 0, 0, 0}, '{0, 1, 0, 0, 0, 0}, '{0, 32, 0, 0, 0, 0}, ErrProfileEntry};
      cases.push_back(c);
      c = '{3, '{0, 1, 0, 0, 0, 0}, '{0, 1, 2, 0, 0, 0}, '{0, 0, 0, 0, 0, 0}, ErrProfileOrder};
      cases.push_back(c);
      c = '{2, '{0, 2, 0, 0, 0, 0}, '{0, 1, 0, 0, 0, 0}, '{0, 0, 0, 0, 0, 0}, ErrProfileEmptyRow};
      cases.push_back(c);
      c = '{3, '{0, 0, 0, 0, 0, 0}, '{3, 5, 3, 0, 0, 0}, '{0, 1, 9, 0, 0, 0}, ErrProfileDuplicate};
      cases.push_back(c);
      c = '{4, '{0, 1, 1, 1, 0, 0}, '{0, 0, 2, 0, 0, 0}, '{0, 0, 0, 4, 0, 0}, ErrProfileDuplicate};
      cases.push_back(c);
      foreach (cases[k]) begin
        reg_write(RegProfGeom, geom_word(4, 24, 32));
        reg_write(RegProfCmd, prof_cmd(4, CmdOpen));
        on_prof_open(4);
        for (int e = 0; e < cases[k].n; e++) begin
          logic [31:0] w;
          w = entry_word(cases[k].row[e], cases[k].col[e], cases[k].shift[e]);
          if (e < cases[k].n - 1) reg_write(RegProfEntry, w);
          else reg_write_refused(RegProfEntry, w, cases[k].code, w[23:0], "bad entry");
        end
        reg_expect(RegProfStatus, 32'h34, 32'h3F, "PROF_STATUS after a refused entry");
        reg_write_refused(RegProfCmd, prof_cmd(4, CmdCommit), ErrProfileState, prof_cmd(4, CmdCommit
                          ) & 32'hFF_FFFF, "commit of a failed load");
        reg_write(RegProfCmd, prof_cmd(4, CmdAbort));
        on_prof_abort(4);
        reg_expect(RegProfStatus, 32'h0, 32'h30, "PROF_STATUS after abort");
        drain_log();
      end
    end

    // Commit with the last block row missing
    reg_write(RegProfGeom, geom_word(4, 24, 32));
    reg_write(RegProfCmd, prof_cmd(4, CmdOpen));
    on_prof_open(4);
    for (int r = 0; r < 3; r++) reg_write(RegProfEntry, entry_word(r, r, r));
    reg_expect(RegProfStatus, {5'b0, 11'd3, 16'h0014}, 32'h07FF_003F, "PROF_STATUS count");
    reg_write_refused(RegProfCmd, prof_cmd(4, CmdCommit), ErrProfileEmptyRow, 24'd2,
                      "commit with an empty last row");
    reg_write(RegProfCmd, prof_cmd(4, CmdAbort));
    on_prof_abort(4);
    reg_expect(RegProfValid, 32'h0000_000C, '1, "PROF_VALID after refused loads");
    drain_log_all();
    check_log();

    // Commands without an open load, command 0 and an empty COMMIT
    note("prof_load: command refusals");
    reg_write_refused(RegProfCmd, prof_cmd(4, CmdAbort), ErrProfileState, prof_cmd(4, CmdAbort
                      ) & 32'hFF_FFFF, "abort with no load open");
    reg_write_refused(RegProfCmd, prof_cmd(4, CmdCommit), ErrProfileState, prof_cmd(4, CmdCommit
                      ) & 32'hFF_FFFF, "commit with no load open");
    reg_write_refused(RegProfCmd, prof_cmd(4, 2'd0), ErrProfileState, prof_cmd(4, 2'd0),
                      "command 0");
    reg_write(RegProfGeom, geom_word(4, 24, 32));
    reg_write(RegProfCmd, prof_cmd(4, CmdOpen));
    on_prof_open(4);
    reg_write_refused(RegProfCmd, prof_cmd(4, CmdCommit), ErrProfileEmptyRow, 24'd0,
                      "commit with no entries");
    reg_write_refused(RegProfCmd, prof_cmd(4, 2'd0), ErrProfileState, prof_cmd(4, 2'd0),
                      "command 0 with a load open");

    // A failed load still checks entries, and only a refused entry fails it
    reg_write_refused(RegProfEntry, entry_word(1, 0, 0), ErrProfileEmptyRow, entry_word(1, 0, 0
                      ) & 32'hFF_FFFF, "first entry not in row 0");
    reg_write(RegProfEntry, entry_word(0, 0, 0));
    reg_write_refused(RegProfEntry, entry_word(0, 30, 0), ErrProfileEntry, entry_word(0, 30, 0
                      ) & 32'hFF_FFFF, "column outside a failed load");
    reg_expect(RegProfStatus, 32'h34, 32'h3F, "PROF_STATUS of a failed load");

    // ABORT ignores the profile field and clears the failed bit
    reg_write(RegProfCmd, prof_cmd(9, CmdAbort));
    on_prof_abort(4);
    reg_expect(RegProfStatus, 32'h4, 32'h3F, "PROF_STATUS after aborting a failed load");

    // COMMIT ignores the profile field, and PROF_STATUS keeps the last load
    reg_write(RegProfGeom, geom_word(z32_prof.mb, z32_prof.nb, z32_prof.z));
    reg_write(RegProfCmd, prof_cmd(4, CmdOpen));
    on_prof_open(4);
    foreach (z32_prof.entry_row[e]) begin
      reg_write(RegProfEntry, entry_word(
                z32_prof.entry_row[e], z32_prof.entry_col[e], z32_prof.entry_shift[e]));
    end
    reg_write(RegProfCmd, prof_cmd(11, CmdCommit));
    on_prof_commit(4, z32_prof);
    reg_expect(RegProfStatus, {5'b0, 11'(z32_prof.entry_row.size()), 16'h0004}, 32'h07FF_003F,
               "PROF_STATUS after commit");
    reg_expect(RegProfValid, 32'h0000_001C, '1, "PROF_VALID after a commit naming another profile");
    drain_log_all();
    check_log();

    // Addresses that are not a multiple of four are unmapped
    begin
      logic [31:0] data;
      bit slverr;
      apb_op(0, RegProfStatus + 12'h2, '0, data, slverr);
      if (!slverr) fail("apb: unaligned read not refused");
      expect_log(ErrApbUnmapped, {11'b0, 1'b0, RegProfStatus + 12'h2});
      reg_write_refused(RegHardCtrl + 12'h1, 32'h5, ErrApbUnmapped, {
                        11'b0, 1'b1, RegHardCtrl + 12'h1}, "unaligned write");
      reg_expect(RegHardCtrl, 32'h10, '1, "HARD_CTRL after an unaligned write");
    end

    // A descriptor on an open profile is refused, and works after the load
    note("prof_load: descriptors on an open profile");
    reg_write(RegProfGeom, geom_word(z32_prof.mb, z32_prof.nb, z32_prof.z));
    reg_write(RegProfCmd, prof_cmd(2, CmdOpen));
    on_prof_open(2);
    reg_expect(RegProfValid, 32'h0000_0018, '1, "PROF_VALID with profile 2 open");
    void'(submit(2, "z32", 0));
    void'(submit(6, "z32", 1));
    void'(submit(4, "z32", 2, DiesClean));
    wait_jobs(20000, "open profile");
    reg_write(RegProfCmd, prof_cmd(2, CmdAbort));
    on_prof_abort(2);
    load_profile(2, z32_prof);
    for (int i = 0; i < 4; i++) void'(submit(2, "z32", i, DiesClean));
    wait_jobs(50000, "reloaded profile");
    require(count_where(0, 65536, StatusDescError) == 2, "two DESC_ERROR completions");
    require(count_where(0, 65536, StatusOk) == 5, "five OK completions");
    check_idle("prof_load");
  endtask

  // Clean reads decode in zero iterations
  static task test_clean();
    int from;
    set_noise();
    start_block();
    from = first_tag();
    for (int i = 0; i < 24; i++) begin
      void'(submit(i % 2, i % 2 ? "z32" : big_name, i, group_die(DiesClean)));
    end
    wait_jobs();
    require(count_where(from, first_tag(), StatusOk) == 24, "24 OK completions");
    for (int t = from; t < first_tag(); t++) begin
      if (jobs[t].completed && jobs[t].cpl.iterations != 0) begin
        fail($sformatf("clean: tag 0x%04x took %0d iterations", t, jobs[t].cpl.iterations));
      end
    end
    check_idle("clean");
  endtask

  // Reads with errors that the hard decoder corrects, under several settings
  static task test_correctable();
    int from;
    set_noise();
    start_block();
    from = first_tag();
    for (int i = 0; i < 30; i++) begin
      if (i % 3 == 0) void'(submit(1, "z32", i, group_die(DiesNoisy)));
      else void'(submit(0, big_name, i, group_die(DiesMild)));
    end
    wait_jobs();
    require(count_where(from, first_tag(), StatusOk, 1) >= 12,
            "at least 12 OK completions after iterations");

    // Retention drift read at the descriptor's offsets and at offsets that follow the drift
    note("correctable: drifted pages");
    from = first_tag();
    for (int i = 0; i < 8; i++) begin
      desc_t d;
      d = submit(i % 2, i % 2 ? "z32" : big_name, 80 + i, group_die(DiesClean), 3, 0);
      d.offsets = i < 4 ? '0 : ks_nand_pkg::tracking_offsets(d.die, d.page_type, 3);
      jobs[int'(d.tag)].desc = d;
      u_desc.push(d);
    end
    wait_jobs();
    for (int t = from + 4; t < from + 8; t++) begin
      if (jobs[t].cpl.status != StatusOk || jobs[t].cpl.iterations > 1) begin
        fail($sformatf(
             "correctable: tag 0x%04x read with tracking offsets ended %0d after %0d iterations",
             t,
             jobs[t].cpl.status,
             jobs[t].cpl.iterations
             ));
      end
    end

    // Fewer iterations and stricter thresholds
    reg_write(RegHardCtrl, 32'h3);
    reg_write(RegHardThresh0, 32'h8765_4333);
    from = first_tag();
    for (int i = 0; i < 12; i++) void'(submit(0, big_name, 40 + i, group_die(DiesMild)));
    wait_jobs();

    // Relaxed thresholds and a long limit
    reg_write(RegHardCtrl, 32'h40);
    reg_write(RegHardThresh0, 32'h8765_4321);
    reg_write(RegHardThresh1, 32'h0000_9999);
    for (int i = 0; i < 8; i++) void'(submit(1, "z32", 60 + i, group_die(DiesNoisy)));
    wait_jobs();

    // An iteration limit of zero fails every frame with errors
    reg_write(RegHardCtrl, 32'h0);
    from = first_tag();
    for (int i = 0; i < 6; i++) void'(submit(0, big_name, 70 + i, group_die(DiesMild)));
    wait_jobs();
    require(count_where(from, first_tag(), StatusUncorrectable) >= 3,
            "frames with errors fail at an iteration limit of zero");
    reg_write(RegHardCtrl, 32'h10);
    reg_write(RegHardThresh0, 32'h8765_4322);
    reg_write(RegHardThresh1, 32'h0000_CBA9);
    check_idle("correctable");
  endtask

  // Reads with too many errors complete UNCORRECTABLE with nothing written
  static task test_uncorrectable();
    int from;
    set_noise();
    start_block();
    from = first_tag();
    for (int i = 0; i < 16; i++) begin
      void'(submit(i % 2, i % 2 ? "z32" : big_name, i, group_die(DiesBad)));
    end
    wait_jobs();
    require(count_where(from, first_tag(), StatusUncorrectable, 1) >= 8,
            "at least 8 UNCORRECTABLE completions");
    check_idle("uncorrectable");
  endtask

  // Small and large lifting factors interleaved on every decoder
  static task test_mixed_z();
    string names[5];
    int from;
    set_noise();
    start_block();
    names = '{big_name, "z32", "dense_z32", "z48", "mixed_z64"};
    for (int p = 2; p < 5; p++) load_profile(p, get_profile(names[p]));

    // The dense profile has 448 codeword bits, so lower the erased threshold below N / 2
    reg_write(RegErasedThresh, 32'h20);
    from = first_tag();
    for (int i = 0; i < 60; i++) begin
      int p;
      p = (i % 4 == 3) ? 2 + (i / 4) % 3 : i % 2;
      void'(submit(p, names[p], i, group_die(p == 0 ? DiesMild : DiesNoisy)));
    end
    wait_jobs();
    require(count_where(from, first_tag(), StatusOk, 1) >= 20, "20 corrected frames");
    reg_write(RegErasedThresh, 32'h100);
    check_idle("mixed_z");
  endtask

  // A lifting factor of 48 with a partial last payload beat and plane padding
  static task test_z48();
    ref_profile p;
    ref_cw_set set;
    int from;
    set_noise();
    start_block(0);
    p   = get_profile("z48");
    set = get_codewords("z48");
    load_profile(3, p);
    from = first_tag();
    for (int i = 0; i < 16; i++) begin
      void'(submit(3, "z48", i, group_die(i % 2 ? DiesNoisy : DiesClean)));
    end

    // Padding past N carries garbage, which the block must ignore
    for (int i = 0; i < 4; i++) begin
      ref_word_t cw[];
      ref_word_t plane[];
      set.get(20 + i, cw);
      plane = new[cw.size()] (cw);
      plane[plane.size()-1] |= ~ref_lane_mask(p.n_bits() % BeatW) & stim_beat();
      void'(submit_forced(3, "z48", plane, cw));
    end

    // An erased plane with zero padding stays erased at a low threshold
    reg_write(RegErasedThresh, 32'h10);
    for (int i = 0; i < 2; i++) begin
      ref_word_t plane[];
      ref_word_t none [];
      plane = new[p.plane_beats()];
      foreach (plane[b]) plane[b] = '1;
      plane[plane.size()-1] &= ref_lane_mask(p.n_bits() % BeatW);
      void'(submit_forced(3, "z48", plane, none));
    end
    wait_jobs();
    require(count_where(from, first_tag(), StatusOk) >= 12, "12 OK z48 frames");
    require(count_where(from, first_tag(), StatusErased) == 2, "2 erased z48 frames");
    reg_write(RegErasedThresh, 32'h100);
    check_idle("z48");
  endtask

  // Every DESC_ERROR cause, and the order in which they are checked
  static task test_desc_error();
    desc_case_t cases[$];
    int tags[$];
    int from;
    set_noise();
    start_block();

    // One cause each, pairs that test the order, and valid stripe fields
    cases = '{
        '{9, -1, 0, 0, 0, 0, DescBadProfile},
        '{-1, -1, 8, 0, 0, 0, DescBadAlign},
        '{-1, -1, 16, 0, 0, 0, DescBadAlign},
        '{-1, -1, 1, 0, 0, 0, DescBadAlign},
        '{-1, -1, 0, 1, 0, 0, DescBadStripe},
        '{-1, -1, 0, 33, 0, 0, DescBadStripe},
        '{-1, -1, 0, 63, 0, 0, DescBadStripe},
        '{-1, -1, 0, 4, 4, 0, DescBadStripe},
        '{-1, -1, 0, 8, 0, NumDies - 7, DescBadStripe},
        '{12, -1, 4, 0, 0, 0, DescBadProfile},
        '{-1, -1, 1, 1, 0, 0, DescBadAlign},
        '{13, -1, 0, 1, 0, 0, DescBadProfile},
        '{-1, -1, 0, 4, 3, NumDies - 4, DescOk},
        '{-1, -1, 0, 32, 31, 0, DescOk},
        '{-1, -1, 0, 2, 0, 5, DescOk},
        '{-1, -1, 0, 0, 7, 100, DescOk}
    };

    // A die past the build's range exists only on the client build
    if (NumDies < 128) begin
      cases.push_back('{-1, NumDies, 0, 0, 0, 0, DescBadDie});
      cases.push_back('{-1, 127, 0, 0, 0, 0, DescBadDie});
      cases.push_back('{-1, NumDies + 3, 4, 1, 0, 0, DescBadDie});
      cases.push_back('{14, NumDies, 0, 0, 0, 0, DescBadProfile});
    end

    from = first_tag();
    foreach (cases[k]) begin
      desc_t d;
      d = submit(k % 2, k % 2 ? "z32" : big_name, k, group_die(DiesClean), 0, 0);
      if (cases[k].profile >= 0) d.profile = ProfileW'(cases[k].profile);
      if (cases[k].die >= 0) d.die = DieW'(cases[k].die);
      d.dest += longint'(cases[k].dest_add);
      d.stripe_width = StripeWidthW'(cases[k].width);
      d.member_index = MemberW'(cases[k].member);
      d.stripe_first_die = DieW'(cases[k].first_die);
      jobs[int'(d.tag)].desc = d;
      tags.push_back(int'(d.tag));
      u_desc.push(d);
    end
    wait_jobs();

    // Cross-check the expected causes against the model
    foreach (cases[k]) begin
      ref_job j;
      j = jobs[tags[k]];
      if (j.cause != cases[k].cause) begin
        fail($sformatf(
             "desc_error: case %0d model cause %0d, table cause %0d", k, j.cause, cases[k].cause));
      end
      if ((j.cpl.status == StatusDescError) != (cases[k].cause != DescOk)) begin
        fail($sformatf("desc_error: case %0d completed with status %0d", k, j.cpl.status));
      end
    end
    check_idle("desc_error");
  endtask

  static function void erased_plane(ref_profile p, int zeros, output ref_word_t plane[]);
    int placed[int];
    plane = new[p.plane_beats()];
    foreach (plane[b]) plane[b] = '1;
    while (placed.size() < zeros) begin
      int i;
      i = stim_range(p.n_bits() - 1);
      if (!placed.exists(i)) begin
        placed[i] = 1;
        plane[i/BeatW][i%BeatW] = 1'b0;
      end
    end
  endfunction

  // Erased pages at and around the threshold
  static task test_erased();
    ref_word_t plane[];
    ref_word_t none[];
    int from;
    set_noise();
    start_block();
    from = first_tag();
    begin
      int zeros[6] = '{0, 1, 100, 256, 257, 400};
      foreach (zeros[i]) begin
        erased_plane(get_profile(big_name), zeros[i], plane);
        void'(submit_forced(0, big_name, plane, none));
        erased_plane(get_profile("z32"), zeros[i] > 200 ? zeros[i] - 100 : zeros[i], plane);
        void'(submit_forced(1, "z32", plane, none));
      end
    end

    // A wordline that was never programmed reads as erased
    for (int i = 0; i < 4; i++) begin
      desc_t d;
      d = submit(i % 2, i % 2 ? "z32" : big_name, i, group_die(DiesMild), 0, 0);
      ks_nand_pkg::erase_wordline(d.die, d.row, d.cw_index);
      jobs[int'(d.tag)].codeword = none;
      u_desc.push(d);
    end
    wait_jobs();

    // A lower threshold
    reg_write(RegErasedThresh, 32'h5);
    for (int z = 3; z < 8; z++) begin
      erased_plane(get_profile("z32"), z, plane);
      void'(submit_forced(1, "z32", plane, none));
    end
    wait_jobs();
    reg_write(RegErasedThresh, 32'h0);
    for (int z = 0; z < 2; z++) begin
      erased_plane(get_profile(big_name), z, plane);
      void'(submit_forced(0, big_name, plane, none));
    end
    wait_jobs();
    require(count_where(from, first_tag(), StatusErased) >= 14, "14 erased pages");
    reg_write(RegErasedThresh, 32'h100);
    check_idle("erased");
  endtask

  // Many reads that end without a decoder load, then normal traffic
  static task test_erased_run();
    int kind;
    ref_word_t plane[];
    ref_word_t none[];
    int from;
    set_noise();
    start_block();
    reg_expect(RegSlotStatus, NumSlots, 32'h3FF, "SLOT_STATUS at start");
    log_drain_on = 1;
    for (int batch = 0; batch < (2 * NumSlots + 23) / 24; batch++) begin
      for (int i = 0; i < 24; i++) begin
        desc_t d;
        int p;
        p = stim_range(1);
        kind = stim_range(3);
        case (kind)
          0: begin
            erased_plane(get_profile(p ? "z32" : big_name), stim_range(20), plane);
            void'(submit_forced(p, p ? "z32" : big_name, plane, none));
          end
          1: begin
            d = submit(p, p ? "z32" : big_name, i, group_die(DiesClean), 0, 0);
            u_chan.set_fault(int'(d.row), FaultErrorBeat, stim_range(
                             get_profile(p ? "z32" : big_name).plane_beats() - 1));
            u_desc.push(d);
          end
          2: begin
            d = submit(p, p ? "z32" : big_name, i, group_die(DiesClean), 0, 0);
            u_chan.set_fault(int'(d.row), FaultShortPlane, stim_range(
                             get_profile(p ? "z32" : big_name).plane_beats() - 2));
            u_desc.push(d);
          end
          default: begin
            d = submit(p, p ? "z32" : big_name, i, group_die(DiesClean), 0, 0);
            u_chan.set_fault(int'(d.row), FaultLongPlane, stim_range(6, 1));
            u_desc.push(d);
          end
        endcase
      end
      wait_jobs();
      drain_log();
    end
    log_drain_on = 0;
    reg_expect(RegSlotStatus, NumSlots, 32'h3FF, "SLOT_STATUS after the run");
    from = first_tag();
    for (int i = 0; i < 24; i++)
      void'(submit(i % 2, i % 2 ? "z32" : big_name, i, group_die(DiesClean)));
    wait_jobs();
    require(count_where(from, first_tag(), StatusOk) == 24, "normal traffic after the run");
    check_idle("erased_run");
  endtask

  // Error beats at the start, middle and end of a plane
  static task test_flash_error();
    int from;
    set_noise();
    start_block();
    from = first_tag();
    for (int i = 0; i < 36; i++) begin
      desc_t d;
      int p;
      int beats;
      p = i % 2;
      beats = get_profile(p ? "z32" : big_name).plane_beats();
      d = submit(p, p ? "z32" : big_name, i, group_die(DiesMild), 0, 0);
      case (i % 4)
        0: u_chan.set_fault(int'(d.row), FaultErrorBeat, 0);
        1: u_chan.set_fault(int'(d.row), FaultErrorBeat, beats - 1);
        2: u_chan.set_fault(int'(d.row), FaultErrorBeat, stim_range(beats - 1));
        default: ;
      endcase
      u_desc.push(d);
      if (i % 12 == 11) begin
        wait_jobs();
        drain_log();
      end
    end
    wait_jobs();
    require(count_where(from, first_tag(), StatusFlashError) == 27, "27 FLASH_ERROR completions");
    check_idle("flash_error");
  endtask

  // Short and long planes
  static task test_wrong_length();
    int from;
    set_noise();
    start_block();
    from = first_tag();
    for (int i = 0; i < 40; i++) begin
      desc_t d;
      int p;
      int beats;
      p = i % 2;
      beats = get_profile(p ? "z32" : big_name).plane_beats();
      d = submit(p, p ? "z32" : big_name, i, group_die(DiesMild), 0, 0);
      case (i % 5)
        0: u_chan.set_fault(int'(d.row), FaultShortPlane, 0);
        1: u_chan.set_fault(int'(d.row), FaultShortPlane, beats - 2);
        2: u_chan.set_fault(int'(d.row), FaultLongPlane, 1);
        3: u_chan.set_fault(int'(d.row), FaultLongPlane, stim_range(9, 2));
        default: ;
      endcase
      u_desc.push(d);
      if (i % 10 == 9) begin
        wait_jobs();
        drain_log();
      end
    end
    wait_jobs();
    require(count_where(from, first_tag(), StatusFlashError) == 32, "32 FLASH_ERROR completions");
    check_idle("wrong_length");
  endtask

  // Stale and unexpected beats are dropped and logged
  static task test_stale_beats();
    int from;
    set_noise();
    start_block();
    from = first_tag();
    for (int i = 0; i < 40; i++) begin
      desc_t d;
      int p;
      int beats;
      p = i % 2;
      beats = get_profile(p ? "z32" : big_name).plane_beats();
      d = submit(p, p ? "z32" : big_name, i, group_die(p ? DiesNoisy : DiesMild), 0, 0);
      case (i % 4)
        0: u_chan.set_fault(int'(d.row), FaultStaleBeat, stim_range(beats - 2));
        1: u_chan.set_fault(int'(d.row), FaultWrongPlane, stim_range(beats - 2));
        default: ;
      endcase
      u_desc.push(d);

      // Beats for contexts that have no read
      if (i % 5 == 0) begin
        read_tag_t tag;
        tag.ctx = CtxW'(HostCtx + stim_range(MemberCtx - 1));
        tag.seq = SeqW'(stim_word());
        u_chan.inject(tag, 0, stim_range(1), stim_range(1));
      end
      if (i % 7 == 0) begin
        read_tag_t tag;
        tag.ctx = CtxW'(511 - stim_range(100));
        tag.seq = SeqW'(stim_word());
        u_chan.inject(tag, stim_range(7), 1, stim_range(1));
      end
      if (i % 10 == 9) begin
        wait_jobs();
        drain_log();
      end
    end
    wait_jobs();
    require(count_where(from, first_tag(), StatusOk) >= 30, "traffic survives stray beats");
    require(count_where(from, first_tag(), StatusFlashError) == 0, "stray beats end no read");
    check_idle("stale_beats");
  endtask

  // Write responses with SLVERR and DECERR
  static task test_write_error();
    int from;
    set_noise();
    start_block();
    from = first_tag();
    for (int i = 0; i < 30; i++) begin
      desc_t d;
      int p;
      int bytes;
      p = i % 2;
      bytes = get_profile(p ? "z32" : big_name).payload_bytes();
      d = submit(p, p ? "z32" : big_name, i, group_die(DiesClean));
      case (i % 3)
        0: begin
          longint unsigned line;
          line = d.dest + 32 * longint'(stim_range((bytes - 1) / 32));
          u_mem.add_error_range(line, line + 32, (i % 2) ? 2'b10 : 2'b11);
        end
        default: ;
      endcase
      if (i % 10 == 9) begin
        wait_jobs();
        drain_log();
      end
    end
    wait_jobs();

    // A burst counted from now fails, whichever job it belongs to
    u_mem.err_burst_number = longint'(u_mem.bursts) + 7;
    for (int i = 0; i < 6; i++) void'(submit(0, big_name, i, group_die(DiesClean)));
    wait_jobs();

    // Slow write responses keep many bursts outstanding
    note("write_error: slow write responses");
    u_mem.b_delay_min = 100;
    u_mem.b_delay_max = 400;
    for (int i = 0; i < 12; i++) void'(submit(0, big_name, i, group_die(DiesClean)));
    wait_jobs();
    require(u_mem.max_outstanding >= 4, $sformatf(
            "%0d bursts outstanding at most", u_mem.max_outstanding));
    u_mem.b_delay_min = 1;
    u_mem.b_delay_max = 12;
    u_mem.clear_errors();
    require(count_where(from, first_tag(), StatusWriteError) == 11, "11 WRITE_ERROR completions");
    check_idle("write_error");
  endtask

  // Planes that converge to a wrong codeword must fail on the CRC
  static task test_miscorrect();
    string names[$];
    int from;
    start_block();
    names.push_back("z32");
    if (BuildMaxZ >= 256) names.push_back("ent_z256");
    from = first_tag();
    foreach (names[n]) begin
      ref_cw_set wrong;
      ref_cw_set good;
      int unsigned index[$];
      int number;
      number = names[n] == "z32" ? 1 : 0;
      wrong  = ref_load_cw({cases_dir, "/", names[n], "_wrong.cw"});
      ref_load_index({cases_dir, "/", names[n], "_wrong.idx"}, index);
      good = get_codewords(names[n]);
      for (int k = 0; k < int'(wrong.count); k++) begin
        ref_word_t plane[];
        ref_word_t cw[];
        ref_hard_result_t r;
        wrong.get(k, plane);
        good.get(index[k], cw);
        r = ref_hard_decode(get_profile(names[n]), plane, 16, ref_default_thresh());
        if (!r.converged || ref_payload_crc_ok(get_profile(names[n]), r.bits)) begin
          fail($sformatf("case: %s_wrong plane %0d does not miscorrect in the model", names[n], k));
        end
        void'(submit_forced(number, names[n], plane, cw));

        // The same plane with a write error completes WRITE_ERROR
        if (k == 0) begin
          desc_t d;
          d = submit_forced(number, names[n], plane, cw);
          u_mem.add_error_range(d.dest, d.dest + 32);
        end
      end
    end
    wait_jobs();
    require(count_where(from, first_tag(), StatusUncorrectable) >= 8,
            "miscorrections complete UNCORRECTABLE");
    require(count_where(from, first_tag(), StatusOk) == 0, "no miscorrection completes OK");
    u_mem.clear_errors();
    check_idle("miscorrect");
  endtask

  // An OPEN of a profile in use is refused, and a reload takes effect
  static task test_reload();
    int from;
    int held;
    set_noise();
    start_block();
    from = first_tag();
    u_chan.hold_all = 1;
    held = 0;
    for (int i = 0; i < 6; i++) begin
      void'(submit(1, "z32", i, group_die(DiesNoisy)));
      held++;
      if (BuildMaxZ >= 256) begin
        void'(submit(0, big_name, i, group_die(DiesMild)));
        held++;
      end
    end
    wait_reads_held(held);
    note($sformatf("reload: %0d reads held", held));
    reg_expect(RegProfValid, BuildMaxZ >= 256 ? 32'h0003_0003 : 32'h0002_0003, '1,
               "PROF_VALID with jobs in flight");
    reg_write(RegProfGeom, geom_word(4, 24, 32));
    reg_write_refused(RegProfCmd, prof_cmd(1, CmdOpen), ErrProfileBusy, 24'd1,
                      "open of a profile in use");
    if (BuildMaxZ >= 256) begin
      reg_write_refused(RegProfCmd, prof_cmd(0, CmdOpen), ErrProfileBusy, 24'd0,
                        "open of a profile in use");
    end
    reg_expect(RegProfStatus, 32'h0, 32'h10, "no load open after a busy refusal");
    u_chan.release_all();
    wait_jobs();
    repeat (100) @(posedge clk);
    reg_expect(RegProfValid, 32'h0000_0003, '1, "PROF_VALID after the jobs");

    // Reload under the same numbers with other matrices
    note("reload: jobs done, reloading");
    load_profile(1, get_profile("z32_b"));
    if (BuildMaxZ >= 256) load_profile(0, get_profile("ent_z256_b"));
    for (int i = 0; i < 16; i++) begin
      if (i % 2 == 0 || BuildMaxZ < 256) void'(submit(1, "z32_b", i, group_die(DiesNoisy)));
      else void'(submit(0, "ent_z256_b", i, group_die(DiesMild)));
    end
    wait_jobs();
    require(count_where(from, first_tag(), StatusOk, 1) >= 10, "reloaded profiles decode");
    check_idle("reload");
  endtask

  // More jobs than usable slots with a slow channel
  static task test_slot_pressure();
    int total;
    int unsigned reserve;
    int unsigned low_free;
    logic [31:0] data;
    set_noise();
    start_block();
    reserve = NumSlots - 8 - 12;
    reg_write(RegSlotReserve, {7'b0, 9'd8, 7'b0, 9'(reserve)});

    // Keep failed reads out of recovery, whose reads may use the reserve
    reg_write(AddrReadBudget, 32'h1);
    u_chan.latency_min = '{800, 1200};
    u_chan.latency_max = '{1600, 2400};
    total = 2 * HostCtx + 16;
    for (int i = 0; i < total; i++) begin
      if (i % 16 == 0) void'(submit(0, big_name, i, group_die(DiesMild)));
      else void'(submit(1, "z32", i, group_die(DiesNoisy)));
    end

    // Sample the free slot count while jobs wait for slots
    low_free = NumSlots;
    repeat (20) begin
      repeat (1000) @(posedge clk);
      reg_read(RegSlotStatus, data);
      if (data[9:0] < low_free) low_free = data[9:0];
    end
    require(low_free >= reserve + 8, $sformatf(
            "normal reads kept off the reserves (low %0d)", low_free));
    require(low_free <= reserve + 8 + 2, $sformatf("unreserved slots all used (low %0d)", low_free
            ));
    wait_jobs(2_000_000);
    reg_write(RegSlotReserve, 32'h0008_0008);
    reg_write(AddrReadBudget, 32'hC);
    check_idle("slot_pressure");
  endtask

  // Every host context busy at once
  static task test_max_inflight();
    int unsigned sent;
    start_block();
    u_chan.hold_all = 1;
    for (int i = 0; i < int'(HostCtx) + 4; i++) begin
      if (i % 8 == 0) void'(submit(0, big_name, i, group_die(DiesClean)));
      else void'(submit(1, "z32", i, group_die(DiesClean)));
    end
    wait_reads_held(HostCtx);
    repeat (500) @(posedge clk);
    sent = u_desc.sent;
    require(sent == HostCtx, $sformatf("%0d descriptors taken with every context busy", sent));
    require(desc_ready === 1'b0, "desc_ready_o low with every context busy");
    reg_expect(RegStatus, HostCtx, 32'h03FF_03FF, "STATUS with every context busy");
    reg_expect(RegSlotStatus, NumSlots - HostCtx, 32'h3FF, "SLOT_STATUS with every read held");
    u_chan.release_all();
    wait_jobs();
    check_idle("max_inflight");
  endtask

  // A read answered after its timeout holds its context until the plane lands
  static task test_timeout();
    desc_t a;
    desc_t b;
    int ctx_a;
    int unsigned sent;
    set_noise();
    start_block();
    reg_write(RegReadTimeout, 32'h4);

    // Job A times out while its read is held
    a = submit(1, "z32", 0, group_die(DiesClean), 0, 0);
    u_chan.hold_row(int'(a.row));
    u_desc.push(a);
    while (!jobs[int'(a.tag)].completed && cycle < watchdog_limit) @(posedge clk);
    if (jobs[int'(a.tag)].cpl.status != StatusFlashError) begin
      fail("timeout: job A did not complete FLASH_ERROR");
    end
    ctx_a = jobs[int'(a.tag)].ctx;
    reg_write(RegReadTimeout, 32'h0);
    repeat (50) @(posedge clk);
    reg_expect(RegStatus, 32'h0001_0000, 32'h03FF_0000, "STATUS with A's context held");

    // Fill every other context with reads that wait
    note($sformatf("timeout: job A timed out on context %0d", ctx_a));
    u_chan.hold_all = 1;
    for (int i = 1; i < int'(HostCtx); i++) void'(submit(1, "z32", i, group_die(DiesClean)));
    wait_reads_held(HostCtx);
    u_chan.hold_all = 0;
    reg_expect(RegStatus, 32'h0001_0000, 32'h03FF_0000, "STATUS with A held and others busy");

    // Job B waits for A's context
    note("timeout: every other context busy");
    sent = u_desc.sent;
    b = submit(1, "z32", 7, group_die(DiesNoisy));
    repeat (2000) @(posedge clk);
    require(u_desc.sent == sent, "job B waits while A's context is held");
    u_chan.release_row(int'(a.row));
    while (!jobs[int'(b.tag)].completed && cycle < watchdog_limit) @(posedge clk);
    require(jobs[int'(b.tag)].ctx == ctx_a, $sformatf(
            "job B took context %0d, A's was %0d", jobs[int'(b.tag)].ctx, ctx_a));
    u_chan.release_all();
    wait_jobs();

    // A late read that ends with an error beat frees its context without a log entry
    note("timeout: late read ending in an error beat");
    reg_write(RegReadTimeout, 32'h2);
    a = submit(0, big_name, 3, group_die(DiesClean), 0, 0);
    u_chan.hold_row(int'(a.row));
    u_chan.set_fault(int'(a.row), FaultErrorBeat, 5);
    u_desc.push(a);
    wait_jobs(20000, "late error beat");
    reg_expect(RegStatus, 32'h0001_0000, 32'h03FF_0000, "STATUS with the late read held");
    u_chan.release_row(int'(a.row));
    wait_channel_idle();
    reg_write(RegReadTimeout, 32'h3E8);
    check_idle("timeout");
  endtask

  // Reset with reads and bursts in flight, then traffic from the first cycle
  static task test_reset_mid();
    int from;
    set_noise();
    for (int round = 0; round < 2; round++) begin
      longint unsigned done_before;
      int extra;
      start_block();
      done_before = completions;
      u_mem.w_ready_percent = 15;
      u_mem.aw_ready_percent = 30;
      u_chan.latency_min = '{100, 200};
      u_chan.latency_max = '{3000, 4000};
      for (int i = 0; i < 40; i++) begin
        void'(submit(i % 2, i % 2 ? "z32" : big_name, i, group_die(DiesMild)));
      end

      // One read never ends and holds its context until the reset
      begin
        desc_t d;
        d = submit(1, "z32", 50, group_die(DiesClean), 0, 0);
        u_chan.hold_row(int'(d.row));
        u_desc.push(d);
      end

      // Wait for completions, bursts and reads all in flight. Top up the reads whenever the
      // channel drains to two, because the slow write port lets every read return before the
      // fifth completion.
      repeat ($urandom_range(200)) @(posedge clk);
      extra = 0;
      while (!(completions > done_before + 4 && u_mem.outstanding() > 0 &&
               u_chan.in_flight() > 2) && cycle < watchdog_limit) begin
        if (u_chan.in_flight() <= 2 && u_desc.queued() == 0 && extra < 40) begin
          void'(submit(extra % 2, extra % 2 ? "z32" : big_name, 60 + extra, group_die(DiesMild)));
          extra++;
        end
        @(posedge clk);
      end

      // Reset, then present an access and a descriptor in the first cycle after it
      note($sformatf(
           "reset_mid: reset with %0d reads and %0d bursts in flight, %0d jobs added",
           u_chan.in_flight(),
           u_mem.outstanding(),
           extra
           ));
      @(negedge clk);
      rst_n = 0;
      repeat (3) @(negedge clk);
      u_apb.idle_max = 0;
      u_desc.gap_percent = 0;
      void'(submit(0, big_name, 1, group_die(DiesClean)));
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
      u_mem.w_ready_percent = 80;
      u_mem.aw_ready_percent = 80;
      wait_jobs(20000, "after reset");
      check_idle("after reset");

      // Traffic after the reset is checked as usual
      load_profile(0, get_profile(big_name));
      load_profile(1, get_profile("z32"));
      from = first_tag();
      for (int i = 0; i < 20; i++) begin
        void'(submit(i % 2, i % 2 ? "z32" : big_name, i, group_die(DiesMild)));
      end
      wait_jobs();
      require(count_where(from, first_tag(), StatusOk) >= 16, "traffic after reset");
      check_idle("reset_mid");
    end
  endtask

  // Random traffic with every kind of error on a fixed seed
  static task test_random_mix();
    int kind;
    string names[5];
    int total;
    set_noise();
    start_block();
    names = '{big_name, "z32", "dense_z32", "z48", "mixed_z64"};
    for (int p = 2; p < 5; p++) load_profile(p, get_profile(names[p]));
    u_chan.latency_min = '{300, 600};
    u_chan.latency_max = '{3000, 5000};
    u_cpl.ready_percent = 50;
    u_mem.aw_ready_percent = 60;
    u_mem.w_ready_percent = 70;
    u_chan.req_ready_percent = 60;
    u_chan.beat_valid_percent = 70;
    log_drain_on = 1;
    reg_write(RegErasedThresh, 32'h30);
    churn_on = 1;
    total = BuildMaxZ >= 256 ? 320 : 200;
    for (int i = 0; i < total; i++) begin
      desc_t d;
      int p;
      int beats;
      int roll;
      int die;
      p = stim_range(9) < 3 ? 0 : 1 + stim_range(3);
      beats = get_profile(names[p]).plane_beats();
      roll = stim_range(99);
      die = stim_range(NumDies - 1);
      if (roll < 3) begin
        ref_word_t plane[];
        ref_word_t none [];
        erased_plane(get_profile(names[p]), stim_range(30), plane);
        void'(submit_forced(p, names[p], plane, none));
        continue;
      end
      if (roll < 5) begin
        ref_cw_set wrong;
        ref_cw_set good;
        int unsigned index[$];
        ref_word_t plane[];
        ref_word_t cw[];
        int k;
        wrong = ref_load_cw({cases_dir, "/z32_wrong.cw"});
        ref_load_index({cases_dir, "/z32_wrong.idx"}, index);
        good = get_codewords("z32");
        k = stim_range(wrong.count - 1);
        wrong.get(k, plane);
        good.get(index[k], cw);
        void'(submit_forced(1, "z32", plane, cw));
        continue;
      end
      d = submit(p, names[p], i, die, stim_range(1), 0);
      if (roll < 9) u_chan.set_fault(int'(d.row), FaultErrorBeat, stim_range(beats - 1));
      else if (roll < 12) u_chan.set_fault(int'(d.row), FaultShortPlane, stim_range(beats - 2));
      else if (roll < 15) u_chan.set_fault(int'(d.row), FaultLongPlane, stim_range(5, 1));
      else if (roll < 18 && beats > 1) begin
        u_chan.set_fault(int'(d.row), FaultStaleBeat, stim_range(beats - 2));
      end else if (roll < 20 && beats > 1) begin
        u_chan.set_fault(int'(d.row), FaultWrongPlane, stim_range(beats - 2));
      end else if (roll < 23) begin
        longint unsigned line;
        line = d.dest +
            32 * longint'(stim_range((get_profile(names[p]).payload_bytes() - 1) / 32));
        u_mem.add_error_range(line, line + 32, 2'b10 | 2'(stim_range(1)));
      end else if (roll < 26) begin
        kind = stim_range(3);
        case (kind)
          0: d.profile = 4'd11;
          1: d.dest[4:0] = 5'(stim_range(31, 1));
          2: d.stripe_width = 6'(stim_range(63, 33));
          default: d.stripe_width = 6'd1;
        endcase
        jobs[int'(d.tag)].desc = d;
      end
      u_desc.push(d);
    end
    wait_jobs(3_000_000);
    churn_on = 0;
    wait (!churn_busy);
    log_drain_on = 0;
    reg_write(RegHardCtrl, 32'h10);
    reg_write(RegHardThresh0, 32'h8765_4322);
    reg_write(RegSlotReserve, 32'h0008_0008);
    for (int s = 0; s < 6; s++) require(status_count[s] > 0, $sformatf("status %0d seen", s));
    u_mem.clear_errors();
    reg_write(RegErasedThresh, 32'h100);
    check_idle("random_mix");
  endtask

  // Read-path figures of the throughput tests. Levels are summed and their peaks kept every
  // cycle from the window's first completion, and a copy is taken at each later completion,
  // so that the report can pick the copy at the window's last one.
  localparam int PathContexts = 0;
  localparam int PathSlots = 1;
  localparam int PathSlotWait = 2;
  localparam int PathGranted = 3;
  localparam int PathFlash = 4;
  localparam int PathPlanes = 5;
  localparam int PathPayload = 6;
  localparam int PathLevels = 7;
  localparam int DecLoad = 0;
  localparam int DecDecode = 1;
  localparam int DecUnload = 2;
  localparam int DecBusy = 3;
  localparam int DecIdleWaiting = 4;
  localparam int DecIdleEmpty = 5;
  localparam int DecExposedLoad = 6;
  localparam int DecUnloadHeld = 7;
  localparam int DecCoreLoad = 8;
  localparam int DecCoreUnload = 9;
  localparam int DecCoreWaiting = 10;
  localparam int DecCoreEmpty = 11;
  localparam int DecFigures = 12;
  localparam int PathIterations = 17;

  typedef struct {
    longint unsigned cycles;
    longint unsigned level_sum[PathLevels];
    int unsigned level_peak[PathLevels];
    longint unsigned dec[NumHardDec][DecFigures];
    longint unsigned input_beats;
    longint unsigned input_stalls;
    longint unsigned w_beats;
    longint unsigned decodes[NumHardDec];
    longint unsigned failed[NumHardDec];
    longint unsigned decode_iterations[NumHardDec];
    longint unsigned failed_iterations[NumHardDec];
    longint unsigned converged_at[PathIterations];
    longint unsigned cycled[PathIterations];
    longint unsigned cycle_left;
  } path_snap_t;

  // States (current word and relaxation) a frame has passed through, by decoder, to find
  // failed decodes that repeat a state and so cannot converge
  static longint unsigned state_keys[int];
  static longint unsigned state_hash[NumHardDec];
  static int state_count[NumHardDec];
  static int state_period[NumHardDec];
  static int state_repeat[NumHardDec];

  static path_snap_t path_snaps[int];
  static bit path_watch_on = 0;

  // Sample the read path each cycle while the test runs
  static task watch_read_path();
`ifndef KS_GATE
    path_snap_t s;
    int unsigned seen;
    longint unsigned grants;
    longint unsigned issues;
    bit on;
    grants = 0;
    issues = 0;
    on = 0;
    seen = cpl_cycles.size();
    path_snaps.delete();
    while (path_watch_on) begin
      int unsigned level[PathLevels];
      bit busy[NumHardDec][DecFigures];
      int next_state[NumHardDec];
      bit next_unloading[NumHardDec];
      bit waiting;
      @(posedge clk);
      if (!rst_n) continue;

      // Count grants and issues for the reads between them
      if (u_dut.u_ldpc.sevt_valid && u_dut.u_ldpc.sevt_ready &&
          u_dut.u_ldpc.sevt.kind == StgGrant) begin
        grants++;
      end
      if (freq_valid && freq_ready) issues++;

      // Start at the window's first completion, then copy at each later one
      while (seen < cpl_cycles.size()) begin
        if (seen == HostCtx) begin
          s = '{default: 0};
          on = 1;
          for (int d = 0; d < NumHardDec; d++) state_repeat[d] = -1;
        end
        if (on) path_snaps[seen] = s;
        seen++;
      end
      if (!on) continue;

      level[PathContexts] = int'(u_dut.u_ldpc.host_ctx_used);
      level[PathSlots] = NumSlots - int'(u_dut.u_ldpc.free_slots);
      level[PathSlotWait] = int'(u_dut.u_ldpc.u_staging.u_pool.g_queue[0].u_queue.count_q) +
          int'(u_dut.u_ldpc.u_staging.u_pool.g_queue[1].u_queue.count_q);
      level[PathGranted] = int'(grants - issues);
      level[PathFlash] = int'(u_chan.in_flight());
      level[PathPlanes] = int'(u_dut.u_ldpc.u_recovery.u_out.u_disp_fifo.count_q) +
          $countones(u_dut.u_ldpc.u_recovery.u_out.disp_valid_q);
      level[PathPayload] = int'(u_dut.u_ldpc.u_postdec.u_write.w_count);
      s.cycles++;
      for (int k = 0; k < PathLevels; k++) begin
        s.level_sum[k] += level[k];
        if (level[k] > s.level_peak[k]) s.level_peak[k] = level[k];
      end
      if (fd_tvalid && fd_tready) s.input_beats++;
      if (fd_tvalid && !fd_tready) s.input_stalls++;
      if (wvalid && wready) s.w_beats++;

      // Take each decoder's loader, core and unloader
      waiting = u_dut.u_ldpc.u_recovery.u_out.disp_head_valid;
      busy = '{default: 0};
`define KS_TB_DEC_SAMPLE(d) \
      busy[d][DecLoad] = u_dut.u_ldpc.g_hard_dec[d].u_hard_dec.load_busy || \
          u_dut.u_ldpc.g_hard_dec[d].u_hard_dec.load_start_q; \
      busy[d][DecDecode] = u_dut.u_ldpc.g_hard_dec[d].u_hard_dec.core_busy || \
          u_dut.u_ldpc.g_hard_dec[d].u_hard_dec.core_start_q; \
      busy[d][DecUnload] = u_dut.u_ldpc.g_hard_dec[d].u_hard_dec.unl_busy; \
      busy[d][DecUnloadHeld] = u_dut.u_ldpc.g_hard_dec[d].u_hard_dec.pay_valid_o && \
          !u_dut.u_ldpc.g_hard_dec[d].u_hard_dec.pay_ready_i; \
      busy[d][DecIdleWaiting] = waiting || u_dut.u_ldpc.u_recovery.u_out.disp_valid_q[d]; \
      next_state[d] = int'(u_dut.u_ldpc.g_hard_dec[d].u_hard_dec.set_state_q[ \
          u_dut.u_ldpc.g_hard_dec[d].u_hard_dec.dec_ptr_q]); \
      next_unloading[d] = u_dut.u_ldpc.g_hard_dec[d].u_hard_dec.x_busy_q[ \
          u_dut.u_ldpc.g_hard_dec[d].u_hard_dec.dec_ptr_q]; \
      if (u_dut.u_ldpc.g_hard_dec[d].u_hard_dec.u_core.start_i) begin \
        state_hash[d] = 0; \
        state_count[d] = 0; \
        state_repeat[d] = -1; \
      end \
      if (u_dut.u_ldpc.g_hard_dec[d].u_hard_dec.u_core.x_we_o) begin \
        longint unsigned h; \
        h = ks_nand_vt_pkg::mix64(64'(u_dut.u_ldpc.g_hard_dec[d].u_hard_dec.u_core.x_waddr_o)); \
        for (int k = 0; k < $bits(u_dut.u_ldpc.g_hard_dec[d].u_hard_dec.u_core.x_wdata_o) / 64; \
             k++) begin \
          h = ks_nand_vt_pkg::mix64( \
              h ^ u_dut.u_ldpc.g_hard_dec[d].u_hard_dec.u_core.x_wdata_o[64*k+:64]); \
        end \
        state_hash[d] ^= h; \
      end \
      if (int'(u_dut.u_ldpc.g_hard_dec[d].u_hard_dec.u_core.state_q) == 3) begin \
        longint unsigned key; \
        key = ks_nand_vt_pkg::mix64( \
            state_hash[d] ^ 64'(u_dut.u_ldpc.g_hard_dec[d].u_hard_dec.u_core.relax_q)); \
        for (int i = 0; i < state_count[d]; i++) begin \
          if (state_repeat[d] < 0 && state_keys[d*256+i] == key) begin \
            state_repeat[d] = state_count[d] + 1; \
            state_period[d] = state_count[d] - i; \
          end \
        end \
        state_keys[d*256+state_count[d]] = key; \
        state_count[d]++; \
        state_hash[d] = 0; \
      end \
      if (u_dut.u_ldpc.g_hard_dec[d].u_hard_dec.u_core.done_valid_o && \
          u_dut.u_ldpc.g_hard_dec[d].u_hard_dec.u_core.done_ready_i && \
          !u_dut.u_ldpc.g_hard_dec[d].u_hard_dec.u_core.converged_o && state_repeat[d] >= 0) begin \
        s.cycled[state_period[d] < PathIterations ? state_period[d] : PathIterations - 1]++; \
        s.cycle_left += int'(u_dut.u_ldpc.g_hard_dec[d].u_hard_dec.u_core.iterations_o) - \
            state_repeat[d]; \
      end \
      if (u_dut.u_ldpc.hres_valid[d] && u_dut.u_ldpc.hres_ready[d]) begin \
        s.decodes[d]++; \
        s.decode_iterations[d] += u_dut.u_ldpc.hres[d].iterations; \
        if (u_dut.u_ldpc.hres[d].converged) begin \
          s.converged_at[u_dut.u_ldpc.hres[d].iterations < PathIterations ? \
              int'(u_dut.u_ldpc.hres[d].iterations) : PathIterations - 1]++; \
        end else begin \
          s.failed[d]++; \
          s.failed_iterations[d] += u_dut.u_ldpc.hres[d].iterations; \
        end \
      end
      `KS_TB_DEC_SAMPLE(0)
`ifndef KS_CLIENT
      `KS_TB_DEC_SAMPLE(1)
      `KS_TB_DEC_SAMPLE(2)
`endif
`undef KS_TB_DEC_SAMPLE
      for (int d = 0; d < NumHardDec; d++) begin
        bit any;
        any = busy[d][DecLoad] || busy[d][DecDecode] || busy[d][DecUnload];
        for (int k = DecLoad; k <= DecUnload; k++) s.dec[d][k] += busy[d][k];
        s.dec[d][DecBusy] += any;
        s.dec[d][DecIdleWaiting] += !any && busy[d][DecIdleWaiting];
        s.dec[d][DecIdleEmpty] += !any && !busy[d][DecIdleWaiting];
        s.dec[d][DecExposedLoad] += busy[d][DecLoad] && !busy[d][DecDecode];
        s.dec[d][DecUnloadHeld] += busy[d][DecUnloadHeld];

        // Name what an idle core waits for: its next set's load or unload, or a frame
        if (!busy[d][DecDecode]) begin
          if (next_state[d] == 1) s.dec[d][DecCoreLoad]++;
          else if (next_state[d] == 2 && next_unloading[d]) s.dec[d][DecCoreUnload]++;
          else if (busy[d][DecIdleWaiting]) s.dec[d][DecCoreWaiting]++;
          else s.dec[d][DecCoreEmpty]++;
        end
      end
    end
`endif
  endtask

  // Print the read-path figures between two completions of the window
  static function void show_read_path(string what, int first, int last);
    path_snap_t a;
    path_snap_t b;
    real span;
    string names[PathLevels];
    if (!path_snaps.exists(first) || !path_snaps.exists(last)) begin
      fail($sformatf("%s: no read-path figures for completions %0d to %0d", what, first, last));
      return;
    end
    a = path_snaps[first];
    b = path_snaps[last];
    span = real'(b.cycles - a.cycles);
    if (span == 0.0) begin
      fail($sformatf("%s: read-path window of no cycles", what));
      return;
    end
    for (int d = 0; d < NumHardDec; d++) begin
      longint unsigned f[DecFigures];
      for (int k = 0; k < DecFigures; k++) f[k] = b.dec[d][k] - a.dec[d][k];
      $display(
          "%s: decoder %0d load %0.1f%% decode %0.1f%% unload %0.1f%% (held %0.1f%%), busy %0.1f%%, idle %0.1f%% with a frame waiting and %0.1f%% without, decode idle while loading %0.1f%%",
          what, d, 100.0 * f[DecLoad] / span, 100.0 * f[DecDecode] / span,
          100.0 * f[DecUnload] / span, 100.0 * f[DecUnloadHeld] / span, 100.0 * f[DecBusy] / span,
          100.0 * f[DecIdleWaiting] / span, 100.0 * f[DecIdleEmpty] / span,
          100.0 * f[DecExposedLoad] / span);
      $display(
          "%s: decoder %0d core idle %0.1f%% on its next set's load, %0.1f%% on its unload, %0.1f%% with a frame queued, %0.1f%% with none",
          what, d, 100.0 * f[DecCoreLoad] / span, 100.0 * f[DecCoreUnload] / span,
          100.0 * f[DecCoreWaiting] / span, 100.0 * f[DecCoreEmpty] / span);
      $display(
          "%s: decoder %0d %0d decodes at %0.2f iterations, %0d failed at %0.2f, %0.1f decode cycles a decode",
          what, d, b.decodes[d] - a.decodes[d],
          real'(b.decode_iterations[d] - a.decode_iterations[d]) / real'(b.decodes[d] - a.decodes[d]),
          b.failed[d] - a.failed[d],
          b.failed[d] == a.failed[d] ? 0.0 : real'(b.failed_iterations[d] - a.failed_iterations[d]) /
              real'(b.failed[d] - a.failed[d]),
          real'(f[DecDecode]) / real'(b.decodes[d] - a.decodes[d]));
    end
    names = '{
        "contexts held",
        "slots held",
        "reads waiting for a slot",
        "reads granted and not issued",
        "reads issued and not returned",
        "planes waiting for a decoder",
        "payload beats at the AXI master"
    };
    for (int k = 0; k < PathLevels; k++) begin
      int unsigned peak;
      // The peak is over the copy at the last completion, which counts from the first
      peak = b.level_peak[k];
      $display("%s: %s mean %0.1f peak %0d", what, names[k],
               real'(b.level_sum[k] - a.level_sum[k]) / span, peak);
    end
    begin
      string line;
      line = "";
      for (int k = 0; k < PathIterations; k++) begin
        line = {line, $sformatf(" %0d", b.converged_at[k] - a.converged_at[k])};
      end
      $display("%s: converged decodes by iterations 0 to %0d:%s", what, PathIterations - 1, line);
      line = "";
      for (int k = 0; k < PathIterations; k++) begin
        line = {line, $sformatf(" %0d", b.cycled[k] - a.cycled[k])};
      end
      $display(
          "%s: failed decodes that repeat a state, by period 0 to %0d:%s, %0d iterations from the repeat to the limit",
          what, PathIterations - 1, line, b.cycle_left - a.cycle_left);
    end
    $display("%s: flash input busy %0.1f%%, held %0.1f%%, AXI write data busy %0.1f%%", what,
             100.0 * (b.input_beats - a.input_beats) / span,
             100.0 * (b.input_stalls - a.input_stalls) / span,
             100.0 * (b.w_beats - a.w_beats) / span);
  endfunction

  // Hard-decode throughput of the enterprise build
  static task test_throughput();
    int total;
    int first;
    int last;
    longint unsigned bytes;
    longint unsigned iterations;
    longint unsigned ok_iterations;
    real rate;
    real ok_average;
    start_block();
    if (BuildMaxZ < 256) begin
      $display("throughput: measured on the enterprise build only");
      return;
    end
    // The rate is stated for frames that converge in three iterations on average. A noise of
    // 5.28 DAC steps gives that on this seed, and the test fails if the average drops below 3.0.
    for (int d = 0; d < NumDies; d++) begin
      ks_nand_vt_pkg::die_media[d] = ks_nand_vt_pkg::MediaTlc;
      ks_nand_vt_pkg::die_sigma[d] = 5.28;
    end
    u_cpl.ready_percent = 100;
    u_mem.aw_ready_percent = 100;
    u_mem.w_ready_percent = 100;
    u_mem.b_delay_min = 1;
    u_mem.b_delay_max = 4;
    u_chan.req_ready_percent = 100;
    u_chan.beat_valid_percent = 100;
    u_chan.latency_min = '{21250, 42500};
    u_chan.latency_max = '{38250, 68000};
    u_desc.gap_percent = 0;
    path_watch_on = 1;
    fork
      watch_read_path();
    join_none
    total = 1100;
    for (int i = 0; i < total; i++) void'(submit(0, big_name, i));
    wait_jobs(2_000_000);

    // Measure from the end of the ramp to the last descriptor taken
    first = HostCtx;
    last  = first;
    for (int i = first; i < cpl_cycles.size(); i++) begin
      if (cpl_cycles[i] <= u_desc.last_accept_cycle) last = i;
    end
    bytes = 0;
    iterations = 0;
    for (int i = first + 1; i <= last; i++) bytes += cpl_bytes[i];
    ok_iterations = 0;
    for (int i = 0; i < cpl_iterations.size(); i++) begin
      iterations += cpl_iterations[i];
      if (cpl_bytes[i] != 0) ok_iterations += cpl_iterations[i];
    end
    rate = real'(bytes) / real'(cpl_cycles[last] - cpl_cycles[first]) * ClockHz;
    ok_average = real'(ok_iterations) / real'(status_count[StatusOk]);
    $display("throughput: %0d completions in %0d cycles, %0d frames decoded, %0d OK", last - first,
             cpl_cycles[last] - cpl_cycles[first], cpl_iterations.size(), status_count[StatusOk]);
    $display(
        "throughput: %0.3f GB/s of corrected payload at %0.2f iterations per OK frame (%0.2f over all frames)",
        rate / 1.0e9, ok_average, real'(iterations) / real'(cpl_iterations.size()));
    show_read_path("throughput", first, last);
    path_watch_on = 0;
    require(last - first >= 500, "steady window of at least 500 completions");
    require(ok_average >= 3.0, $sformatf(
            "average of %0.2f iterations per OK frame, below the 3.0 of the stated condition",
            ok_average
            ));
    require(rate >= 9.0e9, $sformatf("throughput %0.3f GB/s below 9 GB/s", rate / 1.0e9));
    check_idle("throughput");
  endtask

  static bit draining_often = 0;

  // Drain the error log every few dozen cycles, for tests where most jobs log an entry
  static task drain_log_often(input bit on);
    if (on) begin
      draining_often = 1;
      fork
        while (draining_often) begin
          drain_log();
          repeat (40) @(posedge clk);
        end
      join_none
    end else begin
      draining_often = 0;
      wait (!log_draining);
      repeat (100) @(posedge clk);
    end
  endtask

  // Queue one job of the release race, most of them ending without a decoder load. Only short
  // planes are used, so that no read outside the held ones comes near the timeout.
  static function void submit_release_job(ref int held_rows[$], ref longint unsigned held_at[$]);
    desc_t d;
    ref_word_t plane[];
    ref_word_t none[];
    int beats;
    int roll;
    beats = get_profile("z32").plane_beats();
    roll  = stim_range(99);
    if (roll < 25) begin
      erased_plane(get_profile("z32"), stim_range(20), plane);
      void'(submit_forced(1, "z32", plane, none));
      return;
    end
    d = submit(1, "z32", stim_range(63), group_die(DiesClean), 0, 0);
    if (roll < 45) u_chan.set_fault(int'(d.row), FaultErrorBeat, stim_range(beats - 1));
    else if (roll < 60 && beats > 1) begin
      u_chan.set_fault(int'(d.row), FaultShortPlane, stim_range(beats - 2));
    end else if (roll < 70) u_chan.set_fault(int'(d.row), FaultLongPlane, stim_range(4, 1));
    else if (roll < 74) begin
      u_chan.hold_row(int'(d.row));
      held_rows.push_back(int'(d.row));
      held_at.push_back(cycle);
    end
    u_desc.push(d);
  endfunction

  // Slot releases from reads that end without a decoder load, meeting new slot requests
  static task test_release_race();
    int held_rows[$];
    longint unsigned held_at[$];
    int unsigned spare;
    int from;
    int total;
    bit stuck;
    set_noise();
    start_block();
    stuck = 0;
    reg_write(RegReadTimeout, 32'h2);
    u_chan.latency_min = '{20, 40};
    u_chan.latency_max = '{150, 250};
    u_chan.req_ready_percent = 100;
    u_chan.beat_valid_percent = 95;
    u_desc.gap_percent = 0;

    drain_log_often(1);

    // Stream jobs with no reserve, then with few unreserved slots
    from  = first_tag();
    total = BuildMaxZ >= 256 ? 400 : 240;
    for (int phase = 0; phase < 3 && !stuck; phase++) begin
      spare = phase == 0 ? NumSlots : (phase == 1 ? 6 : 3);
      if (phase > 0) begin
        reg_write(RegSlotReserve, {7'b0, 9'd8, 7'b0, 9'(NumSlots - 8 - spare)});
      end
      note($sformatf("release_race: phase %0d, %0d unreserved slots", phase, spare));
      for (int i = 0; i < total && !stuck; i++) begin
        longint unsigned start;

        // Keep a few descriptors queued, and stop when they are no longer taken
        start = cycle;
        while (u_desc.queued() >= 3 && !stuck) begin
          @(posedge clk);
          if (cycle - start > 50_000) begin
            fail($sformatf("release_race: no descriptor taken for %0d cycles", cycle - start));
            stuck = 1;
          end
        end
        submit_release_job(held_rows, held_at);
        repeat ($urandom_range(6)) @(posedge clk);

        // Let held reads go well after their timeout
        while (held_rows.size() > 0 && cycle - held_at[0] > 8000) begin
          u_chan.release_row(held_rows.pop_front());
          void'(held_at.pop_front());
        end
      end
    end
    u_chan.release_all();
    held_rows.delete();
    wait_jobs(200_000, "release_race");
    wait_channel_idle();
    drain_log_often(0);
    require(count_where(from, first_tag(), StatusErased) >= total / 2, "erased pages");
    require(count_where(from, first_tag(), StatusFlashError) >= total, "flash errors");
    require(count_where(from, first_tag(), StatusOk) >= total / 4, "OK completions");
    reg_write(RegSlotReserve, 32'h0008_0008);
    reg_write(RegReadTimeout, 32'h3E8);
    check_idle("release_race");
  endtask

  // Queue one job of the backpressure test, with every kind of ending
  static function void submit_mixed_job(int index);
    desc_t d;
    ref_word_t plane[];
    ref_word_t none[];
    string name;
    int p;
    int beats;
    p = index % 3 == 0 ? 0 : 1;
    name = p ? "z32" : big_name;
    beats = get_profile(name).plane_beats();
    case (index % 8)
      0: begin
        erased_plane(get_profile(name), stim_range(10), plane);
        void'(submit_forced(p, name, plane, none));
      end
      1: begin
        d = submit(p, name, index, group_die(DiesClean), 0, 0);
        u_chan.set_fault(int'(d.row), FaultErrorBeat, stim_range(beats - 1));
        u_desc.push(d);
      end
      2: begin
        d = submit(p, name, index, group_die(DiesClean), 0, 0);
        d.profile = 4'd9;
        jobs[int'(d.tag)].desc = d;
        u_desc.push(d);
      end
      3: void'(submit(p, name, index, group_die(DiesBad)));
      4: void'(submit(p, name, index, group_die(DiesMild)));
      default: void'(submit(p, name, index, group_die(DiesClean)));
    endcase
  endfunction

  // Wait until the completion port is the only thing left moving
  static task wait_blocked(input string what);
    longint unsigned start;
    longint unsigned reads;
    longint unsigned quiet;
    start = cycle;
    reads = u_chan.reads_issued;
    quiet = cycle;
    while (cycle - quiet < 4000) begin
      @(posedge clk);
      if (u_chan.reads_issued != reads || u_chan.in_flight() > 0) begin
        reads = u_chan.reads_issued;
        quiet = cycle;
      end
      if (cycle - start > 300_000) begin
        fail($sformatf("%s: reads still running after %0d cycles", what, cycle - start));
        break;
      end
    end
  endtask

  // Completions held back for long stretches, then let go
  static task test_cpl_backpressure();
    int from;
    int count;
    longint unsigned done_before;
    int unsigned received;
    longint unsigned round_start;
    set_noise();
    start_block();
    drain_log_often(1);
    for (int round = 0; round < 4; round++) begin
      from = first_tag();

      // Hold the port while a round of jobs finishes
      u_cpl.hold = 1;
      round_start = cycle;
      done_before = completions;
      received = u_cpl.received;
      count = round == 1 ? int'(HostCtx) + 24 : 40;
      for (int i = 0; i < count; i++) submit_mixed_job(i + round);
      wait_blocked($sformatf("cpl_backpressure round %0d", round));
      repeat (2000) @(posedge clk);
      note($sformatf(
           "cpl_backpressure: round %0d held with %0d descriptors queued", round, u_desc.queued()));
      require(cpl_valid === 1'b1, "a completion is offered while the port is held");
      require(u_cpl.received == received && completions == done_before,
              "no completion taken while the port is held");
      if (round == 1) begin
        require(u_desc.queued() > 0 && desc_ready === 1'b0,
                "descriptors held back while every context waits on its completion");
      end

      // Let completions go, steadily or in short windows between long holds
      if (round == 2) begin
        while (u_desc.queued() > 0 || live_jobs() > 0) begin
          u_cpl.hold = 0;
          repeat ($urandom_range(40, 5)) @(posedge clk);
          u_cpl.hold = 1;
          repeat ($urandom_range(3000, 1000)) @(posedge clk);
          if (cycle - round_start > 300_000) break;
        end
      end
      u_cpl.ready_percent = round == 3 ? 100 : 60;
      u_cpl.hold = 0;
      wait_jobs(400_000, $sformatf("cpl_backpressure round %0d", round));
      require(completions == done_before + longint'(count), $sformatf(
              "round %0d: %0d completions for %0d jobs", round, completions - done_before, count));
      for (int t = from; t < first_tag(); t++) begin
        if (!jobs.exists(t) || !jobs[t].completed) begin
          fail($sformatf("cpl_backpressure: tag 0x%04x not completed", t));
        end
      end
    end
    drain_log_often(0);
    u_cpl.ready_percent = 70;
    for (int s = 0; s < 5; s++) require(status_count[s] > 0, $sformatf("status %0d seen", s));
    check_idle("cpl_backpressure");
  endtask

  // Make one refused access of the kind picked, without a log expectation
  static task refused_access(input int unsigned kind, input logic [ApbAddrW-1:0] addr);
    logic [31:0] rdata;
    bit slverr;
    case (kind % 4)
      0: apb_op(0, addr, '0, rdata, slverr);
      1: apb_op(1, addr, stim_word(), rdata, slverr);
      2: apb_op(1, RegId, stim_word(), rdata, slverr);
      default: apb_op(1, AddrReadBudget, 32'h0, rdata, slverr);
    endcase
    if (!slverr) fail($sformatf("apb: refused access of kind %0d at 0x%03x not refused", kind, addr));
  endtask

  // Error log lost count driven past its largest value
  static task test_log_saturate();
    localparam int unsigned LogDepth = 32;
    localparam int unsigned LostMax = 16'hFFFF;
    localparam int unsigned PastMax = 300;
    logic [31:0] data;
    logic [ApbAddrW-1:0] kept[$];
    start_block(0);
    reg_expect(RegErrlogStatus, 32'h0, '1, "ERRLOG_STATUS after reset");

    // Fill the log with reads of distinct unmapped addresses
    note("log_saturate: filling the log");
    for (int i = 0; i < int'(LogDepth); i++) begin
      logic [ApbAddrW-1:0] addr;
      addr = 12'h400 + 12'(4 * i);
      refused_access(0, addr);
      kept.push_back(addr);
      expect_log(ErrApbUnmapped, {12'b0, addr});
    end
    reg_expect(RegErrlogStatus, {16'd0, 16'(LogDepth)}, '1, "ERRLOG_STATUS when full");
    reg_write(RegIrqStatus, 32'h3);
    reg_expect(RegIrqStatus, 32'h0, '1, "IRQ_STATUS cleared when full");

    // Lose entries past the largest count, mixing unmapped, read-only and refused-value accesses
    note($sformatf("log_saturate: losing %0d entries", LostMax + PastMax));
    for (int unsigned i = 0; i < LostMax + PastMax; i++) begin
      refused_access(i, 12'h800 + 12'(4 * (i % 512)));
      if (i % 16384 == 16383) note($sformatf("log_saturate: %0d entries lost so far", i + 1));
    end
    reg_expect(RegIrqStatus, 32'h2, '1, "IRQ_STATUS with overflow and no entry added");
    reg_expect(RegErrlogStatus, {16'(LostMax), 16'(LogDepth)}, '1, "lost count saturated");

    // Check the read cleared the count, and count again from zero
    reg_expect(RegErrlogStatus, {16'd0, 16'(LogDepth)}, '1, "lost count cleared by the read");
    for (int i = 0; i < 5; i++) refused_access(i, 12'hC00 + 12'(4 * i));
    reg_expect(RegErrlogStatus, {16'd5, 16'(LogDepth)}, '1, "lost count after the clear");
    reg_expect(RegErrlogStatus, {16'd0, 16'(LogDepth)}, '1, "lost count cleared again");

    // Read back the oldest entries in order
    note("log_saturate: reading the kept entries");
    foreach (kept[i]) begin
      reg_read(RegErrlogData, data);
      on_log_entry(data);
      if (data !== {12'b0, kept[i], ErrApbUnmapped}) begin
        fail($sformatf("log: entry %0d reads 0x%08x, expected unmapped read of 0x%03x", i, data,
                       kept[i]));
      end
    end
    reg_expect(RegErrlogStatus, 32'h0, '1, "ERRLOG_STATUS after draining");
    reg_expect(RegErrlogData, 32'h0, '1, "ERRLOG_DATA when empty");

    // Check a new entry is kept once there is room
    reg_write(RegIrqStatus, 32'h3);
    reg_write_refused(RegId, 32'h0, ErrApbReadOnly, {12'b0, RegId}, "read-only write");
    reg_expect(RegErrlogStatus, {16'd0, 16'd1}, '1, "ERRLOG_STATUS with one new entry");
    reg_expect(RegIrqStatus, 32'h1, '1, "IRQ_STATUS after the new entry");
    drain_log_all();
    check_log();
    reg_write(RegIrqStatus, 32'h3);
  endtask

  // Answer that the register map gives a write to an address
  typedef enum int {
    MapUnmapped,
    MapReadOnly,
    MapWritable,
    MapProfile
  } map_kind_e;

  static function map_kind_e map_kind(logic [ApbAddrW-1:0] addr);
    if (addr[1:0] != 2'b00) return MapUnmapped;
    if (addr >= AddrRetryTable && addr < AddrRetryTable + 12'h080) return MapWritable;
    if (addr >= AddrStatCplBase && addr < AddrStatCplBase + 12'h018) return MapReadOnly;
    if (addr >= AddrStatStepBase && addr < AddrStatStepBase + 12'h01C) return MapReadOnly;
    if (addr >= AddrStatReads && addr <= AddrStatTimeouts) return MapReadOnly;
    if (addr >= AddrStatProgCplBase && addr < AddrStatProgCplBase + 12'h00C) return MapReadOnly;
    if (addr >= AddrStatRefreshRd && addr <= AddrStatErases) return MapReadOnly;
    if (addr >= AddrStatAdaptFrames && addr <= AddrStatAdaptUpdates) return MapReadOnly;
    case (addr)
      AddrId, AddrVersion, AddrCap0, AddrCap1, AddrCap2, AddrStatus, AddrSlotStatus, AddrProfStatus,
          AddrProfValid, AddrProfEncodable, AddrTrackerStatus, AddrHealthStatus, AddrErrlogData,
          AddrErrlogStatus, AddrAdaptStatus:
      return MapReadOnly;
      AddrControl, AddrIrqStatus, AddrIrqEnable, AddrHardCtrl, AddrHardThresh0, AddrHardThresh1,
          AddrSoftCtrl, AddrErasedThresh, AddrReadTimeout, AddrSlotReserve, AddrReadBudget,
          AddrRetryCount, AddrValleyCtrl, AddrValleyRange, AddrRecoveryPerDie, AddrSoftRead,
          AddrTrackerCtrl, AddrTrackerSplit, AddrHealthCtrl, AddrHealthRdThresh,
          AddrHealthRetThresh, AddrHealthStepW0, AddrHealthStepW1, AddrHealthTermW,
          AddrHealthErase, AddrStatClear, AddrAdaptCtrl, AddrAdaptMask, AddrAdaptGroups,
          AddrAdaptWindow, AddrAdaptMin, AddrAdaptGain:
      return MapWritable;
      AddrProfCmd, AddrProfGeom, AddrProfEntry, AddrLlrAddr, AddrLlrData, AddrAdaptBinAddr,
          AddrAdaptBinData:
      return MapProfile;
      default: return MapUnmapped;
    endcase
  endfunction

  // Read every mapped register whose value holds while the block is idle
  static task map_snapshot(output logic [31:0] values[logic [ApbAddrW-1:0]]);
    values.delete();
    for (int a = 0; a < 4096; a += 4) begin
      logic [ApbAddrW-1:0] addr;
      addr = ApbAddrW'(a);
      if (map_kind(addr) == MapUnmapped || addr == AddrErrlogData || addr == AddrErrlogStatus ||
          addr == AddrIrqStatus || addr == AddrProfCmd || addr == AddrLlrData ||
          addr == AddrAdaptBinData) begin
        continue;
      end
      reg_read(addr, values[addr]);
    end
  endtask

  static task map_compare(input logic [31:0] saved[logic [ApbAddrW-1:0]], input string what);
    logic [31:0] now[logic [ApbAddrW-1:0]];
    map_snapshot(now);
    foreach (saved[addr]) begin
      if (now[addr] !== saved[addr]) begin
        fail($sformatf("apb: register 0x%03x reads 0x%08x %s, 0x%08x before", addr, now[addr],
                       what, saved[addr]));
      end
    end
  endtask

  // Wait for HEALTH_STATUS to drop the given bits, failing after a limit
  static task map_health_wait(input logic [31:0] bits, input string what);
    logic [31:0] status;
    longint unsigned start;
    start = cycle;
    do begin
      reg_read(AddrHealthStatus, status);
      if (cycle - start > 20000) begin
        fail($sformatf("write_map: HEALTH_STATUS reads 0x%08x 20000 cycles %s", status, what));
        return;
      end
    end while ((status & bits) != 0);
  endtask

  // Write HEALTH_CTRL with CLEAR set, which reads back without it and runs a sweep
  static task map_health_clear(input logic [31:0] saved[logic [ApbAddrW-1:0]]);
    reg_write(AddrHealthCtrl, saved[AddrHealthCtrl] | 32'h2);
    reg_expect(AddrHealthCtrl, saved[AddrHealthCtrl], '1, "HEALTH_CTRL after a clear");
    map_health_wait(32'h1, "after a clear");
    reg_expect(AddrHealthStatus, saved[AddrHealthStatus], '1, "HEALTH_STATUS after a clear");
  endtask

  // Write HEALTH_ERASE, which reads 0, counts in STAT_ERASES and refuses a die out of range
  static task map_health_erase(ref logic [31:0] saved[logic [ApbAddrW-1:0]]);
    logic [31:0] data;
    data = (stim_word() & 32'hFFFF_FF00) | 32'(stim_range(NumDies - 1));
    reg_write(AddrHealthErase, data);
    reg_expect(AddrHealthErase, 32'h0, '1, "HEALTH_ERASE after a write");
    map_health_wait(32'h2, "after an erase");
    saved[AddrStatErases] = saved[AddrStatErases] + 1;
    reg_expect(AddrStatErases, saved[AddrStatErases], '1, "STAT_ERASES after an erase");

    // Refuse a die beyond the build's last, which the enterprise build cannot name
    if (NumDies < 128) begin
      data = (data & 32'hFFFF_FF00) | 32'(NumDies);
      reg_write_refused(AddrHealthErase, data, ErrApbValue, {12'b0, AddrHealthErase},
                        "erase of a die out of range");
      reg_expect(AddrStatErases, saved[AddrStatErases], '1, "STAT_ERASES after a refused erase");
      reg_expect(AddrHealthStatus, saved[AddrHealthStatus], '1,
                 "HEALTH_STATUS after a refused erase");
    end
  endtask

  // A write to every APB address, with the answer the register map gives it
  static task test_write_map();
    logic [31:0] saved[logic [ApbAddrW-1:0]];
    logic [31:0] data;
    int unsigned refused = 0;
    int unsigned accepted = 0;
    int unsigned skipped = 0;
    longint unsigned start;
    start_block(0);

    // Let the tracker sweep after reset end, so that TRACKER_STATUS holds
    start = cycle;
    do reg_read(AddrTrackerStatus, data); while (data[0] && cycle - start < 5000);
    require(data == 32'h0, "TRACKER_STATUS clear before the sweep");
    map_health_wait(32'h3, "after reset");
    reg_expect(AddrHealthStatus, 32'h0, '1, "HEALTH_STATUS before the sweep");
    map_snapshot(saved);
    note($sformatf("write_map: %0d registers in the snapshot", saved.size()));

    // Sweep every address. Writable registers get their own value back, and every other write is
    // refused with its log entry and changes nothing.
    for (int a = 0; a < 4096; a++) begin
      logic [ApbAddrW-1:0] addr;
      addr = ApbAddrW'(a);
      case (map_kind(addr))
        MapUnmapped: begin
          reg_write_refused(addr, stim_word(), ErrApbUnmapped, {11'b0, 1'b1, addr}, "unmapped write");
          refused++;
        end
        MapReadOnly: begin
          if (addr == AddrErrlogData || addr == AddrErrlogStatus) begin
            reg_write_refused(addr, stim_word(), ErrApbReadOnly, {12'b0, addr}, "read-only write");
          end else begin
            reg_read(addr, data);
            reg_write_refused(addr, ~data, ErrApbReadOnly, {12'b0, addr}, "read-only write");
            reg_expect(addr, data, '1, "read-only register after a refused write");
          end
          refused++;
        end
        MapWritable: begin
          if (addr == AddrHealthErase) begin
            map_health_erase(saved);
          end else begin
            if (addr == AddrIrqStatus || addr == AddrStatClear) data = 32'h0;
            else reg_read(addr, data);
            reg_write(addr, data);
            if (addr != AddrIrqStatus) begin
              reg_expect(addr, data, '1, "register written with its value");
            end
            if (addr == AddrHealthCtrl) map_health_clear(saved);
          end
          accepted++;
        end
        default: begin
          // Leave the profile commands, LLR data and bin data to their own tests, because they act
          if (addr == AddrProfEntry) begin
            reg_write_refused(addr, 32'h0, ErrProfileState, 24'h0, "entry with no load open");
            reg_expect(AddrProfStatus, saved[AddrProfStatus], '1,
                       "PROF_STATUS after an entry with no load open");
            refused++;
          end else if (addr == AddrProfGeom || addr == AddrLlrAddr || addr == AddrAdaptBinAddr) begin
            reg_read(addr, data);
            reg_write(addr, data);
            reg_expect(addr, data, '1, "register written with its value");
            accepted++;
          end else begin
            skipped++;
          end
        end
      endcase
      if (a % 24 == 23) drain_log();
      if (a % 512 == 511) begin
        drain_log_all();
        check_log();
        map_compare(saved, $sformatf("after the writes up to 0x%03x", addr));
        note($sformatf("write_map: swept to 0x%03x, %0d refused, %0d accepted", addr, refused,
                       accepted));
      end
    end
    note($sformatf("write_map: %0d writes refused, %0d accepted, %0d left to other tests",
                   refused, accepted, skipped));

    // Check a write to ERRLOG_DATA leaves the head in place
    note("write_map: ERRLOG_DATA and ERRLOG_STATUS writes");
    reg_expect(RegErrlogStatus, 32'h0, '1, "ERRLOG_STATUS empty");
    refused_access(0, 12'hFFC);
    refused_access(1, AddrErrlogData);
    reg_expect(RegErrlogStatus, {16'd0, 16'd2}, '1, "ERRLOG_STATUS after the ERRLOG_DATA write");
    reg_expect(RegErrlogData, {12'b0, 12'hFFC, ErrApbUnmapped}, '1, "head kept by the write");
    reg_expect(RegErrlogData, {12'b0, AddrErrlogData, ErrApbReadOnly}, '1, "ERRLOG_DATA write");

    // Check a write to ERRLOG_STATUS keeps the lost count, its own entry being lost too
    for (int i = 0; i < 35; i++) begin
      logic [ApbAddrW-1:0] addr;
      addr = 12'h400 + 12'(4 * i);
      refused_access(0, addr);
      if (i < 32) expect_log(ErrApbUnmapped, {12'b0, addr});
    end
    refused_access(1, AddrErrlogStatus);
    reg_expect(RegErrlogStatus, {16'd4, 16'd32}, '1, "lost count kept by the ERRLOG_STATUS write");
    reg_expect(RegErrlogStatus, {16'd0, 16'd32}, '1, "lost count cleared by the read");
    drain_log_all();
    check_log();
    map_compare(saved, "at the end");
    reg_write(RegIrqStatus, 32'h3);
  endtask

endclass
