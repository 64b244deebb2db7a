// Program descriptor intake

`include "ks_assert.svh"

module ks_enc_intake
  import ks_pkg::*;
  import ks_enc_pkg::*;
#(
    parameter int unsigned MAX_Z = 256,
    parameter int unsigned NUM_DIES = 128
) (
    input logic clk_i,
    input logic rst_ni,
    input logic enable_i,

    input  logic       pdesc_valid_i,
    output logic       pdesc_ready_o,
    input  prog_desc_t pdesc_i,

    output logic             acq_valid_o,
    input  logic             acq_ready_i,
    output profile_t         acq_profile_o,
    input  logic             acq_rsp_valid_i,
    input  enc_acquire_rsp_t acq_rsp_i,

    output logic     core_valid_o,
    input  logic     core_ready_i,
    output enc_job_t core_job_o,

    output logic       fetch_valid_o,
    input  logic       fetch_ready_i,
    output enc_fetch_t fetch_job_o,

    output logic         crc_valid_o,
    input  logic         crc_ready_i,
    output enc_crc_job_t crc_job_o,

    output logic         out_valid_o,
    input  logic         out_ready_i,
    output enc_out_job_t out_job_o,

    output logic       order_valid_o,
    input  logic       order_ready_i,
    output enc_order_t order_o,

    input logic cpl_done_i
);

  // Descriptors between acceptance and decision
  localparam int unsigned InFlight = EncInFlight;
  localparam int unsigned InFlightW = $clog2(InFlight + 1);
  localparam int unsigned JobQueue = 4;
  localparam int unsigned JobQueueW = $clog2(JobQueue + 1);
  localparam int unsigned OrderW = $clog2(EncJobs + 1);
  localparam int unsigned CrcBytes = CrcW / 8;

  typedef struct packed {
    prog_desc_t  desc;
    desc_cause_e cause;
  } pending_t;

  // Answer with the beat counts of its geometry
  typedef struct packed {
    enc_acquire_rsp_t rsp;
    beat_count_t data_beats;
    logic [ByteOffW-1:0] tail_bytes;
    logic made;
    logic partial;
    beat_count_t plane_beats;
  } answer_t;

  logic ready_q;
  logic fire;
  logic [InFlightW-1:0] in_flight_d, in_flight_q;
  desc_cause_e static_cause;
  pending_t pending_in;
  pending_t pending_head;
  logic pending_valid;
  logic pending_in_ready;
  logic [InFlightW-1:0] pending_count;
  logic acq_push;
  logic acq_in_ready;
  logic [InFlightW-1:0] acquire_count;

  logic rsp_valid_q;
  enc_acquire_rsp_t rsp_q;
  logic [BlockColW-1:0] kb_q;
  logic geom_valid_q;
  enc_acquire_rsp_t geom_rsp_q;
  logic [CwBitsW-1:0] k_bits_q;
  logic [CwBitsW-1:0] n_bits_q;
  logic [PayloadBytesW-1:0] data_bytes;
  answer_t answer_in;
  answer_t answer_head;
  logic answer_valid;
  logic answer_in_ready;
  logic [InFlightW-1:0] answer_count;

  logic needs_answer;
  desc_cause_e cause;
  logic accept;
  logic decide;
  logic queues_ready;
  job_seq_t seq_q;

  enc_order_t order_in;
  enc_job_t core_in;
  enc_fetch_t fetch_in;
  enc_crc_job_t crc_in;
  enc_out_job_t out_in;
  logic core_in_ready;
  logic fetch_in_ready;
  logic crc_in_ready;
  logic out_in_ready;
  logic order_in_ready;
  logic [JobQueueW-1:0] core_count;
  logic [JobQueueW-1:0] fetch_count;
  logic [JobQueueW-1:0] crc_count;
  logic [OrderW-1:0] out_count;
  logic [OrderW-1:0] order_count;
  logic [OrderW-1:0] open_d, open_q;
  logic open_room_q;

  // Check the die, then the alignment
  always_comb begin
    static_cause = DescOk;
    if (32'(pdesc_i.die) >= NUM_DIES) begin
      static_cause = DescBadDie;
    end else if (pdesc_i.src[ByteOffW-1:0] != '0) begin
      static_cause = DescBadAlign;
    end
  end

  // Accept while a place is kept for every descriptor in flight
  assign fire = pdesc_valid_i && ready_q;
  assign in_flight_d = in_flight_q + InFlightW'(fire) - InFlightW'(decide);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ready_q <= 1'b0;
      in_flight_q <= '0;
    end else begin
      ready_q <= enable_i && in_flight_d < InFlightW'(InFlight);
      in_flight_q <= in_flight_d;
    end
  end

  assign pdesc_ready_o = ready_q;
  assign pending_in = '{desc: pdesc_i, cause: static_cause};
  assign acq_push = fire && static_cause == DescOk;

  ks_fifo #(
      .WIDTH($bits(pending_t)),
      .DEPTH(InFlight)
  ) u_pending (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (fire),
      .in_ready_o (pending_in_ready),
      .in_data_i  (pending_in),
      .out_valid_o(pending_valid),
      .out_ready_i(decide),
      .out_data_o (pending_head),
      .count_o    (pending_count)
  );

  // Acquire only descriptors that pass the static checks
  ks_fifo #(
      .WIDTH(ProfileW),
      .DEPTH(InFlight)
  ) u_acquire (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (acq_push),
      .in_ready_o (acq_in_ready),
      .in_data_i  (pdesc_i.profile),
      .out_valid_o(acq_valid_o),
      .out_ready_i(acq_ready_i),
      .out_data_o (acq_profile_o),
      .count_o    (acquire_count)
  );

  // Size the payload and plane of each answer, the multiplies in a stage of
  // their own
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rsp_valid_q  <= 1'b0;
      geom_valid_q <= 1'b0;
    end else begin
      rsp_valid_q  <= acq_rsp_valid_i;
      geom_valid_q <= rsp_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (acq_rsp_valid_i) begin
      rsp_q <= acq_rsp_i;
      kb_q  <= acq_rsp_i.geom.nb - BlockColW'(acq_rsp_i.geom.mb);
    end
    if (rsp_valid_q) begin
      geom_rsp_q <= rsp_q;
      k_bits_q   <= CwBitsW'(kb_q * rsp_q.geom.z);
      n_bits_q   <= CwBitsW'(rsp_q.geom.nb * rsp_q.geom.z);
    end
  end

  // Count the beats: the data part is K / 8 - 4 bytes, read in whole beats,
  // and the payload gains a beat when its CRC does not fit behind the data
  assign data_bytes = PayloadBytesW'(k_bits_q >> 3) - PayloadBytesW'(CrcBytes);

  always_comb begin
    answer_in = '{
        rsp: geom_rsp_q,
        data_beats: BeatIndexW'((data_bytes + PayloadBytesW'(BeatBytes - 1)) >> ByteOffW),
        tail_bytes: data_bytes[ByteOffW-1:0],
        made:
        data_bytes[ByteOffW-1:0]
        == '0 || 32'(
        data_bytes[ByteOffW-1:0]
        ) >
        BeatBytes
        -
        CrcBytes,
        partial: k_bits_q[$clog2(BeatW)-1:0] != '0,
        plane_beats: BeatIndexW'((n_bits_q + CwBitsW'(BeatW - 1)) >> $clog2(BeatW))
    };
  end

  ks_fifo #(
      .WIDTH($bits(answer_t)),
      .DEPTH(InFlight)
  ) u_answer (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (geom_valid_q),
      .in_ready_o (answer_in_ready),
      .in_data_i  (answer_in),
      .out_valid_o(answer_valid),
      .out_ready_i(decide && needs_answer),
      .out_data_o (answer_head),
      .count_o    (answer_count)
  );

  // Decide the oldest descriptor, waiting for its answer when it acquired
  assign needs_answer = pending_head.cause == DescOk;

  // Name a failed answer by the profile's valid bit
  always_comb begin
    cause = pending_head.cause;
    if (needs_answer && !answer_head.rsp.ok) begin
      cause = answer_head.rsp.valid ? DescNotEncodable : DescBadProfile;
    end
  end

  assign accept = cause == DescOk;
  assign queues_ready = core_in_ready && fetch_in_ready && crc_in_ready && out_in_ready;

  always_comb begin
    decide = 1'b0;
    if (pending_valid && (!needs_answer || answer_valid) && order_in_ready && open_room_q) begin
      decide = !accept || queues_ready;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      seq_q <= '0;
    end else if (decide) begin
      seq_q <= seq_q + 1'b1;
    end
  end

  // Count each job from its decision until its completion leaves the port,
  // so that the completion queue has a place for every open job
  assign open_d = open_q + OrderW'(decide) - OrderW'(cpl_done_i);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      open_q <= '0;
      open_room_q <= 1'b0;
    end else begin
      open_q <= open_d;
      open_room_q <= open_d < OrderW'(EncJobs);
    end
  end

  // Queue every job for completion, and a job that passes for the rest
  assign order_in = '{
          seq: seq_q,
          tag: pending_head.desc.tag,
          profile: pending_head.desc.profile,
          cause: cause
      };
  assign core_in = '{
          profile: pending_head.desc.profile,
          gen: answer_head.rsp.gen,
          geom: answer_head.rsp.geom,
          parity: answer_head.rsp.parity
      };
  assign fetch_in = '{
          src: pending_head.desc.src[AddrW-1:ByteOffW],
          beats: answer_head.data_beats
      };
  assign crc_in = '{
          seq: seq_q,
          data_beats: answer_head.data_beats,
          tail_bytes: answer_head.tail_bytes,
          made: answer_head.made,
          partial: answer_head.partial
      };
  assign out_in = '{
          seq: seq_q,
          req: '{
              tag: pending_head.desc.tag,
              die: pending_head.desc.die,
              row: pending_head.desc.row,
              cw_index: pending_head.desc.cw_index,
              page_type: pending_head.desc.page_type,
              plane_beats: answer_head.plane_beats
          }
      };

  ks_fifo #(
      .WIDTH($bits(enc_order_t)),
      .DEPTH(EncJobs)
  ) u_order (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (decide),
      .in_ready_o (order_in_ready),
      .in_data_i  (order_in),
      .out_valid_o(order_valid_o),
      .out_ready_i(order_ready_i),
      .out_data_o (order_o),
      .count_o    (order_count)
  );

  ks_fifo #(
      .WIDTH($bits(enc_job_t)),
      .DEPTH(JobQueue)
  ) u_core (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (decide && accept),
      .in_ready_o (core_in_ready),
      .in_data_i  (core_in),
      .out_valid_o(core_valid_o),
      .out_ready_i(core_ready_i),
      .out_data_o (core_job_o),
      .count_o    (core_count)
  );

  ks_fifo #(
      .WIDTH($bits(enc_fetch_t)),
      .DEPTH(JobQueue)
  ) u_fetch (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (decide && accept),
      .in_ready_o (fetch_in_ready),
      .in_data_i  (fetch_in),
      .out_valid_o(fetch_valid_o),
      .out_ready_i(fetch_ready_i),
      .out_data_o (fetch_job_o),
      .count_o    (fetch_count)
  );

  ks_fifo #(
      .WIDTH($bits(enc_crc_job_t)),
      .DEPTH(JobQueue)
  ) u_crc (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (decide && accept),
      .in_ready_o (crc_in_ready),
      .in_data_i  (crc_in),
      .out_valid_o(crc_valid_o),
      .out_ready_i(crc_ready_i),
      .out_data_o (crc_job_o),
      .count_o    (crc_count)
  );

  ks_fifo #(
      .WIDTH($bits(enc_out_job_t)),
      .DEPTH(EncJobs)
  ) u_out (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (decide && accept),
      .in_ready_o (out_in_ready),
      .in_data_i  (out_in),
      .out_valid_o(out_valid_o),
      .out_ready_i(out_ready_i),
      .out_data_o (out_job_o),
      .count_o    (out_count)
  );

  // Check parameters
  `KS_ASSERT_INIT(g_dies_check, NUM_DIES >= 1 && NUM_DIES <= MaxDies)
  `KS_ASSERT_INIT(g_z_check, MAX_Z >= 32 && MAX_Z <= MaxZ)

  // Check the handshakes
  `KS_ASSERT(pdesc_stable_a, pdesc_valid_i && !pdesc_ready_o |=> pdesc_valid_i && $stable(pdesc_i))
  `KS_ASSERT(acq_stable_a, acq_valid_o && !acq_ready_i |=> acq_valid_o && $stable(acq_profile_o))
  `KS_ASSERT(core_stable_a, core_valid_o && !core_ready_i |=> core_valid_o && $stable(core_job_o))
  `KS_ASSERT(fetch_stable_a, fetch_valid_o && !fetch_ready_i |=> fetch_valid_o && $stable
                             (fetch_job_o))
  `KS_ASSERT(crc_stable_a, crc_valid_o && !crc_ready_i |=> crc_valid_o && $stable(crc_job_o))
  `KS_ASSERT(out_stable_a, out_valid_o && !out_ready_i |=> out_valid_o && $stable(out_job_o))
  `KS_ASSERT(order_stable_a, order_valid_o && !order_ready_i |=> order_valid_o && $stable(order_o))
  `KS_ASSERT_KNOWN(pdesc_ready_known_a, pdesc_ready_o)
  `KS_ASSERT_KNOWN(acq_valid_known_a, acq_valid_o)
  `KS_ASSERT_KNOWN(order_valid_known_a, order_valid_o)

  // Check the queues
  `KS_ASSERT(pending_room_a, fire |-> pending_in_ready)
  `KS_ASSERT(acquire_room_a, acq_push |-> acq_in_ready)
  `KS_ASSERT(answer_room_a, geom_valid_q |-> answer_in_ready)
  `KS_ASSERT(order_room_a, decide |-> order_in_ready)
  `KS_ASSERT(job_room_a, decide && accept |-> queues_ready)
  `KS_ASSERT(answer_for_head_a, decide && needs_answer |-> answer_valid)
  `KS_ASSERT(flight_bound_a, 32'(in_flight_q) <= InFlight)
  `KS_ASSERT(flight_matches_a, pending_count == in_flight_q)
  `KS_ASSERT(
      answers_expected_a,
      32'(acquire_count) + 32'(answer_count) + 32'(rsp_valid_q) + 32'(geom_valid_q) <= 32'(in_flight_q))

  // Check that an accepted job is one the encoder can take
  `KS_ASSERT(accept_encodable_a, decide && accept |-> answer_head.rsp.encodable)
  `KS_ASSERT(
      accept_geometry_a,
      decide && accept |-> answer_head.rsp.geom.mb >= 4'd3 && 32'(answer_head.rsp.geom.z) <= MAX_Z && answer_head.rsp.geom.z >= ZW'(32))
  `KS_ASSERT(
      accept_parity_row_a,
      decide && accept |-> answer_head.rsp.parity.row_r != '0 && answer_head.rsp.parity.row_r < answer_head.rsp.geom.mb - 1'b1)
  `KS_ASSERT(order_bound_a, 32'(order_count) <= EncJobs)
  `KS_ASSERT(open_bound_a, 32'(open_q) <= EncJobs)
  `KS_ASSERT(open_covers_order_a, order_count <= open_q)
  `KS_ASSERT(done_when_open_a, cpl_done_i |-> open_q != '0)

  // Cover a descriptor of every cause
  `KS_COVER(cause_die_c, decide && cause == DescBadDie)
  `KS_COVER(cause_align_c, decide && cause == DescBadAlign)
  `KS_COVER(cause_profile_c, decide && cause == DescBadProfile)
  `KS_COVER(cause_encodable_c, decide && cause == DescNotEncodable)
  `KS_COVER(empty_data_c, decide && accept && answer_head.data_beats == '0)
  `KS_COVER(jobs_full_c, pending_valid && !open_room_q)

  logic unused_counts;
  assign unused_counts = ^{core_count, fetch_count, crc_count, out_count};

endmodule
