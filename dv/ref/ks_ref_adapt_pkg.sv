// LLR adaptation reference model

package ks_ref_adapt_pkg;
  import ks_pkg::*;

  localparam int unsigned NumKeys = 1 << AdaptKeyW;
  localparam longint unsigned BinTop = (64'd1 << BinW) - 1;
  localparam int ValueLimit = 15;

  // Register addresses that the unit answers itself
  localparam logic [ApbAddrW-1:0] BinAddrReg = AddrAdaptBinAddr;
  localparam logic [ApbAddrW-1:0] BinDataReg = AddrAdaptBinData;

  // Cycles counted from the add taken in cycle a and the update start u
  localparam longint unsigned AddWriteLag = 2;
  localparam longint unsigned AddCompareLag = 3;
  localparam longint unsigned UpdateOfferLag = 13;
  localparam longint unsigned UpdateEmptyDoneLag = 12;
  localparam longint unsigned RegAnswerLag = 2;

  // The model applies a verdict two cycles after its handshake, the cycle
  // before ks_adapt_queue matches it. A verdict may come two cycles after its
  // frame's last payload beat at the earliest.
  localparam longint unsigned VerdictLag = 2;
  localparam longint unsigned VerdictMargin = 2;
  localparam longint unsigned SweepLines = NumKeys;

  // Counts of one frame or one key
  typedef struct {
    longint unsigned bits[NumSoftIndex];
    longint unsigned ones[NumSoftIndex];
  } adapt_line_t;

  // Window of an update's set writes, for the either-set rule
  typedef struct {
    llr_key_t key;
    longint unsigned first;
    longint unsigned last;
  } adapt_window_t;

  // Outcome of a verdict at the queue
  typedef enum int {
    VerdictIgnored = 0,
    VerdictFreed   = 1,
    VerdictDropped = 2,
    VerdictQueued  = 3
  } adapt_verdict_e;

  // Taps of one cycle, as the unit sees them
  typedef struct {
    adapt_cfg_t cfg;
    bit clear;
    bit disp_valid;
    adapt_disp_t disp;
    bit res_valid;
    bit res_converged;
    bit pay_first;
    bit pay_last;
    adapt_line_t pay_counts;
    bit verd_valid;
    adapt_verdict_t verd;
    bit wr_taken;
    llr_write_t wr;
    bit reg_valid;
    reg_req_t reg_req;
  } adapt_taps_t;

  // Arithmetic of the update rule

  function automatic int lg(longint unsigned x);
    int e = 0;
    longint unsigned f;
    if (x == 0) $fatal(1, "ks_ref_adapt: lg(0) is not defined");
    for (int i = 0; i < 64; i++) if (x[i]) e = i;
    f = e >= 4 ? (x >> (e - 4)) & 15 : (x << (4 - e)) & 15;
    return 16 * e + int'(f);
  endfunction

  function automatic int round_gain(int d, int unsigned gain);
    int p = d * int'(gain);
    return (p + 128) >>> 8;
  endfunction

  function automatic int clip_value(int r);
    if (r > ValueLimit) return ValueLimit;
    if (r < -ValueLimit) return -ValueLimit;
    return r;
  endfunction

  function automatic int channel_value(longint unsigned n0, longint unsigned n1,
                                       longint unsigned n0_sum, longint unsigned n1_sum,
                                       int unsigned gain);
    int d = lg(n0 + 1) - lg(n1 + 1) - lg(n0_sum + 1) + lg(n1_sum + 1);
    return clip_value(round_gain(d, gain));
  endfunction

  // Compute the values and entry mask of an update of one line
  function automatic void update_values(adapt_line_t line, bit seven, int unsigned gain,
                                        longint unsigned min_count, output llr_set_t values,
                                        output logic [NumSoftIndex-1:0] mask);
    longint unsigned n0_sum = 0;
    longint unsigned n1_sum = 0;
    for (int i = 0; i < NumSoftIndex; i++) begin
      n0_sum += line.bits[i] - line.ones[i];
      n1_sum += line.ones[i];
    end
    values = '0;
    mask   = '0;
    for (int i = 0; i < NumSoftIndex; i++) begin
      values[i] =
          llr_t'(channel_value(line.bits[i] - line.ones[i], line.ones[i], n0_sum, n1_sum, gain));
      mask[i] = line.bits[i] >= min_count && (seven || i < NumSoftIndex / 2);
    end
  endfunction

  // Lines of counts

  function automatic adapt_line_t empty_line();
    adapt_line_t line;
    foreach (line.bits[i]) begin
      line.bits[i] = 0;
      line.ones[i] = 0;
    end
    return line;
  endfunction

  function automatic longint unsigned saturate(longint unsigned value);
    return value > BinTop ? BinTop : value;
  endfunction

  function automatic adapt_line_t add_line(adapt_line_t line, adapt_line_t frame);
    foreach (line.bits[i]) begin
      line.bits[i] = saturate(line.bits[i] + frame.bits[i]);
      line.ones[i] = saturate(line.ones[i] + frame.ones[i]);
    end
    return line;
  endfunction

  function automatic adapt_line_t decay_line(adapt_line_t line, bit clear);
    foreach (line.bits[i]) begin
      line.bits[i] = clear ? 0 : line.bits[i] >> 1;
      line.ones[i] = clear ? 0 : line.ones[i] >> 1;
    end
    return line;
  endfunction

  function automatic longint unsigned line_total(adapt_line_t line);
    longint unsigned total = 0;
    foreach (line.bits[i]) total += line.bits[i];
    return total;
  endfunction

  function automatic bit same_line(adapt_line_t a, adapt_line_t b);
    foreach (a.bits[i]) if (a.bits[i] != b.bits[i] || a.ones[i] != b.ones[i]) return 1'b0;
    return 1'b1;
  endfunction

  function automatic string line_text(adapt_line_t line);
    string text = "";
    foreach (line.bits[i]) text = {text, $sformatf(" %0d/%0d", line.ones[i], line.bits[i])};
    return text;
  endfunction

  // Count a frame: index[n] is the soft index of payload bit n and decoded[n]
  // its decoded value, for n below K
  function automatic adapt_line_t frame_counts(byte unsigned index[], bit decoded[],
                                               int unsigned k);
    adapt_line_t counts = empty_line();
    for (int unsigned n = 0; n < k; n++) begin
      counts.bits[index[n]]++;
      if (decoded[n]) counts.ones[index[n]]++;
    end
    return counts;
  endfunction

  // Keys

  function automatic adapt_key_t key_of(media_group_t group, logic [PageTypeW-1:0] page_type,
                                        logic [BucketW-1:0] bucket, bit seven);
    adapt_key_t key;
    key.group = group;
    key.page_type = page_type;
    key.bucket = bucket;
    key.seven = seven;
    return key;
  endfunction

  function automatic llr_key_t llr_key_of(profile_t profile, adapt_key_t key);
    llr_key_t llr_key;
    llr_key.profile = profile;
    llr_key.page_type = key.page_type;
    llr_key.bucket = key.bucket;
    llr_key.seven = key.seven;
    return llr_key;
  endfunction

  // Either-set rule: versions[j] is update j of one LLR key, in the order they
  // were written, with its window [first, last]. A frame whose set fetch lies
  // in [fetch_first, fetch_last] may have used the set before the last update
  // that surely landed before it (-1 for the set before versions[0]) or after
  // any later update whose window starts by fetch_last.
  function automatic void usable_versions(adapt_window_t versions[$], longint unsigned fetch_first,
                                          longint unsigned fetch_last, ref int usable[$]);
    int settled = -1;
    usable.delete();
    foreach (versions[j]) if (versions[j].last < fetch_first) settled = j;
    usable.push_back(settled);
    foreach (versions[j]) if (j > settled && versions[j].first <= fetch_last) usable.push_back(j);
  endfunction

  // The window of an update at the ports: the write response that completes
  // frame T's payload in b_t and its job's completion in c_t
  function automatic adapt_window_t update_window(llr_key_t key, longint unsigned b_t,
                                                  longint unsigned c_t);
    adapt_window_t window;
    window.key   = key;
    window.first = b_t;
    window.last  = c_t + 800;
    return window;
  endfunction

  // Queue entry of a counted frame
  typedef struct {
    bit valid;
    ctx_t ctx;
    adapt_key_t key;
    bit dropped;
    bit counts_done;
    longint unsigned last_at;
    bit passed;
    adapt_line_t counts;
  } adapt_entry_t;

  // Set write an update owes to one profile
  typedef struct {
    llr_write_t wr;
    adapt_key_t key;
  } adapt_owed_t;

  class ks_ref_adapt;
    int unsigned host_ctx;

    // Bins and the LLR sets as the profile unit holds them
    adapt_line_t key_lines[NumKeys];
    llr_set_t llr[NumProfiles][1 << (PageTypeW + BucketW + 1)];

    // Frame in the soft decoder
    bit cur_active;
    bit cur_counted;
    bit cur_has_entry;
    ctx_t cur_ctx;
    adapt_key_t cur_key;
    int cur_entry;

    // Queue of frames awaiting their verdicts, and passed frames in verdict order
    adapt_entry_t entries[AdaptQueueDepth];
    int add_order[$];
    longint unsigned add_offered[$];

    // Verdicts taken at the taps and not yet applied
    adapt_verdict_t verd_wait[$];
    longint unsigned verd_due[$];

    // Statistics
    longint unsigned frames_added;
    longint unsigned frames_dropped;
    longint unsigned updates;
    longint unsigned unmatched;
    adapt_key_t last_key;

    // Bins engine
    longint unsigned now;
    bit last_enable;
    bit sweep;
    bit clear_waits;
    longint unsigned sweep_end;
    longint unsigned busy_until;
    bit add_running;
    longint unsigned add_taken_at;
    int add_entry;
    adapt_key_t add_key;
    bit upd_running;
    longint unsigned upd_start;
    adapt_key_t upd_key;
    adapt_owed_t owed[$];
    bit offer_valid;
    longint unsigned offer_from;
    bit decay_due;
    longint unsigned decay_at;
    longint unsigned upd_done_at;
    bit read_waits;
    longint unsigned read_since;
    bit rsp_due;
    longint unsigned rsp_at;
    reg_rsp_t rsp_value;
    bit rsp_read;
    logic [10:0] bin_addr;
    int unsigned served_reads;
    longint unsigned served_delay_max;

    // Expected outputs of the current cycle
    bit exp_added;
    bit exp_update;
    // Statistics events leave the unit from flops, one cycle after the event
    bit exp_stat_added;
    bit exp_stat_update;
    bit exp_rsp_valid;
    reg_rsp_t exp_rsp;
    bit exp_offer;
    llr_write_t exp_wr;
    bit exp_update_busy;
    bit exp_decay_cycle;
    bit exp_sweep;
    bit exp_rsp_read;
    bit exp_credit;
    int unsigned exp_queued;
    adapt_key_t exp_last_key;
    int unsigned dropped_now;

    // Events seen, for the tests' reach checks
    longint unsigned hit_unmatched;
    longint unsigned hit_dropped_verdict;
    longint unsigned hit_flush_in_delay;
    longint unsigned hit_verdict_margin;
    longint unsigned hit_clip_high;
    longint unsigned hit_clip_low;
    longint unsigned hit_saturated;
    longint unsigned hit_mask_skip;
    longint unsigned hit_read_wait;
    longint unsigned hit_read_in_update;
    string problems[$];
    bit trace;

    function new(int unsigned host_ctx);
      this.host_ctx = host_ctx;
      trace = 1'b0;
      now = 0;
      hit_unmatched = 0;
      hit_dropped_verdict = 0;
      hit_flush_in_delay = 0;
      hit_verdict_margin = 0;
      hit_clip_high = 0;
      hit_clip_low = 0;
      hit_saturated = 0;
      hit_mask_skip = 0;
      hit_read_wait = 0;
      hit_read_in_update = 0;
      served_reads = 0;
      served_delay_max = 0;
      reset();
    endfunction

    // Reset, applied in every cycle of the reset. The sweep then runs from the
    // first cycle out of reset, which is the next call of cycle().
    function void reset();
      foreach (key_lines[k]) key_lines[k] = empty_line();
      foreach (llr[p, k]) llr[p][k] = '0;
      foreach (entries[i]) entries[i].valid = 1'b0;
      add_order.delete();
      add_offered.delete();
      verd_wait.delete();
      verd_due.delete();
      cur_active = 1'b0;
      cur_counted = 1'b0;
      cur_has_entry = 1'b0;
      frames_added = 0;
      frames_dropped = 0;
      updates = 0;
      unmatched = 0;
      last_key = '0;
      last_enable = 1'b0;
      sweep = 1'b1;
      clear_waits = 1'b0;
      sweep_end = now + 1 + SweepLines;
      busy_until = now + SweepLines;
      add_running = 1'b0;
      upd_running = 1'b0;
      owed.delete();
      offer_valid = 1'b0;
      decay_due = 1'b0;
      read_waits = 1'b0;
      rsp_due = 1'b0;
      bin_addr = '0;
      dropped_now = 0;
      exp_added = 1'b0;
      exp_update = 1'b0;
    endfunction

    // Reset, for one cycle of the reset
    function void reset_cycle();
      reset();
      now++;
    endfunction

    function void note(string what);
      problems.push_back($sformatf("[%0d] %s", now, what));
    endfunction

    // Frame events. Each returns what the rules make of it; the cycle engine
    // calls them, and a model of the whole block can call them alone.

    // A dispatch; blocked is set while the unit sweeps or flushes in its cycle
    function bit dispatch(adapt_disp_t disp, adapt_cfg_t cfg_now, bit blocked);
      cur_active = 1'b1;
      cur_has_entry = 1'b0;
      cur_ctx = disp.tag.ctx;
      cur_counted = 32'(disp.tag.ctx) < host_ctx && cfg_now.enable &&
          cfg_now.mask[disp.profile] && !blocked;
      cur_key = key_of(cfg_now.group[disp.profile], disp.page_type, disp.bucket, disp.seven);
      return cur_counted;
    endfunction

    // A result; a counted frame that did not converge is dropped
    function void result(bit converged);
      if (!converged && cur_counted && !cur_has_entry) begin
        cur_counted = 1'b0;
        drop(1);
      end
      if (!converged) cur_active = 1'b0;
    endfunction

    function int free_entry();
      foreach (entries[i]) if (!entries[i].valid) return i;
      return -1;
    endfunction

    function int held_entries();
      int held = 0;
      foreach (entries[i]) held += entries[i].valid;
      return held;
    endfunction

    // Whether the decoder may start the current frame's payload
    function bit credit();
      return !(cur_active && cur_counted && !cur_has_entry) || free_entry() >= 0;
    endfunction

    // The first payload beat: a frame still counted takes an entry
    function void payload_first();
      int index;
      if (!cur_active || !cur_counted || cur_has_entry) return;
      index = free_entry();
      if (index < 0) begin
        note($sformatf("context %0d started its payload with no queue entry free", cur_ctx));
        return;
      end
      entries[index] = '{
          valid: 1'b1,
          ctx: cur_ctx,
          key: cur_key,
          dropped: 1'b0,
          counts_done: 1'b0,
          last_at: 0,
          passed: 1'b0,
          counts: empty_line()
      };
      cur_has_entry = 1'b1;
      cur_entry = index;
    endfunction

    // The last payload beat, with the frame's counts
    function void payload_last(adapt_line_t counts);
      if (cur_active && cur_has_entry) begin
        entries[cur_entry].counts = counts;
        entries[cur_entry].counts_done = 1'b1;
        entries[cur_entry].last_at = now;
      end
      cur_active = 1'b0;
      cur_has_entry = 1'b0;
    endfunction

    function void drop(int unsigned count);
      frames_dropped += count;
      dropped_now += count;
    endfunction

    // A clear or a disable: every frame not yet added is dropped
    function void flush();
      int unsigned count = 0;
      foreach (verd_wait[j])
      foreach (entries[i])
      if (entries[i].valid && !entries[i].passed && entries[i].ctx == verd_wait[j].tag.ctx)
        hit_flush_in_delay++;
      foreach (entries[i]) begin
        if (!entries[i].valid || entries[i].dropped) continue;
        count++;
        entries[i].dropped = 1'b1;
        if (entries[i].passed) entries[i].valid = 1'b0;
      end
      add_order.delete();
      add_offered.delete();
      if (cur_active && cur_counted && !cur_has_entry) begin
        cur_counted = 1'b0;
        count++;
      end
      drop(count);
    endfunction

    // A verdict at the taps: check its distance from its frame's last payload
    // beat, and hold it until the cycle before the queue matches it
    function void take_verdict(adapt_verdict_t verd);
      foreach (entries[i]) begin
        if (!entries[i].valid || entries[i].ctx != verd.tag.ctx || entries[i].passed) continue;
        if (!entries[i].counts_done || now < entries[i].last_at + VerdictMargin) begin
          note($sformatf("verdict of context %0d less than %0d cycles after its last payload beat",
                         verd.tag.ctx, VerdictMargin));
        end else if (now == entries[i].last_at + VerdictMargin) begin
          hit_verdict_margin++;
        end
      end
      verd_wait.push_back(verd);
      verd_due.push_back(now + VerdictLag);
    endfunction

    // A verdict, paired by context
    function adapt_verdict_e verdict(adapt_verdict_t verd);
      foreach (entries[i]) begin
        if (!entries[i].valid || entries[i].ctx != verd.tag.ctx || entries[i].passed) continue;
        if (!entries[i].counts_done)
          note($sformatf("verdict of context %0d before its counts", verd.tag.ctx));
        if (entries[i].dropped) begin
          entries[i].valid = 1'b0;
          hit_dropped_verdict++;
          return VerdictFreed;
        end
        if (!verd.pass) begin
          entries[i].valid = 1'b0;
          drop(1);
          return VerdictDropped;
        end
        entries[i].passed = 1'b1;
        add_order.push_back(i);
        add_offered.push_back(now + 1);
        return VerdictQueued;
      end
      unmatched++;
      hit_unmatched++;
      return VerdictIgnored;
    endfunction

    // Add a frame to its key's bins; returns the new total
    function longint unsigned add(adapt_key_t key, adapt_line_t counts);
      adapt_line_t old_line = key_lines[key];
      key_lines[key] = add_line(key_lines[key], counts);
      foreach (counts.bits[i]) begin
        if (old_line.bits[i] + counts.bits[i] > BinTop || old_line.ones[i] + counts.ones[i] > BinTop)
          hit_saturated++;
      end
      frames_added++;
      return line_total(key_lines[key]);
    endfunction

    // Start an update: the writes owed to each profile of the key's group
    function void start_update(adapt_key_t key, adapt_cfg_t cfg_now);
      llr_set_t values;
      logic [NumSoftIndex-1:0] mask;
      update_values(key_lines[key], key.seven, cfg_now.gain, cfg_now.min_count, values, mask);
      foreach (values[i]) begin
        if (mask[i] && values[i] == llr_t'(ValueLimit)) hit_clip_high++;
        if (mask[i] && values[i] == llr_t'(-ValueLimit)) hit_clip_low++;
      end
      owed.delete();
      for (int p = 0; p < NumProfiles; p++) begin
        adapt_owed_t item;
        if (cfg_now.group[p] != key.group) continue;
        item.key = key;
        item.wr.key = llr_key_of(profile_t'(p), key);
        item.wr.set = values;
        item.wr.mask = mask;
        owed.push_back(item);
      end
      updates++;
      last_key = key;
    endfunction

    // A set write taken by the profile unit, which drops it while the
    // profile's allow bit is clear in that cycle
    function bit apply_write(llr_write_t wr, logic [NumProfiles-1:0] allow);
      if (!allow[wr.key.profile]) begin
        hit_mask_skip++;
        return 1'b0;
      end
      foreach (wr.set[i])
      if (wr.mask[i])
        llr[wr.key.profile][{wr.key.page_type, wr.key.bucket, wr.key.seven}][i] = wr.set[i];
      return 1'b1;
    endfunction

    function llr_set_t llr_set(llr_key_t key);
      return llr[key.profile][{key.page_type, key.bucket, key.seven}];
    endfunction

    // Count at a bin address {key, soft index, count}
    function longint unsigned bin_value(logic [10:0] addr);
      adapt_line_t line = key_lines[addr[10:4]];
      return addr[0] ? line.ones[addr[3:1]] : line.bits[addr[3:1]];
    endfunction

    function bit bins_free(longint unsigned at);
      return at > busy_until && !sweep;
    endfunction

    function bit update_busy();
      return upd_running;
    endfunction

    // Step the unit through one cycle. Expected outputs of the cycle are set
    // first, from what earlier cycles scheduled, then the taps of the cycle
    // are applied.
    function void cycle(adapt_taps_t taps);
      bit flush_now;
      bit pulse;
      bit free_now;
      longint unsigned busy_before;
      exp_stat_added = exp_added;
      exp_stat_update = exp_update;
      exp_added = 1'b0;
      exp_update = 1'b0;
      exp_rsp_valid = 1'b0;
      exp_rsp = '0;
      exp_rsp_read = 1'b0;
      exp_credit = credit();
      exp_queued = held_entries();
      exp_last_key = last_key;
      dropped_now = 0;

      // Finish the sweep
      if (sweep && !clear_waits && now >= sweep_end) sweep = 1'b0;
      exp_sweep = sweep;

      // Add write and compare
      if (add_running && now == add_taken_at + AddWriteLag) begin
        exp_added = 1'b1;
        frames_added++;
        if (trace)
          $display(
              "[%0d] model: add of key %0d, line%s", now, add_key, line_text(key_lines[add_key])
          );
      end
      if (add_running && now == add_taken_at + AddCompareLag) begin
        add_running = 1'b0;
        if (taps.cfg.enable && !clear_waits && !(taps.clear && !sweep) && line_total(
                key_lines[add_key]
            ) >= (64'd1 << taps.cfg.window)) begin
          exp_update = 1'b1;
          upd_running = 1'b1;
          upd_start = now;
          upd_key = add_key;
          start_update(add_key, taps.cfg);
          if (owed.size() > 0) begin
            offer_valid = 1'b1;
            offer_from  = now + UpdateOfferLag;
            busy_until  = 64'hFFFF_FFFF_FFFF_FFFF;
          end else begin
            upd_done_at = now + UpdateEmptyDoneLag;
            decay_due = 1'b1;
            decay_at = upd_done_at + 1;
            busy_until = decay_at;
          end
          if (trace)
            $display("[%0d] model: update of key %0d to %0d profiles", now, add_key, owed.size());
        end
      end

      // Set write offer and decay
      exp_offer = offer_valid && now >= offer_from && owed.size() > 0;
      if (exp_offer) exp_wr = owed[0].wr;
      exp_decay_cycle = decay_due && now == decay_at;
      exp_update_busy = upd_running && now > upd_start && !exp_decay_cycle;
      if (decay_due && now == decay_at) begin
        key_lines[upd_key] = decay_line(key_lines[upd_key], taps.cfg.decay_clear);
        decay_due = 1'b0;
        upd_running = 1'b0;
      end

      // Register answer due now
      if (rsp_due && now == rsp_at) begin
        exp_rsp_valid = 1'b1;
        exp_rsp = rsp_value;
        exp_rsp_read = rsp_read;
        rsp_due = 1'b0;
      end

      // The pulse cycle still serves a read or an add when the bins are free,
      // and the sweep starts in the next cycle whatever that cycle served
      free_now = bins_free(now);
      busy_before = busy_until;

      // Clear and disable
      pulse = taps.clear && !sweep;
      flush_now = pulse || (last_enable && !taps.cfg.enable);
      last_enable = taps.cfg.enable;
      if (flush_now) flush();
      if (pulse) begin
        sweep = 1'b1;
        clear_waits = 1'b1;
      end

      // Frame taps
      if (taps.verd_valid) take_verdict(taps.verd);
      while (verd_due.size() > 0 && verd_due[0] <= now) begin
        void'(verdict(verd_wait.pop_front()));
        void'(verd_due.pop_front());
      end
      if (taps.disp_valid) void'(dispatch(taps.disp, taps.cfg, sweep || flush_now));
      if (taps.res_valid) result(taps.res_converged);
      if (taps.pay_first) payload_first();
      if (taps.pay_last) payload_last(taps.pay_counts);

      // Set write taken
      if (taps.wr_taken) begin
        if (!exp_offer) note("set write taken while none was due");
        else if (taps.wr.key != exp_wr.key || taps.wr.mask != exp_wr.mask || !same_values(
                taps.wr, exp_wr
            )) begin
          note($sformatf("set write %s, expected %s", write_text(taps.wr), write_text(exp_wr)));
        end
        if (exp_offer) begin
          void'(apply_write(exp_wr, taps.cfg.mask));
          void'(owed.pop_front());
          offer_from = now + 1;
          if (owed.size() == 0) begin
            offer_valid = 1'b0;
            upd_done_at = now;
            decay_due = 1'b1;
            decay_at = now + 1;
            busy_until = decay_at;
          end
        end
      end

      // Register requests
      if (taps.reg_valid) begin
        if (taps.reg_req.addr == BinDataReg && !taps.reg_req.write) begin
          read_waits = 1'b1;
          read_since = now;
          if (upd_running) hit_read_in_update++;
        end else begin
          rsp_due = 1'b1;
          rsp_at = now + RegAnswerLag;
          rsp_value = '0;
          rsp_read = !taps.reg_req.write;
          if (taps.reg_req.addr == BinAddrReg) begin
            if (taps.reg_req.write) bin_addr = taps.reg_req.wdata[10:0];
            rsp_value.rdata = 32'(bin_addr);
          end
        end
      end

      // Serve a waiting read ahead of an add, then take an add
      if (read_waits && free_now) begin
        read_waits = 1'b0;
        rsp_due = 1'b1;
        rsp_at = now + RegAnswerLag;
        rsp_value = '0;
        rsp_read = 1'b1;
        rsp_value.rdata = 32'(bin_value(bin_addr));
        bin_addr = bin_addr + 1'b1;
        busy_until = now;
        served_reads++;
        if (now - read_since > served_delay_max) served_delay_max = now - read_since;
        if (add_order.size() > 0 && add_offered[0] <= now) hit_read_wait++;
      end else if (add_order.size() > 0 && add_offered[0] <= now && free_now && !flush_now) begin
        add_entry = add_order.pop_front();
        void'(add_offered.pop_front());
        add_running = 1'b1;
        add_taken_at = now;
        add_key = entries[add_entry].key;
        key_lines[add_key] = add_line(key_lines[add_key], entries[add_entry].counts);
        foreach (key_lines[add_key].bits[i]) begin
          if (key_lines[add_key].bits[i] == BinTop || key_lines[add_key].ones[i] == BinTop)
            hit_saturated++;
        end
        entries[add_entry].valid = 1'b0;
        busy_until = now + AddCompareLag;
      end

      // Sweep line 0 in the first free cycle after the pulse
      if (clear_waits && !pulse && now > busy_before) begin
        clear_waits = 1'b0;
        sweep_end   = now + SweepLines;
        busy_until  = now + SweepLines - 1;
        foreach (key_lines[k]) key_lines[k] = empty_line();
      end
      now++;
    endfunction

    function bit same_values(llr_write_t a, llr_write_t b);
      foreach (a.set[i]) if (a.mask[i] && a.set[i] != b.set[i]) return 1'b0;
      return 1'b1;
    endfunction

    function string write_text(llr_write_t wr);
      string text = $sformatf(
          "profile %0d page %0d bucket %0d seven %0d mask %b values",
          wr.key.profile,
          wr.key.page_type,
          wr.key.bucket,
          wr.key.seven,
          wr.mask
      );
      for (int i = NumSoftIndex - 1; i >= 0; i--) begin
        int value = int'(wr.set[i]);
        text = {text, $sformatf(" %0d", value)};
      end
      return text;
    endfunction

    function bit idle();
      return !add_running && !upd_running && !decay_due && add_order.size() == 0 &&
          verd_wait.size() == 0 && !read_waits && !rsp_due && !sweep;
    endfunction
  endclass

endpackage
