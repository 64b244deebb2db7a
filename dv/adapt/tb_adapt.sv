// LLR adaptation unit testbench

// The model is stepped with blocking assignments inside the clocked monitor,
// and rst_n drives both the unit's asynchronous reset and the clocked checks
/* verilator lint_off BLKSEQ */
/* verilator lint_off DECLFILENAME */
/* verilator lint_off SYNCASYNCNET */

module tb_adapt #(
    parameter int unsigned HOST_CTX = 256,
    parameter int unsigned MAX_Z = 256
);
  import ks_pkg::*;
  import ks_unit_tb_pkg::*;
  import ks_ref_adapt_pkg::*;

  localparam int unsigned Rows = (MaxCols * MAX_Z + BeatW - 1) / BeatW;
  localparam int unsigned MemberCtx = HOST_CTX >= 256 ? 8 : 4;
  localparam int unsigned SettleCycles = 3;
  localparam int unsigned MaxOutstanding = 8;
  localparam int unsigned StatSlack = 1;

  logic clk = 1'b0;
  logic rst_n;
  always #5 clk = !clk;

  ks_tb_reset u_reset (
      .clk_i (clk),
      .rst_no(rst_n)
  );

  // Unit and its ports
  adapt_cfg_t cfg;
  logic clear;
  adapt_status_t status;
  adapt_stat_t stat;
  logic reg_req_valid;
  reg_req_t reg_req;
  logic reg_rsp_valid;
  reg_rsp_t reg_rsp;
  logic disp_valid;
  adapt_disp_t disp;
  logic res_valid;
  logic res_converged;
  logic row_valid;
  adapt_row_t row;
  logic row_data_valid;
  beat_t row_data;
  logic pay_valid;
  payload_beat_t pay;
  logic verd_valid;
  adapt_verdict_t verd;
  logic credit;
  logic wr_valid;
  logic wr_ready;
  llr_write_t wr;

  ks_adapt #(
      .HOST_CTX(HOST_CTX),
      .MAX_Z   (MAX_Z)
  ) u_dut (
      .clk_i           (clk),
      .rst_ni          (rst_n),
      .cfg_i           (cfg),
      .clear_i         (clear),
      .status_o        (status),
      .stat_o          (stat),
      .reg_req_valid_i (reg_req_valid),
      .reg_req_i       (reg_req),
      .reg_rsp_valid_o (reg_rsp_valid),
      .reg_rsp_o       (reg_rsp),
      .disp_valid_i    (disp_valid),
      .disp_i          (disp),
      .res_valid_i     (res_valid),
      .res_converged_i (res_converged),
      .row_valid_i     (row_valid),
      .row_i           (row),
      .row_data_valid_i(row_data_valid),
      .row_data_i      (row_data),
      .pay_valid_i     (pay_valid),
      .pay_i           (pay),
      .verd_valid_i    (verd_valid),
      .verd_i          (verd),
      .credit_o        (credit),
      .wr_valid_o      (wr_valid),
      .wr_ready_i      (wr_ready),
      .wr_o            (wr)
  );

  // One soft frame as the decoder sees it
  class tb_frame;
    ctx_t ctx;
    profile_t profile;
    logic [PageTypeW-1:0] page_type;
    logic [BucketW-1:0] bucket;
    bit seven;
    bit converged;
    bit pass;
    int unsigned k;
    int unsigned beats;
    beat_t rows[];
    beat_t pay_rows[];
    adapt_line_t counts;
  endclass

  typedef struct {
    ctx_t ctx;
    bit pass;
    longint unsigned due;
  } tb_verdict_t;

  // Frame shapes
  typedef enum int {
    ShapeChannel = 0,
    ShapeExtreme = 1,
    ShapeOnes    = 2
  } tb_shape_e;

  // Tap events that a clear or a disable can be aimed at
  typedef enum int {
    EventNone      = 0,
    EventDispatch  = 1,
    EventResult    = 2,
    EventFirstBeat = 3,
    EventVerdict   = 4
  } tb_event_e;

  ks_ref_adapt model;
  string test_name;
  int unsigned seed;
  longint unsigned cycle_limit;
  bit trace;

  // Traffic settings of the current phase
  int unsigned host_pct;
  int unsigned converge_pct;
  int unsigned pass_pct;
  int unsigned seven_pct;
  int unsigned k_min;
  int unsigned k_max;
  int unsigned noise_pct;
  int unsigned one_pct;
  logic [NumProfiles-1:0] profile_pool;
  int unsigned key_spread;
  tb_shape_e shape;
  int unsigned frame_gap;
  int unsigned decode_max;
  int unsigned row_gap;
  int unsigned beat_gap;
  int unsigned first_gap;
  int unsigned verdict_min;
  int unsigned verdict_max;
  int unsigned verdict_gap;
  bit verdict_shuffle;
  bit verdict_hold;
  int unsigned unmatched_pct;
  int unsigned wr_stall;
  bit wr_hold;
  tb_event_e aim_event;
  int unsigned aim_offset;
  bit aim_disable;
  int unsigned aim_pct;

  // Testbench state
  longint unsigned aim_at;
  longint unsigned clear_set_at;
  longint unsigned enable_back_at;
  longint unsigned aimed_hits;
  tb_frame frame_q[$];
  tb_verdict_t verdict_pool[$];
  bit ctx_busy[MaxCtx];
  bit soft_busy;
  int unsigned reset_epoch;
  longint unsigned last_grant;
  bit pay_first;
  adapt_line_t pay_counts;
  bit credit_window;
  bit last_enable;
  longint unsigned credit_wait_total;
  longint unsigned credit_held_full;
  longint unsigned uncounted_waits;
  bit exp_credit_hist[$];
  int unsigned exp_queued_hist[$];
  longint unsigned model_drop_hist[$];
  longint unsigned model_added_hist[$];
  longint unsigned model_update_hist[$];
  bit stat_exact;
  longint unsigned dut_added;
  longint unsigned dut_dropped;
  longint unsigned dut_updates;
  longint unsigned rsp_count;
  reg_rsp_t last_rsp;
  bit reg_busy;
  longint unsigned frames_sent;
  longint unsigned grants;
  longint unsigned since_reset;
  longint unsigned sweep_seen;
  bit sweep_timed;
  longint unsigned unmatched_sent;

  // Settings

  function automatic adapt_cfg_t default_cfg();
    adapt_cfg_t value = '0;
    value.window = WindowW'(16);
    value.min_count = MinCountW'(256);
    value.gain = GainW'(32);
    return value;
  endfunction

  task automatic set_cfg(adapt_cfg_t value);
    @(negedge clk);
    cfg = value;
  endtask

  task automatic set_enable(bit enable);
    adapt_cfg_t value = cfg;
    value.enable = enable;
    set_cfg(value);
  endtask

  // Write ADAPT_CTRL with CLEAR set, which the register file never passes on
  // while SWEEP reads 1
  task automatic pulse_clear(bit enable);
    adapt_cfg_t value = cfg;
    @(negedge clk);
    while (status.sweep_busy !== 1'b0 || clear === 1'b1) @(negedge clk);
    clear = 1'b1;
    clear_set_at = cycle;
    @(negedge clk);
    value.enable = enable;
    cfg = value;
  endtask

  function automatic void default_traffic();
    host_pct = 100;
    converge_pct = 100;
    pass_pct = 100;
    seven_pct = 50;
    k_min = 64;
    k_max = Rows * BeatW - 64;
    noise_pct = 30;
    one_pct = 50;
    profile_pool = '1;
    key_spread = 2;
    shape = ShapeChannel;
    frame_gap = 4;
    decode_max = 20;
    row_gap = 20;
    beat_gap = 20;
    first_gap = 10;
    verdict_min = 8;
    verdict_max = 60;
    verdict_gap = 20;
    verdict_shuffle = 1'b1;
    verdict_hold = 1'b0;
    unmatched_pct = 0;
    wr_stall = 30;
    wr_hold = 1'b0;
    aim_event = EventNone;
    aim_offset = 0;
    aim_disable = 1'b0;
    aim_pct = 0;
  endfunction

  // Clear or disable now, from a driver or the aim process, in the cycle
  // being driven. The clear pulse lasts one cycle, and a disable a few.
  function automatic void fire_flush();
    if (aim_disable) begin
      if (cfg.enable !== 1'b1) return;
      cfg.enable = 1'b0;
      enable_back_at = cycle + 1 + $urandom_range(6);
    end else begin
      if (status.sweep_busy !== 1'b0 || clear) return;
      clear = 1'b1;
      clear_set_at = cycle;
    end
    aimed_hits++;
  endfunction

  // A driver notes its event in the cycle it drives
  function automatic void note_event(tb_event_e kind);
    if (kind != aim_event || !chance(aim_pct)) return;
    if (aim_offset == 0) fire_flush();
    else aim_at = cycle + aim_offset;
  endfunction

  always @(negedge clk) begin
    if (clear === 1'b1 && cycle > clear_set_at) clear = 1'b0;
    if (enable_back_at != 0 && cycle >= enable_back_at) begin
      cfg.enable = 1'b1;
      enable_back_at = 0;
    end
    if (aim_at != 0 && cycle == aim_at) begin
      aim_at = 0;
      fire_flush();
    end
  end

  // Frame generation

  // A context is busy from its dispatch to its verdict, and while the model
  // holds an entry of it, because recovery needs far longer than an add
  // waits before it dispatches the context's next decode
  function automatic bit ctx_free(int unsigned value);
    if (ctx_busy[value] || model == null) return 1'b0;
    foreach (model.entries[i])
    if (model.entries[i].valid && 32'(model.entries[i].ctx) == value) return 1'b0;
    return 1'b1;
  endfunction

  function automatic int unsigned pick_ctx(bit host);
    int unsigned value;
    for (int tries = 0; tries < 1000; tries++) begin
      value = host ? $urandom_range(HOST_CTX - 1) : HOST_CTX + $urandom_range(MemberCtx - 1);
      if (ctx_free(value)) return value;
    end
    return MaxCtx;
  endfunction

  function automatic tb_frame make_frame(int unsigned k, bit seven, profile_t profile,
                                         int unsigned page_type, int unsigned bucket, bit host);
    tb_frame f = new();
    int unsigned top = seven ? 7 : 3;
    int unsigned ctx;
    int unsigned pay_beats;
    ctx = pick_ctx(host);
    if (ctx == MaxCtx) $fatal(1, "no free context");
    ctx_busy[ctx] = 1'b1;
    f.ctx = ctx_t'(ctx);
    f.profile = profile;
    f.page_type = PageTypeW'(page_type);
    f.bucket = BucketW'(bucket);
    f.seven = seven;
    f.converged = chance(converge_pct);
    f.pass = chance(pass_pct);
    f.k = k;
    pay_beats = (k + BeatW - 1) / BeatW;
    f.beats = pay_beats + $urandom_range(Rows - pay_beats);
    f.rows = new[3 * f.beats];
    f.pay_rows = new[pay_beats];
    f.counts = empty_line();
    for (int unsigned b = 0; b < f.beats; b++) begin
      beat_t planes  [3];
      beat_t decoded;
      for (int p = 0; p < 3; p++) planes[p] = {8{$urandom()}};
      decoded = {8{$urandom()}};
      for (int unsigned j = 0; j < BeatW; j++) begin
        int unsigned n = b * BeatW + j;
        int unsigned index;
        bit one;
        case (shape)
          ShapeExtreme: begin
            one   = chance(one_pct);
            index = one ? top : 0;
          end
          ShapeOnes: begin
            one   = 1'b1;
            index = 0;
          end
          default: begin
            int unsigned spread;
            one = chance(one_pct);
            spread = chance(noise_pct) ? $urandom_range(top) : 0;
            index = one ? top - spread : spread;
          end
        endcase
        if (!seven) planes[2][j] = 1'b0;
        planes[0][j] = index[0];
        planes[1][j] = index[1];
        if (seven) planes[2][j] = index[2];
        if (n < k) begin
          decoded[j] = one;
          f.counts.bits[index]++;
          if (one) f.counts.ones[index]++;
        end
      end
      for (int p = 0; p < 3; p++) f.rows[p*f.beats+b] = planes[p];
      if (b < pay_beats) f.pay_rows[b] = decoded;
    end
    return f;
  endfunction

  // Draw a frame of the current settings
  function automatic tb_frame random_frame(bit host);
    int unsigned profile;
    int unsigned k;
    do profile = $urandom_range(NumProfiles - 1); while (!profile_pool[profile]);
    k = 8 * $urandom_range(k_min / 8, k_max / 8);
    return make_frame(
        k,
        chance(
            seven_pct
        ),
        profile_t'(profile),
        $urandom_range(
            key_spread - 1
        ),
        $urandom_range(
            key_spread - 1
        ),
        host
    );
  endfunction

  // Soft decoder: one frame from dispatch to the end of its payload
  typedef struct {
    int unsigned plane;
    int unsigned beat;
  } tb_row_t;

  task automatic run_frame(tb_frame f);
    tb_row_t order[$];
    tb_row_t asked[$];
    longint unsigned due[$];
    longint unsigned last_due = 0;
    longint unsigned latency;
    int unsigned next = 0;
    int unsigned planes = f.seven ? 3 : 2;
    int unsigned epoch = reset_epoch;
    int unsigned pay_beats = f.pay_rows.size();

    // Dispatch
    note_event(EventDispatch);
    disp_valid = 1'b1;
    disp.tag.ctx = f.ctx;
    disp.profile = f.profile;
    disp.page_type = f.page_type;
    disp.bucket = f.bucket;
    disp.seven = f.seven;
    @(negedge clk);
    disp_valid = 1'b0;
    disp = adapt_disp_t'($urandom());
    repeat (3 + $urandom_range(3)) @(negedge clk);

    // Staging reads in beat order and plane order within a beat, as the
    // decoder makes them, with the data back in order. A request in the cycle
    // in which data returns counts that data as still outstanding.
    for (int unsigned b = 0; b < f.beats; b++)
      for (int unsigned p = 0; p < planes; p++) order.push_back('{p, b});
    while ((next < order.size() || asked.size() > 0) && epoch == reset_epoch) begin
      bit room = asked.size() < MaxOutstanding;
      row_valid = 1'b0;
      row_data_valid = 1'b0;
      if (asked.size() > 0 && due[0] <= cycle) begin
        tb_row_t done_row = asked.pop_front();
        void'(due.pop_front());
        row_data_valid = 1'b1;
        row_data = f.rows[done_row.plane*f.beats+done_row.beat];
      end
      if (next < order.size() && room && !chance(row_gap)) begin
        row_valid = 1'b1;
        row.plane = 2'(order[next].plane);
        row.beat  = BeatIndexW'(order[next].beat);
        asked.push_back(order[next]);
        latency  = cycle + 4 + $urandom_range(4);
        last_due = latency > last_due ? latency : last_due + 1;
        due.push_back(last_due);
        next++;
      end
      @(negedge clk);
    end
    row_valid = 1'b0;
    row_data_valid = 1'b0;
    if (epoch != reset_epoch) return;

    // Result
    repeat ($urandom_range(decode_max)) @(negedge clk);
    if (epoch != reset_epoch) return;
    note_event(EventResult);
    res_valid = 1'b1;
    res_converged = f.converged;
    @(negedge clk);
    res_valid = 1'b0;
    res_converged = 1'($urandom());
    if (!f.converged) begin
      ctx_busy[f.ctx] = 1'b0;
      return;
    end

    // Payload, started once the credit is high
    credit_window = 1'b1;
    while ((credit !== 1'b1 || chance(
        first_gap
    )) && epoch == reset_epoch) begin
      if (credit !== 1'b1) begin
        credit_wait_total++;
        if (!model.cur_counted) uncounted_waits++;
        if (model.held_entries() == AdaptQueueDepth && model.cur_counted) credit_held_full++;
      end
      @(negedge clk);
    end
    credit_window = 1'b0;
    for (int unsigned b = 0; b < pay_beats && epoch == reset_epoch; b++) begin
      pay_valid = 1'b1;
      pay_first = b == 0;
      if (b == 0) note_event(EventFirstBeat);
      pay.ctx = f.ctx;
      pay.bytes = PayloadBytesW'(f.k / 8);
      pay.last = b == pay_beats - 1;
      pay.data = f.pay_rows[b];
      pay_counts = f.counts;
      @(negedge clk);
      pay_valid = 1'b0;
      pay_first = 1'b0;
      pay = payload_beat_t'({$urandom(), $urandom()});
      pay.last = 1'b0;
      while (b + 1 < pay_beats && chance(beat_gap)) @(negedge clk);
    end
    if (epoch != reset_epoch) return;

    // The verdict comes after the payload's write responses
    verdict_pool.push_back('{f.ctx, f.pass,
                           cycle + verdict_min + $urandom_range(verdict_max - verdict_min)});
  endtask

  task automatic soft_driver();
    forever begin
      @(negedge clk);
      if (rst_n !== 1'b1 || frame_q.size() == 0) continue;
      repeat ($urandom_range(frame_gap)) @(negedge clk);
      if (rst_n !== 1'b1 || frame_q.size() == 0) continue;
      soft_busy = 1'b1;
      frames_sent++;
      run_frame(frame_q.pop_front());
      soft_busy = 1'b0;
    end
  endtask

  // Verdicts in any order, and verdicts of contexts without an entry
  always @(negedge clk) begin
    int eligible[$];
    eligible.delete();
    verd_valid = 1'b0;
    if (model != null && rst_n === 1'b1 && !verdict_hold && !chance(verdict_gap)) begin
      foreach (verdict_pool[i]) if (verdict_pool[i].due <= cycle) eligible.push_back(i);
      if (eligible.size() > 0) begin
        int pick = verdict_shuffle ? eligible[$urandom_range(eligible.size()-1)] : eligible[0];
        verd_valid = 1'b1;
        verd.tag.ctx = verdict_pool[pick].ctx;
        verd.pass = verdict_pool[pick].pass;
        note_event(EventVerdict);
        ctx_busy[verdict_pool[pick].ctx] = 1'b0;
        verdict_pool.delete(pick);
      end else if (chance(unmatched_pct)) begin
        int unsigned ctx = pick_ctx(chance(70));
        if (ctx != MaxCtx) begin
          verd_valid = 1'b1;
          verd.tag.ctx = ctx_t'(ctx);
          verd.pass = 1'($urandom());
          unmatched_sent++;
        end
      end
    end
  end

  // Profile unit's set write port: ready from a flop, low for three cycles
  // after each write it takes, and stalled at random
  always @(negedge clk) begin
    wr_ready = rst_n === 1'b1 && !wr_hold && cycle >= last_grant + 4 && !chance(wr_stall);
  end

  // Register window, one access at a time
  task automatic reg_access(bit write, logic [ApbAddrW-1:0] addr, logic [31:0] wdata,
                            output logic [31:0] rdata);
    longint unsigned count;
    int unsigned waited = 0;
    while (reg_busy) @(negedge clk);
    reg_busy = 1'b1;
    @(negedge clk);
    count = rsp_count;
    reg_req_valid = 1'b1;
    reg_req.write = write;
    reg_req.addr = addr;
    reg_req.wdata = wdata;
    @(negedge clk);
    reg_req_valid = 1'b0;
    reg_req = reg_req_t'({$urandom(), $urandom()});
    while (rsp_count == count && waited < 100000) begin
      @(negedge clk);
      waited++;
    end
    if (rsp_count == count) tb_fail($sformatf("no answer to register access at 0x%0h", addr));
    rdata = last_rsp.rdata;
    reg_busy = 1'b0;
  endtask

  // Read a key's sixteen counts; the monitor checks each against the model
  task automatic read_key(int unsigned key);
    logic [31:0] value;
    reg_access(1'b1, BinAddrReg, 32'(16 * key), value);
    for (int i = 0; i < 16; i++) reg_access(1'b0, BinDataReg, '0, value);
  endtask

  task automatic read_used_keys();
    for (int unsigned key = 0; key < NumKeys; key++) begin
      if (line_total(model.key_lines[key]) != 0 || chance(3)) read_key(key);
    end
  endtask

  // Check a running total that may trail the model by a few cycles
  function automatic void check_total(string name, longint unsigned dut_total,
                                      longint unsigned model_total, ref longint unsigned hist[$],
                                      input int unsigned slack);
    hist.push_back(model_total);
    if (hist.size() > slack + 1) void'(hist.pop_front());
    if (dut_total > model_total || dut_total < hist[0]) begin
      tb_fail($sformatf(
              "stat %s total %0d, expected %0d to %0d", name, dut_total, hist[0], model_total));
    end
  endfunction

  // Monitor: step the model every cycle and check every output against it
  function automatic bit settled_bit(bit hist[$], output bit value);
    value = hist[0];
    foreach (hist[i]) if (hist[i] != value) return 1'b0;
    return hist.size() > SettleCycles;
  endfunction

  always @(posedge clk) begin
    adapt_taps_t taps;
    bit settled;
    bit value;
    cycle <= cycle + 1;
    if (tb_watchdog(cycle_limit) || failed > 200) finish_test();
    if (rst_n !== 1'b1) begin
      if (status !== adapt_status_t'({1'b1, {($bits(adapt_status_t) - 1) {1'b0}}})) begin
        tb_fail($sformatf("status in reset 0x%0h, expected sweep only", status));
      end
      if (wr_valid !== 1'b0 || reg_rsp_valid !== 1'b0) tb_fail("wr or rsp valid high in reset");
      model.reset_cycle();
      exp_credit_hist.delete();
      exp_queued_hist.delete();
      model_drop_hist.delete();
      model_added_hist.delete();
      model_update_hist.delete();
      dut_added   = 0;
      dut_dropped = 0;
      dut_updates = 0;
      since_reset = 0;
      sweep_seen  = 0;
      sweep_timed = 1'b0;
    end else begin
      if ($isunknown({status, stat, reg_rsp_valid, credit, wr_valid})) begin
        tb_fail("control output unknown");
      end

      // Step the model with the taps of this cycle
      taps.cfg = cfg;
      taps.clear = clear;
      taps.disp_valid = disp_valid;
      taps.disp = disp;
      taps.res_valid = res_valid;
      taps.res_converged = res_converged;
      taps.pay_first = pay_valid && pay_first;
      taps.pay_last = pay_valid && pay.last;
      taps.pay_counts = pay_counts;
      taps.verd_valid = verd_valid;
      taps.verd = verd;
      taps.wr_taken = wr_valid && wr_ready;
      taps.wr = wr;
      taps.reg_valid = reg_req_valid;
      taps.reg_req = reg_req;
      if (trace) begin
        if (reg_req_valid)
          $display("[%0d] reg request write %b addr 0x%0h", cycle, reg_req.write, reg_req.addr);
        if (reg_rsp_valid) $display("[%0d] reg answer 0x%0h", cycle, reg_rsp.rdata);
        if (clear) $display("[%0d] clear pulse", cycle);
        if (verd_valid)
          $display("[%0d] verdict context %0d pass %b", cycle, verd.tag.ctx, verd.pass);
        if (disp_valid)
          $display("[%0d] dispatch context %0d profile %0d", cycle, disp.tag.ctx, disp.profile);
        if (pay_valid && pay_first) $display("[%0d] first beat context %0d", cycle, pay.ctx);
        if (stat.added || stat.update || stat.dropped != 0) begin
          $display("[%0d] stat added %b update %b dropped %0d", cycle, stat.added, stat.update,
                   stat.dropped);
        end
      end
      model.cycle(taps);
      if (wr_valid && wr_ready) begin
        last_grant = cycle;
        grants++;
        if (trace) $display("[%0d] set write %s", cycle, model.write_text(wr));
      end

      // Sweep after reset
      if (!sweep_timed && status.sweep_busy) sweep_seen++;
      if (!sweep_timed && !status.sweep_busy) begin
        sweep_timed = 1'b1;
        tb_check(sweep_seen == SweepLines, $sformatf(
                 "sweep after reset read 1 in %0d cycles, expected %0d", sweep_seen, SweepLines));
      end
      since_reset++;

      // Status
      if (status.sweep_busy !== model.exp_sweep) begin
        tb_fail($sformatf("status sweep %b, expected %b", status.sweep_busy, model.exp_sweep));
      end
      if (status.update_busy !== model.exp_update_busy) begin
        tb_fail($sformatf("status update %b, expected %b", status.update_busy, model.exp_update_busy
                ));
      end
      if (status.last_key !== model.exp_last_key) begin
        tb_fail($sformatf("status last key %0d, expected %0d", status.last_key, model.exp_last_key
                ));
      end
      // The entries held are compared once no entry has been taken or freed
      // for a few cycles, because each event reaches the flops with its own lag
      if (pay_valid && pay_first || verd_valid || clear || cfg.enable != last_enable ||
          model.add_running && model.add_taken_at + 1 == model.now) begin
        exp_queued_hist.delete();
      end
      last_enable = cfg.enable;
      exp_queued_hist.push_back(model.exp_queued);
      if (exp_queued_hist.size() > SettleCycles + 1) void'(exp_queued_hist.pop_front());
      settled = exp_queued_hist.size() > SettleCycles;
      foreach (exp_queued_hist[i]) if (exp_queued_hist[i] != model.exp_queued) settled = 1'b0;
      if (settled && 32'(status.queued) != model.exp_queued) begin
        tb_fail($sformatf("status queue %0d, expected %0d", status.queued, model.exp_queued));
      end

      // Statistics. stat_timing checks the cycle of each add and update
      // start, and the other tests let them come up to a cycle late.
      if (stat_exact && stat.added !== model.exp_stat_added) begin
        tb_fail($sformatf("stat added %b, expected %b", stat.added, model.exp_stat_added));
      end
      if (stat_exact && stat.update !== model.exp_stat_update) begin
        tb_fail($sformatf("stat update %b, expected %b", stat.update, model.exp_stat_update));
      end
      dut_added += stat.added;
      dut_updates += stat.update;
      dut_dropped += stat.dropped;
      check_total("added", dut_added, model.frames_added, model_added_hist, StatSlack);
      check_total("updates", dut_updates, model.updates, model_update_hist, StatSlack);
      model_drop_hist.push_back(model.frames_dropped);
      if (model_drop_hist.size() > SettleCycles + 1) void'(model_drop_hist.pop_front());
      if (dut_dropped > model.frames_dropped || dut_dropped < model_drop_hist[0]) begin
        tb_fail($sformatf(
                "stat dropped total %0d, expected %0d to %0d",
                dut_dropped,
                model_drop_hist[0],
                model.frames_dropped
                ));
      end

      // Set writes
      if (wr_valid !== model.exp_offer) begin
        tb_fail($sformatf("wr_valid_o %b, expected %b", wr_valid, model.exp_offer));
      end else if (wr_valid && (wr.key !== model.exp_wr.key || wr.mask !== model.exp_wr.mask ||
                                !model.same_values(
              wr, model.exp_wr
          ))) begin
        tb_fail($sformatf(
                "set write %s, expected %s", model.write_text(wr), model.write_text(model.exp_wr)));
      end
      if (wr_valid) begin
        foreach (wr.set[i]) begin
          if (wr.mask[i] && (wr.set[i] > llr_t'(ValueLimit) || wr.set[i] < llr_t'(-ValueLimit)))
            tb_fail($sformatf("set write value %0d out of range", wr.set[i]));
        end
      end

      // Register answers
      if (reg_rsp_valid !== model.exp_rsp_valid) begin
        tb_fail($sformatf("reg_rsp_valid_o %b, expected %b", reg_rsp_valid, model.exp_rsp_valid));
      end else if (reg_rsp_valid) begin
        if (reg_rsp.error !== 1'b0) tb_fail("register answer with error");
        if (model.exp_rsp_read && reg_rsp.rdata !== model.exp_rsp.rdata) begin
          tb_fail($sformatf(
                  "register read 0x%0h, expected 0x%0h", reg_rsp.rdata, model.exp_rsp.rdata));
        end else if (model.exp_rsp_read) begin
          passed++;
        end
      end
      if (reg_rsp_valid) begin
        rsp_count++;
        last_rsp = reg_rsp;
      end

      // Credit while a converged frame waits for it
      exp_credit_hist.push_back(model.exp_credit);
      if (exp_credit_hist.size() > SettleCycles + 1) void'(exp_credit_hist.pop_front());
      if (credit_window && settled_bit(exp_credit_hist, value) && credit !== value) begin
        tb_fail($sformatf(
                "credit %b, expected %b (%0d entries held, frame counted %b)",
                credit,
                value,
                model.held_entries(),
                model.cur_counted
                ));
      end
    end
    while (model.problems.size() > 0) tb_fail(model.problems.pop_front());
  end

  // Helpers

  task automatic wait_cycles(int unsigned cycles);
    repeat (cycles) @(negedge clk);
  endtask

  function automatic bit traffic_done();
    return frame_q.size() == 0 && !soft_busy && verdict_pool.size() == 0;
  endfunction

  // Wait for every frame, verdict and update to finish
  task automatic drain();
    longint unsigned start = cycle;
    while (!(traffic_done() && model.idle()) && cycle - start < 2000000) @(negedge clk);
    if (!(traffic_done() && model.idle())) tb_fail("traffic did not drain");
    wait_cycles(8);
  endtask

  task automatic send(int unsigned count);
    for (int unsigned i = 0; i < count; i++) begin
      bit host = chance(host_pct);
      while (frame_q.size() > 2 || pick_ctx(host) == MaxCtx) @(negedge clk);
      frame_q.push_back(random_frame(host));
    end
  endtask

  task automatic apply_reset(int unsigned cycles);
    u_reset.enter();
    reset_epoch++;
    repeat (cycles) @(negedge clk);
    clear_taps();
    u_reset.release_now();
  endtask

  function automatic void clear_taps();
    disp_valid = 1'b0;
    res_valid = 1'b0;
    row_valid = 1'b0;
    row_data_valid = 1'b0;
    pay_valid = 1'b0;
    pay_first = 1'b0;
    pay.last = 1'b0;
    reg_req_valid = 1'b0;
    clear = 1'b0;
    frame_q.delete();
    verdict_pool.delete();
    foreach (ctx_busy[i]) ctx_busy[i] = 1'b0;
    soft_busy = 1'b0;
    reg_busy = 1'b0;
    credit_window = 1'b0;
  endfunction

  task automatic wait_sweep();
    while (status.sweep_busy !== 1'b0) @(negedge clk);
    @(negedge clk);
  endtask

  function automatic adapt_cfg_t group_cfg(int unsigned per_group);
    adapt_cfg_t value = default_cfg();
    value.enable = 1'b1;
    value.mask   = '1;
    for (int p = 0; p < NumProfiles; p++) value.group[p] = media_group_t'(p / per_group);
    return value;
  endfunction

  // Write a grouped configuration with the given window
  task automatic set_groups(int unsigned per_group, int unsigned window);
    adapt_cfg_t value = group_cfg(per_group);
    value.window = WindowW'(window);
    set_cfg(value);
  endtask

  // Send frames, wait for them to finish and read back every used key
  task automatic send_and_read(int unsigned count);
    send(count);
    drain();
    read_used_keys();
  endtask

  // Offer every frame, row and beat without a gap and decode at once
  function automatic void no_gaps();
    frame_gap = 0;
    row_gap = 0;
    beat_gap = 0;
    decode_max = 0;
  endfunction

  function automatic void finish_test();
    tb_check(dut_added == model.frames_added, $sformatf(
             "frames added %0d, model %0d", dut_added, model.frames_added));
    tb_check(dut_updates == model.updates, $sformatf(
             "updates %0d, model %0d", dut_updates, model.updates));
    tb_check(dut_dropped == model.frames_dropped, $sformatf(
             "frames dropped %0d, model %0d", dut_dropped, model.frames_dropped));
    $display("frames %0d, added %0d, dropped %0d, updates %0d, set writes %0d, unmatched %0d",
             frames_sent, model.frames_added, model.frames_dropped, model.updates, grants,
             model.unmatched);
    $display("credit waits %0d (%0d with four entries held), clips %0d/%0d, saturated %0d",
             credit_wait_total, credit_held_full, model.hit_clip_high, model.hit_clip_low,
             model.hit_saturated);
    $display("mask skips %0d, dropped verdicts %0d, reads behind an add %0d, longest read wait %0d",
             model.hit_mask_skip, model.hit_dropped_verdict, model.hit_read_wait,
             model.served_delay_max);
    tb_finish(test_name);
  endfunction

  // Tests

  // A few frames of one key, in order, with the update worked through
  task automatic test_basic();
    adapt_cfg_t value = group_cfg(4);
    value.window = WindowW'(12);
    value.min_count = MinCountW'(16);
    set_cfg(value);
    verdict_shuffle = 1'b0;
    wr_stall = 0;
    for (int i = 0; i < 6; i++) begin
      frame_q.push_back(make_frame(2048 + 8 * $urandom_range(64), i % 2, profile_t'(1), 0, 0, 1'b1
                        ));
      drain();
      read_key(0);
      read_key(1);
    end
    tb_check(model.updates >= 2, "basic: updates made");
    tb_check(grants >= 8, "basic: set writes to the four profiles of group 0");
  endtask

  task automatic test_random();
    for (int phase = 0; phase < 6; phase++) begin
      adapt_cfg_t value = group_cfg(1 + $urandom_range(7));
      value.window = WindowW'(12 + $urandom_range(4));
      value.min_count = MinCountW'($urandom_range(3000));
      value.gain = GainW'($urandom());
      value.decay_clear = 1'($urandom());
      value.mask = 16'($urandom()) | 16'h0001;
      for (int p = 0; p < NumProfiles; p++) value.group[p] = media_group_t'($urandom());
      set_cfg(value);
      host_pct = 80 + $urandom_range(20);
      converge_pct = 70 + $urandom_range(30);
      pass_pct = 70 + $urandom_range(30);
      unmatched_pct = $urandom_range(20);
      verdict_max = verdict_min + $urandom_range(3000);
      wr_stall = $urandom_range(60);
      key_spread = 1 + $urandom_range(2);
      $display("[%0d] random phase %0d", cycle, phase);
      fork
        send(40);
        begin
          repeat (10) begin
            wait_cycles($urandom_range(3000));
            read_key($urandom_range(NumKeys - 1));
          end
        end
      join
      drain();
      read_used_keys();
    end
  endtask

  // Verdicts held and given in any order, with the queue full
  task automatic test_verdict_order();
    set_groups(4, 13);
    k_max = 4096;
    verdict_min = 100;
    verdict_max = 2000;
    for (int round = 0; round < 4; round++) begin
      verdict_shuffle = round != 1;
      send(30);
      drain();
    end
    read_used_keys();
    tb_check(credit_held_full > 0, "verdict_order: a counted frame waited with four entries held");
  endtask

  task automatic test_unmatched();
    set_groups(4, 12);
    unmatched_pct = 60;
    host_pct = 70;
    k_max = 4096;
    verdict_min = 200;
    verdict_max = 1000;
    send_and_read(80);
    tb_check(model.unmatched > 20, "unmatched: verdicts without an entry were ignored");
  endtask

  // Frames dropped by a failed verdict, or at a result that did not converge
  task automatic test_dropped(bit at_result);
    set_groups(4, 12);
    if (at_result) converge_pct = 50;
    else pass_pct = 50;
    k_max = 8192;
    send_and_read(60);
    tb_check(model.frames_dropped > 10, at_result ? "not_converged: frames dropped at their result" :
             "failed: failed verdicts dropped frames");
  endtask

  // Clears and disables with frames waiting for verdicts, for the credit, in
  // mid-payload and during updates
  task automatic test_flush(bit use_clear);
    set_groups(2, 12);
    k_max = 6000;
    verdict_min = 50;
    verdict_max = 1500;
    fork
      send(120);
      begin
        repeat (25) begin
          wait_cycles(200 + $urandom_range(1500));
          if (use_clear) pulse_clear(1'b1);
          else begin
            set_enable(1'b0);
            wait_cycles($urandom_range(40));
            set_enable(1'b1);
          end
        end
      end
    join
    drain();
    read_used_keys();
    tb_check(model.hit_dropped_verdict > 5, "flush: verdicts of dropped entries freed them");
  endtask

  // Both clip limits, at a high and a low gain
  task automatic test_clip();
    adapt_cfg_t value = group_cfg(4);
    value.window = WindowW'(12);
    value.min_count = MinCountW'(1);
    shape = ShapeExtreme;
    for (int round = 0; round < 4; round++) begin
      value.gain = round == 0 ? 8'hFF : round == 1 ? 8'h10 : 8'($urandom_range(255));
      set_cfg(value);
      one_pct = 10 + 25 * round;
      send(8);
      drain();
    end
    read_used_keys();
    tb_check(model.hit_clip_high > 0 && model.hit_clip_low > 0, "clip: both limits written");
  endtask

  // Counts past 24 bits: the disable in the cycle after the line read lets
  // each add through without an update
  task automatic test_saturation();
    adapt_cfg_t  value = group_cfg(4);
    int unsigned k = 8 * ((Rows * BeatW) / 8);
    value.window = WindowW'(22);
    value.min_count = MinCountW'(1);
    value.gain = 8'h10;
    set_cfg(value);
    shape = ShapeOnes;
    verdict_shuffle = 1'b0;
    verdict_min = 8;
    verdict_max = 8;
    verdict_gap = 0;
    first_gap = 0;
    no_gaps();
    while (model.key_lines[0].bits[0] < BinTop && cycle < cycle_limit - 100000) begin
      frame_q.push_back(make_frame(k, 1'b0, profile_t'(0), 0, 0, 1'b1));
      while (!(traffic_done() && model.idle())) begin
        @(negedge clk);
        if (model.add_running && model.now == model.add_taken_at + 1) begin
          cfg.enable = 1'b0;
          repeat (3) @(negedge clk);
          cfg.enable = 1'b1;
        end
      end
    end
    tb_check(model.updates == 0, "saturation: no update while the disable cut each add");
    read_key(0);
    frame_q.push_back(make_frame(k, 1'b0, profile_t'(0), 0, 0, 1'b1));
    drain();
    read_key(0);
    tb_check(model.hit_saturated > 0, "saturation: bins saturated at 0xFFFFFF");
  endtask

  // Windows 12 and 22, and a lowered window
  task automatic test_window();
    longint unsigned updates_before;
    adapt_cfg_t value = group_cfg(4);
    value.window = WindowW'(12);
    set_cfg(value);
    k_min = 1024;
    k_max = Rows * BeatW;
    key_spread = 1;
    seven_pct = 0;
    profile_pool = 16'h0001;
    send(10);
    drain();
    value.window = WindowW'(22);
    set_cfg(value);
    no_gaps();
    updates_before = model.updates;
    while (model.updates < updates_before + 2 && cycle < cycle_limit / 2) begin
      send(20);
      drain();
    end
    read_key(0);
    tb_check(line_total(model.key_lines[0]) >= (64'd1 << 20), "window: a key held 2^20 bits");
    value.window = WindowW'(13);
    set_cfg(value);
    send(2);
    drain();
    read_key(0);
  endtask

  task automatic test_decay();
    adapt_cfg_t value = group_cfg(4);
    value.window = WindowW'(12);
    for (int round = 0; round < 8; round++) begin
      value.decay_clear = round % 2;
      set_cfg(value);
      send_and_read(6);
    end
  endtask

  task automatic test_min_count();
    adapt_cfg_t value = group_cfg(4);
    int unsigned mins[6] = '{0, 1, 500, 3000, 20000, 20'hFFFFF};
    value.window = WindowW'(13);
    noise_pct = 60;
    foreach (mins[i]) begin
      value.min_count = MinCountW'(mins[i]);
      set_cfg(value);
      send(6);
      drain();
    end
    read_used_keys();
  endtask

  // Three and seven strobes, with three-strobe frames over rows that a
  // seven-strobe frame left behind
  task automatic test_strobes();
    adapt_cfg_t value = group_cfg(4);
    value.window = WindowW'(12);
    value.min_count = MinCountW'(0);
    set_cfg(value);
    noise_pct = 80;
    for (int i = 0; i < 40; i++) begin
      seven_pct = i % 2 ? 0 : 100;
      send(1);
    end
    drain();
    read_used_keys();
  endtask

  // The credit: held while four entries are taken and the frame is counted,
  // never for a frame that is not counted
  task automatic test_credit();
    adapt_cfg_t value = group_cfg(4);
    value.window = WindowW'(20);
    value.mask   = 16'h00FF;
    set_cfg(value);
    k_max = 2048;
    verdict_min = 3000;
    verdict_max = 6000;
    first_gap = 0;
    for (int round = 0; round < 3; round++) begin
      host_pct = round == 2 ? 50 : 100;
      profile_pool = round == 1 ? 16'hFFFF : 16'h00FF;
      send(24);
      drain();
    end
    set_enable(1'b0);
    send(8);
    drain();
    read_used_keys();
    tb_check(credit_held_full > 0, "credit: held with four entries taken");
    tb_check(uncounted_waits == 0, "credit: no frame that is not counted waited");
  endtask

  // Reset in mid-update and accesses in the first cycle after reset
  task automatic test_reset();
    logic [31:0] value_read;
    longint unsigned answers;
    adapt_cfg_t value = group_cfg(16);
    value.window = WindowW'(12);
    value.min_count = MinCountW'(0);
    for (int round = 0; round < 6; round++) begin
      set_cfg(value);
      wr_stall = 50;
      while (!model.upd_running) begin
        if (traffic_done()) send(1);
        @(negedge clk);
      end
      wait_cycles($urandom_range(40));
      $display("[%0d] reset in mid-update", cycle);
      u_reset.enter();
      reset_epoch++;
      wait_cycles(1 + $urandom_range(3));
      clear_taps();
      cfg = default_cfg();
      value.enable = 1'b1;

      // Release with an access in the first cycle out of reset
      reg_busy = 1'b1;
      @(negedge clk);
      answers = rsp_count;
      u_reset.release_now();
      reg_req_valid = 1'b1;
      reg_req.write = round % 3 == 1;
      reg_req.addr  = round % 2 ? BinDataReg : BinAddrReg;
      reg_req.wdata = 32'($urandom());
      if (reg_req.addr == BinDataReg) reg_req.write = 1'b0;
      @(negedge clk);
      reg_req_valid = 1'b0;
      while (rsp_count == answers || status.sweep_busy) @(negedge clk);
      reg_busy = 1'b0;
      wait_sweep();
      read_key(0);
    end
    value.window = WindowW'(12);
    set_cfg(value);
    send_and_read(10);
    reg_access(1'b0, BinAddrReg, '0, value_read);
  endtask

  // Stripe members' frames are never counted
  task automatic test_member();
    set_groups(4, 12);
    host_pct = 0;
    send(20);
    drain();
    tb_check(model.frames_added == 0 && dut_added == 0, "member: no member frame counted");
    host_pct = 50;
    send_and_read(30);
  endtask

  // Check the model's arithmetic against the examples of the specification
  function automatic void check_rule_examples();
    tb_check(lg(1) == 0 && lg(2) == 16 && lg(3) == 24 && lg(64'd1 << 24) == 384,
             "lg(1), lg(2), lg(3) and lg(2^24) as specified");
    tb_check(round_gain(-24, 16) == -1 && round_gain(-385, 1) == -2 && round_gain(128, 1) == 1,
             "rounding of -384, -385 and 128 as specified");
    tb_check(clip_value(16) == 15 && clip_value(-16) == -15, "clip to -15 and +15");
  endfunction

  // Bin reads waiting behind adds, updates and sweeps
  task automatic test_reg_wait();
    set_groups(8, 12);
    k_max = 4096;
    verdict_min = 8;
    verdict_max = 40;
    wr_stall = 70;
    fork
      send(60);
      begin
        logic [31:0] value_read;
        for (int i = 0; i < 300; i++) read_key($urandom_range(3));
        reg_access(1'b1, BinAddrReg, 32'h7FE, value_read);
        repeat (4) reg_access(1'b0, BinDataReg, '0, value_read);
        reg_access(1'b0, BinAddrReg, '0, value_read);
        tb_check(value_read == 32'd2, "reg_wait: the bin address wrapped from 2,047 to 0");
      end
      begin
        repeat (4) begin
          wait_cycles(3000);
          pulse_clear(1'b1);
        end
      end
    join
    drain();
    read_used_keys();
    tb_check(model.served_delay_max > 3, "reg_wait: a bin read waited for the bins");
    tb_check(model.hit_read_in_update > 0, "reg_wait: a bin read waited for an update");
  endtask

  // The allow bit is read at each set write: clear one while an update writes
  task automatic test_mask_live();
    set_groups(16, 12);
    wr_stall = 80;
    profile_pool = 16'h0001;
    for (int round = 0; round < 6; round++) begin
      send(2);
      while (!model.upd_running && !traffic_done()) @(negedge clk);
      wait_cycles(13 + $urandom_range(40));
      @(negedge clk);
      cfg.mask[8+round] = 1'b0;
      drain();
      cfg.mask = '1;
    end
    read_used_keys();
    tb_check(model.hit_mask_skip > 0, "mask_live: a set write was dropped by its allow bit");
  endtask

  // Adds, drops and updates of every kind, with the statistics checked in the
  // cycle that the specification gives
  task automatic test_stat_timing();
    set_groups(4, 12);
    k_min = 2048;
    k_max = 6000;
    converge_pct = 80;
    pass_pct = 80;
    wr_stall = 0;
    send(20);
    drain();
    pulse_clear(1'b1);
    wait_sweep();
    send(10);
    drain();
    tb_check(model.updates > 2 && model.frames_dropped > 2, "stat_timing: adds, drops and updates");
  endtask

  // Groups rewritten between the dispatch and the update, so some updates
  // find no profile in their key's group
  task automatic test_groups();
    adapt_cfg_t value;
    set_groups(4, 12);
    k_min = 4096;
    k_max = 6000;
    verdict_min = 200;
    verdict_max = 600;
    for (int round = 0; round < 8; round++) begin
      fork
        send(6);
        begin
          wait_cycles(300 + $urandom_range(400));
          value = cfg;
          for (int p = 0; p < NumProfiles; p++) begin
            value.group[p] = round % 2 ? media_group_t'($urandom()) : media_group_t'(3);
          end
          if (round % 2 == 0) value.group[15] = media_group_t'(2);
          set_cfg(value);
        end
      join
      drain();
      set_groups(4, 12);
    end
    read_used_keys();
  endtask

  // A clear or a disable in the cycle of a tap event or a few cycles after it
  task automatic test_collide();
    adapt_cfg_t value = group_cfg(4);
    tb_event_e events[4] = '{EventDispatch, EventResult, EventFirstBeat, EventVerdict};
    value.window = WindowW'(12);
    value.mask   = 16'h7FFF;
    set_cfg(value);
    k_min = 4096;
    k_max = 6000;
    converge_pct = 80;
    pass_pct = 85;
    verdict_min = 5;
    verdict_max = 300;
    aim_pct = 60;
    foreach (events[e]) begin
      for (int offset = 0; offset < (events[e] == EventVerdict ? 6 : 2); offset++) begin
        for (int kind = 0; kind < 2; kind++) begin
          aim_event   = events[e];
          aim_offset  = offset;
          aim_disable = kind;
          $display("[%0d] aim %s at %s + %0d", cycle, kind ? "disable" : "clear", events[e].name(),
                   offset);
          send(10);
          drain();
          wait_sweep();
        end
      end
    end
    aim_event = EventNone;
    read_used_keys();
    tb_check(aimed_hits > 100, $sformatf("collide: %0d clears and disables aimed", aimed_hits));
    tb_check(model.updates > 20, "collide: updates made between the aimed clears");
    tb_check(model.hit_flush_in_delay > 0, $sformatf(
             "collide: %0d flushes with a verdict of a held entry in the delay stages",
             model.hit_flush_in_delay));
  endtask

  initial begin
    if (!$value$plusargs("test=%s", test_name)) test_name = "basic";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("cycles=%d", cycle_limit)) cycle_limit = 3000000;
    trace = $test$plusargs("trace");
    show_passes = 1'b0;
    model = new(HOST_CTX);
    model.trace = trace;
    stat_exact = test_name == "stat_timing";
    $display("test %s, HOST_CTX %0d, MAX_Z %0d, seed %0d", test_name, HOST_CTX, MAX_Z, seed);
    check_rule_examples();

    cfg = default_cfg();
    clear = 1'b0;
    wr_ready = 1'b0;
    verd_valid = 1'b0;
    reg_req = '0;
    disp = '0;
    pay = '0;
    row = '0;
    row_data = '0;
    res_converged = 1'b0;
    verd = '0;
    reset_epoch = 0;
    last_grant = 0;
    frames_sent = 0;
    grants = 0;
    credit_wait_total = 0;
    credit_held_full = 0;
    uncounted_waits = 0;
    rsp_count = 0;
    unmatched_sent = 0;
    aim_at = 0;
    clear_set_at = 0;
    enable_back_at = 0;
    aimed_hits = 0;
    default_traffic();
    clear_taps();

    u_reset.power_on();
    apply_reset(4);
    wait_sweep();
    $display("[%0d] out of reset, sweep done", cycle);
    fork
      soft_driver();
    join_none

    case (test_name)
      "basic": test_basic();
      "random": test_random();
      "verdict_order": test_verdict_order();
      "unmatched": test_unmatched();
      "failed": test_dropped(1'b0);
      "not_converged": test_dropped(1'b1);
      "clear": test_flush(1'b1);
      "disable": test_flush(1'b0);
      "clip": test_clip();
      "saturation": test_saturation();
      "window": test_window();
      "decay": test_decay();
      "min_count": test_min_count();
      "strobes": test_strobes();
      "credit": test_credit();
      "reset": test_reset();
      "member": test_member();
      "reg_wait": test_reg_wait();
      "mask_live": test_mask_live();
      "collide": test_collide();
      "stat_timing": test_stat_timing();
      "groups": test_groups();
      "rule_values": test_rule_values();
      "verdict_gap": test_verdict_gap();
      default: tb_fail($sformatf("unknown test %s", test_name));
    endcase
    drain();
    tb_check(frames_sent > 0, "frames were sent");
    finish_test();
  end

  // Update rule worked by hand, and verdicts at their shortest distance

  typedef int unsigned review_counts_t[NumSoftIndex];
  typedef int review_values_t[NumSoftIndex];

  llr_write_t review_writes[$];
  longint unsigned review_last_beat[MaxCtx];
  longint unsigned review_verdicts[$];
  int unsigned review_gaps[$];
  adapt_line_t review_counts[MaxCtx];
  int unsigned review_adds;
  int unsigned review_foreign;

  // Record the set writes taken, each verdict's distance from the last
  // payload beat of its context, and whether every add carries the counts of
  // the frame whose verdict passed
  always @(posedge clk) begin
    if (rst_n === 1'b1) begin
      if (wr_valid && wr_ready) review_writes.push_back(wr);
      if (pay_valid && pay.last) begin
        review_last_beat[pay.ctx] = cycle;
        review_counts[pay.ctx] = pay_counts;
      end
      if (u_dut.u_queue.add_valid_o && u_dut.u_queue.add_ready_i) begin
        automatic ctx_t ctx = u_dut.u_queue.tag_q[u_dut.u_queue.add_entry].ctx;
        automatic frame_counts_t counts = u_dut.u_queue.add_counts_o;
        review_adds++;
        for (int i = 0; i < NumSoftIndex; i++) begin
          if (64'(counts.bits[i]) != review_counts[ctx].bits[i] ||
              64'(counts.ones[i]) != review_counts[ctx].ones[i]) begin
            review_foreign++;
            tb_fail($sformatf(
                    "add of context %0d carries counts %0d/%0d of index %0d, expected %0d/%0d",
                    ctx, counts.bits[i], counts.ones[i], i, review_counts[ctx].bits[i],
                    review_counts[ctx].ones[i]));
            break;
          end
        end
      end
      if (verd_valid) begin
        review_verdicts.push_back(cycle);
        if (review_last_beat[verd.tag.ctx] != 0) begin
          review_gaps.push_back(32'(cycle - review_last_beat[verd.tag.ctx]));
          review_last_beat[verd.tag.ctx] = 0;
        end
      end
    end
  end

  // A converged, passing host frame whose payload holds exactly bits[i] bits
  // of soft index i, the first ones[i] of them decoded as 1, in random places
  function automatic tb_frame review_frame(profile_t profile, int unsigned page_type,
                                           int unsigned bucket, bit seven, review_counts_t bits,
                                           review_counts_t ones);
    tb_frame f;
    int unsigned k = 0;
    int unsigned order[$];
    bit decoded[$];

    foreach (bits[i]) begin
      k += bits[i];
      for (int unsigned c = 0; c < bits[i]; c++) begin
        order.push_back(i);
        decoded.push_back(c < ones[i]);
      end
    end
    f = make_frame(k, seven, profile, page_type, bucket, 1'b1);
    f.converged = 1'b1;
    f.pass = 1'b1;
    f.counts = empty_line();

    // Shuffle the bits over the payload
    for (int unsigned n = k - 1; n > 0; n--) begin
      int unsigned m = $urandom_range(n);
      int unsigned index = order[n];
      bit one = decoded[n];
      order[n]   = order[m];
      decoded[n] = decoded[m];
      order[m]   = index;
      decoded[m] = one;
    end

    for (int unsigned n = 0; n < k; n++) begin
      int unsigned b = n / BeatW;
      int unsigned j = n % BeatW;
      for (int p = 0; p < 3; p++) f.rows[p*f.beats+b][j] = p < 2 || seven ? order[n][p] : 1'b0;
      f.pay_rows[b][j] = decoded[n];
      f.counts.bits[order[n]]++;
      if (decoded[n]) f.counts.ones[order[n]]++;
    end
    return f;
  endfunction

  // Read one key's sixteen counts and compare them with the expected line
  task automatic review_read_key(string name, int unsigned key, review_counts_t bits,
                                 review_counts_t ones);
    logic [31:0] value;
    reg_access(1'b1, BinAddrReg, 32'(16 * key), value);
    for (int i = 0; i < 16; i++) begin
      longint unsigned want = i % 2 ? ones[i/2] : bits[i/2];
      reg_access(1'b0, BinDataReg, '0, value);
      tb_check(value == 32'(want), $sformatf(
               "%s: key %0d count %0d reads %0d, expected %0d", name, key, i, value, want));
    end
  endtask

  // Send one frame and check every set write of the update it must start
  task automatic review_case(string name, adapt_cfg_t value, profile_t profile,
                             int unsigned page_type, int unsigned bucket, bit seven,
                             review_counts_t bits, review_counts_t ones, review_values_t want,
                             logic [NumSoftIndex-1:0] want_mask);
    int unsigned members[$];
    media_group_t group = value.group[profile];

    set_cfg(value);
    for (int p = 0; p < NumProfiles; p++) if (value.group[p] == group) members.push_back(p);
    review_writes.delete();
    $display("[%0d] review case %s", cycle, name);
    frame_q.push_back(review_frame(profile, page_type, bucket, seven, bits, ones));
    drain();

    tb_check(review_writes.size() == members.size(), $sformatf(
             "%s: %0d set writes, expected %0d", name, review_writes.size(), members.size()));
    foreach (review_writes[w]) begin
      llr_write_t taken = review_writes[w];
      string text = model.write_text(taken);
      bit right_key;
      if (w >= members.size()) break;
      right_key = 32'(taken.key.profile) == members[w] && 32'(taken.key.page_type) == page_type &&
          32'(taken.key.bucket) == bucket && taken.key.seven == seven;
      tb_check(right_key, $sformatf(
               "%s: set write %0d to %s, expected profile %0d", name, w, text, members[w]));
      tb_check(taken.mask == want_mask, $sformatf(
               "%s: set write mask %b, expected %b", name, taken.mask, want_mask));
      foreach (want[i]) begin
        if (!want_mask[i]) continue;
        tb_check(int'(taken.set[i]) == want[i], $sformatf(
                 "%s: value of index %0d is %0d, expected %0d", name, i, int'(taken.set[i]), want[i]
                 ));
      end
    end
  endtask

  // The update rule on hand-worked keys: rounding of halves, both clip limits,
  // gain 0 and 255, a minimum that keeps some indices, a soft index with no
  // bits, three strobes, payloads of one class only, and both decay modes
  task automatic test_rule_values();
    adapt_cfg_t value = group_cfg(4);
    review_counts_t bits_a = '{1500, 700, 300, 0, 200, 400, 96, 900};
    review_counts_t ones_a = '{3, 40, 90, 0, 150, 380, 96, 899};
    review_counts_t half_bits_a = '{750, 350, 150, 0, 100, 200, 48, 450};
    review_counts_t half_ones_a = '{1, 20, 45, 0, 75, 190, 48, 449};
    review_counts_t none = '{0, 0, 0, 0, 0, 0, 0, 0};
    review_counts_t bits_d = '{2000, 1000, 600, 496, 0, 0, 0, 0};
    review_counts_t ones_d = '{1, 30, 500, 495, 0, 0, 0, 0};
    review_counts_t bits_e = '{424, 592, 544, 368, 304, 120, 1208, 536};
    review_counts_t ones_e = '{211, 210, 245, 180, 141, 53, 621, 227};
    review_counts_t bits_f = '{1000, 1000, 1000, 96, 500, 500, 0, 0};

    value.window = WindowW'(12);
    value.min_count = MinCountW'(0);
    value.gain = GainW'(8'h10);
    wr_stall = 0;
    verdict_shuffle = 1'b0;

    // Gain 1.0, every index written, counts halved
    review_case("gain 1.0", value, profile_t'(1), 2, 1, 1'b1, bits_a, ones_a,
                '{8, 3, 1, -1, -2, -5, -7, -9}, 8'hFF);
    review_read_key("halved", 19, half_bits_a, half_ones_a);

    // Gain 255 on the halved key plus one more frame, minimum 350, counts cleared
    value.gain = GainW'(8'hFF);
    value.min_count = MinCountW'(350);
    value.decay_clear = 1'b1;
    review_case("gain 255", value, profile_t'(2), 2, 1, 1'b1, bits_a, ones_a,
                '{15, 15, 9, -9, -15, -15, -15, -15}, 8'hA7);
    review_read_key("cleared", 19, none, none);

    // Gain 0 writes zeros
    value.gain = GainW'(0);
    value.min_count = MinCountW'(0);
    value.decay_clear = 1'b0;
    review_case("gain 0", value, profile_t'(0), 2, 1, 1'b1, bits_a, ones_a,
                '{0, 0, 0, 0, 0, 0, 0, 0}, 8'hFF);

    // Three strobes never write indices 4 to 7
    value.gain = GainW'(8'h30);
    value.min_count = MinCountW'(1);
    review_case("three strobes", value, profile_t'(5), 0, 3, 1'b0, bits_d, ones_d,
                '{15, 11, -11, -15, 0, 0, 0, 0}, 8'h0F);

    // Gain 8.0 puts d_i x G on halves, which round up
    value.gain = GainW'(8'h80);
    value.min_count = MinCountW'(0);
    review_case("halves", value, profile_t'(9), 1, 2, 1'b1, bits_e, ones_e,
                '{-2, 5, 0, -1, 0, 1, -2, 2}, 8'hFF);

    // Payloads of one class only: every value leans to the other class
    value.gain = GainW'(8'h10);
    review_case("all zeros", value, profile_t'(13), 3, 0, 1'b1, bits_f, none,
                '{-2, -2, -2, -5, -3, -3, -12, -12}, 8'hFF);
    review_case("all ones", value, profile_t'(14), 3, 1, 1'b1, bits_f, bits_f,
                '{2, 2, 2, 6, 3, 3, 12, 12}, 8'hFF);
    read_used_keys();
  endtask

  // Verdicts four cycles after the last payload beat, the shortest distance
  // at the top level, then four verdicts in consecutive cycles with the queue
  // full and a counted frame waiting for the credit
  task automatic test_verdict_gap();
    adapt_cfg_t  value = group_cfg(4);
    int unsigned shortest = 0;
    int unsigned at_shortest = 0;
    int unsigned run = 1;
    int unsigned longest_run = 1;
    int unsigned start;

    value.window = WindowW'(12);
    set_cfg(value);
    k_min = 1024;
    k_max = 4096;
    frame_gap = 0;
    first_gap = 0;
    beat_gap = 0;
    verdict_gap = 0;
    verdict_shuffle = 1'b0;
    verdict_min = 1;
    verdict_max = 1;
    review_gaps.delete();
    review_adds = 0;
    review_foreign = 0;
    send(30);
    drain();
    foreach (review_gaps[i]) begin
      if (i == 0 || review_gaps[i] < shortest) shortest = review_gaps[i];
      if (review_gaps[i] == 2) at_shortest++;
    end
    $display("verdict_gap: %0d verdicts, shortest distance %0d cycles, %0d at 2, %0d adds checked",
             review_gaps.size(), shortest, at_shortest, review_adds);
    tb_check(shortest == 2 && at_shortest >= 20 && model.hit_verdict_margin >= 20, $sformatf(
             "verdict_gap: shortest distance %0d cycles, %0d verdicts at 2", shortest, at_shortest));
    tb_check(review_adds >= 15 && review_foreign == 0, $sformatf(
             "verdict_gap: %0d adds with their own frame's counts", review_adds - review_foreign));

    // Hold the verdicts until four entries are held and a fifth frame waits
    verdict_min  = 8;
    verdict_max  = 8;
    verdict_hold = 1'b1;
    review_verdicts.delete();
    start = 0;
    send(5);
    while (!(model.held_entries() == AdaptQueueDepth && credit_window) && cycle < cycle_limit / 2)
      @(negedge clk);
    tb_check(model.held_entries() == AdaptQueueDepth && credit_window,
             "verdict_gap: four entries held and a frame waiting for the credit");
    verdict_hold = 1'b0;
    drain();
    foreach (review_verdicts[i]) begin
      if (i > 0 && review_verdicts[i] == review_verdicts[i-1] + 1) run++;
      else run = 1;
      if (run > longest_run) longest_run = run;
    end
    tb_check(longest_run >= AdaptQueueDepth, $sformatf(
             "verdict_gap: %0d verdicts in consecutive cycles", longest_run));
    read_used_keys();
  endtask

endmodule
