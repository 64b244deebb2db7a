// Stripe rebuild testbench

// The models keep their own state with blocking assignments inside clocked
// processes, and the bus-functional models drive the DUT inputs with
// nonblocking assignments on the same edge
/* verilator lint_off BLKSEQ */
/* verilator lint_off DECLFILENAME */
/* verilator lint_off UNUSEDSIGNAL */
/* verilator lint_off SYNCASYNCNET */

module tb_stripe #(
    parameter int unsigned HOST_CTX   = 256,
    parameter int unsigned MEMBER_CTX = 8,
    parameter int unsigned NUM_DIES   = 128,
    parameter int unsigned MAX_Z      = 256
);
  import ks_pkg::*;
  import ks_unit_tb_pkg::*;

  typedef bit [7:0] bytes_t[];

  // Behaviour of one member context
  typedef enum int {
    PlanOk,
    PlanRetry,
    PlanFail,
    PlanHold,
    PlanLie
  } plan_e;

  class tb_job;
    int unsigned id;
    job_t job;
    int unsigned width;
    int unsigned own;
    int unsigned bytes;
    int unsigned beats;
    bytes_t payload[MaxStripe];
    plan_e plan[MaxStripe];
    int unsigned delay[MaxStripe];
    bit requested[MaxStripe];
    bit counted[MaxStripe];
    bytes_t model;
    bytes_t result;
    bit model_empty;
    bit failed;
    bit ended;
    int unsigned ok_members;
    int unsigned live;
    bit lied;
    bit pending_at_fail;
    int unsigned pending_member;
    int unsigned beats_out;
    longint unsigned last_finish;
    longint unsigned outcome_cycle;
  endclass

  class tb_member;
    tb_job job;
    int unsigned k;
    int unsigned slot;
    ctx_t ctx;
    bit aborted;
    bit finished;
    bit fin_queued;
    longint unsigned fin_time;
    status_e fin_status;
    bit pay_inflight;
    bit pay_scheduled;
    longint unsigned pay_time;
    bit retried;
  endclass

  class tb_payload;
    tb_member member;
    bytes_t data;
    bit report_ok;
    bit good;
    longint unsigned crc_time;
  endclass

  // Clock, reset and DUT ports

  logic clk;
  logic rst_n;
  logic rb_valid;
  logic rb_ready;
  job_t rb;
  logic mreq_valid;
  logic mreq_ready;
  member_req_t mreq;
  logic mgnt_valid;
  member_gnt_t mgnt;
  logic mfin_valid;
  logic mfin_ready;
  finish_t mfin;
  logic mabort_valid;
  logic mabort_ready;
  ctx_t mabort_ctx;
  logic mpay_valid;
  logic mpay_ready;
  payload_beat_t mpay;
  logic mcrc_valid;
  logic mcrc_ready;
  member_crc_t mcrc;
  logic stres_valid;
  logic stres_ready;
  stripe_result_t stres;
  logic pay_valid;
  logic pay_ready;
  payload_beat_t pay;
  logic rebuild;
  logic err_valid;
  err_t err;

  ks_stripe #(
      .HOST_CTX  (HOST_CTX),
      .MEMBER_CTX(MEMBER_CTX),
      .NUM_DIES  (NUM_DIES),
      .MAX_Z     (MAX_Z)
  ) dut (
      .clk_i         (clk),
      .rst_ni        (rst_n),
      .rb_valid_i    (rb_valid),
      .rb_ready_o    (rb_ready),
      .rb_i          (rb),
      .mreq_valid_o  (mreq_valid),
      .mreq_ready_i  (mreq_ready),
      .mreq_o        (mreq),
      .mgnt_valid_i  (mgnt_valid),
      .mgnt_i        (mgnt),
      .mfin_valid_i  (mfin_valid),
      .mfin_ready_o  (mfin_ready),
      .mfin_i        (mfin),
      .mabort_valid_o(mabort_valid),
      .mabort_ready_i(mabort_ready),
      .mabort_ctx_o  (mabort_ctx),
      .mpay_valid_i  (mpay_valid),
      .mpay_ready_o  (mpay_ready),
      .mpay_i        (mpay),
      .mcrc_valid_i  (mcrc_valid),
      .mcrc_ready_o  (mcrc_ready),
      .mcrc_i        (mcrc),
      .stres_valid_o (stres_valid),
      .stres_ready_i (stres_ready),
      .stres_o       (stres),
      .pay_valid_o   (pay_valid),
      .pay_ready_i   (pay_ready),
      .pay_o         (pay),
      .rebuild_o     (rebuild),
      .err_valid_o   (err_valid),
      .err_o         (err)
  );

  initial clk = 1'b0;
  always #5 clk = !clk;

  ks_tb_reset u_reset (
      .clk_i (clk),
      .rst_no(rst_n)
  );

  // Test state

  string test_name;
  string cases_dir;
  int unsigned seed;
  bit trace;
  longint unsigned cycle_limit;

  tb_job jobs_to_send[$];
  tb_job jobs_active[$];
  tb_job jobs_paying[$];
  tb_job all_jobs[$];
  tb_member slots[MEMBER_CTX];
  bit slot_busy[MEMBER_CTX];
  longint unsigned slot_free_time[MEMBER_CTX];
  tb_member grants[$];
  longint unsigned grant_time[$];
  tb_payload pay_queue[$];
  tb_payload crc_queue[$];
  err_t err_seen[$];
  int unsigned rebuilds;
  int unsigned ok_results;
  int unsigned next_job_id;
  int unsigned next_row;
  bit in_reset;

  // Backpressure in percent of cycles with ready or valid high
  int unsigned p_mreq;
  int unsigned p_mpay;
  int unsigned p_mcrc;
  int unsigned p_abort;
  int unsigned p_stres;
  int unsigned p_pay;
  int unsigned delay_max;

  function automatic void seal(ref bytes_t data);
    int unsigned n = data.size();
    bit [31:0] crc = crc32(data, n - 4);
    for (int i = 0; i < 4; i++) data[n-4+i] = crc[8*i+:8];
  endfunction

  function automatic bit crc_matches(bytes_t data);
    int unsigned n = data.size();
    bit [31:0] crc = crc32(data, n - 4);
    return {data[n-1], data[n-2], data[n-3], data[n-4]} == crc;
  endfunction

  // Build a stripe job whose data parts XOR to zero
  function automatic tb_job make_job(int unsigned width, int unsigned own, int unsigned mb,
                                     int unsigned nb, int unsigned z);
    tb_job  j = new();
    bytes_t sum;
    j.id = next_job_id++;
    j.width = width;
    j.own = own;
    j.bytes = (nb - mb) * z / 8;
    j.beats = (j.bytes + BeatBytes - 1) / BeatBytes;
    sum = new[j.bytes];
    foreach (sum[i]) sum[i] = 0;
    for (int unsigned m = 0; m < width; m++) begin
      j.payload[m] = new[j.bytes];
      for (int unsigned i = 0; i < j.bytes - 4; i++) begin
        j.payload[m][i] = (m == width - 1) ? sum[i] : 8'($urandom);
        sum[i] ^= j.payload[m][i];
      end
      seal(j.payload[m]);
      j.plan[m]  = PlanOk;
      j.delay[m] = $urandom_range(delay_max);
    end
    j.job = '0;
    j.job.ctx = ctx_t'((7 * j.id + 3) % HOST_CTX);
    j.job.stripe_width = StripeWidthW'(width);
    j.job.member_index = MemberW'(own);
    j.job.stripe_first_die = die_t'($urandom_range(NUM_DIES - width));
    j.job.die = die_t'(32'(j.job.stripe_first_die) + own);
    j.job.row = RowAddrW'(next_row++);
    j.job.cw_index = CwIndexW'($urandom);
    j.job.page_type = PageTypeW'($urandom);
    j.job.profile = profile_t'($urandom);
    j.job.gen = gen_t'($urandom);
    j.job.geom = '{mb: BlockRowW'(mb), nb: BlockColW'(nb), z: z_t'(z)};
    j.job.bucket = BucketW'($urandom);
    j.job.offsets = offsets_t'($urandom);
    j.model = new[j.bytes];
    j.model_empty = 1;
    return j;
  endfunction

  // Pick a geometry that fits the build, named by its payload shape
  function automatic void pick_geometry(int unsigned which, output int unsigned mb,
                                        output int unsigned nb, output int unsigned z);
    case (which % 8)
      0: begin
        mb = 4;
        nb = 24;
        z  = 32;
      end  // 80 bytes
      1: begin
        mb = 1;
        nb = 2;
        z  = 32;
      end  // 4 bytes, empty data part
      2: begin
        mb = 2;
        nb = 13;
        z  = 48;
      end  // CRC field across two beats
      3: begin
        mb = 12;
        nb = 152;
        z  = MAX_Z;
      end  // 140 columns
      4: begin
        mb = 1;
        nb = 152;
        z  = MAX_Z;
      end  // largest payload
      5: begin
        mb = 3;
        nb = 10;
        z  = 64;
      end  // 56 bytes
      6: begin
        mb = 2;
        nb = 20;
        z  = 144 > MAX_Z ? 112 : 144;
      end
      default: begin
        mb = 6;
        nb = 40;
        z  = 16 * (2 + $urandom_range(MAX_Z / 16 - 2));
      end
    endcase
  endfunction

  function automatic void queue_job(tb_job j);
    jobs_to_send.push_back(j);
    u_rb.push(j.job);
    all_jobs.push_back(j);
    if (trace)
      $display(
          "[%0d] job %0d: ctx %0d width %0d own %0d, %0d bytes",
          cycle,
          j.id,
          j.job.ctx,
          j.width,
          j.own,
          j.bytes
      );
  endfunction

  function automatic tb_job job_by_row(logic [RowAddrW-1:0] row);
    foreach (all_jobs[i]) if (all_jobs[i].job.row == row) return all_jobs[i];
    return null;
  endfunction

  // Fold a member payload into the model after its CRC was reported matching
  function automatic void model_add(tb_job j, int unsigned k, bytes_t data);
    if (j.failed || j.ended || j.counted[k]) return;
    j.counted[k] = 1;
    foreach (j.model[i]) j.model[i] = j.model_empty ? data[i] : j.model[i] ^ data[i];
    j.model_empty = 0;
  endfunction

  // Expected rebuilt payload: the sum, corrected for an odd member count
  function automatic bytes_t model_result(tb_job j);
    bytes_t r = new[j.bytes];
    bytes_t zeros = new[j.bytes];
    bit [31:0] constant;
    foreach (zeros[i]) zeros[i] = 0;
    constant = crc32(zeros, j.bytes - 4);
    foreach (r[i]) r[i] = j.model[i];
    if (j.width % 2 == 1) begin
      for (int i = 0; i < 4; i++) r[j.bytes-4+i] ^= constant[8*i+:8];
    end
    return r;
  endfunction

  // Job stream from recovery

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (tb_watchdog(cycle_limit)) finish_test();
  end

  ks_tb_stream_source #(
      .T(job_t)
  ) u_rb (
      .clk_i  (clk),
      .hold_i (in_reset),
      .valid_o(rb_valid),
      .ready_i(rb_ready),
      .data_o (rb)
  );

  always @(posedge clk) begin
    if (!in_reset && rb_valid && rb_ready) jobs_active.push_back(jobs_to_send.pop_front());
  end

  // Intake: member contexts, grants and releases

  function automatic int free_slot();
    int choices[$];
    for (int s = 0; s < MEMBER_CTX; s++) begin
      if (!slot_busy[s] && slot_free_time[s] <= cycle) choices.push_back(s);
    end
    if (choices.size() == 0) return -1;
    return choices[$urandom_range(choices.size()-1)];
  endfunction

  always @(posedge clk) begin
    if (in_reset) begin
      mreq_ready <= 1'b0;
      mgnt_valid <= 1'b0;
    end else begin
      mgnt_valid <= 1'b0;
      if (mreq_valid && mreq_ready) begin
        automatic tb_job j = job_by_row(mreq.row);
        automatic int s = free_slot();
        automatic tb_member m = new();
        if (j == null) begin
          tb_fail($sformatf("member request for unknown row %0d", mreq.row));
        end else begin
          automatic int unsigned k = mreq.member;
          tb_check(k < j.width && k != j.own && !j.requested[k], $sformatf(
                   "job %0d requests member %0d once", j.id, k));
          tb_check(
              mreq.die == die_t'(32'(j.job.stripe_first_die) + k) &&
                   mreq.row == j.job.row && mreq.cw_index == j.job.cw_index &&
                   mreq.page_type == j.job.page_type && mreq.profile == j.job.profile &&
                   mreq.bucket == j.job.bucket && mreq.offsets == j.job.offsets,
              $sformatf("job %0d member %0d request fields", j.id, k));
          if (j.failed) begin
            tb_check(j.pending_at_fail && j.pending_member == k, $sformatf(
                     "job %0d member %0d requested after the job failed", j.id, k));
            j.pending_at_fail = 0;
          end
          // Members of an earlier job must all have finished
          foreach (all_jobs[i]) begin
            if (all_jobs[i].id < j.id && all_jobs[i].live != 0) begin
              tb_fail($sformatf(
                      "job %0d requested a member while job %0d has %0d running",
                      j.id,
                      all_jobs[i].id,
                      all_jobs[i].live
                      ));
            end
          end
          if (k < MaxStripe) j.requested[k] = 1;
          j.live++;
          m.job = j;
          m.k = k;
          m.slot = s;
          m.ctx = ctx_t'(HOST_CTX + s);
          slot_busy[s] = 1;
          slots[s] = m;
          grants.push_back(m);
          grant_time.push_back(cycle + $urandom_range(1, 5));
          if (trace) $display("[%0d] job %0d member %0d on ctx %0d", cycle, j.id, k, m.ctx);
        end
      end
      if (grants.size() != 0 && grant_time[0] <= cycle) begin
        automatic tb_member m = grants.pop_front();
        void'(grant_time.pop_front());
        mgnt_valid <= 1'b1;
        mgnt <= '{member: MemberW'(m.k), ctx: m.ctx};
        start_member(m);
      end
      mreq_ready <= free_slot() >= 0 && !(mreq_valid && mreq_ready) && chance(p_mreq);
    end
  end

  // Recovery and post-decode models of one member context

  function automatic void queue_payload(tb_member m, bit good, bit report_ok);
    tb_payload p = new();
    p.member = m;
    p.data   = new[m.job.bytes];
    foreach (p.data[i]) p.data[i] = m.job.payload[m.k][i];
    if (!good) begin
      automatic int unsigned at = $urandom_range(m.job.bytes - 1);
      p.data[at] ^= 8'(1 << $urandom_range(7));
    end
    p.good = good;
    p.report_ok = report_ok;
    m.pay_inflight = 1;
    pay_queue.push_back(p);
  endfunction

  function automatic void schedule_finish(tb_member m, status_e status, int unsigned wait_max);
    m.fin_queued = 1;
    m.fin_status = status;
    m.fin_time   = cycle + $urandom_range(wait_max);
  endfunction

  function automatic void start_member(tb_member m);
    m.pay_scheduled = 1;
    m.pay_time = cycle + m.job.delay[m.k];
  endfunction

  // Start each member's first action when its delay has passed
  always @(posedge clk) begin
    if (!in_reset) begin
      for (int s = 0; s < MEMBER_CTX; s++) begin
        automatic tb_member m = slots[s];
        if (slot_busy[s] && m != null && m.pay_scheduled && m.pay_time <= cycle) begin
          m.pay_scheduled = 0;
          if (m.aborted) begin
            // A decode in flight at the abort still delivers its payload
            if (chance(50)) queue_payload(m, 1, 1);
            else schedule_finish(m, StatusUncorrectable, 10);
          end else begin
            case (m.job.plan[m.k])
              PlanOk:    queue_payload(m, 1, 1);
              PlanRetry: queue_payload(m, 0, 0);
              PlanLie:   queue_payload(m, 0, 1);
              PlanFail:  schedule_finish(m, StatusUncorrectable, 5);
              default:   ;
            endcase
          end
        end
      end
    end
  end

  // Member payload beats
  int unsigned beat_index;

  always @(posedge clk) begin
    if (in_reset) begin
      mpay_valid <= 1'b0;
      beat_index = 0;
    end else begin
      if (mpay_valid && mpay_ready) begin
        automatic tb_payload p = pay_queue[0];
        mpay_valid <= 1'b0;
        beat_index++;
        if (beat_index == p.member.job.beats) begin
          void'(pay_queue.pop_front());
          beat_index = 0;
          p.crc_time = cycle + $urandom_range(3);
          crc_queue.push_back(p);
        end
      end
      if ((!mpay_valid || mpay_ready) && pay_queue.size() != 0 && chance(p_mpay)) begin
        automatic tb_payload   p = pay_queue[0];
        automatic int unsigned b = beat_index;
        mpay_valid <= 1'b1;
        mpay <= '{
            ctx: p.member.ctx,
            bytes: PayloadBytesW'(p.member.job.bytes),
            last: b == p.member.job.beats - 1,
            data: payload_beat(p.data, b)
        };
      end
    end
  end

  // Member CRC outcomes, each after its payload
  always @(posedge clk) begin
    if (in_reset) begin
      mcrc_valid <= 1'b0;
    end else begin
      if (mcrc_valid && mcrc_ready) begin
        automatic tb_payload p = crc_queue.pop_front();
        automatic tb_member  m = p.member;
        mcrc_valid <= 1'b0;
        m.pay_inflight = 0;
        tb_check(crc_matches(p.data) == p.good, "generated payload CRC as planned");
        if (p.report_ok) model_add(m.job, m.k, p.data);
        if (p.report_ok) begin
          schedule_finish(m, m.aborted && chance(50) ? StatusUncorrectable : StatusOk, 15);
        end else if (m.aborted) begin
          schedule_finish(m, StatusUncorrectable, 10);
        end else begin
          m.retried = 1;
          m.pay_scheduled = 1;
          m.pay_time = cycle + $urandom_range(delay_max);
          m.job.plan[m.k] = PlanOk;
        end
      end
      if ((!mcrc_valid || mcrc_ready) && crc_queue.size() != 0 && crc_queue[0].crc_time <= cycle &&
          chance(
              p_mcrc
          )) begin
        automatic tb_payload p = crc_queue[0];
        mcrc_valid <= 1'b1;
        mcrc <= '{ctx: p.member.ctx, crc_ok: p.report_ok};
      end
    end
  end

  // Member finishes; the intake frees the context a little later
  tb_member fin_member;

  always @(posedge clk) begin
    if (in_reset) begin
      mfin_valid <= 1'b0;
      fin_member = null;
    end else begin
      if (mfin_valid && mfin_ready) begin
        automatic tb_member m = fin_member;
        automatic tb_job j = m.job;
        mfin_valid <= 1'b0;
        fin_member = null;
        m.finished = 1;
        j.live--;
        slot_busy[m.slot] = 0;
        slot_free_time[m.slot] = cycle + $urandom_range(1, 8);
        if (!j.ended && !j.failed) begin
          if (m.fin_status == StatusOk) begin
            j.ok_members++;
            j.last_finish = cycle;
          end else begin
            j.failed = 1;
            j.pending_at_fail = mreq_valid && job_by_row(mreq.row) == j;
            j.pending_member = mreq.member;
            if (trace) $display("[%0d] job %0d fails at member %0d", cycle, j.id, m.k);
          end
        end
      end
      if (fin_member == null) begin
        for (int s = 0; s < MEMBER_CTX; s++) begin
          automatic tb_member m = slots[s];
          if (fin_member == null && slot_busy[s] && m != null && m.fin_queued && !m.finished &&
              m.fin_time <= cycle && !m.pay_inflight) begin
            fin_member   = m;
            m.fin_queued = 0;
          end
        end
        if (fin_member != null) begin
          mfin_valid <= 1'b1;
          mfin <= '{
              ctx: fin_member.ctx,
              status: fin_member.fin_status,
              step: StepSoftDecode,
              default: '0
          };
        end
      end
    end
  end

  // Member aborts
  always @(posedge clk) begin
    if (in_reset) begin
      mabort_ready <= 1'b0;
    end else begin
      if (mabort_valid && mabort_ready) begin
        automatic int s = int'(mabort_ctx) - int'(HOST_CTX);
        if (s < 0 || s >= MEMBER_CTX || slots[s] == null) begin
          tb_fail($sformatf("abort of context %0d that is no member", mabort_ctx));
        end else begin
          automatic tb_member m = slots[s];
          // A context that finished while its abort waited can be granted again to the
          // request pending at the failure, so a member may see two aborts
          tb_check(
              m.job.failed, $sformatf(
              "abort of ctx %0d (job %0d member %0d) after the job failed", m.ctx, m.job.id, m.k));
          m.aborted = 1;
          if (trace) $display("[%0d] abort job %0d member %0d", cycle, m.job.id, m.k);
          if (!m.finished && !m.fin_queued && !m.pay_inflight && !m.pay_scheduled) begin
            if (chance(40)) begin
              m.pay_scheduled = 1;
              m.pay_time = cycle + $urandom_range(delay_max);
            end else begin
              schedule_finish(m, chance(80) ? StatusUncorrectable : StatusOk, 10);
            end
          end
        end
      end
      mabort_ready <= chance(p_abort);
    end
  end

  // Stripe outcomes, in job order
  always @(posedge clk) begin
    if (in_reset) begin
      stres_ready <= 1'b0;
    end else begin
      if (err_valid) err_seen.push_back(err);
      if (stres_valid && stres_ready) begin
        if (jobs_active.size() == 0) begin
          tb_fail("stripe outcome with no job");
        end else begin
          automatic tb_job j = jobs_active.pop_front();
          automatic bit expect_ok;
          automatic err_code_e expect_code;
          automatic string how;
          j.ended = 1;
          tb_check(stres.ctx == j.job.ctx, $sformatf(
                   "job %0d outcome ctx %0d (expected %0d)", j.id, stres.ctx, j.job.ctx));
          if (j.failed) begin
            expect_ok   = 0;
            expect_code = ErrStripeMembers;
          end else begin
            automatic bytes_t r = model_result(j);
            j.result = r;
            tb_check(j.ok_members == j.width - 1, $sformatf(
                     "job %0d ends after all %0d members", j.id, j.width - 1));
            expect_ok   = crc_matches(r);
            expect_code = ErrRebuildCrc;
            if (!j.lied) begin
              automatic bit same = 1;
              foreach (r[i]) if (r[i] != j.payload[j.own][i]) same = 0;
              tb_check(same && expect_ok, $sformatf(
                       "job %0d model gives back member %0d", j.id, j.own));
            end
          end
          tb_check(stres.ok == expect_ok, $sformatf(
                   "job %0d outcome %s (expected %s)",
                   j.id,
                   stres.ok ? "ok" : "not ok",
                   expect_ok ? "ok" : "not ok"
                   ));
          if (stres.ok) begin
            ok_results++;
            j.outcome_cycle = cycle;
            jobs_paying.push_back(j);
          end else if (err_seen.size() == 0) begin
            tb_fail($sformatf("job %0d failed with no error log entry", j.id));
          end else begin
            automatic err_t e = err_seen.pop_front();
            tb_check(e.code == expect_code && e.info == ErrInfoW'(j.job.ctx), $sformatf(
                     "job %0d error %0h info %0h (expected %0h)", j.id, e.code, e.info, expect_code
                     ));
          end
          how = stres.ok ? "ok" : (j.failed ? "not ok, members failed" : "not ok, rebuilt CRC");
          $display("[%0d] job %0d (width %0d, %0d bytes) ended %s", cycle, j.id, j.width, j.bytes,
                   how);
        end
      end
      stres_ready <= chance(p_stres);
    end
  end

  // Rebuilt payload sink
  always @(posedge clk) begin
    if (in_reset) begin
      pay_ready <= 1'b0;
    end else begin
      if (pay_valid && pay_ready) begin
        if (jobs_paying.size() == 0) begin
          tb_fail("rebuilt payload beat with no ok outcome");
        end else begin
          automatic tb_job j = jobs_paying[0];
          automatic bytes_t r = j.result;
          automatic int unsigned b = j.beats_out;
          automatic bit same = 1;
          // Bytes past the payload are zero
          for (int i = 0; i < BeatBytes; i++) begin
            if (pay.data[8*i+:8] != (b * BeatBytes + i < j.bytes ? r[b*BeatBytes+i] : 8'h00)) begin
              same = 0;
            end
          end
          tb_check(
              same && pay.ctx == j.job.ctx && 32'(pay.bytes) == j.bytes &&
                   pay.last == (b == j.beats - 1),
              $sformatf("job %0d rebuilt beat %0d", j.id, b));
          j.beats_out++;
          if (pay.last) begin
            void'(jobs_paying.pop_front());
            $display(
                "[%0d] job %0d: %0d beats, outcome %0d cycles after the last member, payload %0d cycles after the outcome",
                cycle, j.id, j.beats, j.outcome_cycle - j.last_finish, cycle - j.outcome_cycle);
          end
        end
      end
      pay_ready <= chance(p_pay);
    end
  end

  // Rebuild pulses
  always @(posedge clk) begin
    if (!in_reset) begin
      if (rebuild) rebuilds++;
    end
  end

  // Check the unit stays quiet while reset is applied
  int unsigned reset_edges;

  always @(posedge clk) begin
    reset_edges <= rst_n ? 0 : reset_edges + 1;
    if (!rst_n && reset_edges != 0 &&
        (mreq_valid || mabort_valid || stres_valid || pay_valid || rb_ready || mfin_ready ||
         mpay_ready || mcrc_ready || rebuild || err_valid)) begin
      tb_fail("outputs active in reset");
    end
  end

  // Test flow helpers

  function automatic void set_backpressure(int unsigned percent);
    u_rb.percent = percent;
    p_mreq = percent;
    p_mpay = percent;
    p_mcrc = percent;
    p_abort = percent;
    p_stres = percent;
    p_pay = percent;
  endfunction

  function automatic bit busy_slots();
    foreach (slot_busy[s]) if (slot_busy[s]) return 1;
    return 0;
  endfunction

  task automatic wait_idle(int unsigned quiet);
    int unsigned still = 0;
    while (still < quiet) begin
      @(posedge clk);
      if (jobs_to_send.size() == 0 && jobs_active.size() == 0 && jobs_paying.size() == 0 &&
          pay_queue.size() == 0 && crc_queue.size() == 0 && grants.size() == 0 &&
          !mfin_valid && !mgnt_valid && !mreq_valid && !busy_slots())
        still++;
      else still = 0;
    end
  endtask

  function automatic void finish_test();
    $display("jobs: %0d queued, %0d ok outcomes, %0d rebuild pulses", all_jobs.size(), ok_results,
             rebuilds);
    tb_finish(test_name);
  endfunction

  // Close a test: every job ended, its payload sent, pulses and log entries matched
  task automatic settle();
    wait_idle(200);
    foreach (slot_busy[s]) begin
      if (slot_busy[s]) tb_fail($sformatf("member context %0d still running at the end", s));
    end
    tb_check(rebuilds == ok_results, $sformatf(
             "%0d rebuild pulses for %0d ok outcomes", rebuilds, ok_results));
    tb_check(err_seen.size() == 0, $sformatf("%0d unmatched error log entries", err_seen.size()));
  endtask

  task automatic apply_reset(int unsigned cycles);
    u_reset.enter();
    if (trace) $display("[%0d] reset", cycle);
    in_reset = 1;
    repeat (cycles) @(negedge clk);
    jobs_to_send.delete();
    u_rb.flush();
    jobs_active.delete();
    jobs_paying.delete();
    pay_queue.delete();
    crc_queue.delete();
    grants.delete();
    grant_time.delete();
    err_seen.delete();
    foreach (all_jobs[i]) begin
      all_jobs[i].ended = 1;
      all_jobs[i].live  = 0;
    end
    foreach (slot_busy[s]) begin
      slot_busy[s] = 0;
      slots[s] = null;
      slot_free_time[s] = 0;
    end
    rebuilds = ok_results;
    u_reset.leave();
    in_reset = 0;
    if (trace) $display("[%0d] reset released", cycle);
  endtask

  // Tests

  task automatic test_widths();
    int unsigned widths[$] = '{2, 3, 4, 5, 7, 8, 17, 2, 3, 6};
    foreach (widths[i]) begin
      automatic int unsigned mb, nb, z;
      pick_geometry(i, mb, nb, z);
      queue_job(make_job(widths[i], $urandom_range(widths[i] - 1), mb, nb, z));
      wait_idle(20);
    end
  endtask

  task automatic test_wide();
    for (int i = 0; i < 3; i++) begin
      automatic int unsigned mb, nb, z;
      pick_geometry(i == 2 ? 3 : i * 5, mb, nb, z);
      queue_job(make_job(32, i == 0 ? 0 : (i == 1 ? 31 : 13), mb, nb, z));
    end
    wait_idle(20);
  endtask

  task automatic test_crc_retry();
    for (int i = 0; i < 4; i++) begin
      automatic int unsigned mb, nb, z;
      automatic tb_job j;
      pick_geometry(i, mb, nb, z);
      j = make_job(3 + 2 * i, 1, mb, nb, z);
      j.plan[0] = PlanRetry;
      j.plan[j.width-1] = PlanRetry;
      queue_job(j);
    end
    wait_idle(20);
  endtask

  // A failing member with others still running, and a job queued behind it
  task automatic test_two_fail();
    for (int i = 0; i < 3; i++) begin
      automatic int unsigned mb, nb, z;
      automatic tb_job bad, good;
      pick_geometry(i, mb, nb, z);
      bad = make_job(MEMBER_CTX + 3, 2, mb, nb, z);
      for (int unsigned m = 0; m < bad.width; m++) bad.plan[m] = PlanHold;
      bad.plan[0] = PlanOk;
      bad.plan[1] = PlanFail;
      bad.delay[1] = 40;
      good = make_job(5, 4, mb, nb, z);
      queue_job(bad);
      queue_job(good);
      wait_idle(20);
    end
  endtask

  task automatic test_queued();
    for (int i = 0; i < 4; i++) begin
      automatic int unsigned mb, nb, z;
      automatic int unsigned width = 2 + $urandom_range(9);
      pick_geometry(i + 5, mb, nb, z);
      queue_job(make_job(width, $urandom_range(width - 1), mb, nb, z));
    end
    wait_idle(20);
  endtask

  // A member reported as matching whose CRC field is wrong spoils the rebuild
  task automatic test_rebuild_crc();
    for (int i = 0; i < 3; i++) begin
      automatic int unsigned mb, nb, z;
      automatic tb_job j;
      pick_geometry(i == 2 ? 2 : i, mb, nb, z);
      if (i == 1) begin
        mb = 4;
        nb = 24;
        z  = 32;
      end
      j = make_job(4 + i, 0, mb, nb, z);
      j.plan[2] = PlanLie;
      j.lied = 1;
      queue_job(j);
      queue_job(make_job(3, 1, mb, nb, z));
    end
    wait_idle(20);
  endtask

  // Groups of eight from the generated code cases
  task automatic test_file();
    int fd;
    int count, beats;
    string line;
    beat_t words[$];
    fd = $fopen({cases_dir, "/z32.stripe.cw"}, "r");
    if (fd == 0) begin
      tb_fail({"cannot open ", cases_dir, "/z32.stripe.cw"});
      return;
    end
    void'($fgets(line, fd));
    if ($fscanf(fd, "count %d beats %d\n", count, beats) != 2) begin
      tb_fail("z32.stripe.cw has no count line");
      $fclose(fd);
      return;
    end
    for (int i = 0; i < count * beats; i++) begin
      beat_t w;
      if ($fscanf(fd, "%h\n", w) != 1) begin
        tb_fail("z32.stripe.cw is short");
        $fclose(fd);
        return;
      end
      words.push_back(w);
    end
    $fclose(fd);
    tb_check(count % 8 == 0 && beats == 3, $sformatf(
             "z32.stripe.cw holds %0d planes of %0d beats", count, beats));
    for (int g = 0; g < count / 8; g++) begin
      automatic tb_job j = make_job(8, (3 * g + 1) % 8, 4, 24, 32);
      for (int m = 0; m < 8; m++) begin
        for (int unsigned i = 0; i < j.bytes; i++) begin
          j.payload[m][i] = words[(8*g+m)*beats+i/BeatBytes][8*(i%BeatBytes)+:8];
        end
        tb_check(crc_matches(j.payload[m]), $sformatf("file group %0d member %0d CRC", g, m));
      end
      queue_job(j);
    end
    wait_idle(20);
  endtask

  // Reset while members run, while the rebuilt payload leaves and while aborts drain
  task automatic test_reset_mid();
    for (int i = 0; i < 6; i++) begin
      automatic int unsigned mb, nb, z;
      automatic tb_job j;
      pick_geometry(i == 4 ? 3 : i, mb, nb, z);
      j = make_job(6 + 5 * i, 1, mb, nb, z);
      if (i % 3 == 2) begin
        for (int unsigned m = 0; m < j.width; m++) j.plan[m] = PlanHold;
        j.plan[0] = PlanFail;
      end
      queue_job(j);
      queue_job(make_job(4, 3, mb, nb, z));
      case (i % 3)
        0: begin
          while (!busy_slots()) @(posedge clk);
          repeat ($urandom_range(60)) @(posedge clk);
        end
        1: while (!pay_valid) @(posedge clk);
        default: while (!mabort_valid) @(posedge clk);
      endcase
      $display("[%0d] reset during job %0d", cycle, j.id);
      apply_reset(1 + i);
      queue_job(make_job(5, 2, mb, nb, z));
      wait_idle(20);
    end
  endtask

  task automatic test_random();
    for (int i = 0; i < 24; i++) begin
      automatic int unsigned mb, nb, z;
      automatic int unsigned width = 2 + $urandom_range(30);
      automatic tb_job j;
      pick_geometry($urandom_range(7), mb, nb, z);
      j = make_job(width, $urandom_range(width - 1), mb, nb, z);
      for (int unsigned m = 0; m < width; m++) begin
        automatic int unsigned roll = $urandom_range(99);
        if (m == j.own) continue;
        if (roll < 8) j.plan[m] = PlanRetry;
        else if (roll < 10) j.plan[m] = PlanFail;
        else if (roll < 11) begin
          j.plan[m] = PlanLie;
          j.lied = 1;
        end
      end
      queue_job(j);
      if (chance(40)) wait_idle(5);
    end
    wait_idle(20);
  endtask

  initial begin
    // Give the reset a falling edge before the first clock edge
    u_reset.power_on();
    in_reset = 1;
    cycle = 0;
    passed = 0;
    failed = 0;
    next_job_id = 0;
    next_row = 100;
    rebuilds = 0;
    ok_results = 0;
    foreach (slot_busy[s]) begin
      slot_busy[s] = 0;
      slot_free_time[s] = 0;
    end
    if (!$value$plusargs("cases=%s", cases_dir)) cases_dir = "dv/tests/cases";
    if (!$value$plusargs("test=%s", test_name)) test_name = "widths";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    trace = $test$plusargs("trace");
    show_passes = trace;
    if (!$value$plusargs("cycles=%d", cycle_limit)) cycle_limit = 2000000;
    void'($urandom(seed));
    set_backpressure(test_name == "backpressure" ? 30 : 70);
    delay_max = 60;
    $display("test %s, HOST_CTX %0d, MEMBER_CTX %0d, MAX_Z %0d, seed %0d", test_name, HOST_CTX,
             MEMBER_CTX, MAX_Z, seed);

    repeat (5) @(negedge clk);
    u_reset.release_now();
    in_reset = 0;
    repeat (3) @(negedge clk);

    case (test_name)
      "widths": test_widths();
      "wide": test_wide();
      "crc_retry": test_crc_retry();
      "two_fail": test_two_fail();
      "queued": test_queued();
      "rebuild_crc": test_rebuild_crc();
      "file": test_file();
      "reset_mid": test_reset_mid();
      "random": test_random();
      "backpressure": test_random();
      default: tb_fail({"unknown test ", test_name});
    endcase

    settle();
    tb_check(all_jobs.size() > 0 && ok_results > 0, $sformatf(
             "%0d jobs run, %0d rebuilt", all_jobs.size(), ok_results));
    finish_test();
  end

endmodule

/* verilator lint_on SYNCASYNCNET */
/* verilator lint_on UNUSEDSIGNAL */
/* verilator lint_on DECLFILENAME */
/* verilator lint_on BLKSEQ */
