// Program completion queue

`include "ks_assert.svh"

module ks_enc_cpl
  import ks_pkg::*;
  import ks_enc_pkg::*;
#(
    parameter int unsigned CPL_DEPTH = EncJobs
) (
    input logic clk_i,
    input logic rst_ni,

    input  logic       order_valid_i,
    output logic       order_ready_o,
    input  enc_order_t order_i,

    input  logic        fin_valid_i,
    output logic        fin_ready_o,
    input  enc_finish_t fin_i,

    output logic      pcpl_valid_o,
    input  logic      pcpl_ready_i,
    output prog_cpl_t pcpl_o,

    output logic     rel_valid_o,
    input  logic     rel_ready_i,
    output profile_t rel_profile_o,

    output logic err_valid_o,
    output err_t err_o
);

  localparam int unsigned RelDepth = 2;
  localparam int unsigned CplCountW = $clog2(CPL_DEPTH + 1);
  localparam int unsigned RelCountW = $clog2(RelDepth + 1);

  typedef struct packed {
    job_seq_t  seq;
    prog_cpl_t cpl;
  } cpl_entry_t;

  logic desc_error;
  logic queue;
  cpl_entry_t cpl_in;
  logic cpl_in_ready;
  cpl_entry_t cpl_head;
  logic [CplCountW-1:0] cpl_count;
  logic rel_in_ready;
  logic [RelCountW-1:0] rel_count;
  logic err_valid_q;
  err_t err_q;

  // Queue the oldest job's completion: a rejected descriptor at once, any
  // other job once the output stage has finished it
  assign desc_error = order_i.cause != DescOk;
  assign queue = order_valid_i && cpl_in_ready && (desc_error || fin_valid_i && rel_in_ready);
  assign order_ready_o = queue;
  assign fin_ready_o = queue && !desc_error;

  always_comb begin
    if (desc_error) begin
      cpl_in = '{seq: order_i.seq, cpl: '{tag: order_i.tag, status: ProgDescError, crc: '0}};
    end else begin
      cpl_in = '{
          seq: order_i.seq,
          cpl: '{
              tag: order_i.tag,
              status: fin_i.status,
              crc: fin_i.status == ProgOk ? fin_i.crc : '0
          }
      };
    end
  end

  ks_fifo #(
      .WIDTH($bits(cpl_entry_t)),
      .DEPTH(CPL_DEPTH)
  ) u_cpl (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (queue),
      .in_ready_o (cpl_in_ready),
      .in_data_i  (cpl_in),
      .out_valid_o(pcpl_valid_o),
      .out_ready_i(pcpl_ready_i),
      .out_data_o (cpl_head),
      .count_o    (cpl_count)
  );

  assign pcpl_o = cpl_head.cpl;

  // Release the profile use of every job that acquired it
  ks_fifo #(
      .WIDTH(ProfileW),
      .DEPTH(RelDepth)
  ) u_release (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (queue && !desc_error),
      .in_ready_o (rel_in_ready),
      .in_data_i  (order_i.profile),
      .out_valid_o(rel_valid_o),
      .out_ready_i(rel_ready_i),
      .out_data_o (rel_profile_o),
      .count_o    (rel_count)
  );

  // Log a rejected descriptor or a failed read as its completion is queued
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      err_valid_q <= 1'b0;
      err_q <= '{code: ErrNone, info: '0};
    end else begin
      err_valid_q <= queue && (desc_error || fin_i.status == ProgReadError);
      if (queue && desc_error) begin
        err_q <= '{code: ErrDescriptor, info: ErrInfoW'({1'b1, order_i.cause, order_i.tag})};
      end else if (queue && fin_i.status == ProgReadError) begin
        err_q <= '{code: ErrProgRead, info: ErrInfoW'({fin_i.rresp, order_i.tag})};
      end
    end
  end

  assign err_valid_o = err_valid_q;
  assign err_o = err_q;

  // Check the handshakes
  `KS_ASSERT(order_stable_a, order_valid_i && !order_ready_o |=> order_valid_i && $stable(order_i))
  `KS_ASSERT(fin_stable_a, fin_valid_i && !fin_ready_o |=> fin_valid_i && $stable(fin_i))
  `KS_ASSERT(pcpl_stable_a, pcpl_valid_o && !pcpl_ready_i |=> pcpl_valid_o && $stable(pcpl_o))
  `KS_ASSERT(rel_stable_a, rel_valid_o && !rel_ready_i |=> rel_valid_o && $stable(rel_profile_o))
  `KS_ASSERT_KNOWN(pcpl_valid_known_a, pcpl_valid_o)
  `KS_ASSERT_KNOWN(rel_valid_known_a, rel_valid_o)
  `KS_ASSERT_KNOWN(err_valid_known_a, err_valid_o)

  // Check the queues
  `KS_ASSERT(cpl_no_overflow_a, queue |-> cpl_in_ready)
  `KS_ASSERT(rel_no_overflow_a, queue && !desc_error |-> rel_in_ready)
  `KS_ASSERT(fin_status_a, fin_valid_i |-> fin_i.status inside {ProgOk, ProgReadError})
  `KS_ASSERT(
      order_cause_a,
      order_valid_i |-> order_i.cause inside {DescOk, DescBadProfile, DescBadDie, DescBadAlign, DescNotEncodable})

  // Check that every job finishes in its own turn, and that completions
  // leave in the order of the descriptors
  job_seq_t next_seq_q;
  job_seq_t queued_seq_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      next_seq_q   <= '0;
      queued_seq_q <= '0;
    end else begin
      if (pcpl_valid_o && pcpl_ready_i) begin
        next_seq_q <= next_seq_q + 1'b1;
      end
      if (queue) begin
        queued_seq_q <= queued_seq_q + 1'b1;
      end
    end
  end

  `KS_PROVE(finish_in_turn_a,
            !(fin_valid_i && order_valid_i && !desc_error) || fin_i.seq == order_i.seq)
  `KS_PROVE(finish_not_early_a, !fin_valid_i || order_valid_i)
  `KS_PROVE(queue_in_order_a, !queue || order_i.seq == queued_seq_q)
  `KS_PROVE(cpl_in_order_a, !pcpl_valid_o || cpl_head.seq == next_seq_q)

  // Cover a completion and a release held by backpressure
  `KS_COVER(cpl_held_c, pcpl_valid_o && !pcpl_ready_i)
  `KS_COVER(release_held_c, rel_valid_o && !rel_ready_i)
  `KS_COVER(read_error_cpl_c, queue && !desc_error && fin_i.status == ProgReadError)

  logic unused_counts;
  assign unused_counts = ^{cpl_count, rel_count};

endmodule
