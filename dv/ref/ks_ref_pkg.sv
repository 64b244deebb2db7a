// Kingsnake-LDPC transaction-level reference model

package ks_ref_pkg;
  import ks_pkg::*;
  import ks_tb_pkg::*;
  import ks_ref_code_pkg::*;
  import ks_ref_soft_pkg::*;

  localparam int unsigned TimeoutUnit = 1024;
  localparam int NoScore = 32'h7FFF_FFFF;
  localparam int unsigned MaxBranches = 64;
  localparam int unsigned LlrEntries = 4096;
  localparam longint unsigned Never = 64'hFFFF_FFFF_FFFF_FFFF;

  // Cycles a register write may take to reach the unit that uses it
  localparam longint unsigned SettingSlack = 16;

  // Cycles after a completion by which its tracker update has surely landed
  localparam longint unsigned UpdateSlack = 32;

  // Cycles a tracker clear may run
  localparam longint unsigned ClearSlack = 2048;

  // Build parameters
  int unsigned num_dies = 128;
  int unsigned host_ctx = 256;
  int unsigned member_ctx = 8;
  int unsigned num_slots = 272;
  int unsigned max_z = 256;

  // Settings that decide a decode or a read, with the cycle from which they applied
  typedef struct {
    longint unsigned cycle;
    longint unsigned settle;
    int unsigned erased_thresh;
    int unsigned max_iter;
    ref_thresh_t thresh;
    int unsigned soft_iter;
    int unsigned soft_norm;
    int unsigned llr_version;
    int unsigned budget;
    int unsigned retry_count;
    int unsigned valley_max;
    int unsigned valley_step;
    int unsigned score_sel;
    int offset_min;
    int offset_max;
    int unsigned per_die;
    int unsigned soft_strobes;
    int unsigned soft_spacing;
    retry_table_t retry;
  } settings_t;

  settings_t now_set;
  settings_t history[$];
  longint unsigned read_timeout;

  // LLR table as a list of writes, so that any earlier state can be rebuilt
  int unsigned llr_addr;
  int unsigned llr_log_index[$];
  int llr_log_value[$];

  // Tracker settings and its updates since the last clear
  bit trk_enable;
  int unsigned trk_wl_bits;
  int unsigned trk_group_shift;
  longint unsigned trk_clear_cycle;
  bit trk_set_keys[int unsigned][longint unsigned];

  // Profiles as the block holds them
  ref_profile prof[NumProfiles];
  bit prof_valid[NumProfiles];
  bit prof_open[NumProfiles];

  // An expected error log entry, with an alternative when either may be logged
  typedef struct {
    err_code_e code;
    logic [ErrInfoW-1:0] info;
    bit optional;
    bit has_alt;
    err_code_e alt_code;
    logic [ErrInfoW-1:0] alt_info;
  } log_entry_t;

  log_entry_t log_expected[$];
  log_entry_t log_seen[$];

  // Results of one decode of a read under one set of settings
  class ref_decode;
    bit erased;
    bit is_soft;
    bit converged;
    bit crc_ok;
    int unsigned iterations;
    int unsigned corrected;
    int unsigned initial_weight;
    int unsigned final_weight;
    int score;
    ref_word_t bits[];
  endclass

  // One flash read of a job as the model sees it
  class ref_read;
    flash_read r;
    int index;
    int write_errors;
    ref_decode decodes[string];
  endclass

  // One consistent reading of what the block may have done for a job. A branch fixes the
  // tracker answers, the settings taken at each decision and decode, and whether each read
  // timed out; observations drop the branches that disagree with them.
  class ref_branch;
    bit first_hit;
    offsets_t first_offsets;
    bit hist_chosen;
    bit hist_hit;
    offsets_t hist_offsets;
    int policy_sel[$];
    int decode_sel[$];
    bit timed_out[$];

    function ref_branch copy();
      ref_branch b;
      b = new;
      b.first_hit = first_hit;
      b.first_offsets = first_offsets;
      b.hist_chosen = hist_chosen;
      b.hist_hit = hist_hit;
      b.hist_offsets = hist_offsets;
      b.policy_sel = policy_sel;
      b.decode_sel = decode_sel;
      b.timed_out = timed_out;
      return b;
    endfunction
  endclass

  // What a branch says the block does next
  typedef enum int {
    ActRead,
    ActFinish,
    ActWait,
    ActInvalid
  } act_kind_e;

  typedef struct {
    act_kind_e kind;
    offsets_t offsets;
    int strobes;
    int spacing;
    step_e step;
    cpl_t cpl;
    bit has_log;
    err_code_e log_code;
    logic [ErrInfoW-1:0] log_info;
    int last_decoded;
    int update_read;
    bit update_optional;
    bit to_stripe;
    int decode_count;
    int soft_count;
    longint unsigned hard_iter;
    longint unsigned hard_corr;
    longint unsigned soft_iter;
    longint unsigned soft_corr;
    int timeouts;
  } action_t;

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
    int ctx;
    int bursts;
    int error_resps;
    int resps;
    int bytes_written;
    cpl_t cpl;
    status_e expected_status;
    bit decoded;
    ref_decode result;
    int unsigned budget;
    ref_read reads[$];
    ref_branch branches[$];
    action_t final_action;
    longint unsigned trk_key;
    bit hist_may_hit;
    step_e read_steps[$];
  endclass

  // Stripe rebuild model, installed by the stripe tests. It follows the reads of member
  // contexts and decides the outcome of a job that stripe rebuild took over.
  class ref_stripe_hook;
    virtual function void member_read(flash_read r);
    endfunction

    virtual function void member_read_end(flash_read r);
    endfunction

    virtual function status_e rebuild_status(ref_job j);
      return StatusOk;
    endfunction

    virtual function void stripe_done(ref_job j, cpl_t c);
    endfunction

    virtual function void reset();
    endfunction
  endclass

  ref_stripe_hook stripe_hook;

  ref_job jobs[int];
  int unsigned live_count = 0;
  ref_job job_of_row[int];
  ref_job job_of_line[longint unsigned];
  ref_job ctx_job[int];
  flash_read ctx_read[int];
  int next_job_id = 0;

  // Tracker updates of completed jobs, by key
  class trk_update;
    offsets_t offsets;
    longint unsigned low;
    longint unsigned high;
  endclass

  trk_update trk_done[longint unsigned][$];
  ref_job trk_live[longint unsigned][$];

  // Counts for the statistics registers
  longint unsigned stat_cpl[8];
  longint unsigned stat_step[8];
  longint unsigned stat_reads;
  longint unsigned stat_soft_reads;
  longint unsigned stat_hard_iter;
  longint unsigned stat_hard_corr;
  longint unsigned stat_soft_iter;
  longint unsigned stat_soft_corr;
  longint unsigned stat_timeouts;
  longint unsigned stat_lookups;
  longint unsigned stat_hits_min;
  longint unsigned stat_hits_max;
  longint unsigned stat_prog_cpl[4];

  // Per-die recovery spans seen through the requests
  longint unsigned recovery_from[int][$];
  longint unsigned recovery_to[int][$];
  int unsigned per_die_limit_seen = 15;

  // Summary figures
  int unsigned status_count[8];
  int unsigned step_count[8];
  int unsigned max_job_reads = 0;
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
    now_set.cycle = cycle;
    now_set.settle = cycle + SettingSlack;
    now_set.llr_version = llr_log_index.size();
    history.push_back(now_set);
  endfunction

  function automatic void clear_stats();
    foreach (stat_cpl[i]) stat_cpl[i] = 0;
    foreach (stat_step[i]) stat_step[i] = 0;
    foreach (stat_prog_cpl[i]) stat_prog_cpl[i] = 0;
    stat_reads = 0;
    stat_soft_reads = 0;
    stat_hard_iter = 0;
    stat_hard_corr = 0;
    stat_soft_iter = 0;
    stat_soft_corr = 0;
    stat_timeouts = 0;
    stat_lookups = 0;
    stat_hits_min = 0;
    stat_hits_max = 0;
  endfunction

  // Return the model to the state after a reset of the block
  function automatic void reset_settings();
    now_set.erased_thresh = 32'h100;
    now_set.max_iter = 16;
    now_set.thresh = ref_default_thresh();
    now_set.soft_iter = 8'h14;
    now_set.soft_norm = 5'h0B;
    now_set.budget = 12;
    now_set.retry_count = 8;
    now_set.valley_max = 8;
    now_set.valley_step = 2;
    now_set.score_sel = 1;
    now_set.offset_min = -64;
    now_set.offset_max = 63;
    now_set.per_die = 4;
    now_set.soft_strobes = 7;
    now_set.soft_spacing = 2;
    now_set.retry = '0;
    read_timeout = 32'h3E8;
    llr_addr = 0;
    llr_log_index.delete();
    llr_log_value.delete();
    trk_enable = 1;
    trk_wl_bits = 10;
    trk_group_shift = 3;
    trk_clear_cycle = 0;
    trk_set_keys.delete();
    trk_done.delete();
    trk_live.delete();
    history.delete();
    save_settings();
    clear_stats();
    recovery_from.delete();
    recovery_to.delete();
    foreach (prof_valid[p]) begin
      prof_valid[p] = 0;
      prof_open[p] = 0;
      prof[p] = null;
    end
  endfunction

  function automatic void init();
    reset_settings();
    jobs.delete();
    live_count = 0;
    job_of_row.delete();
    job_of_line.delete();
    ctx_job.delete();
    ctx_read.delete();
    log_expected.delete();
    log_seen.delete();
    foreach (status_count[i]) status_count[i] = 0;
    foreach (step_count[i]) step_count[i] = 0;
  endfunction

  function automatic int signed_byte(logic [7:0] value);
    return int'(signed'(value));
  endfunction

  // Mirror a register write that the block accepted
  function automatic void on_reg_write(logic [ApbAddrW-1:0] addr, logic [31:0] data);
    bit save;
    save = 1;
    if (addr >= AddrRetryTable && addr < AddrRetryTable + 12'h080) begin
      int unsigned entry;
      entry = (addr - AddrRetryTable) >> 2;
      now_set.retry[entry/NumRetry][entry%NumRetry] = data;
    end else begin
      case (addr)
        AddrHardCtrl: now_set.max_iter = data[7:0];
        AddrHardThresh0: now_set.thresh[7:0] = data;
        AddrHardThresh1: now_set.thresh[11:8] = data[15:0];
        AddrErasedThresh: now_set.erased_thresh = data[15:0];
        AddrSoftCtrl: begin
          now_set.soft_iter = data[7:0];
          now_set.soft_norm = data[12:8];
        end
        AddrLlrAddr: llr_addr = data[11:0];
        AddrLlrData: begin
          llr_log_index.push_back(llr_addr);
          llr_log_value.push_back(int'(signed'(data[4:0])));
          llr_addr = (llr_addr + 1) % LlrEntries;
        end
        AddrReadBudget: now_set.budget = data[3:0];
        AddrRetryCount: now_set.retry_count = data[3:0];
        AddrValleyCtrl: begin
          now_set.valley_max  = data[3:0];
          now_set.valley_step = data[15:8];
          now_set.score_sel   = data[16];
        end
        AddrValleyRange: begin
          now_set.offset_min = signed_byte(data[7:0]);
          now_set.offset_max = signed_byte(data[15:8]);
        end
        AddrRecoveryPerDie: begin
          now_set.per_die = data[3:0];
          if (data[3:0] > per_die_limit_seen) per_die_limit_seen = data[3:0];
        end
        AddrSoftRead: begin
          now_set.soft_strobes = data[2:0];
          now_set.soft_spacing = data[11:8];
        end
        AddrTrackerCtrl: begin
          trk_enable = data[0];
          if (data[1]) begin
            trk_clear_cycle = cycle;
            trk_done.delete();
            trk_set_keys.delete();
          end
        end
        AddrTrackerSplit: begin
          trk_wl_bits = data[4:0];
          trk_group_shift = data[12:8];
        end
        AddrReadTimeout: read_timeout = data[23:0];
        AddrStatClear: begin
          if (data[0]) clear_stats();
          save = 0;
        end
        default: save = 0;
      endcase
    end
    if (save) save_settings();
  endfunction

  // Take the per-die limit as the smallest value since the test last raised it
  function automatic void reset_per_die_seen();
    per_die_limit_seen = now_set.per_die;
  endfunction

  function automatic int llr_value(int unsigned version, int unsigned index);
    for (int i = int'(version) - 1; i >= 0; i--) begin
      if (llr_log_index[i] == index) return llr_log_value[i];
    end
    return 0;
  endfunction

  // LLR set of a key as the table held it at one version
  function automatic llr_set_t llr_set_at(int unsigned version, profile_t number, int unsigned page,
                                          int unsigned bucket, int unsigned strobes);
    llr_set_t s;
    int unsigned base;
    base = (int'(number) << 8) | (page << 6) | (bucket << 4) | ((strobes == 7 ? 1 : 0) << 3);
    for (int i = 0; i < 8; i++) s[i] = LlrW'(llr_value(version, base + i));
    return s;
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
    e.has_alt = 0;
    e.alt_code = code;
    e.alt_info = info;
    log_expected.push_back(e);
  endfunction

  // Expect one entry that may be either of two
  function automatic void expect_log_either(err_code_e code, logic [ErrInfoW-1:0] info,
                                            err_code_e alt_code, logic [ErrInfoW-1:0] alt_info,
                                            bit optional = 0);
    log_entry_t e;
    e.code = code;
    e.info = info;
    e.optional = optional;
    e.has_alt = 1;
    e.alt_code = alt_code;
    e.alt_info = alt_info;
    log_expected.push_back(e);
  endfunction

  function automatic void on_log_entry(logic [31:0] data);
    log_entry_t e;
    e.code = err_code_e'(data[7:0]);
    e.info = data[31:8];
    e.optional = 0;
    e.has_alt = 0;
    debug($sformatf("log: %s", log_text(e)));
    log_seen.push_back(e);
  endfunction

  function automatic string log_text(log_entry_t e);
    if (e.has_alt) begin
      return $sformatf(
          "code 0x%02x info 0x%06x or code 0x%02x info 0x%06x",
          e.code,
          e.info,
          e.alt_code,
          e.alt_info
      );
    end
    return $sformatf("code 0x%02x info 0x%06x", e.code, e.info);
  endfunction

  function automatic bit log_matches(log_entry_t want, log_entry_t seen);
    if (want.code == seen.code && want.info == seen.info) return 1;
    return want.has_alt && want.alt_code == seen.code && want.alt_info == seen.info;
  endfunction

  // Match every logged entry to an expected one, exact entries first
  function automatic void check_log();
    bit used[];
    bit matched[];
    used = new[log_expected.size()];
    matched = new[log_seen.size()];
    for (int pass = 0; pass < 2; pass++) begin
      foreach (log_seen[s]) begin
        if (matched[s]) continue;
        foreach (log_expected[e]) begin
          if (!used[e] && (log_expected[e].has_alt == (pass == 1)) && log_matches(
                  log_expected[e], log_seen[s]
              )) begin
            used[e] = 1;
            matched[s] = 1;
            break;
          end
        end
      end
    end
    foreach (log_seen[s]) begin
      if (!matched[s]) fail($sformatf("log: unexpected entry %s", log_text(log_seen[s])));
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
      if (jobs[int'(d.tag)].accepted) live_count--;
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

  // Tracker key {die, page type, row >> GROUP_SHIFT} and its set
  function automatic longint unsigned trk_key_of(desc_t d);
    logic [32:0] key;
    key = {d.die, d.page_type, 24'(d.row >> trk_group_shift)};
    return longint'(key);
  endfunction

  function automatic int unsigned trk_set_of(longint unsigned key);
    logic [32:0] k;
    k = key[32:0];
    return int'(k[9:0] ^ k[19:10] ^ k[29:20] ^ {7'b0, k[32:30]});
  endfunction

  function automatic void on_desc(desc_t d);
    ref_job j;
    ref_branch b;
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
    live_count++;
    j.accept_cycle = cycle;
    j.cause = desc_cause(d);
    if (j.cause != DescOk) begin
      expect_log(ErrDescriptor, {5'b0, 3'(j.cause), d.tag});
      return;
    end
    j.profile = prof[d.profile];
    j.budget  = now_set.budget;
    j.trk_key = trk_key_of(d);
    trk_live[j.trk_key].push_back(j);
    b = new;
    j.branches.push_back(b);
    job_of_row[int'(d.row)] = j;
    for (longint unsigned a = d.dest >> 5; a <= (d.dest + payload_bytes(j) - 1) >> 5; a++) begin
      job_of_line[a] = j;
    end
  endfunction

  function automatic string tag_text(read_tag_t t);
    return $sformatf("ctx %0d seq %0d", t.ctx, t.seq);
  endfunction

  // Settings entries that may have applied to a decision or frame start in [from, to]. An entry
  // ends when the next one has surely landed, which an adapted LLR set may take long to do.
  function automatic void settings_options(longint unsigned from, longint unsigned to,
                                           output int options[$]);
    options.delete();
    for (int h = 0; h < history.size(); h++) begin
      bit ended_before;
      ended_before = h + 1 < history.size() && history[h+1].settle <= from;
      if (!ended_before && history[h].cycle <= to) options.push_back(h);
    end
  endfunction

  function automatic string decode_key(ref_read rr, int h);
    settings_t s;
    s = history[h];
    if (rr.r.req.strobes > 1) begin
      return $sformatf("s %0d %0d %0d", s.soft_iter, s.soft_norm, s.llr_version);
    end
    return $sformatf("h %0d %0d %h %0d", s.erased_thresh, s.max_iter, s.thresh, s.score_sel);
  endfunction

  // Soft index of every codeword bit: the strobes that read one
  function automatic void soft_index_of(ref_job j, ref_read rr, output byte unsigned index[]);
    int beats, strobes;
    beats   = rr.r.req.plane_beats;
    strobes = rr.r.req.strobes;
    index   = new[j.profile.n_bits()];
    foreach (index[n]) begin
      index[n] = 0;
      for (int k = 0; k < strobes; k++) index[n] += rr.r.planes[k*beats+n/BeatW][n%BeatW];
    end
  endfunction

  // Decode one read under one settings entry, once
  function automatic ref_decode decode_of(ref_job j, ref_read rr, int h, bit first_read);
    string key;
    ref_decode dec;
    ref_word_t plane[];
    settings_t s;
    s   = history[h];
    key = {decode_key(rr, h), first_read ? " f" : ""};
    if (rr.decodes.exists(key)) return rr.decodes[key];
    dec = new;
    if (rr.r.req.strobes > 1) begin
      byte unsigned index[];
      ref_soft_result_t res;
      llr_set_t llr;
      dec.is_soft = 1;
      soft_index_of(j, rr, index);
      llr = llr_set_at(s.llr_version, j.desc.profile, j.desc.page_type, j.desc.bucket,
                       rr.r.req.strobes);
      res = ref_soft_decode(j.profile, index, rr.r.req.strobes, llr, s.soft_iter, s.soft_norm);
      dec.converged = res.converged;
      dec.iterations = res.iterations;
      dec.corrected = res.corrected;
      dec.final_weight = res.final_weight;
      dec.bits = res.bits;
      dec.score = NoScore;
    end else begin
      ref_hard_result_t res;
      int unsigned zeros;
      plane = new[rr.r.req.plane_beats];
      foreach (plane[b]) plane[b] = rr.r.planes[b];
      zeros = zero_count(plane, j.profile.n_bits());
      if (first_read && zeros <= s.erased_thresh) begin
        dec.erased = 1;
        rr.decodes[key] = dec;
        return dec;
      end
      res = ref_hard_decode(j.profile, plane, s.max_iter, s.thresh);
      dec.converged = res.converged;
      dec.iterations = res.iterations;
      dec.corrected = res.corrected;
      dec.initial_weight = res.initial_weight;
      dec.final_weight = res.final_weight;
      dec.bits = res.bits;
      if (history[h].score_sel == 0) dec.score = int'(res.initial_weight);
      else begin
        dec.score = int'(j.profile.n_bits()) - 2 * int'(zeros);
        if (dec.score < 0) dec.score = -dec.score;
      end
    end
    if (dec.converged) dec.crc_ok = ref_payload_crc_ok(j.profile, dec.bits);
    rr.decodes[key] = dec;
    return dec;
  endfunction

  function automatic bit offsets_in_range(offsets_t o, settings_t s);
    for (int k = 0; k < NumOffsets; k++) begin
      if (int'(o[k]) < s.offset_min || int'(o[k]) > s.offset_max) return 0;
    end
    return 1;
  endfunction

  // Offsets moved by a common shift, or out of range when a value leaves the byte
  function automatic bit offsets_moved(offsets_t o, int delta, output offsets_t moved);
    moved = o;
    for (int k = 0; k < NumOffsets; k++) begin
      int v;
      v = int'(o[k]) + delta;
      if (v < -128 || v > 127) return 0;
      moved[k] = OffsetW'(v);
    end
    return 1;
  endfunction

  // Replays the escalation rule over a job's reads under one branch
  class ref_replay;
    ref_job j;
    ref_branch b;
    int k;
    int n;
    bit stop;
    action_t act;
    ref_decode last_dec;
    int last_read;
    offsets_t best;
    int best_score;
    int last_score;

    function new(ref_job job, ref_branch branch);
      j = job;
      b = branch;
      k = 0;
      n = 0;
      stop = 0;
      act.kind = ActWait;
      act.offsets = '0;
      act.strobes = 0;
      act.spacing = 0;
      act.step = StepNone;
      act.cpl = '0;
      act.has_log = 0;
      act.log_code = ErrNone;
      act.log_info = '0;
      act.update_optional = 0;
      act.to_stripe = 0;
      act.decode_count = 0;
      act.soft_count = 0;
      act.hard_iter = 0;
      act.hard_corr = 0;
      act.soft_iter = 0;
      act.soft_corr = 0;
      act.timeouts = 0;
      act.last_decoded = -1;
      act.update_read = -1;
      last_dec = null;
      last_read = -1;
      best_score = NoScore;
    endfunction

    function settings_t pol();
      int sel;
      sel = k < b.policy_sel.size() ? b.policy_sel[k] : b.policy_sel[$];
      return history[sel];
    endfunction

    function void finish(status_e status, step_e step, offsets_t offsets);
      act.kind = ActFinish;

      // A job that names a stripe goes to rebuild instead, which decides its outcome
      if (j.desc.stripe_width != 0 && status inside {StatusUncorrectable, StatusFlashError}) begin
        act.to_stripe = 1;
      end
      act.cpl = '0;
      act.cpl.tag = j.desc.tag;
      act.cpl.status = status;
      act.cpl.step = step;
      act.cpl.reads = ReadsW'(n);
      act.cpl.offsets = offsets;
      stop = 1;
    endfunction

    // End the job after its last decode failed or the budget ran out
    function void give_up();
      rr_finish_last();
    endfunction

    function void rr_finish_last();
      ref_read rr;
      rr = j.reads[last_read];
      finish(StatusUncorrectable, step_e'(rr.r.req.strobes > 1 ? StepSoftDecode : step_of(last_read
             )), rr.r.req.offsets);
      act.cpl.iterations = IterW'(last_dec.iterations);
      act.cpl.corrected = CorrW'(last_dec.corrected);
      act.cpl.syndrome_weight = SyndW'(last_dec.final_weight);
    endfunction

    step_e read_steps[$];

    function step_e step_of(int index);
      return read_steps[index];
    endfunction

    // Make or consume one read; returns 1 when the replay stops here
    function bit read(offsets_t offsets, int strobes, int spacing, step_e step);
      ref_read rr;
      ref_decode dec;
      int h;
      if (k == j.reads.size()) begin
        act.kind = ActRead;
        act.offsets = offsets;
        act.strobes = strobes;
        act.spacing = spacing;
        act.step = step;
        stop = 1;
        return 1;
      end
      rr = j.reads[k];
      if (rr.r.req.offsets != offsets || int'(rr.r.req.strobes) != strobes ||
          int'(rr.r.req.spacing) != spacing) begin
        act.kind = ActInvalid;
        stop = 1;
        return 1;
      end
      read_steps.push_back(step);
      k++;
      n++;

      // Flash errors and timeouts end the job
      if (k > b.timed_out.size()) begin
        act.kind = ActWait;
        stop = 1;
        return 1;
      end
      if (b.timed_out[k-1]) begin
        finish(StatusFlashError, step, offsets);
        act.has_log  = 1;
        act.log_code = ErrReadTimeout;
        act.log_info = {11'b0, rr.r.req.read_tag};
        act.timeouts++;
        return 1;
      end
      if (rr.r.outcome == ReadPending || rr.r.outcome == ReadDropped) begin
        act.kind = ActWait;
        stop = 1;
        return 1;
      end
      if (rr.r.outcome == ReadErrorBeat) begin
        finish(StatusFlashError, step, offsets);
        act.has_log  = 1;
        act.log_code = ErrFlashResponse;
        act.log_info = {11'b0, rr.r.req.read_tag};
        return 1;
      end
      if (rr.r.outcome == ReadWrongLength) begin
        finish(StatusFlashError, step, offsets);
        act.has_log  = 1;
        act.log_code = ErrPlaneLength;
        act.log_info = {8'b0, 3'(rr.r.fault.plane), rr.r.req.read_tag};
        return 1;
      end

      // Decode under the branch's settings
      h   = b.decode_sel[k-1];
      dec = decode_of(j, rr, h, k == 1);
      if (dec.erased) begin
        finish(StatusErased, StepFirstRead, offsets);
        return 1;
      end
      act.decode_count++;
      if (dec.is_soft) begin
        act.soft_count++;
        act.soft_iter += dec.iterations;
        act.soft_corr += dec.corrected;
      end else begin
        act.hard_iter += dec.iterations;
        act.hard_corr += dec.corrected;
      end
      last_dec = dec;
      last_read = k - 1;
      act.last_decoded = k - 1;
      if (dec.converged && rr.write_errors > 0) begin
        finish(StatusWriteError, step, offsets);
        if (step != StepFirstRead && dec.crc_ok) begin
          act.update_read = k - 1;
          act.update_optional = 1;
        end
        act.cpl.iterations = IterW'(dec.iterations);
        act.cpl.corrected  = CorrW'(dec.corrected);
        return 1;
      end
      if (dec.converged && dec.crc_ok) begin
        finish(StatusOk, step, offsets);
        act.cpl.iterations = IterW'(dec.iterations);
        act.cpl.corrected  = CorrW'(dec.corrected);
        if (step != StepFirstRead) act.update_read = k - 1;
        return 1;
      end
      last_score = dec.score;
      if (!dec.is_soft && dec.score < best_score) begin
        best_score = dec.score;
        best = offsets;
      end
      return 0;
    endfunction

    // Walk the escalation steps until the branch needs a read it has not seen
    function void run();
      offsets_t first;
      bit hist_read;
      settings_t s;

      // First read at the tracker's offsets on a hit
      first = b.first_hit ? b.first_offsets : j.desc.offsets;
      if (read(first, 1, 0, StepFirstRead)) return;

      // History offset
      s = pol();
      hist_read = 0;
      if (b.hist_hit && b.hist_offsets != first && n < int'(j.budget)) begin
        hist_read = 1;
        if (read(b.hist_offsets, 1, 0, StepHistory)) return;
      end

      // Retry table
      for (int e = 0; e < int'(pol().retry_count); e++) begin
        offsets_t entry;
        s = pol();
        if (int'(j.budget) - n <= int'(ValleyMin) + 1) break;
        entry = s.retry[j.desc.page_type][e];
        if (entry == first || (hist_read && entry == b.hist_offsets)) continue;
        if (read(entry, 1, 0, StepRetry)) return;
      end

      // Valley search from the best point
      begin
        offsets_t point, minus, plus, next;
        int score, minus_score, plus_score, dir, valley_reads;
        bit have_minus, have_plus;
        point = best;
        score = best_score;
        valley_reads = 0;
        minus_score = NoScore;
        plus_score = NoScore;
        s = pol();
        have_minus = offsets_moved(point, -int'(s.valley_step), minus) &&
            offsets_in_range(minus, s);
        if (have_minus && int'(j.budget) - n > 1 && valley_reads < int'(s.valley_max)) begin
          valley_reads++;
          if (read(minus, 1, 0, StepValley)) return;
          minus_score = last_score;
        end
        s = pol();
        have_plus = offsets_moved(point, int'(s.valley_step), plus) && offsets_in_range(plus, s);
        if (have_plus && int'(j.budget) - n > 1 && valley_reads < int'(s.valley_max)) begin
          valley_reads++;
          if (read(plus, 1, 0, StepValley)) return;
          plus_score = last_score;
        end
        if (minus_score < score || plus_score < score) begin
          dir   = minus_score <= plus_score ? -1 : 1;
          point = dir < 0 ? minus : plus;
          score = dir < 0 ? minus_score : plus_score;
          forever begin
            s = pol();
            if (!offsets_moved(point, dir * int'(s.valley_step), next)) break;
            if (!offsets_in_range(next, s)) break;
            if (!(int'(j.budget) - n > 1 && valley_reads < int'(s.valley_max))) break;
            valley_reads++;
            if (read(next, 1, 0, StepValley)) return;
            if (last_score < score) begin
              point = next;
              score = last_score;
            end else begin
              break;
            end
          end
        end
      end

      // Soft read and soft decode
      s = pol();
      if (n < int'(j.budget)) begin
        if (read(best, int'(s.soft_strobes), int'(s.soft_spacing), StepSoftRead)) begin
          if (act.kind == ActFinish && act.cpl.step == StepSoftRead &&
              act.cpl.status inside {StatusOk, StatusWriteError}) begin
            act.cpl.step = StepSoftDecode;
          end
          return;
        end
      end
      give_up();
    endfunction
  endclass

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

  // Replay one branch
  function automatic action_t replay(ref_job j, ref_branch b);
    ref_replay r;
    r = new(j, b);
    r.run();
    return r.act;
  endfunction

  // Offsets a lookup in [from, to] may answer for a job's key, and whether it may miss
  function automatic void trk_options(ref_job j, longint unsigned from, longint unsigned to,
                                      output bit may_miss, output offsets_t values[$]);
    trk_update cands[$];
    bit definite[$];
    bit sure_hit;
    values.delete();

    // Updates of completed jobs
    if (trk_done.exists(j.trk_key)) begin
      foreach (trk_done[j.trk_key][u]) cands.push_back(trk_done[j.trk_key][u]);
    end

    // Updates that live jobs of the key may already have made
    if (trk_live.exists(j.trk_key)) begin
      foreach (trk_live[j.trk_key][i]) begin
        ref_job other;
        other = trk_live[j.trk_key][i];
        if (other == j || other.completed || other.dropped) continue;
        foreach (other.branches[x]) begin
          action_t   a;
          ref_branch probe;
          probe = other.branches[x].copy();
          while (probe.timed_out.size() < other.reads.size()) begin
            probe.timed_out.push_back(0);
            probe.decode_sel.push_back(history.size() - 1);
          end
          a = replay(other, probe);
          if (a.kind == ActFinish && a.update_read >= 0) begin
            trk_update u;
            u = new;
            u.offsets = other.reads[a.update_read].r.req.offsets;
            u.low = other.reads[a.update_read].r.end_cycle;
            u.high = Never;
            cands.push_back(u);
          end
        end
      end
    end

    // An update surely landed when its window closed before the lookup began
    foreach (cands[u])
    definite.push_back(
        cands[u].high != Never && cands[u].high < from &&
        (trk_clear_cycle == 0 || cands[u].low > trk_clear_cycle + ClearSlack));
    sure_hit = 0;
    foreach (cands[u]) begin
      bit superseded;
      bit seen;
      if (cands[u].low >= to) continue;
      if (cands[u].high != Never && cands[u].high < trk_clear_cycle) continue;
      superseded = 0;
      foreach (cands[v]) begin
        if (v != u && definite[v] && cands[v].low > cands[u].high) superseded = 1;
      end
      if (superseded) continue;
      if (definite[u]) sure_hit = 1;
      seen = 0;
      foreach (values[i]) if (values[i] == cands[u].offsets) seen = 1;
      if (!seen) values.push_back(cands[u].offsets);
    end
    may_miss = !sure_hit || !trk_enable ||
        (trk_set_keys.exists(trk_set_of(j.trk_key)) && trk_set_keys[trk_set_of(j.trk_key)].size() >
         TrackerWays) || (trk_clear_cycle != 0 && trk_clear_cycle + ClearSlack > from);
    if (!trk_enable) values.delete();
  endfunction

  // Whether a read may have timed out, and whether it surely did
  function automatic void timeout_options(flash_read r, output bit may, output bit must);
    longint unsigned earliest, latest, span;
    may  = 0;
    must = 0;
    if (read_timeout == 0) return;
    earliest = read_timeout * TimeoutUnit + 1;
    latest = (read_timeout + 1) * TimeoutUnit + host_ctx + member_ctx + 8;
    span = (r.outcome == ReadPending || r.outcome == ReadDropped) ? cycle - r.issue_cycle :
        r.end_cycle - r.issue_cycle;
    if (r.outcome == ReadPending && span >= earliest) begin
      may  = 1;
      must = 1;
    end else if (r.outcome != ReadPending && span > latest) begin
      may  = 1;
      must = 1;
    end else if (span >= earliest) begin
      may = 1;
    end
  endfunction

  // Open the choices that an observation now settles: the latest read's timeout and decode
  // settings, the tracker answers and the settings of the next decision
  function automatic void expand(ref_job j, output ref_branch out[$]);
    int m;
    int dec_options[$];
    int pol_options[$];
    bit tmo_may, tmo_must;
    bit hist_miss;
    offsets_t hist_values[$];
    out.delete();
    m = j.reads.size();
    if (m > 0) begin
      ref_read last;
      last = j.reads[m-1];
      timeout_options(last.r, tmo_may, tmo_must);
      settings_options(last.r.end_cycle == 0 ? cycle : last.r.end_cycle, cycle, dec_options);
      settings_options(last.r.end_cycle == 0 ? cycle : last.r.end_cycle, cycle, pol_options);
    end else begin
      settings_options(j.accept_cycle, cycle, pol_options);
      dec_options.push_back(0);
    end
    if (m == 1) begin
      trk_options(j, j.reads[0].r.end_cycle, cycle, hist_miss, hist_values);
      if (hist_values.size() > 0) j.hist_may_hit = 1;
    end
    foreach (j.branches[x]) begin
      ref_branch base;
      base = j.branches[x];
      for (int t = 0; t < 2; t++) begin
        if (m == 0 && t == 1) continue;
        if (m > 0 && base.timed_out.size() >= m && t == 1) continue;
        if (m > 0 && base.timed_out.size() < m) begin
          if (t == 1 && !tmo_may) continue;
          if (t == 0 && tmo_must) continue;
        end
        foreach (dec_options[d]) begin
          if (m == 0 || base.decode_sel.size() >= m) begin
            if (d > 0) continue;
          end
          foreach (pol_options[p]) begin
            for (int hv = -1; hv < int'(hist_values.size()); hv++) begin
              ref_branch nb;
              if (m != 1 || base.hist_chosen) begin
                if (hv >= 0) continue;
              end else if (hv < 0 && !hist_miss) begin
                continue;
              end
              nb = base.copy();
              if (m > 0 && nb.timed_out.size() < m) begin
                nb.timed_out.push_back(t == 1);
                nb.decode_sel.push_back(dec_options[d]);
              end
              while (nb.policy_sel.size() < m) nb.policy_sel.push_back(pol_options[0]);
              if (nb.policy_sel.size() == m) nb.policy_sel.push_back(pol_options[p]);
              else nb.policy_sel[m] = pol_options[p];
              if (m == 1 && !nb.hist_chosen) begin
                nb.hist_chosen = 1;
                nb.hist_hit = hv >= 0;
                if (hv >= 0) nb.hist_offsets = hist_values[hv];
              end
              if (out.size() < MaxBranches) out.push_back(nb);
            end
          end
        end
      end
    end
  endfunction

  function automatic string action_text(action_t a);
    case (a.kind)
      ActRead:
      return $sformatf(
          "read step %0d offsets 0x%08x strobes %0d spacing %0d",
          a.step,
          a.offsets,
          a.strobes,
          a.spacing
      );
      ActFinish: return $sformatf("completion %s", cpl_text(a.cpl));
      ActWait: return "wait for the outstanding read";
      default: return "no consistent action";
    endcase
  endfunction

  // Keep the span in which a job was surely in recovery: from its second read to the end of
  // its last read. The block may hold the place longer, so the overlap of these spans is a
  // lower bound of the per-die occupancy.
  function automatic void record_recovery(ref_job j);
    longint unsigned to;
    flash_read last;
    if (j.reads.size() < 2) return;
    last = j.reads[$].r;
    to   = last.outcome == ReadPending || last.end_cycle == 0 ? cycle : last.end_cycle;
    recovery_from[int'(j.desc.die)].push_back(j.reads[1].r.issue_cycle);
    recovery_to[int'(j.desc.die)].push_back(to);
  endfunction

  // Largest number of spans of one die that overlap
  function automatic int recovery_peak(int die);
    int peak;
    if (!recovery_from.exists(die)) return 0;
    peak = 0;
    foreach (recovery_from[die][i]) begin
      int n;
      n = 0;
      foreach (recovery_from[die][k]) begin
        if (recovery_from[die][k] <= recovery_from[die][i] &&
            recovery_to[die][k] > recovery_from[die][i]) begin
          n++;
        end
      end
      if (n > peak) peak = n;
    end
    return peak;
  endfunction

  function automatic void check_recovery_limit();
    foreach (recovery_from[die]) begin
      if (recovery_peak(die) > int'(per_die_limit_seen)) begin
        fail($sformatf(
             "read: %0d host contexts of die %0d in recovery at once, limit %0d",
             recovery_peak(
                 die
             ),
             die,
             per_die_limit_seen
             ));
      end
    end
  endfunction

  function automatic void on_read_issue(flash_read r);
    ref_job j;
    ref_read rr;
    ref_branch options[$];
    ref_branch kept[$];
    action_t first_act;
    int ctx;
    ctx = int'(r.req.read_tag.ctx);
    stat_reads++;
    if (r.req.strobes > 1) stat_soft_reads++;

    // Member contexts belong to the stripe model
    if (ctx >= int'(host_ctx)) begin
      if (stripe_hook != null) stripe_hook.member_read(r);
      else fail($sformatf("read: member context %0d reads, and no stripe model is installed", ctx));
      return;
    end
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
    if (r.req.plane_beats != j.profile.plane_beats()) begin
      fail($sformatf(
           "read: tag 0x%04x plane_beats %0d, expected %0d",
           j.desc.tag,
           r.req.plane_beats,
           j.profile.plane_beats()
           ));
    end
    if (j.reads.size() >= int'(j.budget)) begin
      fail($sformatf(
           "read: tag 0x%04x makes read %0d with a budget of %0d",
           j.desc.tag,
           j.reads.size() + 1,
           j.budget
           ));
    end

    // Check the context
    if (j.ctx >= 0 && ctx != j.ctx) begin
      fail($sformatf("read: tag 0x%04x moved from context %0d to %0d", j.desc.tag, j.ctx, ctx));
    end
    j.ctx = ctx;
    if (ctx_read.exists(ctx)) begin
      string old_tag;
      old_tag = tag_text(ctx_read[ctx].req.read_tag);
      fail($sformatf("read: context %0d reads again while read %s is outstanding", ctx, old_tag));
    end
    ctx_read[ctx] = r;
    ctx_job[ctx]  = j;

    // The writes of the previous attempt have all been answered by now
    if (j.reads.size() > 0) j.reads[j.reads.size()-1].write_errors = j.error_resps;

    // Keep the branches whose next read is this one
    expand(j, options);
    if (j.reads.size() == 0) begin
      bit may_miss;
      offsets_t values[$];
      ref_branch with_hits[$];
      trk_options(j, j.accept_cycle, cycle, may_miss, values);
      if (r.req.offsets != j.desc.offsets) stat_hits_min++;
      if (values.size() > 0) stat_hits_max++;
      foreach (options[x]) begin
        if (may_miss) with_hits.push_back(options[x]);
        foreach (values[v]) begin
          ref_branch nb;
          nb = options[x].copy();
          nb.first_hit = 1;
          nb.first_offsets = values[v];
          with_hits.push_back(nb);
        end
      end
      options = with_hits;
    end
    foreach (options[x]) begin
      action_t a;
      a = replay(j, options[x]);
      if (x == 0) first_act = a;
      if (a.kind == ActRead && a.offsets == r.req.offsets && a.strobes == int'(r.req.strobes) &&
          a.spacing == int'(r.req.spacing)) begin
        kept.push_back(options[x]);
      end
    end
    if (kept.size() == 0) begin
      fail($sformatf(
           "read: tag 0x%04x read %0d offsets 0x%08x strobes %0d spacing %0d not allowed; expected %s (%0d choices)",
           j.desc.tag,
           j.reads.size() + 1,
           r.req.offsets,
           r.req.strobes,
           r.req.spacing,
           action_text(
               first_act
           ),
           options.size()
           ));
      kept = options;
    end
    j.branches = kept;

    rr = new;
    rr.r = r;
    rr.index = j.reads.size();
    j.reads.push_back(rr);
  endfunction

  function automatic void on_read_end(flash_read r);
    int ctx;
    ctx = int'(r.req.read_tag.ctx);
    if (ctx_read.exists(ctx) && ctx_read[ctx] == r) ctx_read.delete(ctx);

    // A member read may end after its member was stopped, so its entries may or may not appear
    if (ctx >= int'(host_ctx)) begin
      bit may, must;
      timeout_options(r, may, must);
      if (may) expect_log(ErrReadTimeout, {11'b0, r.req.read_tag}, 1);
      if (r.outcome == ReadErrorBeat) expect_log(ErrFlashResponse, {11'b0, r.req.read_tag}, 1);
      if (r.outcome == ReadWrongLength) begin
        expect_log(ErrPlaneLength, {8'b0, 3'(r.fault.plane), r.req.read_tag}, 1);
      end
      if (stripe_hook != null) stripe_hook.member_read_end(r);
      return;
    end

    // Start counting the writes of the next attempt
    if (ctx_job.exists(
            ctx
        ) && !ctx_job[ctx].completed && ctx_job[ctx].reads.size() > 0 &&
            ctx_job[ctx].reads[$].r == r) begin
      ref_job j;
      j = ctx_job[ctx];
      j.bursts = 0;
      j.error_resps = 0;
      j.resps = 0;
      j.bytes_written = 0;
    end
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
    live_count = 0;
    job_of_row.delete();
    ctx_job.delete();
    ctx_read.delete();
    log_expected.delete();
    log_seen.delete();
    reset_settings();
    if (stripe_hook != null) stripe_hook.reset();
  endfunction

  // Record what a completed job did to the tracker and the statistics
  function automatic void account(ref_job j, ref_branch b, action_t a);
    status_e status;
    status = a.cpl.status;
    stat_hard_iter += a.hard_iter;
    stat_hard_corr += a.hard_corr;
    stat_soft_iter += a.soft_iter;
    stat_soft_corr += a.soft_corr;
    stat_timeouts += a.timeouts;

    // Tracker lookups: one for the first read, one more once the first decode failed
    if (j.reads.size() > 0) stat_lookups++;
    if ((j.reads.size() > 1 || (j.reads.size() == 1 && status == StatusUncorrectable))) begin
      stat_lookups++;
      if (b.hist_hit && j.reads.size() > 1 && j.reads[1].r.req.offsets == b.hist_offsets &&
          b.hist_offsets != j.reads[0].r.req.offsets) begin
        stat_hits_min++;
      end
      if (j.hist_may_hit) stat_hits_max++;
    end

    // Tracker update of a recovery success
    if (a.update_read >= 0) begin
      trk_update u;
      u = new;
      u.offsets = j.reads[a.update_read].r.req.offsets;
      u.low = j.reads[a.update_read].r.end_cycle;
      u.high = a.update_optional ? Never : cycle + UpdateSlack;
      trk_set_keys[trk_set_of(j.trk_key)][j.trk_key] = 1;
      trk_done[j.trk_key].push_back(u);
    end
  endfunction

  // Completion of a job that stripe rebuild decided
  function automatic action_t stripe_outcome(ref_job j, action_t own);
    action_t a;
    a = own;
    if (stripe_hook == null) begin
      a.kind = ActInvalid;
      return a;
    end
    a.cpl.status = stripe_hook.rebuild_status(j);
    a.cpl.step = StepStripe;
    a.cpl.iterations = '0;
    a.cpl.corrected = '0;
    a.cpl.syndrome_weight = '0;
    return a;
  endfunction

  // Predict the completion of a job from what its reads and writes did
  function automatic cpl_t predict(ref_job j, cpl_t seen, output bit ok);
    ref_branch options[$];
    ref_branch kept[$];
    action_t acts[$];
    action_t first_act;
    cpl_t c;
    ok = 1;
    if (j.cause != DescOk) begin
      c = '0;
      c.tag = j.desc.tag;
      c.status = StatusDescError;
      c.step = StepNone;
      return c;
    end
    if (j.reads.size() == 0) begin
      fail($sformatf("cpl: tag 0x%04x completed before its read was issued", j.desc.tag));
      ok = 0;
      return '0;
    end
    if (j.reads.size() > 0) j.reads[$].write_errors = j.error_resps;

    // Keep the branches that end the job as seen
    expand(j, options);
    foreach (options[x]) begin
      action_t a;
      a = replay(j, options[x]);
      if (a.kind == ActFinish && a.to_stripe) a = stripe_outcome(j, a);
      if (x == 0) first_act = a;
      if (a.kind == ActFinish && a.cpl === seen) begin
        kept.push_back(options[x]);
        acts.push_back(a);
      end
    end
    if (kept.size() == 0) begin
      foreach (options[x]) begin
        action_t a;
        a = replay(j, options[x]);
        if (a.kind == ActFinish && a.to_stripe) a = stripe_outcome(j, a);
        if (a.kind == ActFinish) begin
          first_act = a;
          break;
        end
      end
      if (first_act.kind != ActFinish) begin
        fail($sformatf(
             "cpl: tag 0x%04x completed while the model expects %s",
             j.desc.tag,
             action_text(
                 first_act
             )
             ));
        ok = 0;
        return '0;
      end
      return first_act.cpl;
    end

    // Expect the log entry of the outcome, either one where branches differ
    begin
      action_t other;
      bit differ;
      differ = 0;
      foreach (acts[i]) begin
        if (acts[i].has_log != acts[0].has_log || acts[i].log_code != acts[0].log_code ||
            acts[i].log_info != acts[0].log_info) begin
          differ = 1;
          other  = acts[i];
        end
      end
      if (!differ && acts[0].has_log) begin
        expect_log(acts[0].log_code, acts[0].log_info);
      end else if (differ && acts[0].has_log && other.has_log) begin
        expect_log_either(acts[0].log_code, acts[0].log_info, other.log_code, other.log_info);
        // Staging logs the read's own cause even when recovery takes the timeout first
        if (acts[0].log_code == ErrReadTimeout || other.log_code == ErrReadTimeout) begin
          expect_log_either(other.log_code, other.log_info, acts[0].log_code, acts[0].log_info, 1);
        end
      end else if (differ) begin
        if (acts[0].has_log) expect_log(acts[0].log_code, acts[0].log_info, 1);
        if (other.has_log) expect_log(other.log_code, other.log_info, 1);
      end
    end
    j.branches = kept;
    j.final_action = acts[0];
    j.decoded = acts[0].last_decoded >= 0;
    begin
      ref_replay rp;
      rp = new(j, kept[0]);
      rp.run();
      j.read_steps = rp.read_steps;
    end
    if (j.decoded) begin
      j.result = decode_of(
          j,
          j.reads[acts[0].last_decoded],
          kept[0].decode_sel[acts[0].last_decoded],
          acts[0].last_decoded == 0
      );
    end
    account(j, kept[0], acts[0]);
    return acts[0].cpl;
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
      // A rebuilt payload may follow the last attempt's own payload
      if (j.bytes_written != int'(bytes) &&
          !(c.step == StepStripe && j.bytes_written == 2 * int'(bytes))) begin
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
    stat_cpl[c.status]++;
    if (c.status == StatusOk) stat_step[c.step]++;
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
    live_count--;
    j.cpl = c;
    j.cpl_cycle = cycle;
    want = predict(j, c, ok);
    if (!ok) return;
    j.expected_status = want.status;
    if (c !== want) begin
      fail($sformatf("cpl: mismatch\n  seen     %s\n  expected %s", cpl_text(c), cpl_text(want)));
    end
    check_memory(j, c);
    if (stripe_hook != null && j.cause == DescOk) stripe_hook.stripe_done(j, c);
    status_count[c.status]++;
    if (c.status == StatusOk) step_count[c.step]++;
    if (c.status != StatusDescError && int'(c.reads) > int'(max_job_reads)) max_job_reads = c.reads;
    record_recovery(j);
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
    foreach (j.reads[r]) begin
      debug($sformatf(
            "  read %0d: offsets 0x%08x strobes %0d outcome %0d, %0d to %0d, fault %0d",
            r + 1,
            j.reads[r].r.req.offsets,
            j.reads[r].r.req.strobes,
            j.reads[r].r.outcome,
            j.reads[r].r.issue_cycle,
            j.reads[r].r.end_cycle,
            j.reads[r].r.fault.kind
            ));
    end
  endfunction

  // Count the jobs that were taken and have not completed. The count is kept as jobs change,
  // because scanning every job each cycle took a quarter of a read-rate test. A count of zero
  // is checked by the scan, so that a missed change fails rather than ending a wait early.
  function automatic int unsigned live_jobs();
    int unsigned n = 0;
    if (live_count > 0) return live_count;
    foreach (jobs[t]) if (jobs[t].accepted && !jobs[t].completed && !jobs[t].dropped) n++;
    if (n != 0) begin
      fail($sformatf("ref: %0d jobs live, none counted", n));
      live_count = n;
    end
    return n;
  endfunction

  function automatic void check_all_done();
    check_recovery_limit();
    foreach (jobs[t]) begin
      if (jobs[t].dropped) continue;
      if (!jobs[t].accepted) fail($sformatf("end: tag 0x%04x was never taken", t));
      else if (!jobs[t].completed) fail($sformatf("end: tag 0x%04x never completed", t));
    end
  endfunction

endpackage
