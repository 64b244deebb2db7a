// Hard decoder

module ks_hard_dec
  import ks_pkg::*;
#(
    parameter int unsigned LANES = 256
) (
    input logic clk_i,
    input logic rst_ni,

    input logic [  IterW-1:0]              max_iter_i,
    input logic [MaxRows-1:0][ThreshW-1:0] thresh_i,

    input  logic       disp_valid_i,
    output logic       disp_ready_o,
    input  hard_disp_t disp_i,

    output logic         map_req_valid_o,
    input  logic         map_req_ready_i,
    output profile_t     map_req_profile_o,
    input  logic         map_valid_i,
    output logic         map_ready_o,
    input  colmap_beat_t map_i,

    output logic      rd_req_valid_o,
    input  logic      rd_req_ready_i,
    output stg_read_t rd_req_o,
    input  logic      rd_data_valid_i,
    input  beat_t     rd_data_i,

    output logic  free_valid_o,
    input  logic  free_ready_i,
    output slot_t free_slot_o,

    output logic         res_valid_o,
    input  logic         res_ready_i,
    output hard_result_t res_o,

    output logic          pay_valid_o,
    input  logic          pay_ready_i,
    output payload_beat_t pay_o
);
endmodule
