// Staging context read state

`include "ks_assert.svh"

module ks_staging_ctx
  import ks_pkg::*;
#(
    parameter int unsigned NUM_CTX = 264,
    parameter int unsigned NUM_CLASSES = 3
) (
    input logic clk_i,
    input logic rst_ni,

    // Beat lookup and update
    input  ctx_t beat_ctx_i,
    output logic beat_open_o,
    output logic beat_abandoned_o,
    output seq_t beat_seq_o,
    output logic beat_fresh_o,
    input  logic beat_touch_i,
    input  logic beat_end_i,

    // Request entering its class queue
    input logic req_we_i,
    input ctx_t req_ctx_i,
    input seq_t req_seq_i,

    // Release by context
    input  logic rel_we_i,
    input  ctx_t rel_ctx_i,
    output logic rel_holds_o,

    // Grant: slots recorded, then the read opens
    input logic commit_we_i,
    input ctx_t commit_ctx_i,
    input logic open_we_i,
    input ctx_t open_ctx_i,

    // Class queue heads
    input  ctx_t [NUM_CLASSES-1:0] head_ctx_i,
    input  seq_t [NUM_CLASSES-1:0] head_seq_i,
    output logic [NUM_CLASSES-1:0] head_waiting_o
);

  localparam int unsigned CtxAddrW = $clog2(NUM_CTX);

  typedef logic [CtxAddrW-1:0] ctx_addr_t;

  typedef enum logic [1:0] {
    CtxIdle,
    CtxWait,
    CtxOpen,
    CtxAbandoned
  } ctx_state_e;

  ctx_state_e state_q[NUM_CTX];
  ctx_state_e state_d[NUM_CTX];
  seq_t seq_q[NUM_CTX];
  seq_t seq_d[NUM_CTX];
  logic [NUM_CTX-1:0] fresh_q;
  logic [NUM_CTX-1:0] fresh_d;
  logic [NUM_CTX-1:0] holds_q;
  logic [NUM_CTX-1:0] holds_d;

  // Map a context to its entry, out of range reading as idle
  function automatic logic in_range(ctx_t ctx);
    return 32'(ctx) < NUM_CTX;
  endfunction

  // Look up the beat's context
  always_comb begin
    beat_open_o = 1'b0;
    beat_abandoned_o = 1'b0;
    beat_seq_o = '0;
    beat_fresh_o = 1'b0;
    if (in_range(beat_ctx_i)) begin
      beat_open_o = state_q[ctx_addr_t'(beat_ctx_i)] == CtxOpen;
      beat_abandoned_o = state_q[ctx_addr_t'(beat_ctx_i)] == CtxAbandoned;
      beat_seq_o = seq_q[ctx_addr_t'(beat_ctx_i)];
      beat_fresh_o = fresh_q[ctx_addr_t'(beat_ctx_i)];
    end
  end

  // Look up the queue heads
  always_comb begin
    head_waiting_o = '0;
    for (int unsigned c = 0; c < NUM_CLASSES; c++) begin
      if (in_range(head_ctx_i[c])) begin
        head_waiting_o[c] = state_q[ctx_addr_t'(head_ctx_i[c])] == CtxWait &&
            seq_q[ctx_addr_t'(head_ctx_i[c])] == head_seq_i[c];
      end
    end
  end

  assign rel_holds_o = in_range(rel_ctx_i) ? holds_q[ctx_addr_t'(rel_ctx_i)] : 1'b0;

  // Apply the updates of one cycle in order: beat, release, request, open.
  // A release in the same cycle as the last beat of the read therefore finds
  // the read ended, and a request behind a release of its context stands.
  always_comb begin
    for (int unsigned k = 0; k < NUM_CTX; k++) begin
      state_d[k] = state_q[k];
      seq_d[k]   = seq_q[k];
      fresh_d[k] = fresh_q[k];
      holds_d[k] = holds_q[k];

      if (beat_touch_i && 32'(beat_ctx_i) == k) begin
        fresh_d[k] = 1'b0;
        if (beat_end_i) begin
          state_d[k] = CtxIdle;
        end
      end

      if (rel_we_i && 32'(rel_ctx_i) == k) begin
        holds_d[k] = 1'b0;
        if (state_d[k] == CtxWait) begin
          state_d[k] = CtxIdle;
        end else if (state_d[k] == CtxOpen) begin
          state_d[k] = CtxAbandoned;
        end
      end

      if (req_we_i && 32'(req_ctx_i) == k) begin
        state_d[k] = CtxWait;
        seq_d[k]   = req_seq_i;
      end

      if (commit_we_i && 32'(commit_ctx_i) == k) begin
        holds_d[k] = 1'b1;
      end

      if (open_we_i && 32'(open_ctx_i) == k) begin
        state_d[k] = CtxOpen;
        fresh_d[k] = 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int unsigned k = 0; k < NUM_CTX; k++) begin
        state_q[k] <= CtxIdle;
        seq_q[k]   <= '0;
      end
      fresh_q <= '0;
      holds_q <= '0;
    end else begin
      for (int unsigned k = 0; k < NUM_CTX; k++) begin
        state_q[k] <= state_d[k];
        seq_q[k]   <= seq_d[k];
      end
      fresh_q <= fresh_d;
      holds_q <= holds_d;
    end
  end

  // Check the update ports
  `KS_ASSERT(beat_ctx_range_a, beat_touch_i |-> in_range(beat_ctx_i))
  `KS_ASSERT(beat_end_touch_a, beat_end_i |-> beat_touch_i)
  `KS_ASSERT(req_ctx_range_a, req_we_i |-> in_range(req_ctx_i))
  `KS_ASSERT(rel_ctx_range_a, rel_we_i |-> in_range(rel_ctx_i))
  `KS_ASSERT(commit_ctx_range_a, commit_we_i |-> in_range(commit_ctx_i))
  `KS_ASSERT(open_ctx_range_a, open_we_i |-> in_range(open_ctx_i))
  `KS_ASSERT(open_from_wait_a, open_we_i |-> state_q[ctx_addr_t'(open_ctx_i)] == CtxWait)
  `KS_ASSERT(open_not_beat_a, open_we_i && beat_touch_i |-> open_ctx_i != beat_ctx_i)
  `KS_ASSERT(touch_live_a,
             beat_touch_i |-> state_q[ctx_addr_t'(beat_ctx_i)] inside {CtxOpen, CtxAbandoned})
  `KS_ASSERT(commit_not_release_a, commit_we_i && rel_we_i |-> commit_ctx_i != rel_ctx_i)

endmodule
