// Recovery event decision

`include "ks_assert.svh"

module ks_recovery_step
  import ks_pkg::*;
  import ks_recovery_pkg::*;
#(
    parameter int unsigned HOST_CTX = 256
) (
    input rec_cfg_t cfg_i,
    input event_t event_i,
    input ctx_entry_t cur_i,

    // The job's die has a free recovery place and nobody waiting for one
    input logic die_room_i,

    output ctx_entry_t next_o,
    output action_t act_o,
    output logic stale_o,
    output die_op_e die_op_o,

    output slot_req_t   sreq_o,
    output hard_disp_t  disp_o,
    output soft_disp_t  sdisp_o,
    output fin_entry_t  fin_o,
    output flash_req_t  enq_o,
    output trk_lookup_t lookup_o,
    output job_t        rb_o,
    output err_t        err_o,
    output rec_stat_t   stat_o
);

  localparam int unsigned BalanceW = CwBitsW + 2;
  localparam logic [StrobeW-1:0] SevenStrobes = StrobeW'(7);

  typedef logic signed [BalanceW-1:0] balance_t;

  logic member;
  seq_t read_seq;
  logic grant_seq_ok;
  balance_t balance_signed;
  logic [ScoreW-1:0] balance;
  logic [ScoreW-1:0] score;
  logic moved;

  // First half of the decision, up to the planner
  ctx_entry_t mid;
  action_t act_mid;
  logic stale;
  die_op_e die_op_mid;
  logic fail;
  logic history;
  logic plan_req;
  plan_from_e plan_from;
  logic direct_read;
  step_e direct_step;
  offsets_t direct_offsets;
  logic flash_fail;
  logic end_mid;
  logic finish_mid;
  status_e status_mid;
  step_e step_mid;
  logic decoded_mid;
  logic [SyndW-1:0] weight_mid;
  logic update_mid;
  plan_t plan;

  // Second half
  ctx_entry_t next;
  action_t act;
  die_op_e die_op;
  logic read_req;
  logic read_soft;
  step_e read_step;
  offsets_t read_offsets;
  logic end_req;
  logic to_stripe;
  logic finish;
  status_e finish_status;
  step_e finish_step;
  logic finish_decoded;
  logic [SyndW-1:0] finish_weight;
  logic finish_update;

  assign member = 32'(event_i.ctx) >= HOST_CTX;

  // Tag the slot request and the read with the number the issue will take.
  // The grant is matched from the event side, off the table read path.
  assign read_seq = cur_i.seq + 1'b1;
  assign grant_seq_ok = event_i.seq - 1'b1 == cur_i.seq;

  // Score the read: ones balance from the zero count, or the initial weight
  assign balance_signed = balance_t'({2'b00, cur_i.cw_bits}) -
      balance_t'({1'b0, event_i.zeros, 1'b0});
  assign balance = ScoreW'(balance_signed < 0 ? -balance_signed : balance_signed);
  assign score = cfg_i.score_sel == ScoreBalance ? cur_i.balance :
      ScoreW'(event_i.result.initial_weight);
  assign moved = score < cur_i.best_score;

  // Apply the event
  always_comb begin
    mid = cur_i;
    act_mid = '0;
    stale = 1'b0;
    die_op_mid = DieNone;
    fail = 1'b0;
    history = 1'b0;
    plan_req = 1'b0;
    plan_from = PlanEnd;
    direct_read = 1'b0;
    direct_step = StepFirstRead;
    direct_offsets = cur_i.offsets;
    flash_fail = 1'b0;
    end_mid = 1'b0;
    finish_mid = 1'b0;
    status_mid = StatusOk;
    step_mid = cur_i.step;
    decoded_mid = 1'b0;
    weight_mid = '0;
    update_mid = 1'b0;

    unique case (event_i.kind)
      EvJob: begin
        stale = cur_i.state != CtxIdle;
        mid = '0;
        mid.state = CtxLookup;
        mid.seq = cur_i.seq;
        mid.budget = cfg_i.read_budget;
        mid.step = StepFirstRead;
        mid.offsets = event_i.job.offsets;
        mid.first_offsets = event_i.job.offsets;
        mid.best_score = '1;
        mid.valley = ValleyIdle;
        mid.plane_beats = event_i.size.plane_beats;
        mid.cw_bits = event_i.size.cw_bits;
        mid.job = event_i.job;
        act_mid.lookup = 1'b1;
      end

      EvAnswer: begin
        stale = cur_i.state != CtxLookup;
        if (cur_i.aborted) begin
          finish_mid = 1'b1;
          status_mid = StatusUncorrectable;
          weight_mid = cur_i.final_weight;
        end else if (!cur_i.lookup_history) begin
          direct_read = 1'b1;
          direct_step = StepFirstRead;
          direct_offsets = event_i.hit ? event_i.offsets : cur_i.job.offsets;
          mid.first_offsets = direct_offsets;
        end else if (event_i.hit && event_i.offsets != cur_i.first_offsets &&
                     cur_i.reads < cur_i.budget) begin
          direct_read = 1'b1;
          direct_step = StepHistory;
          direct_offsets = event_i.offsets;
          mid.hist_read = 1'b1;
          mid.hist_offsets = event_i.offsets;
        end else begin
          plan_req  = 1'b1;
          plan_from = PlanRetry;
        end
      end

      EvGrant: begin
        stale = cur_i.state != CtxWaitGrant || !grant_seq_ok;
        mid.slot = event_i.slot;
        if (cur_i.aborted) begin
          act_mid.rel = 1'b1;
          act_mid.rel_staging = 1'b1;
          finish_mid = 1'b1;
          status_mid = StatusUncorrectable;
          weight_mid = cur_i.final_weight;
        end else begin
          mid.state   = CtxWaitIssue;
          act_mid.enq = 1'b1;
        end
      end

      EvIssued: begin
        stale = cur_i.state != CtxWaitIssue || cur_i.read_outstanding;
        mid.state = CtxReading;
        mid.read_outstanding = 1'b1;
        mid.seq = read_seq;
        mid.reads = cur_i.reads + 1'b1;
        act_mid.timer = 1'b1;
        act_mid.timer_arm = 1'b1;
      end

      EvReadDone: begin
        if (cur_i.state == CtxReading && event_i.seq == cur_i.seq) begin
          mid.read_outstanding = 1'b0;
          act_mid.timer = 1'b1;
          if (event_i.status != ReadOk) begin
            act_mid.rel = 1'b1;
            act_mid.rel_staging = 1'b1;
            flash_fail = 1'b1;
          end else if (!cur_i.soft_read && cur_i.step == StepFirstRead && event_i.erased) begin
            act_mid.rel = 1'b1;
            act_mid.rel_staging = 1'b1;
            finish_mid = 1'b1;
            status_mid = StatusErased;
          end else if (cur_i.aborted) begin
            act_mid.rel = 1'b1;
            act_mid.rel_staging = 1'b1;
            finish_mid = 1'b1;
            status_mid = StatusUncorrectable;
            weight_mid = cur_i.final_weight;
          end else if (cur_i.soft_read) begin
            mid.state = CtxDecoding;
            mid.step = StepSoftDecode;
            act_mid.sdisp = 1'b1;
          end else begin
            mid.state = CtxDecoding;
            mid.balance = balance;
            act_mid.disp = 1'b1;
          end
        end else begin
          // A read abandoned at its timeout that ended before staging saw
          // the release: no drained event follows, so this ends the hold.
          stale = !(cur_i.state inside {CtxFinished, CtxStripe} && cur_i.read_outstanding &&
                    event_i.seq == cur_i.seq);
          mid.read_outstanding = 1'b0;
          act_mid.held_down = 1'b1;
        end
      end

      EvDrained: begin
        stale = !(cur_i.state inside {CtxFinished, CtxStripe} && cur_i.read_outstanding &&
                  event_i.seq == cur_i.seq);
        mid.read_outstanding = 1'b0;
        act_mid.held_down = 1'b1;
      end

      EvExpired: begin
        // An expiry that meets a read already ended is dropped, because the
        // sweep may look at a context just before its read-end write lands.
        if (cur_i.state == CtxReading && event_i.seq == cur_i.seq) begin
          act_mid.rel = 1'b1;
          act_mid.rel_staging = 1'b1;
          act_mid.timer = 1'b1;
          act_mid.err = 1'b1;
          act_mid.held_up = 1'b1;
          flash_fail = 1'b1;
        end
      end

      EvResult: begin
        stale = cur_i.state != CtxDecoding || cur_i.soft_read;
        mid.iterations = event_i.result.iterations;
        mid.corrected = event_i.result.corrected;
        mid.final_weight = event_i.result.final_weight;

        // Keep the lowest score, the earliest on a tie
        if (moved) begin
          mid.best_offsets = cur_i.offsets;
          mid.best_score   = score;
        end

        // Note which way the valley probes moved the best point
        if (cur_i.step == StepValley) begin
          unique case (cur_i.valley)
            ValleyMinus: begin
              mid.valley_moved = cur_i.valley_moved || moved;
              if (moved) begin
                mid.valley_plus = 1'b0;
              end
            end
            ValleyPlus: begin
              mid.valley_moved = cur_i.valley_moved || moved;
              if (moved) begin
                mid.valley_plus = 1'b1;
              end
            end
            default: mid.valley_moved = moved;
          endcase
        end

        if (event_i.result.converged) begin
          mid.state = CtxWaitVerdict;
        end else begin
          fail = 1'b1;
        end
      end

      EvSoftResult: begin
        stale = cur_i.state != CtxDecoding || !cur_i.soft_read;
        mid.iterations = event_i.result.iterations;
        mid.corrected = event_i.result.corrected;
        mid.final_weight = event_i.result.final_weight;
        if (event_i.result.converged) begin
          mid.state = CtxWaitVerdict;
        end else begin
          fail = 1'b1;
        end
      end

      EvVerdict: begin
        if (cur_i.state == CtxWaitVerdict) begin
          decoded_mid = 1'b1;
          if (!event_i.write_ok) begin
            finish_mid = 1'b1;
            status_mid = StatusWriteError;
          end else if (cur_i.aborted) begin
            finish_mid = 1'b1;
            status_mid = StatusUncorrectable;
          end else if (!event_i.crc_ok) begin
            fail = 1'b1;
          end else begin
            finish_mid = 1'b1;
            status_mid = StatusOk;
            update_mid = cur_i.step != StepFirstRead;
          end
        end else begin
          stale = !(cur_i.state == CtxStripe && cur_i.rebuilt);
          finish_mid = 1'b1;
          step_mid = StepStripe;
          status_mid = !event_i.write_ok ? StatusWriteError :
              !event_i.crc_ok ? StatusUncorrectable : StatusOk;
        end
      end

      EvStripe: begin
        stale = cur_i.state != CtxStripe || cur_i.rebuilt;
        mid.rebuilt = event_i.ok;
        if (!event_i.ok) begin
          finish_mid = 1'b1;
          status_mid = StatusUncorrectable;
          step_mid   = StepStripe;
        end
      end

      EvAdmit: begin
        stale = cur_i.state != CtxWaitPlace;
        mid.counted = 1'b1;
        history = 1'b1;
      end

      EvAbort: begin
        // A stop that finds the member finished or its context already free
        // has nothing left to stop
        if (member && !(cur_i.state inside {CtxIdle, CtxFinished})) begin
          mid.aborted = 1'b1;
        end
      end

      EvAccepted: begin
        stale = cur_i.state != CtxFinished || cur_i.finish_accepted;
        mid.finish_accepted = 1'b1;
      end

      default: begin
        stale = 1'b1;
      end
    endcase

    // Take the next step after a failed decode
    if (fail) begin
      if (cur_i.aborted) begin
        finish_mid  = 1'b1;
        status_mid  = StatusUncorrectable;
        decoded_mid = 1'b1;
        weight_mid  = mid.final_weight;
      end else begin
        unique case (cur_i.step)
          StepFirstRead: begin
            if (member) begin
              history = 1'b1;
            end else if (die_room_i) begin
              mid.counted = 1'b1;
              die_op_mid = DieEnter;
              history = 1'b1;
            end else begin
              mid.state  = CtxWaitPlace;
              die_op_mid = DieWait;
            end
          end
          StepHistory, StepRetry: begin
            plan_req  = 1'b1;
            plan_from = PlanRetry;
          end
          StepValley: begin
            plan_req  = 1'b1;
            plan_from = PlanValley;
          end
          default: end_mid = 1'b1;
        endcase
      end
    end

    // Look the key up again for the history step, even with no read left,
    // because every failed job counts its second lookup in the statistics
    if (history) begin
      mid.state = CtxLookup;
      mid.lookup_history = 1'b1;
      act_mid.lookup = 1'b1;
    end
  end

  ks_recovery_plan u_plan (
      .cfg_i (cfg_i),
      .ctx_i (mid),
      .from_i(plan_from),
      .plan_o(plan)
  );

  // Finish the decision
  always_comb begin
    next = mid;
    act = act_mid;
    die_op = die_op_mid;
    read_req = direct_read;
    read_soft = 1'b0;
    read_step = direct_step;
    read_offsets = direct_offsets;
    end_req = end_mid;
    to_stripe = 1'b0;
    finish = finish_mid;
    finish_status = status_mid;
    finish_step = step_mid;
    finish_decoded = decoded_mid;
    finish_weight = weight_mid;
    finish_update = update_mid;

    // Follow the planner
    if (plan_req) begin
      next.retry_next = plan.retry_next;
      next.valley = plan.valley;
      next.valley_reads = plan.valley_reads;
      next.valley_anchor = plan.valley_anchor;
      if (plan.read) begin
        read_req = 1'b1;
        read_soft = plan.soft_read;
        read_step = plan.step;
        read_offsets = plan.offsets;
      end else begin
        end_req = 1'b1;
      end
    end

    // Request the slots of the next read
    if (read_req) begin
      next.state = CtxWaitGrant;
      next.step = read_step;
      next.offsets = read_offsets;
      next.soft_read = read_soft;
      next.strobes = read_soft ? cfg_i.soft_strobes : StrobeW'(1);
      next.spacing = read_soft ? cfg_i.soft_spacing : '0;
      act.sreq = 1'b1;
    end

    // Hand a read that failed on the flash to stripe rebuild when there is one
    if (flash_fail) begin
      if (!member && mid.job.stripe_width != '0) begin
        to_stripe = 1'b1;
      end else begin
        finish = 1'b1;
        finish_status = StatusFlashError;
      end
    end

    // End the escalation
    if (end_req) begin
      if (!member && mid.job.stripe_width != '0) begin
        to_stripe = 1'b1;
      end else begin
        finish = 1'b1;
        finish_status = StatusUncorrectable;
        finish_decoded = 1'b1;
        finish_weight = mid.final_weight;
      end
    end

    if (to_stripe) begin
      next.state = CtxStripe;
      next.rebuilt = 1'b0;
      act.rb = 1'b1;
    end

    if (finish) begin
      next.state = CtxFinished;
      next.finish_queued = 1'b1;
      act.fin = 1'b1;
    end

    // Give up the recovery place at the end of the job or at stripe rebuild
    if ((finish || to_stripe) && mid.counted) begin
      next.counted = 1'b0;
      die_op = die_op_mid == DieEnter ? DieNone : DieLeave;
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
      next   = cur_i;
      act    = '0;
      die_op = DieNone;
    end
  end

  // Build the queue entries
  always_comb begin
    slot_class_e read_class;
    logic [1:0] read_slots;

    read_class = member ? ClassMember : next.step == StepFirstRead ? ClassNormal : ClassRecovery;
    read_slots = !next.soft_read ? 2'd1 : next.strobes == SevenStrobes ? 2'd3 : 2'd2;

    sreq_o = '{
        ctx: event_i.ctx,
        seq: read_seq,
        slot_class: read_class,
        slots: read_slots,
        strobes: next.strobes,
        plane_beats: next.plane_beats,
        cw_bits: next.cw_bits
    };

    disp_o = '{
        ctx: event_i.ctx,
        slot: cur_i.slot[0],
        profile: cur_i.job.profile,
        gen: cur_i.job.gen
    };

    sdisp_o = '{
        ctx: event_i.ctx,
        slot: cur_i.slot,
        strobes: cur_i.strobes,
        profile: cur_i.job.profile,
        gen: cur_i.job.gen,
        page_type: cur_i.job.page_type,
        bucket: cur_i.job.bucket
    };

    enq_o = '{
        read_tag: '{ctx: event_i.ctx, seq: read_seq},
        die: cur_i.job.die,
        row: cur_i.job.row,
        cw_index: cur_i.job.cw_index,
        page_type: cur_i.job.page_type,
        offsets: cur_i.offsets,
        strobes: cur_i.strobes,
        spacing: cur_i.spacing,
        plane_beats: cur_i.plane_beats
    };

    fin_o.update = finish_update;
    fin_o.health = member && finish_decoded && !cur_i.aborted &&
        finish_status inside {StatusOk, StatusUncorrectable};
    fin_o.trk = '{
        die: mid.job.die,
        row: mid.job.row,
        page_type: mid.job.page_type,
        offsets: cur_i.offsets
    };
    fin_o.fin = '{
        ctx: event_i.ctx,
        die: mid.job.die,
        row: mid.job.row,
        page_type: mid.job.page_type,
        status: finish_status,
        step: finish_step,
        reads: next.reads,
        iterations: finish_decoded ? next.iterations : '0,
        corrected: finish_decoded ? next.corrected : '0,
        offsets: cur_i.offsets,
        syndrome_weight: finish_status == StatusUncorrectable ? finish_weight : '0
    };

    lookup_o = '{
        ctx: event_i.ctx,
        die: next.job.die,
        row: next.job.row,
        page_type: next.job.page_type
    };

    rb_o = next.job;
    rb_o.ctx = event_i.ctx;

    err_o = '{code: ErrReadTimeout, info: ErrInfoW'({event_i.ctx, cur_i.seq})};

    stat_o = '{
        hard_dec: !stale && event_i.kind == EvResult,
        soft_dec: !stale && event_i.kind == EvSoftResult,
        iterations: event_i.result.iterations,
        corrected: event_i.result.corrected,
        read_timeout: !stale && act.err
    };
  end

  assign next_o   = next;
  assign act_o    = act;
  assign stale_o  = stale;
  assign die_op_o = die_op;

  `KS_ASSERT_INIT(g_host_check, HOST_CTX >= 1 && HOST_CTX <= MaxHostCtx)

endmodule
