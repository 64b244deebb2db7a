// Recovery sequencer

`include "ks_assert.svh"

module ks_recovery
  import ks_pkg::*;
#(
    parameter int unsigned NUM_CTX = 264,
    parameter int unsigned HOST_CTX = 256,
    parameter int unsigned NUM_DIES = 128,
    parameter int unsigned NUM_HARD_DEC = 3
) (
    input logic clk_i,
    input logic rst_ni,

    input logic [ZeroCountW-1:0] erased_thresh_i,
    input logic [          23:0] read_timeout_i,

    input  logic job_valid_i,
    output logic job_ready_o,
    input  job_t job_i,

    output logic      sreq_valid_o,
    input  logic      sreq_ready_i,
    output slot_req_t sreq_o,

    output logic srel_valid_o,
    input  logic srel_ready_i,
    output ctx_t srel_ctx_o,

    input  logic       sevt_valid_i,
    output logic       sevt_ready_o,
    input  stg_event_t sevt_i,

    output logic       freq_valid_o,
    input  logic       freq_ready_i,
    output flash_req_t freq_o,

    output logic       [NUM_HARD_DEC-1:0] disp_valid_o,
    input  logic       [NUM_HARD_DEC-1:0] disp_ready_i,
    output hard_disp_t [NUM_HARD_DEC-1:0] disp_o,

    input  logic         [NUM_HARD_DEC-1:0] hres_valid_i,
    output logic         [NUM_HARD_DEC-1:0] hres_ready_o,
    input  hard_result_t [NUM_HARD_DEC-1:0] hres_i,

    input  logic     verd_valid_i,
    output logic     verd_ready_o,
    input  verdict_t verd_i,

    output logic    fin_valid_o,
    input  logic    fin_ready_i,
    output finish_t fin_o,

    output logic         crel_valid_o,
    input  logic         crel_ready_i,
    output ctx_release_t crel_o,

    output logic [CtxW:0] held_ctx_o,
    output logic          err_valid_o,
    output err_t          err_o
);

  // A context can have a staging release and an intake release queued at once
  localparam int unsigned ReleaseDepth = 2 * NUM_CTX;
  localparam int unsigned AcceptDepth = 2;
  localparam int unsigned AcceptCountW = $clog2(AcceptDepth + 1);

  typedef struct packed {
    logic staging;
    ctx_t ctx;
  } release_t;

  // Registered inputs
  logic job_valid;
  logic job_ready;
  job_t job;
  logic sevt_valid;
  logic sevt_ready;
  stg_event_t sevt;
  logic verd_valid;
  logic verd_ready;
  verdict_t verd;
  logic [NUM_HARD_DEC-1:0] hres_valid;
  logic [NUM_HARD_DEC-1:0] hres_ready;
  hard_result_t [NUM_HARD_DEC-1:0] hres;

  // Internal event sources
  logic expired_valid;
  logic expired_ready;
  read_tag_t expired_tag;
  logic issued_valid;
  ctx_t issued_ctx;
  logic accepted_valid;
  logic accepted_ready;
  ctx_t accepted_ctx;
  logic accept_room;
  logic [AcceptCountW-1:0] accept_count;

  // Queue writes from the event pipeline
  logic sreq_push;
  slot_req_t sreq;
  logic sreq_room;
  logic rel_push;
  logic rel_staging;
  ctx_t rel_ctx;
  logic rel_room;
  logic disp_push;
  hard_disp_t disp;
  logic disp_room;
  logic fin_push;
  finish_t fin;
  logic fin_room;
  logic enq_valid;
  flash_req_t enq_req;
  logic timer_write;
  ctx_t timer_ctx;
  logic timer_arm;
  seq_t timer_seq;

  // Output stages
  logic rel_head_valid;
  release_t rel_head;
  logic rel_free;
  logic rel_pop;
  logic srel_valid_q;
  logic crel_valid_q;
  ctx_t rel_ctx_q;
  logic disp_head_valid;
  hard_disp_t disp_head;
  logic [NUM_HARD_DEC-1:0] disp_free;
  logic [NUM_HARD_DEC-1:0] disp_gnt;
  logic disp_pop;
  logic [NUM_HARD_DEC-1:0] disp_valid_q;
  hard_disp_t [NUM_HARD_DEC-1:0] disp_q;
  logic fin_head_valid;
  finish_t fin_head;
  logic fin_credit;
  logic fin_load;
  logic fin_valid_q;
  finish_t fin_q;

  // Register every input stream
  ks_reg_slice #(
      .WIDTH($bits(job_t))
  ) u_job_slice (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (job_valid_i),
      .in_ready_o (job_ready_o),
      .in_data_i  (job_i),
      .out_valid_o(job_valid),
      .out_ready_i(job_ready),
      .out_data_o (job)
  );

  ks_reg_slice #(
      .WIDTH($bits(stg_event_t))
  ) u_sevt_slice (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (sevt_valid_i),
      .in_ready_o (sevt_ready_o),
      .in_data_i  (sevt_i),
      .out_valid_o(sevt_valid),
      .out_ready_i(sevt_ready),
      .out_data_o (sevt)
  );

  ks_reg_slice #(
      .WIDTH($bits(verdict_t))
  ) u_verd_slice (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (verd_valid_i),
      .in_ready_o (verd_ready_o),
      .in_data_i  (verd_i),
      .out_valid_o(verd_valid),
      .out_ready_i(verd_ready),
      .out_data_o (verd)
  );

  for (genvar d = 0; d < NUM_HARD_DEC; d++) begin : g_hres_slice
    ks_reg_slice #(
        .WIDTH($bits(hard_result_t))
    ) u_hres_slice (
        .clk_i      (clk_i),
        .rst_ni     (rst_ni),
        .in_valid_i (hres_valid_i[d]),
        .in_ready_o (hres_ready_o[d]),
        .in_data_i  (hres_i[d]),
        .out_valid_o(hres_valid[d]),
        .out_ready_i(hres_ready[d]),
        .out_data_o (hres[d])
    );
  end

  ks_recovery_core #(
      .NUM_CTX     (NUM_CTX),
      .HOST_CTX    (HOST_CTX),
      .NUM_HARD_DEC(NUM_HARD_DEC)
  ) u_core (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .erased_thresh_i (erased_thresh_i),
      .job_valid_i     (job_valid),
      .job_ready_o     (job_ready),
      .job_i           (job),
      .sevt_valid_i    (sevt_valid),
      .sevt_ready_o    (sevt_ready),
      .sevt_i          (sevt),
      .hres_valid_i    (hres_valid),
      .hres_ready_o    (hres_ready),
      .hres_i          (hres),
      .verd_valid_i    (verd_valid),
      .verd_ready_o    (verd_ready),
      .verd_i          (verd),
      .expired_valid_i (expired_valid),
      .expired_ready_o (expired_ready),
      .expired_tag_i   (expired_tag),
      .issued_valid_i  (issued_valid),
      .issued_ctx_i    (issued_ctx),
      .accepted_valid_i(accepted_valid),
      .accepted_ready_o(accepted_ready),
      .accepted_ctx_i  (accepted_ctx),
      .sreq_push_o     (sreq_push),
      .sreq_o          (sreq),
      .rel_push_o      (rel_push),
      .rel_staging_o   (rel_staging),
      .rel_ctx_o       (rel_ctx),
      .disp_push_o     (disp_push),
      .disp_o          (disp),
      .fin_push_o      (fin_push),
      .fin_o           (fin),
      .enq_valid_o     (enq_valid),
      .enq_req_o       (enq_req),
      .timer_write_o   (timer_write),
      .timer_ctx_o     (timer_ctx),
      .timer_arm_o     (timer_arm),
      .timer_seq_o     (timer_seq),
      .held_ctx_o      (held_ctx_o),
      .err_valid_o     (err_valid_o),
      .err_o           (err_o)
  );

  ks_recovery_issue #(
      .NUM_CTX (NUM_CTX),
      .NUM_DIES(NUM_DIES)
  ) u_issue (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .enq_valid_i   (enq_valid),
      .enq_req_i     (enq_req),
      .freq_valid_o  (freq_valid_o),
      .freq_ready_i  (freq_ready_i),
      .freq_o        (freq_o),
      .issued_valid_o(issued_valid),
      .issued_ctx_o  (issued_ctx)
  );

  ks_recovery_timer #(
      .NUM_CTX(NUM_CTX)
  ) u_timer (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .read_timeout_i (read_timeout_i),
      .wr_valid_i     (timer_write),
      .wr_ctx_i       (timer_ctx),
      .wr_arm_i       (timer_arm),
      .wr_seq_i       (timer_seq),
      .expired_valid_o(expired_valid),
      .expired_ready_i(expired_ready),
      .expired_tag_o  (expired_tag)
  );

  // Slot requests, one per context at most
  ks_fifo #(
      .WIDTH  ($bits(slot_req_t)),
      .DEPTH  (NUM_CTX),
      .USE_RAM(1'b1)
  ) u_sreq_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (sreq_push),
      .in_ready_o (sreq_room),
      .in_data_i  (sreq),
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
      .in_valid_i (rel_push),
      .in_ready_o (rel_room),
      .in_data_i  (release_t'({rel_staging, rel_ctx})),
      .out_valid_o(rel_head_valid),
      .out_ready_i(rel_pop),
      .out_data_o (rel_head),
      // Fill level unused: the queue has room for every context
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
      .in_valid_i (disp_push),
      .in_ready_o (disp_room),
      .in_data_i  (disp),
      .out_valid_o(disp_head_valid),
      .out_ready_i(disp_pop),
      .out_data_o (disp_head),
      // Fill level unused: the queue has room for every context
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

  // Finish queue. An entry leaves only while the accept buffer has room for
  // its handshake, so an accepted finish never waits outside the pipeline.
  ks_fifo #(
      .WIDTH  ($bits(finish_t)),
      .DEPTH  (NUM_CTX),
      .USE_RAM(1'b1)
  ) u_fin_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (fin_push),
      .in_ready_o (fin_room),
      .in_data_i  (fin),
      .out_valid_o(fin_head_valid),
      .out_ready_i(fin_load),
      .out_data_o (fin_head),
      // Fill level unused: the queue has room for every context
      /* verilator lint_off PINCONNECTEMPTY */
      .count_o    ()
      /* verilator lint_on PINCONNECTEMPTY */
  );

  assign fin_credit = 32'(accept_count) + 32'(fin_valid_q) < AcceptDepth;
  assign fin_load   = fin_head_valid && (!fin_valid_q || fin_ready_i) && fin_credit;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fin_valid_q <= 1'b0;
    end else if (!fin_valid_q || fin_ready_i) begin
      fin_valid_q <= fin_load;
    end
  end

  always_ff @(posedge clk_i) begin
    if (fin_load) begin
      fin_q <= fin_head;
    end
  end

  assign fin_valid_o = fin_valid_q;
  assign fin_o = fin_q;

  ks_fifo #(
      .WIDTH(CtxW),
      .DEPTH(AcceptDepth)
  ) u_accept_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (fin_valid_o && fin_ready_i),
      .in_ready_o (accept_room),
      .in_data_i  (fin_o.ctx),
      .out_valid_o(accepted_valid),
      .out_ready_i(accepted_ready),
      .out_data_o (accepted_ctx),
      .count_o    (accept_count)
  );

  `KS_ASSERT_INIT(g_ctx_check, NUM_CTX >= 4 && NUM_CTX <= MaxCtx && HOST_CTX <= NUM_CTX)
  `KS_ASSERT_INIT(g_dies_check, NUM_DIES >= 2 && NUM_DIES <= MaxDies)

  // Check that no queue write is lost
  `KS_ASSERT(sreq_room_a, sreq_push |-> sreq_room)
  `KS_ASSERT(rel_room_a, rel_push |-> rel_room)
  `KS_ASSERT(disp_room_a, disp_push |-> disp_room)
  `KS_ASSERT(fin_room_a, fin_push |-> fin_room)
  `KS_ASSERT(accept_room_a, fin_valid_o && fin_ready_i |-> accept_room)

  // Check the input handshakes
  `KS_ASSERT(job_stable_a, job_valid_i && !job_ready_o |=> $stable(job_i))
  `KS_ASSERT(sevt_stable_a, sevt_valid_i && !sevt_ready_o |=> $stable(sevt_i))
  `KS_ASSERT(verd_stable_a, verd_valid_i && !verd_ready_o |=> $stable(verd_i))
  for (genvar d = 0; d < NUM_HARD_DEC; d++) begin : g_hres_check
    `KS_ASSERT(hres_stable_a, hres_valid_i[d] && !hres_ready_o[d] |=> $stable(hres_i[d]))
    `KS_ASSERT(disp_stable_a,
               disp_valid_o[d] && !disp_ready_i[d] |=> disp_valid_o[d] && $stable(disp_o[d]))
  end

  // Check the output handshakes
  `KS_ASSERT(sreq_stable_a, sreq_valid_o && !sreq_ready_i |=> sreq_valid_o && $stable(sreq_o))
  `KS_ASSERT(srel_stable_a, srel_valid_o && !srel_ready_i |=> srel_valid_o && $stable(srel_ctx_o))
  `KS_ASSERT(crel_stable_a, crel_valid_o && !crel_ready_i |=> crel_valid_o && $stable(crel_o))
  `KS_ASSERT(fin_stable_a, fin_valid_o && !fin_ready_i |=> fin_valid_o && $stable(fin_o))
  `KS_ASSERT(one_release_port_a, !(srel_valid_o && crel_valid_o))
  `KS_ASSERT_KNOWN(sreq_valid_known_a, sreq_valid_o)
  `KS_ASSERT_KNOWN(srel_valid_known_a, srel_valid_o)
  `KS_ASSERT_KNOWN(crel_valid_known_a, crel_valid_o)
  `KS_ASSERT_KNOWN(disp_valid_known_a, disp_valid_o)
  `KS_ASSERT_KNOWN(fin_valid_known_a, fin_valid_o)
  `KS_ASSERT_KNOWN(err_valid_known_a, err_valid_o)

