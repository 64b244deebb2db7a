// Recovery sequencer read number testbench

// The models are updated with blocking assignments in the clocked monitor
/* verilator lint_off BLKSEQ */

module tb_recovery;
  import ks_pkg::*;
  import ks_unit_tb_pkg::*;

  parameter int unsigned NUM_CTX = 264;
  parameter int unsigned HOST_CTX = 256;
  parameter int unsigned NUM_DIES = 128;
  parameter int unsigned NUM_HARD_DEC = 3;

  localparam int unsigned MemberCtx = NUM_CTX - HOST_CTX;
  localparam int unsigned HostsUsed = HOST_CTX < 12 ? HOST_CTX : 12;
  localparam int unsigned ReadyPercent = 75;
  localparam int unsigned GrantDelayMin = 8;
  localparam int unsigned GrantDelayMax = 40;
  localparam int unsigned LatencyMin = 10;
  localparam int unsigned LatencyMax = 60;

  // Timeout sweep ticks of 1,024 cycles: a read expires 2,048 to about 3,100
  // cycles after it issues, so a slow read of 3,500 cycles always expires
  localparam logic [23:0] TimeoutTicks = 24'd2;
  localparam int unsigned SlowLatency = 3500;

  typedef struct {
    longint unsigned due;
    trk_answer_t answer;
  } answer_entry_t;

  typedef struct {
    longint unsigned due;
    stg_event_t event_data;
  } stg_entry_t;

  typedef struct {
    longint unsigned due;
    hard_result_t result;
  } hres_entry_t;

  typedef struct {
    longint unsigned due;
    soft_result_t result;
  } sres_entry_t;

  typedef struct {
    longint unsigned due;
    verdict_t verdict;
  } verd_entry_t;

  typedef struct {
    longint unsigned due;
    ctx_t ctx;
    seq_t seq;
    read_status_e status;
  } read_entry_t;

  logic clk = 1'b0;
  logic rst_n;
  always #5 clk = !clk;

  ks_tb_reset u_reset (
      .clk_i (clk),
      .rst_no(rst_n)
  );

  // Ports
  logic [23:0] read_timeout;
  rec_cfg_t rec_cfg;
  logic job_valid;
  logic job_ready;
  job_t job;
  logic sreq_valid;
  logic sreq_ready;
  slot_req_t sreq;
  logic srel_valid;
  logic srel_ready;
  ctx_t srel_ctx;
  logic sevt_valid;
  logic sevt_ready;
  stg_event_t sevt;
  logic freq_valid;
  logic freq_ready;
  flash_req_t freq;
  logic [NUM_HARD_DEC-1:0] disp_valid;
  logic [NUM_HARD_DEC-1:0] disp_ready;
  hard_disp_t [NUM_HARD_DEC-1:0] disp;
  logic [NUM_HARD_DEC-1:0] hres_valid;
  logic [NUM_HARD_DEC-1:0] hres_ready;
  hard_result_t [NUM_HARD_DEC-1:0] hres;
  logic verd_valid;
  logic verd_ready;
  verdict_t verd;
  logic fin_valid;
  logic fin_ready;
  finish_t fin;
  logic crel_valid;
  logic crel_ready;
  ctx_release_t crel;
  logic trk_lk_valid;
  logic trk_lk_ready;
  trk_lookup_t trk_lk;
  logic trk_ans_valid;
  logic trk_ans_ready;
  trk_answer_t trk_ans;
  logic trk_up_valid;
  logic trk_up_ready;
  trk_update_t trk_up;
  logic sdisp_valid;
  logic sdisp_ready;
  soft_disp_t sdisp;
  logic sres_valid;
  logic sres_ready;
  soft_result_t sres;
  logic rb_valid;
  logic rb_ready;
  job_t rb;
  logic mfin_valid;
  logic mfin_ready;
  finish_t mfin;
  logic mfin_health;
  logic mabort_valid;
  logic mabort_ready;
  ctx_t mabort_ctx;
  logic [CtxW:0] held_ctx;
  rec_stat_t stat;
  logic err_valid;
  err_t err;

  ks_recovery #(
      .NUM_CTX     (NUM_CTX),
      .HOST_CTX    (HOST_CTX),
      .NUM_DIES    (NUM_DIES),
      .NUM_HARD_DEC(NUM_HARD_DEC)
  ) u_dut (
      .clk_i          (clk),
      .rst_ni         (rst_n),
      .erased_thresh_i('0),
      .read_timeout_i (read_timeout),
      .rec_cfg_i      (rec_cfg),
      .job_valid_i    (job_valid),
      .job_ready_o    (job_ready),
      .job_i          (job),
      .sreq_valid_o   (sreq_valid),
      .sreq_ready_i   (sreq_ready),
      .sreq_o         (sreq),
      .srel_valid_o   (srel_valid),
      .srel_ready_i   (srel_ready),
      .srel_ctx_o     (srel_ctx),
      .sevt_valid_i   (sevt_valid),
      .sevt_ready_o   (sevt_ready),
      .sevt_i         (sevt),
      .freq_valid_o   (freq_valid),
      .freq_ready_i   (freq_ready),
      .freq_o         (freq),
      .disp_valid_o   (disp_valid),
      .disp_ready_i   (disp_ready),
      .disp_o         (disp),
      .hres_valid_i   (hres_valid),
      .hres_ready_o   (hres_ready),
      .hres_i         (hres),
      .verd_valid_i   (verd_valid),
      .verd_ready_o   (verd_ready),
      .verd_i         (verd),
      .fin_valid_o    (fin_valid),
      .fin_ready_i    (fin_ready),
      .fin_o          (fin),
      .crel_valid_o   (crel_valid),
      .crel_ready_i   (crel_ready),
      .crel_o         (crel),
      .trk_lk_valid_o (trk_lk_valid),
      .trk_lk_ready_i (trk_lk_ready),
      .trk_lk_o       (trk_lk),
      .trk_ans_valid_i(trk_ans_valid),
      .trk_ans_ready_o(trk_ans_ready),
      .trk_ans_i      (trk_ans),
      .trk_up_valid_o (trk_up_valid),
      .trk_up_ready_i (trk_up_ready),
      .trk_up_o       (trk_up),
      .sdisp_valid_o  (sdisp_valid),
      .sdisp_ready_i  (sdisp_ready),
      .sdisp_o        (sdisp),
      .sres_valid_i   (sres_valid),
      .sres_ready_o   (sres_ready),
      .sres_i         (sres),
      .rb_valid_o     (rb_valid),
      .rb_ready_i     (rb_ready),
      .rb_o           (rb),
      .stres_valid_i  (1'b0),
      .stres_ready_o  (),
      .stres_i        ('0),
      .mfin_valid_o   (mfin_valid),
      .mfin_ready_i   (mfin_ready),
      .mfin_o         (mfin),
      .mfin_health_o  (mfin_health),
      .mabort_valid_i (mabort_valid),
      .mabort_ready_o (mabort_ready),
      .mabort_ctx_i   (mabort_ctx),
      .held_ctx_o     (held_ctx),
      .stat_o         (stat),
      .err_valid_o    (err_valid),
      .err_o          (err)
  );

  string test_name;
  longint unsigned cycle_limit;

  // Test knobs
  int unsigned converge_percent;
  int unsigned crc_percent;
  int unsigned flash_error_percent;
  int unsigned erased_percent;
  int unsigned slow_percent;
  int unsigned abort_percent;
  bit hold_freq;
  bit hold_grant[NUM_CTX];
  bit hold_answer[NUM_CTX];

  // Context model
  bit active[NUM_CTX];
  bit finished[NUM_CTX];
  bit abort_sent[NUM_CTX];
  bit req_open[NUM_CTX];
  seq_t req_seq[NUM_CTX];
  bit granted[NUM_CTX];
  seq_t grant_seq[NUM_CTX];
  bit issued[NUM_CTX];
  bit released[NUM_CTX];
  bit reading[NUM_CTX];
  bit abandoned[NUM_CTX];
  seq_t last_seq[NUM_CTX];
  int unsigned job_reads[NUM_CTX];
  status_e last_status[NUM_CTX];

  // Source queues and the entry each port offers
  job_t job_queue[$];
  answer_entry_t answer_list[$];
  stg_entry_t stg_list[$];
  hres_entry_t hres_list[NUM_HARD_DEC][$];
  sres_entry_t sres_list[$];
  verd_entry_t verd_list[$];
  ctx_t abort_queue[$];
  read_entry_t read_list[$];

  // Counts
  int unsigned jobs_sent = 0;
  int unsigned jobs_finished = 0;
  int unsigned jobs_released = 0;
  int unsigned reads_issued = 0;
  int unsigned seq_checks = 0;
  int unsigned seq_errors = 0;
  int unsigned stops_at_grant = 0;
  int unsigned drains = 0;
  int unsigned timeouts = 0;
  int unsigned wraps = 0;

  function automatic bit is_member(input int c);
    return c >= HOST_CTX;
  endfunction

  function automatic void clear_model();
    for (int c = 0; c < NUM_CTX; c++) begin
      active[c] = 1'b0;
      finished[c] = 1'b0;
      abort_sent[c] = 1'b0;
      req_open[c] = 1'b0;
      granted[c] = 1'b0;
      issued[c] = 1'b0;
      released[c] = 1'b0;
      reading[c] = 1'b0;
      abandoned[c] = 1'b0;
      last_seq[c] = '0;
      job_reads[c] = 0;
      hold_grant[c] = 1'b0;
      hold_answer[c] = 1'b0;
    end
    hold_freq = 1'b0;
    job_queue.delete();
    answer_list.delete();
    stg_list.delete();
    for (int d = 0; d < NUM_HARD_DEC; d++) hres_list[d].delete();
    sres_list.delete();
    verd_list.delete();
    abort_queue.delete();
    read_list.delete();
  endfunction

  function automatic void print_counts();
    $display("[%0d] %0d jobs sent, %0d finished, %0d released, %0d reads, %0d stops at a grant,",
             cycle, jobs_sent, jobs_finished, jobs_released, reads_issued, stops_at_grant);
    $display("[%0d] %0d drains, %0d timeouts, %0d number wraps, %0d read numbers checked", cycle,
             drains, timeouts, wraps, seq_checks);
  endfunction

  function automatic void finish_test();
    print_counts();
    tb_finish(test_name);
  endfunction

  // Build a job for a context. Host jobs share four dies, so that their
  // recovery places run out and contexts wait on the die lists.
  function automatic job_t make_job(input int c);
    job_t j;
    j = '0;
    j.ctx = ctx_t'(c);
    j.die = die_t'(is_member(c) ? $urandom_range(NUM_DIES - 1) : $urandom_range(3));
    j.row = RowAddrW'($urandom);
    j.cw_index = CwIndexW'($urandom);
    j.page_type = PageTypeW'($urandom);
    j.profile = profile_t'($urandom);
    j.gen = gen_t'($urandom);
    j.geom = '{mb: BlockRowW'(2), nb: BlockColW'(8), z: z_t'(32)};
    j.bucket = BucketW'($urandom);
    for (int i = 0; i < NumOffsets; i++) j.offsets[i] = offset_t'($urandom_range(16) - 8);
    j.member_index = MemberW'($urandom);
    return j;
  endfunction

  // Queue a job and note it in the model at once, so that no context gets two
  function automatic void send_job(input int c);
    active[c] = 1'b1;
    finished[c] = 1'b0;
    abort_sent[c] = 1'b0;
    granted[c] = 1'b0;
    issued[c] = 1'b0;
    released[c] = 1'b0;
    job_reads[c] = 0;
    job_queue.push_back(make_job(c));
    jobs_sent++;
  endfunction

  // Stop a running member once
  function automatic void send_abort(input int c);
    if (!is_member(c) || !active[c] || finished[c] || abort_sent[c]) return;
    abort_sent[c] = 1'b1;
    abort_queue.push_back(ctx_t'(c));
  endfunction

  function automatic longint unsigned after(input int unsigned low, input int unsigned high);
    return cycle + longint'($urandom_range(high, low));
  endfunction

  // Check a read at the flash port against the rule of the read number
  function automatic void take_read(input flash_req_t r);
    int c = int'(r.read_tag.ctx);
    seq_t want;
    longint unsigned latency;
    read_status_e status;
    if (c >= NUM_CTX) begin
      tb_fail($sformatf("read of context %0d, outside the %0d contexts", c, NUM_CTX));
      return;
    end
    want = last_seq[c] + 1'b1;
    seq_checks++;
    if (r.read_tag.seq != want) begin
      seq_errors++;
      tb_fail($sformatf("context %0d read carries number %0d, expected %0d", c, r.read_tag.seq, want
              ));
    end
    if (!active[c] || !granted[c] || issued[c] || released[c] || reading[c]) begin
      tb_fail($sformatf("context %0d reads with no open grant", c));
    end else if (r.read_tag.seq != grant_seq[c]) begin
      tb_fail($sformatf(
              "context %0d read carries number %0d, its grant %0d", c, r.read_tag.seq, grant_seq[c]
              ));
    end
    if (r.read_tag.seq == '0) wraps++;
    last_seq[c] = r.read_tag.seq;
    issued[c]   = 1'b1;
    reading[c]  = 1'b1;
    job_reads[c]++;
    reads_issued++;
    latency = chance(slow_percent) ? longint'(SlowLatency) :
        longint'($urandom_range(LatencyMax, LatencyMin));
    status = chance(flash_error_percent) ? ReadFlashError : ReadOk;
    read_list.push_back('{due: cycle + latency, ctx: r.read_tag.ctx, seq: r.read_tag.seq,
                        status: status});
  endfunction

  // Grant a slot request after a while, echoing its number as staging does
  function automatic void take_request(input slot_req_t r);
    int c = int'(r.ctx);
    stg_event_t grant;
    if (req_open[c]) tb_fail($sformatf("context %0d requests slots twice", c));
    if (granted[c] && !issued[c] && !released[c]) begin
      tb_fail($sformatf("context %0d requests slots again before its grant was used or released", c
              ));
    end
    req_open[c] = 1'b1;
    req_seq[c] = r.seq;
    granted[c] = 1'b0;
    grant = '0;
    grant.kind = StgGrant;
    grant.ctx = r.ctx;
    grant.seq = r.seq;
    for (int s = 0; s < 3; s++) grant.slot[s] = slot_t'($urandom_range(MaxSlots - 1));
    grant.status = ReadOk;
    stg_list.push_back('{due: after(GrantDelayMin, GrantDelayMax), event_data: grant});
    if (chance(abort_percent)) send_abort(c);
  endfunction

  function automatic void take_grant(input int c, input seq_t seq);
    if (!req_open[c] || seq != req_seq[c]) tb_fail($sformatf("grant of context %0d unexpected", c));
    req_open[c] = 1'b0;
    granted[c] = 1'b1;
    grant_seq[c] = seq;
    issued[c] = 1'b0;
    released[c] = 1'b0;
  endfunction

  // A release abandons a read in flight. Staging never withdraws a request
  // here, because a release of a context that waits for its grant is an error.
  function automatic void take_release(input int c);
    if (req_open[c]) tb_fail($sformatf("context %0d released while its slot request waits", c));
    if (!granted[c]) tb_fail($sformatf("context %0d released with no grant", c));
    if (granted[c] && !issued[c] && !released[c]) stops_at_grant++;
    released[c] = 1'b1;
    if (reading[c]) abandoned[c] = 1'b1;
  endfunction

  // End the reads whose time has come
  function automatic void end_reads();
    stg_event_t done;
    for (int i = 0; i < read_list.size(); i++) begin
      if (read_list[i].due <= cycle) begin
        int c = int'(read_list[i].ctx);
        done = '0;
        done.ctx = read_list[i].ctx;
        done.seq = read_list[i].seq;
        if (abandoned[c]) begin
          done.kind = StgDrained;
          drains++;
        end else begin
          done.kind   = StgReadDone;
          done.status = read_list[i].status;
          done.zeros  = chance(erased_percent) ? '0 : ZeroCountW'($urandom_range(200, 60));
        end
        reading[c]   = 1'b0;
        abandoned[c] = 1'b0;
        stg_list.push_back('{due: cycle + 1, event_data: done});
        read_list.delete(i);
        i--;
      end
    end
  endfunction

  function automatic hard_result_t hard_outcome(input ctx_t ctx);
    hard_result_t r;
    r.ctx = ctx;
    r.converged = chance(converge_percent);
    r.iterations = IterW'($urandom_range(20, 1));
    r.corrected = r.converged ? CorrW'($urandom_range(300)) : '0;
    r.initial_weight = SyndW'($urandom_range(400, 1));
    r.final_weight = r.converged ? '0 : SyndW'($urandom_range(200, 1));
    return r;
  endfunction

  function automatic soft_result_t soft_outcome(input ctx_t ctx);
    soft_result_t r;
    r.ctx = ctx;
    r.converged = chance(converge_percent);
    r.iterations = IterW'($urandom_range(20, 1));
    r.corrected = r.converged ? CorrW'($urandom_range(300)) : '0;
    r.final_weight = r.converged ? '0 : SyndW'($urandom_range(200, 1));
    return r;
  endfunction

  function automatic void schedule_verdict(input ctx_t ctx);
    verdict_t v;
    v.ctx = ctx;
    v.crc_ok = chance(crc_percent);
    v.write_ok = chance(98);
    verd_list.push_back('{due: after(3, 20), verdict: v});
  endfunction

  function automatic void take_finish(input finish_t f, input bit member_port);
    int c = int'(f.ctx);
    if (c >= NUM_CTX || !active[c] || finished[c]) begin
      tb_fail($sformatf("finish of context %0d, which has no job running", c));
      return;
    end
    if (member_port != is_member(c))
      tb_fail($sformatf("finish of context %0d on the wrong port", c));
    if (32'(f.reads) != job_reads[c]) begin
      tb_fail($sformatf("context %0d finishes with %0d reads, %0d issued", c, f.reads, job_reads[c]
              ));
    end
    finished[c] = 1'b1;
    last_status[c] = f.status;
    jobs_finished++;
  endfunction

  function automatic void take_context_release(input int c);
    if (c >= NUM_CTX || !active[c] || !finished[c] || reading[c]) begin
      tb_fail($sformatf("context %0d released to the intake before its job ended", c));
      return;
    end
    active[c]   = 1'b0;
    req_open[c] = 1'b0;
    jobs_released++;
  endfunction

  // Pick the first entry that is due and not held
  function automatic int first_stg();
    for (int i = 0; i < stg_list.size(); i++) begin
      if (stg_list[i].due <= cycle &&
          !(stg_list[i].event_data.kind == StgGrant && hold_grant[int'(stg_list[i].event_data.ctx)])) begin
        return i;
      end
    end
    return -1;
  endfunction

  function automatic int first_answer();
    for (int i = 0; i < answer_list.size(); i++) begin
      if (answer_list[i].due <= cycle && !hold_answer[int'(answer_list[i].answer.ctx)]) return i;
    end
    return -1;
  endfunction

  // Driver: offer each input at the falling edge and hold it until it is taken
  always @(negedge clk) begin
    int i;
    if (!rst_n) begin
      job_valid = 1'b0;
      trk_ans_valid = 1'b0;
      sevt_valid = 1'b0;
      hres_valid = '0;
      sres_valid = 1'b0;
      verd_valid = 1'b0;
      mabort_valid = 1'b0;
    end else begin
      if (!job_valid && job_queue.size() > 0 && chance(60)) begin
        job = job_queue.pop_front();
        job_valid = 1'b1;
      end
      if (!trk_ans_valid) begin
        i = first_answer();
        if (i >= 0) begin
          trk_ans = answer_list[i].answer;
          trk_ans_valid = 1'b1;
          answer_list.delete(i);
        end
      end
      if (!sevt_valid) begin
        i = first_stg();
        if (i >= 0) begin
          sevt = stg_list[i].event_data;
          sevt_valid = 1'b1;
          stg_list.delete(i);
        end
      end
      for (int d = 0; d < NUM_HARD_DEC; d++) begin
        if (!hres_valid[d] && hres_list[d].size() > 0 && hres_list[d][0].due <= cycle) begin
          hres[d] = hres_list[d].pop_front().result;
          hres_valid[d] = 1'b1;
        end
      end
      if (!sres_valid && sres_list.size() > 0 && sres_list[0].due <= cycle) begin
        sres = sres_list.pop_front().result;
        sres_valid = 1'b1;
      end
      if (!verd_valid && verd_list.size() > 0 && verd_list[0].due <= cycle) begin
        verd = verd_list.pop_front().verdict;
        verd_valid = 1'b1;
      end
      if (!mabort_valid && abort_queue.size() > 0) begin
        mabort_ctx   = abort_queue.pop_front();
        mabort_valid = 1'b1;
      end
    end

    // Random backpressure on every output
    sreq_ready = rst_n && chance(ReadyPercent);
    srel_ready = rst_n && chance(ReadyPercent);
    freq_ready = rst_n && !hold_freq && chance(ReadyPercent);
    for (int d = 0; d < NUM_HARD_DEC; d++) disp_ready[d] = rst_n && chance(ReadyPercent);
    sdisp_ready = rst_n && chance(ReadyPercent);
    fin_ready = rst_n && chance(ReadyPercent);
    mfin_ready = rst_n && chance(ReadyPercent);
    crel_ready = rst_n && chance(ReadyPercent);
    trk_lk_ready = rst_n && chance(ReadyPercent);
    trk_up_ready = rst_n && chance(ReadyPercent);
    rb_ready = rst_n && chance(ReadyPercent);
  end

  // Monitor: apply every handshake to the models at the edge that takes it
  always @(posedge clk) begin
    cycle = cycle + 1;
    if (tb_watchdog(cycle_limit)) finish_test();
    if (rst_n) begin
      if (job_valid && job_ready) job_valid = 1'b0;
      if (trk_ans_valid && trk_ans_ready) trk_ans_valid = 1'b0;
      if (sevt_valid && sevt_ready) begin
        sevt_valid = 1'b0;
        if (sevt.kind == StgGrant) take_grant(int'(sevt.ctx), sevt.seq);
      end
      for (int d = 0; d < NUM_HARD_DEC; d++) begin
        if (hres_valid[d] && hres_ready[d]) begin
          hres_valid[d] = 1'b0;
          if (hres[d].converged) schedule_verdict(hres[d].ctx);
        end
        if (disp_valid[d] && disp_ready[d]) begin
          hres_list[d].push_back('{due: after(4, 30), result: hard_outcome(disp[d].ctx)});
        end
      end
      if (sres_valid && sres_ready) begin
        sres_valid = 1'b0;
        if (sres.converged) schedule_verdict(sres.ctx);
      end
      if (verd_valid && verd_ready) verd_valid = 1'b0;
      if (mabort_valid && mabort_ready) mabort_valid = 1'b0;

      if (trk_lk_valid && trk_lk_ready) begin
        trk_answer_t a;
        a.ctx = trk_lk.ctx;
        a.hit = chance(50);
        for (int o = 0; o < NumOffsets; o++) a.offsets[o] = offset_t'($urandom_range(20) - 10);
        answer_list.push_back('{due: after(2, 12), answer: a});
      end
      if (sreq_valid && sreq_ready) take_request(sreq);
      if (srel_valid && srel_ready) take_release(int'(srel_ctx));
      if (freq_valid && freq_ready) take_read(freq);
      if (sdisp_valid && sdisp_ready) begin
        sres_list.push_back('{due: after(10, 60), result: soft_outcome(sdisp.ctx)});
      end
      if (fin_valid && fin_ready) take_finish(fin, 1'b0);
      if (mfin_valid && mfin_ready) take_finish(mfin, 1'b1);
      if (crel_valid && crel_ready) take_context_release(int'(crel.ctx));
      if (rb_valid && rb_ready) tb_fail($sformatf("context %0d handed to stripe rebuild", rb.ctx));
      if (err_valid && err.code == ErrReadTimeout) timeouts++;
      end_reads();
    end
  end

  task automatic wait_cycles(input int unsigned count);
    repeat (count) @(posedge clk);
  endtask

  task automatic wait_until_released(input int c, input string what);
    longint unsigned start = cycle;
    while (active[c] && cycle - start < 100000) @(posedge clk);
    tb_check(!active[c], $sformatf("%s: context %0d released", what, c));
  endtask

  task automatic wait_all_released(input string what);
    longint unsigned start = cycle;
    while (jobs_released != jobs_sent && cycle - start < 400000) @(posedge clk);
    tb_check(jobs_released == jobs_sent, $sformatf(
             "%s: %0d of %0d jobs finished and released", what, jobs_released, jobs_sent));
  endtask

  task automatic apply_reset(input int unsigned length);
    u_reset.enter();
    clear_model();
    wait_cycles(length);
    u_reset.leave();
    wait_cycles(1);
  endtask

  function automatic void set_quiet_knobs();
    converge_percent = 100;
    crc_percent = 100;
    flash_error_percent = 0;
    erased_percent = 0;
    slow_percent = 0;
    abort_percent = 0;
  endfunction

  // Run one member job to its end, with the read number its read must carry
  task automatic run_member_job(input int c, input string what);
    seq_t want = last_seq[c] + 1'b1;
    int unsigned reads_before = reads_issued;
    send_job(c);
    wait_until_released(c, what);
    tb_check(reads_issued == reads_before + 1 && last_seq[c] == want, $sformatf(
             "%s: context %0d made one read with number %0d (%0d reads, last number %0d)",
             what,
             c,
             want,
             reads_issued - reads_before,
             last_seq[c]
             ));
    tb_check(last_status[c] == StatusOk, $sformatf("%s: context %0d ended OK", what, c));
  endtask

  // Stop a member between its slot request and its grant
  task automatic stop_at_grant(input int c, input string what);
    longint unsigned start;
    int unsigned reads_before = reads_issued;
    int unsigned stops = stops_at_grant;
    hold_grant[c] = 1'b1;
    send_job(c);
    start = cycle;
    while (!req_open[c] && cycle - start < 20000) @(posedge clk);
    tb_check(req_open[c], $sformatf("%s: context %0d requested its slots", what, c));
    send_abort(c);
    wait_cycles(30);
    hold_grant[c] = 1'b0;
    wait_until_released(c, what);
    tb_check(reads_issued == reads_before && stops_at_grant == stops + 1, $sformatf(
             "%s: context %0d stopped at its grant with no read", what, c));
    tb_check(last_status[c] == StatusUncorrectable, $sformatf(
             "%s: context %0d ended UNCORRECTABLE", what, c));
  endtask

  // Stop a member whose read is granted and waits to issue
  task automatic stop_before_issue(input int c, input string what);
    longint unsigned start;
    int unsigned reads_before = reads_issued;
    hold_freq = 1'b1;
    send_job(c);
    start = cycle;
    while (!(granted[c] && active[c]) && cycle - start < 20000) @(posedge clk);
    tb_check(granted[c], $sformatf("%s: context %0d got its grant", what, c));
    wait_cycles(8);
    send_abort(c);
    wait_cycles(30);
    hold_freq = 1'b0;
    wait_until_released(c, what);
    tb_check(reads_issued == reads_before + 1, $sformatf(
             "%s: context %0d issued its granted read", what, c));
    tb_check(last_status[c] == StatusUncorrectable, $sformatf(
             "%s: context %0d ended UNCORRECTABLE", what, c));
  endtask

  // Stop a member while its tracker answer is held
  task automatic stop_at_lookup(input int c, input string what);
    int unsigned reads_before = reads_issued;
    hold_answer[c] = 1'b1;
    send_job(c);
    wait_cycles(40);
    send_abort(c);
    wait_cycles(30);
    hold_answer[c] = 1'b0;
    wait_until_released(c, what);
    tb_check(reads_issued == reads_before, $sformatf("%s: context %0d made no read", what, c));
  endtask

  // Directed stops of members at each point reads_before a read, each followed by a
  // job whose read must carry the next number of the context
  task automatic test_stop();
    set_quiet_knobs();
    for (int round = 0; round < 6; round++) begin
      int c = HOST_CTX + int'($urandom_range(MemberCtx - 1));
      int stops = 1 + int'($urandom_range(2));
      $display("[%0d] round %0d: member context %0d, one read, %0d stops at the grant", cycle,
               round, c, stops);
      run_member_job(c, $sformatf("round %0d first job", round));
      for (int s = 0; s < stops; s++) stop_at_grant(c, $sformatf("round %0d stop %0d", round, s));
      run_member_job(c, $sformatf("round %0d after the stops", round));

      $display("[%0d] round %0d: stops at the lookup and before the issue", cycle, round);
      stop_at_lookup(c, $sformatf("round %0d lookup stop", round));
      run_member_job(c, $sformatf("round %0d after the lookup stop", round));
      stop_before_issue(c, $sformatf("round %0d issue stop", round));
      run_member_job(c, $sformatf("round %0d after the issue stop", round));
    end
  endtask

  // Run random jobs on some host contexts and every member context
  task automatic random_traffic(input int unsigned count, input string what);
    int unsigned start_jobs = jobs_sent;
    longint unsigned start = cycle;
    while (jobs_sent - start_jobs < count && cycle - start < 2000000) begin
      int c;
      if (chance(40)) c = HOST_CTX + int'($urandom_range(MemberCtx - 1));
      else c = int'($urandom_range(HostsUsed - 1));
      if (!active[c]) send_job(c);
      else if (chance(3)) send_abort(c);
      wait_cycles($urandom_range(12));
    end
    $display("[%0d] %s: %0d jobs sent", cycle, what, jobs_sent - start_jobs);
  endtask

  function automatic void set_random_knobs();
    converge_percent = 45;
    crc_percent = 95;
    flash_error_percent = 4;
    erased_percent = 3;
    slow_percent = 0;
    abort_percent = 30;
  endfunction

  task automatic test_random();
    set_random_knobs();
    random_traffic(600, "random");
    wait_all_released("random");
    tb_check(stops_at_grant > 0, $sformatf("random: %0d stops at a grant", stops_at_grant));
    tb_check(wraps > 0, $sformatf("random: read numbers wrapped %0d times", wraps));
  endtask

  // Let some reads outlive the timeout, so that their contexts finish while
  // the read drains
  task automatic test_timeout();
    set_random_knobs();
    slow_percent = 8;
    random_traffic(300, "timeout");
    wait_all_released("timeout");
    tb_check(timeouts > 0 && drains > 0, $sformatf(
             "timeout: %0d timeouts, %0d drains", timeouts, drains));
    tb_check(stops_at_grant > 0, $sformatf("timeout: %0d stops at a grant", stops_at_grant));
  endtask

  // Reset in mid-traffic, after which every context starts again at number 1
  task automatic test_reset();
    int unsigned reads_before;
    set_random_knobs();
    for (int round = 0; round < 4; round++) begin
      $display("[%0d] round %0d: traffic, then reset", cycle, round);
      random_traffic(80 + $urandom_range(60), $sformatf("round %0d", round));
      wait_cycles($urandom_range(200));
      apply_reset(1 + $urandom_range(5));
      jobs_sent = 0;
      jobs_released = 0;
      jobs_finished = 0;
    end
    $display("[%0d] traffic after the last reset", cycle);
    reads_before = reads_issued;
    random_traffic(120, "after reset");
    wait_all_released("after reset");
    tb_check(reads_issued > reads_before, $sformatf(
             "after reset: %0d reads", reads_issued - reads_before));
    tb_check(stops_at_grant > 0, $sformatf("reset: %0d stops at a grant", stops_at_grant));
  endtask

  initial begin
    int unsigned seed;
    if (!$value$plusargs("test=%s", test_name)) test_name = "stop";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("cycles=%d", cycle_limit)) cycle_limit = 4000000;
    void'($urandom(seed));
    show_passes = $test$plusargs("trace");
    $display("test %s, seed %0d, %0d contexts (%0d host), %0d dies, %0d hard decoders", test_name,
             seed, NUM_CTX, HOST_CTX, NUM_DIES, NUM_HARD_DEC);

    // Budget of three reads, no retry table and no valley search, so that
    // escalation goes from the history read to the soft read
    rec_cfg = '0;
    rec_cfg.read_budget = ReadsW'(3);
    rec_cfg.valley_step = OffsetW'(4);
    rec_cfg.score_sel = ScoreSyndrome;
    rec_cfg.offset_min = offset_t'(-64);
    rec_cfg.offset_max = offset_t'(63);
    rec_cfg.per_die = PerDieW'(2);
    rec_cfg.soft_strobes = StrobeW'(3);
    rec_cfg.soft_spacing = SpacingW'(2);
    read_timeout = test_name == "timeout" ? TimeoutTicks : '0;
    set_quiet_knobs();

    u_reset.power_on();
    clear_model();
    apply_reset(4);
    case (test_name)
      "stop": test_stop();
      "random": test_random();
      "timeout": test_timeout();
      "reset": test_reset();
      default: tb_fail($sformatf("unknown test %s", test_name));
    endcase
    tb_check(seq_checks > 0 && seq_errors == 0, $sformatf(
             "%0d read numbers checked, %0d wrong", seq_checks, seq_errors));
    finish_test();
  end

endmodule
