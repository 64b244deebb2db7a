// Kingsnake-LDPC transaction-level reference model

package ks_ref_pkg;
  import ks_pkg::*;
  import ks_tb_pkg::*;
  import ks_ref_code_pkg::*;

  localparam int unsigned TimeoutUnit = 1024;

  // Build parameters
  int unsigned num_dies = 128;
  int unsigned host_ctx = 256;
  int unsigned member_ctx = 8;
  int unsigned num_slots = 272;
  int unsigned max_z = 256;

  // Settings as the register file holds them
  int unsigned erased_thresh;
  int unsigned max_iter;
  ref_thresh_t thresh;
  longint unsigned read_timeout;

  // Decode settings with the cycle from which each applied
  typedef struct {
    longint unsigned cycle;
    int unsigned erased_thresh;
    int unsigned max_iter;
    ref_thresh_t thresh;
  } settings_t;

  settings_t history[$];

  // Cycles a register write may take to reach the unit that uses it
  localparam longint unsigned SettingSlack = 16;

  // Profiles as the block holds them
  ref_profile prof[NumProfiles];
  bit prof_valid[NumProfiles];
  bit prof_open[NumProfiles];

  typedef struct {
    err_code_e code;
    logic [ErrInfoW-1:0] info;
    bit optional;
  } log_entry_t;

  log_entry_t log_expected[$];
  log_entry_t log_seen[$];

  class ref_job;
    int id;
    desc_t desc;
    ref_word_t codeword[];
    ref_profile profile;
    bit accepted;
    bit completed;
    bit dropped;
    desc_cause_e cause;
    longint unsigned accept_cycle;
    longint unsigned cpl_cycle;
    flash_read read;
    int ctx;
    int bursts;
    int error_resps;
    int resps;
    int bytes_written;
    cpl_t cpl;
    status_e expected_status;
    bit decoded;
    ref_hard_result_t result;
  endclass

  ref_job jobs[int];
  ref_job job_of_row[int];
  ref_job job_of_line[longint unsigned];
  ref_job ctx_job[int];
  flash_read ctx_read[int];
  int ctx_seq[int];
  int next_job_id = 0;

  // Statistics
  int unsigned status_count[8];
  longint unsigned decode_count = 0;
  longint unsigned iteration_sum = 0;
  longint unsigned ok_bytes = 0;
  longint unsigned completions = 0;
  longint unsigned cpl_cycles[$];
  int unsigned cpl_bytes[$];
  int unsigned cpl_iterations[$];

  function automatic void set_build(int unsigned dies, int unsigned hosts, int unsigned members,
                                    int unsigned slots, int unsigned largest_z);
    num_dies = dies;
    host_ctx = hosts;
    member_ctx = members;
    num_slots = slots;
    max_z = largest_z;
  endfunction

  function automatic void save_settings();
    settings_t h;
    h.cycle = cycle;
    h.erased_thresh = erased_thresh;
    h.max_iter = max_iter;
    h.thresh = thresh;
    history.push_back(h);
  endfunction

  // Return the model to the state after a reset of the block
  function automatic void reset_settings();
    erased_thresh = 32'h100;
    max_iter = 16;
    thresh = ref_default_thresh();
    read_timeout = 32'h3E8;
    history.delete();
    save_settings();
    foreach (prof_valid[p]) begin
      prof_valid[p] = 0;
      prof_open[p] = 0;
      prof[p] = null;
    end
  endfunction

  function automatic void init();
    reset_settings();
    jobs.delete();
    job_of_row.delete();
    job_of_line.delete();
    ctx_job.delete();
    ctx_read.delete();
    ctx_seq.delete();
    log_expected.delete();
    log_seen.delete();
    foreach (status_count[i]) status_count[i] = 0;
  endfunction

  // Mirror a register write that the block accepted
  function automatic void on_reg_write(logic [ApbAddrW-1:0] addr, logic [31:0] data);
    case (addr)
      12'h080: max_iter = data[7:0];
      12'h084: thresh[7:0] = data;
      12'h088: thresh[11:8] = data[15:0];
      12'h090: erased_thresh = data[15:0];
      12'h094: read_timeout = data[23:0];
      default: ;
    endcase
    if (addr inside {12'h080, 12'h084, 12'h088, 12'h090}) save_settings();
  endfunction

  function automatic void on_prof_open(int number);
    prof_open[number] = 1;
    prof_valid[number] = 0;
    prof[number] = null;
  endfunction

  function automatic void on_prof_commit(int number, ref_profile p);
    prof_open[number] = 0;
    prof_valid[number] = 1;
    prof[number] = p;
  endfunction

  function automatic void on_prof_abort(int number);
    prof_open[number] = 0;
    prof_valid[number] = 0;
    prof[number] = null;
  endfunction

  function automatic void expect_log(err_code_e code, logic [ErrInfoW-1:0] info, bit optional = 0);
    log_entry_t e;
    e.code = code;
    e.info = info;
    e.optional = optional;
    log_expected.push_back(e);
  endfunction

  function automatic void on_log_entry(logic [31:0] data);
    log_entry_t e;
    e.code = err_code_e'(data[7:0]);
    e.info = data[31:8];
    e.optional = 0;
    log_seen.push_back(e);
  endfunction

  function automatic string log_text(log_entry_t e);
    return $sformatf("code 0x%02x info 0x%06x", e.code, e.info);
  endfunction

  // Match every logged entry to an expected one
  function automatic void check_log();
    bit used[];
    used = new[log_expected.size()];
    foreach (log_seen[s]) begin
      bit found = 0;
      foreach (log_expected[e]) begin
        if (!used[e] && log_expected[e].code == log_seen[s].code &&
            log_expected[e].info == log_seen[s].info) begin
          used[e] = 1;
          found   = 1;
          break;
        end
      end
      if (!found) fail($sformatf("log: unexpected entry %s", log_text(log_seen[s])));
    end
    foreach (log_expected[e]) begin
      if (!used[e] && !log_expected[e].optional) begin
        fail($sformatf("log: missing entry %s", log_text(log_expected[e])));
      end
    end
    log_expected.delete();
    log_seen.delete();
  endfunction

  function automatic desc_cause_e desc_cause(desc_t d);
    if (!prof_valid[d.profile] || prof_open[d.profile]) return DescBadProfile;
    if (d.die >= num_dies) return DescBadDie;
    if (d.dest[4:0] != 0) return DescBadAlign;
    if (d.stripe_width != 0) begin
      if (d.stripe_width == 1 || d.stripe_width > MaxStripe) return DescBadStripe;
      if (d.member_index >= d.stripe_width) return DescBadStripe;
      if (int'(d.stripe_first_die) + int'(d.stripe_width) - 1 >= int'(num_dies)) begin
        return DescBadStripe;
      end
    end
    return DescOk;
  endfunction

  // Register a job the test is about to submit
  function automatic ref_job add_job(desc_t d, ref_word_t codeword[]);
    ref_job j;
    if (jobs.exists(
            int'(d.tag)
        ) && !jobs[int'(d.tag)].completed && !jobs[int'(d.tag)].dropped) begin
      fail($sformatf("test: tag 0x%04x reused while its job is live", d.tag));
    end
    j = new;
    j.id = next_job_id++;
    j.desc = d;
    j.codeword = codeword;
    j.ctx = -1;
    jobs[int'(d.tag)] = j;
    return j;
  endfunction

  function automatic int unsigned payload_bytes(ref_job j);
    return j.profile == null ? 0 : j.profile.payload_bytes();
  endfunction

  function automatic void on_desc(desc_t d);
    ref_job j;
    if (!jobs.exists(int'(d.tag))) begin
      fail($sformatf("desc: tag 0x%04x taken but never submitted", d.tag));
      return;
    end
    j = jobs[int'(d.tag)];
    if (j.accepted) begin
      fail($sformatf("desc: tag 0x%04x taken twice", d.tag));
      return;
    end
    j.accepted = 1;
    j.accept_cycle = cycle;
    j.cause = desc_cause(d);
    if (j.cause != DescOk) begin
      expect_log(ErrDescriptor, {5'b0, 3'(j.cause), d.tag});
      return;
    end
    j.profile = prof[d.profile];
    job_of_row[int'(d.row)] = j;
    for (longint unsigned a = d.dest >> 5; a <= (d.dest + payload_bytes(j) - 1) >> 5; a++) begin
      job_of_line[a] = j;
    end
  endfunction

  function automatic string tag_text(read_tag_t t);
    return $sformatf("ctx %0d seq %0d", t.ctx, t.seq);
  endfunction

  function automatic void on_read_issue(flash_read r);
    ref_job j;
    int ctx;
    ctx = int'(r.req.read_tag.ctx);
    if (!job_of_row.exists(int'(r.req.row))) begin
      fail($sformatf(
           "read: request for row %0d (%s) belongs to no job", r.req.row, tag_text(r.req.read_tag)
           ));
      return;
    end
    j = job_of_row[int'(r.req.row)];
    if (j.completed || j.dropped) begin
      fail($sformatf("read: request for row %0d after its job ended", r.req.row));
      return;
    end
    if (j.read != null) begin
      fail($sformatf("read: second read for tag 0x%04x", j.desc.tag));
      return;
    end
    j.read = r;
    j.ctx  = ctx;

    // Check the request against the descriptor and profile
    if (r.req.die != j.desc.die || r.req.cw_index != j.desc.cw_index ||
        r.req.page_type != j.desc.page_type) begin
      fail($sformatf(
           "read: tag 0x%04x address die %0d cw %0d page %0d, expected %0d %0d %0d",
           j.desc.tag,
           r.req.die,
           r.req.cw_index,
           r.req.page_type,
           j.desc.die,
           j.desc.cw_index,
           j.desc.page_type
           ));
    end
    if (r.req.offsets != j.desc.offsets) begin
      fail($sformatf(
           "read: tag 0x%04x offsets 0x%08x, expected 0x%08x",
           j.desc.tag,
           r.req.offsets,
           j.desc.offsets
           ));
    end
    if (r.req.strobes != 1 || r.req.spacing != 0) begin
      fail($sformatf(
           "read: tag 0x%04x strobes %0d spacing %0d on a first read",
           j.desc.tag,
           r.req.strobes,
           r.req.spacing
           ));
    end
    if (r.req.plane_beats != j.profile.plane_beats()) begin
      fail($sformatf(
           "read: tag 0x%04x plane_beats %0d, expected %0d",
           j.desc.tag,
           r.req.plane_beats,
           j.profile.plane_beats()
           ));
    end

    // Check the context and its read sequence number
    if (ctx >= int'(host_ctx)) begin
      fail($sformatf("read: tag 0x%04x on context %0d, not a host context", j.desc.tag, ctx));
    end
    if (ctx_read.exists(ctx)) begin
      string old_tag;
      old_tag = tag_text(ctx_read[ctx].req.read_tag);
      fail($sformatf("read: context %0d reads again while read %s is outstanding", ctx, old_tag));
    end
    // Accept any first number after reset and check the steps from there
    if (!ctx_seq.exists(ctx)) ctx_seq[ctx] = int'(r.req.read_tag.seq);
    if (int'(r.req.read_tag.seq) != ctx_seq[ctx]) begin
      fail($sformatf(
           "read: context %0d seq %0d, expected %0d", ctx, r.req.read_tag.seq, ctx_seq[ctx]));
    end
    ctx_seq[ctx]  = (int'(r.req.read_tag.seq) + 1) % 16;
    ctx_read[ctx] = r;
    ctx_job[ctx]  = j;
  endfunction

  function automatic void on_read_end(flash_read r);
    int ctx;
    ctx = int'(r.req.read_tag.ctx);
    if (ctx_read.exists(ctx) && ctx_read[ctx] == r) ctx_read.delete(ctx);
  endfunction

  function automatic void on_read_drop(flash_read r);
    on_read_end(r);
  endfunction

  // Expect the log entry of a beat that belongs to no open read
  function automatic void on_injected_beat(read_tag_t tag, int plane);
    int ctx;
    ctx = int'(tag.ctx);
    if (ctx_read.exists(ctx) && ctx_read[ctx].outcome == ReadPending) begin
      if (ctx_read[ctx].req.read_tag.seq != tag.seq) begin
        expect_log(ErrStaleBeat, {11'b0, tag});
      end else begin
        expect_log(ErrUnexpectedBeat, {8'b0, 3'(plane), tag});
      end
    end else if (ctx >= int'(host_ctx)) begin
      expect_log(ErrUnexpectedBeat, {8'b0, 3'(plane), tag});
    end else begin
      fail($sformatf("test: injected beat for host %s whose state is unknown", tag_text(tag)));
    end
  endfunction

  function automatic ref_job live_job_at(longint unsigned addr, string what);
    ref_job j;
    if (!job_of_line.exists(addr >> 5)) begin
      fail($sformatf("axi: %s at 0x%0x outside every payload", what, addr));
      return null;
    end
    j = job_of_line[addr>>5];
    if (j.completed || j.dropped) begin
      fail($sformatf(
           "axi: %s at 0x%0x for tag 0x%04x after its job %s",
           what,
           addr,
           j.desc.tag,
           j.completed ? "completed" : "was reset"
           ));
      return null;
    end
    return j;
  endfunction

  function automatic void on_axi_burst(longint unsigned addr, int unsigned len, logic [1:0] resp);
    ref_job j;
    j = live_job_at(addr, "burst");
    if (j == null) return;
    if (addr + longint'(len) * BeatBytes >= j.desc.dest + payload_bytes(j)) begin
      fail($sformatf(
           "axi: burst at 0x%0x of %0d beats runs past the payload of tag 0x%04x",
           addr,
           len + 1,
           j.desc.tag
           ));
    end
    j.bursts++;
    if (resp != 2'b00) begin
      j.error_resps++;
      expect_log(ErrWriteResponse, {6'b0, resp, 7'b0, 9'(j.ctx)}, j.error_resps > 1);
    end
  endfunction

  function automatic void on_axi_beat(longint unsigned addr, logic [BeatBytes-1:0] strb,
                                      logic [1:0] resp);
    ref_job j;
    j = live_job_at(addr, "write beat");
    if (j == null) return;
    for (int b = 0; b < BeatBytes; b++) begin
      if (strb[b]) begin
        longint unsigned a;
        a = addr + b;
        if (a < j.desc.dest || a >= j.desc.dest + payload_bytes(j)) begin
          fail($sformatf("axi: byte 0x%0x written outside the payload of tag 0x%04x", a, j.desc.tag
               ));
          break;
        end
        j.bytes_written++;
      end
    end
  endfunction

  function automatic void on_axi_resp(longint unsigned addr, int unsigned len, logic [1:0] resp);
    if (job_of_line.exists(addr >> 5)) job_of_line[addr>>5].resps++;
  endfunction

  // Mark every live job as cut by a reset
  function automatic void on_reset();
    foreach (jobs[t]) begin
      if (jobs[t].accepted && !jobs[t].completed) jobs[t].dropped = 1;
    end
    job_of_row.delete();
    ctx_job.delete();
    ctx_read.delete();
    ctx_seq.delete();
    log_expected.delete();
    log_seen.delete();
    reset_settings();
  endfunction

  function automatic int unsigned zero_count(const ref ref_word_t plane[], int unsigned n_bits);
    int unsigned zeros = 0;
    for (int unsigned b = 0; b * BeatW < n_bits; b++) begin
      ref_word_t w;
      w = ~plane[b];
      if ((b + 1) * BeatW > n_bits) w &= ref_lane_mask(n_bits - b * BeatW);
      zeros += $countones(w);
    end
    return zeros;
  endfunction

  function automatic cpl_t blank_cpl(ref_job j, status_e status);
    cpl_t c;
    c = '0;
    c.tag = j.desc.tag;
    c.status = status;
    c.step = StepFirstRead;
    c.reads = 1;
    if (j.read != null) c.offsets = j.read.req.offsets;
    return c;
  endfunction

  // Predict the completion of a job from what its read and writes did
  function automatic cpl_t predict(ref_job j, cpl_t seen_cpl, output bit ok);
    status_e seen;
    cpl_t c;
    flash_read r;
    longint unsigned earliest;
    longint unsigned latest;
    int timed_out;
    ref_word_t plane[];
    ok   = 1;
    seen = seen_cpl.status;
    if (j.cause != DescOk) begin
      c = '0;
      c.tag = j.desc.tag;
      c.status = StatusDescError;
      c.step = StepNone;
      return c;
    end
    r = j.read;
    if (r == null) begin
      fail($sformatf("cpl: tag 0x%04x completed before its read was issued", j.desc.tag));
      ok = 0;
      return '0;
    end

    // Decide whether the read timed out, within the window in which the timeout may fire
    timed_out = 0;
    earliest = read_timeout * TimeoutUnit + 1;
    latest = (read_timeout + 1) * TimeoutUnit + host_ctx + member_ctx + 8;
    if (read_timeout != 0) begin
      if (r.outcome == ReadPending) timed_out = 1;
      else if (r.end_cycle - r.issue_cycle > latest) timed_out = 1;
      else if (r.end_cycle - r.issue_cycle >= earliest) timed_out = 2;
    end else if (r.outcome == ReadPending) begin
      fail($sformatf("cpl: tag 0x%04x completed while its read is outstanding", j.desc.tag));
      ok = 0;
    end
    if (timed_out != 0 && seen == StatusFlashError && cycle - r.issue_cycle < earliest) begin
      fail($sformatf("cpl: tag 0x%04x timed out after %0d cycles, earliest %0d", j.desc.tag,
                     cycle - r.issue_cycle, earliest));
    end
    if (timed_out == 2) timed_out = (seen == StatusFlashError) ? 1 : 0;
    if (timed_out == 1) begin
      expect_log(ErrReadTimeout, {11'b0, r.req.read_tag});
      return blank_cpl(j, StatusFlashError);
    end

    // Flash errors
    if (r.outcome == ReadErrorBeat) begin
      expect_log(ErrFlashResponse, {11'b0, r.req.read_tag});
      return blank_cpl(j, StatusFlashError);
    end
    if (r.outcome == ReadWrongLength) begin
      expect_log(ErrPlaneLength, {8'b0, 3'b0, r.req.read_tag});
      return blank_cpl(j, StatusFlashError);
    end

    // Erased check and decode, under every setting that may have applied to the frame
    plane = new[r.req.plane_beats];
    foreach (plane[b]) plane[b] = r.planes[b];
    begin
      settings_t options[$];
      for (int h = 0; h < history.size(); h++) begin
        bit later_start;
        later_start = h + 1 < history.size() && history[h+1].cycle + SettingSlack <= r.end_cycle;
        if (!later_start && history[h].cycle <= cycle) options.push_back(history[h]);
      end
      foreach (options[o]) begin
        c = decide(j, plane, options[o]);
        if (c === seen_cpl) break;
      end
    end
    return c;
  endfunction

  // Complete a read plane as erased or decoded under one set of settings
  function automatic cpl_t decide(ref_job j, const ref ref_word_t plane[], input settings_t set);
    cpl_t c;
    j.decoded = 0;
    if (zero_count(plane, j.profile.n_bits()) <= set.erased_thresh) begin
      return blank_cpl(j, StatusErased);
    end
    j.result = ref_hard_decode(j.profile, plane, set.max_iter, set.thresh);
    j.decoded = 1;
    c = blank_cpl(j, StatusOk);
    c.iterations = IterW'(j.result.iterations);
    c.corrected = CorrW'(j.result.corrected);
    if (!j.result.converged) begin
      c.status = StatusUncorrectable;
      c.syndrome_weight = SyndW'(j.result.final_weight);
    end else if (j.error_resps > 0) begin
      c.status = StatusWriteError;
    end else if (!ref_payload_crc_ok(j.profile, j.result.bits)) begin
      c.status = StatusUncorrectable;
    end
    return c;
  endfunction

  function automatic string cpl_text(cpl_t c);
    return $sformatf(
        "tag 0x%04x status %0d step %0d reads %0d iter %0d corr %0d offsets 0x%08x sw %0d",
        c.tag,
        c.status,
        c.step,
        c.reads,
        c.iterations,
        c.corrected,
        c.offsets,
        c.syndrome_weight
    );
  endfunction

  // Check the buffer memory behind a completed job
  function automatic void check_memory(ref_job j, cpl_t c);
    int unsigned bytes;
    byte unsigned want[];
    logic [7:0] value;
    int unsigned bad;
    bytes = payload_bytes(j);
    if (c.status == StatusWriteError) return;
    if (c.status == StatusOk || (c.status == StatusUncorrectable && j.decoded &&
                                 j.result.converged)) begin
      if (c.status == StatusOk) ref_payload_bytes(j.profile, j.codeword, want);
      else ref_payload_bytes(j.profile, j.result.bits, want);
      if (j.bytes_written != int'(bytes)) begin
        fail($sformatf(
             "mem: tag 0x%04x wrote %0d bytes, payload is %0d", j.desc.tag, j.bytes_written, bytes
             ));
      end
      if (j.resps != j.bursts) begin
        fail($sformatf(
             "mem: tag 0x%04x completed with %0d of %0d write responses",
             j.desc.tag,
             j.resps,
             j.bursts
             ));
      end
      bad = 0;
      for (int unsigned k = 0; k < bytes; k++) begin
        if (!mem_byte(j.desc.dest + k, value) || value != want[k]) begin
          if (bad == 0) begin
            fail($sformatf(
                 "mem: tag 0x%04x byte %0d at 0x%0x is 0x%02x, expected 0x%02x",
                 j.desc.tag,
                 k,
                 j.desc.dest + k,
                 value,
                 want[k]
                 ));
          end
          bad++;
        end
      end
      if (bad > 1) fail($sformatf("mem: tag 0x%04x has %0d wrong bytes", j.desc.tag, bad));
    end else if (j.bytes_written != 0) begin
      fail($sformatf(
           "mem: tag 0x%04x completed with status %0d but wrote %0d bytes",
           j.desc.tag,
           c.status,
           j.bytes_written
           ));
    end
  endfunction

  function automatic void on_cpl(cpl_t c);
    ref_job j;
    cpl_t want;
    bit ok;
    completions++;
    if (!jobs.exists(int'(c.tag))) begin
      fail($sformatf("cpl: unknown tag 0x%04x", c.tag));
      return;
    end
    j = jobs[int'(c.tag)];
    if (j.dropped) begin
      fail($sformatf("cpl: tag 0x%04x completed although its job was cut by reset", c.tag));
      return;
    end
    if (j.completed) begin
      fail($sformatf("cpl: tag 0x%04x completed twice", c.tag));
      return;
    end
    if (!j.accepted) begin
      fail($sformatf("cpl: tag 0x%04x completed before its descriptor was taken", c.tag));
      return;
    end
    j.completed = 1;
    j.cpl = c;
    j.cpl_cycle = cycle;
    want = predict(j, c, ok);
    if (!ok) return;
    j.expected_status = want.status;
    if (c !== want) begin
      fail($sformatf("cpl: mismatch\n  seen     %s\n  expected %s", cpl_text(c), cpl_text(want)));
    end
    check_memory(j, c);
    status_count[c.status]++;
    if (j.decoded) begin
      decode_count++;
      iteration_sum += j.result.iterations;
    end
    cpl_cycles.push_back(cycle);
    cpl_bytes.push_back(c.status == StatusOk ? payload_bytes(j) : 0);
    cpl_iterations.push_back(c.iterations);
    if (c.status == StatusOk) ok_bytes += payload_bytes(j);
    debug($sformatf(
          "cpl: %s (profile %0d die %0d row %0d cw %0d page %0d ctx %0d)",
          cpl_text(
              c
          ),
          j.desc.profile,
          j.desc.die,
          j.desc.row,
          j.desc.cw_index,
          j.desc.page_type,
          j.ctx
          ));
  endfunction

  // Count the jobs that were taken and have not completed
  function automatic int unsigned live_jobs();
    int unsigned n = 0;
    foreach (jobs[t]) if (jobs[t].accepted && !jobs[t].completed && !jobs[t].dropped) n++;
    return n;
  endfunction

  function automatic void check_all_done();
    foreach (jobs[t]) begin
      if (jobs[t].dropped) continue;
      if (!jobs[t].accepted) fail($sformatf("end: tag 0x%04x was never taken", t));
      else if (!jobs[t].completed) fail($sformatf("end: tag 0x%04x never completed", t));
    end
  endfunction

endpackage
