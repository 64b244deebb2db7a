// Encoder datapath testbench

// The models keep their own state with blocking assignments inside clocked
// processes, and rst_n drives both the datapath's asynchronous reset and the
// models' clocked checks
/* verilator lint_off BLKSEQ */
/* verilator lint_off DECLFILENAME */
/* verilator lint_off UNUSEDSIGNAL */
/* verilator lint_off SYNCASYNCNET */

module tb_enc_core #(
    parameter int unsigned MAX_Z = 256
);
  import ks_pkg::*;
  import ks_unit_tb_pkg::*;
  import ks_ref_code_pkg::*;

  // Cycles a codeword may take, from the specification's throughput figure
  localparam int unsigned CycleTarget = 211;
  localparam longint unsigned Watchdog = 400_000;
  localparam int unsigned WordW = 16;

  // Encodable profile with its codewords and parity structure
  class tb_case;
    string name;
    ref_profile prof;
    ref_cw_set words;
    int unsigned shift_a;
    int unsigned shift_b;
    int unsigned row_r;
  endclass

  // Job and the codeword it must produce
  class tb_job;
    int unsigned id;
    tb_case code;
    profile_t number;
    gen_t gen;
    int unsigned word;
    ref_word_t plane[];
    longint unsigned t_payload_done;
    longint unsigned t_parity_done;
  endclass

  // Clock, reset and datapath
  logic clk;
  logic rst_n;

  logic job_valid;
  logic job_ready;
  enc_job_t job;
  logic beat_valid;
  logic beat_ready;
  enc_beat_t beat;
  logic parity_valid;
  logic parity_ready;
  enc_beat_t parity;
  logic map_req_valid;
  logic map_req_ready;
  profile_t map_req_profile;
  logic map_valid;
  logic map_ready;
  colmap_beat_t map_beat;
  logic inval_valid;
  profile_t inval_profile;

  initial clk = 1'b0;
  always #2 clk = ~clk;

  always @(posedge clk) cycle <= cycle + 1;

  ks_tb_reset u_reset (
      .clk_i (clk),
      .rst_no(rst_n)
  );

  ks_enc_core #(
      .MAX_Z(MAX_Z)
  ) u_dut (
      .clk_i            (clk),
      .rst_ni           (rst_n),
      .job_valid_i      (job_valid),
      .job_ready_o      (job_ready),
      .job_i            (job),
      .beat_valid_i     (beat_valid),
      .beat_ready_o     (beat_ready),
      .beat_i           (beat),
      .parity_valid_o   (parity_valid),
      .parity_ready_i   (parity_ready),
      .parity_o         (parity),
      .map_req_valid_o  (map_req_valid),
      .map_req_ready_i  (map_req_ready),
      .map_req_profile_o(map_req_profile),
      .map_valid_i      (map_valid),
      .map_ready_o      (map_ready),
      .map_i            (map_beat),
      .inval_valid_i    (inval_valid),
      .inval_profile_i  (inval_profile)
  );

  ks_tb_stream_source #(
      .T(enc_job_t)
  ) u_job_source (
      .clk_i  (clk),
      .hold_i (!rst_n),
      .valid_o(job_valid),
      .ready_i(job_ready),
      .data_o (job)
  );

  ks_tb_stream_source #(
      .T(enc_beat_t)
  ) u_beat_source (
      .clk_i  (clk),
      .hold_i (!rst_n),
      .valid_o(beat_valid),
      .ready_i(beat_ready),
      .data_o (beat)
  );

  // Cases, the profile table the map model serves, and the jobs in flight
  tb_case cases[$];
  tb_case table_case[NumProfiles];
  gen_t table_gen[NumProfiles];
  int unsigned fetches[NumProfiles];
  tb_job offered[$];
  tb_job waiting[$];
  tb_job done_jobs[$];
  int unsigned next_id = 0;
  int unsigned parity_percent = 100;
  int unsigned map_percent = 100;
  int unsigned out_beat = 0;
  bit word_bad = 1'b0;
  int unsigned checked_words = 0;
  int unsigned ready_in_reset = 0;

  // Load one case and check its codewords against H x = 0
  function automatic tb_case load_case(string dir, string name, int unsigned a, int unsigned b,
                                       int unsigned r);
    tb_case c = new();
    ref_word_t plane[];
    c.name = name;
    c.prof = ref_load_profile({dir, "/", name, ".prof"});
    c.words = ref_load_cw({dir, "/", name, ".cw"});
    c.shift_a = a;
    c.shift_b = b;
    c.row_r = r;
    for (int unsigned w = 0; w < c.words.count; w++) begin
      c.words.get(w, plane);
      if (!ref_is_codeword(c.prof, plane)) $fatal(1, "%s codeword %0d: nonzero syndrome", name, w);
    end
    return c;
  endfunction

  // Read the parity table and every encodable case that fits the build
  task automatic load_cases(string dir);
    int fd;
    string line;
    string name;
    int unsigned encodable, a, b, r;
    tb_case c;
    fd = ref_open_case({dir, "/enc.parity"});
    while ($fgets(
        line, fd
    ) != 0) begin
      if ($sscanf(line, "%s %d %d %d %d", name, encodable, a, b, r) != 5) continue;
      if (encodable == 0) continue;
      c = load_case(dir, name, a, b, r);
      if (c.prof.z > MAX_Z) begin
        $display("skip %s: Z %0d above MAX_Z %0d", name, c.prof.z, MAX_Z);
        continue;
      end
      $display("loaded %s: Z %0d, mb %0d, kb %0d, %0d codewords", name, c.prof.z, c.prof.mb,
               c.prof.kb, c.words.count);
      cases.push_back(c);
    end
    $fclose(fd);
    if (cases.size() == 0) $fatal(1, "no encodable case in %s", dir);
  endtask

  function automatic tb_case find_case(string name);
    foreach (cases[i]) if (cases[i].name == name) return cases[i];
    return null;
  endfunction

  // Put a case into the profile table under a number and generation
  function automatic void place(profile_t number, tb_case c, gen_t gen);
    table_case[number] = c;
    table_gen[number]  = gen;
  endfunction

  // Offer one job; its payload follows once it is taken
  function automatic tb_job send(profile_t number, int unsigned word = 0);
    tb_job j = new();
    tb_case c = table_case[number];
    enc_job_t item;
    j.id = next_id++;
    j.code = c;
    j.number = number;
    j.gen = table_gen[number];
    j.word = word % c.words.count;
    c.words.get(j.word, j.plane);
    item.profile = number;
    item.gen = j.gen;
    item.geom = c.prof.geom();
    item.parity.shift_a = ShiftW'(c.shift_a);
    item.parity.shift_b = ShiftW'(c.shift_b);
    item.parity.row_r = BlockRowW'(c.row_r);
    offered.push_back(j);
    u_job_source.push(item);
    return j;
  endfunction

  // Queue the payload beats of each job the datapath takes
  always @(posedge clk) begin
    if (rst_n && job_valid && job_ready) begin
      automatic tb_job j = offered.pop_front();
      automatic int unsigned beats = j.code.prof.payload_beats();
      for (int unsigned b = 0; b < beats; b++) begin
        enc_beat_t item;
        item.data = j.plane[b] & ref_payload_mask(j.code.prof, b);
        item.last = b == beats - 1;
        u_beat_source.push(item);
      end
      waiting.push_back(j);
    end
  end

  // Note when each job's last payload beat is taken
  int unsigned payload_job = 0;
  always @(posedge clk) begin
    if (rst_n && beat_valid && beat_ready && beat.last) begin
      if (payload_job < waiting.size()) waiting[payload_job].t_payload_done = cycle;
      payload_job++;
    end
  end

  // Take codeword beats at random and compare them with the plane
  always @(posedge clk) begin
    if (!rst_n) begin
      parity_ready <= 1'b0;
      if (parity_valid) tb_fail("parity_valid_o high in reset");
    end else begin
      if (parity_valid && parity_ready) begin
        if (waiting.size() == 0) begin
          tb_fail("codeword beat without a job");
        end else begin
          automatic tb_job j = waiting[0];
          automatic int unsigned first = j.code.prof.k_bits() / BeatW;
          automatic int unsigned count = j.code.prof.plane_beats() - first;
          automatic ref_word_t expect_beat = j.plane[first+out_beat];
          automatic bit expect_last = out_beat == count - 1;
          if (parity.data !== expect_beat || parity.last !== expect_last) begin
            $display("[%0d] job %0d (%s word %0d) beat %0d: got last %0b %h, expected last %0b %h",
                     cycle, j.id, j.code.name, j.word, first + out_beat, parity.last, parity.data,
                     expect_last, expect_beat);
            word_bad = 1'b1;
          end
          out_beat++;
          if (expect_last || parity.last) begin
            tb_check(!word_bad, $sformatf(
                     "job %0d codeword (%s word %0d)", j.id, j.code.name, j.word));
            word_bad = 1'b0;
            j.t_parity_done = cycle;
            checked_words++;
            done_jobs.push_back(j);
            void'(waiting.pop_front());
            payload_job = payload_job > 0 ? payload_job - 1 : 0;
            out_beat = 0;
          end
        end
      end
      parity_ready <= chance(parity_percent);
    end
  end

  // Serve column map fetches from the profile table, one at a time, with
  // random gaps before the grant and between beats
  logic fetching;
  profile_t fetch_number;
  int unsigned fetch_col;
  always @(posedge clk) begin
    if (!rst_n) begin
      map_req_ready <= 1'b0;
      map_valid <= 1'b0;
      fetching  = 1'b0;
      fetch_col = 0;
    end else begin
      map_req_ready <= 1'b0;
      if (map_valid && map_ready) begin
        map_valid <= 1'b0;
        if (map_beat.last) fetching = 1'b0;
      end
      if (map_req_valid && map_req_ready) begin
        fetching = 1'b1;
        fetch_number = map_req_profile;
        fetch_col = 0;
        fetches[map_req_profile]++;
        if (table_case[map_req_profile] == null) tb_fail("fetch of an empty profile slot");
      end else if (!fetching && map_req_valid && !map_req_ready && chance(map_percent)) begin
        map_req_ready <= 1'b1;
      end
      if (fetching && (!map_valid || map_ready) && fetch_col < table_case[fetch_number].prof.nb
          && chance(
              map_percent
          )) begin
        map_valid <= 1'b1;
        map_beat <= table_case[fetch_number].prof.colmap_beat(
            fetch_col, fetch_number, table_gen[fetch_number]
        );
        fetch_col++;
      end
    end
  end

  // Check that no input is taken in reset
  always @(posedge clk) begin
    if (!rst_n && (job_ready || beat_ready || map_ready)) ready_in_reset++;
  end

  // Pulse the invalidate of one profile
  task automatic invalidate(profile_t number);
    @(negedge clk);
    inval_valid   = 1'b1;
    inval_profile = number;
    @(negedge clk);
    inval_valid = 1'b0;
  endtask

  // Set the share of cycles each stream moves on
  function automatic void stalls(int unsigned job_pct, int unsigned beat_pct, int unsigned out_pct,
                                 int unsigned map_pct);
    u_job_source.percent = job_pct;
    u_beat_source.percent = beat_pct;
    parity_percent = out_pct;
    map_percent = map_pct;
  endfunction

  function automatic void random_stalls();
    stalls($urandom_range(30, 100), $urandom_range(30, 100), $urandom_range(30, 100),
           $urandom_range(30, 100));
  endfunction

  // Wait until every job offered so far has produced its codeword
  task automatic drain(string what);
    longint unsigned start = cycle;
    while (offered.size() != 0 || waiting.size() != 0) begin
      @(posedge clk);
      if (cycle - start > Watchdog) begin
        tb_fail($sformatf(
                "%s: %0d jobs still open after %0d cycles",
                what,
                offered.size() + waiting.size(),
                Watchdog
                ));
        return;
      end
    end
    tb_check(1'b1, $sformatf("%s: all codewords out", what));
    $display("[%0d] %s: all codewords out, %0d checked so far", cycle, what, checked_words);
  endtask

  function automatic int unsigned total_fetches();
    int unsigned sum = 0;
    foreach (fetches[i]) sum += fetches[i];
    return sum;
  endfunction

  // Drop every job in flight, for a reset
  function automatic void forget_jobs();
    u_job_source.flush();
    u_beat_source.flush();
    offered.delete();
    waiting.delete();
    payload_job = 0;
    out_beat = 0;
    word_bad = 1'b0;
  endfunction

  task automatic start_up();
    u_reset.power_on();
    repeat (4) @(posedge clk);
    u_reset.leave();
    @(posedge clk);
  endtask

  // Place every case under its own profile number
  function automatic void place_all();
    foreach (cases[i]) place(profile_t'(i), cases[i], gen_t'(16 + i));
  endfunction

  // Each case on its own: every codeword, no stalls, then with stalls
  task automatic test_each();
    place_all();
    foreach (cases[i]) begin
      stalls(100, 100, 100, 100);
      for (int unsigned w = 0; w < cases[i].words.count; w++) void'(send(profile_t'(i), w));
      drain($sformatf("%s without stalls", cases[i].name));
      stalls(50, 60, 40, 50);
      for (int unsigned w = 0; w < cases[i].words.count; w++) void'(send(profile_t'(i), w));
      drain($sformatf("%s with stalls", cases[i].name));
    end
  endtask

  // Random mix of every case with random stalls on every stream
  task automatic test_random();
    place_all();
    for (int round = 0; round < 6; round++) begin
      random_stalls();
      repeat (12) begin
        int unsigned pick = $urandom_range(cases.size() - 1);
        void'(send(profile_t'(pick), $urandom));
      end
      drain($sformatf("random round %0d", round));
    end
  endtask

  // Pairs of profiles in alternation: each is fetched once, then both
  // copies stay valid
  task automatic test_alternate();
    string pairs[$][2];
    place_all();
    if (MAX_Z >= 256) pairs.push_back('{"enc_z256", "enc_z256_b"});
    pairs.push_back('{"enc_z32", "enc_dense"});
    pairs.push_back('{"enc_empty", "enc_min"});
    pairs.push_back('{"enc_z48", "enc_z96_k11"});
    foreach (pairs[p]) begin
      int unsigned fetched = total_fetches();
      int unsigned numbers[2];
      for (int s = 0; s < 2; s++) begin
        tb_case c = find_case(pairs[p][s]);
        if (c == null) $fatal(1, "case %s missing", pairs[p][s]);
        foreach (cases[i]) if (cases[i] == c) numbers[s] = i;
      end

      // Invalidate both first, so that each must be fetched exactly once
      invalidate(profile_t'(numbers[0]));
      invalidate(profile_t'(numbers[1]));
      random_stalls();
      for (int unsigned n = 0; n < 16; n++) void'(send(profile_t'(numbers[n%2]), n / 2));
      drain($sformatf("%s and %s in alternation", pairs[p][0], pairs[p][1]));
      tb_check(total_fetches() - fetched == 2, $sformatf(
               "%s and %s in alternation: %0d fetches, expected 2",
               pairs[p][0],
               pairs[p][1],
               total_fetches() - fetched
               ));
    end
  endtask

  // Three profiles in rotation, so that every job refetches its map
  task automatic test_rotate();
    place_all();
    for (int round = 0; round < 3; round++) begin
      int unsigned picks[3];
      int unsigned fetched = total_fetches();
      picks[0] = $urandom_range(cases.size() - 1);
      do picks[1] = $urandom_range(cases.size() - 1); while (picks[1] == picks[0]);
      do
      picks[2] = $urandom_range(cases.size() - 1);
      while (picks[2] == picks[0] || picks[2] == picks[1]);
      random_stalls();
      for (int unsigned n = 0; n < 12; n++) void'(send(profile_t'(picks[n%3]), $urandom));
      drain($sformatf(
            "rotation of %s, %s and %s",
            cases[picks[0]].name,
            cases[picks[1]].name,
            cases[picks[2]].name
            ));
      tb_check(total_fetches() - fetched >= 10, $sformatf(
               "rotation round %0d: %0d fetches for 12 jobs", round, total_fetches() - fetched));
    end
  endtask

  // Reload a profile number with another matrix, and invalidate during a
  // fetch
  task automatic test_reload();
    tb_case first_code = cases[0];
    tb_case second_code = cases[cases.size()-1];
    profile_t number = 4'd9;
    int unsigned fetched;

    stalls(100, 100, 100, 100);
    place(number, first_code, 8'd41);
    for (int unsigned n = 0; n < 3; n++) void'(send(number, n));
    drain($sformatf("profile 9 holds %s", first_code.name));

    // A reload raises the generation and invalidates the old copy
    invalidate(number);
    place(number, second_code, 8'd42);
    fetched = fetches[number];
    for (int unsigned n = 0; n < 3; n++) void'(send(number, n));
    drain($sformatf("profile 9 reloaded with %s", second_code.name));
    tb_check(fetches[number] - fetched == 1, $sformatf(
             "reload: %0d fetches of profile 9, expected 1", fetches[number] - fetched));

    // A matching copy is used again without a fetch
    fetched = fetches[number];
    void'(send(number, 1));
    drain("profile 9 again");
    tb_check(fetches[number] == fetched, "unchanged profile is not fetched again");

    // An invalidate with the same generation still drops the copy
    invalidate(number);
    void'(send(number, 2));
    drain("profile 9 after an invalidate");
    tb_check(fetches[number] - fetched == 1, "invalidated copy is fetched again");

    // An invalidate while the fetch runs leaves no valid copy behind
    invalidate(number);
    fetched = fetches[number];
    stalls(100, 100, 100, 10);
    void'(send(number, 0));
    wait (fetching);
    repeat (3) @(posedge clk);
    invalidate(number);
    drain("profile 9 invalidated during its fetch");
    stalls(100, 100, 100, 100);
    void'(send(number, 1));
    drain("profile 9 after the cut fetch");
    tb_check(fetches[number] - fetched == 2, $sformatf(
             "invalidate during a fetch: %0d fetches, expected 2", fetches[number] - fetched));
  endtask

  // Reset in mid-traffic, then a job offered at once and more traffic
  task automatic test_reset();
    place_all();
    for (int round = 0; round < 4; round++) begin
      random_stalls();
      repeat (10) void'(send(profile_t'($urandom_range(cases.size() - 1)), $urandom));
      repeat ($urandom_range(20, 600)) @(posedge clk);
      u_reset.enter();
      forget_jobs();
      repeat ($urandom_range(1, 5)) @(posedge clk);
      u_reset.leave();
      tb_check(ready_in_reset == 0, $sformatf(
               "reset round %0d: no input ready in reset (%0d cycles)", round, ready_in_reset));
      stalls(100, 100, 100, 100);
      void'(send(profile_t'($urandom_range(cases.size() - 1)), $urandom));
      random_stalls();
      repeat (8) void'(send(profile_t'($urandom_range(cases.size() - 1)), $urandom));
      drain($sformatf("after reset round %0d", round));
    end
  endtask

  // Measure the cycles per codeword on back-to-back Z = 256 jobs without
  // stalls, on one profile and on two in alternation
  task automatic measure(string what, profile_t number_a, profile_t number_b, int unsigned jobs);
    tb_job sent[$];
    longint unsigned span;
    real per_word;
    longint unsigned latency = 0;
    stalls(100, 100, 100, 100);
    done_jobs.delete();
    for (int unsigned n = 0; n < jobs; n++)
      sent.push_back(send(n % 2 == 1 ? number_b : number_a, n));
    drain(what);
    span = sent[jobs-1].t_parity_done - sent[1].t_parity_done;
    per_word = real'(span) / real'(jobs - 2);
    foreach (sent[n]) begin
      if (sent[n].t_parity_done - sent[n].t_payload_done > latency)
        latency = sent[n].t_parity_done - sent[n].t_payload_done;
    end
    $display(
        "THROUGHPUT %s: %0.1f cycles a codeword over %0d codewords, parity done at most %0d cycles after the last payload beat",
        what, per_word, jobs - 2, latency);
    tb_check(per_word <= real'(CycleTarget), $sformatf(
             "%s: %0.1f cycles a codeword, target %0d", what, per_word, CycleTarget));
  endtask

  task automatic test_throughput();
    tb_case one = find_case("enc_z256");
    tb_case two = find_case("enc_z256_b");
    int unsigned fetched;
    if (one == null || two == null) begin
      tb_fail("throughput needs enc_z256 and enc_z256_b");
      return;
    end
    place(4'd0, one, 8'd1);
    place(4'd1, two, 8'd1);
    fetched = total_fetches();
    measure("enc_z256", 4'd0, 4'd0, 16);
    tb_check(total_fetches() - fetched == 1, "one profile is fetched once");
    fetched = total_fetches();
    measure("enc_z256 and enc_z256_b in alternation", 4'd0, 4'd1, 16);
    tb_check(total_fetches() - fetched == 1, "second profile is fetched once");
  endtask

  // Encode a payload by the parity equations of the specification, with
  // P_s v[k] = v[(k + s) mod Z]
  function automatic void encode(tb_case c, ref_word_t payload[], output ref_word_t plane[]);
    ref_profile p = c.prof;
    ref_word_t lambda[MaxRows];
    ref_word_t parity_col[MaxRows];
    ref_word_t sum = '0;
    logic [2*BeatW-1:0] wide;
    for (int unsigned i = 0; i < MaxRows; i++) lambda[i] = '0;
    for (int unsigned e = 0; e < p.entry_row.size(); e++) begin
      if (p.entry_col[e] < p.kb) begin
        lambda[p.entry_row[e]] ^= ref_rot_down(payload[p.entry_col[e]], p.entry_shift[e], p.z);
      end
    end
    for (int unsigned i = 0; i < p.mb; i++) sum ^= lambda[i];
    parity_col[0] = ref_rot_up(sum, c.shift_b, p.z);
    parity_col[1] = lambda[0] ^ ref_rot_down(parity_col[0], c.shift_a, p.z);
    for (int unsigned j = 1; j + 1 < p.mb; j++) begin
      parity_col[j+1] = parity_col[j] ^ lambda[j];
      if (j == c.row_r) parity_col[j+1] ^= ref_rot_down(parity_col[0], c.shift_b, p.z);
    end

    // Lay the columns into the plane
    plane = new[p.plane_beats()];
    foreach (plane[b]) plane[b] = '0;
    for (int unsigned col = 0; col < p.nb; col++) begin
      int unsigned start = col * p.z;
      wide = {{BeatW{1'b0}}, col < p.kb ? payload[col] : parity_col[col-p.kb]};
      wide = wide << (start % BeatW);
      plane[start/BeatW] |= wide[BeatW-1:0];
      if (start / BeatW + 1 < plane.size()) plane[start/BeatW+1] |= wide[2*BeatW-1:BeatW];
    end
  endfunction

  // Draw an encodable profile of the given size and encode random payloads
  // into it; every codeword is checked against H x = 0
  function automatic tb_case random_case(string name, int unsigned mb, int unsigned kb,
                                         int unsigned z, int unsigned max_degree,
                                         int unsigned words);
    tb_case c = new();
    ref_profile p = new(name, mb, kb + mb, z);
    ref_word_t payload[];
    ref_word_t plane[];
    int unsigned rows[$];
    c.name = name;
    c.prof = p;
    c.shift_a = $urandom_range(z - 1);
    c.shift_b = $urandom_range(z - 1);
    c.row_r = $urandom_range(1, mb - 2);
    c.words = new();
    c.words.count = words;
    c.words.beats = p.plane_beats();

    // Payload columns of random degree and rows, then the parity part
    for (int unsigned col = 0; col < kb; col++) begin
      int unsigned degree = $urandom_range(max_degree < mb ? max_degree : mb);
      rows = {};
      for (int unsigned row = 0; row < mb; row++) rows.push_back(row);
      rows.shuffle();
      for (int unsigned e = 0; e < degree; e++) p.add_entry(rows[e], col, $urandom_range(z - 1));
    end
    p.add_entry(0, kb, c.shift_a);
    p.add_entry(c.row_r, kb, c.shift_b);
    p.add_entry(mb - 1, kb, c.shift_a);
    for (int unsigned j = 1; j < mb; j++) begin
      p.add_entry(j - 1, kb + j, 0);
      p.add_entry(j, kb + j, 0);
    end

    for (int unsigned w = 0; w < words; w++) begin
      payload = new[kb];
      foreach (payload[col]) begin
        for (int unsigned part = 0; part < BeatW / 32; part++) payload[col][32*part+:32] = $urandom;
        payload[col] &= ref_lane_mask(z);
      end
      encode(c, payload, plane);
      if (!ref_is_codeword(p, plane)) $fatal(1, "%s word %0d: testbench encoder broken", name, w);
      foreach (plane[b]) c.words.word.push_back(plane[b]);
    end
    $display("drew %s: Z %0d, mb %0d, kb %0d, a %0d, b %0d, r %0d", name, z, mb, kb, c.shift_a,
             c.shift_b, c.row_r);
    return c;
  endfunction

  // Random encodable profiles of every size the build takes, including a
  // last parity column that crosses a beat boundary (Z = 48, nb = 11 and
  // Z = 80, nb = 13), run in random order with random stalls
  task automatic test_generated();
    tb_case drawn[$];
    drawn.push_back(random_case("cross_z48", 4, 7, 48, 4, 3));
    drawn.push_back(random_case("cross_z80", 5, 8, 80, 5, 3));
    drawn.push_back(random_case("min_z32", 3, 1, 32, 3, 3));
    drawn.push_back(random_case("wide_zmax", 12, 152 - 12, MAX_Z, 4, 2));
    drawn.push_back(random_case("dense_z112", 12, 6, 112, 12, 3));
    for (int unsigned n = drawn.size(); n < NumProfiles; n++) begin
      int unsigned mb = $urandom_range(3, MaxRows);
      int unsigned kb = $urandom_range(1, 24);
      int unsigned z = WordW * $urandom_range(2, MAX_Z / WordW);
      drawn.push_back(random_case($sformatf("drawn_%0d", n), mb, kb, z, $urandom_range(1, 12), 3));
    end
    foreach (drawn[i]) place(profile_t'(i), drawn[i], gen_t'($urandom));
    for (int round = 0; round < 4; round++) begin
      random_stalls();
      repeat (24) void'(send(profile_t'($urandom_range(drawn.size() - 1)), $urandom));
      drain($sformatf("drawn profiles, round %0d", round));
    end
  endtask

  // Watchdog
  always @(posedge clk) begin
    if (tb_watchdog(Watchdog * 20)) tb_finish("watchdog");
  end

  initial begin
    string test_name;
    string dir;
    int unsigned seed;
    inval_valid   = 1'b0;
    inval_profile = '0;
    if (!$value$plusargs("test=%s", test_name)) $fatal(1, "no +test given");
    if (!$value$plusargs("cases=%s", dir)) dir = "dv/tests/cases";
    if ($value$plusargs("seed=%d", seed)) void'($urandom(seed));
    show_passes = $test$plusargs("trace");
    load_cases(dir);
    start_up();
    $display("== test %s, MAX_Z %0d", test_name, MAX_Z);
    case (test_name)
      "each": test_each();
      "random": test_random();
      "alternate": test_alternate();
      "rotate": test_rotate();
      "reload": test_reload();
      "reset": test_reset();
      "throughput": test_throughput();
      "generated": test_generated();
      default: $fatal(1, "unknown test %s", test_name);
    endcase
    repeat (20) @(posedge clk);
    tb_check(!parity_valid && waiting.size() == 0, "nothing left over at the end");
    tb_check(checked_words > 0, $sformatf("%0d codewords checked", checked_words));
    tb_finish(test_name);
  end

endmodule
