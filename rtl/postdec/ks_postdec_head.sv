// Payload selection and destination lookup

`include "ks_assert.svh"

module ks_postdec_head
  import ks_pkg::*;
#(
    parameter int unsigned NUM_SRC = 3,
    parameter int unsigned HOST_CTX = 256,
    parameter int unsigned MAX_PAYLOADS = 8,
    localparam int unsigned SrcW = NUM_SRC > 1 ? $clog2(NUM_SRC) : 1,
    localparam int unsigned BeatCountW = PayloadBytesW - 4,
    localparam int unsigned ByteOffW = $clog2(BeatBytes)
) (
    input logic clk_i,
    input logic rst_ni,

    // First beat of each source, looked at but not taken
    input logic          [NUM_SRC-1:0] pay_valid_i,
    input payload_beat_t [NUM_SRC-1:0] pay_i,

    // Last beat of a source's payload taken by the write path
    input logic [NUM_SRC-1:0] src_done_i,

    // Verdict of a payload sent
    input logic retire_i,

    // Destination lookup through the shared info port
    output logic             lookup_valid_o,
    output ctx_t             lookup_ctx_o,
    input  logic             lookup_gnt_i,
    input  logic             lookup_rsp_valid_i,
    input  logic [AddrW-1:0] lookup_rsp_dest_i,

    // Payload record to the write path
    output logic                  rec_valid_o,
    input  logic                  rec_ready_i,
    output logic [      SrcW-1:0] rec_src_o,
    output ctx_t                  rec_ctx_o,
    output logic                  rec_member_o,
    output logic [     AddrW-1:0] rec_dest_o,
    output logic [  ByteOffW-1:0] rec_tail_o,
    output logic [BeatCountW-1:0] rec_beats_o
);

  localparam int unsigned CreditW = $clog2(MAX_PAYLOADS + 1);
  localparam int unsigned ByteSumW = PayloadBytesW + 1;

  typedef enum logic [1:0] {
    HeadIdle,
    HeadLookup,
    HeadWait,
    HeadPush
  } head_state_e;

  head_state_e state_q, state_d;
  logic [NUM_SRC-1:0] busy_q;
  logic [CreditW-1:0] inflight_q;
  logic [SrcW-1:0] src_q;
  ctx_t ctx_q;
  logic member_q;
  logic [PayloadBytesW-1:0] bytes_q;
  logic [AddrW-1:0] dest_q;

  logic can_select;
  logic [NUM_SRC-1:0] requests;
  logic [NUM_SRC-1:0] gnt;
  logic [SrcW-1:0] gnt_idx;
  logic select;
  payload_beat_t first_beat;
  logic [ByteSumW-1:0] byte_sum;

  // Pick the next payload among idle sources
  assign can_select = state_q == HeadIdle && inflight_q != CreditW'(MAX_PAYLOADS);
  assign requests   = can_select ? pay_valid_i & ~busy_q : '0;

  ks_rr_arb #(
      .N(NUM_SRC)
  ) u_arb (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .req_i    (requests),
      .advance_i(1'b1),
      .gnt_o    (gnt),
      .gnt_idx_o(gnt_idx),
      .valid_o  (select)
  );

  always_comb begin
    first_beat = '0;
    for (int unsigned i = 0; i < NUM_SRC; i++) begin
      if (gnt[i]) first_beat = first_beat | pay_i[i];
    end
  end

  // Step through lookup and hand-off. A member payload goes to the stripe
  // unit, so it needs no destination.
  always_comb begin
    state_d = state_q;
    unique case (state_q)
      HeadIdle:   if (select) state_d = 32'(first_beat.ctx) >= HOST_CTX ? HeadPush : HeadLookup;
      HeadLookup: if (lookup_gnt_i) state_d = HeadWait;
      HeadWait:   if (lookup_rsp_valid_i) state_d = HeadPush;
      HeadPush:   if (rec_ready_i) state_d = HeadIdle;
      default:    state_d = HeadIdle;
    endcase
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= HeadIdle;
      busy_q <= '0;
      inflight_q <= '0;
    end else begin
      state_q <= state_d;
      busy_q <= (busy_q | gnt) & ~src_done_i;
      inflight_q <= inflight_q + CreditW'(select) - CreditW'(retire_i);
    end
  end

  always_ff @(posedge clk_i) begin
    if (select) begin
      src_q    <= gnt_idx;
      ctx_q    <= first_beat.ctx;
      member_q <= 32'(first_beat.ctx) >= HOST_CTX;
      bytes_q  <= first_beat.bytes;
      dest_q   <= '0;
    end
    if (state_q == HeadWait && lookup_rsp_valid_i) begin
      dest_q <= lookup_rsp_dest_i;
    end
  end

  assign lookup_valid_o = state_q == HeadLookup;
  assign lookup_ctx_o = ctx_q;

  // Round the byte count up to whole beats
  assign byte_sum = ByteSumW'(bytes_q) + ByteSumW'(BeatBytes - 1);

  assign rec_valid_o = state_q == HeadPush;
  assign rec_src_o = src_q;
  assign rec_ctx_o = ctx_q;
  assign rec_member_o = member_q;
  assign rec_dest_o = dest_q;
  assign rec_tail_o = bytes_q[ByteOffW-1:0];
  assign rec_beats_o = BeatCountW'(byte_sum >> ByteOffW);

  `KS_ASSERT_INIT(g_src_check, NUM_SRC >= 1)
  `KS_ASSERT_INIT(g_payloads_check, MAX_PAYLOADS >= 1)

  // Check the source and credit bookkeeping
  `KS_ASSERT(done_was_busy_a, (src_done_i & ~busy_q) == '0)
  `KS_ASSERT(credit_bound_a, 32'(inflight_q) <= MAX_PAYLOADS)
  `KS_ASSERT(retire_has_credit_a, retire_i |-> inflight_q != '0)
  `KS_ASSERT(rsp_expected_a, lookup_rsp_valid_i |-> state_q == HeadWait)
  `KS_ASSERT(payload_not_empty_a, select |-> first_beat.bytes != '0)
  `KS_ASSERT(dest_aligned_a, rec_valid_o |-> rec_dest_o[ByteOffW-1:0] == '0)

  // Check a selected source holds its first beat until the hand-off
  `KS_ASSERT(first_beat_held_a, state_q != HeadIdle |-> pay_valid_i[src_q])
  `KS_ASSERT_KNOWN(rec_valid_known_a, rec_valid_o)
  `KS_ASSERT_KNOWN(lookup_valid_known_a, lookup_valid_o)

endmodule
