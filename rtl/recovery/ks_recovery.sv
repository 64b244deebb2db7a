// Recovery sequencer

`include "ks_assert.svh"

module ks_recovery
  import ks_pkg::*;
  import ks_recovery_pkg::*;
#(
    parameter int unsigned NUM_CTX = 264,
    parameter int unsigned HOST_CTX = 256,
    parameter int unsigned NUM_DIES = 128,
    parameter int unsigned NUM_HARD_DEC = 3
) (
    input logic clk_i,
    input logic rst_ni,

    input logic     [ZeroCountW-1:0] erased_thresh_i,
    input logic     [          23:0] read_timeout_i,
    input rec_cfg_t                  rec_cfg_i,

    input  logic job_valid_i,
    output logic job_ready_o,
    input  job_t job_i,

    output logic      sreq_valid_o,
    input  logic      sreq_ready_i,
    output slot_req_t sreq_o,

    output logic srel_valid_o,
    input  logic srel_ready_i,
    output ctx_t srel_ctx_o,

    input  logic       sevt_valid_i,
    output logic       sevt_ready_o,
    input  stg_event_t sevt_i,

    output logic       freq_valid_o,
    input  logic       freq_ready_i,
    output flash_req_t freq_o,

    output logic       [NUM_HARD_DEC-1:0] disp_valid_o,
    input  logic       [NUM_HARD_DEC-1:0] disp_ready_i,
    output hard_disp_t [NUM_HARD_DEC-1:0] disp_o,

    input  logic         [NUM_HARD_DEC-1:0] hres_valid_i,
    output logic         [NUM_HARD_DEC-1:0] hres_ready_o,
    input  hard_result_t [NUM_HARD_DEC-1:0] hres_i,

    input  logic     verd_valid_i,
    output logic     verd_ready_o,
    input  verdict_t verd_i,

    output logic    fin_valid_o,
    input  logic    fin_ready_i,
    output finish_t fin_o,

    output logic         crel_valid_o,
    input  logic         crel_ready_i,
    output ctx_release_t crel_o,

    // Threshold tracker
    output logic        trk_lk_valid_o,
    input  logic        trk_lk_ready_i,
    output trk_lookup_t trk_lk_o,

    input  logic        trk_ans_valid_i,
    output logic        trk_ans_ready_o,
    input  trk_answer_t trk_ans_i,

    output logic        trk_up_valid_o,
    input  logic        trk_up_ready_i,
    output trk_update_t trk_up_o,

    // Soft decoder
    output logic       sdisp_valid_o,
    input  logic       sdisp_ready_i,
    output soft_disp_t sdisp_o,

    input  logic         sres_valid_i,
    output logic         sres_ready_o,
    input  soft_result_t sres_i,

    // Stripe rebuild
    output logic rb_valid_o,
    input  logic rb_ready_i,
    output job_t rb_o,

    input  logic           stres_valid_i,
    output logic           stres_ready_o,
    input  stripe_result_t stres_i,

    output logic    mfin_valid_o,
    input  logic    mfin_ready_i,
    output finish_t mfin_o,
    output logic    mfin_health_o,

    input  logic mabort_valid_i,
    output logic mabort_ready_o,
    input  ctx_t mabort_ctx_i,

    output logic      [CtxW:0] held_ctx_o,
    output rec_stat_t          stat_o,
    output logic               err_valid_o,
    output err_t               err_o
);

  // Registered inputs
  job_entry_t job_in;
  logic job_valid;
  logic job_ready;
  job_entry_t job;
  logic sevt_valid;
  logic sevt_ready;
  stg_event_t sevt;
  logic verd_valid;
  logic verd_ready;
  verdict_t verd;
  logic [NUM_HARD_DEC-1:0] hres_valid;
  logic [NUM_HARD_DEC-1:0] hres_ready;
  hard_result_t [NUM_HARD_DEC-1:0] hres;
  logic ans_valid;
  logic ans_ready;
  trk_answer_t ans;
  logic sres_valid;
  logic sres_ready;
  soft_result_t sres;
  logic stres_valid;
  logic stres_ready;
  stripe_result_t stres;
  logic mabort_valid;
  logic mabort_ready;
  ctx_t mabort_ctx;

  // Internal event sources
  logic expired_valid;
  logic expired_ready;
  read_tag_t expired_tag;
  logic issued_valid;
  ctx_t issued_ctx;
  logic accepted_valid;
  logic accepted_ready;
  ctx_t accepted_ctx;

  // Queue writes from the event pipeline
  logic sreq_push;
  slot_req_t sreq;
  logic rel_push;
  logic rel_staging;
  ctx_t rel_ctx;
  logic disp_push;
  hard_disp_t disp;
  logic sdisp_push;
  soft_disp_t sdisp;
  logic fin_push;
  fin_entry_t fin;
  logic lookup_push;
  trk_lookup_t lookup;
  logic rb_push;
  job_t rb;
  logic enq_valid;
  flash_req_t enq_req;
  logic timer_write;
  ctx_t timer_ctx;
  logic timer_arm;
  seq_t timer_seq;

  // Size the codeword as the job enters, so that the decision only copies it
  assign job_in = '{job: job_i, size: size_job(job_i.geom.nb, job_i.geom.z)};

  // Register every input stream
  ks_reg_slice #(
      .WIDTH($bits(job_entry_t))
  ) u_job_slice (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (job_valid_i),
      .in_ready_o (job_ready_o),
      .in_data_i  (job_in),
      .out_valid_o(job_valid),
      .out_ready_i(job_ready),
      .out_data_o (job)
  );

  ks_reg_slice #(
      .WIDTH($bits(stg_event_t))
  ) u_sevt_slice (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (sevt_valid_i),
      .in_ready_o (sevt_ready_o),
      .in_data_i  (sevt_i),
      .out_valid_o(sevt_valid),
      .out_ready_i(sevt_ready),
      .out_data_o (sevt)
  );

  ks_reg_slice #(
      .WIDTH($bits(verdict_t))
  ) u_verd_slice (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (verd_valid_i),
      .in_ready_o (verd_ready_o),
      .in_data_i  (verd_i),
      .out_valid_o(verd_valid),
      .out_ready_i(verd_ready),
      .out_data_o (verd)
  );

  for (genvar d = 0; d < NUM_HARD_DEC; d++) begin : g_hres_slice
    ks_reg_slice #(
        .WIDTH($bits(hard_result_t))
    ) u_hres_slice (
        .clk_i      (clk_i),
        .rst_ni     (rst_ni),
        .in_valid_i (hres_valid_i[d]),
        .in_ready_o (hres_ready_o[d]),
        .in_data_i  (hres_i[d]),
        .out_valid_o(hres_valid[d]),
        .out_ready_i(hres_ready[d]),
        .out_data_o (hres[d])
    );
  end

  ks_reg_slice #(
      .WIDTH($bits(trk_answer_t))
  ) u_ans_slice (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (trk_ans_valid_i),
      .in_ready_o (trk_ans_ready_o),
      .in_data_i  (trk_ans_i),
      .out_valid_o(ans_valid),
      .out_ready_i(ans_ready),
      .out_data_o (ans)
  );

  ks_reg_slice #(
      .WIDTH($bits(soft_result_t))
  ) u_sres_slice (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (sres_valid_i),
      .in_ready_o (sres_ready_o),
      .in_data_i  (sres_i),
      .out_valid_o(sres_valid),
      .out_ready_i(sres_ready),
      .out_data_o (sres)
  );

  ks_reg_slice #(
      .WIDTH($bits(stripe_result_t))
  ) u_stres_slice (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (stres_valid_i),
      .in_ready_o (stres_ready_o),
      .in_data_i  (stres_i),
      .out_valid_o(stres_valid),
      .out_ready_i(stres_ready),
      .out_data_o (stres)
  );

  ks_reg_slice #(
      .WIDTH(CtxW)
  ) u_mabort_slice (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (mabort_valid_i),
      .in_ready_o (mabort_ready_o),
      .in_data_i  (mabort_ctx_i),
      .out_valid_o(mabort_valid),
      .out_ready_i(mabort_ready),
      .out_data_o (mabort_ctx)
  );

  ks_recovery_core #(
      .NUM_CTX     (NUM_CTX),
      .HOST_CTX    (HOST_CTX),
      .NUM_DIES    (NUM_DIES),
      .NUM_HARD_DEC(NUM_HARD_DEC)
  ) u_core (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .erased_thresh_i (erased_thresh_i),
      .rec_cfg_i       (rec_cfg_i),
      .job_valid_i     (job_valid),
      .job_ready_o     (job_ready),
      .job_i           (job),
      .ans_valid_i     (ans_valid),
      .ans_ready_o     (ans_ready),
      .ans_i           (ans),
      .sevt_valid_i    (sevt_valid),
      .sevt_ready_o    (sevt_ready),
      .sevt_i          (sevt),
      .hres_valid_i    (hres_valid),
      .hres_ready_o    (hres_ready),
      .hres_i          (hres),
      .sres_valid_i    (sres_valid),
      .sres_ready_o    (sres_ready),
      .sres_i          (sres),
      .stres_valid_i   (stres_valid),
      .stres_ready_o   (stres_ready),
      .stres_i         (stres),
      .verd_valid_i    (verd_valid),
      .verd_ready_o    (verd_ready),
      .verd_i          (verd),
      .mabort_valid_i  (mabort_valid),
      .mabort_ready_o  (mabort_ready),
      .mabort_ctx_i    (mabort_ctx),
      .expired_valid_i (expired_valid),
      .expired_ready_o (expired_ready),
      .expired_tag_i   (expired_tag),
      .issued_valid_i  (issued_valid),
      .issued_ctx_i    (issued_ctx),
      .accepted_valid_i(accepted_valid),
      .accepted_ready_o(accepted_ready),
      .accepted_ctx_i  (accepted_ctx),
      .sreq_push_o     (sreq_push),
      .sreq_o          (sreq),
      .rel_push_o      (rel_push),
      .rel_staging_o   (rel_staging),
      .rel_ctx_o       (rel_ctx),
      .disp_push_o     (disp_push),
      .disp_o          (disp),
      .sdisp_push_o    (sdisp_push),
      .sdisp_o         (sdisp),
      .fin_push_o      (fin_push),
      .fin_o           (fin),
      .lookup_push_o   (lookup_push),
      .lookup_o        (lookup),
      .rb_push_o       (rb_push),
      .rb_o            (rb),
      .enq_valid_o     (enq_valid),
      .enq_req_o       (enq_req),
      .timer_write_o   (timer_write),
      .timer_ctx_o     (timer_ctx),
      .timer_arm_o     (timer_arm),
      .timer_seq_o     (timer_seq),
      .held_ctx_o      (held_ctx_o),
      .stat_o          (stat_o),
      .err_valid_o     (err_valid_o),
      .err_o           (err_o)
  );

  ks_recovery_issue #(
      .NUM_CTX (NUM_CTX),
      .NUM_DIES(NUM_DIES)
  ) u_issue (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .enq_valid_i   (enq_valid),
      .enq_req_i     (enq_req),
      .freq_valid_o  (freq_valid_o),
      .freq_ready_i  (freq_ready_i),
      .freq_o        (freq_o),
      .issued_valid_o(issued_valid),
      .issued_ctx_o  (issued_ctx)
  );

  ks_recovery_timer #(
      .NUM_CTX(NUM_CTX)
  ) u_timer (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .read_timeout_i (read_timeout_i),
      .wr_valid_i     (timer_write),
      .wr_ctx_i       (timer_ctx),
      .wr_arm_i       (timer_arm),
      .wr_seq_i       (timer_seq),
      .expired_valid_o(expired_valid),
      .expired_ready_i(expired_ready),
      .expired_tag_o  (expired_tag)
  );

  ks_recovery_out #(
      .NUM_CTX     (NUM_CTX),
      .HOST_CTX    (HOST_CTX),
      .NUM_HARD_DEC(NUM_HARD_DEC)
  ) u_out (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .sreq_push_i     (sreq_push),
      .sreq_i          (sreq),
      .rel_push_i      (rel_push),
      .rel_staging_i   (rel_staging),
      .rel_ctx_i       (rel_ctx),
      .disp_push_i     (disp_push),
      .disp_i          (disp),
      .sdisp_push_i    (sdisp_push),
      .sdisp_i         (sdisp),
      .fin_push_i      (fin_push),
      .fin_i           (fin),
      .lookup_push_i   (lookup_push),
      .lookup_i        (lookup),
      .rb_push_i       (rb_push),
      .rb_i            (rb),
      .accepted_valid_o(accepted_valid),
      .accepted_ready_i(accepted_ready),
      .accepted_ctx_o  (accepted_ctx),
      .sreq_valid_o    (sreq_valid_o),
      .sreq_ready_i    (sreq_ready_i),
      .sreq_o          (sreq_o),
      .srel_valid_o    (srel_valid_o),
      .srel_ready_i    (srel_ready_i),
      .srel_ctx_o      (srel_ctx_o),
      .crel_valid_o    (crel_valid_o),
      .crel_ready_i    (crel_ready_i),
      .crel_o          (crel_o),
      .disp_valid_o    (disp_valid_o),
      .disp_ready_i    (disp_ready_i),
      .disp_o          (disp_o),
      .sdisp_valid_o   (sdisp_valid_o),
      .sdisp_ready_i   (sdisp_ready_i),
      .sdisp_o         (sdisp_o),
      .fin_valid_o     (fin_valid_o),
      .fin_ready_i     (fin_ready_i),
      .fin_o           (fin_o),
      .mfin_valid_o    (mfin_valid_o),
      .mfin_ready_i    (mfin_ready_i),
      .mfin_o          (mfin_o),
      .mfin_health_o   (mfin_health_o),
      .trk_lk_valid_o  (trk_lk_valid_o),
      .trk_lk_ready_i  (trk_lk_ready_i),
      .trk_lk_o        (trk_lk_o),
      .trk_up_valid_o  (trk_up_valid_o),
      .trk_up_ready_i  (trk_up_ready_i),
      .trk_up_o        (trk_up_o),
      .rb_valid_o      (rb_valid_o),
      .rb_ready_i      (rb_ready_i),
      .rb_o            (rb_o)
  );

  `KS_ASSERT_INIT(g_ctx_check, NUM_CTX >= 4 && NUM_CTX <= MaxCtx && HOST_CTX < NUM_CTX)
  `KS_ASSERT_INIT(g_dies_check, NUM_DIES >= 2 && NUM_DIES <= MaxDies)

  // Check the input handshakes
  `KS_ASSERT(job_stable_a, job_valid_i && !job_ready_o |=> $stable(job_i))
  `KS_ASSERT(sevt_stable_a, sevt_valid_i && !sevt_ready_o |=> $stable(sevt_i))
  `KS_ASSERT(verd_stable_a, verd_valid_i && !verd_ready_o |=> $stable(verd_i))
  `KS_ASSERT(ans_stable_a, trk_ans_valid_i && !trk_ans_ready_o |=> $stable(trk_ans_i))
  `KS_ASSERT(sres_stable_a, sres_valid_i && !sres_ready_o |=> $stable(sres_i))
  `KS_ASSERT(stres_stable_a, stres_valid_i && !stres_ready_o |=> $stable(stres_i))
  `KS_ASSERT(mabort_stable_a, mabort_valid_i && !mabort_ready_o |=> $stable(mabort_ctx_i))
  for (genvar d = 0; d < NUM_HARD_DEC; d++) begin : g_hres_check
    `KS_ASSERT(hres_stable_a, hres_valid_i[d] && !hres_ready_o[d] |=> $stable(hres_i[d]))
  end

  `KS_ASSERT_KNOWN(sreq_valid_known_a, sreq_valid_o)
  `KS_ASSERT_KNOWN(srel_valid_known_a, srel_valid_o)
  `KS_ASSERT_KNOWN(crel_valid_known_a, crel_valid_o)
  `KS_ASSERT_KNOWN(disp_valid_known_a, disp_valid_o)
  `KS_ASSERT_KNOWN(sdisp_valid_known_a, sdisp_valid_o)
  `KS_ASSERT_KNOWN(fin_valid_known_a, fin_valid_o)
  `KS_ASSERT_KNOWN(mfin_valid_known_a, mfin_valid_o)
  `KS_ASSERT_KNOWN(mfin_health_known_a, mfin_valid_o && mfin_health_o)
  `KS_ASSERT_KNOWN(trk_lk_valid_known_a, trk_lk_valid_o)
  `KS_ASSERT_KNOWN(trk_up_valid_known_a, trk_up_valid_o)
  `KS_ASSERT_KNOWN(rb_valid_known_a, rb_valid_o)
  `KS_ASSERT_KNOWN(err_valid_known_a, err_valid_o)

`ifndef SYNTHESIS
  // Track every context from the ports alone, to check the job rules
  localparam int unsigned TrackedCtx = 1 << CtxW;

  logic [TrackedCtx-1:0] active_q;
  logic [TrackedCtx-1:0] finished_q;
  logic [TrackedCtx-1:0] accepted_q;
  logic [TrackedCtx-1:0] reading_q;
  logic job_fire;
  logic freq_fire;
  logic read_end_fire;
  logic fin_fire;
  logic mfin_fire;
  logic crel_fire;
  logic [TrackedCtx-1:0][ReadsW:0] reads_q;
  seq_t [TrackedCtx-1:0] issued_seq_q;

  assign job_fire = job_valid_i && job_ready_o;
  assign freq_fire = freq_valid_o && freq_ready_i;
  assign read_end_fire = sevt_valid_i && sevt_ready_o && sevt_i.kind != StgGrant;
  assign fin_fire = fin_valid_o && fin_ready_i;
  assign mfin_fire = mfin_valid_o && mfin_ready_i;
  assign crel_fire = crel_valid_o && crel_ready_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      active_q     <= '0;
      finished_q   <= '0;
      accepted_q   <= '0;
      reading_q    <= '0;
      issued_seq_q <= '0;
    end else begin
      if (job_fire) begin
        active_q[job_i.ctx] <= 1'b1;
        reads_q[job_i.ctx]  <= '0;
      end
      if (fin_push) begin
        finished_q[fin.fin.ctx] <= 1'b1;
      end
      if (fin_fire) begin
        accepted_q[fin_o.ctx] <= 1'b1;
      end
      if (mfin_fire) begin
        accepted_q[mfin_o.ctx] <= 1'b1;
      end
      if (freq_fire) begin
        reading_q[freq_o.read_tag.ctx] <= 1'b1;
        reads_q[freq_o.read_tag.ctx] <= reads_q[freq_o.read_tag.ctx] + 1'b1;
        issued_seq_q[freq_o.read_tag.ctx] <= freq_o.read_tag.seq;
      end
      if (read_end_fire) begin
        reading_q[sevt_i.ctx] <= 1'b0;
      end
      if (crel_fire) begin
        active_q[crel_o.ctx]   <= 1'b0;
        finished_q[crel_o.ctx] <= 1'b0;
        accepted_q[crel_o.ctx] <= 1'b0;
      end
    end
  end

  `KS_ASSERT(job_ctx_free_a, job_fire |-> 32'(job_i.ctx) < NUM_CTX && !active_q[job_i.ctx])
  `KS_ASSERT(finish_once_a, fin_push |-> active_q[fin.fin.ctx] && !finished_q[fin.fin.ctx])
  `KS_ASSERT(accept_after_finish_a, fin_fire |-> finished_q[fin_o.ctx] && !accepted_q[fin_o.ctx])
  `KS_ASSERT(member_accept_after_finish_a,
             mfin_fire |-> finished_q[mfin_o.ctx] && !accepted_q[mfin_o.ctx])
  `KS_ASSERT(read_budget_a, freq_fire |-> 32'(reads_q[freq_o.read_tag.ctx]) < ReadBudgetMax)
  `KS_ASSERT(one_read_a,
             freq_fire |-> active_q[freq_o.read_tag.ctx] && !reading_q[freq_o.read_tag.ctx])
  `KS_ASSERT(read_end_known_a, read_end_fire |-> reading_q[sevt_i.ctx])
  `KS_ASSERT(read_seq_next_a,
             freq_fire |-> freq_o.read_tag.seq == issued_seq_q[freq_o.read_tag.ctx] + 1'b1)
  `KS_ASSERT(release_after_finish_a,
             rel_push && !rel_staging |-> accepted_q[rel_ctx] && !reading_q[rel_ctx])
  `KS_ASSERT(release_active_a, crel_fire |-> active_q[crel_o.ctx] && finished_q[crel_o.ctx])
`endif

endmodule
