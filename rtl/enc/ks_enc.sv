// LDPC encoder of the program path

`include "ks_assert.svh"

module ks_enc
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

    output logic      pcpl_valid_o,
    input  logic      pcpl_ready_i,
    output prog_cpl_t pcpl_o,

    output logic [AxiIdW-1:0] arid_o,
    output logic [ AddrW-1:0] araddr_o,
    output logic [       7:0] arlen_o,
    output logic [       2:0] arsize_o,
    output logic [       1:0] arburst_o,
    output logic [       3:0] arcache_o,
    output logic [       2:0] arprot_o,
    output logic              arvalid_o,
    input  logic              arready_i,
    input  logic [AxiIdW-1:0] rid_i,
    input  logic [ BeatW-1:0] rdata_i,
    input  logic [       1:0] rresp_i,
    input  logic              rlast_i,
    input  logic              rvalid_i,
    output logic              rready_o,

    output logic      preq_valid_o,
    input  logic      preq_ready_i,
    output prog_req_t preq_o,

    output logic  pd_tvalid_o,
    input  logic  pd_tready_i,
    output beat_t pd_tdata_o,
    output logic  pd_tlast_o,

    // Program acquire and release of the profile unit
    output logic             acq_valid_o,
    input  logic             acq_ready_i,
    output profile_t         acq_profile_o,
    input  logic             acq_rsp_valid_i,
    input  enc_acquire_rsp_t acq_rsp_i,
    output logic             rel_valid_o,
    input  logic             rel_ready_i,
    output profile_t         rel_profile_o,

    // Column map fetch and invalidate
    output logic         map_req_valid_o,
    input  logic         map_req_ready_i,
    output profile_t     map_req_profile_o,
    input  logic         map_valid_i,
    output logic         map_ready_o,
    input  colmap_beat_t map_i,
    input  logic         inval_valid_i,
    input  profile_t     inval_profile_i,

    output logic err_valid_o,
    output err_t err_o
);

  // Intake to the stages
  logic core_job_valid, core_job_ready;
  enc_job_t core_job;
  logic fetch_job_valid, fetch_job_ready;
  enc_fetch_t fetch_job;
  logic crc_job_valid, crc_job_ready;
  enc_crc_job_t crc_job;
  logic out_job_valid, out_job_ready;
  enc_out_job_t out_job;
  logic order_valid, order_ready;
  enc_order_t order;

  // Input FIFO to the CRC stage
  logic read_valid, read_ready;
  enc_read_beat_t read_beat;

  // Payload beats, parity beats and the codeword buffer
  logic core_beat_valid, core_beat_ready;
  enc_beat_t core_beat;
  logic pay_valid, pay_ready;
  enc_pay_meta_t pay_meta;
  beat_t pay_data;
  logic parity_valid, parity_ready;
  enc_beat_t parity;
  logic [EncSlots-1:0] slot_complete;
  enc_slot_info_t [EncSlots-1:0] slot_info;
  logic rd_valid;
  slot_idx_t rd_slot;
  beat_count_t rd_beat;
  beat_t rd_data;
  logic [EncSlots-1:0] slot_release;

  // Finished jobs
  logic fin_valid, fin_ready;
  enc_finish_t fin;

  ks_enc_intake #(
      .MAX_Z   (MAX_Z),
      .NUM_DIES(NUM_DIES)
  ) u_intake (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .enable_i       (enable_i),
      .pdesc_valid_i  (pdesc_valid_i),
      .pdesc_ready_o  (pdesc_ready_o),
      .pdesc_i        (pdesc_i),
      .acq_valid_o    (acq_valid_o),
      .acq_ready_i    (acq_ready_i),
      .acq_profile_o  (acq_profile_o),
      .acq_rsp_valid_i(acq_rsp_valid_i),
      .acq_rsp_i      (acq_rsp_i),
      .core_valid_o   (core_job_valid),
      .core_ready_i   (core_job_ready),
      .core_job_o     (core_job),
      .fetch_valid_o  (fetch_job_valid),
      .fetch_ready_i  (fetch_job_ready),
      .fetch_job_o    (fetch_job),
      .crc_valid_o    (crc_job_valid),
      .crc_ready_i    (crc_job_ready),
      .crc_job_o      (crc_job),
      .out_valid_o    (out_job_valid),
      .out_ready_i    (out_job_ready),
      .out_job_o      (out_job),
      .order_valid_o  (order_valid),
      .order_ready_i  (order_ready),
      .order_o        (order),
      .cpl_done_i     (pcpl_valid_o && pcpl_ready_i)
  );

  ks_enc_fetch u_fetch (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .job_valid_i (fetch_job_valid),
      .job_ready_o (fetch_job_ready),
      .job_i       (fetch_job),
      .arid_o      (arid_o),
      .araddr_o    (araddr_o),
      .arlen_o     (arlen_o),
      .arsize_o    (arsize_o),
      .arburst_o   (arburst_o),
      .arcache_o   (arcache_o),
      .arprot_o    (arprot_o),
      .arvalid_o   (arvalid_o),
      .arready_i   (arready_i),
      .rid_i       (rid_i),
      .rdata_i     (rdata_i),
      .rresp_i     (rresp_i),
      .rlast_i     (rlast_i),
      .rvalid_i    (rvalid_i),
      .rready_o    (rready_o),
      .beat_valid_o(read_valid),
      .beat_ready_i(read_ready),
      .beat_o      (read_beat)
  );

  ks_enc_crc u_crc (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .job_valid_i (crc_job_valid),
      .job_ready_o (crc_job_ready),
      .job_i       (crc_job),
      .in_valid_i  (read_valid),
      .in_ready_o  (read_ready),
      .in_i        (read_beat),
      .core_valid_o(core_beat_valid),
      .core_ready_i(core_beat_ready),
      .core_beat_o (core_beat),
      .buf_valid_o (pay_valid),
      .buf_ready_i (pay_ready),
      .buf_meta_o  (pay_meta),
      .buf_data_o  (pay_data)
  );

  ks_enc_core #(
      .MAX_Z(MAX_Z)
  ) u_core (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .job_valid_i      (core_job_valid),
      .job_ready_o      (core_job_ready),
      .job_i            (core_job),
      .beat_valid_i     (core_beat_valid),
      .beat_ready_o     (core_beat_ready),
      .beat_i           (core_beat),
      .parity_valid_o   (parity_valid),
      .parity_ready_i   (parity_ready),
      .parity_o         (parity),
      .map_req_valid_o  (map_req_valid_o),
      .map_req_ready_i  (map_req_ready_i),
      .map_req_profile_o(map_req_profile_o),
      .map_valid_i      (map_valid_i),
      .map_ready_o      (map_ready_o),
      .map_i            (map_i),
      .inval_valid_i    (inval_valid_i),
      .inval_profile_i  (inval_profile_i)
  );

  ks_enc_buf #(
      .MAX_Z(MAX_Z)
  ) u_buf (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .pay_valid_i(pay_valid),
      .pay_ready_o(pay_ready),
      .pay_meta_i (pay_meta),
      .pay_data_i (pay_data),
      .par_valid_i(parity_valid),
      .par_ready_o(parity_ready),
      .par_last_i (parity.last),
      .par_data_i (parity.data),
      .complete_o (slot_complete),
      .info_o     (slot_info),
      .rd_valid_i (rd_valid),
      .rd_slot_i  (rd_slot),
      .rd_beat_i  (rd_beat),
      .rd_data_o  (rd_data),
      .release_i  (slot_release)
  );

  ks_enc_out u_out (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .job_valid_i (out_job_valid),
      .job_ready_o (out_job_ready),
      .job_i       (out_job),
      .complete_i  (slot_complete),
      .info_i      (slot_info),
      .rd_valid_o  (rd_valid),
      .rd_slot_o   (rd_slot),
      .rd_beat_o   (rd_beat),
      .rd_data_i   (rd_data),
      .release_o   (slot_release),
      .preq_valid_o(preq_valid_o),
      .preq_ready_i(preq_ready_i),
      .preq_o      (preq_o),
      .pd_tvalid_o (pd_tvalid_o),
      .pd_tready_i (pd_tready_i),
      .pd_tdata_o  (pd_tdata_o),
      .pd_tlast_o  (pd_tlast_o),
      .fin_valid_o (fin_valid),
      .fin_ready_i (fin_ready),
      .fin_o       (fin)
  );

  ks_enc_cpl u_cpl (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .order_valid_i(order_valid),
      .order_ready_o(order_ready),
      .order_i      (order),
      .fin_valid_i  (fin_valid),
      .fin_ready_o  (fin_ready),
      .fin_i        (fin),
      .pcpl_valid_o (pcpl_valid_o),
      .pcpl_ready_i (pcpl_ready_i),
      .pcpl_o       (pcpl_o),
      .rel_valid_o  (rel_valid_o),
      .rel_ready_i  (rel_ready_i),
      .rel_profile_o(rel_profile_o),
      .err_valid_o  (err_valid_o),
      .err_o        (err_o)
  );

  // Check the program ports stay quiet in reset
  `KS_ASSERT_CLK(
      ports_quiet_in_reset_a,
      !rst_ni |-> !(pdesc_ready_o || pcpl_valid_o || arvalid_o || rready_o || preq_valid_o || pd_tvalid_o),
      clk_i, 1'b1)

  // Check the handshakes of the port streams
  `KS_ASSERT(pcpl_stable_a, pcpl_valid_o && !pcpl_ready_i |=> pcpl_valid_o && $stable(pcpl_o))
  `KS_ASSERT(preq_stable_a, preq_valid_o && !preq_ready_i |=> preq_valid_o && $stable(preq_o))
  `KS_ASSERT(pd_stable_a, pd_tvalid_o && !pd_tready_i |=> pd_tvalid_o && $stable
                          ({pd_tdata_o, pd_tlast_o}))
  `KS_ASSERT(ar_stable_a, arvalid_o && !arready_i |=> arvalid_o && $stable({araddr_o, arlen_o}))
  `KS_ASSERT(pdesc_stable_a, pdesc_valid_i && !pdesc_ready_o |=> pdesc_valid_i && $stable(pdesc_i))
  `KS_ASSERT(core_job_stable_a, core_job_valid && !core_job_ready |=> core_job_valid && $stable
                                (core_job))
  `KS_ASSERT(parity_stable_a, parity_valid && !parity_ready |=> parity_valid && $stable(parity))
  `KS_ASSERT(map_stable_a, map_req_valid_o && !map_req_ready_i |=> map_req_valid_o && $stable
                           (map_req_profile_o))
  `KS_ASSERT(rel_stable_a, rel_valid_o && !rel_ready_i |=> rel_valid_o && $stable(rel_profile_o))

  // Check the AR fields
  `KS_ASSERT(
      ar_fields_a,
      arvalid_o |-> arid_o == '0 && arsize_o == 3'd5 && arburst_o == 2'b01 && arcache_o == 4'b0011 && arprot_o == '0)

  // Cover a request held by backpressure, both slots full and a read error
  `KS_COVER(request_held_c, preq_valid_o && !preq_ready_i)
  `KS_COVER(slots_full_c, slot_complete == '1)
  `KS_COVER(read_error_c, pcpl_valid_o && pcpl_ready_i && pcpl_o.status == ProgReadError)

endmodule
