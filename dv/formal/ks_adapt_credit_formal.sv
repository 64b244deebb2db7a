// Adaptation credit and queue proof harness

module ks_adapt_credit_formal
  import ks_pkg::*;
  import ks_adapt_pkg::*;
  import ks_adapt_env_pkg::*;
#(
    parameter int unsigned HOST_CTX = 5,
    parameter int unsigned NUM_CTX = 6,
    parameter int unsigned MAX_Z = 2,
    parameter int unsigned LOAD_CYCLES = 3,
    localparam int unsigned CtxBits = $clog2(NUM_CTX)
) (
    input logic clk_i,
    input logic rst_ni,

    input logic                           enable_i,
    input logic         [NumProfiles-1:0] mask_i,
    input media_group_t [NumProfiles-1:0] group_i,
    input logic                           sweep_i,
    input logic                           flush_i,

    input logic        disp_valid_i,
    input adapt_disp_t disp_i,

    input logic res_valid_i,
    input logic res_converged_i,

    input logic          pay_valid_i,
    input payload_beat_t pay_i,

    input logic           verd_valid_i,
    input adapt_verdict_t verd_i,

    input logic add_ready_i
);

  localparam int unsigned Rows = index_rows(MAX_Z);
  localparam int unsigned MaxBytes = Rows * BeatBytes;
  localparam int unsigned LoadCountW = $clog2(LOAD_CYCLES + 1);
  localparam int unsigned Depth = AdaptQueueDepth;
  localparam int unsigned HeldW = $clog2(Depth + 1);
  localparam int unsigned VerdictCycles = 2;
  localparam int unsigned CountCycles = 4;
  localparam int unsigned AgeW = $clog2(CountCycles + 1);

  // Frame tracker, counts and queue, wired as in ks_adapt
  logic credit;
  logic open_valid;
  adapt_tag_t open_tag;
  adapt_key_t open_key;
  logic beat_valid;
  logic beat_last;
  beat_t beat_data;
  beat_index_t beat_index;
  beat_bits_t beat_bits;
  logic frame_drop;
  logic done_valid;
  frame_counts_t counts;
  logic add_valid;
  adapt_key_t add_key;
  frame_counts_t add_counts;
  logic room;
  logic [AdaptQueueW-1:0] queued;
  logic [AdaptDropW-1:0] queue_drop;

  ks_adapt_frame #(
      .HOST_CTX(HOST_CTX),
      .MAX_Z   (MAX_Z)
  ) u_frame (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .enable_i        (enable_i),
      .mask_i          (mask_i),
      .group_i         (group_i),
      .sweep_i         (sweep_i),
      .flush_i         (flush_i),
      .disp_valid_i    (disp_valid_i),
      .disp_i          (disp_i),
      .res_valid_i     (res_valid_i),
      .res_converged_i (res_converged_i),
      .row_valid_i     (1'b0),
      .row_i           ('0),
      .row_data_valid_i(1'b0),
      .row_data_i      ('0),
      .pay_valid_i     (pay_valid_i),
      .pay_i           (pay_i),
      .room_i          (room),
      .credit_o        (credit),
      .open_valid_o    (open_valid),
      .open_tag_o      (open_tag),
      .open_key_o      (open_key),
      .beat_valid_o    (beat_valid),
      .beat_last_o     (beat_last),
      .beat_data_o     (beat_data),
      .beat_index_o    (beat_index),
      .beat_bits_o     (beat_bits),
      .drop_o          (frame_drop)
  );

  ks_adapt_count u_count (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .beat_valid_i(beat_valid),
      .beat_last_i (beat_last),
      .beat_data_i (beat_data),
      .beat_index_i(beat_index),
      .beat_bits_i (beat_bits),
      .done_valid_o(done_valid),
      .counts_o    (counts)
  );

  ks_adapt_queue u_queue (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .open_valid_i(open_valid),
      .open_tag_i  (open_tag),
      .open_key_i  (open_key),
      .done_valid_i(done_valid),
      .counts_i    (counts),
      .verd_valid_i(verd_valid_i),
      .verd_i      (verd_i),
      .flush_i     (flush_i),
      .add_valid_o (add_valid),
      .add_ready_i (add_ready_i),
      .add_key_o   (add_key),
      .add_counts_o(add_counts),
      .room_o      (room),
      .queued_o    (queued),
      .drop_o      (queue_drop)
  );

  logic started_q = 1'b0;

  // Start in reset
  always_ff @(posedge clk_i) begin
    started_q <= 1'b1;
  end

  always_comb begin
    if (!started_q) begin
      assume (!rst_ni);
    end
  end

  // Soft decoder as the taps see it
  dec_state_e dec_q;
  logic [LoadCountW-1:0] load_cycles_q;
  logic [CtxBits-1:0] frame_ctx_q;
  logic [BeatIndexW-1:0] beat_q;
  logic [PayloadBytesW-1:0] bytes_q;
  logic failed;
  logic converged;
  logic last;
  logic [CtxBits-1:0] disp_ctx;
  logic [CtxBits-1:0] verd_ctx;

  assign disp_ctx = disp_i.tag.ctx[CtxBits-1:0];
  assign verd_ctx = verd_i.tag.ctx[CtxBits-1:0];

  // The specification gives eight cycles from the dispatch to the first
  // staging row. Allow the result from three cycles after the dispatch, the
  // fewest with which the credit, two cycles behind the opens, still counts
  // the previous frame's entry.
  ks_adapt_dec_env #(
      .CTX_BITS   (CtxBits),
      .MAX_Z      (MAX_Z),
      .LOAD_CYCLES(LOAD_CYCLES)
  ) u_dec (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .disp_valid_i   (disp_valid_i),
      .disp_i         (disp_i),
      .res_valid_i    (res_valid_i),
      .res_converged_i(res_converged_i),
      .pay_valid_i    (pay_valid_i),
      .pay_i          (pay_i),
      .credit_i       (credit),
      .state_o        (dec_q),
      .load_cycles_o  (load_cycles_q),
      .frame_ctx_o    (frame_ctx_q),
      .beat_o         (beat_q),
      .bytes_o        (bytes_q),
      .failed_o       (failed),
      .converged_o    (converged),
      .last_o         (last)
  );

  // Follow each context from its dispatch to its verdict, and the age of the
  // last beat until its frame's counts reach the queue
  typedef enum logic [1:0] {
    CtxFree    = 2'd0,
    CtxFrame   = 2'd1,
    CtxVerdict = 2'd2
  } ctx_state_e;

  ctx_state_e [NUM_CTX-1:0] ctx_q, ctx_d;
  logic [CtxBits-1:0] last_ctx_q;
  logic [AgeW-1:0] last_age_q;
  logic disp_held;

  always_comb begin
    ctx_d = ctx_q;
    if (verd_valid_i) begin
      ctx_d[verd_ctx] = CtxFree;
    end
    if (failed) begin
      ctx_d[frame_ctx_q] = CtxFree;
    end
    if (last) begin
      ctx_d[frame_ctx_q] = 32'(frame_ctx_q) < HOST_CTX ? CtxVerdict : CtxFree;
    end
    if (disp_valid_i) begin
      ctx_d[disp_ctx] = CtxFrame;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ctx_q <= '0;
      last_ctx_q <= '0;
      last_age_q <= AgeW'(CountCycles);
    end else begin
      ctx_q <= ctx_d;
      if (last) begin
        last_ctx_q <= frame_ctx_q;
        last_age_q <= AgeW'(1);
      end else if (last_age_q != AgeW'(CountCycles)) begin
        last_age_q <= last_age_q + 1'b1;
      end
    end
  end

  // Find a queue entry still held by the context to be dispatched
  always_comb begin
    disp_held = 1'b0;
    for (int unsigned e = 0; e < Depth; e++) begin
      disp_held |= u_queue.valid_q[e] && u_queue.tag_q[e].ctx == disp_i.tag.ctx;
    end
  end

  // Hold the other taps to the rules of the specification
  always_comb begin
    // Contexts 0 to NUM_CTX - 1, of which HOST_CTX are host contexts, and no
    // context with two frames between dispatch and verdict
    assume (disp_i.tag.ctx < ctx_t'(NUM_CTX));
    assume (verd_i.tag.ctx < ctx_t'(NUM_CTX));
    if (disp_valid_i) begin
      assume (ctx_q[disp_ctx] == CtxFree);
    end

    // Recovery dispatches a context again far later than a passed frame
    // waits for its add, so the context's entry is free by then
    if (disp_valid_i) begin
      assume (!disp_held);
    end

    // One verdict for each converged host frame, from two cycles after its
    // last beat. A free context may get verdicts that match no entry (hard
    // decodes, members, rebuilt payloads), never one whose frame is in the
    // decoder.
    if (verd_valid_i) begin
      assume (ctx_q[verd_ctx] != CtxFrame);
      assume (ctx_q[verd_ctx] != CtxVerdict || verd_ctx != last_ctx_q ||
              last_age_q >= AgeW'(VerdictCycles));
    end
  end

  // Shadow of the counted frame without an entry, and of the entry of each
  // context, which is open, dropped while it waits for its verdict, or passed
  typedef enum logic [1:0] {
    EntryNone    = 2'd0,
    EntryOpen    = 2'd1,
    EntryDropped = 2'd2,
    EntryPassed  = 2'd3
  } entry_state_e;

  logic waiting_q, waiting_d;
  logic counted_at_dispatch;
  entry_state_e [NUM_CTX-1:0] entry_q, entry_d;
  logic [HeldW-1:0] passed_q, passed_d;
  logic [VerdictStages-1:0] verd_q;
  logic [VerdictStages-1:0][CtxBits-1:0] verd_ctx_q;
  logic [VerdictStages-1:0] verd_pass_q;
  logic [VerdictStages-1:0] verd_expected_q;
  logic verd_match;
  logic [CtxBits-1:0] match_ctx;
  logic match_pass;
  logic verd_waiting;
  logic verd_in_flight;
  logic [CtxBits-1:0] open_ctx;
  logic [AdaptDropW-1:0] drops_due;
  logic add_due;
  logic frees;

  assign counted_at_dispatch = disp_i.tag.ctx < ctx_t'(HOST_CTX) && enable_i &&
      mask_i[disp_i.profile] && !sweep_i && !flush_i;
  assign open_ctx = open_tag.ctx[CtxBits-1:0];
  assign verd_match = verd_q[VerdictStages-1];
  assign match_ctx = verd_ctx_q[VerdictStages-1];
  assign match_pass = verd_pass_q[VerdictStages-1];

  // Follow each verdict through the stages ahead of the match, with whether
  // its context held a waiting entry at the handshake
  assign verd_waiting = entry_q[verd_ctx] == EntryOpen || entry_q[verd_ctx] == EntryDropped;

  always_comb begin
    verd_in_flight = 1'b0;
    for (int unsigned s = 0; s < VerdictStages; s++) begin
      verd_in_flight |= verd_q[s] && verd_ctx_q[s] == verd_ctx;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      verd_q <= '0;
      verd_expected_q <= '0;
    end else begin
      verd_q <= {verd_q[VerdictStages-2:0], verd_valid_i};
      verd_expected_q <= {verd_expected_q[VerdictStages-2:0], verd_valid_i && verd_waiting};
    end
  end

  always_ff @(posedge clk_i) begin
    verd_ctx_q  <= {verd_ctx_q[VerdictStages-2:0], verd_ctx};
    verd_pass_q <= {verd_pass_q[VerdictStages-2:0], verd_i.pass};
  end

  // Give a context with a waiting entry no second verdict while its first is
  // in the stages. The queue pairs by context, so the second would find the
  // entry already matched.
  always_comb begin
    if (verd_valid_i && verd_waiting) begin
      assume (!verd_in_flight);
    end
  end

  // Apply the verdict matched now, the open, the add and then the flush
  always_comb begin
    waiting_d = waiting_q;
    entry_d = entry_q;
    passed_d = passed_q;
    drops_due = '0;
    frees = 1'b0;

    if (waiting_q && (failed || flush_i)) begin
      waiting_d = 1'b0;
      drops_due = drops_due + 1'b1;
    end
    if (waiting_q && pay_valid_i) begin
      waiting_d = 1'b0;
    end
    if (disp_valid_i) begin
      waiting_d = counted_at_dispatch;
    end

    if (verd_match) begin
      unique case (entry_q[match_ctx])
        EntryOpen: begin
          if (match_pass && !flush_i) begin
            entry_d[match_ctx] = EntryPassed;
            passed_d = passed_d + 1'b1;
          end else begin
            entry_d[match_ctx] = EntryNone;
            drops_due = drops_due + 1'b1;
            frees = 1'b1;
          end
        end
        EntryDropped: begin
          entry_d[match_ctx] = EntryNone;
          frees = 1'b1;
        end
        default: ;
      endcase
    end

    if (open_valid) begin
      entry_d[open_ctx] = flush_i ? EntryDropped : EntryOpen;
      drops_due = drops_due + AdaptDropW'(flush_i);
    end

    add_due = passed_d != '0;
    if (add_valid && add_ready_i) begin
      passed_d = passed_d - 1'b1;
      frees = 1'b1;
    end

    if (flush_i) begin
      for (int unsigned c = 0; c < NUM_CTX; c++) begin
        if (entry_d[c] == EntryOpen) begin
          entry_d[c] = EntryDropped;
          drops_due  = drops_due + 1'b1;
        end else if (entry_d[c] == EntryPassed) begin
          entry_d[c] = EntryNone;
        end
      end
      drops_due = drops_due + AdaptDropW'(passed_d);
      frees = frees || passed_d != '0;
      passed_d = '0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      waiting_q <= 1'b0;
      entry_q   <= '0;
      passed_q  <= '0;
    end else begin
      waiting_q <= waiting_d;
      entry_q   <= entry_d;
      passed_q  <= passed_d;
    end
  end

  // Check that a frame opens an entry only while one is free, so the credit
  // keeps the queue from overflowing
  open_free_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (!open_valid ||
      room && u_queue.valid_q != '1));

  // Check that every counted frame is dropped once, in the frame tracker or
  // in the queue, and that only passed frames are added
  drops_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (32'(frame_drop) + 32'(queue_drop) ==
      32'(drops_due)));

  add_passed_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (!add_valid || add_due));

  // Check that the credit is high two cycles after an entry is freed, so
  // five cycles after the verdict handshake that frees it
  logic [1:0] freed_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      freed_q <= '0;
    end else begin
      freed_q <= {freed_q[0], frees};
    end
  end

  credit_freed_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (!freed_q[1] || credit));

  // Check the queue's pairing rules in this setting: a frame takes its entry
  // while no verdict of its context is on its way to the match, and a verdict
  // whose context held a waiting entry is matched
  logic open_verdict_pending;

  always_comb begin
    open_verdict_pending = verd_valid_i && verd_ctx == open_ctx;
    for (int unsigned s = 0; s + 1 < VerdictStages; s++) begin
      open_verdict_pending |= verd_q[s] && verd_ctx_q[s] == open_ctx;
    end
  end

  open_no_verdict_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (!open_valid || !open_verdict_pending));

  verdict_finds_entry_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (!verd_expected_q[VerdictStages-1] ||
      u_queue.matched));

  // Check that a verdict is matched only once its frame's counts are in
  match_counted_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (!u_queue.matched ||
      u_queue.counted_q[u_queue.match_entry]));

  // Invariants that close the induction: the frame tracker against the
  // decoder, the entry of each context, the passed entries in verdict order,
  // the counts on their way, the verdicts in the stages, and the credit seen
  // while a counted frame waits for its first beat. They name the internals, so the script reads the
  // queue's arrays as flops.
  localparam int unsigned EntryW = $clog2(Depth);

  logic [Depth-1:0] entry_valid;
  logic [Depth-1:0][CtxBits-1:0] entry_ctx;
  logic [HeldW-1:0] entries_held;
  logic [HeldW-1:0] entries_passed;
  logic [HeldW-1:0] contexts_held;
  logic [CtxBits-1:0] counting_ctx;
  logic [NUM_CTX-1:0] verd_staged;
  logic counts_due;
  logic frame_ok;
  logic entries_ok;
  logic order_ok;
  logic counts_ok;
  logic stages_ok;
  logic credit_ok;

  assign entry_valid = u_queue.valid_q;
  assign counting_ctx = entry_ctx[u_queue.counting_q];
  assign counts_due   = u_frame.opened_q || u_frame.beat_last_q || u_count.last_q != '0 ||
      u_count.done_q;

  // Mark the contexts with a verdict in the stages
  always_comb begin
    verd_staged = '0;
    for (int unsigned s = 0; s < VerdictStages; s++) begin
      if (verd_q[s] && 32'(verd_ctx_q[s]) < NUM_CTX) begin
        verd_staged[verd_ctx_q[s]] = 1'b1;
      end
    end
  end

  // Check the frame tracker against the decoder and the contexts
  always_comb begin
    frame_ok = waiting_q == (u_frame.counted_q && !u_frame.opened_q) &&
        u_frame.converged_q == (dec_q == DecWait || dec_q == DecPay) &&
        u_frame.pay_beat_q == beat_q && (beat_q == '0 || dec_q == DecPay) &&
        32'(beat_q) < Rows;
    if (beat_q != '0) begin
      frame_ok &= bytes_q > PayloadBytesW'(32'(beat_q) * BeatBytes) &&
          bytes_q <= PayloadBytesW'(MaxBytes);
    end
    if (u_frame.counted_q) begin
      frame_ok &= dec_q != DecIdle && 32'(frame_ctx_q) < HOST_CTX;
    end
    if (u_frame.opened_q) begin
      frame_ok &= dec_q == DecPay && u_frame.counted_q;
    end
    if (dec_q != DecIdle) begin
      frame_ok &= u_frame.tag_q.ctx == ctx_t'(frame_ctx_q) && ctx_q[frame_ctx_q] == CtxFrame &&
          32'(frame_ctx_q) < NUM_CTX;
    end
    frame_ok &= load_cycles_q != '0 && load_cycles_q <= LoadCountW'(LOAD_CYCLES);
    if (u_frame.open_valid_q) begin
      frame_ok &= u_frame.beat_last_q ? u_frame.open_tag_q.ctx == ctx_t'(last_ctx_q) :
          u_frame.opened_q && u_frame.open_tag_q.ctx == ctx_t'(frame_ctx_q);
    end
    for (int unsigned c = 0; c < NUM_CTX; c++) begin
      frame_ok &= ctx_q[c] == CtxFree || ctx_q[c] == CtxFrame || ctx_q[c] == CtxVerdict;
      if (ctx_q[c] == CtxFrame) begin
        frame_ok &= dec_q != DecIdle && frame_ctx_q == CtxBits'(c);
      end
      if (ctx_q[c] == CtxVerdict) begin
        frame_ok &= c < HOST_CTX;
      end
    end
    frame_ok &= 32'(last_ctx_q) < NUM_CTX && last_age_q != '0 && last_age_q <= AgeW'(CountCycles);
    if (last_age_q != AgeW'(CountCycles)) begin
      frame_ok &= dec_q == DecIdle || dec_q == DecLoad && 32'(load_cycles_q) <= 32'(last_age_q);
    end
  end

  // Check every entry held against its context, one entry a context
  always_comb begin
    entries_ok = 1'b1;
    entries_held = '0;
    entries_passed = '0;
    contexts_held = '0;
    for (int unsigned e = 0; e < Depth; e++) begin
      entry_ctx[e] = u_queue.tag_q[e].ctx[CtxBits-1:0];
      entries_held += HeldW'(entry_valid[e]);
      entries_passed += HeldW'(entry_valid[e] && u_queue.passed_q[e]);
    end
    for (int unsigned c = 0; c < NUM_CTX; c++) begin
      contexts_held += HeldW'(entry_q[c] == EntryOpen || entry_q[c] == EntryDropped);
      if (entry_q[c] == EntryOpen || entry_q[c] == EntryDropped) begin
        entries_ok &= c < HOST_CTX;
        entries_ok &= ctx_q[c] != CtxFree || verd_staged[c];
      end
    end
    for (int unsigned e = 0; e < Depth; e++) begin
      if (entry_valid[e]) begin
        entries_ok &= u_queue.tag_q[e].ctx < ctx_t'(HOST_CTX);
        entries_ok &= entry_q[entry_ctx[e]] == (u_queue.passed_q[e] ? EntryPassed :
            u_queue.dropped_q[e] ? EntryDropped : EntryOpen);
        entries_ok &= !u_queue.passed_q[e] || !u_queue.dropped_q[e] && u_queue.counted_q[e];
        entries_ok &= u_queue.counted_q[e] ||
            u_queue.counting_valid_q && u_queue.counting_q == EntryW'(e);
        for (int unsigned f = e + 1; f < Depth; f++) begin
          entries_ok &= !entry_valid[f] || entry_ctx[e] != entry_ctx[f];
        end
        if (dec_q != DecIdle && entry_ctx[e] == frame_ctx_q) begin
          entries_ok &= u_frame.opened_q && !u_frame.open_valid_q;
        end
      end else begin
        entries_ok &= !u_queue.passed_q[e];
      end
    end
    entries_ok &= entries_held == contexts_held + passed_q && entries_passed == passed_q &&
        u_queue.held_q == AdaptQueueW'(entries_held) &&
        u_queue.room_q == (entries_held != HeldW'(Depth));
    if (u_frame.open_valid_q) begin
      entries_ok &= entry_q[u_frame.open_tag_q.ctx[CtxBits-1:0]] != EntryOpen &&
          entry_q[u_frame.open_tag_q.ctx[CtxBits-1:0]] != EntryDropped;
    end
  end

  // Check the passed entries in verdict order
  always_comb begin
    order_ok = u_queue.order_count_q == AdaptQueueW'(passed_q) &&
        u_queue.order_tail_q == u_queue.order_head_q + EntryW'(u_queue.order_count_q);
    for (int unsigned i = 0; i < Depth; i++) begin
      if (i < 32'(passed_q)) begin
        order_ok &= entry_valid[u_queue.order_q[u_queue.order_head_q+EntryW'(i)]] &&
            u_queue.passed_q[u_queue.order_q[u_queue.order_head_q+EntryW'(i)]];
        for (int unsigned j = i + 1; j < Depth; j++) begin
          order_ok &= j >= 32'(passed_q) || u_queue.order_q[u_queue.order_head_q+EntryW'(i)] !=
              u_queue.order_q[u_queue.order_head_q+EntryW'(j)];
        end
      end
    end
  end

  // Check the counts on their way
  always_comb begin
    counts_ok = u_queue.counting_valid_q == (counts_due && !u_frame.open_valid_q) &&
        $countones({u_frame.beat_last_q, u_count.last_q, u_count.done_q}) <= 1;
    if (u_frame.beat_last_q) begin
      counts_ok &= last_age_q == AgeW'(1);
    end
    if (u_count.last_q[0]) begin
      counts_ok &= last_age_q == AgeW'(2);
    end
    if (u_count.last_q[1]) begin
      counts_ok &= last_age_q == AgeW'(3);
    end
    if (u_count.done_q) begin
      counts_ok &= last_age_q == AgeW'(4);
    end
    if (u_frame.beat_last_q || u_count.last_q != '0 || u_count.done_q) begin
      counts_ok &= !u_frame.opened_q &&
          (ctx_q[last_ctx_q] == CtxVerdict || verd_staged[last_ctx_q]);
    end
    if (u_queue.counting_valid_q) begin
      counts_ok &= entry_valid[u_queue.counting_q] && !u_queue.counted_q[u_queue.counting_q] &&
          (entry_q[counting_ctx] == EntryOpen || entry_q[counting_ctx] == EntryDropped);
      counts_ok &= u_frame.opened_q ? counting_ctx == frame_ctx_q : counting_ctx == last_ctx_q;
    end
  end

  // Check each verdict in the stages against the queue's copy. A verdict in
  // stage s that meets its frame's counts on their way is at least
  // VerdictCycles + s + 1 cycles behind the last beat, and a frame of its
  // context in the decoder is still loading.
  always_comb begin
    stages_ok = u_queue.verd_valid_q == verd_q;
    for (int unsigned s = 0; s < VerdictStages; s++) begin
      if (verd_q[s]) begin
        stages_ok &= u_queue.verd_q[s].tag.ctx == ctx_t'(verd_ctx_q[s]) &&
            u_queue.verd_q[s].pass == verd_pass_q[s] && 32'(verd_ctx_q[s]) < NUM_CTX;
        stages_ok &= verd_expected_q[s] == (entry_q[verd_ctx_q[s]] == EntryOpen ||
            entry_q[verd_ctx_q[s]] == EntryDropped);
        if (u_queue.counting_valid_q && counting_ctx == verd_ctx_q[s]) begin
          stages_ok &= 32'(last_age_q) >= VerdictCycles + s + 1;
        end
        if (dec_q != DecIdle && frame_ctx_q == verd_ctx_q[s]) begin
          stages_ok &= dec_q == DecLoad && 32'(load_cycles_q) <= s + 1;
        end
        for (int unsigned r = s + 1; r < VerdictStages; r++) begin
          if (verd_expected_q[s] || verd_expected_q[r]) begin
            stages_ok &= !verd_q[r] || verd_ctx_q[r] != verd_ctx_q[s];
          end
        end
      end
    end
  end

  // Check that a counted frame whose credit was seen finds a free entry
  always_comb begin
    credit_ok = 1'b1;
    if (waiting_q && dec_q == DecPay) begin
      credit_ok &= entries_held != HeldW'(Depth) && !u_frame.open_valid_q;
    end
    if (waiting_q && u_frame.credit_q &&
        (dec_q == DecWait || dec_q == DecLoad && load_cycles_q >= LoadCountW'(3))) begin
      credit_ok &= entries_held != HeldW'(Depth);
    end
    if (waiting_q && (dec_q == DecWait || dec_q == DecLoad && load_cycles_q >= LoadCountW'(2))) begin
      credit_ok &= !u_frame.open_valid_q;
    end
  end

  frame_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (frame_ok));

  entries_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (entries_ok));

  order_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (order_ok));

  counts_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (counts_ok));

  stages_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (stages_ok));

  credit_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (credit_ok));

  // Cover a counted frame held by a full queue until a verdict frees an entry
  credit_wait_c :
  cover property (@(posedge clk_i) disable iff (!rst_ni) (dec_q == DecWait && freed_q[1]));

endmodule
