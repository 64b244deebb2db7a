// Staging buffer

module ks_staging
  import ks_pkg::*;
#(
    parameter int unsigned NUM_SLOTS = 272,
    parameter int unsigned NUM_CTX = 264,
    parameter int unsigned NUM_READERS = 3
) (
    input logic clk_i,
    input logic rst_ni,

    input logic [SlotW-1:0] recovery_reserve_i,
    input logic [SlotW-1:0] member_reserve_i,

    // Flash data
    input  logic        fd_valid_i,
    output logic        fd_ready_o,
    input  beat_t       fd_data_i,
    input  logic        fd_last_i,
    input  flash_user_t fd_user_i,

    input  logic      sreq_valid_i,
    output logic      sreq_ready_o,
    input  slot_req_t sreq_i,

    input  logic srel_valid_i,
    output logic srel_ready_o,
    input  ctx_t srel_ctx_i,

    output logic       evt_valid_o,
    input  logic       evt_ready_i,
    output stg_event_t evt_o,

    // Decoder read ports
    input  logic      [NUM_READERS-1:0] rd_req_valid_i,
    output logic      [NUM_READERS-1:0] rd_req_ready_o,
    input  stg_read_t [NUM_READERS-1:0] rd_req_i,
    output logic      [NUM_READERS-1:0] rd_data_valid_o,
    output beat_t     [NUM_READERS-1:0] rd_data_o,

    // Slots freed by decoders after loading
    input  logic  [NUM_READERS-1:0] free_valid_i,
    output logic  [NUM_READERS-1:0] free_ready_o,
    input  slot_t [NUM_READERS-1:0] free_slot_i,

    output logic [SlotW:0] free_slots_o,
    output logic           err_valid_o,
    output err_t           err_o
);
endmodule
