// Threshold tracker testbench

// The model keeps its state in blocking assignments inside the clocked
// monitor, and rst_n drives both the tracker's asynchronous reset and the
// monitor's clocked checks
/* verilator lint_off BLKSEQ */
/* verilator lint_off DECLFILENAME */
/* verilator lint_off SYNCASYNCNET */

module tb_tracker;
  import ks_pkg::*;
  import ks_unit_tb_pkg::*;

  localparam int unsigned Sets = TrackerEntries / TrackerWays;
  localparam int unsigned ClearCycles = Sets;
  localparam int unsigned ResetBusyCycles = Sets + 1;
  localparam int unsigned AnswerLatency = 3;
  localparam int unsigned KeyW = DieW + PageTypeW + RowAddrW;

  typedef logic [KeyW-1:0] key_t;
  typedef logic [RowAddrW-1:0] row_t;
  typedef logic [PageTypeW-1:0] page_t;

  typedef struct {
    key_t key;
    offsets_t offsets;
  } model_entry_t;

  logic clk = 1'b0;
  logic rst_n;
  always #5 clk = !clk;

  ks_tb_reset u_reset (
      .clk_i (clk),
      .rst_no(rst_n)
  );

  // Tracker and its ports
  trk_cfg_t cfg;
  logic clear;
  logic busy;
  logic lk_valid;
  logic lk_ready;
  trk_lookup_t lk;
  logic ans_valid;
  logic ans_ready;
  trk_answer_t ans;
  logic up_valid;
  logic up_ready;
  trk_update_t up;
  logic hit_pulse;
  logic miss_pulse;

  ks_tracker u_dut (
      .clk_i      (clk),
      .rst_ni     (rst_n),
      .cfg_i      (cfg),
      .clear_i    (clear),
      .busy_o     (busy),
      .lk_valid_i (lk_valid),
      .lk_ready_o (lk_ready),
      .lk_i       (lk),
      .ans_valid_o(ans_valid),
      .ans_ready_i(ans_ready),
      .ans_o      (ans),
      .up_valid_i (up_valid),
      .up_ready_o (up_ready),
      .up_i       (up),
      .hit_o      (hit_pulse),
      .miss_o     (miss_pulse)
  );

  // Test state
  string test_name;
  bit trace;
  longint unsigned cycle_limit;
  int unsigned lk_gap;
  int unsigned up_gap;
  int unsigned stall;
  int unsigned hits_seen;
  int unsigned misses_seen;
  int unsigned lookups_taken;
  int unsigned updates_taken;

  // Reference model, written from the specification
  model_entry_t model_table[int unsigned][$];
  trk_answer_t expected[$];
  longint unsigned taken_at[$];
  int unsigned fastest_answer;
  int unsigned slowest_answer;
  int unsigned busy_left;
  bit hit_pulse_due;
  bit miss_pulse_due;

  function automatic key_t model_key(die_t die, row_t row, page_t page_type, int unsigned shift);
    return {die, page_type, row_t'(row >> shift)};
  endfunction

  function automatic int unsigned model_set(key_t key);
    logic [39:0] padded;
    logic [ 9:0] folded;
    padded = 40'(key);
    folded = padded[9:0] ^ padded[19:10] ^ padded[29:20] ^ padded[39:30];
    return int'(folded);
  endfunction

  function automatic int model_find(int unsigned set, key_t key);
    if (!model_table.exists(set)) return -1;
    foreach (model_table[set][i]) begin
      if (model_table[set][i].key == key) return i;
    end
    return -1;
  endfunction

  function automatic trk_answer_t model_lookup(trk_lookup_t request, bit drop);
    trk_answer_t answer;
    key_t key;
    int unsigned set;
    int found;
    model_entry_t entry;
    answer = '{ctx: request.ctx, hit: 1'b0, offsets: '0};
    if (drop) return answer;
    key   = model_key(request.die, request.row, request.page_type, int'(cfg.group_shift));
    set   = model_set(key);
    found = model_find(set, key);
    if (found < 0) return answer;
    entry = model_table[set][found];
    model_table[set].delete(found);
    model_table[set].push_front(entry);
    answer.hit = 1'b1;
    answer.offsets = entry.offsets;
    return answer;
  endfunction

  function automatic void model_update(trk_update_t request, bit drop);
    key_t key;
    int unsigned set;
    int found;
    if (drop) return;
    key   = model_key(request.die, request.row, request.page_type, int'(cfg.group_shift));
    set   = model_set(key);
    found = model_find(set, key);
    if (found >= 0) model_table[set].delete(found);
    model_table[set].push_front('{key: key, offsets: request.offsets});
    if (model_table[set].size() > TrackerWays) void'(model_table[set].pop_back());
  endfunction

  function automatic int unsigned model_entries();
    int unsigned total = 0;
    foreach (model_table[s]) total += model_table[s].size();
    return total;
  endfunction

  // Build a row whose key with this shift falls in the given set
  function automatic trk_update_t make_in_set(int unsigned set, int unsigned shift);
    trk_update_t request;
    row_t shifted;
    key_t key;
    logic [9:0] low;
    request.die = die_t'($urandom);
    request.page_type = page_t'($urandom);
    shifted = row_t'($urandom) & row_t'((32'h1 << (RowAddrW - shift)) - 1) & ~row_t'(10'h3FF);
    key = {request.die, request.page_type, shifted};
    low = 10'(set) ^ 10'(model_set(key));
    shifted = shifted | row_t'(low);
    request.row = row_t'(shifted << shift) | row_t'($urandom & ((32'h1 << shift) - 1));
    for (int unsigned i = 0; i < NumOffsets; i++) request.offsets[i] = offset_t'($urandom);
    return request;
  endfunction

  function automatic trk_update_t random_update();
    trk_update_t request;
    request.die = die_t'($urandom);
    request.row = row_t'($urandom);
    request.page_type = page_t'($urandom);
    for (int unsigned i = 0; i < NumOffsets; i++) request.offsets[i] = offset_t'($urandom);
    return request;
  endfunction

  function automatic trk_update_t new_offsets(trk_update_t request);
    for (int unsigned i = 0; i < NumOffsets; i++) request.offsets[i] = offset_t'($urandom);
    return request;
  endfunction

  function automatic trk_lookup_t lookup_of(trk_update_t request);
    trk_lookup_t lookup;
    lookup.ctx = ctx_t'($urandom);
    lookup.die = request.die;
    lookup.row = request.row;
    lookup.page_type = request.page_type;
    return lookup;
  endfunction

  // Lookup and update drivers. They keep offering through reset, so that the
  // tracker is seen to take nothing while its reset is asserted.
  trk_lookup_t lk_items[$];
  trk_update_t up_items[$];
  bit flush;

  always @(posedge clk) begin
    if (flush) begin
      lk_valid <= 1'b0;
      up_valid <= 1'b0;
      flush = 1'b0;
    end else begin
      if (!lk_valid || lk_ready) begin
        lk_valid <= 1'b0;
        if (lk_items.size() > 0 && $urandom_range(99) >= lk_gap) begin
          lk <= lk_items.pop_front();
          lk_valid <= 1'b1;
        end
      end
      if (!up_valid || up_ready) begin
        up_valid <= 1'b0;
        if (up_items.size() > 0 && $urandom_range(99) >= up_gap) begin
          up <= up_items.pop_front();
          up_valid <= 1'b1;
        end
      end
    end
  end

  // Answer sink with random backpressure
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) ans_ready <= 1'b0;
    else ans_ready <= $urandom_range(99) >= stall;
  end

  // Monitor: apply every transfer to the model in the order the ports take them
  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (tb_watchdog(cycle_limit)) finish_test();
    if (rst_n) begin
      bit drop;
      trk_answer_t want;

      if (busy !== (busy_left > 0)) begin
        tb_fail($sformatf("busy_o %b, expected %b", busy, busy_left > 0));
      end
      if (hit_pulse !== hit_pulse_due || miss_pulse !== miss_pulse_due) begin
        tb_fail($sformatf(
                "hit_o %b miss_o %b, expected %b %b",
                hit_pulse,
                miss_pulse,
                hit_pulse_due,
                miss_pulse_due
                ));
      end
      hit_pulse_due = 1'b0;
      miss_pulse_due = 1'b0;

      drop = clear || busy || !cfg.enable;
      if (lk_valid && lk_ready && up_valid && up_ready) begin
        tb_fail("lookup and update taken in one cycle");
      end
      if (lk_valid && lk_ready) begin
        lookups_taken++;
        want = model_lookup(lk, drop);
        expected.push_back(want);
        taken_at.push_back(cycle);
        if (trace) begin
          $display("[%0d] lookup ctx %0d die %0d row %h page %0d%s -> %s", cycle, lk.ctx, lk.die,
                   lk.row, lk.page_type, drop ? " (dropped)" : "", want.hit ? "hit" : "miss");
        end
      end
      if (up_valid && up_ready) begin
        updates_taken++;
        model_update(up, drop);
        if (trace) begin
          $display("[%0d] update die %0d row %h page %0d offsets %h%s", cycle, up.die, up.row,
                   up.page_type, up.offsets, drop ? " (dropped)" : "");
        end
      end

      if (ans_valid && ans_ready) begin
        if (expected.size() == 0) begin
          tb_fail($sformatf("answer ctx %0d with no lookup outstanding", ans.ctx));
        end else begin
          int unsigned latency;
          want = expected.pop_front();
          latency = int'(cycle - taken_at.pop_front());
          if (latency < fastest_answer) fastest_answer = latency;
          if (latency > slowest_answer) slowest_answer = latency;
          if (latency < AnswerLatency) begin
            tb_fail($sformatf("answer ctx %0d offered %0d cycles after its lookup", ans.ctx,
                              latency));
          end
          if (ans !== want) begin
            tb_fail($sformatf(
                    "answer ctx %0d hit %b offsets %h, expected ctx %0d hit %b offsets %h",
                    ans.ctx,
                    ans.hit,
                    ans.offsets,
                    want.ctx,
                    want.hit,
                    want.offsets
                    ));
          end else begin
            tb_pass("answer");
          end
        end
        hit_pulse_due  = ans.hit;
        miss_pulse_due = !ans.hit;
        if (ans.hit) hits_seen++;
        else misses_seen++;
      end

      if (busy_left > 0) busy_left--;
      if (clear && !busy) begin
        model_table.delete();
        busy_left = ClearCycles;
        if (trace) $display("[%0d] clear", cycle);
      end
    end
  end

  // Nothing is taken or answered in reset or in the first cycle after it
  bit first_after_reset;

  always @(posedge clk) begin
    if (!rst_n || first_after_reset) begin
      if (lk_ready !== 1'b0 || up_ready !== 1'b0 || ans_valid !== 1'b0) begin
        tb_fail($sformatf(
                "ready or answer valid in %s", rst_n ? "the first cycle after reset" : "reset"));
      end
    end else if ($isunknown({busy, lk_ready, up_ready, ans_valid, hit_pulse, miss_pulse})) begin
      tb_fail("control output unknown");
    end
    first_after_reset = 1'b0;
  end

  // Helpers
  task automatic wait_cycles(int unsigned cycles);
    repeat (cycles) @(posedge clk);
  endtask

  task automatic drain(int unsigned limit);
    int unsigned waited = 0;
    while (lk_items.size() > 0 || up_items.size() > 0 || lk_valid || up_valid ||
           expected.size() > 0) begin
      @(posedge clk);
      waited++;
      if (waited == limit) begin
        tb_fail($sformatf(
                "watchdog: %0d lookups, %0d updates and %0d answers left after %0d cycles",
                lk_items.size(),
                up_items.size(),
                expected.size(),
                limit
                ));
        finish_test();
      end
    end
    wait_cycles(2);
    $display("[%0d] drained: %0d checks passed, %0d hits, %0d misses, %0d entries", cycle, passed,
             hits_seen, misses_seen, model_entries());
  endtask

  task automatic wait_idle();
    while (busy_left > 0) @(posedge clk);
    @(posedge clk);
  endtask

  // Reset for some cycles; with offer set, both ports offer a transfer from
  // inside the reset into the first cycle after it
  task automatic apply_reset(int unsigned cycles, bit offer);
    u_reset.enter();
    if (trace) $display("[%0d] reset", cycle);
    lk_items.delete();
    up_items.delete();
    expected.delete();
    taken_at.delete();
    model_table.delete();
    hit_pulse_due = 1'b0;
    miss_pulse_due = 1'b0;
    flush = 1'b1;
    @(negedge clk);
    if (offer) begin
      lk_items.push_back(lookup_of(random_update()));
      up_items.push_back(random_update());
      lk_gap = 0;
      up_gap = 0;
    end
    repeat (cycles) @(negedge clk);
    busy_left = ResetBusyCycles;
    first_after_reset = 1'b1;
    u_reset.release_now();
  endtask

  task automatic pulse_clear();
    @(negedge clk);
    clear = 1'b1;
    @(negedge clk);
    clear = 1'b0;
  endtask

  task automatic set_split(int unsigned wl_bits, int unsigned group_shift);
    @(negedge clk);
    cfg.wl_bits = SplitW'(wl_bits);
    cfg.group_shift = SplitW'(group_shift);
  endtask

  task automatic set_enable(bit enable);
    @(negedge clk);
    cfg.enable = enable;
  endtask

  // Write an entry and look it up again
  task automatic send_update(trk_update_t request);
    up_items.push_back(request);
  endtask

  task automatic send_lookup(trk_update_t request);
    lk_items.push_back(lookup_of(request));
  endtask

  function automatic void finish_test();
    $display("lookups %0d (%0d hit, %0d miss), updates %0d, model entries %0d", lookups_taken,
             hits_seen, misses_seen, updates_taken, model_entries());
    tb_finish(test_name);
  endfunction

  // Hits and misses on scattered keys
  task automatic test_basic();
    trk_update_t written[$];
    for (int i = 0; i < 64; i++) begin
      written.push_back(random_update());
      send_update(written[i]);
    end
    drain(2000);
    foreach (written[i]) send_lookup(written[i]);
    for (int i = 0; i < 64; i++) send_lookup(random_update());
    drain(2000);
    tb_check(hits_seen == 64, $sformatf("64 hits on written keys, saw %0d", hits_seen));
  endtask

  // Eviction order in one full set, with lookups changing the order
  task automatic test_lru();
    trk_update_t keys[8];
    int unsigned set = $urandom_range(Sets - 1);
    for (int i = 0; i < 8; i++) keys[i] = make_in_set(set, int'(cfg.group_shift));
    for (int i = 0; i < 4; i++) send_update(keys[i]);
    drain(200);
    send_lookup(keys[0]);
    send_lookup(keys[2]);
    drain(200);
    send_update(keys[4]);
    drain(200);
    tb_check(model_find(
             set, model_key(keys[1].die, keys[1].row, keys[1].page_type, int'(cfg.group_shift))
             ) < 0, "model evicted the least recently used key");
    for (int i = 0; i < 5; i++) send_lookup(keys[i]);
    drain(200);

    // Overwrite a key in place, then push out the rest one by one
    keys[3] = new_offsets(keys[3]);
    send_update(keys[3]);
    for (int i = 5; i < 8; i++) begin
      send_update(keys[i]);
      for (int j = 0; j < 8; j++) send_lookup(keys[j]);
    end
    drain(500);
    tb_check(hits_seen > 0 && misses_seen > 0, "both hits and misses in the full set");
  endtask

  // Back-to-back transfers on one set: both ports offer every cycle
  task automatic test_same_set();
    trk_update_t keys[6];
    int unsigned set = $urandom_range(Sets - 1);
    stall  = 0;
    lk_gap = 0;
    up_gap = 0;
    for (int i = 0; i < 6; i++) keys[i] = make_in_set(set, int'(cfg.group_shift));
    for (int round = 0; round < 200; round++) begin
      int unsigned pick = $urandom_range(5);
      if ($urandom_range(1) == 1) keys[pick] = new_offsets(keys[pick]);
      send_update(keys[pick]);
      send_lookup(keys[pick]);
      send_lookup(keys[$urandom_range(5)]);
    end
    drain(5000);
  endtask

  // One transfer a cycle with no hazards in the way
  task automatic test_pipeline();
    longint unsigned start;
    longint unsigned taken;
    stall  = 0;
    lk_gap = 0;
    up_gap = 0;
    for (int i = 0; i < 200; i++) send_update(random_update());
    @(posedge clk);
    start = cycle;
    drain(2000);
    taken = cycle - start;
    tb_check(taken <= 210, $sformatf("200 updates in %0d cycles", taken));
    for (int i = 0; i < 200; i++) lk_items.push_back(lookup_of(random_update()));
    @(posedge clk);
    start = cycle;
    fastest_answer = '1;
    slowest_answer = 0;
    drain(2000);
    taken = cycle - start;
    tb_check(taken <= 210, $sformatf("200 lookups answered in %0d cycles", taken));
    $display("[%0d] answers offered %0d to %0d cycles after their lookups", cycle, fastest_answer,
             slowest_answer);
    tb_check(fastest_answer == AnswerLatency && slowest_answer == AnswerLatency, $sformatf(
             "every answer offered %0d cycles after its lookup, saw %0d to %0d", AnswerLatency,
             fastest_answer, slowest_answer));
  endtask

  // Row split: bits below GROUP_SHIFT are ignored, WL_BITS moves nothing
  task automatic test_split();
    int unsigned splits[6] [2] = '{'{10, 3}, '{10, 0}, '{23, 23}, '{0, 0}, '{16, 7}, '{12, 12}};
    trk_update_t keys  [$];
    foreach (splits[s]) begin
      int unsigned shift = splits[s][1];
      set_split(splits[s][0], shift);
      keys.delete();
      for (int i = 0; i < 16; i++) begin
        keys.push_back(random_update());
        send_update(keys[i]);
      end
      drain(500);
      foreach (keys[i]) begin
        trk_update_t other = keys[i];

        // Same group, other wordline bits below the shift
        if (shift > 0) other.row = other.row ^ row_t'($urandom_range((1 << shift) - 1));
        send_lookup(other);

        // Neighbouring group and neighbouring block
        other = keys[i];
        if (shift < RowAddrW) other.row = other.row ^ row_t'(1 << shift);
        send_lookup(other);
        other = keys[i];
        other.row = other.row ^ row_t'(1 << splits[s][0]);
        send_lookup(other);
      end
      drain(500);

      // Another block boundary with the same shift finds the same entries
      if (splits[s][0] < RowAddrW - 1 && shift <= splits[s][0]) begin
        set_split(splits[s][0] + 1, shift);
        foreach (keys[i]) send_lookup(keys[i]);
        drain(500);
      end
    end

    // Entries written under one shift, looked up under another
    set_split(10, 3);
    keys.delete();
    for (int i = 0; i < 16; i++) begin
      keys.push_back(random_update());
      send_update(keys[i]);
    end
    drain(500);
    set_split(10, 5);
    foreach (keys[i]) send_lookup(keys[i]);
    drain(500);
    set_split(10, 3);
  endtask

  // TRACKER_CTRL.ENABLE clear: lookups miss, updates dropped, entries kept
  task automatic test_enable();
    trk_update_t keys[$];
    for (int i = 0; i < 32; i++) begin
      keys.push_back(random_update());
      send_update(keys[i]);
    end
    drain(500);
    set_enable(1'b0);
    foreach (keys[i]) begin
      send_lookup(keys[i]);
      send_update(new_offsets(keys[i]));
    end
    for (int i = 0; i < 16; i++) send_update(random_update());
    drain(1000);
    set_enable(1'b1);
    foreach (keys[i]) send_lookup(keys[i]);
    drain(1000);

    // Toggle it under traffic
    for (int i = 0; i < 400; i++) begin
      if ($urandom_range(3) == 0) send_update(keys[$urandom_range(keys.size()-1)]);
      else send_lookup(keys[$urandom_range(keys.size()-1)]);
    end
    for (int i = 0; i < 20; i++) begin
      wait_cycles($urandom_range(1, 30));
      set_enable(1'($urandom_range(1)));
    end
    set_enable(1'b1);
    drain(5000);
  endtask

  // Clear with traffic before, during and right after the sweep
  task automatic test_clear();
    trk_update_t keys[$];
    for (int i = 0; i < 200; i++) begin
      keys.push_back(random_update());
      send_update(keys[i]);
    end
    drain(1000);
    foreach (keys[i]) begin
      send_lookup(keys[i]);
      if (i % 5 == 0) send_update(new_offsets(keys[i]));
    end
    wait_cycles(40);
    pulse_clear();
    wait_cycles(300);

    // A second pulse while busy changes nothing
    pulse_clear();
    drain(5000);
    foreach (keys[i]) if (i < 64) send_update(keys[i]);
    for (int i = 0; i < 64; i++) send_lookup(keys[i]);
    wait_idle();
    drain(5000);
    foreach (keys[i]) send_lookup(keys[i]);
    drain(5000);
    tb_check(model_entries() == 0, "table empty after the clear");
    for (int i = 0; i < 8; i++) send_update(keys[i]);
    for (int i = 0; i < 8; i++) send_lookup(keys[i]);
    drain(500);
  endtask

  // Long stalls on the answer port
  task automatic test_backpressure();
    trk_update_t keys[$];
    int unsigned set = $urandom_range(Sets - 1);
    stall = 85;
    for (int i = 0; i < 12; i++) keys.push_back(make_in_set(set, int'(cfg.group_shift)));
    for (int i = 0; i < 24; i++) keys.push_back(random_update());
    for (int i = 0; i < 1500; i++) begin
      int unsigned pick = $urandom_range(keys.size() - 1);
      if ($urandom_range(3) == 0) send_update(new_offsets(keys[pick]));
      else send_lookup(keys[pick]);
    end
    drain(60000);
    stall = 100;
    for (int i = 0; i < 10; i++) send_lookup(keys[i]);
    wait_cycles(200);
    tb_check(expected.size() > 0 && expected.size() < 10, $sformatf(
             "lookups held back while answers wait, %0d of 10 taken", expected.size()));
    for (int i = 0; i < 10; i++) send_update(new_offsets(keys[i]));
    wait_cycles(100);
    tb_check(up_items.size() == 0 && !up_valid, "updates taken while answers wait");
    stall = 0;
    drain(500);
  endtask

  // Updates offered while lookups wait on a full answer queue. The grant is
  // then with the update port, so each update must be taken in the first
  // cycle that it is offered.
  task automatic test_credit_grant();
    trk_update_t keys[$];
    int unsigned ready_cycles = 0;
    int unsigned waits = 0;
    for (int i = 0; i < 12; i++) keys.push_back(random_update());
    stall  = 100;
    lk_gap = 0;
    up_gap = 0;
    for (int i = 0; i < 8; i++) send_lookup(keys[i]);
    wait_cycles(60);
    tb_check(expected.size() == 4 && lk_valid && !lk_ready, $sformatf(
             "four answers held and a lookup waiting, %0d held", expected.size()));

    // Sample the update port while no update is offered
    repeat (20) begin
      @(negedge clk);
      if (up_ready) ready_cycles++;
    end
    $display("[%0d] up_ready_o high in %0d of 20 cycles with lookups held back", cycle,
             ready_cycles);
    tb_check(ready_cycles == 20, $sformatf(
             "grant with the update port while lookups wait on answers, ready in %0d of 20 cycles",
             ready_cycles));

    // Offer updates one at a time and count the cycles each waits
    for (int i = 8; i < 12; i++) begin
      int unsigned wait_now = 0;
      @(negedge clk);
      send_update(keys[i]);
      @(negedge clk);
      while (up_valid) begin
        if (!up_ready) wait_now++;
        @(negedge clk);
      end
      $display("[%0d] update %0d taken after %0d wait cycles", cycle, i - 8, wait_now);
      waits += wait_now;
      repeat (3) @(negedge clk);
    end
    tb_check(waits == 0, $sformatf(
             "four updates taken in their first offered cycle, %0d wait cycles in all", waits));
    tb_check(lk_valid && !lk_ready, "lookups still held back");
    stall = 0;
    drain(500);
    foreach (keys[i]) send_lookup(keys[i]);
    drain(500);
  endtask

  // Reset in mid-traffic and a transfer in the first cycle after it
  task automatic test_reset();
    trk_update_t keys[$];
    for (int i = 0; i < 40; i++) keys.push_back(random_update());
    for (int round = 0; round < 6; round++) begin
      stall = $urandom_range(60);
      foreach (keys[i]) begin
        send_update(keys[i]);
        send_lookup(keys[i]);
      end
      wait_cycles($urandom_range(5, 60));
      apply_reset($urandom_range(1, 4), 1'b1);
      lk_gap = 20;
      up_gap = 20;
      wait_cycles($urandom_range(0, 1200));
      drain(3000);
      wait_idle();
      foreach (keys[i]) send_lookup(keys[i]);
      drain(3000);
    end
    tb_check(hits_seen > 0, "entries written after a reset hit");
  endtask

  // Entries written before a reset are gone after it, whatever the RAM held
  task automatic test_init();
    trk_update_t keys[$];
    for (int i = 0; i < 300; i++) begin
      keys.push_back(random_update());
      send_update(keys[i]);
    end
    drain(1000);
    foreach (keys[i]) send_lookup(keys[i]);
    drain(1000);
    tb_check(hits_seen == 300, $sformatf("300 hits before reset, saw %0d", hits_seen));
    apply_reset(3, 1'b0);
    wait_idle();
    hits_seen = 0;
    foreach (keys[i]) send_lookup(keys[i]);
    for (int i = 0; i < 300; i++) send_lookup(random_update());
    drain(2000);
    tb_check(hits_seen == 0, $sformatf("no hit after reset, saw %0d", hits_seen));
  endtask

  // Everything at once on a small key pool
  task automatic test_random();
    trk_update_t keys[$];
    int unsigned sets[4];
    foreach (sets[s]) sets[s] = $urandom_range(Sets - 1);
    for (int i = 0; i < 24; i++) keys.push_back(make_in_set(sets[i%4], int'(cfg.group_shift)));
    for (int i = 0; i < 24; i++) keys.push_back(random_update());
    for (int phase = 0; phase < 12; phase++) begin
      stall  = $urandom_range(3) == 0 ? $urandom_range(90) : $urandom_range(20);
      lk_gap = $urandom_range(50);
      up_gap = $urandom_range(50);
      for (int i = 0; i < 600; i++) begin
        int unsigned pick = $urandom_range(keys.size() - 1);
        if ($urandom_range(2) == 0) begin
          keys[pick] = new_offsets(keys[pick]);
          send_update(keys[pick]);
        end else begin
          send_lookup(keys[pick]);
        end
      end
      case ($urandom_range(
          5
      ))
        0: begin
          wait_cycles($urandom_range(200));
          pulse_clear();
        end
        1: begin
          wait_cycles($urandom_range(200));
          set_enable(1'b0);
          wait_cycles($urandom_range(100));
          set_enable(1'b1);
        end
        2: begin
          wait_cycles($urandom_range(300));
          apply_reset($urandom_range(1, 3), 1'($urandom_range(1)));
        end
        default: ;
      endcase
      drain(100000);
      $display("[%0d] phase %0d done: %0d answers checked, %0d hits, %0d misses", cycle, phase,
               passed, hits_seen, misses_seen);
    end
  endtask

  initial begin
    int unsigned seed;
    flush = 1'b0;
    first_after_reset = 1'b0;
    passed = 0;
    failed = 0;
    cycle = 0;
    lk_gap = 20;
    up_gap = 20;
    stall = 20;
    clear = 1'b0;
    cfg = '{enable: 1'b1, wl_bits: SplitW'(10), group_shift: SplitW'(3)};
    busy_left = 0;
    hit_pulse_due = 1'b0;
    miss_pulse_due = 1'b0;
    lookups_taken = 0;
    updates_taken = 0;
    hits_seen = 0;
    misses_seen = 0;
    if (!$value$plusargs("test=%s", test_name)) test_name = "basic";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("cycles=%d", cycle_limit)) cycle_limit = 2000000;
    trace = $test$plusargs("trace");
    show_passes = trace;
    void'($urandom(seed));
    $display("test %s, seed %0d", test_name, seed);

    // Assert reset with an edge, so that every flop takes its reset value
    // before the first clock edge
    u_reset.power_on();

    apply_reset(4, 1'b0);
    wait_idle();
    $display("[%0d] out of reset, sweep done", cycle);

    case (test_name)
      "basic": test_basic();
      "lru": test_lru();
      "same_set": test_same_set();
      "pipeline": test_pipeline();
      "split": test_split();
      "enable": test_enable();
      "clear": test_clear();
      "backpressure": test_backpressure();
      "credit_grant": test_credit_grant();
      "reset": test_reset();
      "init": test_init();
      "random": test_random();
      default: tb_fail($sformatf("unknown test %s", test_name));
    endcase
    drain(100000);
    tb_check(passed > 0, "answers were checked");
    finish_test();
  end

endmodule
