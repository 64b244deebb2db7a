// Staging banks and decoder read ports

`include "ks_assert.svh"

module ks_staging_banks
  import ks_pkg::*;
#(
    parameter int unsigned NUM_SLOTS = 272,
    parameter int unsigned NUM_READERS = 3,
    localparam int unsigned PlaneW = 2
) (
    input logic clk_i,
    input logic rst_ni,

    // Flash data write, issued to its bank in the next cycle
    input logic                   wr_valid_i,
    input slot_t                  wr_slot_i,
    input logic  [BeatIndexW-1:0] wr_row_i,
    input logic  [    PlaneW-1:0] wr_plane_i,
    input beat_t                  wr_data_i,

    // Bit-plane held by each slot
    input logic               plane_we_i,
    input slot_t              plane_slot_i,
    input logic  [PlaneW-1:0] plane_i,

    // Decoder read ports
    input  logic      [NUM_READERS-1:0] rd_req_valid_i,
    output logic      [NUM_READERS-1:0] rd_req_ready_o,
    input  stg_read_t [NUM_READERS-1:0] rd_req_i,
    output logic      [NUM_READERS-1:0] rd_data_valid_o,
    output beat_t     [NUM_READERS-1:0] rd_data_o
);

  localparam int unsigned NumBanks = 8;
  localparam int unsigned BankW = $clog2(NumBanks);
  localparam int unsigned RowsPerBank = MaxCols / NumBanks;
  localparam int unsigned BankDepth = NUM_SLOTS * RowsPerBank;
  localparam int unsigned BankAddrW = $clog2(BankDepth);
  localparam int unsigned ReaderIdxW = NUM_READERS > 1 ? $clog2(NUM_READERS) : 1;
  localparam int unsigned SlotIdxW = $clog2(NUM_SLOTS);

  // The RAM read takes two cycles after the handshake and the capture one
  // more, so the output delay line makes up the rest of the fixed latency.
  localparam int unsigned CaptureLatency = 3;
  localparam int unsigned OutStages = StgReadLatency - CaptureLatency;

  typedef logic [BankW-1:0] bank_t;
  typedef logic [BankAddrW-1:0] bank_addr_t;

  // Bank and address of a row: bank (row + plane) mod 8, word slot x 19 + row / 8
  function automatic bank_t row_bank(bank_t row_low, logic [PlaneW-1:0] plane);
    return row_low + bank_t'(plane);
  endfunction

  function automatic bank_addr_t row_addr(slot_t slot, logic [BeatIndexW-BankW-1:0] row_high);
    return bank_addr_t'(slot) * bank_addr_t'(RowsPerBank) + bank_addr_t'(row_high);
  endfunction

  logic active_q;
  logic [PlaneW-1:0] slot_plane_q[NUM_SLOTS];

  bank_t wr_bank;
  bank_addr_t wr_addr;
  bank_t rd_bank[NUM_READERS];
  bank_addr_t rd_addr[NUM_READERS];
  logic [NUM_READERS-1:0] bank_req[NumBanks];
  logic [NUM_READERS-1:0] bank_gnt[NumBanks];
  logic [ReaderIdxW-1:0] bank_gnt_idx[NumBanks];
  logic [NumBanks-1:0] bank_read;
  logic [NumBanks-1:0] bank_write;
  logic [NUM_READERS-1:0] rd_fire;

  logic [NumBanks-1:0] ram_req_q;
  logic [NumBanks-1:0] ram_we_q;
  bank_addr_t ram_addr_q[NumBanks];
  beat_t ram_wdata_q;
  beat_t ram_rdata[NumBanks];

  logic [NUM_READERS-1:0] issue_valid_q;
  bank_t issue_bank_q[NUM_READERS];
  logic [NUM_READERS-1:0] fetch_valid_q;
  bank_t fetch_bank_q[NUM_READERS];
  logic [NUM_READERS-1:0] capture_valid_q;
  beat_t capture_data_q[NUM_READERS];

  // Hold the ports closed until the first cycle after reset
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      active_q <= 1'b0;
    end else begin
      active_q <= 1'b1;
    end
  end

  // Record the bit-plane of each granted slot
  always_ff @(posedge clk_i) begin
    if (plane_we_i && 32'(plane_slot_i) < NUM_SLOTS) begin
      slot_plane_q[SlotIdxW'(plane_slot_i)] <= plane_i;
    end
  end

  // Place the flash write
  assign wr_bank = row_bank(wr_row_i[BankW-1:0], wr_plane_i);
  assign wr_addr = row_addr(wr_slot_i, wr_row_i[BeatIndexW-1:BankW]);

  for (genvar b = 0; b < NumBanks; b++) begin : g_write
    assign bank_write[b] = wr_valid_i && wr_bank == bank_t'(b);
  end

  // Place each decoder read
  for (genvar i = 0; i < NUM_READERS; i++) begin : g_place
    logic in_range;
    logic [PlaneW-1:0] plane;
    assign in_range = 32'(rd_req_i[i].slot) < NUM_SLOTS;
    assign plane = in_range ? slot_plane_q[SlotIdxW'(rd_req_i[i].slot)] : '0;
    assign rd_bank[i] = row_bank(rd_req_i[i].beat[BankW-1:0], plane);
    assign rd_addr[i] = row_addr(rd_req_i[i].slot, rd_req_i[i].beat[BeatIndexW-1:BankW]);
  end

  // Arbitrate each bank among the readers, after the flash write
  for (genvar b = 0; b < NumBanks; b++) begin : g_arb
    for (genvar i = 0; i < NUM_READERS; i++) begin : g_req
      assign bank_req[b][i] = active_q && rd_req_valid_i[i] && rd_bank[i] == bank_t'(b) &&
          !bank_write[b];
    end

    ks_rr_arb #(
        .N(NUM_READERS)
    ) u_arb (
        .clk_i    (clk_i),
        .rst_ni   (rst_ni),
        .req_i    (bank_req[b]),
        .advance_i(1'b1),
        .gnt_o    (bank_gnt[b]),
        .gnt_idx_o(bank_gnt_idx[b]),
        .valid_o  (bank_read[b])
    );
  end

  // Accept a read exactly when its bank is granted
  always_comb begin
    rd_fire = '0;
    for (int unsigned b = 0; b < NumBanks; b++) begin
      rd_fire = rd_fire | bank_gnt[b];
    end
  end

  assign rd_req_ready_o = rd_fire;

  // Register the bank ports
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ram_req_q <= '0;
    end else begin
      ram_req_q <= bank_write | bank_read;
    end
  end

  always_ff @(posedge clk_i) begin
    for (int unsigned b = 0; b < NumBanks; b++) begin
      ram_we_q[b]   <= bank_write[b];
      ram_addr_q[b] <= bank_write[b] ? wr_addr : rd_addr[bank_gnt_idx[b]];
    end
    if (wr_valid_i) begin
      ram_wdata_q <= wr_data_i;
    end
  end

  for (genvar b = 0; b < NumBanks; b++) begin : g_bank
    ks_ram_sp #(
        .WIDTH(BeatW),
        .DEPTH(BankDepth)
    ) u_ram (
        .clk_i  (clk_i),
        .req_i  (ram_req_q[b]),
        .we_i   (ram_we_q[b]),
        .addr_i (ram_addr_q[b]),
        .wdata_i(ram_wdata_q),
        .rdata_o(ram_rdata[b])
    );
  end

  // Follow each read to its bank output
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      issue_valid_q   <= '0;
      fetch_valid_q   <= '0;
      capture_valid_q <= '0;
    end else begin
      issue_valid_q   <= rd_fire;
      fetch_valid_q   <= issue_valid_q;
      capture_valid_q <= fetch_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    for (int unsigned i = 0; i < NUM_READERS; i++) begin
      issue_bank_q[i] <= rd_bank[i];
      fetch_bank_q[i] <= issue_bank_q[i];
      if (fetch_valid_q[i]) begin
        capture_data_q[i] <= ram_rdata[fetch_bank_q[i]];
      end
    end
  end

  // Delay to the fixed read latency
  for (genvar i = 0; i < NUM_READERS; i++) begin : g_out
    logic  valid_q[OutStages+1];
    beat_t data_q [OutStages+1];

    assign valid_q[0] = capture_valid_q[i];
    assign data_q[0]  = capture_data_q[i];

    for (genvar s = 1; s <= OutStages; s++) begin : g_stage
      always_ff @(posedge clk_i or negedge rst_ni) begin
        if (!rst_ni) begin
          valid_q[s] <= 1'b0;
        end else begin
          valid_q[s] <= valid_q[s-1];
        end
      end

      always_ff @(posedge clk_i) begin
        data_q[s] <= data_q[s-1];
      end
    end

    assign rd_data_valid_o[i] = valid_q[OutStages];
    assign rd_data_o[i] = data_q[OutStages];
  end

  // Check parameters
  `KS_ASSERT_INIT(g_latency_check, StgReadLatency > CaptureLatency)
  `KS_ASSERT_INIT(g_rows_check, MaxCols % NumBanks == 0)

  // Check the read ports
  for (genvar i = 0; i < NUM_READERS; i++) begin : g_check
    `KS_ASSERT(rd_slot_range_a, rd_req_valid_i[i] |-> 32'(rd_req_i[i].slot) < NUM_SLOTS)
    `KS_ASSERT(rd_row_range_a, rd_req_valid_i[i] |-> 32'(rd_req_i[i].beat) < MaxCols)
    `KS_ASSERT(rd_ready_valid_a, rd_req_ready_o[i] |-> rd_req_valid_i[i])
    `KS_ASSERT(rd_latency_a,
               rd_req_valid_i[i] && rd_req_ready_o[i] |-> ##StgReadLatency rd_data_valid_o[i])
    `KS_ASSERT(rd_data_origin_a,
               rd_data_valid_o[i] |-> $past(rd_req_valid_i[i] && rd_req_ready_o[i], StgReadLatency))
    `KS_ASSERT_KNOWN(rd_ready_known_a, rd_req_ready_o[i])
    `KS_ASSERT_KNOWN(rd_data_valid_known_a, rd_data_valid_o[i])
  end

  // Check that each bank serves at most one access a cycle
  for (genvar b = 0; b < NumBanks; b++) begin : g_bank_check
    `KS_ASSERT(bank_one_access_a, $onehot0({bank_write[b], bank_gnt[b]}))
  end

  `KS_ASSERT(wr_row_range_a, wr_valid_i |-> 32'(wr_row_i) < MaxCols)
  `KS_ASSERT(wr_slot_range_a, wr_valid_i |-> 32'(wr_slot_i) < NUM_SLOTS)
  `KS_ASSERT(ready_low_in_reset_a, !active_q |-> rd_req_ready_o == '0)

endmodule
