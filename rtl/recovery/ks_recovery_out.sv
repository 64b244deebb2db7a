// Recovery output queues

`include "ks_assert.svh"

module ks_recovery_out
  import ks_pkg::*;
  import ks_recovery_pkg::*;
#(
    parameter int unsigned NUM_CTX = 264,
    parameter int unsigned HOST_CTX = 256,
    parameter int unsigned NUM_HARD_DEC = 3
) (
    input logic clk_i,
    input logic rst_ni,

    // Queue writes of the event pipeline
    input logic      sreq_push_i,
    input slot_req_t sreq_i,

    input logic rel_push_i,
    input logic rel_staging_i,
    input ctx_t rel_ctx_i,

    input logic       disp_push_i,
    input hard_disp_t disp_i,

    input logic       sdisp_push_i,
    input soft_disp_t sdisp_i,

    input logic       fin_push_i,
    input fin_entry_t fin_i,

    input logic        lookup_push_i,
    input trk_lookup_t lookup_i,

    input logic rb_push_i,
    input job_t rb_i,

    // Finishes taken downstream, back to the pipeline
    output logic accepted_valid_o,
    input  logic accepted_ready_i,
    output ctx_t accepted_ctx_o,

    // Ports
    output logic      sreq_valid_o,
    input  logic      sreq_ready_i,
    output slot_req_t sreq_o,

    output logic srel_valid_o,
    input  logic srel_ready_i,
    output ctx_t srel_ctx_o,

    output logic         crel_valid_o,
    input  logic         crel_ready_i,
    output ctx_release_t crel_o,

    output logic       [NUM_HARD_DEC-1:0] disp_valid_o,
    input  logic       [NUM_HARD_DEC-1:0] disp_ready_i,
    output hard_disp_t [NUM_HARD_DEC-1:0] disp_o,

    output logic       sdisp_valid_o,
    input  logic       sdisp_ready_i,
    output soft_disp_t sdisp_o,

    output logic    fin_valid_o,
    input  logic    fin_ready_i,
    output finish_t fin_o,

    output logic    mfin_valid_o,
    input  logic    mfin_ready_i,
    output finish_t mfin_o,
    output logic    mfin_health_o,

    output logic        trk_lk_valid_o,
    input  logic        trk_lk_ready_i,
    output trk_lookup_t trk_lk_o,

    output logic        trk_up_valid_o,
    input  logic        trk_up_ready_i,
    output trk_update_t trk_up_o,

    output logic rb_valid_o,
    input  logic rb_ready_i,
    output job_t rb_o
);

  // A context can have a staging release and an intake release queued at once
  localparam int unsigned ReleaseDepth = 2 * NUM_CTX;
  localparam int unsigned AcceptDepth = 2;
  localparam int unsigned AcceptCountW = $clog2(AcceptDepth + 1);

  typedef struct packed {
    logic staging;
    ctx_t ctx;
  } release_t;

  logic sreq_room;
  logic rel_room;
  logic disp_room;
  logic sdisp_room;
  logic fin_room;
  logic lookup_room;
  logic rb_room;

  // Release stage
  logic rel_head_valid;
  release_t rel_head;
  logic rel_free;
  logic rel_pop;
  logic srel_valid_q;
  logic crel_valid_q;
  ctx_t rel_ctx_q;

  // Hard dispatch stage
  logic disp_head_valid;
  hard_disp_t disp_head;
  logic [NUM_HARD_DEC-1:0] disp_free;
  logic [NUM_HARD_DEC-1:0] disp_gnt;
  logic disp_pop;
  logic [NUM_HARD_DEC-1:0] disp_valid_q;
  hard_disp_t [NUM_HARD_DEC-1:0] disp_q;

  // Finish stage
  logic fin_head_valid;
  fin_entry_t fin_head;
  logic fin_head_member;
  logic update_done_q;
  logic update_load;
  logic update_ready;
  logic trk_up_valid_q;
  trk_update_t trk_up_q;
  logic host_credit;
  logic member_credit;
  logic fin_load;
  logic mfin_load;
  logic fin_pop;
  logic fin_valid_q;
  finish_t fin_q;
  logic mfin_valid_q;
  finish_t mfin_q;
  logic mfin_health_q;
  logic host_acc_room;
  logic host_acc_valid;
  logic host_acc_ready;
  ctx_t host_acc_ctx;
  logic [AcceptCountW-1:0] host_acc_count;
  logic member_acc_room;
  logic member_acc_valid;
  logic member_acc_ready;
  ctx_t member_acc_ctx;
  logic [AcceptCountW-1:0] member_acc_count;

  // Slot requests, one per context at most
  ks_fifo #(
      .WIDTH  ($bits(slot_req_t)),
      .DEPTH  (NUM_CTX),
      .USE_RAM(1'b1)
  ) u_sreq_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (sreq_push_i),
      .in_ready_o (sreq_room),
      .in_data_i  (sreq_i),
      .out_valid_o(sreq_valid_o),
      .out_ready_i(sreq_ready_i),
      .out_data_o (sreq_o),
      // Fill level unused: the queue has room for every context
      /* verilator lint_off PINCONNECTEMPTY */
      .count_o    ()
      /* verilator lint_on PINCONNECTEMPTY */
  );

  // Staging and intake releases share one queue, so that a context returns
  // to the intake only after staging has taken its slot release
  ks_fifo #(
      .WIDTH  ($bits(release_t)),
      .DEPTH  (ReleaseDepth),
      .USE_RAM(1'b1)
  ) u_rel_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (rel_push_i),
      .in_ready_o (rel_room),
      .in_data_i  (release_t'({rel_staging_i, rel_ctx_i})),
      .out_valid_o(rel_head_valid),
      .out_ready_i(rel_pop),
      .out_data_o (rel_head),
      /* verilator lint_off PINCONNECTEMPTY */
      .count_o    ()
      /* verilator lint_on PINCONNECTEMPTY */
  );

  assign rel_free = (!srel_valid_q || srel_ready_i) && (!crel_valid_q || crel_ready_i);
  assign rel_pop  = rel_head_valid && rel_free;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      srel_valid_q <= 1'b0;
      crel_valid_q <= 1'b0;
    end else if (rel_free) begin
      srel_valid_q <= rel_pop && rel_head.staging;
      crel_valid_q <= rel_pop && !rel_head.staging;
    end
  end

  always_ff @(posedge clk_i) begin
    if (rel_pop) begin
      rel_ctx_q <= rel_head.ctx;
    end
  end

  assign srel_valid_o = srel_valid_q;
  assign srel_ctx_o = rel_ctx_q;
  assign crel_valid_o = crel_valid_q;
  assign crel_o = '{ctx: rel_ctx_q};

  // Dispatch queue shared by the hard decoders
  ks_fifo #(
      .WIDTH  ($bits(hard_disp_t)),
      .DEPTH  (NUM_CTX),
      .USE_RAM(1'b1)
  ) u_disp_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (disp_push_i),
      .in_ready_o (disp_room),
      .in_data_i  (disp_i),
      .out_valid_o(disp_head_valid),
      .out_ready_i(disp_pop),
      .out_data_o (disp_head),
      /* verilator lint_off PINCONNECTEMPTY */
      .count_o    ()
      /* verilator lint_on PINCONNECTEMPTY */
  );

  // Hand the next frame to a ready decoder, round-robin
  assign disp_free = disp_ready_i & ~disp_valid_q & {NUM_HARD_DEC{disp_head_valid}};

  ks_rr_arb #(
      .N(NUM_HARD_DEC)
  ) u_disp_arb (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .req_i    (disp_free),
      .advance_i(1'b1),
      .gnt_o    (disp_gnt),
      // Grant index unused: the one-hot grant loads the output
      /* verilator lint_off PINCONNECTEMPTY */
      .gnt_idx_o(),
      /* verilator lint_on PINCONNECTEMPTY */
      .valid_o  (disp_pop)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      disp_valid_q <= '0;
    end else begin
      disp_valid_q <= disp_gnt | (disp_valid_q & ~disp_ready_i);
    end
  end

  for (genvar d = 0; d < NUM_HARD_DEC; d++) begin : g_disp
    always_ff @(posedge clk_i) begin
      if (disp_gnt[d]) begin
        disp_q[d] <= disp_head;
      end
    end
  end

  assign disp_valid_o = disp_valid_q;
  assign disp_o = disp_q;

  // Soft dispatch, lookups and rebuild hand-overs, one per context at most
  ks_fifo #(
      .WIDTH  ($bits(soft_disp_t)),
      .DEPTH  (NUM_CTX),
      .USE_RAM(1'b1)
  ) u_sdisp_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (sdisp_push_i),
      .in_ready_o (sdisp_room),
      .in_data_i  (sdisp_i),
      .out_valid_o(sdisp_valid_o),
      .out_ready_i(sdisp_ready_i),
      .out_data_o (sdisp_o),
      /* verilator lint_off PINCONNECTEMPTY */
      .count_o    ()
      /* verilator lint_on PINCONNECTEMPTY */
  );

  ks_fifo #(
      .WIDTH  ($bits(trk_lookup_t)),
      .DEPTH  (NUM_CTX),
      .USE_RAM(1'b1)
  ) u_lookup_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (lookup_push_i),
      .in_ready_o (lookup_room),
      .in_data_i  (lookup_i),
      .out_valid_o(trk_lk_valid_o),
      .out_ready_i(trk_lk_ready_i),
      .out_data_o (trk_lk_o),
      /* verilator lint_off PINCONNECTEMPTY */
      .count_o    ()
      /* verilator lint_on PINCONNECTEMPTY */
  );

  ks_fifo #(
      .WIDTH  ($bits(job_t)),
      .DEPTH  (HOST_CTX),
      .USE_RAM(1'b1)
  ) u_rb_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (rb_push_i),
      .in_ready_o (rb_room),
      .in_data_i  (rb_i),
      .out_valid_o(rb_valid_o),
      .out_ready_i(rb_ready_i),
      .out_data_o (rb_o),
      /* verilator lint_off PINCONNECTEMPTY */
      .count_o    ()
      /* verilator lint_on PINCONNECTEMPTY */
  );

  // Finish queue. The tracker update of an entry leaves ahead of its finish,
  // which keeps at most one update per context waiting. A finish leaves only
  // while the accept buffer has room for its handshake, so an accepted finish
  // never waits outside the pipeline.
  ks_fifo #(
      .WIDTH  ($bits(fin_entry_t)),
      .DEPTH  (NUM_CTX),
      .USE_RAM(1'b1)
  ) u_fin_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (fin_push_i),
      .in_ready_o (fin_room),
      .in_data_i  (fin_i),
      .out_valid_o(fin_head_valid),
      .out_ready_i(fin_pop),
      .out_data_o (fin_head),
      /* verilator lint_off PINCONNECTEMPTY */
      .count_o    ()
      /* verilator lint_on PINCONNECTEMPTY */
  );

  assign fin_head_member = 32'(fin_head.fin.ctx) >= HOST_CTX;

  // Send the tracker update first
  assign update_load = fin_head_valid && fin_head.update && !update_done_q &&
      (!trk_up_valid_q || trk_up_ready_i);
  assign update_ready = !fin_head.update || update_done_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      trk_up_valid_q <= 1'b0;
      update_done_q  <= 1'b0;
    end else begin
      if (update_load) begin
        trk_up_valid_q <= 1'b1;
      end else if (trk_up_ready_i) begin
        trk_up_valid_q <= 1'b0;
      end
      if (fin_pop) begin
        update_done_q <= 1'b0;
      end else if (update_load) begin
        update_done_q <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (update_load) begin
      trk_up_q <= fin_head.trk;
    end
  end

  assign trk_up_valid_o = trk_up_valid_q;
  assign trk_up_o = trk_up_q;

  // Send a host finish to the completion queue and a member finish to stripe rebuild
  assign host_credit = 32'(host_acc_count) + 32'(fin_valid_q) < AcceptDepth;
  assign member_credit = 32'(member_acc_count) + 32'(mfin_valid_q) < AcceptDepth;
  assign fin_load = fin_head_valid && update_ready && !fin_head_member &&
      (!fin_valid_q || fin_ready_i) && host_credit;
  assign mfin_load = fin_head_valid && update_ready && fin_head_member &&
      (!mfin_valid_q || mfin_ready_i) && member_credit;
  assign fin_pop = fin_load || mfin_load;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fin_valid_q  <= 1'b0;
      mfin_valid_q <= 1'b0;
    end else begin
      if (!fin_valid_q || fin_ready_i) begin
        fin_valid_q <= fin_load;
      end
      if (!mfin_valid_q || mfin_ready_i) begin
        mfin_valid_q <= mfin_load;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (fin_load) begin
      fin_q <= fin_head.fin;
    end
    if (mfin_load) begin
      mfin_q <= fin_head.fin;
      mfin_health_q <= fin_head.health;
    end
  end

  assign fin_valid_o   = fin_valid_q;
  assign fin_o         = fin_q;
  assign mfin_valid_o  = mfin_valid_q;
  assign mfin_o        = mfin_q;
  assign mfin_health_o = mfin_health_q;

  ks_fifo #(
      .WIDTH(CtxW),
      .DEPTH(AcceptDepth)
  ) u_host_acc_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (fin_valid_o && fin_ready_i),
      .in_ready_o (host_acc_room),
      .in_data_i  (fin_o.ctx),
      .out_valid_o(host_acc_valid),
      .out_ready_i(host_acc_ready),
      .out_data_o (host_acc_ctx),
      .count_o    (host_acc_count)
  );

  ks_fifo #(
      .WIDTH(CtxW),
      .DEPTH(AcceptDepth)
  ) u_member_acc_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (mfin_valid_o && mfin_ready_i),
      .in_ready_o (member_acc_room),
      .in_data_i  (mfin_o.ctx),
      .out_valid_o(member_acc_valid),
      .out_ready_i(member_acc_ready),
      .out_data_o (member_acc_ctx),
      .count_o    (member_acc_count)
  );

  // Report host finishes first
  assign accepted_valid_o = host_acc_valid || member_acc_valid;
  assign accepted_ctx_o   = host_acc_valid ? host_acc_ctx : member_acc_ctx;
  assign host_acc_ready   = accepted_ready_i;
  assign member_acc_ready = accepted_ready_i && !host_acc_valid;

  `KS_ASSERT_INIT(g_ctx_check, NUM_CTX >= 4 && NUM_CTX <= MaxCtx && HOST_CTX < NUM_CTX)

  // Check that no queue write is lost
  `KS_ASSERT(sreq_room_a, sreq_push_i |-> sreq_room)
  `KS_ASSERT(rel_room_a, rel_push_i |-> rel_room)
  `KS_ASSERT(disp_room_a, disp_push_i |-> disp_room)
  `KS_ASSERT(sdisp_room_a, sdisp_push_i |-> sdisp_room)
  `KS_ASSERT(fin_room_a, fin_push_i |-> fin_room)
  `KS_ASSERT(lookup_room_a, lookup_push_i |-> lookup_room)
  `KS_ASSERT(rb_room_a, rb_push_i |-> rb_room)
  `KS_ASSERT(host_acc_room_a, fin_valid_o && fin_ready_i |-> host_acc_room)
  `KS_ASSERT(member_acc_room_a, mfin_valid_o && mfin_ready_i |-> member_acc_room)
  `KS_ASSERT(rb_host_a, rb_push_i |-> 32'(rb_i.ctx) < HOST_CTX)

  // Check the output handshakes
  `KS_ASSERT(sreq_stable_a, sreq_valid_o && !sreq_ready_i |=> sreq_valid_o && $stable(sreq_o))
  `KS_ASSERT(srel_stable_a, srel_valid_o && !srel_ready_i |=> srel_valid_o && $stable(srel_ctx_o))
  `KS_ASSERT(crel_stable_a, crel_valid_o && !crel_ready_i |=> crel_valid_o && $stable(crel_o))
  `KS_ASSERT(fin_stable_a, fin_valid_o && !fin_ready_i |=> fin_valid_o && $stable(fin_o))
  `KS_ASSERT(mfin_stable_a, mfin_valid_o && !mfin_ready_i |=> mfin_valid_o && $stable(mfin_o)
                            && $stable(mfin_health_o))
  `KS_ASSERT(mfin_health_status_a,
             mfin_valid_o && mfin_health_o |-> mfin_o.status inside {StatusOk, StatusUncorrectable})
  `KS_ASSERT(host_no_health_a, fin_head_valid && !fin_head_member |-> !fin_head.health)
  `KS_ASSERT(sdisp_stable_a, sdisp_valid_o && !sdisp_ready_i |=> sdisp_valid_o && $stable(sdisp_o))
  `KS_ASSERT(lk_stable_a, trk_lk_valid_o && !trk_lk_ready_i |=> trk_lk_valid_o && $stable(trk_lk_o))
  `KS_ASSERT(up_stable_a, trk_up_valid_o && !trk_up_ready_i |=> trk_up_valid_o && $stable(trk_up_o))
  `KS_ASSERT(rb_stable_a, rb_valid_o && !rb_ready_i |=> rb_valid_o && $stable(rb_o))
  `KS_ASSERT(one_release_port_a, !(srel_valid_o && crel_valid_o))
  `KS_ASSERT(fin_host_a, fin_valid_o |-> 32'(fin_o.ctx) < HOST_CTX)
  `KS_ASSERT(mfin_member_a, mfin_valid_o |-> 32'(mfin_o.ctx) >= HOST_CTX)
  for (genvar d = 0; d < NUM_HARD_DEC; d++) begin : g_disp_check
    `KS_ASSERT(disp_stable_a,
               disp_valid_o[d] && !disp_ready_i[d] |=> disp_valid_o[d] && $stable(disp_o[d]))
  end

  `KS_COVER(update_before_finish_c, update_load)
  `KS_COVER(both_finish_c, fin_valid_o && fin_ready_i && mfin_valid_o && mfin_ready_i)

endmodule
