// Post-decode check and completion writer

module ks_postdec
  import ks_pkg::*;
#(
    parameter int unsigned NUM_SRC = 3
) (
    input logic clk_i,
    input logic rst_ni,

    input  logic          [NUM_SRC-1:0] pay_valid_i,
    output logic          [NUM_SRC-1:0] pay_ready_o,
    input  payload_beat_t [NUM_SRC-1:0] pay_i,

    // Tag and destination lookup in the intake, one cycle of latency
    output logic      info_req_o,
    output ctx_t      info_ctx_o,
    input  ctx_info_t info_i,

    output logic     verd_valid_o,
    input  logic     verd_ready_i,
    output verdict_t verd_o,

    input  logic    fin_valid_i,
    output logic    fin_ready_o,
    input  finish_t fin_i,

    input  logic         rej_valid_i,
    output logic         rej_ready_o,
    input  desc_reject_t rej_i,

    output logic cpl_valid_o,
    input  logic cpl_ready_i,
    output cpl_t cpl_o,

    // AXI4 write master
    output logic [   AxiIdW-1:0] awid_o,
    output logic [    AddrW-1:0] awaddr_o,
    output logic [          7:0] awlen_o,
    output logic [          2:0] awsize_o,
    output logic [          1:0] awburst_o,
    output logic [          3:0] awcache_o,
    output logic [          2:0] awprot_o,
    output logic                 awvalid_o,
    input  logic                 awready_i,
    output logic [    BeatW-1:0] wdata_o,
    output logic [BeatBytes-1:0] wstrb_o,
    output logic                 wlast_o,
    output logic                 wvalid_o,
    input  logic                 wready_i,
    input  logic [   AxiIdW-1:0] bid_i,
    input  logic [          1:0] bresp_i,
    input  logic                 bvalid_i,
    output logic                 bready_o,

    output logic err_valid_o,
    output err_t err_o
);
endmodule
