// Health monitor testbench

// The model is stepped with blocking assignments inside the clocked monitor,
// and rst_n drives both the monitor's asynchronous reset and the clocked checks
/* verilator lint_off BLKSEQ */
/* verilator lint_off DECLFILENAME */
/* verilator lint_off SYNCASYNCNET */

module tb_health #(
    parameter int unsigned SETS = 1024
);
  import ks_pkg::*;
  import ks_health_pkg::*;
  import ks_unit_tb_pkg::*;
  import ks_ref_health_pkg::*;

  localparam int unsigned SweepCycles = SETS + SweepLag;
  localparam int unsigned QuietCycles = 16;
  localparam int unsigned SetBits = $clog2(SETS);

  typedef logic [RowAddrW-1:0] row_t;
  typedef logic [BlockW-1:0] block_t;
  typedef logic [PageTypeW-1:0] page_t;

  typedef struct packed {
    die_t   die;
    block_t block;
  } block_key_t;

  logic clk = 1'b0;
  logic rst_n;
  always #5 clk = !clk;

  ks_tb_reset u_reset (
      .clk_i (clk),
      .rst_no(rst_n)
  );

  // Monitor and its ports
  health_cfg_t cfg;
  logic clear;
  logic [SplitW-1:0] wl_bits;
  health_status_t status;
  logic sense_valid;
  logic sense_ready;
  health_sense_t sense;
  logic hdec_valid;
  logic hdec_ready;
  health_decode_t hdec;
  logic mdec_valid;
  logic mdec_ready;
  health_decode_t mdec;
  logic erase_valid;
  logic erase_ready;
  health_erase_t erase;
  logic refresh_valid;
  logic refresh_ready;
  refresh_req_t refresh;
  logic [HealthLostW-1:0] lost;

  ks_health #(
      .SETS(SETS)
  ) u_dut (
      .clk_i          (clk),
      .rst_ni         (rst_n),
      .cfg_i          (cfg),
      .clear_i        (clear),
      .wl_bits_i      (wl_bits),
      .status_o       (status),
      .sense_valid_i  (sense_valid),
      .sense_ready_o  (sense_ready),
      .sense_i        (sense),
      .hdec_valid_i   (hdec_valid),
      .hdec_ready_o   (hdec_ready),
      .hdec_i         (hdec),
      .mdec_valid_i   (mdec_valid),
      .mdec_ready_o   (mdec_ready),
      .mdec_i         (mdec),
      .erase_valid_i  (erase_valid),
      .erase_ready_o  (erase_ready),
      .erase_i        (erase),
      .refresh_valid_o(refresh_valid),
      .refresh_ready_i(refresh_ready),
      .refresh_o      (refresh),
      .lost_o         (lost)
  );

  ks_ref_health model;

  // Test state
  string test_name;
  bit trace;
  longint unsigned cycle_limit;

  // Stimulus
  health_sense_t sense_items[$];
  health_decode_t hdec_items[$];
  health_decode_t mdec_items[$];
  health_erase_t erase_items[$];
  int unsigned sense_gap;
  int unsigned hdec_gap;
  int unsigned mdec_gap;
  int unsigned erase_gap;
  int unsigned stall;
  bit hold_refresh;
  bit guard;
  block_key_t pool[$];

  // What the monitor saw
  refresh_req_t seen[$];
  longint unsigned requests_seen;
  longint unsigned dut_lost;
  longint unsigned sense_ready_low;
  longint unsigned pushes[4];
  longint unsigned guard_hold_cycles;
  int unsigned fastest_send;
  int unsigned slowest_send;
  bit ready_after_reset[4];
  bit first_after_reset;
  longint unsigned since_reset;
  longint unsigned left_reset_at;
  longint unsigned sweep_seen;
  bit sweep_timed;
  bit quiet_checked;

  // Keys, sets and events

  function automatic int unsigned w_now();
    return int'(model.w_copy_now());
  endfunction

  function automatic int unsigned block_bits();
    return w_now() >= RowAddrW ? 0 : RowAddrW - w_now();
  endfunction

  function automatic row_t row_of(block_t block);
    int unsigned w = w_now();
    row_t wordline = row_t'($urandom) & row_t'((64'd1 << w) - 1);
    if (w >= RowAddrW) return wordline;
    return row_t'(64'(block) << w) | wordline;
  endfunction

  function automatic block_t fit_block(block_t block);
    return block & block_t'((64'd1 << block_bits()) - 1);
  endfunction

  function automatic block_key_t random_block();
    block_key_t key;
    key.die   = die_t'($urandom);
    key.block = fit_block(block_t'($urandom));
    return key;
  endfunction

  function automatic int unsigned set_of(block_key_t key);
    return model.set_of(key.die, key.block);
  endfunction

  // A block of the given set under the current W copy. The low block bits
  // steer the set directly, and a random search covers a narrow block field.
  function automatic block_key_t block_in_set(int unsigned set);
    block_key_t key;
    for (int tries = 0; tries < 200000; tries++) begin
      int unsigned diff;
      key  = random_block();
      diff = set_of(key) ^ set;
      if (diff < (64'd1 << block_bits())) begin
        key.block = key.block ^ block_t'(diff);
        if (set_of(key) == set) return key;
      end
    end
    tb_fail($sformatf("no block found in set %0d", set));
    return key;
  endfunction

  function automatic logic [StrobeW-1:0] random_strobes();
    case ($urandom_range(
        2
    ))
      0: return 3'd1;
      1: return 3'd3;
      default: return 3'd7;
    endcase
  endfunction

  function automatic health_sense_t sense_of(block_key_t key, logic [StrobeW-1:0] strobes);
    health_sense_t ev;
    ev.die = key.die;
    ev.row = row_of(key.block);
    ev.page_type = page_t'($urandom);
    ev.strobes = strobes;
    return ev;
  endfunction

  function automatic health_decode_t decode_of(block_key_t key);
    health_decode_t ev;
    ev.die = key.die;
    ev.row = row_of(key.block);
    ev.page_type = page_t'($urandom);
    case ($urandom_range(
        2
    ))
      0: ev.status = StatusOk;
      1: ev.status = StatusUncorrectable;
      default: ev.status = StatusWriteError;
    endcase
    ev.step = step_e'($urandom_range(7));
    ev.iterations = chance(20) ? IterW'($urandom) : IterW'($urandom_range(30));
    ev.corrected = chance(10) ? CorrW'($urandom) : CorrW'($urandom_range(2000));
    foreach (ev.offsets[i]) begin
      if (chance(5)) ev.offsets[i] = offset_t'(-128);
      else if (chance(50)) ev.offsets[i] = offset_t'(-$urandom_range(40));
      else ev.offsets[i] = offset_t'($urandom_range(40));
    end
    return ev;
  endfunction

  function automatic health_erase_t erase_of(block_key_t key);
    health_erase_t ev;
    ev.die   = key.die;
    ev.block = key.block;
    return ev;
  endfunction

  function automatic refresh_req_t request_of(block_key_t key, page_t page_type,
                                              refresh_reason_e reason, sense_count_t count,
                                              health_score_t score);
    refresh_req_t req;
    req.die = key.die;
    req.block = key.block;
    req.page_type = page_type;
    req.reason = reason;
    req.count = count;
    req.score = score;
    return req;
  endfunction

  // Settings

  function automatic health_cfg_t default_cfg();
    health_cfg_t value;
    value.enable = 1'b1;
    value.rd_thresh = 20'd100000;
    value.ret_thresh = 16'd512;
    value.step_weight = 64'hFFC0_8060_3020_1000;
    value.corr_weight = 8'h10;
    value.iter_weight = 8'h08;
    value.neg_weight = 8'h04;
    value.unc_weight = 8'hFF;
    return value;
  endfunction

  function automatic health_cfg_t zero_weights(health_cfg_t value);
    value.step_weight = '0;
    value.corr_weight = '0;
    value.iter_weight = '0;
    value.neg_weight  = '0;
    value.unc_weight  = '0;
    return value;
  endfunction

  task automatic set_cfg(health_cfg_t value);
    @(negedge clk);
    cfg = value;
  endtask

  task automatic set_thresholds(int unsigned rd, int unsigned ret);
    health_cfg_t value = cfg;
    value.rd_thresh  = sense_count_t'(rd);
    value.ret_thresh = health_score_t'(ret);
    set_cfg(value);
  endtask

  task automatic set_enable(bit enable);
    health_cfg_t value = cfg;
    value.enable = enable;
    set_cfg(value);
  endtask

  task automatic set_wl_bits(int unsigned bits);
    @(negedge clk);
    wl_bits = SplitW'(bits);
  endtask

  task automatic pulse_clear();
    @(negedge clk);
    clear = 1'b1;
    @(negedge clk);
    clear = 1'b0;
  endtask

  // Drivers and the refresh sink. The sources push only while their ready is
  // high, as the block does. The sink decides after the sources, so that it
  // can see this cycle's pushes.
  function automatic int unsigned backlog();
    return sense_items.size() + hdec_items.size() + mdec_items.size() + erase_items.size();
  endfunction

  function automatic bit any_valid();
    return sense_valid || hdec_valid || mdec_valid || erase_valid;
  endfunction

  // Hold the refresh port while a request could be kept pending with events
  // still on their way, so that the walk never runs beside traffic and the
  // model stays exact
  function automatic bit guard_hold();
    if (!guard) return 1'b0;
    if (model.queue_held() + 1 < RefreshDepth && model.pending_total() == 0) return 1'b0;
    return !(backlog() == 0 && !any_valid() && model.idle());
  endfunction

  always @(negedge clk) begin
    sense_valid = 1'b0;
    hdec_valid  = 1'b0;
    mdec_valid  = 1'b0;
    erase_valid = 1'b0;
    if (sense_ready === 1'b1 && sense_items.size() > 0 && !chance(sense_gap)) begin
      sense = sense_items.pop_front();
      sense_valid = 1'b1;
    end
    if (hdec_ready === 1'b1 && hdec_items.size() > 0 && !chance(hdec_gap)) begin
      hdec = hdec_items.pop_front();
      hdec_valid = 1'b1;
    end
    if (mdec_ready === 1'b1 && mdec_items.size() > 0 && !chance(mdec_gap)) begin
      mdec = mdec_items.pop_front();
      mdec_valid = 1'b1;
    end
    if (erase_ready === 1'b1 && erase_items.size() > 0 && !chance(erase_gap)) begin
      erase = erase_items.pop_front();
      erase_valid = 1'b1;
    end
    if (hold_refresh || guard_hold()) begin
      refresh_ready = 1'b0;
      if (guard_hold()) guard_hold_cycles++;
    end else begin
      refresh_ready = !chance(stall);
    end
  end

  // Monitor: feed the model every cycle and check every output against it
  logic prev_ready[4];
  logic prev_push[4];
  logic prev_refresh_valid;
  logic prev_refresh_ready;
  refresh_req_t prev_refresh;

  function automatic void check_source(int source, string name, logic ready, logic valid);
    if (prev_ready[source] === 1'b1 && ready === 1'b0 && !prev_push[source]) begin
      tb_fail($sformatf("%s ready fell with no push in the cycle before", name));
    end
    if (first_after_reset) ready_after_reset[source] = ready === 1'b1;
    prev_ready[source] = ready;
    prev_push[source]  = valid && ready;
    if (valid && ready) pushes[source]++;
  endfunction

  always @(posedge clk) begin
    string why;
    int unsigned send_wait;
    cycle <= cycle + 1;
    if (tb_watchdog(cycle_limit)) finish_test();
    if (!rst_n) begin
      if (sense_ready !== 1'b0 || hdec_ready !== 1'b0 || mdec_ready !== 1'b0 ||
          erase_ready !== 1'b0) begin
        tb_fail($sformatf(
                "ready high in reset: sense %b hdec %b mdec %b erase %b",
                sense_ready,
                hdec_ready,
                mdec_ready,
                erase_ready
                ));
      end
      if (refresh_valid !== 1'b0) tb_fail("refresh_valid_o high in reset");
      if (status.sweep_busy !== 1'b1 || status.floor_max !== '0) begin
        tb_fail($sformatf(
                "status in reset: sweep %b floor %0d, expected 1 and 0",
                status.sweep_busy,
                status.floor_max
                ));
      end
      foreach (prev_ready[i]) begin
        prev_ready[i] = 1'b0;
        prev_push[i]  = 1'b0;
      end
      prev_refresh_valid = 1'b0;
      prev_refresh_ready = 1'b0;
      since_reset = 0;
      sweep_seen = 0;
      sweep_timed = 1'b0;
      model.reset();
      model.step();
    end else begin
      if ($isunknown(
              {sense_ready, hdec_ready, mdec_ready, erase_ready, refresh_valid, status, lost}
          )) begin
        tb_fail("control output unknown");
      end

      // Status against the model
      if (status.sweep_busy !== model.sweep_busy()) begin
        tb_fail($sformatf("status sweep %b, expected %b", status.sweep_busy, model.sweep_busy()));
      end

      // Time the sweep and the readies from the first cycle out of reset. The
      // readies are flops reset low, so each must be high from the second
      // cycle unless it took a push in the first.
      if (!sweep_timed && status.sweep_busy === 1'b1) sweep_seen++;
      if (!sweep_timed && status.sweep_busy === 1'b0) begin
        sweep_timed = 1'b1;
        tb_check(sweep_seen == SweepCycles, $sformatf(
                 "sweep after reset read 1 in %0d cycles, expected %0d", sweep_seen, SweepCycles));
      end
      if (since_reset == 0) left_reset_at = model.now;
      if (trace && since_reset < 6) begin
        $display("[%0d] cycle %0d out of reset: ready %b%b%b%b, sweep %b", cycle, since_reset,
                 sense_ready, hdec_ready, mdec_ready, erase_ready, status.sweep_busy);
      end
      if (since_reset == 1) begin
        logic [3:0] ready_now;
        ready_now = {erase_ready, mdec_ready, hdec_ready, sense_ready};
        foreach (prev_ready[i]) begin
          if (!prev_push[i] && ready_now[i] !== 1'b1) begin
            tb_fail($sformatf(
                    "%s ready low in the second cycle after reset",
                    model.source_name(
                        health_source_e'(i)
                    )
                    ));
          end
        end
      end
      since_reset++;

      // Sources
      check_source(SourceSense, "sense", sense_ready, sense_valid);
      check_source(SourceHost, "hdec", hdec_ready, hdec_valid);
      check_source(SourceMember, "mdec", mdec_ready, mdec_valid);
      check_source(SourceErase, "erase", erase_ready, erase_valid);
      first_after_reset = 1'b0;
      if (sense_ready !== 1'b1) sense_ready_low++;
      if (trace && cycle % 500 == 0) begin
        $display("[%0d] ready %b%b%b%b, %0d events waiting, model FIFOs %0d %0d %0d %0d", cycle,
                 sense_ready, hdec_ready, mdec_ready, erase_ready, backlog(), model.fifo_level(
                 SourceSense), model.fifo_level(SourceHost), model.fifo_level(SourceMember),
                 model.fifo_level(SourceErase));
      end
      model.set_cfg(cfg);
      model.set_wl_bits(wl_bits);
      if (sense_valid && sense_ready) model.push_sense(sense);
      if (hdec_valid && hdec_ready) model.push_hdec(hdec);
      if (mdec_valid && mdec_ready) model.push_mdec(mdec);
      if (erase_valid && erase_ready) model.push_erase(erase);
      if (clear) model.clear_pulse();

      // Refresh stream: held while not taken, and checked at every handshake
      if (prev_refresh_valid && !prev_refresh_ready) begin
        if (refresh_valid !== 1'b1) tb_fail("refresh_valid_o fell before its handshake");
        else if (refresh !== prev_refresh) tb_fail("refresh_o changed while it waited");
      end
      prev_refresh_valid = refresh_valid;
      prev_refresh_ready = refresh_ready;
      prev_refresh = refresh;
      if (refresh_valid && refresh_ready) begin
        requests_seen++;
        seen.push_back(refresh);
        if (trace) $display("[%0d] refresh %s", cycle, model.request_text(refresh));
        if (model.check_refresh(refresh, why)) tb_pass("refresh request");
        else tb_fail($sformatf("refresh request: %s", why));
        if (model.head_matched) begin
          send_wait = int'(model.now - model.queue[0].queued);
          if (send_wait < fastest_send) fastest_send = send_wait;
          if (send_wait > slowest_send) slowest_send = send_wait;
        end
        model.refresh_pop();
      end
      dut_lost += lost;
      if (trace && lost != 0) $display("[%0d] lost_o %0d", cycle, lost);
      model.step();

      // Lost count and floor once the monitor has settled
      if (model.quiet(QuietCycles)) begin
        if (!quiet_checked) begin
          quiet_checked = 1'b1;
          check_lost(1'b0);
          if (status.floor_max !== model.floor_max()) begin
            tb_fail($sformatf("status floor %0d, expected %0d", status.floor_max, model.floor_max()
                    ));
          end
        end
      end else begin
        quiet_checked = 1'b0;
      end
    end
    while (model.next_problem(why)) tb_fail(why);
  end

  function automatic void check_lost(bit exact);
    longint unsigned low = model.lost() - model.lost_cut();
    longint unsigned high = model.lost() + model.lost_allowed() + (exact ? 0 : model.lost_unsure());
    if (dut_lost < low || dut_lost > high) begin
      tb_fail($sformatf("lost_o counted %0d requests, expected %0d to %0d", dut_lost, low, high));
    end
  endfunction

  // Helpers

  task automatic wait_cycles(int unsigned cycles);
    repeat (cycles) @(posedge clk);
  endtask

  task automatic wait_sweep();
    int unsigned waited = 0;
    while (model.sweep_busy() && waited < 4 * SweepCycles) begin
      @(posedge clk);
      waited++;
    end
    @(negedge clk);
  endtask

  // Wait for the requests that the walk may have queued before their entries
  // left, then count the others lost
  task automatic settle_walk();
    int unsigned waited = 0;
    while (model.maybe_count() > 0 && waited < 2 * SweepCycles + 200) begin
      @(posedge clk);
      waited++;
    end
    model.settle();
  endtask

  // Wait for room in the source queues, and in guard mode for every pending
  // request to be sent
  task automatic feed_wait();
    int unsigned waited = 0;
    if (guard && model.maybe_count() > 0) settle_walk();
    while (backlog() >= 4 || (guard && model.pending_total() > 0)) begin
      @(negedge clk);
      waited++;
      if (waited == 4 * SweepCycles + 2000) begin
        tb_fail($sformatf(
                "%0d pending requests not sent after %0d cycles", model.pending_total(), waited));
        guard = 1'b0;
      end
    end
  endtask

  task automatic send_sense(block_key_t key, logic [StrobeW-1:0] strobes);
    sense_items.push_back(sense_of(key, strobes));
  endtask

  task automatic send_decode(health_decode_t ev, bit member);
    if (member) mdec_items.push_back(ev);
    else hdec_items.push_back(ev);
  endtask

  task automatic send_erase(block_key_t key);
    erase_items.push_back(erase_of(key));
  endtask

  // Wait until every event is taken and has reached the queue
  task automatic settle_events(int unsigned limit);
    int unsigned waited = 0;
    while (backlog() > 0 || any_valid() || !model.idle()) begin
      @(posedge clk);
      waited++;
      if (waited == limit) begin
        tb_fail($sformatf("events still waiting after %0d cycles", limit));
        finish_test();
      end
    end
    wait_cycles(2);
  endtask

  // Send everything, wait for every request to arrive, then check the counts
  task automatic drain(int unsigned limit);
    int unsigned waited = 0;

    // Let every event reach the table before a held port opens, so that the
    // walk does not run beside them
    if (hold_refresh) settle_events(limit);
    hold_refresh = 1'b0;
    while (backlog() > 0 || any_valid() || !model.idle() ||
           model.outstanding() > model.maybe_count() || model.sweep_busy()) begin
      @(posedge clk);
      waited++;
      if (waited == limit) begin
        tb_fail($sformatf(
                "watchdog: %0d events and %0d requests left after %0d cycles",
                backlog(),
                model.outstanding(),
                limit
                ));
        finish_test();
      end
    end

    settle_walk();
    wait_cycles(QuietCycles + 2);
    check_lost(1'b1);
    tb_check(status.floor_max === model.floor_max(), $sformatf(
             "floor %0d after the drain, expected %0d", status.floor_max, model.floor_max()));
    $display("[%0d] drained: %0d requests, %0d lost, floor %0d, %0d checks passed", cycle,
             requests_seen, dut_lost, status.floor_max, passed);
  endtask

  task automatic apply_reset(int unsigned cycles);
    u_reset.enter();
    if (trace) $display("[%0d] reset", cycle);
    repeat (cycles) @(negedge clk);
    first_after_reset = 1'b1;
    u_reset.release_now();
  endtask

  // Directed timing. Each push is placed in the cycle whose model index is
  // given, and the arbiter takes it in the next cycle when nothing else waits.
  task automatic at_cycle(longint unsigned index);
    do begin
      @(posedge clk);
      #1;
    end while (model.now < index);
    if (model.now != index) tb_fail($sformatf("cycle %0d missed, now %0d", index, model.now));
  endtask

  task automatic open_refresh_in(longint unsigned index);
    at_cycle(index);
    stall = 0;
    hold_refresh = 1'b0;
    @(posedge clk);
    #1;
    hold_refresh = 1'b1;
  endtask

  task automatic clear_at(longint unsigned index);
    at_cycle(index);
    @(negedge clk);
    clear = 1'b1;
    @(negedge clk);
    clear = 1'b0;
  endtask

  // Push a sense or a decode of the block in the cycle of the given index
  task automatic event_at(longint unsigned index, block_key_t key, bit decode);
    at_cycle(index);
    if (decode) send_decode(decode_of(key), 1'b0);
    else send_sense(key, 3'd1);
  endtask

  // Hold the port and fill the queue with sixteen RETENTION requests
  task automatic fill_queue();
    health_cfg_t value = cfg;
    hold_refresh = 1'b1;
    value.ret_thresh = '0;
    set_cfg(value);
    while (model.queue_held() + model.raises_in_flight() < RefreshDepth) begin
      send_decode(decode_of(random_block()), 1'b0);
      settle_events(500);
    end
  endtask

  // Random traffic over the pool
  task automatic traffic(int unsigned events, int unsigned sense_pct, int unsigned decode_pct,
                         int unsigned erase_pct, int unsigned fresh_pct);
    for (int unsigned i = 0; i < events; i++) begin
      block_key_t  key;
      int unsigned pick = $urandom_range(99);
      feed_wait();
      if (pool.size() == 0 || chance(fresh_pct)) key = random_block();
      else key = pool[$urandom_range(pool.size()-1)];
      if (pick < sense_pct) send_sense(key, random_strobes());
      else if (pick < sense_pct + decode_pct) send_decode(decode_of(key), chance(30));
      else if (pick < sense_pct + decode_pct + erase_pct) send_erase(key);
      else send_sense(key, 3'd1);
    end
  endtask

  task automatic pool_in_sets(int unsigned set_count, int unsigned per_set);
    pool.delete();
    for (int unsigned s = 0; s < set_count; s++) begin
      int unsigned set = set_of(random_block());
      for (int unsigned i = 0; i < per_set; i++) pool.push_back(block_in_set(set));
    end
  endtask

  task automatic pool_random(int unsigned count);
    pool.delete();
    for (int unsigned i = 0; i < count; i++) pool.push_back(random_block());
  endtask

  function automatic int unsigned count_seen(block_key_t key, refresh_reason_e reason);
    int unsigned total = 0;
    foreach (seen[i]) begin
      if (seen[i].die == key.die && seen[i].block == key.block && seen[i].reason == reason) total++;
    end
    return total;
  endfunction

  function automatic void finish_test();
    string why;
    $display("events taken: %0d sense, %0d host decode, %0d member decode, %0d erase, %0d dropped",
             model.taken_count[SourceSense], model.taken_count[SourceHost],
             model.taken_count[SourceMember], model.taken_count[SourceErase], model.dropped_count);
    $display("raised %0d READ_DISTURB, %0d RETENTION, %0d kept pending, %0d sent by the walk",
             model.raised_count[0], model.raised_count[1], model.pended_count, model.walked_count);
    $display("pushes: %0d sense, %0d hdec, %0d mdec, %0d erase", pushes[0], pushes[1], pushes[2],
             pushes[3]);
    $display("evicted %0d (%0d pending), %0d floor rises, %0d saturated counts, %0d lost",
             model.evicted_count, model.evicted_pending_count, model.floor_rise_count,
             model.saturated_count, model.lost());
    if (model.guesses() > 0) begin
      foreach (model.guesses_seen[i]) $display("  guess %s", model.guesses_seen[i]);
    end
    tb_check(model.guesses() == 0, $sformatf("model exact throughout, %0d guesses", model.guesses()
             ));
    tb_check(model.check_bound(why), $sformatf("stored counts bound the senses %s", why));
    tb_finish(test_name);
  endfunction

  // Tests

  // Directed requests with values worked out from the specification
  task automatic test_basic();
    block_key_t a = random_block();
    block_key_t b = random_block();
    block_key_t c = random_block();
    health_decode_t ev;
    health_sense_t last;
    refresh_req_t want[$];
    set_thresholds(20, 100);

    // Three senses of seven strobes reach 21
    for (int i = 0; i < 3; i++) send_sense(a, 3'd7);
    last = sense_items[2];
    drain(500);
    want.push_back(request_of(a, last.page_type, ReasonReadDisturb, 20'd21, '0));

    // 128 + (100 x 16) >> 6 + (20 x 8) >> 4 + 4 x 7 = 191
    ev = decode_of(b);
    ev.status = StatusOk;
    ev.step = StepSoftDecode;
    ev.corrected = 16'd100;
    ev.iterations = 8'd20;
    ev.offsets = {offset_t'(-3), offset_t'(5), offset_t'(-7), offset_t'(0)};
    send_decode(ev, 1'b0);
    drain(500);
    want.push_back(request_of(b, ev.page_type, ReasonRetention, 20'd0, 16'd191));

    // 0 + 0 + 0 + 0 + 255 = 255 for a member's UNCORRECTABLE at the first read
    ev = decode_of(c);
    ev.status = StatusUncorrectable;
    ev.step = StepFirstRead;
    ev.corrected = '0;
    ev.iterations = '0;
    ev.offsets = '0;
    send_decode(ev, 1'b1);
    drain(500);
    want.push_back(request_of(c, ev.page_type, ReasonRetention, 20'd0, 16'd255));

    // Senses of a requested block raise nothing more
    for (int i = 0; i < 4; i++) send_sense(c, 3'd7);
    drain(500);

    tb_check(seen.size() == want.size(), $sformatf(
             "%0d requests, expected %0d", seen.size(), want.size()));
    foreach (want[i]) begin
      if (i < seen.size()) begin
        tb_check(seen[i] === want[i], $sformatf(
                 "request %0d: %s, expected %s",
                 i,
                 model.request_text(
                     seen[i]
                 ),
                 model.request_text(
                     want[i]
                 )
                 ));
      end
    end
  endtask

  // Few sets: hot blocks, floors rising and back-to-back events on one set
  task automatic test_hot_sets();
    guard = 1'b1;
    for (int phase = 0; phase < 6; phase++) begin
      pool_in_sets($urandom_range(1, 3), $urandom_range(5, 10));
      set_thresholds($urandom_range(40, 400), $urandom_range(200, 700));
      stall = $urandom_range(50);
      sense_gap = $urandom_range(20);
      hdec_gap = $urandom_range(60);
      mdec_gap = $urandom_range(80);
      erase_gap = $urandom_range(30);
      traffic(2500, 65, 25, 4, 0);
      drain(20 * SETS + 30000);
      $display("[%0d] phase %0d: floor %0d, %0d evictions, %0d requests", cycle, phase,
               model.floor_max(), model.evicted_count, requests_seen);
    end
    tb_check(model.floor_rise_count > 0 && model.floor_max() > 0, "floors rose");
    tb_check(model.raised_count[0] > 0 && model.raised_count[1] > 0, "both reasons raised");
  endtask

  // Many sets, with a pool larger than the table of the client build
  task automatic test_many_sets();
    guard = 1'b1;
    pool_random(3 * SETS);
    for (int phase = 0; phase < 4; phase++) begin
      set_thresholds($urandom_range(10, 60), $urandom_range(300, 600));
      stall = $urandom_range(40);
      sense_gap = $urandom_range(10);
      hdec_gap = $urandom_range(40);
      mdec_gap = $urandom_range(60);
      erase_gap = $urandom_range(40);
      traffic(5000, 70, 22, 4, 5);
      drain(20 * SETS + 30000);
      $display("[%0d] phase %0d: %0d requests, %0d evictions", cycle, phase, requests_seen,
               model.evicted_count);
    end
    tb_check(requests_seen > 500, $sformatf("%0d requests", requests_seen));
  endtask

  // Long stalls on the refresh port, so that requests are kept pending and
  // the walk sends them
  task automatic test_backpressure();
    guard = 1'b1;
    for (int phase = 0; phase < 6; phase++) begin
      if (phase % 2 == 0) pool_in_sets($urandom_range(2, 6), 6);
      else pool_random(200);
      set_thresholds($urandom_range(5, 40), $urandom_range(100, 400));
      stall = $urandom_range(80, 97);
      sense_gap = $urandom_range(30);
      hdec_gap = $urandom_range(30);
      mdec_gap = $urandom_range(60);
      erase_gap = $urandom_range(50);
      traffic(2000, 60, 30, 6, 2);
      drain(20 * SETS + 40000);
      $display("[%0d] phase %0d: %0d requests, %0d kept pending, %0d sent by the walk", cycle,
               phase, requests_seen, model.pended_count, model.walked_count);
    end
    tb_check(model.pended_count > 0 && model.walked_count > 0, $sformatf(
             "requests kept pending (%0d) and sent by the walk (%0d)",
             model.pended_count,
             model.walked_count
             ));
    $display("refresh port held by the guard in %0d cycles", guard_hold_cycles);
  endtask

  // Refresh port held through more than 16 requests, then released
  task automatic test_held_port();
    block_key_t full_set[5];
    block_key_t others[$];
    int unsigned set = set_of(random_block());
    longint unsigned lost_before;
    for (int round = 0; round < 3; round++) begin
      hold_refresh = 1'b1;
      set_thresholds(30, 0);

      // Sixteen RETENTION requests fill the queue
      for (int i = 0; i < 16; i++) begin
        send_decode(decode_of(random_block()), chance(30));
      end
      settle_events(500);
      tb_check(model.queue_held() == RefreshDepth, $sformatf("queue holds %0d", model.queue_held()
               ));

      // Further requests are kept pending, some of them counted on while they wait
      others.delete();
      for (int i = 0; i < 6; i++) begin
        others.push_back(random_block());
        send_decode(decode_of(others[i]), 1'b0);
      end
      for (int i = 0; i < 4; i++) begin
        full_set[i] = block_in_set(set);
        send_sense(full_set[i], 3'd1);
        send_decode(decode_of(full_set[i]), 1'b0);
      end
      settle_events(500);
      for (int i = 0; i < 6; i++) send_sense(others[i], random_strobes());
      settle_events(500);
      tb_check(model.pending_total() == 10, $sformatf(
               "%0d requests pending, expected 10", model.pending_total()));

      // A fifth block of the set finds every way pending and evicts one
      lost_before = model.lost();
      full_set[4] = block_in_set(set);
      send_sense(full_set[4], 3'd7);
      settle_events(500);
      tb_check(model.lost() == lost_before + 1, "one request lost with its entry");
      wait_cycles(40);
      check_lost(1'b1);

      // Release the port and let the walk send the rest
      stall = round == 0 ? 0 : $urandom_range(20, 70);
      hold_refresh = 1'b0;
      drain(20 * SETS + 5000);
      set = set_of(random_block());
    end
    tb_check(model.walked_count >= 27, $sformatf("%0d requests sent by the walk", model.walked_count
             ));
  endtask

  // Pending requests sent by the walk while events of other sets go on
  task automatic test_walk_traffic();
    int unsigned sets_used[2];
    for (int round = 0; round < 3; round++) begin
      hold_refresh = 1'b1;
      stall = 0;
      set_thresholds(25, 0);
      for (int i = 0; i < 16; i++) send_decode(decode_of(random_block()), 1'b0);
      settle_events(500);
      foreach (sets_used[s]) begin
        sets_used[s] = set_of(random_block());
        for (int i = 0; i < 3; i++) send_decode(decode_of(block_in_set(sets_used[s])), 1'b0);
      end
      settle_events(500);
      tb_check(model.pending_total() == 6, $sformatf("%0d pending", model.pending_total()));

      // Traffic that keeps clear of the pending sets
      pool.delete();
      while (pool.size() < 64) begin
        block_key_t key = random_block();
        if (set_of(key) != sets_used[0] && set_of(key) != sets_used[1]) pool.push_back(key);
      end
      set_thresholds(40, 600);
      hold_refresh = 1'b0;
      while (model.queue_held() > 4) @(negedge clk);
      sense_gap = $urandom_range(10, 60);
      hdec_gap  = $urandom_range(30, 80);
      mdec_gap  = 90;
      erase_gap = 50;
      traffic(3000, 75, 20, 5, 0);
      drain(20 * SETS + 20000);
    end
    tb_check(model.walked_count == 18, $sformatf(
             "18 requests sent by the walk, saw %0d", model.walked_count));
  endtask

  // Every settings field on its own, then all of them changing under traffic
  task automatic test_settings();
    health_cfg_t value;
    health_decode_t ev;
    guard = 1'b1;
    hdec_gap = 30;
    mdec_gap = 30;

    // Each step weight alone, at the largest value
    for (int step = 0; step < int'(NumStepWeights); step++) begin
      value = zero_weights(default_cfg());
      value.ret_thresh = '0;
      value.step_weight[step] = 8'hFF;
      set_cfg(value);
      for (int i = 0; i < 16; i++) send_decode(decode_of(random_block()), chance(50));
      settle_events(1000);
    end

    // Each term weight alone, with its field at both ends
    for (int term = 0; term < 4; term++) begin
      value = zero_weights(default_cfg());
      value.ret_thresh = '0;
      case (term)
        0: value.corr_weight = 8'hFF;
        1: value.iter_weight = 8'hFF;
        2: value.neg_weight = 8'hFF;
        default: value.unc_weight = 8'hFF;
      endcase
      set_cfg(value);
      for (int i = 0; i < 24; i++) begin
        ev = decode_of(random_block());
        if (i % 4 == 0) begin
          ev.corrected = '1;
          ev.iterations = '1;
          ev.offsets = {4{offset_t'(-128)}};
        end else if (i % 4 == 1) begin
          ev.corrected = 16'd63;
          ev.iterations = 8'd15;
          ev.offsets = {offset_t'(127), offset_t'(0), offset_t'(1), offset_t'(-1)};
        end
        send_decode(ev, chance(50));
      end
      settle_events(1000);
    end

    // Random weights with the retention threshold on the score and one above it
    for (int i = 0; i < 60; i++) begin
      health_score_t score;
      value = default_cfg();
      value.step_weight = {$urandom, $urandom};
      value.corr_weight = weight_t'($urandom);
      value.iter_weight = weight_t'($urandom);
      value.neg_weight = weight_t'($urandom);
      value.unc_weight = weight_t'($urandom);
      ev = decode_of(random_block());
      score = model.score_of(ev, value);
      value.ret_thresh = score + health_score_t'(i % 2);
      if (score == '1) value.ret_thresh = score;
      set_cfg(value);
      send_decode(ev, chance(50));
      settle_events(1000);
    end

    // Read-disturb threshold of 0, 1, a few senses, and the largest value
    for (int i = 0; i < 4; i++) begin
      int unsigned thresholds[4] = '{0, 1, 37, 20'hFFFFF};
      block_key_t key = random_block();
      set_thresholds(thresholds[i], 16'hFFFF);
      for (int j = 0; j < 12; j++) send_sense(key, random_strobes());
      send_sense(random_block(), 3'd1);
      settle_events(1000);
    end

    // Retention threshold of 0 and the largest value
    set_thresholds(20'hFFFFF, 0);
    for (int i = 0; i < 16; i++) send_decode(decode_of(random_block()), chance(50));
    settle_events(1000);
    set_thresholds(20'hFFFFF, 16'hFFFF);
    for (int i = 0; i < 16; i++) send_decode(decode_of(random_block()), chance(50));
    settle_events(1000);

    // ENABLE off drops senses and decodes
    set_cfg(default_cfg());
    set_thresholds(1, 0);
    set_enable(1'b0);
    pool_random(32);
    traffic(200, 50, 50, 0, 0);
    settle_events(2000);
    tb_check(model.dropped_count >= 200, $sformatf(
             "%0d events dropped while disabled", model.dropped_count));
    set_enable(1'b1);
    drain(5000);

    // Every field changing every few cycles under traffic
    pool_in_sets(4, 6);
    for (int round = 0; round < 80; round++) begin
      value = default_cfg();
      value.enable = !chance(15);
      value.rd_thresh = chance(10) ? '0 : sense_count_t'($urandom_range(200));
      value.ret_thresh = chance(10) ? '0 : health_score_t'($urandom_range(900));
      value.step_weight = {$urandom, $urandom};
      value.corr_weight = weight_t'($urandom);
      value.iter_weight = weight_t'($urandom);
      value.neg_weight = weight_t'($urandom);
      value.unc_weight = weight_t'($urandom);
      fork
        traffic(40, 55, 35, 10, 5);
        begin
          wait_cycles($urandom_range(1, 10));
          set_cfg(value);
        end
      join
    end
    drain(20 * SETS + 30000);
    tb_check(model.raised_count[1] >= 200, $sformatf("%0d RETENTION requests", model.raised_count[1]
             ));
  endtask

  // Saturation of the count, of the floor through eviction, and of the score
  task automatic test_saturation();
    block_key_t hot[5];
    health_decode_t ev;
    health_cfg_t value;
    int unsigned set = set_of(random_block());
    int unsigned needed = (CountTop + 6) / 7;
    foreach (hot[i]) hot[i] = block_in_set(set);
    set_thresholds(CountTop, 16'hFFFF);
    sense_gap = 0;

    // One block to 0xFFFFF, seven strobes at a time
    $display("[%0d] %0d senses of seven strobes", cycle, needed);
    for (int unsigned i = 0; i < needed + 20; i++) begin
      while (sense_items.size() >= 4) @(negedge clk);
      send_sense(hot[0], 3'd7);
    end
    drain(needed + 5000);
    tb_check(count_seen(hot[0], ReasonReadDisturb) == 1, "saturated block raised once");
    foreach (seen[i]) begin
      tb_check(seen[i].count == sense_count_t'(CountTop), $sformatf(
               "READ_DISTURB at the saturated count, saw %0d", seen[i].count));
    end

    // Three more blocks of the set kept pending behind a full queue
    hold_refresh = 1'b1;
    set_thresholds(CountTop, 0);
    for (int i = 0; i < 16; i++) send_decode(decode_of(random_block()), 1'b0);
    settle_events(500);
    for (int i = 1; i < 4; i++) send_decode(decode_of(hot[i]), 1'b0);
    settle_events(500);

    // A fifth block evicts the saturated one and starts from its floor
    send_sense(hot[4], 3'd1);
    send_sense(hot[4], 3'd7);
    settle_events(500);
    tb_check(model.floor_max() == sense_count_t'(CountTop), $sformatf("floor %0d", model.floor_max()
             ));
    wait_cycles(40);
    tb_check(status.floor_max == sense_count_t'(CountTop), $sformatf(
             "status floor %0d", status.floor_max));
    drain(20 * SETS + 5000);

    // Scores over 16 bits saturate, and a threshold of 0xFFFF takes only those
    value = default_cfg();
    value.corr_weight = 8'hFF;
    value.iter_weight = 8'hFF;
    value.neg_weight = 8'hFF;
    value.unc_weight = 8'hFF;
    value.rd_thresh = CountTop;
    value.ret_thresh = 16'hFFFF;
    set_cfg(value);
    for (int i = 0; i < 40; i++) begin
      ev = decode_of(random_block());
      ev.corrected = i % 2 == 0 ? 16'hFFFF : CorrW'($urandom_range(16'h4000, 16'hFFFF));
      ev.iterations = IterW'($urandom);
      send_decode(ev, chance(50));
    end
    settle_events(2000);
    tb_check(model.score_saturated > 0, $sformatf("%0d scores past 16 bits", model.score_saturated
             ));

    // A sum of exactly 0xFFFF, and one just below it
    value = zero_weights(value);
    value.corr_weight = 8'h40;
    value.ret_thresh = 16'hFFFF;
    set_cfg(value);
    ev = decode_of(random_block());
    ev.corrected = 16'hFFFF;
    send_decode(ev, 1'b0);
    ev = decode_of(random_block());
    ev.corrected = 16'hFFFE;
    send_decode(ev, 1'b0);
    drain(5000);
    tb_check(model.saturated_count >= 1, "count saturated");
  endtask

  // Erase: hit, miss, while disabled, during a sweep, and beside a sense
  task automatic test_erase();
    block_key_t  key = random_block();
    block_key_t  other = random_block();
    block_key_t  pend = random_block();
    int unsigned first;
    set_thresholds(20, 16'hFFFF);

    // Hit: the block counts again from its floor and raises again
    for (int i = 0; i < 3; i++) send_sense(key, 3'd7);
    drain(500);
    send_erase(key);
    drain(500);
    for (int i = 0; i < 3; i++) send_sense(key, 3'd7);
    drain(500);
    tb_check(count_seen(key, ReasonReadDisturb) == 2, "erased block raised again");

    // Miss: nothing changes
    send_erase(other);
    drain(500);
    for (int i = 0; i < 2; i++) send_sense(key, 3'd7);
    drain(500);
    tb_check(count_seen(key, ReasonReadDisturb) == 2, "erase of another block left the entry");

    // While disabled: applied all the same
    set_enable(1'b0);
    send_erase(key);
    drain(500);
    set_enable(1'b1);
    for (int i = 0; i < 3; i++) send_sense(key, 3'd7);
    drain(500);
    tb_check(count_seen(key, ReasonReadDisturb) == 3, "erase applied while disabled");

    // During the sweep: dropped
    for (int i = 0; i < 2; i++) send_sense(key, 3'd7);
    drain(500);
    pulse_clear();
    wait_cycles(20);
    send_erase(key);
    send_erase(other);
    wait_cycles(40);
    tb_check(model.sweep_busy(), "erases sent during the sweep");
    drain(SweepCycles + 1000);

    // An erase and a sense of one block waiting together: the erase goes first
    for (int round = 0; round < 20; round++) begin
      block_key_t near = random_block();
      send_sense(near, 3'd7);
      send_sense(near, 3'd7);
      drain(500);
      sense_gap = 0;
      erase_gap = 0;
      @(negedge clk);
      send_sense(near, 3'd7);
      send_erase(near);
      drain(500);
      tb_check(count_seen(near, ReasonReadDisturb) == 0,
               "sense waiting with its erase counted from zero");
    end

    // Erase of a pending entry, and erase traffic on hot sets
    hold_refresh = 1'b1;
    set_thresholds(20'hFFFFF, 0);
    for (int i = 0; i < 16; i++) send_decode(decode_of(random_block()), 1'b0);
    send_decode(decode_of(pend), 1'b0);
    settle_events(500);
    first = model.pending_total();
    send_erase(pend);
    settle_events(500);
    tb_check(first == 1 && model.pending_total() == 0, "erase dropped the pending request");
    drain(5000);

    guard = 1'b1;
    set_thresholds(30, 400);
    stall = 30;
    for (int phase = 0; phase < 4; phase++) begin
      pool_in_sets(2, 6);
      sense_gap = $urandom_range(20);
      erase_gap = $urandom_range(20);
      traffic(2000, 50, 20, 30, 0);
      drain(20 * SETS + 30000);
    end
    tb_check(model.erase_hit_count > 100 && model.erase_miss_count > 10, $sformatf(
             "%0d erase hits, %0d misses", model.erase_hit_count, model.erase_miss_count));
  endtask

  // Clear during traffic, W copy reloaded, clear ignored while sweeping
  task automatic test_clear();
    longint unsigned lost_before;
    block_key_t key;
    guard = 1'b0;
    for (int round = 0; round < 4; round++) begin
      // Queue and pending requests, then a clear with events in flight
      hold_refresh = 1'b1;
      pool_in_sets(3, 5);
      set_thresholds(15, 300);
      sense_gap = 0;
      hdec_gap  = 20;
      traffic(200, 60, 40, 0, 10);
      lost_before = model.lost();
      pulse_clear();
      traffic(100, 60, 40, 0, 10);
      wait_cycles($urandom_range(100, SETS));
      if (round == 1) begin
        // A second clear while the sweep runs is ignored, W copy included
        set_wl_bits(13);
        pulse_clear();
      end
      $display("[%0d] round %0d: %0d lost at the clear", cycle, round, model.lost() - lost_before);
      stall = $urandom_range(40);
      drain(SweepCycles + 20 * SETS + 5000);

      // Requests of blocks under the W copy now in force
      pool_random(40);
      traffic(300, 80, 20, 0, 0);
      drain(20000);
    end

    // A clear while the sweep runs is ignored, and keeps the W copy of the first
    set_wl_bits(11);
    pulse_clear();
    wait_cycles(20);
    set_wl_bits(9);
    pulse_clear();
    wait_sweep();
    pool_random(40);
    traffic(300, 80, 20, 0, 0);
    drain(20000);

    // W copy reloaded at a clear: blocks follow the new split afterwards
    set_wl_bits(12);
    set_thresholds(7, 16'hFFFF);
    key = random_block();
    send_sense(key, 3'd7);
    drain(1000);
    pulse_clear();
    wait_sweep();
    key = random_block();
    send_sense(key, 3'd7);
    drain(SweepCycles + 1000);
    tb_check(seen.size() > 0 && seen[seen.size()-1].block == key.block,
             "block under the new split");
    tb_check(model.lost() > 0, "pending requests counted lost at a clear");
  endtask

  // TRACKER_SPLIT written in mid-traffic: the copy holds until a clear
  task automatic test_split();
    int unsigned splits[8] = '{10, 0, 23, 14, 5, 12, 18, 10};
    guard = 1'b1;
    stall = 20;
    foreach (splits[s]) begin
      set_thresholds($urandom_range(10, 40), 400);
      pool_in_sets(2, 6);
      sense_gap = 10;
      fork
        traffic(1500, 65, 30, 5, 10);
        begin
          wait_cycles($urandom_range(200, 800));
          set_wl_bits(splits[(s+3)%8]);
        end
      join
      drain(20 * SETS + 30000);
      set_wl_bits(splits[s]);
      pulse_clear();
      wait_sweep();
    end
  endtask

  // Back-to-back events of one block and one set
  task automatic test_back_to_back();
    block_key_t key = random_block();
    block_key_t set_blocks[12];
    longint unsigned start;
    int unsigned set = set_of(random_block());
    foreach (set_blocks[i]) set_blocks[i] = block_in_set(set);
    set_thresholds(500, 16'hFFFF);
    sense_gap = 0;
    hdec_gap = 0;
    mdec_gap = 0;
    erase_gap = 0;
    stall = 0;

    // One block, one sense a cycle
    for (int i = 0; i < 8; i++) send_sense(key, random_strobes());
    sense_ready_low = 0;
    start = cycle;
    for (int i = 0; i < 3000; i++) begin
      while (sense_items.size() >= 8) @(negedge clk);
      send_sense(key, random_strobes());
    end
    settle_events(1000);
    $display("[%0d] 3008 senses of one block in %0d cycles, sense_ready_o low in %0d", cycle,
             cycle - start, sense_ready_low);
    tb_check(sense_ready_low == 0, $sformatf("sense_ready_o low in %0d cycles", sense_ready_low));

    // One set, twelve blocks in turn, with evictions every cycle
    sense_ready_low = 0;
    start = cycle;
    for (int i = 0; i < 3000; i++) begin
      while (sense_items.size() >= 8) @(negedge clk);
      send_sense(set_blocks[i%12], random_strobes());
    end
    settle_events(1000);
    $display("[%0d] 3000 senses of one set in %0d cycles, sense_ready_o low in %0d", cycle,
             cycle - start, sense_ready_low);
    tb_check(sense_ready_low == 0, $sformatf("sense_ready_o low in %0d cycles", sense_ready_low));
    drain(5000);

    // Senses and decodes of one block together share the table
    set_thresholds(300, 500);
    start = cycle;
    for (int i = 0; i < 1500; i++) begin
      while (sense_items.size() >= 8 || hdec_items.size() >= 8) @(negedge clk);
      send_sense(key, random_strobes());
      send_decode(decode_of(key), 1'b0);
      if (i % 50 == 0) send_erase(key);
    end
    settle_events(1000);
    $display("[%0d] 3030 events of two sources in %0d cycles", cycle, cycle - start);
    tb_check(cycle - start <= 3030 + 40, $sformatf(
             "one event a cycle, took %0d cycles", cycle - start));
    drain(5000);
    $display("requests offered %0d to %0d cycles after they were queued", fastest_send,
             slowest_send);
  endtask

  // All four sources at once on one block, with erases rearming the requests
  task automatic test_arbiter();
    block_key_t key = random_block();
    block_key_t mate = block_in_set(set_of(key));
    set_thresholds(20'hFFFFF, 0);
    guard = 1'b1;
    stall = 0;
    for (int phase = 0; phase < 4; phase++) begin
      sense_gap = phase == 0 ? 0 : $urandom_range(40);
      hdec_gap  = phase == 0 ? 0 : $urandom_range(40);
      mdec_gap  = phase == 0 ? 0 : $urandom_range(40);
      erase_gap = phase == 0 ? 0 : $urandom_range(40);
      for (int i = 0; i < 1500; i++) begin
        while (backlog() >= 12 || model.pending_total() > 0) @(negedge clk);
        send_sense(chance(80) ? key : mate, random_strobes());
        if (chance(60)) send_decode(decode_of(chance(80) ? key : mate), 1'b0);
        if (chance(40)) send_decode(decode_of(key), 1'b1);
        if (chance(25)) send_erase(chance(80) ? key : mate);
      end
      drain(20000);
      $display("[%0d] phase %0d: %0d requests", cycle, phase, requests_seen);
    end
    tb_check(model.taken_count[SourceMember] > 1000, "member decodes taken");
  endtask

  // Reset in mid-traffic, with every source offering into the first cycle after it
  task automatic test_reset();
    int unsigned ready_first[4] = '{0, 0, 0, 0};
    for (int round = 0; round < 8; round++) begin
      pool_in_sets(2, 6);
      set_thresholds($urandom_range(10, 40), $urandom_range(100, 500));
      hold_refresh = round % 3 == 2;
      stall = $urandom_range(60);
      sense_gap = 0;
      hdec_gap = 10;
      mdec_gap = 30;
      erase_gap = 30;
      guard = !hold_refresh;
      fork
        traffic(600, 60, 30, 10, 5);
        begin
          wait_cycles($urandom_range(50, 700));
          if (round % 4 == 1) begin
            pulse_clear();
            wait_cycles($urandom_range(1, 100));
          end
          if (round % 2 == 0) wl_bits = SplitW'($urandom_range(8, 14));
          apply_reset($urandom_range(1, 4));

          // A clear in the first cycle after reset is ignored, W copy included
          if (round % 4 == 2) begin
            clear = 1'b1;
            @(negedge clk);
            clear = 1'b0;
          end
        end
      join
      foreach (ready_first[i]) if (ready_after_reset[i]) ready_first[i]++;
      drain(4 * SweepCycles + 20 * SETS + 5000);

      // Events after the sweep count from zero
      pool_random(64);
      traffic(400, 60, 30, 10, 0);
      drain(20000);
    end
    $display("ready in the first cycle after reset: sense %0d, hdec %0d, mdec %0d, erase %0d of 8",
             ready_first[0], ready_first[1], ready_first[2], ready_first[3]);
  endtask

  // Entries written before a reset are gone after it, whatever the RAM held
  task automatic test_init();
    block_key_t keys[$];
    int unsigned per_set[int unsigned];
    guard = 1'b1;
    set_thresholds(20'hFFFFF, 16'hFFFF);

    // Distinct blocks, at most four a set, so that no floor rises after the reset
    while (keys.size() < 300) begin
      block_key_t key = random_block();
      int unsigned set = set_of(key);
      bit known = 1'b0;
      foreach (keys[i]) if (keys[i] == key) known = 1'b1;
      if (!per_set.exists(set)) per_set[set] = 0;
      if (!known && per_set[set] < HealthWays) begin
        keys.push_back(key);
        per_set[set]++;
      end
    end
    for (int round = 0; round < 5; round++) begin
      foreach (keys[i]) send_sense(keys[i], 3'd7);
    end
    drain(20000);
    apply_reset(3);
    wait_sweep();
    set_thresholds(0, 16'hFFFF);
    seen.delete();
    foreach (keys[i]) send_sense(keys[i], 3'd1);
    drain(20000);
    tb_check(seen.size() == keys.size(), $sformatf(
             "%0d requests after reset, expected %0d", seen.size(), keys.size()));
    foreach (seen[i]) begin
      if (seen[i].count != 20'd1) begin
        tb_fail($sformatf("count %0d after reset, expected 1", seen[i].count));
        break;
      end
    end
  endtask

  // A request raised in cycle c finds room when a handshake in c + 1 to c + 7
  // frees a place, and is kept pending when the handshake is in c + 8
  task automatic test_queue_timing();
    health_decode_t ev;
    sense_gap = 0;
    hdec_gap  = 0;
    for (int gap = 1; gap <= 9; gap++) begin
      longint unsigned taken;
      fill_queue();
      ev = decode_of(random_block());
      at_cycle(model.now + 2);
      send_decode(ev, 1'b0);
      taken = model.now + 1;
      open_refresh_in(taken + gap);
      settle_events(500);
      $display("[%0d] handshake %0d cycles after the take: %0d queued, %0d pending", cycle, gap,
               model.queue_held(), model.pending_total());
      drain(20 * SETS + 2000);
    end
    tb_check(model.pended_count == 2, $sformatf(
             "kept pending at gaps 8 and 9 only, %0d in all", model.pended_count));
  endtask

  // A miss in the cycles between a raise and its queue decision sees the
  // raising entry as not pending, whether the queue has room or not
  task automatic test_pending_window();
    int unsigned delays[6] = '{1, 2, 4, 7, 8, 9};
    sense_gap = 0;
    hdec_gap  = 0;
    for (int full = 0; full < 2; full++) begin
      foreach (delays[d]) begin
        block_key_t ways[5];
        int unsigned set = set_of(random_block());
        longint unsigned taken;
        longint unsigned lost_before = model.lost();
        longint unsigned lost_seen = dut_lost;
        int unsigned strobes[4][2] = '{'{3, 1}, '{3, 3}, '{7, 0}, '{7, 1}};
        foreach (ways[i]) ways[i] = block_in_set(set);
        pulse_clear();
        wait_sweep();
        if (full == 1) fill_queue();
        set_thresholds(CountTop, 16'hFFFF);

        // Counts 4, 6, 7 and 8 in the four ways
        for (int i = 0; i < 4; i++) begin
          foreach (strobes[i][j]) begin
            if (strobes[i][j] != 0) send_sense(ways[i], StrobeW'(strobes[i][j]));
          end
        end
        settle_events(500);

        // The lowest way raises, and a fifth block misses some cycles later
        set_thresholds(CountTop, 0);
        at_cycle(model.now + 2);
        send_decode(decode_of(ways[0]), 1'b0);
        taken = model.now + 1;
        at_cycle(taken + delays[d] - 1);
        send_sense(ways[4], 3'd1);
        settle_events(500);
        wait_cycles(40);
        $display(
            "[%0d] %s queue, miss %0d cycles after the raise: floor %0d, %0d lost, status floor %0d",
            cycle, full ? "full" : "empty", delays[d], model.floor_of(set),
            model.lost() - lost_before, status.floor_max);

        // Check the victim worked out by hand: the count-6 way when the raising
        // entry is pending, else the raising entry itself
        tb_check(status.floor_max == sense_count_t'(full ? 6 : 4), $sformatf(
                 "%s queue, miss %0d cycles after the raise: floor %0d, expected %0d",
                 full ? "full" : "empty",
                 delays[d],
                 status.floor_max,
                 full ? 6 : 4
                 ));
        tb_check(dut_lost == lost_seen, $sformatf(
                 "%0d requests lost with the miss, expected none", dut_lost - lost_seen));
        drain(20 * SETS + 2000);
      end
    end
  endtask

  // Events taken on either side of a clear pulse and of the end of a sweep,
  // after a clear and after a reset
  task automatic test_sweep_edges();
    sense_gap = 0;
    hdec_gap = 0;
    stall = 0;
    for (int round = 0; round < 8; round++) begin
      block_key_t keys[4];
      bit decode = round % 2 == 1;
      longint unsigned start;
      foreach (keys[i]) keys[i] = random_block();
      set_thresholds(1, 0);

      // Taken in the cycle before the pulse, and in the cycle of the pulse
      if (round < 4) begin
        int unsigned wl_old = w_now();
        int unsigned wl_new = wl_old == 12 ? 9 : 12;
        start = model.now + 4;
        event_at(start - 2, keys[0], decode);
        event_at(start - 1, keys[1], decode);

        // Change wl_bits_i in the cycle of the pulse, or in the cycle after it
        at_cycle(start);
        @(negedge clk);
        clear = 1'b1;
        if (round % 2 == 0) wl_bits = SplitW'(wl_new);
        @(negedge clk);
        clear = 1'b0;
        if (round % 2 == 1) wl_bits = SplitW'(wl_new);
        tb_check(w_now() == (round % 2 == 0 ? wl_new : wl_old), $sformatf(
                 "round %0d: model copy of W %0d after the clear", round, w_now()));
      end else begin
        send_sense(keys[0], 3'd1);
        drain(1000);
        apply_reset(round - 2);
        @(posedge clk);
        #1;
        start = left_reset_at - 1;
        tb_check(w_now() == 10, $sformatf("model copy of W %0d after reset", w_now()));
      end

      // Taken in the last cycle of the sweep, and in the first after it
      keys[2] = random_block();
      keys[3] = random_block();
      event_at(start + SweepCycles - 1, keys[2], decode);
      event_at(start + SweepCycles, keys[3], decode);
      drain(SweepCycles + 2000);
      foreach (keys[i]) begin
        int unsigned want = i == 0 || i == 3;
        int unsigned got = count_seen(keys[i], decode ? ReasonRetention : ReasonReadDisturb);
        if (round >= 4 && i < 2) continue;
        tb_check(got == want, $sformatf(
                 "round %0d, block %0d of the %s edges: %0d requests, expected %0d",
                 round,
                 i,
                 round < 4 ? "clear" : "reset",
                 got,
                 want
                 ));
      end
    end
  endtask

  // Every way of every set holds a pending request when a clear drops them all
  task automatic test_clear_full();
    longint unsigned lost_seen;
    int unsigned everything = HealthWays * SETS;
    sense_gap = 0;
    hdec_gap  = 0;
    mdec_gap  = 0;
    fill_queue();
    set_thresholds(CountTop, 0);

    // Four distinct blocks in each set
    for (int unsigned set = 0; set < SETS; set++) begin
      block_key_t taken[$];
      while (taken.size() < HealthWays) begin
        block_key_t key = block_in_set(set);
        bit known = 1'b0;
        foreach (taken[i]) if (taken[i] == key) known = 1'b1;
        if (!known) begin
          taken.push_back(key);
          feed_wait();
          send_decode(decode_of(key), chance(30));
        end
      end
    end
    settle_events(20000);
    tb_check(model.pending_total() == everything, $sformatf(
             "%0d requests pending, expected %0d", model.pending_total(), everything));

    // Clear with the port held, then count what lost_o reported
    lost_seen = dut_lost;
    pulse_clear();
    wait_sweep();
    wait_cycles(QuietCycles + 2);
    tb_check(dut_lost - lost_seen == everything, $sformatf(
             "lost_o counted %0d at the clear, expected %0d", dut_lost - lost_seen, everything));
    tb_check(model.queue_held() == RefreshDepth, "queued requests kept through the clear");
    drain(20000);
    tb_check(
        requests_seen == RefreshDepth, $sformatf(
        "%0d requests sent, expected the %0d queued before the clear", requests_seen, RefreshDepth
        ));
  endtask

  // Everything at once
  task automatic test_random();
    for (int phase = 0; phase < 12; phase++) begin
      guard = 1'b1;
      if (chance(50)) pool_in_sets($urandom_range(1, 5), $urandom_range(4, 9));
      else pool_random($urandom_range(50, 2 * SETS));
      set_thresholds($urandom_range(5, 120), $urandom_range(100, 700));
      stall = chance(30) ? $urandom_range(70, 95) : $urandom_range(30);
      sense_gap = $urandom_range(40);
      hdec_gap = $urandom_range(60);
      mdec_gap = $urandom_range(80);
      erase_gap = $urandom_range(60);
      fork
        traffic(1500, 60, 28, 8, 5);
        begin
          wait_cycles($urandom_range(100, 1200));
          case ($urandom_range(
              5
          ))
            0: pulse_clear();
            1: begin
              set_enable(1'b0);
              wait_cycles($urandom_range(100));
              set_enable(1'b1);
            end
            2: apply_reset($urandom_range(1, 3));
            3: set_wl_bits($urandom_range(8, 14));
            default: ;
          endcase
        end
      join
      drain(4 * SweepCycles + 20 * SETS + 50000);
      $display("[%0d] phase %0d: %0d requests, %0d lost, %0d checks passed", cycle, phase,
               requests_seen, dut_lost, passed);
    end
  endtask

  initial begin
    int unsigned seed;
    passed = 0;
    failed = 0;
    cycle  = 0;
    if (!$value$plusargs("test=%s", test_name)) test_name = "basic";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("cycles=%d", cycle_limit)) cycle_limit = 3000000;
    trace = $test$plusargs("trace");
    show_passes = trace;
    void'($urandom(seed));
    model = new(SETS);
    model.trace = trace;
    $display("test %s, %0d sets, seed %0d", test_name, SETS, seed);

    cfg = default_cfg();
    clear = 1'b0;
    wl_bits = WlBitsReset;
    sense_valid = 1'b0;
    hdec_valid = 1'b0;
    mdec_valid = 1'b0;
    erase_valid = 1'b0;
    refresh_ready = 1'b0;
    sense_gap = 20;
    hdec_gap = 40;
    mdec_gap = 60;
    erase_gap = 60;
    stall = 20;
    hold_refresh = 1'b0;
    guard = 1'b0;
    requests_seen = 0;
    dut_lost = 0;
    sense_ready_low = 0;
    guard_hold_cycles = 0;
    fastest_send = '1;
    slowest_send = 0;
    first_after_reset = 1'b0;
    since_reset = 0;
    sweep_seen = 0;
    sweep_timed = 1'b1;
    quiet_checked = 1'b0;
    foreach (pushes[i]) pushes[i] = 0;
    foreach (prev_ready[i]) begin
      prev_ready[i] = 1'b0;
      prev_push[i]  = 1'b0;
    end
    prev_refresh_valid = 1'b0;
    prev_refresh_ready = 1'b0;

    // Assert reset with an edge, so that every flop takes its reset value
    // before the first clock edge
    u_reset.power_on();
    apply_reset(4);
    wait_sweep();
    $display("[%0d] out of reset, sweep done", cycle);

    case (test_name)
      "basic": test_basic();
      "hot_sets": test_hot_sets();
      "many_sets": test_many_sets();
      "backpressure": test_backpressure();
      "held_port": test_held_port();
      "walk_traffic": test_walk_traffic();
      "settings": test_settings();
      "saturation": test_saturation();
      "erase": test_erase();
      "clear": test_clear();
      "split": test_split();
      "back_to_back": test_back_to_back();
      "arbiter": test_arbiter();
      "reset": test_reset();
      "init": test_init();
      "random": test_random();
      "queue_timing": test_queue_timing();
      "pending_window": test_pending_window();
      "sweep_edges": test_sweep_edges();
      "clear_full": test_clear_full();
      default: tb_fail($sformatf("unknown test %s", test_name));
    endcase
    drain(4 * SweepCycles + 20 * SETS + 50000);
    tb_check(requests_seen > 0, "refresh requests were checked");
    finish_test();
  end

endmodule
