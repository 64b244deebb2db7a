// Profile unit testbench for the soft decoder ports

// Model state is updated with blocking assignments in clocked processes
/* verilator lint_off BLKSEQ */

module tb_profile;
  import ks_pkg::*;
  import ks_unit_tb_pkg::*;

  parameter int unsigned MAX_Z = 256;

  localparam longint unsigned WatchdogCycles = 3_000_000;
  localparam int unsigned LlrEntries = 4096;
  localparam int unsigned LlrDataW = 5;
  localparam int unsigned ClearLimit = 520;
  localparam int unsigned ListLatency = 3;
  localparam int unsigned SetLatency = 2;
  localparam int unsigned NumMapPorts = 1;

  typedef struct {
    int unsigned row;
    int unsigned col;
    int unsigned shift;
  } entry_t;

  typedef enum logic [1:0] {
    CmdOpen   = 2'd1,
    CmdCommit = 2'd2,
    CmdAbort  = 2'd3
  } cmd_e;

  string test_name;

  // Clock, reset, cycle count and watchdog
  logic  clk = 1'b0;
  logic  rst_n;
  always #5 clk = !clk;

  ks_tb_reset u_reset (
      .clk_i (clk),
      .rst_no(rst_n)
  );

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (tb_watchdog(WatchdogCycles)) tb_finish(test_name);
  end

  // Unit ports
  logic reg_req_valid = 1'b0;
  reg_req_t reg_req = '0;
  logic reg_rsp_valid;
  reg_rsp_t reg_rsp;

  logic list_req_valid = 1'b0;
  logic list_req_ready;
  profile_t list_req_profile = '0;
  logic list_valid;
  logic list_ready = 1'b0;
  circ_beat_t list_beat;

  logic map_req_valid = 1'b0;
  logic map_req_ready;
  profile_t map_req_profile = '0;
  logic map_valid;
  logic map_ready = 1'b0;
  colmap_beat_t map_beat;

  logic llr_req_valid = 1'b0;
  logic llr_req_ready;
  llr_key_t llr_req = '0;
  logic llr_rsp_valid;
  llr_set_t llr_rsp;

  logic inval_valid;
  profile_t inval_profile;
  logic err_valid;
  err_t err;

  ks_profile #(
      .MAX_Z        (MAX_Z),
      .NUM_MAP_PORTS(NumMapPorts)
  ) u_dut (
      .clk_i             (clk),
      .rst_ni            (rst_n),
      .reg_req_valid_i   (reg_req_valid),
      .reg_req_i         (reg_req),
      .reg_rsp_valid_o   (reg_rsp_valid),
      .reg_rsp_o         (reg_rsp),
      .acq_valid_i       (1'b0),
      .acq_ready_o       (),
      .acq_profile_i     ('0),
      .acq_rsp_valid_o   (),
      .acq_rsp_o         (),
      .rel_valid_i       (1'b0),
      .rel_ready_o       (),
      .rel_profile_i     ('0),
      .map_req_valid_i   (map_req_valid),
      .map_req_ready_o   (map_req_ready),
      .map_req_profile_i (map_req_profile),
      .map_valid_o       (map_valid),
      .map_ready_i       (map_ready),
      .map_o             (map_beat),
      .list_req_valid_i  (list_req_valid),
      .list_req_ready_o  (list_req_ready),
      .list_req_profile_i(list_req_profile),
      .list_valid_o      (list_valid),
      .list_ready_i      (list_ready),
      .list_o            (list_beat),
      .llr_req_valid_i   (llr_req_valid),
      .llr_req_ready_o   (llr_req_ready),
      .llr_req_i         (llr_req),
      .llr_rsp_valid_o   (llr_rsp_valid),
      .llr_rsp_o         (llr_rsp),
      .inval_valid_o     (inval_valid),
      .inval_profile_o   (inval_profile),
      .err_valid_o       (err_valid),
      .err_o             (err)
  );

  // Reference state of the profiles and the LLR table
  entry_t prof_entries[NumProfiles][$];
  bit prof_valid[NumProfiles];
  geom_t prof_geom[NumProfiles];
  gen_t prof_gen[NumProfiles];
  logic [LlrDataW-1:0] llr_model[LlrEntries];
  int unsigned llr_index;
  int unsigned inval_expected[$];

  task automatic reset_model();
    for (int unsigned p = 0; p < NumProfiles; p++) begin
      prof_entries[p].delete();
      prof_valid[p] = 1'b0;
      prof_geom[p]  = '0;
      prof_gen[p]   = '0;
    end
    for (int unsigned i = 0; i < LlrEntries; i++) begin
      llr_model[i] = '0;
    end
    llr_index = 0;
    inval_expected.delete();
  endtask

  // Run one register window access, driven and sampled on the falling edge
  task automatic reg_access(input bit write, input logic [ApbAddrW-1:0] addr,
                            input logic [31:0] wdata, output logic [31:0] rdata, output bit error);
    @(negedge clk);
    reg_req_valid = 1'b1;
    reg_req = '{write: write, addr: addr, wdata: wdata};
    @(negedge clk);
    reg_req_valid = 1'b0;
    while (!reg_rsp_valid) begin
      @(negedge clk);
    end
    rdata = reg_rsp.rdata;
    error = reg_rsp.error;

    // Follow the LLR table
    if (!error && write && addr == AddrLlrAddr) begin
      llr_index = wdata[11:0];
    end
    if (!error && write && addr == AddrLlrData) begin
      llr_model[llr_index] = wdata[LlrDataW-1:0];
      llr_index = (llr_index + 1) % LlrEntries;
    end
  endtask

  task automatic reg_write(input logic [ApbAddrW-1:0] addr, input logic [31:0] wdata,
                           input string what);
    logic [31:0] rdata;
    bit error;
    reg_access(1'b1, addr, wdata, rdata, error);
    tb_check(!error, $sformatf("%s: write 0x%08h to 0x%03h accepted", what, wdata, addr));
  endtask

  // Open, fill and commit one profile, or leave it open when commit is clear
  task automatic load_profile(input int unsigned p, input geom_t geom, input entry_t entries[$],
                              input bit commit);
    reg_write(AddrProfGeom, {7'b0, geom.z, geom.nb, 4'b0, geom.mb}, "PROF_GEOM");
    inval_expected.push_back(p);
    reg_write(AddrProfCmd, {22'b0, CmdOpen, 4'b0, 4'(p)}, "OPEN");
    prof_valid[p] = 1'b0;
    prof_geom[p]  = geom;
    prof_gen[p]   = prof_gen[p] + 1'b1;
    prof_entries[p].delete();
    foreach (entries[i]) begin
      logic [31:0] word;
      word = {8'b0, 8'(entries[i].shift), 8'(entries[i].col), 4'b0, 4'(entries[i].row)};
      reg_write(AddrProfEntry, word, "PROF_ENTRY");
    end
    if (commit) begin
      reg_write(AddrProfCmd, {22'b0, CmdCommit, 8'b0}, "COMMIT");
      prof_entries[p] = entries;
      prof_valid[p]   = 1'b1;
    end
  endtask

  // Make a random code, or a fully dense one
  task automatic random_code(input bit dense, output geom_t geom, output entry_t entries[$]);
    int unsigned mb;
    int unsigned nb;
    entries.delete();
    if (dense) begin
      mb = MaxRows;
      nb = MaxCols;
    end else begin
      mb = $urandom_range(1, MaxRows);
      nb = $urandom_range(mb + 1, mb + 30);
    end
    geom = '{mb: 4'(mb), nb: 8'(nb), z: 9'(16 * $urandom_range(2, MAX_Z / 16))};
    for (int unsigned r = 0; r < mb; r++) begin
      int unsigned cols[$];
      for (int unsigned c = 0; c < nb; c++) begin
        cols.push_back(c);
      end
      cols.shuffle();
      if (!dense) begin
        cols = cols[0:$urandom_range(0, nb>8?7 : nb-1)];
      end
      foreach (cols[i]) begin
        entries.push_back('{row: r, col: cols[i], shift: $urandom_range(0, geom.z - 1)});
      end
    end
  endtask

  // Expected list of a profile as it stands
  task automatic expected_list(input int unsigned p, output circ_beat_t beats[$]);
    int unsigned n;
    beats.delete();
    n = prof_entries[p].size();
    if (!prof_valid[p] || n == 0) begin
      beats.push_back('{profile: 4'(p), gen: prof_gen[p], geom: prof_geom[p], row: '0, col: '0,
                      shift: '0, row_last: 1'b1, last: 1'b1});
      return;
    end
    for (int unsigned i = 0; i < n; i++) begin
      entry_t e;
      e = prof_entries[p][i];
      beats.push_back('{profile: 4'(p), gen: prof_gen[p], geom: prof_geom[p], row: 4'(e.row),
                      col: 8'(e.col), shift: 8'(e.shift),
                      row_last: i == n - 1 || prof_entries[p][i+1].row != e.row, last: i == n - 1
                      });
    end
  endtask

  function automatic string beat_text(input circ_beat_t b);
    return $sformatf(
        "p%0d g%0d (%0d,%0d,%0d) r%0d c%0d s%0d row_last %0b last %0b",
        b.profile,
        b.gen,
        b.geom.mb,
        b.geom.nb,
        b.geom.z,
        b.row,
        b.col,
        b.shift,
        b.row_last,
        b.last
    );
  endfunction

  // List port driver and checker
  int unsigned list_queue[$];
  circ_beat_t list_expect[$];
  int unsigned list_ready_pct = 100;
  int unsigned list_req_gap = 4;
  bit list_timing = 1'b0;
  bit list_hs_last = 1'b0;
  longint unsigned list_start;
  longint unsigned list_next_cycle;
  int unsigned fetches_done = 0;
  int unsigned beats_done = 0;

  always @(negedge clk) begin
    if (!rst_n) begin
      list_req_valid = 1'b0;
      list_ready = 1'b0;
      list_hs_last = 1'b0;
    end else begin
      // Present the next request, right after the previous handshake at times
      if (list_hs_last) begin
        list_req_valid = 1'b0;
        list_hs_last   = 1'b0;
      end
      if (!list_req_valid && list_queue.size() != 0 && $urandom_range(0, list_req_gap) == 0) begin
        list_req_valid   = 1'b1;
        list_req_profile = 4'(list_queue.pop_front());
      end
      if (list_req_valid && list_req_ready) begin
        circ_beat_t beats[$];
        tb_check(list_expect.size() == 0, "list request accepted while a fetch runs");
        expected_list(list_req_profile, beats);
        list_expect = beats;
        list_start = cycle;
        list_next_cycle = cycle + ListLatency;
        list_hs_last = 1'b1;
      end

      // Take beats with random backpressure
      list_ready = $urandom_range(0, 99) < list_ready_pct;
      if (list_valid && list_ready) begin
        if (list_expect.size() == 0) begin
          tb_fail("list beat without a fetch");
        end else begin
          circ_beat_t want;
          want = list_expect.pop_front();
          tb_check(list_beat == want, $sformatf(
                   "beat %0d: got %s, want %s", beats_done, beat_text(list_beat), beat_text(want)));
          if (list_timing) begin
            tb_check(cycle == list_next_cycle, $sformatf(
                     "profile %0d beat at cycle %0d, want %0d",
                     want.profile,
                     cycle - list_start,
                     list_next_cycle - list_start
                     ));
            list_next_cycle = cycle + 1;
          end
          beats_done++;
          if (want.last) begin
            fetches_done++;
          end
        end
      end
    end
  end

  // Expected column map of a valid profile as it stands
  task automatic expected_map(input int unsigned p, output colmap_beat_t beats[$]);
    beats.delete();
    for (int unsigned c = 0; c < prof_geom[p].nb; c++) begin
      colmap_beat_t beat;
      int unsigned  degree;
      beat = '0;
      beat.profile = 4'(p);
      beat.gen = prof_gen[p];
      beat.geom = prof_geom[p];
      beat.col = 8'(c);
      beat.last = c == prof_geom[p].nb - 1;
      degree = 0;
      foreach (prof_entries[p][i]) begin
        if (prof_entries[p][i].col == c) begin
          beat.map.row[degree]   = 4'(prof_entries[p][i].row);
          beat.map.shift[degree] = 8'(prof_entries[p][i].shift);
          degree++;
        end
      end
      beat.map.degree = 4'(degree);
      beats.push_back(beat);
    end
  endtask

  function automatic string map_text(input colmap_beat_t b);
    string text;
    text = $sformatf(
        "p%0d g%0d (%0d,%0d,%0d) c%0d last %0b degree %0d",
        b.profile,
        b.gen,
        b.geom.mb,
        b.geom.nb,
        b.geom.z,
        b.col,
        b.last,
        b.map.degree
    );
    for (int unsigned k = 0; k < MaxRows; k++) begin
      text = {text, $sformatf(" %0d:%0d", b.map.row[k], b.map.shift[k])};
    end
    return text;
  endfunction

  // Column map port driver and checker
  int unsigned map_queue[$];
  colmap_beat_t map_expect[$];
  int unsigned map_ready_pct = 100;
  int unsigned map_hold = 0;
  int unsigned map_hold_left = 0;
  bit map_hs_last = 1'b0;
  bit map_held_last = 1'b0;
  colmap_beat_t map_held_beat;
  int unsigned map_fetches_done = 0;
  int unsigned map_beats_done = 0;
  int unsigned map_waits = 0;

  always @(negedge clk) begin
    if (!rst_n) begin
      map_req_valid = 1'b0;
      map_ready = 1'b0;
      map_hs_last = 1'b0;
      map_held_last = 1'b0;
      map_hold_left = 0;
    end else begin
      // Check that a beat held by the port stays put
      if (map_held_last) begin
        tb_check(map_valid && map_beat == map_held_beat, $sformatf(
                 "held map beat kept: %0b %s", map_valid, map_text(map_beat)));
      end

      // Present the next request once the previous one is taken
      if (map_hs_last) begin
        map_req_valid = 1'b0;
        map_hs_last   = 1'b0;
      end
      if (!map_req_valid && map_queue.size() != 0) begin
        map_req_valid   = 1'b1;
        map_req_profile = 4'(map_queue.pop_front());
      end
      if (map_req_valid && map_req_ready) begin
        colmap_beat_t beats[$];
        expected_map(map_req_profile, beats);
        map_expect = {map_expect, beats};
        map_hold_left = map_hold;
        map_hs_last = 1'b1;
      end

      // Take beats with random backpressure, or none during a hold
      if (map_hold_left != 0) begin
        map_ready = 1'b0;
        map_hold_left--;
      end else begin
        map_ready = $urandom_range(0, 99) < map_ready_pct;
      end
      map_held_last = map_valid && !map_ready;
      map_held_beat = map_beat;
      if (map_held_last) begin
        map_waits++;
      end
      if (map_valid && map_ready) begin
        if (map_expect.size() == 0) begin
          tb_fail("map beat without a fetch");
        end else begin
          colmap_beat_t want;
          want = map_expect.pop_front();
          tb_check(
              map_beat == want, $sformatf(
              "map beat %0d: got %s, want %s", map_beats_done, map_text(map_beat), map_text(want)));
          map_beats_done++;
          if (want.last) begin
            map_fetches_done++;
          end
        end
      end
    end
  end

  // LLR set driver and checker
  int unsigned llr_req_pct = 0;
  llr_key_t llr_keys[$];
  llr_key_t llr_pending[$];
  longint unsigned llr_due[$];
  int unsigned sets_done = 0;
  bit llr_hs_last = 1'b0;
  bit llr_ready_seen = 1'b0;
  longint unsigned reset_end = 0;

  always @(negedge clk) begin
    if (!rst_n) begin
      llr_req_valid = 1'b0;
      llr_hs_last = 1'b0;
      llr_ready_seen = 1'b0;
      llr_pending.delete();
      llr_due.delete();
      reset_end = cycle + 1;
    end else begin
      // Accept set reads only once the clear after reset is done
      if (llr_req_ready && !llr_ready_seen) begin
        llr_ready_seen = 1'b1;
        tb_check(cycle - reset_end <= ClearLimit, $sformatf(
                 "set reads accepted %0d cycles after reset", cycle - reset_end));
      end

      // Check the answer due in this cycle against the table as written so far
      if (llr_due.size() != 0 && llr_due[0] == cycle) begin
        llr_key_t key;
        llr_set_t want;
        void'(llr_due.pop_front());
        key = llr_pending.pop_front();
        for (int unsigned i = 0; i < 8; i++) begin
          want[i] = llr_model[{key, 3'(i)}];
        end
        tb_check(llr_rsp_valid && llr_rsp == want, $sformatf(
                 "LLR set %03h: valid %0b, got %h, want %h", key, llr_rsp_valid, llr_rsp, want));
        sets_done++;
      end else if (llr_rsp_valid) begin
        tb_fail("LLR answer without a request");
      end

      // Hold a request until it is taken, directed keys first
      if (llr_hs_last) begin
        llr_req_valid = 1'b0;
        llr_hs_last   = 1'b0;
      end
      if (!llr_req_valid && llr_keys.size() != 0) begin
        llr_req_valid = 1'b1;
        llr_req = llr_keys.pop_front();
      end else if (!llr_req_valid && $urandom_range(0, 99) < llr_req_pct) begin
        llr_req_valid = 1'b1;
        llr_req = llr_key_t'($urandom());
      end
      if (llr_req_valid && llr_req_ready) begin
        llr_pending.push_back(llr_req);
        llr_due.push_back(cycle + SetLatency);
        llr_hs_last = 1'b1;
      end
    end
  end

  // Invalidate pulses, one per accepted OPEN
  always @(negedge clk) begin
    if (rst_n && inval_valid) begin
      tb_check(inval_expected.size() != 0 && inval_expected[0] == int'(inval_profile), $sformatf(
               "invalidate of profile %0d", inval_profile));
      if (inval_expected.size() != 0) begin
        void'(inval_expected.pop_front());
      end
    end
  end

  // Nothing reports an error in these tests
  always @(negedge clk) begin
    if (rst_n && err_valid) begin
      tb_fail($sformatf("unexpected error log entry %p", err));
    end
  end

  // Wait until every queued fetch and set read is answered
  task automatic drain(input string what);
    longint unsigned limit;
    limit = cycle + 200000;
    while ((list_queue.size() != 0 || list_expect.size() != 0 || list_req_valid ||
            map_queue.size() != 0 || map_expect.size() != 0 || map_req_valid ||
            llr_pending.size() != 0 || llr_keys.size() != 0 || llr_req_valid) && cycle < limit) begin
      @(negedge clk);
    end
    tb_check(cycle < limit, $sformatf("%s: traffic drained", what));
  endtask

  task automatic apply_reset();
    u_reset.enter();
    reset_model();
    list_queue.delete();
    list_expect.delete();
    map_queue.delete();
    map_expect.delete();
    repeat (3) begin
      @(negedge clk);
      tb_check(
          !list_valid && !list_req_ready && !map_valid && !map_req_ready && !llr_req_ready &&
                !llr_rsp_valid && !reg_rsp_valid && !inval_valid,
          "outputs idle in reset");
    end
    u_reset.release_now();
  endtask

  // Load the largest profile in the last slot and random ones from slot 0
  task automatic load_random_set(int unsigned count, output int unsigned loaded[$]);
    geom_t geom;
    entry_t entries[$];
    loaded.delete();
    random_code(1'b1, geom, entries);
    load_profile(NumProfiles - 1, geom, entries, 1'b1);
    loaded.push_back(NumProfiles - 1);
    for (int unsigned p = 0; p < count; p++) begin
      random_code(1'b0, geom, entries);
      load_profile(p, geom, entries, 1'b1);
      loaded.push_back(p);
    end
  endtask

  // Fetch every loaded profile and a few empty ones with backpressure
  task automatic test_list();
    int unsigned loaded[$];

    $display("[%0d] list: loading profiles", cycle);
    load_random_set(6, loaded);

    // Fetch at full rate and check the beat timing
    $display("[%0d] list: full-rate fetches", cycle);
    list_ready_pct = 100;
    list_timing = 1'b1;
    foreach (loaded[i]) begin
      list_queue.push_back(loaded[i]);
    end
    list_queue.push_back(9);
    drain("full-rate fetches");
    list_timing = 1'b0;

    // Fetch in random order with random backpressure and back-to-back requests
    $display("[%0d] list: fetches under backpressure", cycle);
    list_req_gap = 0;
    for (int unsigned pct = 20; pct <= 80; pct += 30) begin
      list_ready_pct = pct;
      for (int unsigned k = 0; k < 12; k++) begin
        list_queue.push_back(k % 2 == 0 ? loaded[$urandom_range(0, loaded.size()-1
                             )] : $urandom_range(0, NumProfiles - 1));
      end
      drain("fetches under backpressure");
    end
    list_req_gap   = 4;
    list_ready_pct = 100;
  endtask

  // Load and reload while fetches of other profiles run
  task automatic test_share();
    geom_t  geom;
    entry_t entries[$];

    $display("[%0d] share: loading base profiles", cycle);
    for (int unsigned p = 0; p < 4; p++) begin
      random_code(1'b0, geom, entries);
      load_profile(p, geom, entries, 1'b1);
    end

    for (int unsigned round = 0; round < 6; round++) begin
      int unsigned target;
      target = 4 + round % 3;
      $display("[%0d] share: round %0d loads profile %0d under fetches", cycle, round, target);
      list_ready_pct = 30 + 10 * round;
      list_req_gap   = round % 2;
      for (int unsigned k = 0; k < 40; k++) begin
        list_queue.push_back($urandom_range(0, 3));
      end
      random_code(round == 5, geom, entries);
      load_profile(target, geom, entries, 1'b0);

      // Fetch the open profile, which is not valid yet
      drain("fetches during the load");
      list_queue.push_back(target);
      drain("fetch of an open profile");
      reg_write(AddrProfCmd, {22'b0, CmdCommit, 8'b0}, "COMMIT");
      prof_entries[target] = entries;
      prof_valid[target]   = 1'b1;
      list_queue.push_back(target);
      drain("fetch after the commit");
    end

    // Reload a profile and abort a load, then fetch both
    $display("[%0d] share: reload and abort", cycle);
    random_code(1'b0, geom, entries);
    load_profile(1, geom, entries, 1'b1);
    random_code(1'b0, geom, entries);
    load_profile(2, geom, entries, 1'b0);
    reg_write(AddrProfCmd, {22'b0, CmdAbort, 8'b0}, "ABORT");
    list_queue.push_back(1);
    list_queue.push_back(2);
    drain("fetch after reload and abort");
    list_req_gap   = 4;
    list_ready_pct = 100;
  endtask

  // Fetch column maps with the port held, under backpressure and during a load
  task automatic test_map();
    geom_t geom;
    entry_t entries[$];
    int unsigned loaded[$];

    $display("[%0d] map: loading profiles", cycle);
    load_random_set(5, loaded);

    // Hold the port after each request so that beats arrive while it is full
    $display("[%0d] map: fetches with the port held after the request", cycle);
    foreach (loaded[i]) begin
      for (int unsigned hold = 1; hold <= 12; hold += 11) begin
        map_hold = hold;
        map_queue.push_back(loaded[i]);
        drain("held map fetch");
      end
    end
    map_hold = 0;
    tb_check(map_waits > 0, $sformatf("map port held %0d times", map_waits));

    // Fetch maps and lists together with random backpressure
    $display("[%0d] map: fetches under backpressure with list fetches", cycle);
    list_req_gap = 0;
    for (int unsigned pct = 20; pct <= 80; pct += 30) begin
      map_ready_pct  = pct;
      list_ready_pct = 100 - pct;
      for (int unsigned k = 0; k < 10; k++) begin
        map_queue.push_back(loaded[$urandom_range(0, loaded.size()-1)]);
        list_queue.push_back(loaded[$urandom_range(0, loaded.size()-1)]);
      end
      drain("map fetches under backpressure");
    end

    // Fetch other profiles while one is loaded, then fetch the new load
    $display("[%0d] map: fetches during a load and after a reload", cycle);
    map_ready_pct = 50;
    for (int unsigned k = 0; k < 20; k++) begin
      map_queue.push_back(k % 5 == 0 ? NumProfiles - 1 : k % 5);
    end
    random_code(1'b0, geom, entries);
    load_profile(0, geom, entries, 1'b1);
    drain("map fetches during a load");
    map_queue.push_back(0);
    map_queue.push_back(NumProfiles - 1);
    map_queue.push_back(0);
    drain("map fetch after the reload");
    map_ready_pct  = 100;
    list_req_gap   = 4;
    list_ready_pct = 100;
    $display("[%0d] map: %0d map fetches, %0d map beats, %0d held beats", cycle, map_fetches_done,
             map_beats_done, map_waits);
  endtask

  // Write and read the LLR table through the window while set reads run
  task automatic test_llr();
    logic [31:0] rdata;
    bit error;

    $display("[%0d] llr: set reads while the table clears", cycle);
    llr_req_pct = 100;
    repeat (ClearLimit + 10) @(negedge clk);
    tb_check(sets_done > 0, "set reads answered after the clear");

    for (int unsigned round = 0; round < 4; round++) begin
      int unsigned base;
      llr_req_pct = 100 - 30 * round;
      $display("[%0d] llr: round %0d of writes with set reads at %0d%%", cycle, round, llr_req_pct);
      base = $urandom_range(0, LlrEntries / 8 - 1) * 8;
      reg_write(AddrLlrAddr, 32'(base), "LLR_ADDR");
      for (int unsigned i = 0; i < 24; i++) begin
        reg_write(AddrLlrData, $urandom(), "LLR_DATA");
      end
      for (int unsigned i = 0; i < 40; i++) begin
        int unsigned index;
        index = $urandom_range(0, LlrEntries - 1);
        reg_write(AddrLlrAddr, 32'(index), "LLR_ADDR");
        if (i % 2 == 0) begin
          reg_write(AddrLlrData, $urandom(), "LLR_DATA");
        end else begin
          reg_access(1'b0, AddrLlrData, '0, rdata, error);
          tb_check(!error && rdata == 32'(llr_model[index]), $sformatf(
                   "LLR_DATA %03h: read %h, want %h", index, rdata, llr_model[index]));
        end
      end

      // Read back the sets of the burst through the set port
      for (int unsigned i = 0; i < 3; i++) begin
        llr_keys.push_back(llr_key_t'((base >> 3) + i));
      end
    end
    llr_req_pct = 0;
    drain("set reads");
  endtask

  // Reset in the middle of fetches, loads and set reads
  task automatic test_reset();
    geom_t  geom;
    entry_t entries[$];

    for (int unsigned round = 0; round < 3; round++) begin
      $display("[%0d] reset: round %0d", cycle, round);
      repeat (ClearLimit) @(negedge clk);
      random_code(1'b0, geom, entries);
      load_profile(0, geom, entries, 1'b1);
      random_code(round == 2, geom, entries);
      load_profile(1, geom, entries, 1'b1);
      reg_write(AddrLlrAddr, 32'h10, "LLR_ADDR");
      reg_write(AddrLlrData, 32'h0B, "LLR_DATA");
      list_ready_pct = 50;
      llr_req_pct = 30;
      for (int unsigned k = 0; k < 8; k++) begin
        list_queue.push_back(k % 2);
      end
      repeat ($urandom_range(20, 400)) @(negedge clk);
      llr_req_pct = 0;
      apply_reset();

      // A request in the first cycle after reset waits and finds nothing loaded
      list_req_gap = 0;
      list_queue.push_back(1);
      drain("fetch after reset");
      list_req_gap   = 4;
      list_ready_pct = 100;
    end
  endtask

  initial begin
    int unsigned seed;
    if (!$value$plusargs("test=%s", test_name)) begin
      test_name = "list";
    end
    if ($value$plusargs("seed=%d", seed)) begin
      void'($urandom(seed));
    end
    show_passes = $test$plusargs("trace");
    u_reset.power_on();
    reset_model();
    $display("[%0d] %s: start", cycle, test_name);

    // Present traffic from the first cycle after reset
    repeat (4) @(negedge clk);
    u_reset.release_now();

    case (test_name)
      "list":  test_list();
      "map":   test_map();
      "share": test_share();
      "llr":   test_llr();
      "reset": test_reset();
      default: tb_fail($sformatf("unknown test %s", test_name));
    endcase
    drain("end of test");
    tb_check(inval_expected.size() == 0, "every OPEN pulsed the invalidate");
    $display("[%0d] %s: %0d fetches, %0d beats, %0d set reads", cycle, test_name, fetches_done,
             beats_done, sets_done);
    tb_finish(test_name);
  end

endmodule
