// Code profiles and LLR table

module ks_profile
  import ks_pkg::*;
#(
    parameter int unsigned MAX_Z = 256,
    parameter int unsigned NUM_MAP_PORTS = 3
) (
    input logic clk_i,
    input logic rst_ni,

    // Profile window and LLR registers
    input  logic     reg_req_valid_i,
    input  reg_req_t reg_req_i,
    output logic     reg_rsp_valid_o,
    output reg_rsp_t reg_rsp_o,

    input  logic         acq_valid_i,
    output logic         acq_ready_o,
    input  profile_t     acq_profile_i,
    output logic         acq_rsp_valid_o,
    output acquire_rsp_t acq_rsp_o,

    input  logic     rel_valid_i,
    output logic     rel_ready_o,
    input  profile_t rel_profile_i,

    input  logic         [NUM_MAP_PORTS-1:0] map_req_valid_i,
    output logic         [NUM_MAP_PORTS-1:0] map_req_ready_o,
    input  profile_t     [NUM_MAP_PORTS-1:0] map_req_profile_i,
    output logic         [NUM_MAP_PORTS-1:0] map_valid_o,
    input  logic         [NUM_MAP_PORTS-1:0] map_ready_i,
    output colmap_beat_t [NUM_MAP_PORTS-1:0] map_o,

    output logic err_valid_o,
    output err_t err_o
);
endmodule
