// Soft-bit assembler

`include "ks_assert.svh"

module ks_softbit
  import ks_pkg::*;
#(
    parameter int unsigned NUM_SLOTS = 272,
    parameter int unsigned SIDE_W = 1,
    parameter int unsigned DEPTH = 8,
    localparam int unsigned NumBanks = 8,
    localparam int unsigned BankAddrW = $clog2(NUM_SLOTS * (MaxCols / NumBanks)),
    localparam int unsigned QueueCountW = $clog2(DEPTH + 1),
    localparam int unsigned WriteDataW = $clog2(2 * MaxReadSlots)
) (
    input logic clk_i,
    input logic rst_ni,

    // Beats from the flash input
    input  logic                     in_valid_i,
    output logic                     in_ready_o,
    input  logic                     in_write_i,
    input  logic                     in_first_i,
    input  logic  [             1:0] in_count_i,
    input  slot_t [MaxReadSlots-1:0] in_slot_i,
    input  logic  [  BeatIndexW-1:0] in_row_i,
    input  beat_t                    in_data_i,
    input  logic  [      SIDE_W-1:0] in_side_i,
    output logic  [ QueueCountW-1:0] queue_count_o,

    // Room downstream for a beat issued now
    input logic out_room_i,

    // Beats leaving with their write-back
    output logic               out_valid_o,
    output beat_t              out_data_o,
    output logic  [SIDE_W-1:0] out_side_o,

    // Bank accesses, taken by each bank port in the next cycle
    output logic  [      NumBanks-1:0]                 bank_busy_o,
    output logic  [      NumBanks-1:0]                 bank_req_o,
    output logic  [      NumBanks-1:0]                 bank_we_o,
    output logic  [      NumBanks-1:0][ BankAddrW-1:0] bank_addr_o,
    output logic  [      NumBanks-1:0][WriteDataW-1:0] bank_plane_o,
    output beat_t [2*MaxReadSlots-1:0]                 bank_wdata_o,
    input  beat_t [      NumBanks-1:0]                 bank_rdata_i
);

  localparam int unsigned BankW = $clog2(NumBanks);
  localparam int unsigned RowsPerBank = MaxCols / NumBanks;

  typedef logic [BankW-1:0] bank_t;
  typedef logic [BankAddrW-1:0] bank_addr_t;
  typedef logic [NumBanks-1:0] bank_set_t;

  typedef struct packed {
    logic write;
    logic first;
    logic [1:0] count;
    slot_t [MaxReadSlots-1:0] slot;
    logic [BeatIndexW-1:0] row;
    beat_t data;
    logic [SIDE_W-1:0] side;
  } item_t;

  // Bank of bit-plane b of a row, and the word of a row in its slot
  function automatic bank_t plane_bank(bank_t row_low, logic [1:0] plane);
    return row_low + bank_t'(plane);
  endfunction

  function automatic bank_addr_t row_addr(slot_t slot, logic [BeatIndexW-1:0] row);
    return bank_addr_t'(slot) * bank_addr_t'(RowsPerBank) + (bank_addr_t'(row) >> BankW);
  endfunction

  function automatic bank_set_t plane_banks(bank_t row_low, logic [1:0] count);
    bank_set_t banks;
    banks = '0;
    for (int unsigned b = 0; b < MaxReadSlots; b++) begin
      if (b < 32'(count)) begin
        banks[plane_bank(row_low, 2'(b))] = 1'b1;
      end
    end
    return banks;
  endfunction

  item_t in_item;
  logic head_valid;
  logic head_pop;
  item_t head;

  logic head_reads;
  bank_set_t read_banks;
  bank_set_t s3_banks;
  bank_set_t held_banks;
  logic s3_writes;
  logic bank_conflict;
  logic [3:0] pending_row;
  logic row_match;
  logic issue;
  logic defer;
  logic s3_lands;
  bank_addr_t [MaxReadSlots-1:0] head_addr;

  logic s1_valid_q;
  logic s1_reads_q;
  item_t s1_q;
  logic s2_valid_q;
  logic s2_reads_q;
  item_t s2_q;
  beat_t [MaxReadSlots-1:0] old_index;
  beat_t [MaxReadSlots-1:0] new_index;
  logic s3_valid_q;
  // The plane 0 flag has done its work by S3
  /* verilator lint_off UNUSEDSIGNAL */
  item_t s3_q;
  /* verilator lint_on UNUSEDSIGNAL */
  beat_t [MaxReadSlots-1:0] s3_index_q;
  bank_addr_t [MaxReadSlots-1:0] s3_addr_q;

  // Write-back held back by one cycle
  logic held_valid_q;
  logic [1:0] held_count_q;
  slot_t held_slot_q;
  logic [BeatIndexW-1:0] held_row_q;
  beat_t [MaxReadSlots-1:0] held_index_q;
  bank_addr_t [MaxReadSlots-1:0] held_addr_q;

  // Queue the beats
  assign in_item = '{
          write: in_write_i,
          first: in_first_i,
          count: in_count_i,
          slot: in_slot_i,
          row: in_row_i,
          data: in_data_i,
          side: in_side_i
      };

  ks_fifo #(
      .WIDTH  ($bits(item_t)),
      .DEPTH  (DEPTH),
      .USE_RAM(1'b0)
  ) u_queue (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (in_valid_i),
      .in_ready_o (in_ready_o),
      .in_data_i  (in_item),
      .out_valid_o(head_valid),
      .out_ready_i(head_pop),
      .out_data_o (head),
      .count_o    (queue_count_o)
  );

  // Find the banks of the head's reads and of the write-backs in flight.
  // A beat after plane 0 reads every bit-plane of its row, and plane 0 only writes.
  assign head_reads = head_valid && head.write && !head.first;
  assign read_banks = head_reads ? plane_banks(head.row[BankW-1:0], head.count) : '0;
  assign s3_writes = s3_valid_q && s3_q.write;
  assign s3_banks = s3_writes ? plane_banks(s3_q.row[BankW-1:0], s3_q.count) : '0;
  assign held_banks = held_valid_q ? plane_banks(held_row_q[BankW-1:0], held_count_q) : '0;

  // The held write-back always lands in its cycle, so only the head waits for
  // it. The write-back of S3 gives way to both and is held instead.
  assign bank_conflict = (read_banks & held_banks) != '0;

  // Stall on a shared bank, and on a row whose write-back has not landed
  assign pending_row[0] = s1_valid_q && s1_q.write && s1_q.slot[0] == head.slot[0] &&
      s1_q.row == head.row;
  assign pending_row[1] = s2_valid_q && s2_q.write && s2_q.slot[0] == head.slot[0] &&
      s2_q.row == head.row;
  assign pending_row[2] = s3_writes && s3_q.slot[0] == head.slot[0] && s3_q.row == head.row;
  assign pending_row[3] = held_valid_q && held_slot_q == head.slot[0] && held_row_q == head.row;
  assign row_match = head_reads && pending_row != '0;
  assign issue = head_valid && out_room_i && !bank_conflict && !row_match;
  assign head_pop = issue;

  // Hold the write-back of S3 when it cannot land this cycle
  assign defer = s3_writes &&
      ((held_banks & s3_banks) != '0 || (issue && (read_banks & s3_banks) != '0));
  assign s3_lands = s3_writes && !defer;

  for (genvar b = 0; b < MaxReadSlots; b++) begin : g_head_addr
    assign head_addr[b] = row_addr(head.slot[b], head.row);
  end

  // Claim the head's banks even while it waits, which keeps the issue
  // decision out of the decoders' bank arbitration.
  assign bank_busy_o = read_banks | held_banks | s3_banks;

  // Drive the bank ports: the held write-back from the first write data set,
  // the write-back of S3 from the second, and the reads of the head
  always_comb begin
    bank_req_o   = '0;
    bank_we_o    = '0;
    bank_addr_o  = '0;
    bank_plane_o = '0;
    for (int unsigned b = 0; b < MaxReadSlots; b++) begin
      bank_t bank;
      bank = plane_bank(held_row_q[BankW-1:0], 2'(b));
      if (b < 32'(held_count_q) && held_valid_q) begin
        bank_req_o[bank]   = 1'b1;
        bank_we_o[bank]    = 1'b1;
        bank_addr_o[bank]  = held_addr_q[b];
        bank_plane_o[bank] = WriteDataW'(b);
      end
      bank = plane_bank(s3_q.row[BankW-1:0], 2'(b));
      if (b < 32'(s3_q.count) && s3_lands) begin
        bank_req_o[bank]   = 1'b1;
        bank_we_o[bank]    = 1'b1;
        bank_addr_o[bank]  = s3_addr_q[b];
        bank_plane_o[bank] = WriteDataW'(MaxReadSlots + b);
      end
      bank = plane_bank(head.row[BankW-1:0], 2'(b));
      if (b < 32'(head.count) && issue && head_reads) begin
        bank_req_o[bank]   = 1'b1;
        bank_addr_o[bank]  = head_addr[b];
        bank_plane_o[bank] = WriteDataW'(b);
      end
    end
  end

  assign bank_wdata_o = {s3_index_q, held_index_q};

  // Follow the beat to its read data
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s1_valid_q <= 1'b0;
      s2_valid_q <= 1'b0;
      s3_valid_q <= 1'b0;
    end else begin
      s1_valid_q <= issue;
      s2_valid_q <= s1_valid_q;
      s3_valid_q <= s2_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (issue) begin
      s1_q <= head;
      s1_reads_q <= head_reads;
    end
    if (s1_valid_q) begin
      s2_q <= s1_q;
      s2_reads_q <= s1_reads_q;
    end
  end

  // Add the strobe bit to the count read back, plane 0 starting from zero
  always_comb begin
    for (int unsigned b = 0; b < MaxReadSlots; b++) begin
      old_index[b] = s2_reads_q ? bank_rdata_i[plane_bank(s2_q.row[BankW-1:0], 2'(b))] : '0;
    end
    new_index[0] = old_index[0] ^ s2_q.data;
    new_index[1] = old_index[1] ^ (old_index[0] & s2_q.data);
    new_index[2] = old_index[2] ^ (old_index[1] & old_index[0] & s2_q.data);
  end

  always_ff @(posedge clk_i) begin
    if (s2_valid_q) begin
      s3_q <= s2_q;
      s3_index_q <= new_index;
      for (int unsigned b = 0; b < MaxReadSlots; b++) begin
        s3_addr_q[b] <= row_addr(s2_q.slot[b], s2_q.row);
      end
    end
  end

  // Hold a deferred write-back for one cycle
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      held_valid_q <= 1'b0;
    end else begin
      held_valid_q <= defer;
    end
  end

  always_ff @(posedge clk_i) begin
    if (defer) begin
      held_count_q <= s3_q.count;
      held_slot_q  <= s3_q.slot[0];
      held_row_q   <= s3_q.row;
      held_index_q <= s3_index_q;
      held_addr_q  <= s3_addr_q;
    end
  end

  // The beat leaves before a held write-back lands. The read end that it may
  // carry reaches the event port several cycles later, so no decoder reads the
  // slot before the write (ks_staging asserts this).
  assign out_valid_o = s3_valid_q;
  assign out_data_o  = s3_q.data;
  assign out_side_o  = s3_q.side;

  // Check parameters
  `KS_ASSERT_INIT(g_depth_check, DEPTH >= 2)
  `KS_ASSERT_INIT(g_rows_check, MaxCols % NumBanks == 0)

  // Check the queue and the beats
  `KS_ASSERT(push_ready_a, in_valid_i |-> in_ready_o)
  `KS_ASSERT(in_count_a, in_valid_i && in_write_i |-> in_count_i inside {2'd1, 2'd2, 2'd3})
  `KS_ASSERT(in_row_a, in_valid_i && in_write_i |-> 32'(in_row_i) < MaxCols)
  `KS_ASSERT(in_slot_a, in_valid_i && in_write_i |-> 32'(in_slot_i[0]) < NUM_SLOTS)

  // Check that each bank takes one access, and no read passes a pending write of its row
  logic [3:0] accesses;
  bank_set_t first_writes;
  bank_set_t second_writes;
  logic [2:0] late_write;

  assign late_write[0] = s2_valid_q && s2_q.write && s2_q.slot[0] == s1_q.slot[0] &&
      s2_q.row == s1_q.row;
  assign late_write[1] = s3_valid_q && s3_q.write && s3_q.slot[0] == s1_q.slot[0] &&
      s3_q.row == s1_q.row;
  for (genvar b = 0; b < NumBanks; b++) begin : g_write_sets
    assign first_writes[b]  = bank_we_o[b] && 32'(bank_plane_o[b]) < MaxReadSlots;
    assign second_writes[b] = bank_we_o[b] && 32'(bank_plane_o[b]) >= MaxReadSlots;
  end

  assign late_write[2] = held_valid_q && held_slot_q == s1_q.slot[0] && held_row_q == s1_q.row;
  assign accesses = (held_valid_q ? 4'(held_count_q) : 4'd0) +
      (s3_lands ? 4'(s3_q.count) : 4'd0) + (issue && head_reads ? 4'(head.count) : 4'd0);

  `KS_ASSERT(one_access_a, 32'($countones(bank_req_o)) == 32'(accesses))
  `KS_ASSERT(busy_covers_a, (bank_req_o & ~bank_busy_o) == '0)
  `KS_ASSERT(no_early_read_a, s1_valid_q && s1_reads_q |-> late_write == '0)
  `KS_ASSERT(read_has_data_a, s2_valid_q && s2_reads_q |-> $past(bank_req_o != '0, 2))
  `KS_ASSERT(held_count_a, held_valid_q |-> held_count_q inside {2'd1, 2'd2, 2'd3})
  `KS_ASSERT(held_lands_a, first_writes == held_banks)
  `KS_ASSERT(second_whole_a, second_writes != '0 |-> s3_writes && second_writes == s3_banks)
  `KS_ASSERT(write_late_a, s3_writes && second_writes == '0 |=> first_writes == $past(s3_banks))
  `KS_ASSERT(write_once_a, s3_writes && second_writes != '0 |=> first_writes == '0)
  `KS_ASSERT_KNOWN(out_valid_known_a, out_valid_o)
  `KS_ASSERT_KNOWN(bank_req_known_a, bank_req_o)
  `KS_COVER(conflict_stall_c, head_valid && bank_conflict)
  `KS_COVER(row_stall_c, head_valid && row_match)
  `KS_COVER(defer_read_c, defer && (held_banks & s3_banks) == '0)
  `KS_COVER(defer_write_c, defer && (held_banks & s3_banks) != '0)
  `KS_COVER(two_writes_c, held_valid_q && s3_lands)

`ifndef KS_ASSERT_OFF
  // List the write-backs that have not landed, the same four stages as the
  // head's row check, for the decoder read check of ks_staging
  localparam int unsigned NumPending = 4;

  slot_t [MaxReadSlots-1:0] held_slots_q;
  logic [NumPending-1:0] wb_pending;
  logic [NumPending-1:0][1:0] wb_count;
  slot_t [NumPending-1:0][MaxReadSlots-1:0] wb_slot;
  logic [NumPending-1:0][BeatIndexW-1:0] wb_row;

  // Keep every slot of a held write-back, where the design keeps only slot 0
  always_ff @(posedge clk_i) begin
    if (defer) begin
      held_slots_q <= s3_q.slot;
    end
  end

  assign wb_pending = {held_valid_q, s3_writes, s2_valid_q && s2_q.write, s1_valid_q && s1_q.write};
  assign wb_count = {held_count_q, s3_q.count, s2_q.count, s1_q.count};
  assign wb_slot = {held_slots_q, s3_q.slot, s2_q.slot, s1_q.slot};
  assign wb_row = {held_row_q, s3_q.row, s2_q.row, s1_q.row};

  `KS_ASSERT(held_slots_a, held_valid_q |-> held_slots_q[0] == held_slot_q)
`endif

endmodule
