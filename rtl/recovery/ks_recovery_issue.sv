// Per-die read queues and read issue

`include "ks_assert.svh"

module ks_recovery_issue
  import ks_pkg::*;
#(
    parameter int unsigned NUM_CTX  = 264,
    parameter int unsigned NUM_DIES = 128
) (
    input logic clk_i,
    input logic rst_ni,

    // Granted reads, always taken
    input logic       enq_valid_i,
    input flash_req_t enq_req_i,

    output logic       freq_valid_o,
    input  logic       freq_ready_i,
    output flash_req_t freq_o,

    // Read accepted by the channel, one cycle after the handshake
    output logic issued_valid_o,
    output ctx_t issued_ctx_o
);

  localparam int unsigned DieAddrW = $clog2(NUM_DIES);
  localparam int unsigned CtxAddrW = $clog2(NUM_CTX);
  localparam int unsigned GroupSize = 16;
  localparam int unsigned GroupW = $clog2(GroupSize);
  localparam int unsigned NumGroups = (NUM_DIES + GroupSize - 1) / GroupSize;
  localparam int unsigned GroupIdxW = NumGroups > 1 ? $clog2(NumGroups) : 1;
  localparam int unsigned PaddedDies = NumGroups * GroupSize;
  localparam int unsigned FreqDepth = 4;
  localparam int unsigned FreqCountW = $clog2(FreqDepth + 1);
  localparam int unsigned ReqW = $bits(flash_req_t);
  localparam int unsigned BodyW = ReqW - CtxW;
  localparam logic [DieAddrW-1:0] LastDie = DieAddrW'(NUM_DIES - 1);

  function automatic logic [GroupW-1:0] lowest_die(logic [GroupSize-1:0] bits);
    logic [GroupW-1:0] index;
    index = '0;
    for (int i = GroupSize - 1; i >= 0; i--) begin
      if (bits[i]) begin
        index = GroupW'(i);
      end
    end
    return index;
  endfunction

  function automatic logic [GroupIdxW-1:0] lowest_group(logic [NumGroups-1:0] bits);
    logic [GroupIdxW-1:0] index;
    index = '0;
    for (int i = NumGroups - 1; i >= 0; i--) begin
      if (bits[i]) begin
        index = GroupIdxW'(i);
      end
    end
    return index;
  endfunction

  // Dies with a queued read
  logic [NUM_DIES-1:0] pending_q;

  // Round-robin pick
  logic scan_start;
  logic scan_q;
  logic [DieAddrW-1:0] pointer_q;
  logic [PaddedDies-1:0] scan_req;
  logic [PaddedDies-1:0] scan_above;
  logic [NumGroups-1:0] group_any;
  logic [NumGroups-1:0] group_above_any;
  logic [NumGroups-1:0][GroupW-1:0] group_first;
  logic [NumGroups-1:0][GroupW-1:0] group_above_first;
  logic [NumGroups-1:0] group_any_q;
  logic [NumGroups-1:0] group_above_any_q;
  logic [NumGroups-1:0][GroupW-1:0] group_first_q;
  logic [NumGroups-1:0][GroupW-1:0] group_above_first_q;
  logic pick_above;
  logic pick_found;
  logic [GroupIdxW-1:0] pick_group;
  logic [GroupW-1:0] pick_offset;
  logic [DieAddrW-1:0] pick_die;
  logic deq_req_q;
  logic [DieAddrW-1:0] deq_die_q;

  // List operations
  logic p0_valid;
  logic p0_deq;
  logic [DieAddrW-1:0] p0_die;
  logic p1_valid_q;
  logic p1_deq_q;
  logic [DieAddrW-1:0] p1_die_q;
  ctx_t p1_ctx_q;
  ctx_t head_rdata;
  ctx_t tail_rdata;
  ctx_t tail_now;
  logic was_pending;
  logic last;
  logic p1_deq;
  logic p2_valid_q;
  logic p2_deq_q;
  logic [DieAddrW-1:0] p2_die_q;
  ctx_t p2_ctx_q;
  logic p2_head_we_q;
  logic p2_tail_we_q;
  logic p2_next_we_q;
  ctx_t p2_next_addr_q;
  logic p2_next_fwd_q;
  ctx_t p2_next_fwd_ctx_q;
  ctx_t next_rdata;
  ctx_t head_wdata;
  logic p3_tail_we_q;
  logic [DieAddrW-1:0] p3_die_q;
  ctx_t p3_tail_q;

  // Output
  logic [BodyW-1:0] body_rdata;
  logic freq_push;
  logic freq_room;
  flash_req_t freq_in;
  logic [FreqCountW-1:0] freq_count;
  logic credit_ok;
  logic issued_valid_q;
  ctx_t issued_ctx_q;

  // Start a scan while no pick is on its way and the output has room
  assign credit_ok  = 32'(freq_count) + 32'(p2_valid_q && p2_deq_q) < FreqDepth;
  assign scan_start = !scan_q && !deq_req_q && !(p1_valid_q && p1_deq_q) && credit_ok;

  // Find the first pending die in each group, at or above the pointer and overall
  assign scan_req   = PaddedDies'(pending_q);
  for (genvar i = 0; i < PaddedDies; i++) begin : g_above
    assign scan_above[i] = i >= int'(pointer_q);
  end

  for (genvar g = 0; g < NumGroups; g++) begin : g_group
    logic [GroupSize-1:0] bits;
    logic [GroupSize-1:0] above_bits;
    assign bits = scan_req[g*GroupSize+:GroupSize];
    assign above_bits = bits & scan_above[g*GroupSize+:GroupSize];
    assign group_any[g] = |bits;
    assign group_above_any[g] = |above_bits;
    assign group_first[g] = lowest_die(bits);
    assign group_above_first[g] = lowest_die(above_bits);
  end

  always_ff @(posedge clk_i) begin
    if (scan_start) begin
      group_any_q <= group_any;
      group_above_any_q <= group_above_any;
      group_first_q <= group_first;
      group_above_first_q <= group_above_first;
    end
  end

  // Pick the die that follows the pointer, else wrap around
  assign pick_above = |group_above_any_q;
  assign pick_found = |group_any_q;
  assign pick_group = pick_above ? lowest_group(group_above_any_q) : lowest_group(group_any_q);
  assign pick_offset = pick_above ? group_above_first_q[pick_group] : group_first_q[pick_group];
  assign pick_die = DieAddrW'(32'(pick_group) * GroupSize + 32'(pick_offset));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      scan_q <= 1'b0;
      deq_req_q <= 1'b0;
      pointer_q <= '0;
    end else begin
      scan_q <= scan_start;
      if (scan_q && pick_found) begin
        deq_req_q <= 1'b1;
        pointer_q <= pick_die == LastDie ? '0 : pick_die + 1'b1;
      end else if (!enq_valid_i) begin
        deq_req_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (scan_q && pick_found) begin
      deq_die_q <= pick_die;
    end
  end

  // Enqueue wins the list port, because the event pipeline never waits
  assign p0_valid = enq_valid_i || deq_req_q;
  assign p0_deq   = !enq_valid_i;
  assign p0_die   = enq_valid_i ? DieAddrW'(enq_req_i.die) : deq_die_q;

  ks_ram_1r1w #(
      .WIDTH(CtxW),
      .DEPTH(NUM_DIES)
  ) u_head_ram (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .we_i   (p2_head_we_q),
      .waddr_i(p2_die_q),
      .wdata_i(head_wdata),
      .re_i   (p0_valid && p0_deq),
      .raddr_i(p0_die),
      .rdata_o(head_rdata)
  );

  ks_ram_1r1w #(
      .WIDTH(CtxW),
      .DEPTH(NUM_DIES)
  ) u_tail_ram (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .we_i   (p2_tail_we_q),
      .waddr_i(p2_die_q),
      .wdata_i(p2_ctx_q),
      .re_i   (p0_valid),
      .raddr_i(p0_die),
      .rdata_o(tail_rdata)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      p1_valid_q <= 1'b0;
    end else begin
      p1_valid_q <= p0_valid;
    end
  end

  always_ff @(posedge clk_i) begin
    if (p0_valid) begin
      p1_deq_q <= p0_deq;
      p1_die_q <= p0_die;
      p1_ctx_q <= enq_req_i.read_tag.ctx;
    end
  end

  // Forward the tails written in the last two cycles, which the RAM read
  // missed. A dequeue reads its head at least a cycle after the enqueue that
  // made the die pending has written it, so the head needs no forwarding.
  always_comb begin
    tail_now = tail_rdata;
    if (p2_tail_we_q && p2_die_q == p1_die_q) begin
      tail_now = p2_ctx_q;
    end else if (p3_tail_we_q && p3_die_q == p1_die_q) begin
      tail_now = p3_tail_q;
    end
  end

  assign was_pending = pending_q[p1_die_q];
  assign last = head_rdata == tail_now;
  assign p1_deq = p1_valid_q && p1_deq_q;

  // Update the pending dies at once, so the next operation sees them
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pending_q <= '0;
    end else if (p1_valid_q) begin
      if (!p1_deq_q) begin
        pending_q[p1_die_q] <= 1'b1;
      end else if (last) begin
        pending_q[p1_die_q] <= 1'b0;
      end
    end
  end

  // Link the read behind the tail, or pop the head and read its successor
  ks_ram_1r1w #(
      .WIDTH(CtxW),
      .DEPTH(NUM_CTX)
  ) u_next_ram (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .we_i   (p2_next_we_q),
      .waddr_i(CtxAddrW'(p2_next_addr_q)),
      .wdata_i(p2_ctx_q),
      .re_i   (p1_deq),
      .raddr_i(CtxAddrW'(head_rdata)),
      .rdata_o(next_rdata)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      p2_valid_q   <= 1'b0;
      p2_head_we_q <= 1'b0;
      p2_tail_we_q <= 1'b0;
      p2_next_we_q <= 1'b0;
    end else begin
      p2_valid_q   <= p1_valid_q;
      p2_head_we_q <= p1_valid_q && (p1_deq_q ? !last : !was_pending);
      p2_tail_we_q <= p1_valid_q && !p1_deq_q;
      p2_next_we_q <= p1_valid_q && !p1_deq_q && was_pending;
    end
  end

  always_ff @(posedge clk_i) begin
    if (p1_valid_q) begin
      p2_deq_q <= p1_deq_q;
      p2_die_q <= p1_die_q;
      p2_ctx_q <= p1_deq_q ? head_rdata : p1_ctx_q;
      p2_next_addr_q <= tail_now;
      p2_next_fwd_q <= p2_next_we_q && p2_next_addr_q == head_rdata;
      p2_next_fwd_ctx_q <= p2_ctx_q;
    end
  end

  // A link written in the cycle of the successor read is forwarded
  assign head_wdata = !p2_deq_q ? p2_ctx_q : p2_next_fwd_q ? p2_next_fwd_ctx_q : next_rdata;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      p3_tail_we_q <= 1'b0;
    end else begin
      p3_tail_we_q <= p2_tail_we_q;
    end
  end

  always_ff @(posedge clk_i) begin
    p3_die_q  <= p2_die_q;
    p3_tail_q <= p2_ctx_q;
  end

  // Keep each read's request until it leaves
  ks_ram_1r1w #(
      .WIDTH(BodyW),
      .DEPTH(NUM_CTX)
  ) u_body_ram (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .we_i   (enq_valid_i),
      .waddr_i(CtxAddrW'(enq_req_i.read_tag.ctx)),
      .wdata_i(enq_req_i[BodyW-1:0]),
      .re_i   (p1_deq),
      .raddr_i(CtxAddrW'(head_rdata)),
      .rdata_o(body_rdata)
  );

  assign freq_push = p2_valid_q && p2_deq_q;
  assign freq_in   = flash_req_t'({p2_ctx_q, body_rdata});

  ks_fifo #(
      .WIDTH(ReqW),
      .DEPTH(FreqDepth)
  ) u_freq_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (freq_push),
      .in_ready_o (freq_room),
      .in_data_i  (freq_in),
      .out_valid_o(freq_valid_o),
      .out_ready_i(freq_ready_i),
      .out_data_o (freq_o),
      .count_o    (freq_count)
  );

  // Report each accepted read to the event pipeline
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      issued_valid_q <= 1'b0;
    end else begin
      issued_valid_q <= freq_valid_o && freq_ready_i;
    end
  end

  always_ff @(posedge clk_i) begin
    issued_ctx_q <= freq_o.read_tag.ctx;
  end

  assign issued_valid_o = issued_valid_q;
  assign issued_ctx_o   = issued_ctx_q;

  // Check parameters
  `KS_ASSERT_INIT(g_dies_check, NUM_DIES >= 2 && NUM_DIES <= MaxDies)
  `KS_ASSERT_INIT(g_ctx_check, NUM_CTX >= 2 && NUM_CTX <= MaxCtx)

  // Check the enqueue and the list operations
  `KS_ASSERT(enq_die_range_a, enq_valid_i |-> 32'(enq_req_i.die) < NUM_DIES)
  `KS_ASSERT(enq_ctx_range_a, enq_valid_i |-> 32'(enq_req_i.read_tag.ctx) < NUM_CTX)
  `KS_ASSERT(deq_nonempty_a, p1_deq |-> was_pending)
  `KS_ASSERT(deq_spacing_a, p1_deq |-> !(p2_valid_q && p2_deq_q))
  `KS_ASSERT(deq_head_landed_a, p1_deq |-> !(p2_head_we_q && p2_die_q == p1_die_q) && !($past
                                (p2_head_we_q) && $past(p2_die_q) == p1_die_q))
  `KS_ASSERT(pick_pending_a, scan_q && pick_found |=> pending_q[deq_die_q])
  `KS_ASSERT(freq_room_a, freq_push |-> freq_room)
  `KS_ASSERT(freq_stable_a, freq_valid_o && !freq_ready_i |=> freq_valid_o && $stable(freq_o))
  `KS_ASSERT_KNOWN(freq_valid_known_a, freq_valid_o)
  `KS_ASSERT_KNOWN(issued_valid_known_a, issued_valid_o)

`ifndef SYNTHESIS
  // Check that a context is queued at most once
  logic [NUM_CTX-1:0] queued_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      queued_q <= '0;
    end else begin
      if (enq_valid_i) begin
        queued_q[CtxAddrW'(enq_req_i.read_tag.ctx)] <= 1'b1;
      end
      if (p1_deq) begin
        queued_q[CtxAddrW'(head_rdata)] <= 1'b0;
      end
    end
  end

  `KS_ASSERT(enq_once_a, enq_valid_i |-> !queued_q[CtxAddrW'(enq_req_i.read_tag.ctx)])
  `KS_ASSERT(deq_queued_a, p1_deq |-> queued_q[CtxAddrW'(head_rdata)])
`endif

  `KS_COVER(deq_after_enq_c, p1_deq && p2_valid_q && !p2_deq_q && p2_die_q == p1_die_q)
  `KS_COVER(next_forward_c, p2_valid_q && p2_deq_q && p2_next_fwd_q)
  `KS_COVER(pick_wrap_c, scan_q && pick_found && !pick_above)

endmodule
