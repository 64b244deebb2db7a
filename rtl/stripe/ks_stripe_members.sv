// Stripe member requests and contexts

`include "ks_assert.svh"

module ks_stripe_members
  import ks_pkg::*;
#(
    parameter int unsigned HOST_CTX = 256,
    parameter int unsigned MEMBER_CTX = 8,
    localparam int unsigned MemberSlotW = MEMBER_CTX > 1 ? $clog2(MEMBER_CTX) : 1
) (
    input logic clk_i,
    input logic rst_ni,

    input job_t job_i,
    input logic shape_i,
    input logic run_i,
    input logic failed_i,

    output logic        mreq_valid_o,
    input  logic        mreq_ready_i,
    output member_req_t mreq_o,

    input logic        mgnt_valid_i,
    input member_gnt_t mgnt_i,

    input  logic    mfin_valid_i,
    output logic    mfin_ready_o,
    input  finish_t mfin_i,

    output logic mabort_valid_o,
    input  logic mabort_ready_i,
    output ctx_t mabort_ctx_o,

    output logic fin_ok_o,
    output logic fin_fail_o,

    input  logic                   commit_i,
    input  logic [MemberSlotW-1:0] pay_slot_i,
    output logic [    MemberW-1:0] pay_member_o,

    input  ctx_t                   pay_ctx_i,
    output logic                   pay_ctx_member_o,
    output logic [MemberSlotW-1:0] pay_ctx_slot_o,

    output logic [MEMBER_CTX-1:0] live_o,
    output logic [MEMBER_CTX-1:0] done_o,
    output logic [MEMBER_CTX-1:0] abort_o,
    output logic                  idle_o
);

  localparam int unsigned GrantW = $clog2(MEMBER_CTX + 1);
  localparam int unsigned CountW = StripeWidthW;

  logic mreq_valid_q;
  member_req_t mreq_q;
  logic mreq_fire;
  logic mreq_load;
  logic [CountW-1:0] next_member_q;
  logic [CountW-1:0] after_member;
  logic more_members;
  logic [GrantW-1:0] grants_q;

  logic [MEMBER_CTX-1:0] live_q;
  logic [MEMBER_CTX-1:0] done_q;
  logic [MEMBER_CTX-1:0] abort_q;
  logic [MemberW-1:0] slot_member_q[MEMBER_CTX];

  logic mfin_ready_q;
  logic mfin_fire;
  logic [MemberSlotW-1:0] fin_slot;
  logic fin_ok;
  logic fin_fail;
  logic [MemberSlotW-1:0] gnt_slot;

  logic mabort_valid_q;
  ctx_t mabort_ctx_q;
  logic abort_load;
  logic [MemberSlotW-1:0] abort_slot;
  logic abort_any;

  // Map a member context to its slot
  function automatic logic is_member(ctx_t ctx);
    return 32'(ctx) >= HOST_CTX && 32'(ctx) < HOST_CTX + MEMBER_CTX;
  endfunction

  function automatic logic [MemberSlotW-1:0] slot_of(ctx_t ctx);
    return MemberSlotW'(32'(ctx) - HOST_CTX);
  endfunction

  assign pay_ctx_member_o = is_member(pay_ctx_i);
  assign pay_ctx_slot_o   = slot_of(pay_ctx_i);

  // The context, die, generation and geometry of the job are not needed here
  logic unused_job;
  assign unused_job = ^{job_i.ctx, job_i.die, job_i.gen, job_i.geom};

  // Judge each member finish

  assign mreq_fire = mreq_valid_q && mreq_ready_i;
  assign mfin_fire = mfin_valid_i && mfin_ready_q;

  assign fin_slot = slot_of(mfin_i.ctx);
  assign fin_ok = mfin_fire && live_q[fin_slot] && run_i && !failed_i && mfin_i.status == StatusOk;
  assign fin_fail = mfin_fire && live_q[fin_slot] && run_i && !failed_i &&
      mfin_i.status != StatusOk;

  // Request the members in turn, skipping the job's own codeword

  assign after_member = next_member_q + 1'b1 == CountW'(job_i.member_index) ?
      next_member_q + CountW'(2) : next_member_q + 1'b1;
  assign more_members = next_member_q < job_i.stripe_width;
  assign mreq_load = run_i && !failed_i && !fin_fail && more_members &&
      (!mreq_valid_q || mreq_fire);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      mreq_valid_q <= 1'b0;
      next_member_q <= '0;
      grants_q <= '0;
    end else begin
      if (mreq_load) begin
        mreq_valid_q <= 1'b1;
      end else if (mreq_fire) begin
        mreq_valid_q <= 1'b0;
      end
      if (shape_i) begin
        next_member_q <= job_i.member_index == '0 ? CountW'(1) : '0;
      end else if (mreq_load) begin
        next_member_q <= after_member;
      end
      grants_q <= grants_q + GrantW'(mreq_fire) - GrantW'(mgnt_valid_i);
    end
  end

  always_ff @(posedge clk_i) begin
    if (mreq_load) begin
      mreq_q <= '{
          member: MemberW'(next_member_q),
          die: die_t'(job_i.stripe_first_die + die_t'(next_member_q)),
          row: job_i.row,
          cw_index: job_i.cw_index,
          page_type: job_i.page_type,
          profile: job_i.profile,
          bucket: job_i.bucket,
          offsets: job_i.offsets
      };
    end
  end

  // Track every member context from its grant to its finish

  assign gnt_slot = slot_of(mgnt_i.ctx);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      live_q <= '0;
      done_q <= '0;
      abort_q <= '0;
      mfin_ready_q <= 1'b0;
    end else begin
      mfin_ready_q <= 1'b1;
      if (fin_fail) begin
        abort_q <= live_q;
      end
      if (mgnt_valid_i) begin
        live_q[gnt_slot]  <= 1'b1;
        done_q[gnt_slot]  <= 1'b0;
        abort_q[gnt_slot] <= failed_i || fin_fail;
      end
      if (commit_i) begin
        done_q[pay_slot_i] <= 1'b1;
      end
      if (abort_load) begin
        abort_q[abort_slot] <= 1'b0;
      end
      if (mfin_fire) begin
        live_q[fin_slot]  <= 1'b0;
        abort_q[fin_slot] <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (mgnt_valid_i) begin
      slot_member_q[gnt_slot] <= mgnt_i.member;
    end
  end

  // Stop the members still running once the job has failed
  always_comb begin
    abort_slot = '0;
    abort_any  = 1'b0;
    for (int i = MEMBER_CTX - 1; i >= 0; i--) begin
      if (abort_q[i] && live_q[i]) begin
        abort_slot = MemberSlotW'(i);
        abort_any  = 1'b1;
      end
    end
  end

  assign abort_load = abort_any && (!mabort_valid_q || mabort_ready_i) && !fin_fail &&
      !(mfin_fire && fin_slot == abort_slot);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      mabort_valid_q <= 1'b0;
    end else if (abort_load) begin
      mabort_valid_q <= 1'b1;
    end else if (mabort_ready_i) begin
      mabort_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (abort_load) begin
      mabort_ctx_q <= ctx_t'(HOST_CTX + 32'(abort_slot));
    end
  end

  assign mreq_valid_o = mreq_valid_q;
  assign mreq_o = mreq_q;
  assign mfin_ready_o = mfin_ready_q;
  assign mabort_valid_o = mabort_valid_q;
  assign mabort_ctx_o = mabort_ctx_q;
  assign fin_ok_o = fin_ok;
  assign fin_fail_o = fin_fail;
  assign pay_member_o = slot_member_q[pay_slot_i];
  assign live_o = live_q;
  assign done_o = done_q;
  assign abort_o = abort_q;
  assign idle_o = live_q == '0 && grants_q == '0 && !mreq_valid_q && !mabort_valid_q;

  // Check parameters
  `KS_ASSERT_INIT(g_member_check, MEMBER_CTX >= 1 && MEMBER_CTX <= MaxMemberCtx)

  // Check the member bookkeeping
  `KS_ASSERT(grant_expected_a, mgnt_valid_i |-> grants_q != '0)
  `KS_ASSERT(grant_member_ctx_a, mgnt_valid_i |-> is_member(mgnt_i.ctx) && !live_q[gnt_slot])
  `KS_ASSERT(grant_count_a, 32'(grants_q) <= MEMBER_CTX)
  `KS_ASSERT(finish_member_ctx_a, mfin_valid_i |-> is_member(mfin_i.ctx))
  `KS_ASSERT(finish_live_a, mfin_fire |-> live_q[fin_slot])
  `KS_ASSERT(finish_ok_counted_a, fin_ok |-> done_q[fin_slot])
  `KS_ASSERT(no_request_after_fail_a, mreq_load |-> !failed_i)
  `KS_ASSERT(abort_member_ctx_a, mabort_valid_o |-> is_member(mabort_ctx_o))
  `KS_ASSERT(one_verdict_a, !(fin_ok && fin_fail))

  // Check the handshakes
  `KS_ASSERT(mreq_stable_a, mreq_valid_o && !mreq_ready_i |=> mreq_valid_o && $stable(mreq_o))
  `KS_ASSERT(mabort_stable_a, mabort_valid_o && !mabort_ready_i |=> mabort_valid_o && $stable
                              (mabort_ctx_o))
  `KS_ASSERT(mfin_stable_a, mfin_valid_i && !mfin_ready_o |=> mfin_valid_i && $stable(mfin_i))
  `KS_ASSERT_KNOWN(mreq_valid_known_a, mreq_valid_o)
  `KS_ASSERT_KNOWN(mabort_valid_known_a, mabort_valid_o)
  `KS_ASSERT_KNOWN(mfin_ready_known_a, mfin_ready_o)

endmodule
