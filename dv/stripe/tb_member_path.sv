// Member path testbench: intake, post-decode check and stripe rebuild

// The models keep their own state with blocking assignments inside clocked
// processes, and drive the DUT inputs with nonblocking assignments
/* verilator lint_off BLKSEQ */
/* verilator lint_off DECLFILENAME */
/* verilator lint_off UNUSEDSIGNAL */
/* verilator lint_off SYNCASYNCNET */

module tb_member_path #(
    parameter int unsigned HOST_CTX   = 16,
    parameter int unsigned MEMBER_CTX = 4,
    parameter int unsigned NUM_DIES   = 32,
    parameter int unsigned MAX_Z      = 128
);
  import ks_pkg::*;
  import ks_unit_tb_pkg::*;

  typedef bit [7:0] bytes_t[];

  localparam int unsigned NumSrc = 3;
  localparam int unsigned DecSrc = 0;
  localparam int unsigned StripeSrc = 2;
  localparam int unsigned AcqLatency = 2;

  class tb_job;
    int unsigned id;
    desc_t desc;
    geom_t geom;
    int unsigned width;
    int unsigned own;
    int unsigned bytes;
    int unsigned beats;
    bytes_t payload[MaxStripe];
    bit retry[MaxStripe];
    ctx_t host_ctx;
    bit done;
  endclass

  class tb_decode;
    ctx_t ctx;
    bytes_t data;
    int unsigned beats;
    longint unsigned due;
  endclass

  // Clock, reset and connections

  logic clk;
  logic rst_n;

  logic desc_valid, desc_ready;
  desc_t desc;
  logic acq_valid, acq_ready;
  profile_t acq_profile;
  logic acq_rsp_valid;
  acquire_rsp_t acq_rsp;
  logic prel_valid, prel_ready;
  profile_t prel_profile;
  logic job_valid, job_ready;
  job_t job;
  logic rej_valid, rej_ready;
  desc_reject_t rej;
  logic crel_valid, crel_ready;
  ctx_release_t crel;
  logic mreq_valid, mreq_ready;
  member_req_t mreq;
  logic mgnt_valid;
  member_gnt_t mgnt;
  logic info_req;
  ctx_t info_ctx;
  ctx_info_t info;
  logic [CtxW:0] host_ctx_used;
  logic intake_err_valid;
  err_t intake_err;

  logic [NumSrc-1:0] pay_valid, pay_ready;
  payload_beat_t [NumSrc-1:0] pay;
  logic verd_valid, verd_ready;
  verdict_t verd;
  logic mpay_valid, mpay_ready;
  payload_beat_t mpay;
  logic mcrc_valid, mcrc_ready;
  member_crc_t mcrc;
  logic fin_valid, fin_ready;
  finish_t fin;
  logic cpl_valid, cpl_ready;
  cpl_t cpl;
  die_t cpl_die;
  logic [RowAddrW-1:0] cpl_row;
  logic [PageTypeW-1:0] cpl_page_type;
  logic [AxiIdW-1:0] awid;
  logic [AddrW-1:0] awaddr;
  logic [7:0] awlen;
  logic [2:0] awsize;
  logic [1:0] awburst;
  logic [3:0] awcache;
  logic [2:0] awprot;
  logic awvalid, awready;
  beat_t wdata;
  logic [BeatBytes-1:0] wstrb;
  logic wlast, wvalid, wready;
  logic [1:0] bresp;
  logic bvalid, bready;
  logic postdec_err_valid;
  err_t postdec_err;

  logic rb_valid, rb_ready;
  job_t rb;
  logic mfin_valid, mfin_ready;
  finish_t mfin;
  logic mabort_valid, mabort_ready;
  ctx_t mabort_ctx;
  logic stres_valid, stres_ready;
  stripe_result_t stres;
  logic rebuild;
  logic stripe_err_valid;
  err_t stripe_err;

  ks_intake #(
      .HOST_CTX  (HOST_CTX),
      .MEMBER_CTX(MEMBER_CTX),
      .NUM_DIES  (NUM_DIES)
  ) u_intake (
      .clk_i          (clk),
      .rst_ni         (rst_n),
      .enable_i       (1'b1),
      .desc_valid_i   (desc_valid),
      .desc_ready_o   (desc_ready),
      .desc_i         (desc),
      .acq_valid_o    (acq_valid),
      .acq_ready_i    (acq_ready),
      .acq_profile_o  (acq_profile),
      .acq_rsp_valid_i(acq_rsp_valid),
      .acq_rsp_i      (acq_rsp),
      .prel_valid_o   (prel_valid),
      .prel_ready_i   (prel_ready),
      .prel_profile_o (prel_profile),
      .job_valid_o    (job_valid),
      .job_ready_i    (job_ready),
      .job_o          (job),
      .rej_valid_o    (rej_valid),
      .rej_ready_i    (rej_ready),
      .rej_o          (rej),
      .crel_valid_i   (crel_valid),
      .crel_ready_o   (crel_ready),
      .crel_i         (crel),
      .mreq_valid_i   (mreq_valid),
      .mreq_ready_o   (mreq_ready),
      .mreq_i         (mreq),
      .mgnt_valid_o   (mgnt_valid),
      .mgnt_o         (mgnt),
      .info_req_i     (info_req),
      .info_ctx_i     (info_ctx),
      .info_o         (info),
      .host_ctx_used_o(host_ctx_used),
      .err_valid_o    (intake_err_valid),
      .err_o          (intake_err)
  );

  ks_postdec #(
      .NUM_SRC (NumSrc),
      .HOST_CTX(HOST_CTX)
  ) u_postdec (
      .clk_i       (clk),
      .rst_ni      (rst_n),
      .pay_valid_i (pay_valid),
      .pay_ready_o (pay_ready),
      .pay_i       (pay),
      .info_req_o  (info_req),
      .info_ctx_o  (info_ctx),
      .info_i      (info),
      .verd_valid_o(verd_valid),
      .verd_ready_i(verd_ready),
      .verd_o      (verd),
      .mpay_valid_o(mpay_valid),
      .mpay_ready_i(mpay_ready),
      .mpay_o      (mpay),
      .mcrc_valid_o(mcrc_valid),
      .mcrc_ready_i(mcrc_ready),
      .mcrc_o      (mcrc),
      .fin_valid_i (fin_valid),
      .fin_ready_o (fin_ready),
      .fin_i       (fin),
      .rej_valid_i (rej_valid),
      .rej_ready_o (rej_ready),
      .rej_i       (rej),
      .cpl_valid_o (cpl_valid),
      .cpl_ready_i (cpl_ready),
      .cpl_o       (cpl),
      .cpl_die_o   (cpl_die),
      .cpl_row_o   (cpl_row),
      .cpl_page_type_o(cpl_page_type),
      .awid_o      (awid),
      .awaddr_o    (awaddr),
      .awlen_o     (awlen),
      .awsize_o    (awsize),
      .awburst_o   (awburst),
      .awcache_o   (awcache),
      .awprot_o    (awprot),
      .awvalid_o   (awvalid),
      .awready_i   (awready),
      .wdata_o     (wdata),
      .wstrb_o     (wstrb),
      .wlast_o     (wlast),
      .wvalid_o    (wvalid),
      .wready_i    (wready),
      .bid_i       ('0),
      .bresp_i     (bresp),
      .bvalid_i    (bvalid),
      .bready_o    (bready),
      .err_valid_o (postdec_err_valid),
      .err_o       (postdec_err)
  );

  ks_stripe #(
      .HOST_CTX  (HOST_CTX),
      .MEMBER_CTX(MEMBER_CTX),
      .NUM_DIES  (NUM_DIES),
      .MAX_Z     (MAX_Z)
  ) u_stripe (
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
      .pay_valid_o   (pay_valid[StripeSrc]),
      .pay_ready_i   (pay_ready[StripeSrc]),
      .pay_o         (pay[StripeSrc]),
      .rebuild_o     (rebuild),
      .err_valid_o   (stripe_err_valid),
      .err_o         (stripe_err)
  );

  // The soft decoder source stays idle
  assign pay_valid[1] = 1'b0;
  assign pay[1] = '0;

  initial clk = 1'b0;
  always #5 clk = !clk;

  ks_tb_reset u_reset (
      .clk_i (clk),
      .rst_no(rst_n)
  );

  // Test state

  string test_name;
  int unsigned seed;
  bit trace;
  longint unsigned cycle_limit;
  int unsigned percent;

  tb_job jobs[$];
  tb_job desc_queue[$];
  int unsigned profile_uses[NumProfiles];
  geom_t profile_geom[NumProfiles];
  profile_t acq_pipe[$];
  longint unsigned acq_due[$];
  tb_decode decodes[$];
  finish_t mfin_queue[$];
  longint unsigned mfin_due[$];
  finish_t fin_queue[$];
  ctx_t crel_queue[$];
  longint unsigned crel_due[$];
  bit [7:0] memory[longint unsigned];
  tb_job member_job[ctx_t];
  int unsigned member_k[ctx_t];
  int unsigned completions;
  int unsigned member_jobs;
  int unsigned member_verdicts;

  function automatic tb_job job_by_row(logic [RowAddrW-1:0] row);
    foreach (jobs[i]) if (jobs[i].desc.row == row) return jobs[i];
    return null;
  endfunction

  function automatic tb_job job_by_ctx(ctx_t ctx);
    foreach (jobs[i]) if (!jobs[i].done && jobs[i].host_ctx == ctx) return jobs[i];
    return null;
  endfunction

  // Build a stripe job and its descriptor
  function automatic tb_job make_job(int unsigned id, int unsigned width, int unsigned own,
                                     profile_t profile, int unsigned mb, int unsigned nb,
                                     int unsigned z);
    tb_job  j = new();
    bytes_t sum;
    j.id = id;
    j.width = width;
    j.own = own;
    j.geom = '{mb: BlockRowW'(mb), nb: BlockColW'(nb), z: z_t'(z)};
    j.bytes = (nb - mb) * z / 8;
    j.beats = (j.bytes + BeatBytes - 1) / BeatBytes;
    sum = new[j.bytes];
    foreach (sum[i]) sum[i] = 0;
    for (int unsigned m = 0; m < width; m++) begin
      bit [31:0] crc;
      j.payload[m] = new[j.bytes];
      for (int unsigned i = 0; i < j.bytes - 4; i++) begin
        j.payload[m][i] = (m == width - 1) ? sum[i] : 8'($urandom);
        sum[i] ^= j.payload[m][i];
      end
      crc = crc32(j.payload[m], j.bytes - 4);
      for (int i = 0; i < 4; i++) j.payload[m][j.bytes-4+i] = crc[8*i+:8];
      j.retry[m] = chance(25);
    end
    j.desc = '0;
    j.desc.tag = tag_t'(16'h5000 + id);
    j.desc.stripe_width = StripeWidthW'(width);
    j.desc.member_index = MemberW'(own);
    j.desc.stripe_first_die = die_t'($urandom_range(NUM_DIES - width));
    j.desc.die = die_t'(32'(j.desc.stripe_first_die) + own);
    j.desc.row = RowAddrW'(1000 + id);
    j.desc.cw_index = CwIndexW'($urandom);
    j.desc.page_type = PageTypeW'($urandom);
    j.desc.profile = profile;
    j.desc.bucket = BucketW'($urandom);
    j.desc.dest = AddrW'(64'h10000 * (id + 1) + 32 * $urandom_range(100));
    j.desc.offsets = offsets_t'($urandom);
    profile_geom[profile] = j.geom;
    return j;
  endfunction

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (tb_watchdog(cycle_limit)) finish_test();
  end

  // Descriptors
  always @(posedge clk) begin
    if (!rst_n) begin
      desc_valid <= 1'b0;
    end else begin
      if (desc_valid && desc_ready) begin
        void'(desc_queue.pop_front());
        desc_valid <= 1'b0;
      end
      if ((!desc_valid || desc_ready) && desc_queue.size() != 0 && chance(percent)) begin
        desc_valid <= 1'b1;
        desc <= desc_queue[0].desc;
      end
    end
  end

  // Profile unit: acquire answers after a fixed latency, use counts
  always @(posedge clk) begin
    if (!rst_n) begin
      acq_ready <= 1'b0;
      acq_rsp_valid <= 1'b0;
      prel_ready <= 1'b0;
    end else begin
      acq_rsp_valid <= 1'b0;
      if (acq_valid && acq_ready) begin
        acq_pipe.push_back(acq_profile);
        acq_due.push_back(cycle + AcqLatency);
      end
      if (acq_due.size() != 0 && acq_due[0] <= cycle) begin
        automatic profile_t p = acq_pipe.pop_front();
        void'(acq_due.pop_front());
        profile_uses[p]++;
        acq_rsp_valid <= 1'b1;
        acq_rsp <= '{ok: 1'b1, gen: gen_t'(p), geom: profile_geom[p]};
      end
      if (prel_valid && prel_ready) begin
        if (profile_uses[prel_profile] == 0) begin
          tb_fail($sformatf("release of profile %0d with no use", prel_profile));
        end else begin
          profile_uses[prel_profile]--;
        end
      end
      acq_ready  <= chance(percent);
      prel_ready <= chance(percent);
    end
  end

  // Recovery: host jobs go to stripe rebuild, member jobs are decoded at once
  always @(posedge clk) begin
    if (!rst_n) begin
      job_ready <= 1'b0;
    end else begin
      if (job_valid && job_ready) begin
        automatic tb_job j = job_by_row(job.row);
        if (j == null) begin
          tb_fail($sformatf("job for unknown row %0d", job.row));
        end else if (32'(job.ctx) < HOST_CTX) begin
          automatic job_t r = job;
          j.host_ctx = job.ctx;
          tb_check(
              job.stripe_width == j.desc.stripe_width &&
                   job.member_index == j.desc.member_index && job.geom == j.geom,
              $sformatf("host job %0d fields", j.id));
          u_rb.push(r);
        end else begin
          automatic int unsigned k = job.member_index;
          automatic tb_decode d = new();
          member_jobs++;
          tb_check(
              job.stripe_width == 0 && k < j.width && k != j.own &&
                   job.die == die_t'(32'(j.desc.stripe_first_die) + k) &&
                   job.profile == j.desc.profile && job.geom == j.geom &&
                   job.offsets == j.desc.offsets && job.bucket == j.desc.bucket &&
                   32'(job.ctx) < HOST_CTX + MEMBER_CTX,
              $sformatf("job %0d member %0d job fields, ctx %0d", j.id, k, job.ctx));
          tb_check(profile_uses[job.profile] >= 2, $sformatf(
                   "member of job %0d holds a profile use of its own", j.id));
          member_job[job.ctx] = j;
          member_k[job.ctx] = k;
          d.ctx = job.ctx;
          d.beats = j.beats;
          d.data = new[j.bytes];
          foreach (d.data[i]) d.data[i] = j.payload[k][i];
          if (j.retry[k]) begin
            automatic int unsigned at = $urandom_range(j.bytes - 1);
            d.data[at] ^= 8'h10;
          end
          d.due = cycle + $urandom_range(40);
          decodes.push_back(d);
        end
      end
      job_ready <= chance(percent);
    end
  end

  // Decoder payloads, in the hard decoders' format
  int unsigned dec_beat;

  always @(posedge clk) begin
    if (!rst_n) begin
      pay_valid[DecSrc] <= 1'b0;
      dec_beat = 0;
    end else begin
      if (pay_valid[DecSrc] && pay_ready[DecSrc]) begin
        pay_valid[DecSrc] <= 1'b0;
        dec_beat++;
        if (dec_beat == decodes[0].beats) begin
          void'(decodes.pop_front());
          dec_beat = 0;
        end
      end
      if ((!pay_valid[DecSrc] || pay_ready[DecSrc]) && decodes.size() != 0 &&
          decodes[0].due <= cycle && chance(
              percent
          )) begin
        automatic tb_decode d = decodes[0];
        pay_valid[DecSrc] <= 1'b1;
        pay[DecSrc] <= '{
            ctx: d.ctx,
            bytes: PayloadBytesW'(d.data.size()),
            last: dec_beat == d.beats - 1,
            data: payload_beat(d.data, dec_beat)
        };
      end
    end
  end

  // Verdicts: a member with a matching CRC finishes, one without decodes again
  always @(posedge clk) begin
    if (!rst_n) begin
      verd_ready <= 1'b0;
    end else begin
      if (verd_valid && verd_ready) begin
        if (32'(verd.ctx) >= HOST_CTX) begin
          automatic tb_job j = member_job[verd.ctx];
          automatic int unsigned k = member_k[verd.ctx];
          member_verdicts++;
          tb_check(verd.write_ok && verd.crc_ok == !j.retry[k], $sformatf(
                   "job %0d member %0d verdict", j.id, k));
          if (verd.crc_ok) begin
            mfin_queue.push_back('{ctx: verd.ctx, status: StatusOk, step: StepFirstRead,
                                 default: '0});
            mfin_due.push_back(cycle + $urandom_range(10));
          end else begin
            // Decode again with the right data
            automatic tb_decode d = new();
            d.ctx   = verd.ctx;
            d.beats = j.beats;
            d.data  = new[j.bytes];
            foreach (d.data[b]) d.data[b] = j.payload[k][b];
            d.due = cycle + $urandom_range(20);
            j.retry[k] = 0;
            decodes.push_back(d);
          end
        end else begin
          automatic tb_job j = job_by_ctx(verd.ctx);
          tb_check(j != null && verd.crc_ok && verd.write_ok, $sformatf(
                   "rebuilt payload verdict of ctx %0d", verd.ctx));
          fin_queue.push_back('{ctx: verd.ctx, die: j.desc.die, row: j.desc.row,
                                page_type: j.desc.page_type, status: StatusOk, step: StepStripe,
                                default: '0});
        end
      end
      verd_ready <= chance(percent);
    end
  end

  // Member finishes to stripe rebuild, host finishes to the completion queue
  always @(posedge clk) begin
    if (!rst_n) begin
      mfin_valid <= 1'b0;
      fin_valid  <= 1'b0;
    end else begin
      if (mfin_valid && mfin_ready) begin
        crel_queue.push_back(mfin.ctx);
        crel_due.push_back(cycle + $urandom_range(5));
        void'(mfin_queue.pop_front());
        void'(mfin_due.pop_front());
        mfin_valid <= 1'b0;
      end
      if ((!mfin_valid || mfin_ready) && mfin_queue.size() != 0 && mfin_due[0] <= cycle) begin
        mfin_valid <= 1'b1;
        mfin <= mfin_queue[0];
      end
      if (fin_valid && fin_ready) begin
        crel_queue.push_back(fin.ctx);
        crel_due.push_back(cycle + $urandom_range(5));
        void'(fin_queue.pop_front());
        fin_valid <= 1'b0;
      end
      if ((!fin_valid || fin_ready) && fin_queue.size() != 0) begin
        fin_valid <= 1'b1;
        fin <= fin_queue[0];
      end
    end
  end

  // Context releases to the intake
  always @(posedge clk) begin
    if (!rst_n) begin
      crel_valid <= 1'b0;
    end else begin
      if (crel_valid && crel_ready) begin
        void'(crel_queue.pop_front());
        void'(crel_due.pop_front());
        crel_valid <= 1'b0;
      end
      if ((!crel_valid || crel_ready) && crel_queue.size() != 0 && crel_due[0] <= cycle) begin
        crel_valid <= 1'b1;
        crel <= '{ctx: crel_queue[0]};
      end
    end
  end

  // Stripe jobs to the stripe unit and its outcomes
  ks_tb_stream_source #(
      .T(job_t)
  ) u_rb (
      .clk_i  (clk),
      .hold_i (!rst_n),
      .valid_o(rb_valid),
      .ready_i(rb_ready),
      .data_o (rb)
  );

  always @(posedge clk) begin
    if (!rst_n) begin
      stres_ready  <= 1'b0;
      mabort_ready <= 1'b0;
    end else begin
      if (stres_valid && stres_ready) begin
        tb_check(stres.ok, $sformatf("stripe outcome of ctx %0d is ok", stres.ctx));
      end
      if (mabort_valid && mabort_ready) tb_fail($sformatf("abort of ctx %0d", mabort_ctx));
      if (stripe_err_valid) tb_fail($sformatf("stripe error %0h", stripe_err.code));
      if (intake_err_valid) tb_fail($sformatf("intake error %0h", intake_err.code));
      if (postdec_err_valid) tb_fail($sformatf("post-decode error %0h", postdec_err.code));
      if (rej_valid) tb_fail("descriptor rejected");
      stres_ready  <= chance(percent);
      mabort_ready <= 1'b1;
    end
  end

  // Completions
  always @(posedge clk) begin
    if (!rst_n) begin
      cpl_ready <= 1'b0;
    end else begin
      if (cpl_valid && cpl_ready) begin
        automatic tb_job j = null;
        foreach (jobs[i]) if (jobs[i].desc.tag == cpl.tag) j = jobs[i];
        tb_check(j != null && !j.done && cpl.status == StatusOk && cpl.step == StepStripe,
                 $sformatf("completion of tag %0h", cpl.tag));
        if (j != null)
          tb_check(cpl_die == j.desc.die && cpl_row == j.desc.row &&
                   cpl_page_type == j.desc.page_type,
                   $sformatf("block of the completion of tag %0h", cpl.tag));
        if (j != null) j.done = 1;
        completions++;
      end
      cpl_ready <= chance(percent);
    end
  end

  // AXI slave memory, answering each burst in order once its data is in
  typedef struct {
    longint unsigned addr;
    int unsigned len;
  } burst_t;

  burst_t aw_q[$];
  beat_t wd_q[$];
  logic [BeatBytes-1:0] ws_q[$];
  int unsigned w_seen;
  int unsigned b_owed;

  always @(posedge clk) begin
    if (!rst_n) begin
      awready <= 1'b0;
      wready  <= 1'b0;
      bvalid  <= 1'b0;
      bresp   <= 2'b00;
      aw_q.delete();
      wd_q.delete();
      ws_q.delete();
      b_owed = 0;
    end else begin
      if (awvalid && awready) aw_q.push_back('{addr: awaddr, len: awlen});
      if (wvalid && wready) begin
        wd_q.push_back(wdata);
        ws_q.push_back(wstrb);
      end
      while (aw_q.size() != 0 && wd_q.size() > aw_q[0].len) begin
        for (int unsigned b = 0; b <= aw_q[0].len; b++) begin
          automatic beat_t d = wd_q.pop_front();
          automatic logic [BeatBytes-1:0] s = ws_q.pop_front();
          for (int i = 0; i < BeatBytes; i++) begin
            if (s[i]) memory[aw_q[0].addr+b*BeatBytes+i] = d[8*i+:8];
          end
        end
        void'(aw_q.pop_front());
        b_owed++;
      end
      if (bvalid && bready) bvalid <= 1'b0;
      if ((!bvalid || bready) && b_owed != 0 && chance(percent)) begin
        bvalid <= 1'b1;
        b_owed--;
      end
      awready <= chance(percent);
      wready  <= chance(percent);
    end
  end

  function automatic void finish_test();
    $display("jobs %0d, member jobs %0d, member verdicts %0d, completions %0d", jobs.size(),
             member_jobs, member_verdicts, completions);
    tb_finish(test_name);
  endfunction

  // Check buffer memory holds each job's own payload, and everything was returned
  task automatic check_end();
    foreach (jobs[i]) begin
      automatic tb_job j = jobs[i];
      automatic bit same = 1;
      tb_check(j.done, $sformatf("job %0d completed", j.id));
      for (int unsigned b = 0; b < j.bytes; b++) begin
        automatic longint unsigned a = j.desc.dest + b;
        if (!memory.exists(a) || memory[a] != j.payload[j.own][b]) same = 0;
      end
      tb_check(same, $sformatf("job %0d rebuilt payload in buffer memory", j.id));
    end
    foreach (profile_uses[p]) begin
      tb_check(profile_uses[p] == 0, $sformatf("profile %0d use count back to 0", p));
    end
    tb_check(host_ctx_used == 0, "host contexts all returned");
  endtask

  task automatic run_jobs(int unsigned count);
    for (int unsigned i = 0; i < count; i++) begin
      automatic int unsigned width = 2 + $urandom_range(i == 0 ? 30 : 9);
      automatic profile_t p = profile_t'(i % NumProfiles);
      automatic int unsigned z = 16 * (2 + $urandom_range(MAX_Z / 16 - 2));
      automatic int unsigned mb = 1 + $urandom_range(5);
      automatic int unsigned nb = mb + 1 + $urandom_range(20);
      automatic tb_job j = make_job(i, width, $urandom_range(width - 1), p, mb, nb, z);
      jobs.push_back(j);
      desc_queue.push_back(j);
    end
    while (completions < count) @(posedge clk);
    repeat (50) @(posedge clk);
  endtask

  initial begin
    u_reset.power_on();
    cycle = 0;
    passed = 0;
    failed = 0;
    completions = 0;
    member_jobs = 0;
    member_verdicts = 0;
    foreach (profile_uses[p]) profile_uses[p] = 0;
    if (!$value$plusargs("test=%s", test_name)) test_name = "member_path";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    trace = $test$plusargs("trace");
    show_passes = trace;
    if (!$value$plusargs("cycles=%d", cycle_limit)) cycle_limit = 1000000;
    void'($urandom(seed));
    percent = 70;
    u_rb.percent = percent;
    $display("test %s, HOST_CTX %0d, MEMBER_CTX %0d, seed %0d", test_name, HOST_CTX, MEMBER_CTX,
             seed);
    repeat (5) @(negedge clk);
    u_reset.release_now();

    case (test_name)
      "member_path": run_jobs(12);
      default: tb_fail({"unknown test ", test_name});
    endcase

    check_end();
    finish_test();
  end

endmodule

/* verilator lint_on SYNCASYNCNET */
/* verilator lint_on UNUSEDSIGNAL */
/* verilator lint_on DECLFILENAME */
/* verilator lint_on BLKSEQ */
