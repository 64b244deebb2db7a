// Encoder output and completion order proof harness

module ks_enc_order_formal
  import ks_pkg::*;
  import ks_enc_pkg::*;
#(
    parameter int unsigned MAX_JOBS = 3
) (
    input logic clk_i,
    input logic rst_ni,

    // New job: rejected, failed read, plane beats less one
    input logic new_valid_i,
    input logic new_desc_error_i,
    input logic new_failed_i,
    input logic new_beats_i,

    input logic fill_go_i,
    input logic complete_go_i,
    input logic rd_data_i,
    input logic preq_ready_i,
    input logic pd_tready_i,
    input logic pcpl_ready_i,
    input logic rel_ready_i
);

  localparam int unsigned CountW = $clog2(MAX_JOBS + 1);

  typedef struct packed {
    job_seq_t seq;
    logic desc_error;
    logic failed;
    logic [1:0] beats;
  } job_t;

  logic started_q = 1'b0;

  // Start in reset
  always_ff @(posedge clk_i) begin
    started_q <= 1'b1;
  end

  always_comb begin
    if (!started_q) begin
      assume (!rst_ni);
    end
  end

  logic order_ready;
  logic out_job_ready;
  logic rd_valid;
  slot_idx_t rd_slot;
  beat_count_t rd_beat;
  logic [EncSlots-1:0] release_slot;
  logic preq_valid;
  prog_req_t preq;
  logic pd_tvalid, pd_tdata, pd_tlast;
  logic fin_valid, fin_ready;
  enc_finish_t fin;
  logic pcpl_valid;
  prog_cpl_t pcpl;
  logic rel_valid;
  profile_t rel_profile;
  logic err_valid;
  err_t err;

  // Jobs in completion order, in output order, waiting for a slot, and
  // expected to send a request
  job_t [MAX_JOBS-1:0] order_q, out_q, fill_q, send_q;
  logic [CountW-1:0] order_count_q, out_count_q, fill_count_q, send_count_q;
  logic [CountW-1:0] open_q;
  job_seq_t seq_q;
  job_t new_job;
  logic create;
  logic pass;
  logic cpl_fire;
  logic preq_fire;

  assign new_job = '{
          seq: seq_q,
          desc_error: new_desc_error_i,
          failed: new_failed_i,
          beats: {1'b0, new_beats_i} + 2'd1
      };
  assign create = new_valid_i && 32'(open_q) < MAX_JOBS;
  assign pass = create && !new_desc_error_i;
  assign cpl_fire = pcpl_valid && pcpl_ready_i;
  assign preq_fire = preq_valid && preq_ready_i;

  // Model the codeword buffer: slots filled in job order, each complete
  // some time later and free again at its release
  logic [EncSlots-1:0] busy_q;
  logic [EncSlots-1:0] complete_q;
  enc_slot_info_t [EncSlots-1:0] info_q;
  slot_idx_t fill_slot_q;
  slot_idx_t done_slot_q;
  logic fill;
  logic finish_fill;

  assign fill = fill_count_q != '0 && !busy_q[fill_slot_q] && fill_go_i;
  assign finish_fill = busy_q[done_slot_q] && !complete_q[done_slot_q] && complete_go_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      order_q <= '0;
      out_q <= '0;
      fill_q <= '0;
      send_q <= '0;
      order_count_q <= '0;
      out_count_q <= '0;
      fill_count_q <= '0;
      send_count_q <= '0;
      open_q <= '0;
      seq_q <= '0;
      busy_q <= '0;
      complete_q <= '0;
      info_q <= '0;
      fill_slot_q <= '0;
      done_slot_q <= '0;
    end else begin
      open_q <= open_q + CountW'(create) - CountW'(cpl_fire);
      if (create) begin
        seq_q <= seq_q + 1'b1;
      end

      if (order_ready) begin
        for (int unsigned i = 0; i + 1 < MAX_JOBS; i++) begin
          order_q[i] <= order_q[i+1];
        end
      end
      if (create) begin
        order_q[32'(order_count_q)-32'(order_ready)] <= new_job;
      end
      order_count_q <= order_count_q + CountW'(create) - CountW'(order_ready);

      if (out_job_ready) begin
        for (int unsigned i = 0; i + 1 < MAX_JOBS; i++) begin
          out_q[i] <= out_q[i+1];
        end
      end
      if (pass) begin
        out_q[32'(out_count_q)-32'(out_job_ready)] <= new_job;
      end
      out_count_q <= out_count_q + CountW'(pass) - CountW'(out_job_ready);

      if (fill) begin
        for (int unsigned i = 0; i + 1 < MAX_JOBS; i++) begin
          fill_q[i] <= fill_q[i+1];
        end
      end
      if (pass) begin
        fill_q[32'(fill_count_q)-32'(fill)] <= new_job;
      end
      fill_count_q <= fill_count_q + CountW'(pass) - CountW'(fill);

      if (preq_fire) begin
        for (int unsigned i = 0; i + 1 < MAX_JOBS; i++) begin
          send_q[i] <= send_q[i+1];
        end
      end
      if (pass && !new_failed_i) begin
        send_q[32'(send_count_q)-32'(preq_fire)] <= new_job;
      end
      send_count_q <= send_count_q + CountW'(pass && !new_failed_i) - CountW'(preq_fire);

      // Fill, complete and release the slots
      if (fill) begin
        busy_q[fill_slot_q] <= 1'b1;
        info_q[fill_slot_q] <= '{
            seq: fill_q[0].seq,
            failed: fill_q[0].failed,
            rresp: 2'b10,
            crc: '0,
            beats: BeatIndexW'(fill_q[0].beats)
        };
        fill_slot_q <= fill_slot_q + 1'b1;
      end
      if (finish_fill) begin
        complete_q[done_slot_q] <= 1'b1;
        done_slot_q <= done_slot_q + 1'b1;
      end
      for (int unsigned s = 0; s < EncSlots; s++) begin
        if (release_slot[s]) begin
          busy_q[s] <= 1'b0;
          complete_q[s] <= 1'b0;
        end
      end
    end
  end

  enc_order_t   order;
  enc_out_job_t out_job;

  assign order = '{
          seq: order_q[0].seq,
          tag: tag_t'(order_q[0].seq),
          profile: '0,
          cause: order_q[0].desc_error ? DescBadProfile : DescOk
      };
  assign out_job = '{
          seq: out_q[0].seq,
          req: '{
              tag: tag_t'(out_q[0].seq),
              die: '0,
              row: '0,
              cw_index: '0,
              page_type: '0,
              plane_beats: BeatIndexW'(out_q[0].beats)
          }
      };

  ks_enc_out #(
      .WIDTH(1)
  ) u_out (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .job_valid_i (out_count_q != '0),
      .job_ready_o (out_job_ready),
      .job_i       (out_job),
      .complete_i  (complete_q),
      .info_i      (info_q),
      .rd_valid_o  (rd_valid),
      .rd_slot_o   (rd_slot),
      .rd_beat_o   (rd_beat),
      .rd_data_i   (rd_data_i),
      .release_o   (release_slot),
      .preq_valid_o(preq_valid),
      .preq_ready_i(preq_ready_i),
      .preq_o      (preq),
      .pd_tvalid_o (pd_tvalid),
      .pd_tready_i (pd_tready_i),
      .pd_tdata_o  (pd_tdata),
      .pd_tlast_o  (pd_tlast),
      .fin_valid_o (fin_valid),
      .fin_ready_i (fin_ready),
      .fin_o       (fin)
  );

  ks_enc_cpl #(
      .CPL_DEPTH(MAX_JOBS)
  ) u_cpl (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .order_valid_i(order_count_q != '0),
      .order_ready_o(order_ready),
      .order_i      (order),
      .fin_valid_i  (fin_valid),
      .fin_ready_o  (fin_ready),
      .fin_i        (fin),
      .pcpl_valid_o (pcpl_valid),
      .pcpl_ready_i (pcpl_ready_i),
      .pcpl_o       (pcpl),
      .rel_valid_o  (rel_valid),
      .rel_ready_i  (rel_ready_i),
      .rel_profile_o(rel_profile),
      .err_valid_o  (err_valid),
      .err_o        (err)
  );

  // Follow the completions and the planes on the ports
  job_t [MAX_JOBS-1:0] cpl_q, plane_q;
  logic [CountW-1:0] cpl_count_q, plane_count_q;
  logic [1:0] plane_beat_q;
  logic pd_fire;
  logic plane_end;

  assign pd_fire   = pd_tvalid && pd_tready_i;
  assign plane_end = pd_fire && pd_tlast;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cpl_q <= '0;
      cpl_count_q <= '0;
      plane_q <= '0;
      plane_count_q <= '0;
      plane_beat_q <= '0;
    end else begin
      if (cpl_fire) begin
        for (int unsigned i = 0; i + 1 < MAX_JOBS; i++) begin
          cpl_q[i] <= cpl_q[i+1];
        end
      end
      if (create) begin
        cpl_q[32'(cpl_count_q)-32'(cpl_fire)] <= new_job;
      end
      cpl_count_q <= cpl_count_q + CountW'(create) - CountW'(cpl_fire);

      if (plane_end) begin
        for (int unsigned i = 0; i + 1 < MAX_JOBS; i++) begin
          plane_q[i] <= plane_q[i+1];
        end
      end
      if (preq_fire) begin
        plane_q[32'(plane_count_q)-32'(plane_end)] <= send_q[0];
      end
      plane_count_q <= plane_count_q + CountW'(preq_fire) - CountW'(plane_end);
      if (pd_fire) begin
        plane_beat_q <= pd_tlast ? '0 : plane_beat_q + 1'b1;
      end
    end
  end

  // Check that completions leave in job order with the status of each job
  cpl_expected_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (!pcpl_valid || cpl_count_q != '0));
  cpl_tag_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (!pcpl_valid ||
      pcpl.tag[JobSeqW-1:0] == cpl_q[0].seq));
  cpl_status_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (!pcpl_valid ||
      pcpl.status == (cpl_q[0].desc_error ? ProgDescError : cpl_q[0].failed ? ProgReadError :
      ProgOk)));

  // Check that requests leave in order and never for a failed read, and
  // that each plane comes after its request, with its own length
  request_expected_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (!preq_valid || send_count_q != '0));
  request_tag_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (!preq_valid ||
      preq.tag[JobSeqW-1:0] == send_q[0].seq));
  plane_after_request_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (!pd_fire || plane_count_q != '0));
  plane_length_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (!pd_fire ||
      pd_tlast == (plane_beat_q + 1'b1 == plane_q[0].beats)));

  // Check that only a complete slot is read or released
  read_complete_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (!rd_valid || complete_q[rd_slot]));
  release_complete_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) ((release_slot & ~complete_q) == '0));

  // Invariants that close the induction. They name the queues inside the
  // output and completion stages, so the scripts read the FIFO arrays as
  // flops.
  localparam int unsigned Jobs = MAX_JOBS;
  localparam int unsigned Flight = 4;

  typedef struct packed {
    slot_idx_t slot;
    logic failed;
    beat_count_t beats;
    job_seq_t seq;
    logic [1:0] rresp;
    logic [CrcW-1:0] crc;
  } task_view_t;

  typedef struct packed {
    logic first;
    logic last;
    slot_idx_t slot;
    job_seq_t seq;
    logic [CrcW-1:0] crc;
    logic data;
  } beat_view_t;

  typedef struct packed {
    slot_idx_t   slot;
    enc_finish_t finish;
  } fin_view_t;

  typedef struct packed {
    job_seq_t  seq;
    prog_cpl_t cpl;
  } cpl_view_t;

  // Name the entries of each queue, oldest first
  task_view_t [1:0] task_entry;
  beat_view_t [2:0] beat_entry;
  fin_view_t [1:0] fin_entry;
  cpl_view_t [Jobs-1:0] cpl_entry;
  logic [1:0] task_count, fin_count, cpl_count, rel_count, beat_count;

  assign task_entry[0] = u_out.u_task.head_q;
  assign task_entry[1] = u_out.u_task.g_flops.ring_q[0];
  assign beat_entry[0] = u_out.u_plane.head_q;
  assign beat_entry[1] = u_out.u_plane.g_flops.ring_q[u_out.u_plane.g_flops.read_ptr_q];
  assign beat_entry[2] = u_out.u_plane.g_flops.ring_q[!u_out.u_plane.g_flops.read_ptr_q];
  assign fin_entry[0] = u_out.u_finish.head_q;
  assign fin_entry[1] = u_out.u_finish.g_flops.ring_q[0];
  assign task_count = u_out.u_task.count_q;
  assign beat_count = u_out.u_plane.count_q;
  assign fin_count = u_out.u_finish.count_q;
  assign cpl_count = u_cpl.u_cpl.count_q;
  assign rel_count = u_cpl.u_release.count_q;

  // Check the control of every FIFO: the fill, the ring and the ready.
  // The ready is low with room only in the first cycle after reset.
  logic idle;
  logic fifo_ok;

  assign idle = open_q == '0;
  assign fifo_ok =
      task_count == 2'(u_out.u_task.g_flops.ring_count_q) + 2'(u_out.u_task.head_valid_q) &&
      (u_out.u_task.g_flops.ring_count_q == '0 || u_out.u_task.head_valid_q) &&
      u_out.u_task.g_flops.read_ptr_q == '0 && u_out.u_task.g_flops.write_ptr_q == '0 &&
      (u_out.u_task.in_ready_q == (task_count != 2'd2) || idle && task_count == '0) &&
      beat_count == u_out.u_plane.g_flops.ring_count_q + 2'(u_out.u_plane.head_valid_q) &&
      u_out.u_plane.g_flops.ring_count_q <= 2'd2 &&
      (u_out.u_plane.g_flops.ring_count_q == '0 || u_out.u_plane.head_valid_q) &&
      u_out.u_plane.g_flops.write_ptr_q ==
      (u_out.u_plane.g_flops.read_ptr_q ^ u_out.u_plane.g_flops.ring_count_q[0]) &&
      (u_out.u_plane.in_ready_q == (beat_count != 2'd3) || idle && beat_count == '0) &&
      fin_count == 2'(u_out.u_finish.g_flops.ring_count_q) + 2'(u_out.u_finish.head_valid_q) &&
      (u_out.u_finish.g_flops.ring_count_q == '0 || u_out.u_finish.head_valid_q) &&
      u_out.u_finish.g_flops.read_ptr_q == '0 && u_out.u_finish.g_flops.write_ptr_q == '0 &&
      (u_out.u_finish.in_ready_q == (fin_count != 2'd2) || idle && fin_count == '0) &&
      rel_count == 2'(u_cpl.u_release.g_flops.ring_count_q) +
      2'(u_cpl.u_release.head_valid_q) &&
      (u_cpl.u_release.g_flops.ring_count_q == '0 || u_cpl.u_release.head_valid_q) &&
      u_cpl.u_release.g_flops.read_ptr_q == '0 && u_cpl.u_release.g_flops.write_ptr_q == '0 &&
      (u_cpl.u_release.in_ready_q == (rel_count != 2'd2) || idle && rel_count == '0) &&
      task_count <= 2'd2 && fin_count <= 2'd2 && rel_count <= 2'd2;

  fifo_control_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (fifo_ok));

  // Name the completion queue, whose depth follows the open jobs
  logic cpl_fifo_ok;

  assign cpl_entry[0] = u_cpl.u_cpl.head_q;

  if (Jobs == 2) begin : g_cpl2
    assign cpl_entry[1] = u_cpl.u_cpl.g_flops.ring_q[0];
    assign cpl_fifo_ok =
        u_cpl.u_cpl.g_flops.read_ptr_q == '0 && u_cpl.u_cpl.g_flops.write_ptr_q == '0;
  end else if (Jobs == 3) begin : g_cpl3
    assign cpl_entry[1] = u_cpl.u_cpl.g_flops.ring_q[u_cpl.u_cpl.g_flops.read_ptr_q];
    assign cpl_entry[2] = u_cpl.u_cpl.g_flops.ring_q[!u_cpl.u_cpl.g_flops.read_ptr_q];
    assign cpl_fifo_ok = u_cpl.u_cpl.g_flops.ring_count_q <= 2'd2 &&
        u_cpl.u_cpl.g_flops.write_ptr_q ==
        (u_cpl.u_cpl.g_flops.read_ptr_q ^ u_cpl.u_cpl.g_flops.ring_count_q[0]);
  end else begin : g_jobs_check
    $fatal(1, "the invariants name the queues of two or three open jobs only");
  end

  cpl_fifo_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (cpl_fifo_ok &&
      32'(cpl_count) == 32'(u_cpl.u_cpl.g_flops.ring_count_q) + 32'(u_cpl.u_cpl.head_valid_q) &&
      (u_cpl.u_cpl.g_flops.ring_count_q == '0 || u_cpl.u_cpl.head_valid_q) &&
      32'(cpl_count) <= Jobs &&
      (u_cpl.u_cpl.in_ready_q == (32'(cpl_count) != Jobs) || idle && cpl_count == '0)));

  // Place every open job, oldest first, on the model's queues
  job_t [Jobs-1:0] job;
  logic [Jobs-1:0] live, passes, sends, in_order, in_out, in_fill, in_send, in_plane;
  logic [Jobs-1:0] filled, dispatched, released, holds, in_task, in_fin, pending;
  slot_idx_t [Jobs-1:0] slot_of;
  int unsigned pass_after[Jobs];
  int unsigned send_after[Jobs];
  int unsigned disp_after[Jobs];
  int unsigned ordered_before[Jobs];
  int unsigned task_index[Jobs];
  int unsigned read_beats[Jobs];
  int unsigned passes_total;
  int unsigned sends_total;

  assign job = cpl_q;

  always_comb begin
    passes_total = 0;
    sends_total  = 0;
    for (int unsigned k = 0; k < Jobs; k++) begin
      live[k] = k < 32'(open_q);
      passes[k] = live[k] && !job[k].desc_error;
      sends[k] = passes[k] && !job[k].failed;
      in_order[k] = live[k] && k + 32'(order_count_q) >= 32'(open_q);
      passes_total += 32'(passes[k]);
      sends_total += 32'(sends[k]);
    end

    for (int unsigned k = 0; k < Jobs; k++) begin
      pass_after[k] = 0;
      send_after[k] = 0;
      for (int unsigned j = k + 1; j < Jobs; j++) begin
        pass_after[k] += 32'(passes[j]);
        send_after[k] += 32'(sends[j]);
      end
      in_out[k] = passes[k] && pass_after[k] < 32'(out_count_q);
      in_fill[k] = passes[k] && pass_after[k] < 32'(fill_count_q);
      in_send[k] = sends[k] && send_after[k] < 32'(send_count_q);
      in_plane[k] = sends[k] && send_after[k] >= 32'(send_count_q) &&
          send_after[k] < 32'(send_count_q) + 32'(plane_count_q);
      filled[k] = passes[k] && !in_fill[k];
      dispatched[k] = passes[k] && !in_out[k];
      released[k] = dispatched[k] && (job[k].failed ? !in_order[k] : !in_send[k] && !in_plane[k]);
      holds[k] = filled[k] && !released[k];
      slot_of[k] = fill_slot_q - slot_idx_t'(pass_after[k] + 1 - 32'(fill_count_q));
    end

    for (int unsigned k = 0; k < Jobs; k++) begin
      disp_after[k] = 0;
      ordered_before[k] = 0;
      for (int unsigned j = k + 1; j < Jobs; j++) begin
        disp_after[k] += 32'(dispatched[j]);
      end
      for (int unsigned j = 0; j < k; j++) begin
        ordered_before[k] += 32'(in_order[j] && dispatched[j]);
      end
      in_task[k] = dispatched[k] && disp_after[k] < 32'(task_count);
      task_index[k] = 32'(task_count) - 1 - disp_after[k];
      in_fin[k] = in_order[k] && dispatched[k] && ordered_before[k] < 32'(fin_count);
      pending[k] = in_order[k] && dispatched[k] && !in_task[k] && !in_fin[k];
      if (pending[k]) begin
        read_beats[k] = 32'(job[k].beats);
      end else if (in_task[k] && task_index[k] == 0) begin
        read_beats[k] = 32'(u_out.beat_q);
      end else begin
        read_beats[k] = 0;
      end
    end
  end

  // Check that the model's queues hold the open jobs in their stages
  logic model_ok;

  always_comb begin
    model_ok = open_q == cpl_count_q && 32'(open_q) <= Jobs &&
        order_count_q <= open_q && 32'(out_count_q) <= passes_total &&
        fill_count_q <= out_count_q &&
        32'(send_count_q) + 32'(plane_count_q) <= sends_total &&
        (plane_count_q != '0 ? plane_beat_q < plane_q[0].beats : plane_beat_q == '0);
    for (int unsigned k = 0; k < Jobs; k++) begin
      if (live[k]) begin
        model_ok &= job[k].seq == seq_q - job_seq_t'(open_q) + job_seq_t'(k);
        model_ok &= job[k].beats != '0 && job[k].beats <= 2'd2;
      end
      if (in_order[k]) begin
        model_ok &= order_q[k+32'(order_count_q)-32'(open_q)] == job[k];
      end
      if (in_out[k]) begin
        model_ok &= out_q[32'(out_count_q)-1-pass_after[k]] == job[k] && in_order[k];
      end
      if (in_fill[k]) begin
        model_ok &= fill_q[32'(fill_count_q)-1-pass_after[k]] == job[k];
      end
      if (in_send[k]) begin
        model_ok &= send_q[32'(send_count_q)-1-send_after[k]] == job[k];
      end
      if (in_plane[k]) begin
        model_ok &= plane_q[32'(send_count_q)+32'(plane_count_q)-1-send_after[k]] == job[k] &&
            dispatched[k] && in_order[k];
      end
      if (sends[k] && in_out[k]) begin
        model_ok &= in_send[k];
      end
    end
  end

  model_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (model_ok));

  // Check the slots against the jobs that hold them: filled in job order,
  // complete in fill order, and marked sent once dispatched
  logic slot_ok;
  logic waiting;
  slot_idx_t first_waiting;

  always_comb begin
    slot_ok = u_out.disp_slot_q == fill_slot_q - slot_idx_t'(out_count_q - fill_count_q);
    waiting = 1'b0;
    first_waiting = fill_slot_q;
    for (int unsigned s = 0; s < EncSlots; s++) begin
      logic held;
      held = 1'b0;
      for (int unsigned k = 0; k < Jobs; k++) begin
        if (holds[k] && slot_of[k] == slot_idx_t'(s)) begin
          held = 1'b1;
          slot_ok &= info_q[s].seq == job[k].seq && info_q[s].failed == job[k].failed &&
              info_q[s].beats == BeatIndexW'(job[k].beats);
          slot_ok &= u_out.sent_q[s] == dispatched[k];
          if (dispatched[k]) begin
            slot_ok &= complete_q[s];
          end
        end
      end
      slot_ok &= busy_q[s] == held;
      if (!held) begin
        slot_ok &= !complete_q[s] && !u_out.sent_q[s];
      end
    end
    for (int unsigned k = 0; k < Jobs; k++) begin
      if (holds[k] && !complete_q[slot_of[k]] && !waiting) begin
        waiting = 1'b1;
        first_waiting = slot_of[k];
      end
      for (int unsigned j = k + 1; j < Jobs; j++) begin
        if (holds[k] && holds[j] && complete_q[slot_of[j]]) begin
          slot_ok &= complete_q[slot_of[k]];
        end
        if (holds[k] && holds[j]) begin
          slot_ok &= slot_of[k] != slot_of[j];
        end
      end
    end
    slot_ok &= done_slot_q == first_waiting;
  end

  slot_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (slot_ok));

  // Check the output stage: the request, the task queue, the read
  // position, the credits and the finish queue
  logic out_ok;
  int unsigned task_total;
  int unsigned fin_due;
  int unsigned credits_due;
  logic request_due;
  job_seq_t request_seq;

  always_comb begin
    task_total = 0;
    fin_due = 0;
    credits_due = 0;
    request_due = 1'b0;
    request_seq = '0;
    out_ok = 1'b1;
    for (int unsigned k = 0; k < Jobs; k++) begin
      task_total += 32'(in_task[k]);
      fin_due += 32'(in_order[k] && dispatched[k] && !in_task[k]);
      credits_due += 32'(in_plane[k] && read_beats[k] == 0);
      if (dispatched[k] && in_send[k]) begin
        out_ok &= !request_due;
        request_due = 1'b1;
        request_seq = job[k].seq;
        out_ok &= in_task[k] && (task_index[k] != 0 || u_out.beat_q == '0);
      end
      if (in_task[k]) begin
        out_ok &= task_entry[task_index[k]].seq == job[k].seq &&
            task_entry[task_index[k]].failed == job[k].failed &&
            task_entry[task_index[k]].beats == BeatIndexW'(job[k].beats) &&
            task_entry[task_index[k]].slot == slot_of[k] && in_order[k];
        if (task_index[k] == 0 && !job[k].failed) begin
          out_ok &= u_out.beat_q < BeatIndexW'(job[k].beats);
        end
      end
      if (in_fin[k]) begin
        out_ok &= fin_entry[ordered_before[k]].finish.seq == job[k].seq &&
            fin_entry[ordered_before[k]].finish.status ==
            (job[k].failed ? ProgReadError : ProgOk) &&
            fin_entry[ordered_before[k]].slot == slot_of[k];
      end
      if (in_fin[k]) begin
        out_ok &= !in_plane[k] && !in_send[k] && !in_task[k];
      end
      if (pending[k]) begin
        out_ok &= !job[k].failed && in_plane[k];
      end
      if (in_plane[k] && !pending[k]) begin
        out_ok &= in_task[k];
      end
      if (in_task[k] && !job[k].failed) begin
        out_ok &= in_send[k] || in_plane[k];
      end
    end
    out_ok &= task_total == 32'(task_count);
    out_ok &= u_out.preq_valid_q == request_due;
    if (request_due) begin
      out_ok &= u_out.preq_q.tag[JobSeqW-1:0] == request_seq;
    end
    out_ok &= 32'(u_out.fin_used_q) == fin_due && 32'(fin_count) <= fin_due && fin_due <= 2;
    out_ok &= 32'(u_out.req_credit_q) == credits_due;
    if (task_count == '0 || task_entry[0].failed) begin
      out_ok &= u_out.beat_q == '0;
    end
  end

  out_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (out_ok));

  // Check every beat between the slot read and the plane port: the beats
  // read and not yet sent of the planes in flight, in order
  logic beat_ok;
  logic [Flight-1:0] expect_valid, expect_first, expect_last;
  job_seq_t [Flight-1:0] expect_seq;
  slot_idx_t [Flight-1:0] expect_slot;
  beat_view_t [Flight-1:0] flight_entry;
  int position;

  always_comb begin
    expect_valid = '0;
    expect_first = '0;
    expect_last = '0;
    expect_seq = '0;
    expect_slot = '0;
    position = -int'(plane_beat_q);
    for (int unsigned k = 0; k < Jobs; k++) begin
      if (in_plane[k]) begin
        for (int b = 0; b < 4; b++) begin
          if (b < int'(read_beats[k]) && position + b >= 0 && position + b < Flight) begin
            expect_valid[position+b] = 1'b1;
            expect_first[position+b] = b == 0;
            expect_last[position+b]  = b + 1 == int'(job[k].beats);
            expect_seq[position+b]   = job[k].seq;
            expect_slot[position+b]  = slot_of[k];
          end
        end
        position += int'(read_beats[k]);
      end
    end

    for (int unsigned e = 0; e < Flight; e++) begin
      flight_entry[e] = e < 3 ? beat_entry[e] : '0;
      if (e == 32'(beat_count)) begin
        flight_entry[e] = {u_out.read_meta_q, 1'b0};
      end
    end

    beat_ok = position == int'(beat_count) + int'(u_out.read_q) &&
        32'(beat_count) + 32'(u_out.read_q) <= 3 && (!u_out.read_q || u_out.u_plane.in_ready_q);
    for (int unsigned e = 0; e < Flight; e++) begin
      if (e < 32'(beat_count) + 32'(u_out.read_q)) begin
        beat_ok &= expect_valid[e] && flight_entry[e].first == expect_first[e] &&
            flight_entry[e].last == expect_last[e] && flight_entry[e].seq == expect_seq[e] &&
            flight_entry[e].slot == expect_slot[e];
      end
    end
  end

  beat_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (beat_ok));

  // Check the completion stage: the queued completions are the oldest
  // jobs, and its sequence counters follow the model
  logic cpl_ok;

  always_comb begin
    cpl_ok = 32'(cpl_count) + 32'(order_count_q) == 32'(open_q) &&
        u_cpl.next_seq_q == seq_q - job_seq_t'(open_q) &&
        u_cpl.queued_seq_q == seq_q - job_seq_t'(order_count_q);
    for (int unsigned k = 0; k < Jobs; k++) begin
      if (live[k] && !in_order[k]) begin
        cpl_ok &= cpl_entry[k].seq == job[k].seq &&
            cpl_entry[k].cpl.tag[JobSeqW-1:0] == job[k].seq &&
            cpl_entry[k].cpl.status ==
            (job[k].desc_error ? ProgDescError : job[k].failed ? ProgReadError : ProgOk);
      end
    end
  end

  cpl_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (cpl_ok));


  logic unused;
  assign unused = ^{pd_tdata, rd_beat, rel_valid, rel_profile, err_valid, err, fin};

endmodule
