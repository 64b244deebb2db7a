// Recovery event pipeline

`include "ks_assert.svh"

module ks_recovery_core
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

    input logic [ZeroCountW-1:0] erased_thresh_i,
    input rec_cfg_t rec_cfg_i,

    // Event sources
    input  logic       job_valid_i,
    output logic       job_ready_o,
    input  job_entry_t job_i,

    input  logic        ans_valid_i,
    output logic        ans_ready_o,
    input  trk_answer_t ans_i,

    input  logic       sevt_valid_i,
    output logic       sevt_ready_o,
    input  stg_event_t sevt_i,

    input  logic         [NUM_HARD_DEC-1:0] hres_valid_i,
    output logic         [NUM_HARD_DEC-1:0] hres_ready_o,
    input  hard_result_t [NUM_HARD_DEC-1:0] hres_i,

    input  logic         sres_valid_i,
    output logic         sres_ready_o,
    input  soft_result_t sres_i,

    input  logic           stres_valid_i,
    output logic           stres_ready_o,
    input  stripe_result_t stres_i,

    input  logic     verd_valid_i,
    output logic     verd_ready_o,
    input  verdict_t verd_i,

    input  logic mabort_valid_i,
    output logic mabort_ready_o,
    input  ctx_t mabort_ctx_i,

    input  logic      expired_valid_i,
    output logic      expired_ready_o,
    input  read_tag_t expired_tag_i,

    // Taken in the cycle it is offered
    input logic issued_valid_i,
    input ctx_t issued_ctx_i,

    input  logic accepted_valid_i,
    output logic accepted_ready_o,
    input  ctx_t accepted_ctx_i,

    // Queue writes, never refused
    output logic      sreq_push_o,
    output slot_req_t sreq_o,

    output logic rel_push_o,
    output logic rel_staging_o,
    output ctx_t rel_ctx_o,

    output logic       disp_push_o,
    output hard_disp_t disp_o,

    output logic       sdisp_push_o,
    output soft_disp_t sdisp_o,

    output logic       fin_push_o,
    output fin_entry_t fin_o,

    output logic        lookup_push_o,
    output trk_lookup_t lookup_o,

    output logic rb_push_o,
    output job_t rb_o,

    output logic       enq_valid_o,
    output flash_req_t enq_req_o,

    output logic timer_write_o,
    output ctx_t timer_ctx_o,
    output logic timer_arm_o,
    output seq_t timer_seq_o,

    output logic      [CtxW:0] held_ctx_o,
    output rec_stat_t          stat_o,
    output logic               err_valid_o,
    output err_t               err_o
);

  localparam int unsigned CtxAddrW = $clog2(NUM_CTX);
  localparam int unsigned NumResult = NUM_HARD_DEC + 2;
  localparam int unsigned ResultIdxW = $clog2(NumResult);
  localparam int unsigned SoftSource = NUM_HARD_DEC;
  localparam int unsigned StripeSource = NUM_HARD_DEC + 1;
  localparam int unsigned NumOther = 5;
  localparam int unsigned OtherJob = 0;
  localparam int unsigned OtherStaging = 1;
  localparam int unsigned OtherVerdict = 2;
  localparam int unsigned OtherAnswer = 3;
  localparam int unsigned OtherAbort = 4;
  localparam logic [CtxAddrW-1:0] LastCtx = CtxAddrW'(NUM_CTX - 1);

  // Initialization of the context table
  logic init_q;
  logic [CtxAddrW-1:0] init_ctx_q;

  // Arbitration
  logic [NumResult-1:0] result_valid;
  logic [NumResult-1:0] result_gnt;
  logic [ResultIdxW-1:0] result_idx;
  logic [NumOther-1:0] other_valid;
  logic [NumOther-1:0] other_gnt;
  logic admit_valid;
  logic admit_ready;
  ctx_t admit_ctx;
  logic take_issued;
  logic take_accepted;
  logic take_admit;
  logic take_expired;
  logic take_result;
  logic take_other;
  logic open_result;
  logic open_other;
  logic s0_valid;
  event_t s0_event;
  hard_result_t hres_pick;

  // Decision stage
  logic s1_valid_q;
  event_t event_q;
  logic forward_write_q;
  logic forward_last_q;
  ctx_entry_t ram_rdata;
  ctx_entry_t cur;
  ctx_entry_t next;
  action_t act;
  logic stale;
  die_op_e die_op;
  logic die_room;
  slot_req_t sreq;
  hard_disp_t disp;
  soft_disp_t sdisp;
  fin_entry_t fin;
  flash_req_t enq;
  trk_lookup_t lookup;
  job_t rb;
  err_t err;
  rec_stat_t stat;

  // Write stage and the write before it
  logic s2_valid_q;
  ctx_t s2_ctx_q;
  ctx_entry_t s2_entry_q;
  action_t s2_act_q;
  slot_req_t s2_sreq_q;
  hard_disp_t s2_disp_q;
  soft_disp_t s2_sdisp_q;
  fin_entry_t s2_fin_q;
  flash_req_t s2_enq_q;
  trk_lookup_t s2_lookup_q;
  job_t s2_rb_q;
  err_t s2_err_q;
  rec_stat_t s2_stat_q;
  logic r_valid_q;
  ctx_t r_ctx_q;
  ctx_entry_t r_entry_q;
  logic [CtxW:0] held_q;

  // Clear the context table after reset
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      init_q <= 1'b1;
      init_ctx_q <= '0;
    end else if (init_q) begin
      init_q <= init_ctx_q != LastCtx;
      init_ctx_q <= init_ctx_q + 1'b1;
    end
  end

  // Serve the internal events first. The issue report cannot wait, and the
  // others come from buffers whose sources hold back when full.
  assign take_issued = !init_q && issued_valid_i;
  assign take_accepted = !init_q && !issued_valid_i && accepted_valid_i;
  assign take_admit = !init_q && !issued_valid_i && !accepted_valid_i && admit_valid;
  assign take_expired  = !init_q && !issued_valid_i && !accepted_valid_i && !admit_valid &&
      expired_valid_i;

  // Serve decoder and rebuild results before verdicts. A result is in its
  // input register before the payload behind it leaves its source, so this
  // keeps the two events of one context in arrival order.
  assign open_result = !init_q && !issued_valid_i && !accepted_valid_i && !admit_valid &&
      !expired_valid_i;
  assign result_valid = {stres_valid_i, sres_valid_i, hres_valid_i};

  ks_rr_arb #(
      .N(NumResult)
  ) u_result_arb (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .req_i    (result_valid & {NumResult{open_result}}),
      .advance_i(1'b1),
      .gnt_o    (result_gnt),
      .gnt_idx_o(result_idx),
      .valid_o  (take_result)
  );

  // Share the rest round-robin
  assign open_other = open_result && !(|result_valid);
  assign other_valid = {mabort_valid_i, ans_valid_i, verd_valid_i, sevt_valid_i, job_valid_i} &
      {NumOther{open_other}};

  ks_rr_arb #(
      .N(NumOther)
  ) u_other_arb (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .req_i    (other_valid),
      .advance_i(1'b1),
      .gnt_o    (other_gnt),
      /* verilator lint_off PINCONNECTEMPTY */
      .gnt_idx_o(),
      /* verilator lint_on PINCONNECTEMPTY */
      .valid_o  (take_other)
  );

  assign job_ready_o = other_gnt[OtherJob];
  assign sevt_ready_o = other_gnt[OtherStaging];
  assign verd_ready_o = other_gnt[OtherVerdict];
  assign ans_ready_o = other_gnt[OtherAnswer];
  assign mabort_ready_o = other_gnt[OtherAbort];
  assign hres_ready_o = result_gnt[NUM_HARD_DEC-1:0];
  assign sres_ready_o = result_gnt[SoftSource];
  assign stres_ready_o = result_gnt[StripeSource];
  assign expired_ready_o = take_expired;
  assign accepted_ready_o = take_accepted;
  assign admit_ready = take_admit;
  assign s0_valid = take_issued || take_accepted || take_admit || take_expired || take_result ||
      take_other;

  // Gather the chosen event
  assign hres_pick = hres_i[32'(result_idx)<NUM_HARD_DEC?result_idx : '0];

  always_comb begin
    s0_event = '0;
    s0_event.kind = EvJob;
    s0_event.ctx = job_i.job.ctx;
    s0_event.seq = sevt_i.seq;
    s0_event.job = job_i.job;
    s0_event.size = job_i.size;
    s0_event.slot = sevt_i.slot;
    s0_event.status = sevt_i.status;
    s0_event.erased = sevt_i.zeros <= erased_thresh_i;
    s0_event.zeros = sevt_i.zeros;
    s0_event.hit = ans_i.hit;
    s0_event.offsets = ans_i.offsets;
    s0_event.crc_ok = verd_i.crc_ok;
    s0_event.write_ok = verd_i.write_ok;
    s0_event.ok = stres_i.ok;
    s0_event.result = '{
        converged: hres_pick.converged,
        iterations: hres_pick.iterations,
        corrected: hres_pick.corrected,
        initial_weight: hres_pick.initial_weight,
        final_weight: hres_pick.final_weight
    };

    if (take_issued) begin
      s0_event.kind = EvIssued;
      s0_event.ctx  = issued_ctx_i;
    end else if (take_accepted) begin
      s0_event.kind = EvAccepted;
      s0_event.ctx  = accepted_ctx_i;
    end else if (take_admit) begin
      s0_event.kind = EvAdmit;
      s0_event.ctx  = admit_ctx;
    end else if (take_expired) begin
      s0_event.kind = EvExpired;
      s0_event.ctx  = expired_tag_i.ctx;
      s0_event.seq  = expired_tag_i.seq;
    end else if (take_result) begin
      if (result_gnt[StripeSource]) begin
        s0_event.kind = EvStripe;
        s0_event.ctx  = stres_i.ctx;
      end else if (result_gnt[SoftSource]) begin
        s0_event.kind = EvSoftResult;
        s0_event.ctx = sres_i.ctx;
        s0_event.result = '{
            converged: sres_i.converged,
            iterations: sres_i.iterations,
            corrected: sres_i.corrected,
            initial_weight: '0,
            final_weight: sres_i.final_weight
        };
      end else begin
        s0_event.kind = EvResult;
        s0_event.ctx  = hres_pick.ctx;
      end
    end else if (other_gnt[OtherStaging]) begin
      s0_event.ctx = sevt_i.ctx;
      unique case (sevt_i.kind)
        StgGrant: s0_event.kind = EvGrant;
        StgReadDone: s0_event.kind = EvReadDone;
        default: s0_event.kind = EvDrained;
      endcase
    end else if (other_gnt[OtherVerdict]) begin
      s0_event.kind = EvVerdict;
      s0_event.ctx  = verd_i.ctx;
    end else if (other_gnt[OtherAnswer]) begin
      s0_event.kind = EvAnswer;
      s0_event.ctx  = ans_i.ctx;
    end else if (other_gnt[OtherAbort]) begin
      s0_event.kind = EvAbort;
      s0_event.ctx  = mabort_ctx_i;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s1_valid_q <= 1'b0;
    end else begin
      s1_valid_q <= s0_valid;
    end
  end

  // Match the event against the two writes ahead of it a cycle early, to keep
  // the context compare off the decision path
  always_ff @(posedge clk_i) begin
    if (s0_valid) begin
      event_q <= s0_event;
      forward_write_q <= s1_valid_q && event_q.ctx == s0_event.ctx;
      forward_last_q <= s2_valid_q && s2_ctx_q == s0_event.ctx;
    end
  end

  // Context table, read for every event and written back two cycles later
  ks_ram_1r1w #(
      .WIDTH($bits(ctx_entry_t)),
      .DEPTH(NUM_CTX)
  ) u_ctx_ram (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .we_i   (init_q || s2_valid_q),
      .waddr_i(init_q ? init_ctx_q : CtxAddrW'(s2_ctx_q)),
      .wdata_i(init_q ? ctx_entry_t'('0) : s2_entry_q),
      .re_i   (s0_valid),
      .raddr_i(CtxAddrW'(s0_event.ctx)),
      .rdata_o(ram_rdata)
  );

  // Forward the two newest writes, which the RAM read did not see
  always_comb begin
    cur = ram_rdata;
    if (forward_write_q) begin
      cur = s2_entry_q;
    end else if (forward_last_q) begin
      cur = r_entry_q;
    end
  end

  ks_recovery_die #(
      .HOST_CTX(HOST_CTX),
      .NUM_DIES(NUM_DIES)
  ) u_die (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .per_die_i    (rec_cfg_i.per_die),
      .query_die_i  (cur.job.die),
      .room_o       (die_room),
      .op_i         (s1_valid_q ? die_op : DieNone),
      .op_die_i     (cur.job.die),
      .op_ctx_i     (event_q.ctx),
      .admit_valid_o(admit_valid),
      .admit_ready_i(admit_ready),
      .admit_ctx_o  (admit_ctx)
  );

  ks_recovery_step #(
      .HOST_CTX(HOST_CTX)
  ) u_step (
      .cfg_i     (rec_cfg_i),
      .event_i   (event_q),
      .cur_i     (cur),
      .die_room_i(die_room),
      .next_o    (next),
      .act_o     (act),
      .stale_o   (stale),
      .die_op_o  (die_op),
      .sreq_o    (sreq),
      .disp_o    (disp),
      .sdisp_o   (sdisp),
      .fin_o     (fin),
      .enq_o     (enq),
      .lookup_o  (lookup),
      .rb_o      (rb),
      .err_o     (err),
      .stat_o    (stat)
  );

  // Register the write-back and the queue writes
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s2_valid_q <= 1'b0;
      s2_act_q <= '0;
      s2_stat_q <= '0;
      r_valid_q <= 1'b0;
      held_q <= '0;
    end else begin
      s2_valid_q <= s1_valid_q;
      s2_act_q <= s1_valid_q ? act : '0;
      s2_stat_q <= s1_valid_q ? stat : '0;
      r_valid_q <= s2_valid_q;
      held_q <= held_q + (CtxW + 1)'(s2_act_q.held_up) - (CtxW + 1)'(s2_act_q.held_down);
    end
  end

  always_ff @(posedge clk_i) begin
    if (s1_valid_q) begin
      s2_ctx_q    <= event_q.ctx;
      s2_entry_q  <= next;
      s2_sreq_q   <= sreq;
      s2_disp_q   <= disp;
      s2_sdisp_q  <= sdisp;
      s2_fin_q    <= fin;
      s2_enq_q    <= enq;
      s2_lookup_q <= lookup;
      s2_rb_q     <= rb;
      s2_err_q    <= err;
    end
    r_ctx_q   <= s2_ctx_q;
    r_entry_q <= s2_entry_q;
  end

  assign sreq_push_o = s2_act_q.sreq;
  assign sreq_o = s2_sreq_q;
  assign rel_push_o = s2_act_q.rel;
  assign rel_staging_o = s2_act_q.rel_staging;
  assign rel_ctx_o = s2_ctx_q;
  assign disp_push_o = s2_act_q.disp;
  assign disp_o = s2_disp_q;
  assign sdisp_push_o = s2_act_q.sdisp;
  assign sdisp_o = s2_sdisp_q;
  assign fin_push_o = s2_act_q.fin;
  assign fin_o = s2_fin_q;
  assign lookup_push_o = s2_act_q.lookup;
  assign lookup_o = s2_lookup_q;
  assign rb_push_o = s2_act_q.rb;
  assign rb_o = s2_rb_q;
  assign enq_valid_o = s2_act_q.enq;
  assign enq_req_o = s2_enq_q;
  assign timer_write_o = s2_act_q.timer;
  assign timer_ctx_o = s2_ctx_q;
  assign timer_arm_o = s2_act_q.timer_arm;
  assign timer_seq_o = s2_entry_q.seq;
  assign held_ctx_o = held_q;
  assign stat_o = s2_stat_q;
  assign err_valid_o = s2_act_q.err;
  assign err_o = s2_err_q;

  // Cover terms
  logic host_ok;
  logic [NumOffsets-1:0] valley_at_min;
  logic [NumOffsets-1:0] valley_at_max;

  assign host_ok = 32'(event_q.ctx) < HOST_CTX && fin.fin.status == StatusOk;

  for (genvar i = 0; i < NumOffsets; i++) begin : g_valley_end
    assign valley_at_min[i] = next.offsets[i] == rec_cfg_i.offset_min;
    assign valley_at_max[i] = next.offsets[i] == rec_cfg_i.offset_max;
  end

  `KS_ASSERT_INIT(g_ctx_check, NUM_CTX >= 2 && NUM_CTX <= MaxCtx && HOST_CTX < NUM_CTX)
  `KS_ASSERT_INIT(g_dec_check, NUM_HARD_DEC >= 1)

  // Check the sources
  `KS_ASSERT(issued_taken_a, issued_valid_i |-> take_issued)
  `KS_ASSERT(sevt_kind_a, sevt_valid_i |-> sevt_i.kind inside {StgGrant, StgReadDone, StgDrained})
  `KS_ASSERT(event_ctx_range_a, s0_valid |-> 32'(s0_event.ctx) < NUM_CTX)
  `KS_ASSERT(stripe_host_a, stres_valid_i |-> 32'(stres_i.ctx) < HOST_CTX)
  `KS_ASSERT(abort_member_a,
             mabort_valid_i |-> 32'(mabort_ctx_i) >= HOST_CTX && 32'(mabort_ctx_i) < NUM_CTX)

  // Check each event against the context state
  `KS_ASSERT(event_expected_a, s1_valid_q |-> !stale)
  `KS_ASSERT(finish_once_a, s1_valid_q && act.fin |-> !cur.finish_queued)
  `KS_ASSERT(finish_flag_a, s1_valid_q |-> cur.finish_queued == (cur.state == CtxFinished))
  `KS_ASSERT(idle_clean_a,
             s1_valid_q && cur.state == CtxIdle |-> !cur.read_outstanding && !cur.finish_accepted)
  `KS_ASSERT(one_release_a, s1_valid_q && act.rel && !act.rel_staging |-> !act.fin)
  `KS_ASSERT(held_bound_a, 32'(held_q) <= NUM_CTX)
  `KS_ASSERT(held_down_a, s2_act_q.held_down |-> held_q != '0)

  // Check that a context takes its next read number only when the read issues
  `KS_ASSERT(seq_at_issue_a,
             s1_valid_q && next.seq != cur.seq |-> event_q.kind == EvIssued && !stale)
  `KS_ASSERT(seq_issue_step_a,
             s1_valid_q && event_q.kind == EvIssued && !stale |-> next.seq == cur.seq + 1'b1)
  `KS_ASSERT(seq_request_tag_a, s1_valid_q && act.sreq |-> sreq.seq == cur.seq + 1'b1)
  `KS_ASSERT(seq_read_tag_a, s1_valid_q && act.enq |-> enq.read_tag.seq == cur.seq + 1'b1)

  // Check the read budget and the recovery places
  `KS_ASSERT(budget_a,
             s1_valid_q && act.sreq |-> next.reads < next.budget || next.step == StepFirstRead)
  `KS_ASSERT(
      budget_issue_a,
      s1_valid_q && event_q.kind == EvIssued && !stale |-> next.reads <= cur.budget || cur.budget == '0)
  `KS_ASSERT(member_uncounted_a,
             s1_valid_q && 32'(event_q.ctx) >= HOST_CTX |-> !next.counted && die_op == DieNone)
  `KS_ASSERT(job_die_range_a, s1_valid_q && cur.state != CtxIdle |-> 32'(cur.job.die) < NUM_DIES)
  `KS_ASSERT(counted_leave_a, s1_valid_q && die_op == DieLeave |-> cur.counted)
  `KS_ASSERT(stripe_uncounted_a, s1_valid_q && act.rb |-> !next.counted)
  `KS_ASSERT(finish_uncounted_a, s1_valid_q && act.fin |-> !next.counted)
  `KS_ASSERT(one_output_kind_a, s1_valid_q |-> $onehot0({act.fin, act.rb, act.sreq, act.lookup,
                                                         act.disp, act.sdisp, act.enq}))

  `KS_ASSERT(forward_write_a,
             s1_valid_q |-> forward_write_q == (s2_valid_q && s2_ctx_q == event_q.ctx))
  `KS_ASSERT(forward_last_a, s1_valid_q |-> forward_last_q == (r_valid_q && r_ctx_q == event_q.ctx))

  `KS_ASSERT_KNOWN(s1_valid_known_a, s1_valid_q)
  `KS_ASSERT_KNOWN(act_known_a, s2_act_q)
  `KS_ASSERT_KNOWN(ev_known_a, s1_valid_q ? event_q.kind : EvJob)

  `KS_COVER(forward_write_c, s1_valid_q && s2_valid_q && s2_ctx_q == event_q.ctx)
  `KS_COVER(forward_last_c, s1_valid_q && r_valid_q && r_ctx_q == event_q.ctx)
  `KS_COVER(timeout_c, s1_valid_q && event_q.kind == EvExpired && act.fin)
  `KS_COVER(late_done_c, s1_valid_q && event_q.kind == EvReadDone && act.held_down)
  `KS_COVER(drained_c, s1_valid_q && event_q.kind == EvDrained && act.rel)
  `KS_COVER(history_read_c, s1_valid_q && act.sreq && next.step == StepHistory)
  `KS_COVER(retry_read_c, s1_valid_q && act.sreq && next.step == StepRetry)
  `KS_COVER(valley_walk_c, s1_valid_q && act.sreq && next.valley == ValleyWalk)
  `KS_COVER(soft_read_c, s1_valid_q && act.sreq && next.soft_read)
  `KS_COVER(place_wait_c, s1_valid_q && die_op == DieWait)
  `KS_COVER(to_stripe_c, s1_valid_q && act.rb)

  // Host jobs that each escalation step ends OK
  `KS_COVER(history_ok_c, s1_valid_q && act.fin && host_ok && fin.fin.step == StepHistory)
  `KS_COVER(retry_ok_c, s1_valid_q && act.fin && host_ok && fin.fin.step == StepRetry)
  `KS_COVER(valley_ok_c, s1_valid_q && act.fin && host_ok && fin.fin.step == StepValley)
  `KS_COVER(soft_decode_ok_c, s1_valid_q && act.fin && host_ok && fin.fin.step == StepSoftDecode)
  `KS_COVER(stripe_ok_c, s1_valid_q && act.fin && host_ok && fin.fin.step == StepStripe)

  // Valley reads at each end of the offset range
  `KS_COVER(valley_min_end_c, s1_valid_q && act.sreq && next.step == StepValley && |valley_at_min)
  `KS_COVER(valley_max_end_c, s1_valid_q && act.sreq && next.step == StepValley && |valley_at_max)

endmodule