`ifndef SYNTHESIS
  // Track every context from the ports alone, to check the job rules
  localparam int unsigned TrackedCtx = 1 << CtxW;

  logic [TrackedCtx-1:0] active_q;
  logic [TrackedCtx-1:0] finished_q;
  logic [TrackedCtx-1:0] accepted_q;
  logic [TrackedCtx-1:0] reading_q;
  logic job_fire;
  logic freq_fire;
  logic read_end_fire;
  logic fin_fire;
  logic crel_fire;

  assign job_fire = job_valid_i && job_ready_o;
  assign freq_fire = freq_valid_o && freq_ready_i;
  assign read_end_fire = sevt_valid_i && sevt_ready_o && sevt_i.kind != StgGrant;
  assign fin_fire = fin_valid_o && fin_ready_i;
  assign crel_fire = crel_valid_o && crel_ready_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      active_q   <= '0;
      finished_q <= '0;
      accepted_q <= '0;
      reading_q  <= '0;
    end else begin
      if (job_fire) begin
        active_q[job_i.ctx] <= 1'b1;
      end
      if (fin_push) begin
        finished_q[fin.ctx] <= 1'b1;
      end
      if (fin_fire) begin
        accepted_q[fin_o.ctx] <= 1'b1;
      end
      if (freq_fire) begin
        reading_q[freq_o.read_tag.ctx] <= 1'b1;
      end
      if (read_end_fire) begin
        reading_q[sevt_i.ctx] <= 1'b0;
      end
      if (crel_fire) begin
        active_q[crel_o.ctx]   <= 1'b0;
        finished_q[crel_o.ctx] <= 1'b0;
        accepted_q[crel_o.ctx] <= 1'b0;
      end
    end
  end

  `KS_ASSERT(job_ctx_free_a, job_fire |-> 32'(job_i.ctx) < NUM_CTX && !active_q[job_i.ctx])
  `KS_ASSERT(finish_once_a, fin_push |-> active_q[fin.ctx] && !finished_q[fin.ctx])
  `KS_ASSERT(accept_after_finish_a, fin_fire |-> finished_q[fin_o.ctx] && !accepted_q[fin_o.ctx])
  `KS_ASSERT(one_read_a,
             freq_fire |-> active_q[freq_o.read_tag.ctx] && !reading_q[freq_o.read_tag.ctx])
  `KS_ASSERT(read_end_known_a, read_end_fire |-> reading_q[sevt_i.ctx])
  `KS_ASSERT(release_after_finish_a,
             rel_push && !rel_staging |-> accepted_q[rel_ctx] && !reading_q[rel_ctx])
  `KS_ASSERT(release_active_a, crel_fire |-> active_q[crel_o.ctx] && finished_q[crel_o.ctx])
`endif

endmodule
