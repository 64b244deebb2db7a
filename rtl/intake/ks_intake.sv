// Job intake and context table

module ks_intake
  import ks_pkg::*;
#(
    parameter int unsigned HOST_CTX   = 256,
    parameter int unsigned MEMBER_CTX = 8,
    parameter int unsigned NUM_DIES   = 128
) (
    input logic clk_i,
    input logic rst_ni,
    input logic enable_i,

    input  logic  desc_valid_i,
    output logic  desc_ready_o,
    input  desc_t desc_i,

    output logic         acq_valid_o,
    input  logic         acq_ready_i,
    output profile_t     acq_profile_o,
    input  logic         acq_rsp_valid_i,
    input  acquire_rsp_t acq_rsp_i,

    output logic     prel_valid_o,
    input  logic     prel_ready_i,
    output profile_t prel_profile_o,

    output logic job_valid_o,
    input  logic job_ready_i,
    output job_t job_o,

    output logic         rej_valid_o,
    input  logic         rej_ready_i,
    output desc_reject_t rej_o,

    input  logic         crel_valid_i,
    output logic         crel_ready_o,
    input  ctx_release_t crel_i,

    // Member context allocation for stripe rebuild
    input  logic member_req_i,
    output logic member_gnt_o,
    output ctx_t member_ctx_o,

    // Tag and destination lookup, one cycle of latency
    input  logic      info_req_i,
    input  ctx_t      info_ctx_i,
    output ctx_info_t info_o,

    output logic [CtxW:0] host_ctx_used_o,
    output logic          err_valid_o,
    output err_t          err_o
);
endmodule
