// Completion queue

`include "ks_assert.svh"

module ks_postdec_cpl
  import ks_pkg::*;
#(
    parameter int unsigned DEPTH = 8
) (
    input logic clk_i,
    input logic rst_ni,

    input  logic    fin_valid_i,
    output logic    fin_ready_o,
    input  finish_t fin_i,

    input  logic         rej_valid_i,
    output logic         rej_ready_o,
    // The intake logs the cause, so only the tag is used here
    /* verilator lint_off UNUSEDSIGNAL */
    input  desc_reject_t rej_i,
    /* verilator lint_on UNUSEDSIGNAL */

    // Tag lookup through the shared info port
    output logic lookup_valid_o,
    output ctx_t lookup_ctx_o,
    input  logic lookup_gnt_i,
    input  logic lookup_rsp_valid_i,
    input  tag_t lookup_rsp_tag_i,

    output logic cpl_valid_o,
    input  logic cpl_ready_i,
    output cpl_t cpl_o,

    // Block of the completion head, for the health monitor's decode event
    output die_t                 cpl_die_o,
    output logic [ RowAddrW-1:0] cpl_row_o,
    output logic [PageTypeW-1:0] cpl_page_type_o
);

  localparam int unsigned CountW = $clog2(DEPTH + 1);

  // A queued completion and the block it read
  typedef struct packed {
    cpl_t cpl;
    die_t die;
    logic [RowAddrW-1:0] row;
    logic [PageTypeW-1:0] page_type;
  } entry_t;

  localparam int unsigned EntryW = $bits(entry_t);

  typedef enum logic [1:0] {
    FinIdle,
    FinWait,
    FinHold
  } fin_state_e;

  fin_state_e fin_state_q, fin_state_d;
  tag_t fin_tag_q;
  logic fin_ready_q, fin_ready_d;
  logic rej_ready_q, rej_ready_d;
  logic prefer_rej_q, prefer_rej_d;

  logic fin_take;
  logic rej_take;
  logic push;
  logic pop;
  logic fin_want;
  logic rej_want;
  logic pick_fin;
  logic room;
  logic queue_ready;
  logic [CountW-1:0] count;
  logic [CountW-1:0] count_next;
  entry_t entry_in;
  entry_t queue_out;

  assign fin_take = fin_valid_i && fin_ready_q;
  assign rej_take = rej_valid_i && rej_ready_q;
  assign push = fin_take || rej_take;
  assign pop = cpl_valid_o && cpl_ready_i;

  // Look up the tag while the finish waits
  assign lookup_valid_o = fin_state_q == FinIdle && fin_valid_i;
  assign lookup_ctx_o = fin_i.ctx;

  always_comb begin
    fin_state_d = fin_state_q;
    unique case (fin_state_q)
      FinIdle: if (lookup_valid_o && lookup_gnt_i) fin_state_d = FinWait;
      FinWait: if (lookup_rsp_valid_i) fin_state_d = FinHold;
      FinHold: if (fin_take) fin_state_d = FinIdle;
      default: fin_state_d = FinIdle;
    endcase
  end

  // Offer next cycle's queue slot to one source, round robin
  assign count_next = count + CountW'(push) - CountW'(pop);
  assign room = count_next != CountW'(DEPTH);
  assign fin_want = fin_state_d == FinHold;
  assign rej_want = rej_valid_i && !rej_take;
  assign pick_fin = fin_want && (!rej_want || !prefer_rej_q);

  always_comb begin
    fin_ready_d  = room && pick_fin;
    rej_ready_d  = room && rej_want && !pick_fin;
    prefer_rej_d = prefer_rej_q;
    if (fin_ready_d) prefer_rej_d = 1'b1;
    if (rej_ready_d) prefer_rej_d = 1'b0;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fin_state_q  <= FinIdle;
      fin_ready_q  <= 1'b0;
      rej_ready_q  <= 1'b0;
      prefer_rej_q <= 1'b0;
    end else begin
      fin_state_q  <= fin_state_d;
      fin_ready_q  <= fin_ready_d;
      rej_ready_q  <= rej_ready_d;
      prefer_rej_q <= prefer_rej_d;
    end
  end

  always_ff @(posedge clk_i) begin
    if (fin_state_q == FinWait && lookup_rsp_valid_i) begin
      fin_tag_q <= lookup_rsp_tag_i;
    end
  end

  assign fin_ready_o = fin_ready_q;
  assign rej_ready_o = rej_ready_q;

  // Build the completion
  always_comb begin
    entry_in = '0;
    if (fin_take) begin
      entry_in.cpl.tag             = fin_tag_q;
      entry_in.cpl.status          = fin_i.status;
      entry_in.cpl.step            = fin_i.step;
      entry_in.cpl.reads           = fin_i.reads;
      entry_in.cpl.iterations      = fin_i.iterations;
      entry_in.cpl.corrected       = fin_i.corrected;
      entry_in.cpl.offsets         = fin_i.offsets;
      entry_in.cpl.syndrome_weight = fin_i.syndrome_weight;
      entry_in.die                 = fin_i.die;
      entry_in.row                 = fin_i.row;
      entry_in.page_type           = fin_i.page_type;
    end else begin
      entry_in.cpl.tag    = rej_i.tag;
      entry_in.cpl.status = StatusDescError;
      entry_in.cpl.step   = StepNone;
    end
  end

  ks_fifo #(
      .WIDTH(EntryW),
      .DEPTH(DEPTH)
  ) u_queue (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (push),
      .in_ready_o (queue_ready),
      .in_data_i  (entry_in),
      .out_valid_o(cpl_valid_o),
      .out_ready_i(cpl_ready_i),
      .out_data_o (queue_out),
      .count_o    (count)
  );

  assign cpl_o = queue_out.cpl;
  assign cpl_die_o = queue_out.die;
  assign cpl_row_o = queue_out.row;
  assign cpl_page_type_o = queue_out.page_type;

  `KS_ASSERT_INIT(g_depth_check, DEPTH >= 2)

  // Check the queue admission
  `KS_ASSERT(one_ready_a, !(fin_ready_q && rej_ready_q))
  `KS_ASSERT(push_has_room_a, push |-> queue_ready)
  `KS_ASSERT(fin_after_lookup_a, fin_take |-> fin_state_q == FinHold)
  `KS_ASSERT(rsp_expected_a, lookup_rsp_valid_i |-> fin_state_q == FinWait)

  // Check the finish is held while its tag is looked up
  `KS_ASSERT(fin_held_a, fin_state_q != FinIdle |-> fin_valid_i)
  `KS_ASSERT(fin_ctx_stable_a, fin_state_q != FinIdle |-> $stable(fin_i.ctx))

  // Check the completion stream
  `KS_ASSERT(cpl_stable_a, cpl_valid_o && !cpl_ready_i |=> cpl_valid_o && $stable(queue_out))
  `KS_ASSERT_KNOWN(cpl_valid_known_a, cpl_valid_o)
  `KS_ASSERT_KNOWN(cpl_known_a, cpl_valid_o ? cpl_o : '0)
  `KS_ASSERT_KNOWN(readies_known_a, {fin_ready_o, rej_ready_o})

endmodule
