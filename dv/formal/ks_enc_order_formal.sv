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

  logic unused;
  assign unused = ^{pd_tdata, rd_beat, rel_valid, rel_profile, err_valid, err, fin};

endmodule
