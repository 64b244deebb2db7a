// Register file and error log

module ks_regs
  import ks_pkg::*;
#(
    parameter int unsigned MAX_Z = 256,
    parameter int unsigned NUM_HARD_DEC = 3,
    parameter int unsigned SOFT_LANES = 128,
    parameter int unsigned HOST_CTX = 256,
    parameter int unsigned MEMBER_CTX = 8,
    parameter int unsigned NUM_SLOTS = 272,
    parameter int unsigned NUM_DIES = 128
) (
    input logic clk_i,
    input logic rst_ni,

    input  logic [ApbAddrW-1:0] paddr_i,
    input  logic                psel_i,
    input  logic                penable_i,
    input  logic                pwrite_i,
    input  logic [        31:0] pwdata_i,
    input  logic [         3:0] pstrb_i,
    input  logic [         2:0] pprot_i,
    output logic                pready_o,
    output logic [        31:0] prdata_o,
    output logic                pslverr_o,

    output cfg_t    cfg_o,
    input  status_t status_i,

    // Profile window and LLR registers
    output logic     prof_req_valid_o,
    output reg_req_t prof_req_o,
    input  logic     prof_rsp_valid_i,
    input  reg_rsp_t prof_rsp_i,

    input logic [NumErrSources-1:0] err_valid_i,
    input err_t [NumErrSources-1:0] err_i,

    output logic irq_o
);
endmodule
