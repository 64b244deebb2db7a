// Adaptation queue proof harness

module ks_adapt_queue_formal
  import ks_pkg::*;
  import ks_adapt_pkg::*;
#(
    parameter int unsigned CTX_BITS = 3,
    parameter bit KEY_CHECK = 1'b1
) (
    input logic clk_i,
    input logic rst_ni,

    input logic       open_valid_i,
    input adapt_tag_t open_tag_i,
    input adapt_key_t open_key_i,

    input logic          done_valid_i,
    input frame_counts_t counts_i,

    input logic           verd_valid_i,
    input adapt_verdict_t verd_i,

    input logic flush_i,
    input logic add_ready_i
);

  localparam int unsigned NumTags = 1 << CTX_BITS;
  localparam int unsigned Depth = AdaptQueueDepth;
  localparam int unsigned HeldW = $clog2(Depth + 1);

  // Context states as the rules see them at the queue's ports
  typedef enum logic [1:0] {
    TagIdle    = 2'd0,
    TagOpen    = 2'd1,
    TagDropped = 2'd2,
    TagPassed  = 2'd3
  } tag_state_e;

  logic                            add_valid;
  adapt_key_t                      add_key;
  frame_counts_t                   add_counts;
  logic                            room;
  logic          [AdaptQueueW-1:0] queued;
  logic          [ AdaptDropW-1:0] drop;

  ks_adapt_queue u_queue (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .open_valid_i(open_valid_i),
      .open_tag_i  (open_tag_i),
      .open_key_i  (open_key_i),
      .done_valid_i(done_valid_i),
      .counts_i    (counts_i),
      .verd_valid_i(verd_valid_i),
      .verd_i      (verd_i),
      .flush_i     (flush_i),
      .add_valid_o (add_valid),
      .add_ready_i (add_ready_i),
      .add_key_o   (add_key),
      .add_counts_o(add_counts),
      .room_o      (room),
      .queued_o    (queued),
      .drop_o      (drop)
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

  // Shadow of every context, the passed frames in verdict order, and the
  // frame whose counts are still on their way
  tag_state_e [NumTags-1:0] state_q, state_d;
  adapt_key_t [NumTags-1:0] key_q;
  logic [Depth-1:0][CTX_BITS-1:0] order_q, order_d;
  logic [HeldW-1:0] passed_q, passed_d;
  logic awaiting_q;
  logic [CTX_BITS-1:0] awaiting_tag_q;
  logic [VerdictStages-1:0] verd_q;
  adapt_verdict_t [VerdictStages-1:0] verd_held_q;
  logic [VerdictStages-1:0][CTX_BITS-1:0] stage_tag;
  logic verd_match_q;
  logic verd_in_flight;
  logic open_in_flight;
  logic [AdaptDropW-1:0] drops_due;
  logic [HeldW-1:0] held_q, held_d;
  logic [CTX_BITS-1:0] open_tag;
  logic [CTX_BITS-1:0] verd_tag;
  logic [CTX_BITS-1:0] held_verd_tag;
  logic add_taken;
  logic [CTX_BITS-1:0] head;
  logic head_valid;

  assign open_tag = open_tag_i.ctx[CTX_BITS-1:0];
  assign verd_tag = verd_i.tag.ctx[CTX_BITS-1:0];
  assign verd_match_q = verd_q[VerdictStages-1];
  assign held_verd_tag = stage_tag[VerdictStages-1];

  // Find the verdicts in the stages of the context of a new verdict, and those
  // of an opening context that would be matched after the open
  always_comb begin
    verd_in_flight = 1'b0;
    open_in_flight = 1'b0;
    for (int unsigned s = 0; s < VerdictStages; s++) begin
      stage_tag[s] = verd_held_q[s].tag.ctx[CTX_BITS-1:0];
      verd_in_flight |= verd_q[s] && stage_tag[s] == verd_tag;
      open_in_flight |= s + 1 < VerdictStages && verd_q[s] && stage_tag[s] == open_tag;
    end
  end
  assign add_taken = add_valid && add_ready_i;

  // Drive the taps as ks_adapt does: small contexts, zero counts, one frame
  // between an open and its counts, an open only into a free entry, never in
  // a flush cycle and never while a verdict of its context would be matched
  // after it, and one verdict in flight a context, never of a context whose
  // passed frame waits for its add. A verdict may come while its frame's counts are on
  // their way, which then arrive by the second cycle after it, as they do for
  // a verdict at t + 2.
  always_comb begin
    assume (open_tag_i.ctx < ctx_t'(NumTags));
    assume (verd_i.tag.ctx < ctx_t'(NumTags));
    assume (counts_i == '0);
    if (open_valid_i) begin
      assume (room && !awaiting_q && !flush_i && state_q[open_tag] == TagIdle);
      assume (!open_in_flight);
    end
    if (done_valid_i) begin
      assume (awaiting_q);
    end
    if (verd_q[VerdictStages-2] && awaiting_q && awaiting_tag_q == stage_tag[VerdictStages-2]) begin
      assume (done_valid_i);
    end
    if (verd_valid_i) begin
      assume (state_q[verd_tag] != TagPassed);
      assume (!(open_valid_i && open_tag == verd_tag));
      assume (!verd_in_flight);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      awaiting_q <= 1'b0;
      awaiting_tag_q <= '0;
      verd_q <= '0;
    end else begin
      if (open_valid_i) begin
        awaiting_q <= 1'b1;
        awaiting_tag_q <= open_tag;
      end else if (done_valid_i) begin
        awaiting_q <= 1'b0;
      end
      verd_q <= {verd_q[VerdictStages-2:0], verd_valid_i};
    end
  end

  always_ff @(posedge clk_i) begin
    verd_held_q <= {verd_held_q[VerdictStages-2:0], verd_i};
  end

  // Apply the events of a cycle: the verdict matched now, the open, the add
  // taken now, then the flush
  always_comb begin
    state_d = state_q;
    order_d = order_q;
    passed_d = passed_q;
    drops_due = '0;
    held_d = held_q;
    head = order_q[0];
    head_valid = passed_q != '0;

    if (verd_match_q) begin
      unique case (state_q[held_verd_tag])
        TagOpen: begin
          if (verd_held_q[VerdictStages-1].pass) begin
            state_d[held_verd_tag] = TagPassed;
            order_d[passed_d] = held_verd_tag;
            passed_d = passed_d + 1'b1;
          end else begin
            state_d[held_verd_tag] = TagIdle;
            drops_due = drops_due + 1'b1;
            held_d = held_d - 1'b1;
          end
        end
        TagDropped: begin
          state_d[held_verd_tag] = TagIdle;
          held_d = held_d - 1'b1;
        end
        default: ;
      endcase
    end
    if (!head_valid && passed_d != '0) begin
      head = order_d[0];
      head_valid = 1'b1;
    end

    if (open_valid_i) begin
      state_d[open_tag] = TagOpen;
      held_d = held_d + 1'b1;
    end

    if (add_taken && head_valid) begin
      state_d[head] = TagIdle;
      held_d = held_d - 1'b1;
      for (int unsigned i = 0; i + 1 < Depth; i++) order_d[i] = order_d[i+1];
      passed_d = passed_d - 1'b1;
    end

    if (flush_i) begin
      for (int unsigned t = 0; t < NumTags; t++) begin
        if (state_d[t] == TagOpen) begin
          state_d[t] = TagDropped;
          drops_due  = drops_due + 1'b1;
        end else if (state_d[t] == TagPassed) begin
          state_d[t] = TagIdle;
          drops_due = drops_due + 1'b1;
          held_d = held_d - 1'b1;
        end
      end
      passed_d = '0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q  <= '0;
      order_q  <= '0;
      passed_q <= '0;
      held_q   <= '0;
    end else begin
      state_q  <= state_d;
      order_q  <= order_d;
      passed_q <= passed_d;
      held_q   <= held_d;
    end
  end

  always_ff @(posedge clk_i) begin
    for (int unsigned t = 0; t < NumTags; t++) begin
      if (open_valid_i && open_tag == t[CTX_BITS-1:0]) key_q[t] <= open_key_i;
    end
  end

  // Check that every counted frame is dropped once or added once, in verdict
  // order, with its own key
  drops_exact_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (drop == drops_due));

  add_passed_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (!add_valid || head_valid && !flush_i));

  if (KEY_CHECK) begin : g_key
    add_key_a :
    assert property (@(posedge clk_i) disable iff (!rst_ni) (!add_valid || add_key == key_q[head]));
  end

  add_offered_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (add_valid || !head_valid || flush_i));

  // Check that the room comes back in the cycle after a verdict or an add
  // frees an entry, whatever else happens in that cycle
  logic frees;
  logic freed_q;

  assign frees = verd_match_q && (state_q[held_verd_tag] == TagDropped ||
      state_q[held_verd_tag] == TagOpen && !verd_held_q[VerdictStages-1].pass) ||
      add_taken && head_valid;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      freed_q <= 1'b0;
    end else begin
      freed_q <= frees;
    end
  end

  room_return_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (!freed_q || room));

  // Check the room and the entries held against the shadow
  room_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (room == (held_q < HeldW'(Depth))));

  queued_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (queued == AdaptQueueW'(held_q)));

  held_bound_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (held_q <= HeldW'(Depth)));

  // Invariants that close the induction: each context's state against the
  // entry that holds it, the order of the passed entries, and the frame
  // whose counts are on their way. They name the queue's arrays, so the
  // script reads them as flops.
  localparam int unsigned EntryW = $clog2(Depth);

  logic [Depth-1:0] entry_valid, entry_dropped, entry_counted, entry_passed;
  logic [Depth-1:0][CTX_BITS-1:0] entry_tag;
  logic entries_ok;
  logic order_ok;
  logic pending_ok;
  int unsigned entries_held;
  int unsigned tags_held;
  int unsigned tags_passed;

  assign entry_valid   = u_queue.valid_q;
  assign entry_dropped = u_queue.dropped_q;
  assign entry_counted = u_queue.counted_q;
  assign entry_passed  = u_queue.passed_q;

  always_comb begin
    entries_ok = 1'b1;
    entries_held = 0;
    tags_held = 0;
    tags_passed = 0;
    for (int unsigned e = 0; e < Depth; e++) begin
      entry_tag[e] = u_queue.tag_q[e].ctx[CTX_BITS-1:0];
      entries_held += 32'(entry_valid[e]);
    end
    for (int unsigned t = 0; t < NumTags; t++) begin
      tags_held += 32'(state_q[t] != TagIdle);
      tags_passed += 32'(state_q[t] == TagPassed);
    end

    // Map every entry held to its context, one entry a context
    for (int unsigned e = 0; e < Depth; e++) begin
      if (entry_valid[e]) begin
        entries_ok &= u_queue.tag_q[e].ctx < ctx_t'(NumTags);
        entries_ok &= state_q[entry_tag[e]] ==
            (entry_passed[e] ? TagPassed : entry_dropped[e] ? TagDropped : TagOpen);
        entries_ok &= !(entry_passed[e] && entry_dropped[e]);
        entries_ok &= !KEY_CHECK || key_q[entry_tag[e]] == u_queue.key_q[e];
        entries_ok &= entry_counted[e] ||
            u_queue.counting_valid_q && u_queue.counting_q == EntryW'(e);
        for (int unsigned f = e + 1; f < Depth; f++) begin
          entries_ok &= !entry_valid[f] || entry_tag[e] != entry_tag[f];
        end
      end else begin
        entries_ok &= !entry_passed[e];
      end
    end
    entries_ok &= entries_held == tags_held && entries_held == 32'(held_q) &&
        32'(u_queue.held_q) == entries_held && u_queue.room_q == (entries_held != Depth);
  end

  // Check the passed entries in verdict order against the model's order
  always_comb begin
    order_ok = 32'(u_queue.order_count_q) == tags_passed &&
        u_queue.order_count_q == AdaptQueueW'(passed_q) &&
        u_queue.order_tail_q == u_queue.order_head_q + EntryW'(u_queue.order_count_q);
    for (int unsigned i = 0; i < Depth; i++) begin
      if (i < 32'(passed_q)) begin
        order_ok &= entry_valid[u_queue.order_q[u_queue.order_head_q+EntryW'(i)]] &&
            entry_passed[u_queue.order_q[u_queue.order_head_q+EntryW'(i)]] &&
            entry_tag[u_queue.order_q[u_queue.order_head_q+EntryW'(i)]] == order_q[i] &&
            state_q[order_q[i]] == TagPassed;
        for (int unsigned j = i + 1; j < Depth; j++) begin
          order_ok &= j >= 32'(passed_q) || order_q[i] != order_q[j];
        end
      end
    end
  end

  // Check the frame awaiting its counts and the verdicts in the stages. Only
  // the stage ahead of the match may hold the verdict of the awaiting frame.
  always_comb begin
    pending_ok = u_queue.counting_valid_q == awaiting_q && u_queue.verd_valid_q == verd_q;
    if (awaiting_q) begin
      pending_ok &= entry_valid[u_queue.counting_q] && !entry_counted[u_queue.counting_q] &&
          entry_tag[u_queue.counting_q] == awaiting_tag_q &&
          state_q[awaiting_tag_q] != TagPassed && state_q[awaiting_tag_q] != TagIdle;
    end
    for (int unsigned e = 0; e < Depth; e++) begin
      if (entry_valid[e] && !entry_counted[e]) begin
        pending_ok &= awaiting_q && u_queue.counting_q == EntryW'(e);
      end
    end
    for (int unsigned s = 0; s < VerdictStages; s++) begin
      if (verd_q[s]) begin
        pending_ok &= u_queue.verd_q[s].tag.ctx == verd_held_q[s].tag.ctx &&
            u_queue.verd_q[s].pass == verd_held_q[s].pass &&
            verd_held_q[s].tag.ctx < ctx_t'(NumTags) && state_q[stage_tag[s]] != TagPassed;
        for (int unsigned r = s + 1; r < VerdictStages; r++) begin
          pending_ok &= !verd_q[r] || stage_tag[r] != stage_tag[s];
        end
      end
    end
    if (verd_match_q) begin
      pending_ok &= !(awaiting_q && awaiting_tag_q == held_verd_tag);
    end
  end

  // Check that a verdict is matched only after its frame's counts are in
  match_counted_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (!u_queue.matched ||
      entry_counted[u_queue.match_entry]));

  entries_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (entries_ok));

  order_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (order_ok));

  pending_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (pending_ok));

  // Cover a full queue freed by a verdict of a dropped entry, and a flush
  // while passed frames wait for their adds
  full_c :
  cover property (@(posedge clk_i) disable iff (!rst_ni) (held_q == HeldW'(Depth) && verd_match_q &&
      state_q[held_verd_tag] == TagDropped));

  flush_passed_c :
  cover property (@(posedge clk_i) disable iff (!rst_ni) (flush_i && passed_q != '0));

endmodule
