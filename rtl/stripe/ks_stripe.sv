// XOR stripe rebuild

`include "ks_assert.svh"

module ks_stripe
  import ks_pkg::*;
#(
    parameter int unsigned HOST_CTX   = 256,
    parameter int unsigned MEMBER_CTX = 8,
    parameter int unsigned NUM_DIES   = 128,
    parameter int unsigned MAX_Z      = 256
) (
    input logic clk_i,
    input logic rst_ni,

    input  logic rb_valid_i,
    output logic rb_ready_o,
    input  job_t rb_i,

    output logic        mreq_valid_o,
    input  logic        mreq_ready_i,
    output member_req_t mreq_o,

    input logic        mgnt_valid_i,
    input member_gnt_t mgnt_i,

    input  logic    mfin_valid_i,
    output logic    mfin_ready_o,
    input  finish_t mfin_i,

    output logic mabort_valid_o,
    input  logic mabort_ready_i,
    output ctx_t mabort_ctx_o,

    input  logic          mpay_valid_i,
    output logic          mpay_ready_o,
    input  payload_beat_t mpay_i,

    input  logic        mcrc_valid_i,
    output logic        mcrc_ready_o,
    input  member_crc_t mcrc_i,

    output logic           stres_valid_o,
    input  logic           stres_ready_i,
    output stripe_result_t stres_o,

    output logic          pay_valid_o,
    input  logic          pay_ready_i,
    output payload_beat_t pay_o,

    output logic rebuild_o,

    output logic err_valid_o,
    output err_t err_o
);

  localparam int unsigned MaxBeats = ((MaxCols - 1) * MAX_Z + BeatW - 1) / BeatW;
  localparam int unsigned BeatAddrW = $clog2(MaxBeats);
  localparam int unsigned BeatCountW = BeatAddrW + 1;
  localparam int unsigned MemberSlotW = MEMBER_CTX > 1 ? $clog2(MEMBER_CTX) : 1;
  localparam int unsigned CountW = StripeWidthW;
  localparam int unsigned ByteOffW = $clog2(BeatBytes);
  localparam int unsigned OutDepth = 4;
  localparam int unsigned OutCountW = $clog2(OutDepth + 1);
  localparam int unsigned CrcBytesW = 6;

  typedef enum logic [2:0] {
    StIdle,
    StSize,
    StShape,
    StRun,
    StCheck,
    StResult,
    StSend
  } state_e;

  // Queue of waiting stripe jobs

  logic queue_valid;
  logic queue_pop;
  job_t queue_head;
  logic [$clog2(HOST_CTX+1)-1:0] queue_count;

  ks_fifo #(
      .WIDTH  ($bits(job_t)),
      .DEPTH  (HOST_CTX),
      .USE_RAM(1'b1)
  ) u_queue (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (rb_valid_i),
      .in_ready_o (rb_ready_o),
      .in_data_i  (rb_i),
      .out_valid_o(queue_valid),
      .out_ready_i(queue_pop),
      .out_data_o (queue_head),
      .count_o    (queue_count)
  );

  // Job state

  state_e state_q, state_d;
  job_t job_q;
  logic failed_q;
  logic outcome_sent_q;
  logic [CountW-1:0] ok_count_q;
  logic [MaxStripe-1:0] counted_q;

  // Payload shape of the job's profile
  logic [PayloadBytesW-1:0] bytes_q;
  logic [BeatCountW-1:0] beats_q;
  logic [CrcBytesW-1:0] tail_q;
  logic [BeatCountW-1:0] crc_beat_q;
  logic [ByteOffW-1:0] crc_offset_q;
  logic odd_q;
  logic [BeatW-1:0] tail_mask_q;
  logic [BlockColW-1:0] info_cols;
  logic [PayloadBytesW-1:0] size_bytes;
  logic [PayloadBytesW-1:0] crc_pos;

  // Member issue and contexts

  logic [MEMBER_CTX-1:0] live;
  logic [MEMBER_CTX-1:0] done;
  logic [MEMBER_CTX-1:0] abort;
  logic [MemberW-1:0] pay_member;
  logic members_idle;
  logic fin_ok;
  logic fin_fail;

  // Member payloads and the accumulator

  logic mpay_ready_q;
  logic mcrc_ready_q;
  logic mpay_fire;
  logic mcrc_fire;
  logic pay_open_q;
  logic crc_wait_q, crc_wait_d;
  logic pay_accum_q;
  logic [MemberSlotW-1:0] pay_slot_q;
  ctx_t pay_ctx_q;
  logic [BeatCountW-1:0] pay_index_q;
  logic [BeatCountW-1:0] beat_index;
  logic first_accum;
  logic beat_accum;
  logic [MemberSlotW-1:0] mpay_slot;
  logic mpay_member;
  logic commit;

  logic sel_q;
  logic empty_q;
  logic acc_valid_q;
  logic [BeatAddrW-1:0] acc_addr_q;
  beat_t acc_data_q;
  beat_t acc_sum;

  logic [1:0] ram_req;
  logic [1:0] ram_we;
  logic [BeatAddrW-1:0] ram_addr[2];
  beat_t ram_wdata;
  beat_t ram_rdata[2];

  // Reads of the rebuilt payload for the check and the send

  logic rd_issue;
  logic [BeatCountW-1:0] rd_index_q;
  logic rd_valid_q;
  logic [BeatCountW-1:0] rd_beat_q;
  logic rd_last;
  beat_t rd_beat;
  logic check_wait_q;

  logic [OutCountW-1:0] out_count;
  logic out_in_ready;
  logic out_push;
  payload_beat_t out_beat;

  // CRC engine, shared by the zero pass and the check

  logic zero_busy_q;
  logic zero_feed_q;
  logic [BeatCountW-1:0] zero_left_q;
  logic zero_first_q;
  logic [CrcBytesW-1:0] zero_tail_q;
  logic zero_done_q;
  logic [31:0] zero_crc_q;
  logic [BeatW+31:0] corr_wide;
  beat_t corr_lo_q;
  logic [31:0] corr_hi_q;
  logic corr_ready_q;

  logic crc_in_valid;
  logic crc_in_ready;
  logic crc_in_first;
  logic crc_in_last;
  beat_t crc_in_data;
  logic [CrcBytesW-1:0] crc_in_bytes;
  logic crc_out_valid;
  logic [31:0] crc_out;
  logic crc_residue_ok;

  // Outcome

  logic stres_valid_q;
  stripe_result_t stres_q;
  logic stres_fire;
  logic rebuild_q;
  logic err_valid_q;
  err_t err_q;
  logic job_fail;
  logic job_all_ok;

  // Step through the job

  assign mpay_fire = mpay_valid_i && mpay_ready_q;
  assign mcrc_fire = mcrc_valid_i && mcrc_ready_q;
  assign stres_fire = stres_valid_q && stres_ready_i;

  assign job_fail = fin_fail;
  assign job_all_ok = state_q == StRun && !failed_q && 32'(ok_count_q) + 1 == 32'(job_q.stripe_width);

  // Start the next job once every member context of the last one has ended
  assign queue_pop = state_q == StIdle && queue_valid && members_idle && !pay_open_q &&
      !crc_wait_q && !zero_busy_q;

  always_comb begin
    state_d = state_q;
    unique case (state_q)
      StIdle:  if (queue_pop) state_d = StSize;
      StSize:  state_d = StShape;
      StShape: state_d = StRun;
      StRun: begin
        if (failed_q && stres_fire) begin
          state_d = StIdle;
        end else if (job_all_ok && zero_done_q && corr_ready_q) begin
          state_d = StCheck;
        end
      end
      StCheck: if (crc_out_valid && check_wait_q) state_d = StResult;
      StResult: begin
        if (stres_fire) state_d = stres_q.ok ? StSend : StIdle;
      end
      StSend:  if (out_push && rd_beat_q == beats_q - 1'b1) state_d = StIdle;
      default: state_d = StIdle;
    endcase
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= StIdle;
      failed_q <= 1'b0;
      outcome_sent_q <= 1'b0;
      ok_count_q <= '0;
      counted_q <= '0;
    end else begin
      state_q <= state_d;
      if (queue_pop) begin
        failed_q <= 1'b0;
        outcome_sent_q <= 1'b0;
        ok_count_q <= '0;
        counted_q <= '0;
      end else begin
        if (job_fail) failed_q <= 1'b1;
        if (stres_fire) outcome_sent_q <= 1'b1;
        if (fin_ok) ok_count_q <= ok_count_q + 1'b1;
        if (commit) counted_q[pay_member] <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (queue_pop) begin
      job_q <= queue_head;
    end
  end

  // The die and generation of the job itself are not needed here
  logic unused_job;
  assign unused_job = ^{job_q.die, job_q.gen};

  // Size the payload: K / 8 bytes, with Z a multiple of 16
  assign info_cols = job_q.geom.nb - BlockColW'(job_q.geom.mb);
  assign size_bytes = PayloadBytesW'(info_cols) * PayloadBytesW'(job_q.geom.z >> 3);
  assign crc_pos = bytes_q - PayloadBytesW'(4);

  always_ff @(posedge clk_i) begin
    if (state_q == StSize) begin
      bytes_q <= size_bytes;
      odd_q   <= job_q.stripe_width[0];
    end
    if (state_q == StShape) begin
      beats_q <= BeatCountW'((bytes_q + PayloadBytesW'(BeatBytes - 1)) >> ByteOffW);
      tail_q <= bytes_q[ByteOffW-1:0] == '0 ? CrcBytesW'(BeatBytes) :
          CrcBytesW'(bytes_q[ByteOffW-1:0]);
      crc_beat_q <= BeatCountW'(crc_pos >> ByteOffW);
      crc_offset_q <= crc_pos[ByteOffW-1:0];
      for (int unsigned i = 0; i < BeatBytes; i++) begin
        tail_mask_q[8*i+:8] <= {8{bytes_q[ByteOffW-1:0] == '0 || ByteOffW'(i) < bytes_q[ByteOffW-1:0]}};
      end
    end
  end

  // Request the members and track their contexts
  ks_stripe_members #(
      .HOST_CTX  (HOST_CTX),
      .MEMBER_CTX(MEMBER_CTX)
  ) u_members (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .job_i           (job_q),
      .shape_i         (state_q == StShape),
      .run_i           (state_q == StRun),
      .failed_i        (failed_q),
      .mreq_valid_o    (mreq_valid_o),
      .mreq_ready_i    (mreq_ready_i),
      .mreq_o          (mreq_o),
      .mgnt_valid_i    (mgnt_valid_i),
      .mgnt_i          (mgnt_i),
      .mfin_valid_i    (mfin_valid_i),
      .mfin_ready_o    (mfin_ready_o),
      .mfin_i          (mfin_i),
      .mabort_valid_o  (mabort_valid_o),
      .mabort_ready_i  (mabort_ready_i),
      .mabort_ctx_o    (mabort_ctx_o),
      .fin_ok_o        (fin_ok),
      .fin_fail_o      (fin_fail),
      .commit_i        (commit),
      .pay_slot_i      (pay_slot_q),
      .pay_member_o    (pay_member),
      .pay_ctx_i       (mpay_i.ctx),
      .pay_ctx_member_o(mpay_member),
      .pay_ctx_slot_o  (mpay_slot),
      .live_o          (live),
      .done_o          (done),
      .abort_o         (abort),
      .idle_o          (members_idle)
  );

  // Take member payloads one at a time, each followed by its CRC outcome. A
  // beat is added to the committed sum and written to the other buffer, and
  // only a matching outcome swaps the buffers, so a failed payload leaves no
  // trace. The next payload waits for the outcome because it must read the sum
  // that the outcome chose.

  assign first_accum = mpay_member && live[mpay_slot] && !done[mpay_slot] &&
      !abort[mpay_slot] && state_q == StRun && !failed_q;
  assign beat_accum = pay_open_q ? pay_accum_q && !failed_q : first_accum;
  assign beat_index = pay_open_q ? pay_index_q : '0;
  assign crc_wait_d = (crc_wait_q && !mcrc_fire) || (mpay_fire && mpay_i.last);

  // Count a payload only when its CRC matched and the job still runs
  assign commit = mcrc_fire && mcrc_i.crc_ok && pay_accum_q && !failed_q && !job_fail &&
      state_q == StRun;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      mpay_ready_q <= 1'b0;
      mcrc_ready_q <= 1'b0;
      pay_open_q <= 1'b0;
      crc_wait_q <= 1'b0;
      pay_accum_q <= 1'b0;
      pay_index_q <= '0;
      sel_q <= 1'b0;
      empty_q <= 1'b1;
      acc_valid_q <= 1'b0;
    end else begin
      mpay_ready_q <= !crc_wait_d;
      mcrc_ready_q <= crc_wait_d;
      crc_wait_q   <= crc_wait_d;
      if (mpay_fire) begin
        pay_open_q  <= !mpay_i.last;
        pay_accum_q <= beat_accum;
        pay_index_q <= beat_index + 1'b1;
      end else if (job_fail) begin
        pay_accum_q <= 1'b0;
      end
      if (commit) begin
        sel_q   <= !sel_q;
        empty_q <= 1'b0;
      end else if (queue_pop) begin
        empty_q <= 1'b1;
      end
      acc_valid_q <= mpay_fire && beat_accum;
    end
  end

  always_ff @(posedge clk_i) begin
    if (mpay_fire && !pay_open_q) begin
      pay_slot_q <= mpay_slot;
      pay_ctx_q  <= mpay_i.ctx;
    end
    if (mpay_fire && beat_accum) begin
      acc_addr_q <= BeatAddrW'(beat_index);
      acc_data_q <= mpay_i.data;
    end
  end

  // Add the beat to the committed sum and write it to the other buffer
  assign acc_sum = empty_q ? acc_data_q : acc_data_q ^ ram_rdata[sel_q];

  // Read the rebuilt payload, one beat a cycle for the check and while the
  // output queue has room for the send
  assign rd_issue = (state_q == StCheck && !check_wait_q) ||
      (state_q == StSend && rd_index_q < beats_q &&
       32'(out_count) + 32'(rd_valid_q) < OutDepth);
  assign rd_last = rd_index_q == beats_q - 1'b1;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rd_index_q   <= '0;
      rd_valid_q   <= 1'b0;
      check_wait_q <= 1'b0;
    end else begin
      rd_valid_q <= rd_issue;
      if (state_q == StRun || state_q == StResult) begin
        rd_index_q <= '0;
      end else if (rd_issue) begin
        rd_index_q <= rd_index_q + 1'b1;
      end
      if (state_q == StCheck && rd_issue && rd_last) begin
        check_wait_q <= 1'b1;
      end else if (state_q != StCheck) begin
        check_wait_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (rd_issue) begin
      rd_beat_q <= rd_index_q;
    end
  end

  // Correct the CRC field for an odd member count and clear the tail bytes
  always_comb begin
    rd_beat = ram_rdata[sel_q];
    if (rd_beat_q == crc_beat_q) begin
      rd_beat = rd_beat ^ corr_lo_q;
    end
    if (rd_beat_q == crc_beat_q + 1'b1) begin
      rd_beat = rd_beat ^ BeatW'(corr_hi_q);
    end
    if (rd_beat_q == beats_q - 1'b1) begin
      rd_beat = rd_beat & tail_mask_q;
    end
  end

  // Drive the two buffers
  always_comb begin
    for (int r = 0; r < 2; r++) begin
      ram_req[r]  = 1'b0;
      ram_we[r]   = 1'b0;
      ram_addr[r] = '0;
      if (sel_q == 1'(r)) begin
        if (mpay_fire && beat_accum) begin
          ram_req[r]  = 1'b1;
          ram_addr[r] = BeatAddrW'(beat_index);
        end else if (rd_issue) begin
          ram_req[r]  = 1'b1;
          ram_addr[r] = BeatAddrW'(rd_index_q);
        end
      end else if (acc_valid_q) begin
        ram_req[r]  = 1'b1;
        ram_we[r]   = 1'b1;
        ram_addr[r] = acc_addr_q;
      end
    end
  end

  assign ram_wdata = acc_sum;

  for (genvar r = 0; r < 2; r++) begin : g_buffer
    ks_ram_sp #(
        .WIDTH(BeatW),
        .DEPTH(MaxBeats)
    ) u_ram (
        .clk_i  (clk_i),
        .rst_ni (rst_ni),
        .req_i  (ram_req[r]),
        .we_i   (ram_we[r]),
        .addr_i (ram_addr[r]),
        .wdata_i(ram_wdata),
        .rdata_o(ram_rdata[r])
    );
  end

  // Compute the CRC of an all-zero data part while the members run

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      zero_busy_q  <= 1'b0;
      zero_feed_q  <= 1'b0;
      zero_left_q  <= '0;
      zero_first_q <= 1'b0;
      zero_done_q  <= 1'b0;
      corr_ready_q <= 1'b0;
    end else begin
      if (queue_pop) begin
        zero_done_q  <= 1'b0;
        corr_ready_q <= 1'b0;
      end else if (state_q == StShape) begin
        zero_busy_q  <= crc_pos != '0;
        zero_feed_q  <= crc_pos != '0;
        zero_done_q  <= crc_pos == '0;
        zero_first_q <= 1'b1;
        zero_left_q  <= BeatCountW'((crc_pos + PayloadBytesW'(BeatBytes - 1)) >> ByteOffW);
      end else begin
        if (zero_feed_q && crc_in_ready) begin
          zero_first_q <= 1'b0;
          zero_left_q  <= zero_left_q - 1'b1;
          if (zero_left_q == BeatCountW'(1)) zero_feed_q <= 1'b0;
        end
        if (zero_busy_q && !zero_feed_q && crc_out_valid) begin
          zero_busy_q <= 1'b0;
          zero_done_q <= 1'b1;
        end
        corr_ready_q <= zero_done_q;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (state_q == StShape) begin
      zero_crc_q <= '0;
      zero_tail_q <= crc_pos[ByteOffW-1:0] == '0 ? CrcBytesW'(BeatBytes) :
          CrcBytesW'(crc_pos[ByteOffW-1:0]);
    end else if (zero_busy_q && !zero_feed_q && crc_out_valid) begin
      zero_crc_q <= crc_out;
    end
    if (zero_done_q && !corr_ready_q) begin
      corr_lo_q <= corr_wide[BeatW-1:0];
      corr_hi_q <= corr_wide[BeatW+:32];
    end
  end

  // Place the constant over the CRC field, which may span two beats
  assign corr_wide = (BeatW + 32)'(odd_q ? zero_crc_q : 32'd0) << {crc_offset_q, 3'b000};

  assign crc_in_valid = zero_feed_q || (state_q == StCheck && rd_valid_q);
  assign crc_in_first = zero_feed_q ? zero_first_q : rd_beat_q == '0;
  assign crc_in_last = zero_feed_q ? zero_left_q == BeatCountW'(1) : rd_beat_q == beats_q - 1'b1;
  assign crc_in_data = zero_feed_q ? '0 : rd_beat;
  always_comb begin
    crc_in_bytes = CrcBytesW'(BeatBytes);
    if (zero_feed_q && zero_left_q == BeatCountW'(1)) begin
      crc_in_bytes = zero_tail_q;
    end else if (!zero_feed_q && rd_beat_q == beats_q - 1'b1) begin
      crc_in_bytes = tail_q;
    end
  end

  ks_crc32 u_crc (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .in_valid_i      (crc_in_valid),
      .in_ready_o      (crc_in_ready),
      .in_first_i      (crc_in_first),
      .in_last_i       (crc_in_last),
      .in_data_i       (crc_in_data),
      .in_bytes_i      (crc_in_bytes),
      .out_valid_o     (crc_out_valid),
      .out_crc_o       (crc_out),
      .out_residue_ok_o(crc_residue_ok)
  );

  // Queue the rebuilt beats for the payload port
  assign out_push = state_q == StSend && rd_valid_q;
  assign out_beat = '{
          ctx: job_q.ctx,
          bytes: bytes_q,
          last: rd_beat_q == beats_q - 1'b1,
          data: rd_beat
      };

  ks_fifo #(
      .WIDTH($bits(payload_beat_t)),
      .DEPTH(OutDepth)
  ) u_out (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (out_push),
      .in_ready_o (out_in_ready),
      .in_data_i  (out_beat),
      .out_valid_o(pay_valid_o),
      .out_ready_i(pay_ready_i),
      .out_data_o (pay_o),
      .count_o    (out_count)
  );

  // Report the outcome: a failed member, or the check of the rebuilt payload
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stres_valid_q <= 1'b0;
      rebuild_q <= 1'b0;
      err_valid_q <= 1'b0;
    end else begin
      if (job_fail || (state_q == StCheck && check_wait_q && crc_out_valid)) begin
        stres_valid_q <= 1'b1;
      end else if (stres_ready_i) begin
        stres_valid_q <= 1'b0;
      end
      rebuild_q <= stres_fire && stres_q.ok;
      err_valid_q <= job_fail || (state_q == StCheck && check_wait_q && crc_out_valid &&
                                  !crc_residue_ok);
    end
  end

  always_ff @(posedge clk_i) begin
    if (job_fail) begin
      stres_q <= '{ctx: job_q.ctx, ok: 1'b0};
      err_q   <= '{code: ErrStripeMembers, info: ErrInfoW'(job_q.ctx)};
    end else if (state_q == StCheck && check_wait_q && crc_out_valid) begin
      stres_q <= '{ctx: job_q.ctx, ok: crc_residue_ok};
      err_q   <= '{code: ErrRebuildCrc, info: ErrInfoW'(job_q.ctx)};
    end
  end

  assign mpay_ready_o = mpay_ready_q;
  assign mcrc_ready_o = mcrc_ready_q;
  assign stres_valid_o = stres_valid_q;
  assign stres_o = stres_q;
  assign rebuild_o = rebuild_q;
  assign err_valid_o = err_valid_q;
  assign err_o = err_q;

  // Check parameters
  `KS_ASSERT_INIT(g_host_check, HOST_CTX >= 4 && HOST_CTX <= MaxHostCtx)
  `KS_ASSERT_INIT(g_dies_check, NUM_DIES >= 2 && NUM_DIES <= MaxDies)
  `KS_ASSERT_INIT(g_z_check, MAX_Z >= 32 && MAX_Z <= MaxZ)

  // Check the job queue and the jobs it holds
  `KS_ASSERT(queue_no_overflow_a, rb_valid_i |-> 32'(queue_count) < HOST_CTX)
  `KS_ASSERT(
      job_stripe_a,
      rb_valid_i |-> rb_i.stripe_width >= 2 && 32'(rb_i.stripe_width) <= MaxStripe && StripeWidthW'(rb_i.member_index) < rb_i.stripe_width && 32'(rb_i.stripe_first_die) + 32'(rb_i.stripe_width) <= NUM_DIES)
  `KS_ASSERT(job_host_ctx_a, rb_valid_i |-> 32'(rb_i.ctx) < HOST_CTX)
  `KS_ASSERT(payload_fits_a,
             state_q == StShape |-> 32'(bytes_q) >= 4 && 32'(bytes_q) <= MaxBeats * BeatBytes)

  // Check every job ends with exactly one outcome
  `KS_ASSERT(one_outcome_a, stres_fire |-> !outcome_sent_q)
  `KS_ASSERT(outcome_before_idle_a,
             state_q != StIdle && state_d == StIdle |-> outcome_sent_q || stres_fire)
  `KS_ASSERT(outcome_before_send_a, state_q == StSend |-> outcome_sent_q)
  `KS_ASSERT(fail_outcome_a, stres_fire && failed_q |-> !stres_o.ok)

  // Check the member bookkeeping
  `KS_ASSERT(never_counted_twice_a, commit |-> !counted_q[pay_member])
  `KS_ASSERT(own_never_counted_a, state_q == StRun |-> !counted_q[job_q.member_index])
  `KS_ASSERT(all_counted_a, state_d == StCheck && state_q == StRun |-> $countones(counted_q)
                            + 1 == 32'(job_q.stripe_width))
  `KS_ASSERT(ok_bound_a, state_q == StRun |-> ok_count_q < job_q.stripe_width)

  // Check the payload intake
  `KS_ASSERT(crc_after_payload_a, mcrc_valid_i && mcrc_ready_o |-> mcrc_i.ctx == pay_ctx_q)
  `KS_ASSERT(
      beats_in_payload_a,
      mpay_fire && beat_accum |-> beat_index < beats_q && mpay_i.bytes == bytes_q && mpay_i.last == (beat_index == beats_q - 1'b1))
  `KS_ASSERT(beat_same_ctx_a, mpay_fire && pay_open_q |-> mpay_i.ctx == pay_ctx_q)
  `KS_ASSERT(buffer_port_a, !(mpay_fire && beat_accum && rd_issue))

  // Check the CRC engine sharing and the output queue
  `KS_ASSERT(crc_ready_a, crc_in_valid |-> crc_in_ready)
  `KS_ASSERT(crc_one_user_a, !(zero_feed_q && state_q == StCheck && rd_valid_q))
  `KS_ASSERT(check_after_zero_a, state_q == StCheck |-> !zero_busy_q)
  `KS_ASSERT(out_room_a, out_push |-> out_in_ready)

  // Check the handshakes
  `KS_ASSERT(stres_stable_a, stres_valid_o && !stres_ready_i |=> stres_valid_o && $stable(stres_o))
  `KS_ASSERT(pay_stable_a, pay_valid_o && !pay_ready_i |=> pay_valid_o && $stable(pay_o))
  `KS_ASSERT(rb_stable_a, rb_valid_i && !rb_ready_o |=> rb_valid_i && $stable(rb_i))
  `KS_ASSERT(mpay_stable_a, mpay_valid_i && !mpay_ready_o |=> mpay_valid_i && $stable(mpay_i))
  `KS_ASSERT(mcrc_stable_a, mcrc_valid_i && !mcrc_ready_o |=> mcrc_valid_i && $stable(mcrc_i))
  `KS_ASSERT(rebuild_pulse_a, rebuild_o |=> !rebuild_o)
  `KS_ASSERT_KNOWN(stres_valid_known_a, stres_valid_o)
  `KS_ASSERT_KNOWN(pay_valid_known_a, pay_valid_o)
  `KS_ASSERT_KNOWN(ready_known_a, {rb_ready_o, mpay_ready_o, mcrc_ready_o})
  `KS_ASSERT_KNOWN(err_valid_known_a, err_valid_o)

  // A member fails besides the job's own codeword
  `KS_COVER(second_fail_c, fin_fail)

endmodule
