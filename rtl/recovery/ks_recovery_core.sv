// Recovery event pipeline

`include "ks_assert.svh"

module ks_recovery_core
  import ks_pkg::*;
#(
    parameter int unsigned NUM_CTX = 264,
    parameter int unsigned HOST_CTX = 256,
    parameter int unsigned NUM_HARD_DEC = 3
) (
    input logic clk_i,
    input logic rst_ni,

    input logic [ZeroCountW-1:0] erased_thresh_i,

    // Event sources
    input  logic job_valid_i,
    output logic job_ready_o,
    input  job_t job_i,

    input  logic       sevt_valid_i,
    output logic       sevt_ready_o,
    input  stg_event_t sevt_i,

    input  logic         [NUM_HARD_DEC-1:0] hres_valid_i,
    output logic         [NUM_HARD_DEC-1:0] hres_ready_o,
    input  hard_result_t [NUM_HARD_DEC-1:0] hres_i,

    input  logic     verd_valid_i,
    output logic     verd_ready_o,
    input  verdict_t verd_i,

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

    output logic    fin_push_o,
    output finish_t fin_o,

    output logic       enq_valid_o,
    output flash_req_t enq_req_o,

    output logic timer_write_o,
    output ctx_t timer_ctx_o,
    output logic timer_arm_o,
    output seq_t timer_seq_o,

    output logic [CtxW:0] held_ctx_o,
    output logic          err_valid_o,
    output err_t          err_o
);

  localparam int unsigned CtxAddrW = $clog2(NUM_CTX);
  localparam int unsigned NumOther = 3;
  localparam int unsigned OtherJob = 0;
  localparam int unsigned OtherStaging = 1;
  localparam int unsigned OtherVerdict = 2;
  localparam int unsigned DecIdxW = NUM_HARD_DEC > 1 ? $clog2(NUM_HARD_DEC) : 1;
  localparam int unsigned ProductW = BlockColW + ZW;
  localparam int unsigned BeatShift = $clog2(BeatW);
  localparam logic [CtxAddrW-1:0] LastCtx = CtxAddrW'(NUM_CTX - 1);

  typedef enum logic [2:0] {
    CtxIdle,
    CtxWaitGrant,
    CtxWaitIssue,
    CtxReading,
    CtxDecoding,
    CtxWaitVerdict,
    CtxFinished
  } ctx_state_e;

  typedef struct packed {
    ctx_state_e state;
    logic read_outstanding;
    logic finish_queued;
    logic finish_accepted;
    seq_t seq;
    slot_t slot;
    logic [ReadsW-1:0] reads;
    step_e step;
    offsets_t offsets;
    logic [IterW-1:0] iterations;
    logic [CorrW-1:0] corrected;
    logic [SyndW-1:0] initial_weight;
    logic [SyndW-1:0] final_weight;
    logic [BeatIndexW-1:0] plane_beats;
    logic [CwBitsW-1:0] cw_bits;
    job_t job;
  } ctx_entry_t;

  typedef enum logic [3:0] {
    EvJob,
    EvGrant,
    EvReadDone,
    EvDrained,
    EvResult,
    EvVerdict,
    EvExpired,
    EvIssued,
    EvAccepted
  } event_e;

  typedef struct packed {
    event_e kind;
    ctx_t ctx;
    seq_t seq;
    job_t job;
    slot_t slot;
    read_status_e status;
    logic erased;
    hard_result_t result;
    logic crc_ok;
    logic write_ok;
  } event_t;

  typedef struct packed {
    logic sreq;
    logic rel;
    logic rel_staging;
    logic disp;
    logic fin;
    logic enq;
    logic timer;
    logic timer_arm;
    logic err;
    logic held_up;
    logic held_down;
  } action_t;

  // Initialization of the context table
  logic init_q;
  logic [CtxAddrW-1:0] init_ctx_q;

  // Arbitration
  logic [NUM_HARD_DEC-1:0] result_gnt;
  logic [DecIdxW-1:0] result_idx;
  logic [NumOther-1:0] other_valid;
  logic [NumOther-1:0] other_gnt;
  logic take_issued;
  logic take_accepted;
  logic take_expired;
  logic take_result;
  logic take_other;
  logic open_result;
  logic open_other;
  logic s0_valid;
  event_t s0_event;

  // Decision stage
  logic s1_valid_q;
  event_t event_q;
  ctx_entry_t ram_rdata;
  ctx_entry_t cur;
  ctx_entry_t next;
  action_t act;
  logic stale;
  logic finish;
  status_e finish_status;
  logic finish_decoded;
  logic [SyndW-1:0] finish_weight;
  logic decode_failed;
  logic [SyndW-1:0] failed_weight;
  logic [ProductW-1:0] product;
  logic [CwBitsW-1:0] cw_bits;
  logic [BeatIndexW-1:0] plane_beats;
  slot_req_t sreq;
  hard_disp_t disp;
  finish_t fin;
  flash_req_t enq;
  err_t err;

  // Write stage and the write before it
  logic s2_valid_q;
  ctx_t s2_ctx_q;
  ctx_entry_t s2_entry_q;
  action_t s2_act_q;
  slot_req_t s2_sreq_q;
  hard_disp_t s2_disp_q;
  finish_t s2_fin_q;
  flash_req_t s2_enq_q;
  err_t s2_err_q;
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
  // other two come from small buffers whose sources hold back when full.
  assign take_issued   = !init_q && issued_valid_i;
  assign take_accepted = !init_q && !issued_valid_i && accepted_valid_i;
  assign take_expired  = !init_q && !issued_valid_i && !accepted_valid_i && expired_valid_i;

  // Serve decoder results before verdicts. A frame's result is in its input
  // register before the frame's payload leaves the decoder, so this keeps the
  // two events of one context in arrival order.
  assign open_result   = !init_q && !issued_valid_i && !accepted_valid_i && !expired_valid_i;

  ks_rr_arb #(
      .N(NUM_HARD_DEC)
  ) u_result_arb (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .req_i    (hres_valid_i & {NUM_HARD_DEC{open_result}}),
      .advance_i(1'b1),
      .gnt_o    (result_gnt),
      .gnt_idx_o(result_idx),
      .valid_o  (take_result)
  );

  // Share the rest round-robin
  assign open_other  = open_result && !(|hres_valid_i);
  assign other_valid = {verd_valid_i, sevt_valid_i, job_valid_i} & {NumOther{open_other}};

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
  assign hres_ready_o = result_gnt;
  assign expired_ready_o = take_expired;
  assign accepted_ready_o = take_accepted;
  assign s0_valid = take_issued || take_accepted || take_expired || take_result || take_other;

  // Gather the chosen event
  always_comb begin
    s0_event.kind = EvJob;
    s0_event.ctx = job_i.ctx;
    s0_event.seq = sevt_i.seq;
    s0_event.job = job_i;
    s0_event.slot = sevt_i.slot[0];
    s0_event.status = sevt_i.status;
    s0_event.erased = sevt_i.zeros <= erased_thresh_i;
    s0_event.crc_ok = verd_i.crc_ok;
    s0_event.write_ok = verd_i.write_ok;
    s0_event.result = hres_i[result_idx];

    if (take_issued) begin
      s0_event.kind = EvIssued;
      s0_event.ctx  = issued_ctx_i;
    end else if (take_accepted) begin
      s0_event.kind = EvAccepted;
      s0_event.ctx  = accepted_ctx_i;
    end else if (take_expired) begin
      s0_event.kind = EvExpired;
      s0_event.ctx  = expired_tag_i.ctx;
      s0_event.seq  = expired_tag_i.seq;
    end else if (take_result) begin
      s0_event.kind = EvResult;
      s0_event.ctx  = s0_event.result.ctx;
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
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s1_valid_q <= 1'b0;
    end else begin
      s1_valid_q <= s0_valid;
    end
  end

  always_ff @(posedge clk_i) begin
    if (s0_valid) begin
      event_q <= s0_event;
    end
  end

  // Context table, read for every event and written back two cycles later
  ks_ram_1r1w #(
      .WIDTH($bits(ctx_entry_t)),
      .DEPTH(NUM_CTX)
  ) u_ctx_ram (
      .clk_i  (clk_i),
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
    if (s2_valid_q && s2_ctx_q == event_q.ctx) begin
      cur = s2_entry_q;
    end else if (r_valid_q && r_ctx_q == event_q.ctx) begin
      cur = r_entry_q;
    end
  end

  // Size the codeword
  assign product = event_q.job.geom.nb * event_q.job.geom.z;
  assign cw_bits = CwBitsW'(product);
  assign plane_beats = BeatIndexW'(cw_bits >> BeatShift) + BeatIndexW'(|cw_bits[BeatShift-1:0]);

  // Apply the event to the context
  always_comb begin
    next = cur;
    act = '0;
    stale = 1'b0;
    finish = 1'b0;
    finish_status = StatusOk;
    finish_decoded = 1'b0;
    finish_weight = '0;
    decode_failed = 1'b0;
    failed_weight = '0;

    unique case (event_q.kind)
      EvJob: begin
        stale = cur.state != CtxIdle;
        next.state = CtxWaitGrant;
        next.read_outstanding = 1'b0;
        next.finish_queued = 1'b0;
        next.finish_accepted = 1'b0;
        next.seq = cur.seq + 1'b1;
        next.reads = '0;
        next.step = StepFirstRead;
        next.offsets = event_q.job.offsets;
        next.iterations = '0;
        next.corrected = '0;
        next.initial_weight = '0;
        next.final_weight = '0;
        next.plane_beats = plane_beats;
        next.cw_bits = cw_bits;
        next.job = event_q.job;
        act.sreq = 1'b1;
      end

      EvGrant: begin
        stale = cur.state != CtxWaitGrant || event_q.seq != cur.seq;
        next.state = CtxWaitIssue;
        next.slot = event_q.slot;
        act.enq = 1'b1;
      end

      EvIssued: begin
        stale = cur.state != CtxWaitIssue || cur.read_outstanding;
        next.state = CtxReading;
        next.read_outstanding = 1'b1;
        next.reads = cur.reads + 1'b1;
        act.timer = 1'b1;
        act.timer_arm = 1'b1;
      end

      EvReadDone: begin
        if (cur.state == CtxReading && event_q.seq == cur.seq) begin
          next.read_outstanding = 1'b0;
          act.timer = 1'b1;
          if (event_q.status != ReadOk) begin
            finish = 1'b1;
            finish_status = StatusFlashError;
            act.rel = 1'b1;
            act.rel_staging = 1'b1;
          end else if (event_q.erased) begin
            finish = 1'b1;
            finish_status = StatusErased;
            act.rel = 1'b1;
            act.rel_staging = 1'b1;
          end else begin
            next.state = CtxDecoding;
            act.disp   = 1'b1;
          end
        end else begin
          // A read abandoned at its timeout that ended before staging saw
          // the release: no drained event follows, so this ends the hold.
          stale = !(cur.state == CtxFinished && cur.read_outstanding && event_q.seq == cur.seq);
          next.read_outstanding = 1'b0;
          act.held_down = 1'b1;
        end
      end

      EvDrained: begin
        stale = !(cur.state == CtxFinished && cur.read_outstanding && event_q.seq == cur.seq);
        next.read_outstanding = 1'b0;
        act.held_down = 1'b1;
      end

      EvExpired: begin
        // An expiry that meets a read already ended is dropped, because the
        // sweep may look at a context just before its read-end write lands.
        if (cur.state == CtxReading && event_q.seq == cur.seq) begin
          finish = 1'b1;
          finish_status = StatusFlashError;
          act.rel = 1'b1;
          act.rel_staging = 1'b1;
          act.timer = 1'b1;
          act.err = 1'b1;
          act.held_up = 1'b1;
        end
      end

      EvResult: begin
        stale = cur.state != CtxDecoding;
        next.iterations = event_q.result.iterations;
        next.corrected = event_q.result.corrected;
        next.initial_weight = event_q.result.initial_weight;
        next.final_weight = event_q.result.final_weight;
        if (event_q.result.converged) begin
          next.state = CtxWaitVerdict;
        end else begin
          decode_failed = 1'b1;
          failed_weight = event_q.result.final_weight;
        end
      end

      EvVerdict: begin
        stale = cur.state != CtxWaitVerdict;
        if (!event_q.write_ok) begin
          finish = 1'b1;
          finish_status = StatusWriteError;
          finish_decoded = 1'b1;
        end else if (!event_q.crc_ok) begin
          decode_failed = 1'b1;
        end else begin
          finish = 1'b1;
          finish_status = StatusOk;
          finish_decoded = 1'b1;
        end
      end

      EvAccepted: begin
        stale = cur.state != CtxFinished || cur.finish_accepted;
        next.finish_accepted = 1'b1;
      end

      default: begin
        stale = 1'b1;
      end
    endcase

    // Pick the next step after a failed decode. Every escalation step is
    // still to come, so the job ends uncorrectable.
    if (decode_failed) begin
      finish = 1'b1;
      finish_status = StatusUncorrectable;
      finish_decoded = 1'b1;
      finish_weight = failed_weight;
    end

    // Queue the finish
    if (finish) begin
      next.state = CtxFinished;
      next.finish_queued = 1'b1;
      act.fin = 1'b1;
    end

    // Release the context once its finish is accepted and its read has ended
    if (next.state == CtxFinished && next.finish_accepted && !next.read_outstanding) begin
      next.state = CtxIdle;
      next.finish_queued = 1'b0;
      next.finish_accepted = 1'b0;
      act.rel = 1'b1;
      act.rel_staging = 1'b0;
    end

    // Leave the context untouched on an event it cannot take
    if (stale) begin
      next = cur;
      act  = '0;
    end
  end

  // Build the outputs of the event
  always_comb begin
    sreq = '{
        ctx: event_q.ctx,
        seq: cur.seq + 1'b1,
        slot_class: 32'(event_q.ctx) < HOST_CTX ? ClassNormal : ClassMember,
        slots: 2'd1,
        strobes: StrobeW'(1),
        plane_beats: plane_beats,
        cw_bits: cw_bits
    };

    disp = '{ctx: event_q.ctx, slot: cur.slot, profile: cur.job.profile, gen: cur.job.gen};

    enq = '{
        read_tag: '{ctx: event_q.ctx, seq: cur.seq},
        die: cur.job.die,
        row: cur.job.row,
        cw_index: cur.job.cw_index,
        page_type: cur.job.page_type,
        offsets: cur.offsets,
        strobes: StrobeW'(1),
        spacing: '0,
        plane_beats: cur.plane_beats
    };

    fin = '{
        ctx: event_q.ctx,
        status: finish_status,
        step: cur.step,
        reads: cur.reads,
        iterations: finish_decoded ? next.iterations : '0,
        corrected: finish_decoded ? next.corrected : '0,
        offsets: cur.offsets,
        syndrome_weight: finish_weight
    };

    err = '{code: ErrReadTimeout, info: ErrInfoW'({event_q.ctx, cur.seq})};
  end

  // Register the write-back and the queue writes
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s2_valid_q <= 1'b0;
      s2_act_q <= '0;
      r_valid_q <= 1'b0;
      held_q <= '0;
    end else begin
      s2_valid_q <= s1_valid_q;
      s2_act_q <= s1_valid_q ? act : '0;
      r_valid_q <= s2_valid_q;
      held_q <= held_q + (CtxW + 1)'(s2_act_q.held_up) - (CtxW + 1)'(s2_act_q.held_down);
    end
  end

  always_ff @(posedge clk_i) begin
    if (s1_valid_q) begin
      s2_ctx_q   <= event_q.ctx;
      s2_entry_q <= next;
      s2_sreq_q  <= sreq;
      s2_disp_q  <= disp;
      s2_fin_q   <= fin;
      s2_enq_q   <= enq;
      s2_err_q   <= err;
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
  assign fin_push_o = s2_act_q.fin;
  assign fin_o = s2_fin_q;
  assign enq_valid_o = s2_act_q.enq;
  assign enq_req_o = s2_enq_q;
  assign timer_write_o = s2_act_q.timer;
  assign timer_ctx_o = s2_ctx_q;
  assign timer_arm_o = s2_act_q.timer_arm;
  assign timer_seq_o = s2_entry_q.seq;
  assign held_ctx_o = held_q;
  assign err_valid_o = s2_act_q.err;
  assign err_o = s2_err_q;

  `KS_ASSERT_INIT(g_ctx_check, NUM_CTX >= 2 && NUM_CTX <= MaxCtx && HOST_CTX <= NUM_CTX)
  `KS_ASSERT_INIT(g_dec_check, NUM_HARD_DEC >= 1)

  // Check the sources
  `KS_ASSERT(issued_taken_a, issued_valid_i |-> take_issued)
  `KS_ASSERT(sevt_kind_a, sevt_valid_i |-> sevt_i.kind inside {StgGrant, StgReadDone, StgDrained})
  `KS_ASSERT(event_ctx_range_a, s0_valid |-> 32'(s0_event.ctx) < NUM_CTX)
  `KS_ASSERT(job_geometry_a, s1_valid_q && event_q.kind == EvJob |-> product < (1 << CwBitsW))

  // Check each event against the context state
  `KS_ASSERT(event_expected_a, s1_valid_q |-> !stale)
  `KS_ASSERT(finish_once_a, s1_valid_q && act.fin |-> !cur.finish_queued)
  `KS_ASSERT(finish_flag_a, s1_valid_q |-> cur.finish_queued == (cur.state == CtxFinished))
  `KS_ASSERT(idle_clean_a,
             s1_valid_q && cur.state == CtxIdle |-> !cur.read_outstanding && !cur.finish_accepted)
  `KS_ASSERT(one_release_a, s1_valid_q && act.rel && !act.rel_staging |-> !act.fin)
  `KS_ASSERT(held_bound_a, 32'(held_q) <= NUM_CTX)
  `KS_ASSERT(held_down_a, s2_act_q.held_down |-> held_q != '0)

  `KS_ASSERT_KNOWN(s1_valid_known_a, s1_valid_q)
  `KS_ASSERT_KNOWN(act_known_a, s2_act_q)
  `KS_ASSERT_KNOWN(ev_known_a, s1_valid_q ? event_q.kind : EvJob)

  `KS_COVER(forward_write_c, s1_valid_q && s2_valid_q && s2_ctx_q == event_q.ctx)
  `KS_COVER(forward_last_c, s1_valid_q && r_valid_q && r_ctx_q == event_q.ctx)
  `KS_COVER(timeout_c, s1_valid_q && event_q.kind == EvExpired && act.fin)
  `KS_COVER(late_done_c, s1_valid_q && event_q.kind == EvReadDone && act.held_down)
  `KS_COVER(drained_c, s1_valid_q && event_q.kind == EvDrained && act.rel)

endmodule
