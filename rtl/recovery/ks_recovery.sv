// Recovery sequencer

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
endmodule
