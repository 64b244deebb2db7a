// Stripe rebuild reference model

package ks_ref_stripe_pkg;
  import ks_pkg::*;
  import ks_tb_pkg::*;
  import ks_ref_code_pkg::*;
  import ks_ref_pkg::*;

  // One stripe of the case files: members first to first + width - 1 of a codeword set
  class stripe_group;
    int unsigned width;
    int unsigned first;
    ref_profile  profile;
    ref_cw_set   set;

    function void member(int unsigned k, output ref_word_t cw[]);
      set.get(first + k, cw);
    endfunction
  endclass

  // A member as the model follows it, replayed as a job of its own
  class member_run;
    int k;
    int ctx;
    ref_job job;
    bit finished;
    status_e status;
    int reads_after_done;
    longint unsigned first_issue;
    longint unsigned last_end;
  endclass

  // A stripe job once its members are read
  class stripe_run;
    ref_job host;
    member_run members[int];
    int order;
    bit closed;
    bit done;
    bit failed;
    longint unsigned done_cycle;
    longint unsigned first_member_issue;
  endclass

  stripe_run runs[int];
  stripe_run run_order[$];
  member_run member_of_ctx[int];
  stripe_run current;

  // Counts the tests read back
  longint unsigned stat_rebuilds = 0;
  int unsigned stripes_failed = 0;
  int unsigned members_read = 0;
  bit stats_exact = 1;

  // Read a .grp file and its codewords
  function automatic void load_groups(string dir, string name, ref_profile p,
                                      output stripe_group groups[$]);
    int fd;
    int unsigned width, first;
    string line;
    ref_cw_set set;
    groups.delete();
    set = ref_load_cw({dir, "/stripe_", name, ".cw"});
    fd  = ref_open_case({dir, "/stripe_", name, ".grp"});
    while ($fscanf(
        fd, "%d %d", width, first
    ) == 2) begin
      stripe_group g;
      if (width < 2 || width > MaxStripe || first + width > set.count) begin
        $fatal(1, "stripe_%s.grp: group %0d at %0d does not fit", name, width, first);
      end
      g = new;
      g.width = width;
      g.first = first;
      g.profile = p;
      g.set = set;
      groups.push_back(g);
    end
    if (!$feof(fd)) $fatal(1, "stripe_%s.grp: unparsed text after %0d groups", name, groups.size());
    $fclose(fd);
    if (set.beats != p.plane_beats()) begin
      $fatal(1, "stripe_%s.cw: %0d beats a codeword, profile has %0d", name, set.beats,
             p.plane_beats());
    end
  endfunction

  // Payload of member j rebuilt from the other members
  function automatic void rebuild_payload(stripe_group g, int unsigned j,
                                          output byte unsigned data[]);
    int unsigned bytes;
    byte unsigned part[];
    ref_word_t cw[];
    bytes = g.profile.payload_bytes();
    data  = new[bytes];
    foreach (data[i]) data[i] = 0;
    for (int unsigned k = 0; k < g.width; k++) begin
      if (k == j) continue;
      g.member(k, cw);
      ref_payload_bytes(g.profile, cw, part);
      foreach (data[i]) data[i] ^= part[i];
    end

    // Correct the CRC field by the CRC of a zero data part when the width is odd
    if (g.width % 2 == 1) begin
      byte unsigned zeros[];
      logic [31:0] crc;
      zeros = new[bytes - 4];
      foreach (zeros[i]) zeros[i] = 0;
      crc = ref_crc32(zeros);
      for (int i = 0; i < 4; i++) data[bytes-4+i] ^= crc[8*i+:8];
    end
  endfunction

  // Check every group of the case files against the rebuild rule
  function automatic void check_groups(stripe_group groups[$], string what);
    int unsigned rebuilt = 0;
    foreach (groups[g]) begin
      for (int unsigned j = 0; j < groups[g].width; j++) begin
        ref_word_t cw[];
        byte unsigned want[];
        byte unsigned got[];
        groups[g].member(j, cw);
        if (!ref_is_codeword(groups[g].profile, cw)) begin
          fail($sformatf("%s: group %0d member %0d is no codeword", what, g, j));
        end
        if (!ref_payload_crc_ok(groups[g].profile, cw)) begin
          fail($sformatf("%s: group %0d member %0d fails its CRC", what, g, j));
        end
        ref_payload_bytes(groups[g].profile, cw, want);
        rebuild_payload(groups[g], j, got);
        if (got != want) begin
          fail($sformatf("%s: group %0d member %0d does not rebuild from the others", what, g, j));
        end else begin
          rebuilt++;
        end
      end
    end
    note($sformatf("%s: %0d groups, %0d members rebuilt by the model", what, groups.size(), rebuilt
         ));
  endfunction

  function automatic bit read_outstanding(member_run m);
    return m.job.reads.size() > 0 && m.job.reads[$].r.outcome == ReadPending;
  endfunction

  // Decide whether a member's escalation has ended, and how
  function automatic void evaluate(stripe_run run, member_run m);
    ref_branch options[$];
    action_t acts[$];
    if (m.finished || m.job.reads.size() == 0 || read_outstanding(m)) return;
    expand(m.job, options);
    foreach (options[x]) acts.push_back(replay(m.job, options[x]));
    foreach (acts[x]) if (acts[x].kind != ActFinish) return;
    if (acts.size() == 0) return;
    m.finished = 1;
    m.status = acts[0].cpl.status;
    m.job.final_action = acts[0];
    debug($sformatf(
          "stripe: tag 0x%04x member %0d on ctx %0d ends with status %0d after %0d reads",
          run.host.desc.tag,
          m.k,
          m.ctx,
          m.status,
          m.job.reads.size()
          ));

    // Members of a failed stripe may stop early, so their statistics are not counted
    if (!run.failed) account(m.job, options[0], acts[0]);
    else stats_exact = 0;
  endfunction

  // A read on a member context
  function automatic void on_member_read(flash_read r);
    int ctx;
    int k;
    ref_job host;
    stripe_run run;
    member_run m;
    ref_branch options[$];
    ref_branch kept[$];
    ref_read rr;
    action_t first_act;
    ctx = int'(r.req.read_tag.ctx);
    members_read++;
    if (ctx >= int'(host_ctx + member_ctx)) begin
      fail($sformatf("stripe: read on context %0d, past the member contexts", ctx));
      return;
    end
    if (!job_of_row.exists(int'(r.req.row))) begin
      fail($sformatf(
           "stripe: member read for row %0d (%s) belongs to no job",
           r.req.row,
           tag_text(
               r.req.read_tag
           )
           ));
      return;
    end
    host = job_of_row[int'(r.req.row)];
    k = int'(r.req.die) - int'(host.desc.stripe_first_die);
    if (host.desc.stripe_width == 0 || k < 0 || k >= int'(host.desc.stripe_width) ||
        k == int'(host.desc.member_index)) begin
      fail($sformatf(
           "stripe: member read die %0d row %0d is no member of tag 0x%04x (width %0d, index %0d, first die %0d)",
           r.req.die,
           r.req.row,
           host.desc.tag,
           host.desc.stripe_width,
           host.desc.member_index,
           host.desc.stripe_first_die
           ));
      return;
    end
    if (host.dropped) begin
      fail($sformatf("stripe: member read for tag 0x%04x after a reset", host.desc.tag));
      return;
    end
    if (r.req.cw_index != host.desc.cw_index || r.req.page_type != host.desc.page_type ||
        r.req.plane_beats != host.profile.plane_beats()) begin
      fail($sformatf(
           "stripe: member %0d of tag 0x%04x reads cw %0d page %0d beats %0d, expected %0d %0d %0d",
           k,
           host.desc.tag,
           r.req.cw_index,
           r.req.page_type,
           r.req.plane_beats,
           host.desc.cw_index,
           host.desc.page_type,
           host.profile.plane_beats()
           ));
    end

    // Open the stripe, after checking the previous one has let go of its members
    if (!runs.exists(int'(host.desc.tag))) begin
      run = new;
      run.host = host;
      run.order = run_order.size();
      run.first_member_issue = cycle;
      if (current != null) begin
        foreach (current.members[i]) begin
          member_run old;
          old = current.members[i];
          if (read_outstanding(old)) begin
            fail($sformatf(
                 "stripe: tag 0x%04x starts its members while member %0d of tag 0x%04x still reads",
                 host.desc.tag,
                 old.k,
                 current.host.desc.tag
                 ));
          end else if (!old.finished && !current.failed) begin
            fail($sformatf(
                 "stripe: tag 0x%04x starts its members before member %0d of tag 0x%04x has ended",
                 host.desc.tag,
                 old.k,
                 current.host.desc.tag
                 ));
          end
        end
        current.closed = 1;
      end
      runs[int'(host.desc.tag)] = run;
      run_order.push_back(run);
      current = run;
      note($sformatf(
           "stripe: tag 0x%04x (width %0d, index %0d) starts its member reads",
           host.desc.tag,
           host.desc.stripe_width,
           host.desc.member_index
           ));
    end
    run = runs[int'(host.desc.tag)];
    if (run.closed) begin
      fail($sformatf(
           "stripe: member %0d of tag 0x%04x reads after the next stripe started", k, host.desc.tag
           ));
    end
    if (host.completed && !run.failed) begin
      fail($sformatf(
           "stripe: member %0d of tag 0x%04x reads after the job completed OK", k, host.desc.tag));
    end

    // Follow the member as a job of its own
    if (!run.members.exists(k)) begin
      desc_t d;
      m = new;
      m.k = k;
      m.ctx = ctx;
      m.first_issue = cycle;
      m.job = new;
      d = host.desc;
      d.tag = '0;
      d.die = r.req.die;
      d.stripe_width = '0;
      d.member_index = MemberW'(k);
      m.job.desc = d;
      m.job.id = -1;
      m.job.profile = host.profile;
      m.job.accepted = 1;
      m.job.accept_cycle = cycle;
      m.job.ctx = ctx;
      m.job.budget = now_set.budget;
      m.job.trk_key = trk_key_of(d);
      begin
        ref_branch b;
        b = new;
        m.job.branches.push_back(b);
      end
      run.members[k] = m;
    end
    m = run.members[k];
    if (m.ctx != ctx) begin
      fail($sformatf(
           "stripe: member %0d of tag 0x%04x moved from context %0d to %0d",
           k,
           host.desc.tag,
           m.ctx,
           ctx
           ));
    end
    if (m.finished && !run.failed) begin
      fail($sformatf(
           "stripe: member %0d of tag 0x%04x reads again after it ended with status %0d",
           k,
           host.desc.tag,
           m.status
           ));
    end
    if (run.done && run.failed) begin
      m.reads_after_done++;
      if (m.reads_after_done > 1) begin
        fail($sformatf(
             "stripe: member %0d of failed tag 0x%04x makes %0d reads after the failure",
             k,
             host.desc.tag,
             m.reads_after_done
             ));
      end
    end

    // Check the context
    if (member_of_ctx.exists(
            ctx
        ) && member_of_ctx[ctx] != m && read_outstanding(
            member_of_ctx[ctx]
        )) begin
      fail($sformatf("stripe: context %0d serves two members at once", ctx));
    end
    member_of_ctx[ctx] = m;
    if (ctx_read.exists(ctx)) begin
      fail($sformatf(
           "stripe: context %0d reads again while %s is outstanding",
           ctx,
           tag_text(
               ctx_read[ctx].req.read_tag
           )
           ));
    end
    ctx_read[ctx] = r;
    if (m.job.reads.size() >= int'(m.job.budget)) begin
      fail($sformatf(
           "stripe: member %0d of tag 0x%04x makes read %0d with a budget of %0d",
           k,
           host.desc.tag,
           m.job.reads.size() + 1,
           m.job.budget
           ));
    end

    // Keep the branches whose next read is this one
    expand(m.job, options);
    if (m.job.reads.size() == 0) begin
      bit may_miss;
      offsets_t values[$];
      ref_branch with_hits[$];
      trk_options(m.job, m.job.accept_cycle, cycle, may_miss, values);
      if (r.req.offsets != m.job.desc.offsets) stat_hits_min++;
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
      a = replay(m.job, options[x]);
      if (x == 0) first_act = a;
      if (a.kind == ActRead && a.offsets == r.req.offsets && a.strobes == int'(r.req.strobes) &&
          a.spacing == int'(r.req.spacing)) begin
        kept.push_back(options[x]);
      end
    end
    if (kept.size() == 0) begin
      fail($sformatf(
           "stripe: member %0d of tag 0x%04x read %0d offsets 0x%08x strobes %0d not allowed; expected %s",
           k,
           host.desc.tag,
           m.job.reads.size() + 1,
           r.req.offsets,
           r.req.strobes,
           action_text(
               first_act
           )
           ));
      kept = options;
    end
    m.job.branches = kept;
    rr = new;
    rr.r = r;
    rr.index = m.job.reads.size();
    m.job.reads.push_back(rr);
  endfunction

  function automatic void on_member_read_end(flash_read r);
    int ctx;
    member_run m;
    ctx = int'(r.req.read_tag.ctx);
    if (!member_of_ctx.exists(ctx)) return;
    m = member_of_ctx[ctx];
    if (m.job.reads.size() == 0 || m.job.reads[$].r != r) return;
    m.last_end = cycle;
    foreach (runs[t]) begin
      if (runs[t].members.exists(m.k) && runs[t].members[m.k] == m) evaluate(runs[t], m);
    end
  endfunction

  // Outcome of a rebuild: it fails once a member has ended other than OK
  function automatic status_e rebuild_status(ref_job j);
    stripe_run run;
    if (!runs.exists(int'(j.desc.tag))) return StatusOk;
    run = runs[int'(j.desc.tag)];
    foreach (run.members[k]) evaluate(run, run.members[k]);
    foreach (run.members[k]) begin
      if (run.members[k].finished && run.members[k].status != StatusOk) return StatusUncorrectable;
    end
    if (j.error_resps > 0) return StatusWriteError;
    return StatusOk;
  endfunction

  // Check a completed stripe job against its members
  function automatic void on_stripe_done(ref_job j, cpl_t c);
    stripe_run run;
    int ok_members;
    run = runs.exists(int'(j.desc.tag)) ? runs[int'(j.desc.tag)] : null;
    if (c.step != StepStripe) begin
      if (run != null) begin
        fail($sformatf(
             "stripe: tag 0x%04x read its members but completed at step %0d", c.tag, c.step));
      end
      return;
    end
    if (run == null) begin
      fail($sformatf("stripe: tag 0x%04x completed at step stripe without a member read", c.tag));
      return;
    end
    run.done = 1;
    run.done_cycle = cycle;
    ok_members = 0;
    foreach (run.members[k])
    if (run.members[k].finished && run.members[k].status == StatusOk) ok_members++;
    if (c.status inside {StatusOk, StatusWriteError}) begin
      stat_rebuilds++;
      if (ok_members != int'(j.desc.stripe_width) - 1) begin
        fail($sformatf(
             "stripe: tag 0x%04x rebuilt OK from %0d members that ended OK, width %0d",
             c.tag,
             ok_members,
             j.desc.stripe_width
             ));
      end
    end else begin
      run.failed = 1;
      stripes_failed++;
      expect_log(ErrStripeMembers, 24'(j.ctx));

      // A stopped member may or may not have made its decode, and a member granted after the
      // failure makes a tracker lookup without a read, so the sums are no longer known
      stats_exact = 0;
    end

    // Count the second tracker lookup as the block makes it: after a failed first decode only
    if (j.reads.size() == 1) begin
      bit first_failed;
      first_failed = j.final_action.decode_count > 0;
      if (first_failed && c.status != StatusUncorrectable) begin
        stat_lookups++;
        if (j.hist_may_hit) stat_hits_max++;
      end else if (!first_failed && c.status == StatusUncorrectable) begin
        stat_lookups--;
        if (j.hist_may_hit) stat_hits_max--;
      end
    end
  endfunction

  // Check no member is left reading at the end of a test
  function automatic void check_members_idle(string what);
    foreach (runs[t]) begin
      foreach (runs[t].members[k]) begin
        if (read_outstanding(runs[t].members[k]) && !runs[t].host.dropped) begin
          fail($sformatf("%s: member %0d of tag 0x%04x still reads", what, k, t));
        end
      end
    end
  endfunction

  function automatic void on_stripe_reset();
    runs.delete();
    run_order.delete();
    member_of_ctx.delete();
    current = null;
    stat_rebuilds = 0;
    stats_exact = 1;
  endfunction

  class stripe_model extends ref_stripe_hook;
    virtual function void member_read(flash_read r);
      on_member_read(r);
    endfunction

    virtual function void member_read_end(flash_read r);
      on_member_read_end(r);
    endfunction

    virtual function status_e rebuild_status(ref_job j);
      return ks_ref_stripe_pkg::rebuild_status(j);
    endfunction

    virtual function void stripe_done(ref_job j, cpl_t c);
      on_stripe_done(j, c);
    endfunction

    virtual function void reset();
      on_stripe_reset();
    endfunction
  endclass

  function automatic void install();
    stripe_model model;
    model = new;
    stripe_hook = model;
    on_stripe_reset();
  endfunction

endpackage
