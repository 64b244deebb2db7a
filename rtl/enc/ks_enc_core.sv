// Encoder datapath

`include "ks_assert.svh"

module ks_enc_core
  import ks_pkg::*;
#(
    parameter int unsigned MAX_Z = 256
) (
    input logic clk_i,
    input logic rst_ni,

    input  logic     job_valid_i,
    output logic     job_ready_o,
    input  enc_job_t job_i,

    input  logic      beat_valid_i,
    output logic      beat_ready_o,
    input  enc_beat_t beat_i,

    output logic      parity_valid_o,
    input  logic      parity_ready_i,
    output enc_beat_t parity_o,

    output logic         map_req_valid_o,
    input  logic         map_req_ready_i,
    output profile_t     map_req_profile_o,
    input  logic         map_valid_i,
    output logic         map_ready_o,
    input  colmap_beat_t map_i,

    input logic     inval_valid_i,
    input profile_t inval_profile_i
);

  import ks_enc_core_pkg::*;

  localparam int unsigned MergeDepth = 4;

  // Bound jobs
  logic bound_valid;
  logic bound_ready;
  enc_bound_t bound;

  // Columns and map reads
  logic col_valid;
  logic col_ready;
  enc_col_tag_t col_tag;
  logic [MAX_Z-1:0] col_data;
  logic rd_valid;
  copy_t rd_copy;
  block_col_t rd_col;
  logic rd_last;
  profile_t rd_profile;
  gen_t rd_gen;
  logic rd_allowed;
  colmap_t rd_data;

  // Merge beats
  logic merge_push;
  logic merge_room;
  enc_merge_t merge_in;
  logic merge_valid;
  logic merge_ready;
  enc_merge_t merge_out;

  // Lambdas and parity columns
  logic lam_valid;
  logic lam_ready;
  logic [MaxRows-1:0][MAX_Z-1:0] lam;
  enc_solve_job_t lam_job;
  logic par_valid;
  logic par_ready;
  enc_par_tag_t par_tag;
  logic [MAX_Z-1:0] par_data;

  ks_enc_map u_map (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .job_valid_i      (job_valid_i),
      .job_ready_o      (job_ready_o),
      .job_i            (job_i),
      .bound_valid_o    (bound_valid),
      .bound_ready_i    (bound_ready),
      .bound_o          (bound),
      .map_req_valid_o  (map_req_valid_o),
      .map_req_ready_i  (map_req_ready_i),
      .map_req_profile_o(map_req_profile_o),
      .map_valid_i      (map_valid_i),
      .map_ready_o      (map_ready_o),
      .map_i            (map_i),
      .inval_valid_i    (inval_valid_i),
      .inval_profile_i  (inval_profile_i),
      .rd_valid_i       (rd_valid),
      .rd_copy_i        (rd_copy),
      .rd_col_i         (rd_col),
      .rd_last_i        (rd_last),
      .rd_profile_i     (rd_profile),
      .rd_gen_i         (rd_gen),
      .rd_allowed_o     (rd_allowed),
      .rd_data_o        (rd_data)
  );

  ks_enc_gear #(
      .MAX_Z(MAX_Z)
  ) u_gear (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .job_valid_i (bound_valid),
      .job_ready_o (bound_ready),
      .job_i       (bound),
      .beat_valid_i(beat_valid_i),
      .beat_ready_o(beat_ready_o),
      .beat_i      (beat_i),
      .col_valid_o (col_valid),
      .col_ready_i (col_ready),
      .col_tag_o   (col_tag),
      .col_data_o  (col_data),
      .merge_push_o(merge_push),
      .merge_room_i(merge_room),
      .merge_o     (merge_in)
  );

  ks_fifo #(
      .WIDTH($bits(enc_merge_t)),
      .DEPTH(MergeDepth)
  ) u_merge_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (merge_push),
      .in_ready_o (merge_room),
      .in_data_i  (merge_in),
      .out_valid_o(merge_valid),
      .out_ready_i(merge_ready),
      .out_data_o (merge_out),
      /* verilator lint_off PINCONNECTEMPTY */
      // Fill level not needed
      .count_o    ()
      /* verilator lint_on PINCONNECTEMPTY */
  );

  ks_enc_acc #(
      .MAX_Z(MAX_Z)
  ) u_acc (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .col_valid_i (col_valid),
      .col_ready_o (col_ready),
      .col_tag_i   (col_tag),
      .col_data_i  (col_data),
      .rd_valid_o  (rd_valid),
      .rd_copy_o   (rd_copy),
      .rd_col_o    (rd_col),
      .rd_last_o   (rd_last),
      .rd_profile_o(rd_profile),
      .rd_gen_o    (rd_gen),
      .rd_allowed_i(rd_allowed),
      .rd_data_i   (rd_data),
      .lam_valid_o (lam_valid),
      .lam_ready_i (lam_ready),
      .lam_o       (lam),
      .lam_job_o   (lam_job)
  );

  ks_enc_solve #(
      .MAX_Z(MAX_Z)
  ) u_solve (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .lam_valid_i(lam_valid),
      .lam_ready_o(lam_ready),
      .lam_i      (lam),
      .lam_job_i  (lam_job),
      .par_valid_o(par_valid),
      .par_ready_i(par_ready),
      .par_tag_o  (par_tag),
      .par_data_o (par_data)
  );

  ks_enc_pack #(
      .MAX_Z(MAX_Z)
  ) u_pack (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .par_valid_i  (par_valid),
      .par_ready_o  (par_ready),
      .par_tag_i    (par_tag),
      .par_data_i   (par_data),
      .merge_valid_i(merge_valid),
      .merge_ready_o(merge_ready),
      .merge_i      (merge_out),
      .out_valid_o  (parity_valid_o),
      .out_ready_i  (parity_ready_i),
      .out_o        (parity_o)
  );

  // Check parameters
  `KS_ASSERT_INIT(g_max_z_check, MAX_Z % WordW == 0 && MAX_Z >= 2 * WordW && MAX_Z <= MaxZ)

  // Check the handshakes at the ports
  `KS_ASSERT(job_stable_a, job_valid_i && !job_ready_o |=> job_valid_i && $stable(job_i))
  `KS_ASSERT(beat_stable_a, beat_valid_i && !beat_ready_o |=> beat_valid_i && $stable(beat_i))
  `KS_ASSERT(parity_stable_a, parity_valid_o && !parity_ready_i |=> parity_valid_o && $stable
                              (parity_o))
  `KS_ASSERT(merge_push_room_a, merge_push |-> merge_room)
  `KS_ASSERT_KNOWN(parity_valid_known_a, parity_valid_o)
  `KS_ASSERT_KNOWN(beat_ready_known_a, beat_ready_o)
  `KS_ASSERT_KNOWN(job_ready_known_a, job_ready_o)

`ifndef KS_ASSERT_OFF
  // Count ceil(K / 256) payload beats in and ceil(N / 256) - floor(K / 256)
  // codeword beats out for every job
  localparam int unsigned TrackDepth = 16;
  localparam int unsigned TrackW = $clog2(TrackDepth);
  localparam int unsigned BeatCountW = BeatIndexW + 1;

  typedef logic [BeatCountW-1:0] beat_count_t;

  beat_count_t payload_beats_q[TrackDepth];
  beat_count_t parity_beats_q[TrackDepth];
  logic [TrackW:0] track_write_q;
  logic [TrackW:0] payload_job_q;
  logic [TrackW:0] parity_job_q;
  beat_count_t payload_count_q;
  beat_count_t parity_count_q;
  logic job_fire;
  logic beat_fire;
  logic parity_fire;
  int unsigned job_k;
  int unsigned job_n;

  assign job_fire = job_valid_i && job_ready_o;
  assign beat_fire = beat_valid_i && beat_ready_o;
  assign parity_fire = parity_valid_o && parity_ready_i;
  assign job_k = 32'(job_i.geom.nb - block_col_t'(job_i.geom.mb)) * 32'(job_i.geom.z);
  assign job_n = 32'(job_i.geom.nb) * 32'(job_i.geom.z);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      track_write_q <= '0;
      payload_job_q <= '0;
      parity_job_q <= '0;
      payload_count_q <= '0;
      parity_count_q <= '0;
    end else begin
      if (job_fire) begin
        track_write_q <= track_write_q + 1'b1;
      end
      if (beat_fire) begin
        payload_count_q <= beat_i.last ? '0 : payload_count_q + 1'b1;
        payload_job_q   <= payload_job_q + (TrackW + 1)'(beat_i.last);
      end
      if (parity_fire) begin
        parity_count_q <= parity_o.last ? '0 : parity_count_q + 1'b1;
        parity_job_q   <= parity_job_q + (TrackW + 1)'(parity_o.last);
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (job_fire) begin
      payload_beats_q[track_write_q[TrackW-1:0]] <= beat_count_t'((job_k + BeatW - 1) / BeatW);
      parity_beats_q[track_write_q[TrackW-1:0]] <=
          beat_count_t'((job_n + BeatW - 1) / BeatW - job_k / BeatW);
    end
  end

  `KS_ASSERT(track_room_a, job_fire |-> track_write_q - parity_job_q < (TrackW + 1)'(TrackDepth))
  `KS_ASSERT(beat_after_job_a, beat_fire |-> payload_job_q != track_write_q)
  `KS_ASSERT(
      payload_beats_a,
      beat_fire |-> beat_i.last == (payload_count_q + 1'b1 == payload_beats_q[payload_job_q[TrackW-1:0]]))
  `KS_ASSERT(parity_after_payload_a, parity_valid_o |-> parity_job_q != payload_job_q)
  `KS_ASSERT(
      parity_beats_a,
      parity_fire |-> parity_o.last == (parity_count_q + 1'b1 == parity_beats_q[parity_job_q[TrackW-1:0]]))
`endif

endmodule
