// Per-die recovery places and wait lists

`include "ks_assert.svh"

module ks_recovery_die
  import ks_pkg::*;
  import ks_recovery_pkg::*;
#(
    parameter int unsigned HOST_CTX = 256,
    parameter int unsigned NUM_DIES = 128
) (
    input logic clk_i,
    input logic rst_ni,

    input logic [PerDieW-1:0] per_die_i,

    // Place check for the die of the event in the decision stage. Its upper
    // bits are zero in a build with fewer than MaxDies dies.
    /* verilator lint_off UNUSEDSIGNAL */
    input  die_t query_die_i,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic room_o,

    // Operation of the decision stage, registered here and applied a cycle later
    input die_op_e op_i,
    input die_t    op_die_i,
    input ctx_t    op_ctx_i,

    // Contexts given a place that was handed over
    output logic admit_valid_o,
    input  logic admit_ready_i,
    output ctx_t admit_ctx_o
);

  localparam int unsigned DieAddrW = $clog2(NUM_DIES);
  localparam int unsigned HostAddrW = $clog2(HOST_CTX);
  localparam int unsigned WaitW = HostAddrW + 1;

  logic [NUM_DIES-1:0][PerDieW-1:0] count_q;
  logic [NUM_DIES-1:0][WaitW-1:0] waiters_q;
  logic [NUM_DIES-1:0][HostAddrW-1:0] head_q;
  logic [NUM_DIES-1:0][HostAddrW-1:0] tail_q;
  logic [HOST_CTX-1:0][HostAddrW-1:0] next_q;

  die_op_e op_q;
  logic [DieAddrW-1:0] op_die_q;
  logic [HostAddrW-1:0] op_ctx_q;
  logic [DieAddrW-1:0] query_die;
  logic leave_pop;
  logic leave_down;
  logic [PerDieW-1:0] count_now;
  logic [WaitW-1:0] waiters_now;
  logic admit_push;
  logic admit_room;

  assign query_die = DieAddrW'(query_die_i);

  // Register the operation
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      op_q <= DieNone;
    end else begin
      op_q <= op_i;
    end
  end

  always_ff @(posedge clk_i) begin
    op_die_q <= DieAddrW'(op_die_i);
    op_ctx_q <= HostAddrW'(op_ctx_i);
  end

  // Hand the place to the oldest waiter unless the die is over its limit
  assign leave_pop = op_q == DieLeave && waiters_q[op_die_q] != '0 &&
      count_q[op_die_q] <= per_die_i;
  assign leave_down = op_q == DieLeave && !leave_pop;
  assign admit_push = leave_pop;

  // Check the query against the counts with the pending operation applied
  always_comb begin
    count_now   = count_q[query_die];
    waiters_now = waiters_q[query_die];
    if (op_die_q == query_die) begin
      unique case (op_q)
        DieEnter: count_now = count_now + 1'b1;
        DieWait:  waiters_now = waiters_now + 1'b1;
        DieLeave: begin
          if (leave_pop) begin
            waiters_now = waiters_now - 1'b1;
          end else begin
            count_now = count_now - 1'b1;
          end
        end
        default:  ;
      endcase
    end
  end

  assign room_o = waiters_now == '0 && count_now < per_die_i;

  // Apply the operation to the counts and the lists
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      count_q   <= '0;
      waiters_q <= '0;
    end else begin
      unique case (op_q)
        DieEnter: count_q[op_die_q] <= count_q[op_die_q] + 1'b1;
        DieWait:  waiters_q[op_die_q] <= waiters_q[op_die_q] + 1'b1;
        DieLeave: begin
          if (leave_pop) begin
            waiters_q[op_die_q] <= waiters_q[op_die_q] - 1'b1;
          end else begin
            count_q[op_die_q] <= count_q[op_die_q] - 1'b1;
          end
        end
        default:  ;
      endcase
    end
  end

  // The list words need no reset, because the waiter counts say which are live
  always_ff @(posedge clk_i) begin
    if (op_q == DieWait) begin
      tail_q[op_die_q] <= op_ctx_q;
      if (waiters_q[op_die_q] == '0) begin
        head_q[op_die_q] <= op_ctx_q;
      end else begin
        next_q[tail_q[op_die_q]] <= op_ctx_q;
      end
    end else if (leave_pop) begin
      head_q[op_die_q] <= next_q[head_q[op_die_q]];
    end
  end

  // Each waiting context is admitted once, so the queue cannot overflow
  ks_fifo #(
      .WIDTH  (HostAddrW),
      .DEPTH  (HOST_CTX),
      .USE_RAM(1'b1)
  ) u_admit_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (admit_push),
      .in_ready_o (admit_room),
      .in_data_i  (head_q[op_die_q]),
      .out_valid_o(admit_valid_o),
      .out_ready_i(admit_ready_i),
      .out_data_o (admit_ctx_o[HostAddrW-1:0]),
      /* verilator lint_off PINCONNECTEMPTY */
      .count_o    ()
      /* verilator lint_on PINCONNECTEMPTY */
  );

  assign admit_ctx_o[CtxW-1:HostAddrW] = '0;

  `KS_ASSERT_INIT(g_host_check,
                  HOST_CTX >= 2 && HOST_CTX <= MaxHostCtx && HOST_CTX == (1 << HostAddrW))
  `KS_ASSERT_INIT(g_dies_check, NUM_DIES >= 2 && NUM_DIES <= MaxDies)

  // Check the operations
  `KS_ASSERT(op_die_range_a, op_i != DieNone |-> 32'(op_die_i) < NUM_DIES)
  `KS_ASSERT(op_ctx_host_a, op_i inside {DieEnter, DieWait} |-> 32'(op_ctx_i) < HOST_CTX)
  `KS_ASSERT(enter_room_a, op_q == DieEnter |-> count_q[op_die_q] < $past(per_die_i)
                           && waiters_q[op_die_q] == '0)
  `KS_ASSERT(leave_counted_a, leave_down |-> count_q[op_die_q] != '0)
  `KS_ASSERT(wait_bound_a, op_q == DieWait |-> 32'(waiters_q[op_die_q]) < HOST_CTX)
  `KS_ASSERT(admit_room_a, admit_push |-> admit_room)

  // Check that a die with waiters always has a place that will be given up
  for (genvar d = 0; d < NUM_DIES; d++) begin : g_die_check
    `KS_ASSERT(waiters_have_holder_a, waiters_q[d] != '0 |-> count_q[d] != '0)
  end

`ifndef SYNTHESIS
  // Check that waiters are admitted in the order they started waiting
  logic [HOST_CTX-1:0][31:0] ticket_q;
  logic [NUM_DIES-1:0][31:0] issued_q;
  logic [NUM_DIES-1:0][31:0] admitted_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      issued_q   <= '0;
      admitted_q <= '0;
    end else begin
      if (op_q == DieWait) begin
        ticket_q[op_ctx_q] <= issued_q[op_die_q];
        issued_q[op_die_q] <= issued_q[op_die_q] + 1;
      end
      if (leave_pop) begin
        admitted_q[op_die_q] <= admitted_q[op_die_q] + 1;
      end
    end
  end

  `KS_ASSERT(admit_in_order_a, leave_pop |-> ticket_q[head_q[op_die_q]] == admitted_q[op_die_q])
`endif

  `KS_COVER(handover_c, leave_pop)
  `KS_COVER(wait_behind_c, op_q == DieWait && waiters_q[op_die_q] != '0)

endmodule
