// LLR adaptation frames awaiting their verdicts

`include "ks_assert.svh"

module ks_adapt_queue
  import ks_pkg::*;
  import ks_adapt_pkg::*;
(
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

    output logic          add_valid_o,
    input  logic          add_ready_i,
    output adapt_key_t    add_key_o,
    output frame_counts_t add_counts_o,

    output logic                   room_o,
    output logic [AdaptQueueW-1:0] queued_o,
    output logic [ AdaptDropW-1:0] drop_o
);

  localparam int unsigned Depth = AdaptQueueDepth;
  localparam logic [AdaptQueueW-1:0] Full = AdaptQueueW'(Depth);

  // Entries
  logic [Depth-1:0] valid_d, valid_q;
  logic [Depth-1:0] dropped_d, dropped_q;
  logic [Depth-1:0] counted_d, counted_q;
  logic [Depth-1:0] passed_d, passed_q;
  adapt_tag_t tag_q[Depth];
  adapt_key_t key_q[Depth];
  frame_counts_t counts_q[Depth];

  // Delay the verdict. It is matched three cycles after its handshake, so it
  // may come two cycles before its frame's counts reach the entry.
  logic [VerdictStages-1:0] verd_valid_q;
  adapt_verdict_t [VerdictStages-1:0] verd_q;
  logic verd_match_valid;
  adapt_verdict_t verd_match;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      verd_valid_q <= '0;
    end else begin
      verd_valid_q <= {verd_valid_q[VerdictStages-2:0], verd_valid_i};
    end
  end

  always_ff @(posedge clk_i) begin
    if (verd_valid_i) begin
      verd_q[0] <= verd_i;
    end
    for (int s = 1; s < VerdictStages; s++) begin
      if (verd_valid_q[s-1]) begin
        verd_q[s] <= verd_q[s-1];
      end
    end
  end

  assign verd_match_valid = verd_valid_q[VerdictStages-1];
  assign verd_match = verd_q[VerdictStages-1];

  // Match the verdict by context among the entries still without one
  logic [Depth-1:0] match;
  logic matched;
  adapt_entry_t match_entry;
  logic match_add;

  always_comb begin
    matched = 1'b0;
    match_entry = '0;
    for (int e = 0; e < Depth; e++) begin
      match[e] = verd_match_valid && valid_q[e] && !passed_q[e] &&
          tag_q[e].ctx == verd_match.tag.ctx;
      if (match[e]) begin
        matched = 1'b1;
        match_entry = AdaptEntryW'(e);
      end
    end
  end

  assign match_add = matched && verd_match.pass && !dropped_q[match_entry] && !flush_i;

  // Keep the passed entries in verdict order. A verdict that finds the order
  // empty is offered in its match cycle.
  adapt_entry_t order_q[Depth];
  adapt_entry_t order_head_q;
  adapt_entry_t order_tail_q;
  logic [AdaptQueueW-1:0] order_count_q;
  logic order_empty;
  adapt_entry_t add_entry;
  logic take;
  logic order_push;
  logic order_pop;

  assign order_empty = order_count_q == '0;
  assign add_valid_o = !flush_i && (!order_empty || match_add);
  assign add_entry = order_empty ? match_entry : order_q[order_head_q];
  assign take = add_valid_o && add_ready_i;
  assign order_push = match_add && !(order_empty && take);
  assign order_pop = take && !order_empty;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      order_head_q  <= '0;
      order_tail_q  <= '0;
      order_count_q <= '0;
    end else if (flush_i) begin
      order_head_q  <= '0;
      order_tail_q  <= '0;
      order_count_q <= '0;
    end else begin
      if (order_push) begin
        order_tail_q <= order_tail_q + 1'b1;
      end
      if (order_pop) begin
        order_head_q <= order_head_q + 1'b1;
      end
      order_count_q <= order_count_q + AdaptQueueW'(order_push) - AdaptQueueW'(order_pop);
    end
  end

  always_ff @(posedge clk_i) begin
    if (order_push) begin
      order_q[order_tail_q] <= match_entry;
    end
  end

  assign add_key_o = key_q[add_entry];
  assign add_counts_o = counts_q[add_entry];

  // Open a new entry in the lowest free place
  adapt_entry_t free_entry;
  adapt_entry_t counting_q;
  logic counting_valid_q;

  always_comb begin
    free_entry = '0;
    for (int e = Depth - 1; e >= 0; e--) begin
      if (!valid_q[e]) begin
        free_entry = AdaptEntryW'(e);
      end
    end
  end

  // Step every entry, and count the frames dropped in this cycle
  logic [Depth-1:0] drop;
  logic open_drop;

  always_comb begin
    valid_d   = valid_q;
    dropped_d = dropped_q;
    counted_d = counted_q;
    passed_d  = passed_q;
    for (int e = 0; e < Depth; e++) begin
      drop[e] = valid_q[e] && !dropped_q[e] && (flush_i || match[e] && !verd_match.pass);

      // Flush: drop the waiting entries and free the passed ones
      if (flush_i && valid_q[e]) begin
        dropped_d[e] = 1'b1;
        if (passed_q[e]) begin
          valid_d[e] = 1'b0;
        end
      end

      // Verdict: free the entry unless it passed and is added later
      if (match[e]) begin
        if (match_add) begin
          passed_d[e] = 1'b1;
        end else begin
          valid_d[e] = 1'b0;
        end
      end

      if (take && add_entry == AdaptEntryW'(e)) begin
        valid_d[e] = 1'b0;
      end

      if (!valid_d[e]) begin
        passed_d[e] = 1'b0;
      end

      if (done_valid_i && counting_q == AdaptEntryW'(e)) begin
        counted_d[e] = 1'b1;
      end
    end

    if (open_valid_i) begin
      valid_d[free_entry]   = 1'b1;
      dropped_d[free_entry] = flush_i;
      counted_d[free_entry] = 1'b0;
      passed_d[free_entry]  = 1'b0;
    end
  end

  assign open_drop = open_valid_i && flush_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= '0;
      dropped_q <= '0;
      counted_q <= '0;
      passed_q <= '0;
      counting_q <= '0;
      counting_valid_q <= 1'b0;
    end else begin
      valid_q   <= valid_d;
      dropped_q <= dropped_d;
      counted_q <= counted_d;
      passed_q  <= passed_d;
      if (open_valid_i) begin
        counting_q <= free_entry;
        counting_valid_q <= 1'b1;
      end else if (done_valid_i) begin
        counting_valid_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (open_valid_i) begin
      tag_q[free_entry] <= open_tag_i;
      key_q[free_entry] <= open_key_i;
    end
    if (done_valid_i) begin
      counts_q[counting_q] <= counts_i;
    end
  end

  // Register the fill and the room
  logic [AdaptQueueW-1:0] held_d, held_q;
  logic room_q;

  always_comb begin
    held_d = '0;
    for (int e = 0; e < Depth; e++) begin
      held_d = held_d + AdaptQueueW'(valid_d[e]);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      held_q <= '0;
      room_q <= 1'b1;
    end else begin
      held_q <= held_d;
      room_q <= held_d != Full;
    end
  end

  assign queued_o = held_q;
  assign room_o   = room_q;

  always_comb begin
    drop_o = AdaptDropW'(open_drop);
    for (int e = 0; e < Depth; e++) begin
      drop_o = drop_o + AdaptDropW'(drop[e]);
    end
  end

  `KS_ASSERT_INIT(depth_check, Depth == (1 << AdaptEntryW))
  `KS_ASSERT_INIT(stages_check, VerdictStages >= 2)

`ifndef KS_ASSERT_OFF
  // Find a verdict of the opening context that would reach the new entry,
  // and whether the verdict taken now has a held entry waiting for it
  logic open_verdict_pending;
  logic verd_expected;

  always_comb begin
    open_verdict_pending = verd_valid_i && verd_i.tag.ctx == open_tag_i.ctx;
    for (int s = 0; s < VerdictStages - 1; s++) begin
      open_verdict_pending |= verd_valid_q[s] && verd_q[s].tag.ctx == open_tag_i.ctx;
    end
  end

  always_comb begin
    verd_expected = 1'b0;
    for (int e = 0; e < Depth; e++) begin
      verd_expected |= verd_valid_i && valid_q[e] && !passed_q[e] && tag_q[e].ctx == verd_i.tag.ctx;
    end
  end

  // Pairing by context is safe only while no verdict of an opening context
  // is still on its way to the match
  `KS_ASSERT(open_no_verdict_a, open_valid_i |-> !open_verdict_pending)
  `KS_ASSERT(verdict_finds_entry_a, verd_expected |-> ##VerdictStages matched)
  `KS_COVER(flush_in_delay_c, flush_i && verd_valid_q[VerdictStages-2:0] != '0)
`endif

  // Open, counts and verdicts
  `KS_ASSERT(open_when_free_a, open_valid_i |-> room_o && !valid_q[free_entry])
  `KS_ASSERT(open_after_counts_a, open_valid_i |-> !counting_valid_q || done_valid_i)
  `KS_ASSERT(done_after_open_a, done_valid_i |-> counting_valid_q && valid_q[counting_q])
  `KS_ASSERT(single_match_a, $onehot0(match))
  `KS_ASSERT(counts_before_verdict_a, matched |-> counted_q[match_entry])
  for (genvar e = 0; e < Depth; e++) begin : g_entry
    for (genvar f = e + 1; f < Depth; f++) begin : g_other
      `KS_ASSERT(distinct_context_a, valid_q[e] && valid_q[f] |-> tag_q[e].ctx != tag_q[f].ctx)
    end
    `KS_ASSERT(passed_held_a, passed_q[e] |-> valid_q[e] && !dropped_q[e] && counted_q[e])
  end

  // Add handshake and order
  `KS_ASSERT(add_not_in_flush_a, flush_i |-> !add_valid_o)
  `KS_ASSERT(add_entry_passed_a, add_valid_o && !order_empty |-> passed_q[add_entry])
  `KS_ASSERT(add_hold_a, add_valid_o && !add_ready_i |=> flush_i || add_valid_o && $stable
                         (add_key_o) && $stable(add_counts_o))
  `KS_ASSERT(order_bound_a, order_count_q <= Full)
  `KS_ASSERT(order_matches_passed_a, 32'(order_count_q) == 32'($countones(passed_q)))
  `KS_ASSERT(held_matches_a, 32'(held_q) == 32'($countones(valid_q)))
  `KS_ASSERT_KNOWN(add_valid_known_a, add_valid_o)
  `KS_ASSERT_KNOWN(room_known_a, room_o)
  `KS_ASSERT_KNOWN(drop_known_a, drop_o)

  `KS_COVER(full_c, !room_o)
  `KS_COVER(unmatched_c, verd_match_valid && !matched)
  `KS_COVER(verdict_on_dropped_c, matched && dropped_q[match_entry])
  `KS_COVER(flush_with_passed_c, flush_i && passed_q != '0)

endmodule
