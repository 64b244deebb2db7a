// Program request and plane output

`include "ks_assert.svh"

module ks_enc_out
  import ks_pkg::*;
  import ks_enc_pkg::*;
#(
    parameter int unsigned WIDTH = BeatW
) (
    input logic clk_i,
    input logic rst_ni,

    input  logic         job_valid_i,
    output logic         job_ready_o,
    input  enc_out_job_t job_i,

    input logic           [EncSlots-1:0] complete_i,
    input enc_slot_info_t [EncSlots-1:0] info_i,

    output logic                    rd_valid_o,
    output slot_idx_t               rd_slot_o,
    output beat_count_t             rd_beat_o,
    input  logic        [WIDTH-1:0] rd_data_i,

    output logic [EncSlots-1:0] release_o,

    output logic      preq_valid_o,
    input  logic      preq_ready_i,
    output prog_req_t preq_o,

    output logic             pd_tvalid_o,
    input  logic             pd_tready_i,
    output logic [WIDTH-1:0] pd_tdata_o,
    output logic             pd_tlast_o,

    output logic        fin_valid_o,
    input  logic        fin_ready_i,
    output enc_finish_t fin_o
);

  // Beats read ahead of the plane output, and finishes waiting for the
  // completion queue
  localparam int unsigned PlaneDepth = 3;
  localparam int unsigned PlaneCountW = $clog2(PlaneDepth + 1);
  localparam int unsigned FinDepth = 2;
  localparam int unsigned FinCountW = $clog2(FinDepth + 1);
  localparam int unsigned TaskCountW = $clog2(EncSlots + 1);

  typedef struct packed {
    slot_idx_t slot;
    logic failed;
    beat_count_t beats;
    job_seq_t seq;
    logic [1:0] rresp;
    logic [CrcW-1:0] crc;
  } task_t;

  typedef struct packed {
    logic first;
    logic last;
    slot_idx_t slot;
    job_seq_t seq;
    logic [CrcW-1:0] crc;
  } beat_meta_t;

  typedef struct packed {
    slot_idx_t   slot;
    enc_finish_t finish;
  } fin_entry_t;

  // Dispatch
  slot_idx_t disp_slot_q;
  logic [EncSlots-1:0] sent_q;
  enc_slot_info_t disp_info;
  logic slot_ready;
  logic preq_free;
  logic dispatch;
  logic preq_valid_q;
  prog_req_t preq_q;
  logic preq_fire;
  task_t task_in;
  logic task_in_ready;
  logic task_valid;
  task_t task_head;
  logic [TaskCountW-1:0] task_count;
  logic task_pop;

  // Plane
  beat_count_t beat_q;
  logic [TaskCountW-1:0] req_credit_q;
  logic last_read;
  logic read;
  logic read_q;
  beat_meta_t read_meta_q;
  logic plane_in_ready;
  logic plane_valid;
  logic [$bits(beat_meta_t)+WIDTH-1:0] plane_head;
  beat_meta_t plane_meta;
  logic [PlaneCountW-1:0] plane_count;
  logic plane_busy;
  logic pd_fire;
  logic plane_done;

  // Finish
  logic [FinCountW-1:0] fin_used_q;
  logic fail_finish;
  logic fin_push;
  fin_entry_t fin_in;
  logic fin_in_ready;
  fin_entry_t fin_head;
  logic [FinCountW-1:0] fin_count;
  logic fin_fire;

  // Take the oldest job once its codeword is complete, in the slot order.
  // A slot stays marked until its release, so a complete codeword already
  // sent is not taken twice.
  assign disp_info = info_i[disp_slot_q];
  assign slot_ready = complete_i[disp_slot_q] && !sent_q[disp_slot_q];
  assign preq_free = !preq_valid_q || preq_ready_i;
  assign dispatch = job_valid_i && slot_ready && task_in_ready && (disp_info.failed || preq_free);
  assign job_ready_o = dispatch;
  assign preq_fire = preq_valid_q && preq_ready_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      disp_slot_q  <= '0;
      sent_q       <= '0;
      preq_valid_q <= 1'b0;
    end else begin
      sent_q <= sent_q & ~release_o;
      if (dispatch) begin
        disp_slot_q <= disp_slot_q + 1'b1;
        sent_q[disp_slot_q] <= 1'b1;
      end
      if (dispatch && !disp_info.failed) begin
        preq_valid_q <= 1'b1;
      end else if (preq_ready_i) begin
        preq_valid_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (dispatch && !disp_info.failed) begin
      preq_q <= job_i.req;
    end
  end

  assign preq_valid_o = preq_valid_q;
  assign preq_o = preq_q;

  assign task_in = '{
          slot: disp_slot_q,
          failed: disp_info.failed,
          beats: disp_info.beats,
          seq: job_i.seq,
          rresp: disp_info.rresp,
          crc: disp_info.crc
      };

  ks_fifo #(
      .WIDTH($bits(task_t)),
      .DEPTH(EncSlots)
  ) u_task (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (dispatch),
      .in_ready_o (task_in_ready),
      .in_data_i  (task_in),
      .out_valid_o(task_valid),
      .out_ready_i(task_pop),
      .out_data_o (task_head),
      .count_o    (task_count)
  );

  // Read the plane ahead of the output. Its first beat waits for the
  // request to be taken, and its last beat for room to finish the job.
  assign last_read = beat_q == task_head.beats - 1'b1;
  assign read = task_valid && !task_head.failed &&
      32'(plane_count) + 32'(read_q) < PlaneDepth &&
      (beat_q != '0 || req_credit_q != '0) &&
      (!last_read || 32'(fin_used_q) < FinDepth);

  // Finish a failed job once every plane before it has left
  assign plane_busy = plane_count != '0 || read_q;
  assign fail_finish = task_valid && task_head.failed && !plane_busy && 32'(fin_used_q) < FinDepth;
  assign task_pop = read && last_read || fail_finish;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      beat_q <= '0;
      req_credit_q <= '0;
      read_q <= 1'b0;
    end else begin
      read_q <= read;
      if (read) begin
        beat_q <= last_read ? '0 : beat_q + 1'b1;
      end
      req_credit_q <= req_credit_q + TaskCountW'(preq_fire) - TaskCountW'(read && beat_q == '0);
    end
  end

  always_ff @(posedge clk_i) begin
    if (read) begin
      read_meta_q <= '{
          first: beat_q == '0,
          last: last_read,
          slot: task_head.slot,
          seq: task_head.seq,
          crc: task_head.crc
      };
    end
  end

  assign rd_valid_o = read;
  assign rd_slot_o  = task_head.slot;
  assign rd_beat_o  = beat_q;

  ks_fifo #(
      .WIDTH($bits(beat_meta_t) + WIDTH),
      .DEPTH(PlaneDepth)
  ) u_plane (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (read_q),
      .in_ready_o (plane_in_ready),
      .in_data_i  ({read_meta_q, rd_data_i}),
      .out_valid_o(plane_valid),
      .out_ready_i(pd_tready_i),
      .out_data_o (plane_head),
      .count_o    (plane_count)
  );

  assign plane_meta  = plane_head[WIDTH+:$bits(beat_meta_t)];
  assign pd_tvalid_o = plane_valid;
  assign pd_tdata_o  = plane_head[WIDTH-1:0];
  assign pd_tlast_o  = plane_meta.last;
  assign pd_fire     = plane_valid && pd_tready_i;
  assign plane_done  = pd_fire && plane_meta.last;

  // Finish a sent job at its last beat and a failed job in its turn
  assign fin_push    = plane_done || fail_finish;

  always_comb begin
    if (plane_done) begin
      fin_in = '{
          slot: plane_meta.slot,
          finish: '{seq: plane_meta.seq, status: ProgOk, rresp: '0, crc: plane_meta.crc}
      };
    end else begin
      fin_in = '{
          slot: task_head.slot,
          finish: '{seq: task_head.seq, status: ProgReadError, rresp: task_head.rresp, crc: '0}
      };
    end
  end

  ks_fifo #(
      .WIDTH($bits(fin_entry_t)),
      .DEPTH(FinDepth)
  ) u_finish (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (fin_push),
      .in_ready_o (fin_in_ready),
      .in_data_i  (fin_in),
      .out_valid_o(fin_valid_o),
      .out_ready_i(fin_ready_i),
      .out_data_o (fin_head),
      .count_o    (fin_count)
  );

  assign fin_o = fin_head.finish;
  assign fin_fire = fin_valid_o && fin_ready_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fin_used_q <= '0;
    end else begin
      fin_used_q <= fin_used_q + FinCountW'(read && last_read || fail_finish) -
          FinCountW'(fin_fire);
    end
  end

  // Release a sent slot at its last beat, and a failed slot when its
  // completion is queued
  always_comb begin
    release_o = '0;
    if (plane_done) begin
      release_o[plane_meta.slot] = 1'b1;
    end
    if (fin_fire && fin_head.finish.status == ProgReadError) begin
      release_o[fin_head.slot] = 1'b1;
    end
  end

  // Check the queues
  `KS_ASSERT(task_no_overflow_a, dispatch |-> task_in_ready)
  `KS_ASSERT(plane_no_overflow_a, read_q |-> plane_in_ready)
  `KS_ASSERT(fin_no_overflow_a, fin_push |-> fin_in_ready)
  `KS_ASSERT(fin_used_a, fin_count <= fin_used_q && 32'(fin_used_q) <= FinDepth)
  `KS_ASSERT(push_exclusive_a, !(plane_done && fail_finish))
  `KS_ASSERT(task_bound_a, 32'(task_count) <= EncSlots)

  // Check the handshakes
  `KS_ASSERT(job_stable_a, job_valid_i && !job_ready_o |=> job_valid_i && $stable(job_i))
  `KS_ASSERT(preq_stable_a, preq_valid_o && !preq_ready_i |=> preq_valid_o && $stable(preq_o))
  `KS_ASSERT(pd_stable_a, pd_tvalid_o && !pd_tready_i |=> pd_tvalid_o && $stable
                          ({pd_tdata_o, pd_tlast_o}))
  `KS_ASSERT(fin_stable_a, fin_valid_o && !fin_ready_i |=> fin_valid_o && $stable(fin_o))
  `KS_ASSERT_KNOWN(preq_valid_known_a, preq_valid_o)
  `KS_ASSERT_KNOWN(pd_tvalid_known_a, pd_tvalid_o)
  `KS_ASSERT_KNOWN(fin_valid_known_a, fin_valid_o)

  // Check that a job meets its own codeword and that a failed one sends nothing
  `KS_PROVE(dispatch_owner_a, !dispatch || disp_info.seq == job_i.seq)
  `KS_ASSERT(dispatch_length_a,
             dispatch && !disp_info.failed |-> disp_info.beats == job_i.req.plane_beats)
  `KS_PROVE(read_not_failed_a, !read || !info_i[task_head.slot].failed)
  `KS_PROVE(read_sent_slot_a, !read || sent_q[task_head.slot])
  `KS_PROVE(release_sent_a, (release_o & ~sent_q) == '0)
  `KS_PROVE(credit_bound_a, 32'(req_credit_q) <= EncSlots)

`ifndef KS_ASSERT_OFF
  // Follow the requests taken and the planes begun on the port, and the
  // length of each plane against its request
  localparam int unsigned Lengths = 4;

  logic [TaskCountW:0] reqs_ahead_q;
  beat_count_t [Lengths-1:0] length_q;
  logic [$clog2(Lengths+1)-1:0] length_count_q;
  beat_count_t sent_beats_q;
  logic pd_first;

  assign pd_first = pd_fire && plane_meta.first;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      reqs_ahead_q <= '0;
      length_q <= '0;
      length_count_q <= '0;
      sent_beats_q <= '0;
    end else begin
      reqs_ahead_q <= reqs_ahead_q + (TaskCountW + 1)'(preq_fire) - (TaskCountW + 1)'(pd_first);
      if (plane_done) begin
        for (int unsigned i = 0; i + 1 < Lengths; i++) begin
          length_q[i] <= length_q[i+1];
        end
      end
      if (preq_fire) begin
        length_q[32'(length_count_q)-32'(plane_done)] <= preq_o.plane_beats;
      end
      length_count_q <= length_count_q + $bits(
          length_count_q
      )'(preq_fire) - $bits(
          length_count_q
      )'(plane_done);
      if (pd_fire) begin
        sent_beats_q <= plane_meta.last ? '0 : sent_beats_q + 1'b1;
      end
    end
  end

  `KS_ASSERT(request_first_a, pd_first |-> reqs_ahead_q != '0 || preq_fire)
  `KS_ASSERT(plane_length_a, pd_fire |-> plane_meta.last == (sent_beats_q + 1'b1 == length_q[0]))
  `KS_ASSERT(plane_start_a, pd_fire |-> plane_meta.first == (sent_beats_q == '0))
  `KS_ASSERT(plane_expected_a, pd_fire |-> length_count_q != '0)
  `KS_ASSERT(length_bound_a, 32'(length_count_q) <= Lengths)

  // Check that a request leaves only for a whole codeword without a failed read
  slot_idx_t req_slot_q;
  job_seq_t  req_seq_q;

  always_ff @(posedge clk_i) begin
    if (dispatch && !disp_info.failed) begin
      req_slot_q <= disp_slot_q;
      req_seq_q  <= job_i.seq;
    end
  end

  `KS_ASSERT(
      request_complete_a,
      preq_valid_o |-> complete_i[req_slot_q] && info_i[req_slot_q].seq == req_seq_q && !info_i[req_slot_q].failed)

  // Cover a request held by backpressure, a failed job finished behind a
  // plane, and planes back to back
  `KS_COVER(request_held_c, preq_valid_o && !preq_ready_i)
  `KS_COVER(request_during_plane_c, preq_fire && sent_beats_q != '0)
  `KS_COVER(read_error_drop_c, fail_finish)
  `KS_COVER(planes_back_to_back_c, plane_done ##1 pd_first)
`endif

endmodule
