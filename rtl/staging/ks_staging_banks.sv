// Staging banks and decoder read ports

`include "ks_assert.svh"

module ks_staging_banks
  import ks_pkg::*;
#(
    parameter int unsigned NUM_SLOTS = 272,
    parameter int unsigned NUM_READERS = 4,
    localparam int unsigned NumBanks = 8,
    localparam int unsigned BankAddrW = $clog2(NUM_SLOTS * (MaxCols / NumBanks)),
    localparam int unsigned WriteDataW = $clog2(2 * MaxReadSlots)
) (
    input logic clk_i,
    input logic rst_ni,

    // Flash accesses of the soft-bit assembler, one per bank, on banks it
    // has claimed for the cycle
    input  logic  [      NumBanks-1:0]                 fl_busy_i,
    input  logic  [      NumBanks-1:0]                 fl_req_i,
    input  logic  [      NumBanks-1:0]                 fl_we_i,
    input  logic  [      NumBanks-1:0][ BankAddrW-1:0] fl_addr_i,
    input  logic  [      NumBanks-1:0][WriteDataW-1:0] fl_plane_i,
    input  beat_t [2*MaxReadSlots-1:0]                 fl_wdata_i,
    output beat_t [      NumBanks-1:0]                 fl_rdata_o,

    // Decoder read ports
    input  logic      [NUM_READERS-1:0] rd_req_valid_i,
    output logic      [NUM_READERS-1:0] rd_req_ready_o,
    input  stg_read_t [NUM_READERS-1:0] rd_req_i,
    output logic      [NUM_READERS-1:0] rd_data_valid_o,
    output beat_t     [NUM_READERS-1:0] rd_data_o
);

  localparam int unsigned BankW = $clog2(NumBanks);
  localparam int unsigned RowsPerBank = MaxCols / NumBanks;
  localparam int unsigned BankDepth = NUM_SLOTS * RowsPerBank;
  localparam int unsigned ReaderIdxW = NUM_READERS > 1 ? $clog2(NUM_READERS) : 1;
  localparam int unsigned RequestDepth = 4;

  // A request waits a cycle in its buffer, the RAM read takes two and the
  // capture one more, so the delay line makes up any rest of the latency.
  localparam int unsigned MinLatency = 4;
  localparam int unsigned OutStages = StgReadLatency - MinLatency;

  typedef logic [BankW-1:0] bank_t;
  typedef logic [BankAddrW-1:0] bank_addr_t;

  // Bank and address of a row: bank (row + plane) mod 8, word slot x 19 + row / 8
  function automatic bank_t row_bank(bank_t row_low, logic [1:0] plane);
    return row_low + bank_t'(plane);
  endfunction

  function automatic bank_addr_t row_addr(slot_t slot, logic [BeatIndexW-BankW-1:0] row_high);
    return bank_addr_t'(slot) * bank_addr_t'(RowsPerBank) + bank_addr_t'(row_high);
  endfunction

  logic [NUM_READERS-1:0] head_valid;
  logic [NUM_READERS-1:0] head_pop;
  stg_read_t [NUM_READERS-1:0] head;
  bank_t rd_bank[NUM_READERS];
  bank_addr_t rd_addr[NUM_READERS];
  logic [NUM_READERS-1:0] bank_req[NumBanks];
  logic [NUM_READERS-1:0] bank_gnt[NumBanks];
  logic [ReaderIdxW-1:0] bank_gnt_idx[NumBanks];
  logic [NumBanks-1:0] bank_read;
  logic [NUM_READERS-1:0] rd_fire;

  logic [NumBanks-1:0] ram_req_q;
  logic [NumBanks-1:0] ram_we_q;
  bank_addr_t ram_addr_q[NumBanks];
  logic [WriteDataW-1:0] ram_plane_q[NumBanks];
  beat_t [2*MaxReadSlots-1:0] ram_wdata_q;
  beat_t ram_wdata[NumBanks];
  beat_t [NumBanks-1:0] ram_rdata;

  logic [NUM_READERS-1:0] issue_valid_q;
  bank_t issue_bank_q[NUM_READERS];
  logic [NUM_READERS-1:0] fetch_valid_q;
  bank_t fetch_bank_q[NUM_READERS];
  logic [NUM_READERS-1:0] capture_valid_q;
  beat_t capture_data_q[NUM_READERS];

  // Buffer each reader's requests, so that its ready comes from a flop
  for (genvar i = 0; i < NUM_READERS; i++) begin : g_request
    ks_fifo #(
        .WIDTH  ($bits(stg_read_t)),
        .DEPTH  (RequestDepth),
        .USE_RAM(1'b0)
    ) u_request (
        .clk_i      (clk_i),
        .rst_ni     (rst_ni),
        .in_valid_i (rd_req_valid_i[i]),
        .in_ready_o (rd_req_ready_o[i]),
        .in_data_i  (rd_req_i[i]),
        .out_valid_o(head_valid[i]),
        .out_ready_i(head_pop[i]),
        .out_data_o (head[i]),
        /* verilator lint_off PINCONNECTEMPTY */
        // The registered ready already stops a full buffer
        .count_o    ()
        /* verilator lint_on PINCONNECTEMPTY */
    );

    assign rd_bank[i] = row_bank(head[i].beat[BankW-1:0], head[i].plane);
    assign rd_addr[i] = row_addr(head[i].slot, head[i].beat[BeatIndexW-1:BankW]);
  end

  // Arbitrate each bank among the readers, after the flash access
  for (genvar b = 0; b < NumBanks; b++) begin : g_arb
    for (genvar i = 0; i < NUM_READERS; i++) begin : g_req
      assign bank_req[b][i] = head_valid[i] && rd_bank[i] == bank_t'(b) && !fl_busy_i[b];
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

  always_comb begin
    rd_fire = '0;
    for (int unsigned b = 0; b < NumBanks; b++) begin
      rd_fire = rd_fire | bank_gnt[b];
    end
  end

  assign head_pop = rd_fire;

  // Register the bank ports
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ram_req_q <= '0;
    end else begin
      ram_req_q <= fl_req_i | bank_read;
    end
  end

  always_ff @(posedge clk_i) begin
    for (int unsigned b = 0; b < NumBanks; b++) begin
      ram_we_q[b]    <= fl_req_i[b] && fl_we_i[b];
      ram_addr_q[b]  <= fl_req_i[b] ? fl_addr_i[b] : rd_addr[bank_gnt_idx[b]];
      ram_plane_q[b] <= fl_plane_i[b];
    end
    if (fl_we_i != '0) begin
      ram_wdata_q <= fl_wdata_i;
    end
  end

  // Pick each bank's bit-plane of one of the two write-backs
  always_comb begin
    for (int unsigned b = 0; b < NumBanks; b++) begin
      unique case (ram_plane_q[b])
        3'd1: ram_wdata[b] = ram_wdata_q[1];
        3'd2: ram_wdata[b] = ram_wdata_q[2];
        3'd3: ram_wdata[b] = ram_wdata_q[3];
        3'd4: ram_wdata[b] = ram_wdata_q[4];
        3'd5: ram_wdata[b] = ram_wdata_q[5];
        default: ram_wdata[b] = ram_wdata_q[0];
      endcase
    end
  end

  for (genvar b = 0; b < NumBanks; b++) begin : g_bank
    ks_ram_sp #(
        .WIDTH(BeatW),
        .DEPTH(BankDepth)
    ) u_ram (
        .clk_i  (clk_i),
        .rst_ni (rst_ni),
        .req_i  (ram_req_q[b]),
        .we_i   (ram_we_q[b]),
        .addr_i (ram_addr_q[b]),
        .wdata_i(ram_wdata[b]),
        .rdata_o(ram_rdata[b])
    );
  end

  assign fl_rdata_o = ram_rdata;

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

  // Delay to the read latency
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
  `KS_ASSERT_INIT(g_latency_check, StgReadLatency >= MinLatency)
  `KS_ASSERT_INIT(g_rows_check, MaxCols % NumBanks == 0)

  // Check the read ports: data only for a request at least the latency old
  for (genvar i = 0; i < NUM_READERS; i++) begin : g_check
    logic [7:0] pending_q;
    logic [StgReadLatency-2:0] young_q;
    logic rd_accept;

    assign rd_accept = rd_req_valid_i[i] && rd_req_ready_o[i];

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        pending_q <= '0;
        young_q   <= '0;
      end else begin
        pending_q <= pending_q + 8'(rd_accept) - 8'(rd_data_valid_o[i]);
        young_q   <= {young_q[StgReadLatency-3:0], rd_accept};
      end
    end

    `KS_ASSERT(rd_slot_range_a, rd_req_valid_i[i] |-> 32'(rd_req_i[i].slot) < NUM_SLOTS)
    `KS_ASSERT(rd_row_range_a, rd_req_valid_i[i] |-> 32'(rd_req_i[i].beat) < MaxCols)
    `KS_ASSERT(rd_plane_range_a, rd_req_valid_i[i] |-> 32'(rd_req_i[i].plane) < MaxReadSlots)
    `KS_ASSERT(rd_data_old_enough_a,
               rd_data_valid_o[i] |-> 32'(pending_q) > 32'($countones(young_q)))
    `KS_ASSERT(rd_pending_bound_a, 32'(pending_q) <= RequestDepth + StgReadLatency)
    `KS_ASSERT_KNOWN(rd_ready_known_a, rd_req_ready_o[i])
    `KS_ASSERT_KNOWN(rd_data_valid_known_a, rd_data_valid_o[i])
  end

  // Check that each bank serves at most one access a cycle
  for (genvar b = 0; b < NumBanks; b++) begin : g_bank_check
    `KS_ASSERT(bank_one_access_a, $onehot0({fl_req_i[b], bank_gnt[b]}))
    `KS_ASSERT(fl_claimed_a, fl_req_i[b] |-> fl_busy_i[b])
    `KS_ASSERT(fl_addr_range_a, fl_req_i[b] |-> 32'(fl_addr_i[b]) < BankDepth)
    `KS_ASSERT(fl_write_plane_a,
               fl_req_i[b] && fl_we_i[b] |-> 32'(fl_plane_i[b]) < 2 * MaxReadSlots)
  end

endmodule
