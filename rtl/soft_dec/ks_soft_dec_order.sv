// Soft decoder block-row ordering

`include "ks_assert.svh"

module ks_soft_dec_order
  import ks_pkg::*;
  import ks_soft_dec_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input logic start_i,

    // Fetch beats in load order
    input  logic       beat_valid_i,
    output logic       beat_ready_o,
    input  block_row_t beat_row_i,
    input  block_col_t beat_col_i,
    input  shift_t     beat_shift_i,
    input  logic       beat_row_last_i,
    input  logic       beat_last_i,

    // Entries in processing order, each at its list address
    output logic                       out_valid_o,
    output logic       [CircAddrW-1:0] out_addr_o,
    output block_col_t                 out_col_o,
    output shift_t                     out_shift_o,
    output logic                       out_last_o,

    output logic busy_o
);

  localparam int unsigned NumBanks = 3;
  localparam int unsigned NumGroups = 3;
  localparam int unsigned BankW = 2;

  // Row 0 stays in its own bank until the last row is in, because its order
  // depends on the last two rows. The other rows alternate between banks 0 and 1.
  localparam logic [BankW-1:0] HoldBank = BankW'(2);

  typedef logic [MaxCols-1:0] col_set_t;
  typedef col_set_t [NumGroups-1:0] row_masks_t;

  // Keep the lowest set bit
  function automatic col_set_t lowest_one(col_set_t set);
    col_set_t below;
    below = set << 1;
    for (int unsigned step = 1; step < MaxCols; step *= 2) begin
      below |= below << step;
    end
    return set & ~below;
  endfunction

  function automatic block_col_t encode(col_set_t onehot);
    block_col_t col = '0;
    for (int unsigned c = 0; c < MaxCols; c++) begin
      if (onehot[c]) begin
        col |= BlockColW'(c);
      end
    end
    return col;
  endfunction

  // Split a row by the two block rows processed before it
  function automatic row_masks_t split_row(col_set_t row, col_set_t previous, col_set_t earlier);
    row_masks_t masks;
    masks[GroupFresh]  = row & ~previous;
    masks[GroupRecent] = row & previous & ~earlier;
    masks[GroupOlder]  = row & previous & earlier;
    return masks;
  endfunction

  bank_state_e [NumBanks-1:0] state_q;
  row_masks_t [NumBanks-1:0] mask_q;
  logic [NumBanks-1:0][DegW-1:0] count_q;
  logic [NumBanks-1:0][CircAddrW-1:0] base_q;

  // Take each row into a free bank
  logic first_row_q;
  logic row_open_q;
  logic fill_turn_q;
  logic [BankW-1:0] fill_bank_q;
  block_row_t row_q;
  logic [CircAddrW-1:0] intake_addr_q;
  col_set_t previous_q;
  col_set_t earlier_q;

  logic [BankW-1:0] target_bank;
  logic [BankW-1:0] beat_bank;
  logic beat_fire;
  logic allocate;

  assign target_bank = first_row_q ? HoldBank : BankW'(fill_turn_q);
  assign beat_ready_o = row_open_q || state_q[target_bank] == BankFree;
  assign beat_fire = beat_valid_i && beat_ready_o;
  assign allocate = beat_fire && !row_open_q;
  assign beat_bank = row_open_q ? fill_bank_q : target_bank;

  // Register the beat, then close its row and, after the last row, row 0
  logic in_valid_q;
  logic [BankW-1:0] in_bank_q;
  block_col_t in_col_q;
  shift_t in_shift_q;
  logic in_row_last_q;
  logic in_last_q;
  logic done_valid_q;
  logic [BankW-1:0] done_bank_q;
  logic done_final_q;
  logic final_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      first_row_q <= 1'b1;
      row_open_q <= 1'b0;
      fill_turn_q <= 1'b0;
      fill_bank_q <= '0;
      row_q <= '0;
      intake_addr_q <= '0;
      in_valid_q <= 1'b0;
      done_valid_q <= 1'b0;
      final_q <= 1'b0;
    end else begin
      in_valid_q <= beat_fire;
      done_valid_q <= in_valid_q && in_row_last_q;
      final_q <= done_valid_q && done_final_q;

      if (start_i) begin
        first_row_q <= 1'b1;
        row_open_q <= 1'b0;
        fill_turn_q <= 1'b0;
        intake_addr_q <= '0;
      end else if (beat_fire) begin
        intake_addr_q <= intake_addr_q + 1'b1;
        row_open_q <= !beat_row_last_i;
        row_q <= beat_row_i;
        if (allocate) begin
          first_row_q <= 1'b0;
          fill_bank_q <= target_bank;
          if (!first_row_q) begin
            fill_turn_q <= !fill_turn_q;
          end
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (beat_fire) begin
      in_bank_q <= beat_bank;
      in_col_q <= beat_col_i;
      in_shift_q <= beat_shift_i;
      in_row_last_q <= beat_row_last_i;
      in_last_q <= beat_last_i;
    end
    if (in_valid_q) begin
      done_bank_q  <= in_bank_q;
      done_final_q <= in_last_q;
    end
  end

  // Emit one entry a cycle from the bank being emitted
  logic emit_active_q;
  logic [BankW-1:0] emit_bank_q;
  logic [CircAddrW-1:0] emit_addr_q;

  row_masks_t emit_mask;
  row_masks_t emit_lowest;
  logic [NumGroups-1:0] group_any;
  logic [NumGroups-1:0] group_pick;
  row_masks_t pick_clear;
  col_set_t pick_onehot;
  logic pick;
  logic pick_end;
  logic next_valid;
  logic [BankW-1:0] next_bank;
  logic emit_take;

  always_comb begin
    emit_mask   = mask_q[emit_bank_q];
    pick_onehot = '0;
    for (int unsigned g = 0; g < NumGroups; g++) begin
      group_any[g]   = |emit_mask[g];
      emit_lowest[g] = lowest_one(emit_mask[g]);
    end

    // Take the first group with entries left
    group_pick[GroupFresh] = group_any[GroupFresh];
    group_pick[GroupRecent] = group_any[GroupRecent] && !group_any[GroupFresh];
    group_pick[GroupOlder] = group_any[GroupOlder] && !group_any[GroupRecent] &&
        !group_any[GroupFresh];
    for (int unsigned g = 0; g < NumGroups; g++) begin
      pick_clear[g] = group_pick[g] ? emit_lowest[g] : '0;
      pick_onehot |= pick_clear[g];
    end
  end

  assign pick = emit_active_q;
  assign pick_end = pick && count_q[emit_bank_q] == DegW'(1);

  // Pick the next bank, row 0 last
  always_comb begin
    next_valid = 1'b1;
    if (state_q[0] == BankReady) begin
      next_bank = BankW'(0);
    end else if (state_q[1] == BankReady) begin
      next_bank = BankW'(1);
    end else begin
      next_bank  = HoldBank;
      next_valid = state_q[HoldBank] == BankReady;
    end
  end

  assign emit_take = next_valid && (!emit_active_q || pick_end);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      emit_active_q <= 1'b0;
      emit_bank_q   <= '0;
    end else if (emit_take) begin
      emit_active_q <= 1'b1;
      emit_bank_q   <= next_bank;
    end else if (pick_end) begin
      emit_active_q <= 1'b0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (emit_take) begin
      emit_addr_q <= base_q[next_bank];
    end else if (pick) begin
      emit_addr_q <= emit_addr_q + 1'b1;
    end
  end

  // Track bank state, masks and entry counts
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int unsigned b = 0; b < NumBanks; b++) begin
        state_q[b] <= BankFree;
      end
      mask_q <= '0;
      count_q <= '0;
      previous_q <= '0;
      earlier_q <= '0;
    end else begin
      if (start_i) begin
        previous_q <= '0;
        earlier_q  <= '0;
      end else if (done_valid_q) begin
        previous_q <= mask_q[done_bank_q][GroupFresh];
        earlier_q  <= previous_q;
      end

      for (int unsigned b = 0; b < NumBanks; b++) begin
        unique case (state_q[b])
          BankFree: begin
            if (allocate && target_bank == BankW'(b)) begin
              state_q[b] <= BankFill;
            end
          end
          BankFill: begin
            if (in_valid_q && in_bank_q == BankW'(b)) begin
              mask_q[b][GroupFresh][in_col_q] <= 1'b1;
              count_q[b] <= count_q[b] + 1'b1;
            end
            if (done_valid_q && done_bank_q == BankW'(b)) begin
              if (BankW'(b) == HoldBank) begin
                state_q[b] <= BankHold;
              end else begin
                state_q[b] <= BankReady;
                mask_q[b]  <= split_row(mask_q[b][GroupFresh], previous_q, earlier_q);
              end
            end
          end
          BankHold: begin
            if (final_q) begin
              state_q[b] <= BankReady;
              mask_q[b]  <= split_row(mask_q[b][GroupFresh], previous_q, earlier_q);
            end
          end
          BankReady: begin
            if (emit_take && next_bank == BankW'(b)) begin
              state_q[b] <= BankEmit;
            end
          end
          BankEmit: begin
            if (pick && emit_bank_q == BankW'(b)) begin
              mask_q[b]  <= mask_q[b] & ~pick_clear;
              count_q[b] <= count_q[b] - 1'b1;
              if (pick_end) begin
                state_q[b] <= BankFree;
              end
            end
          end
        endcase
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (allocate) begin
      base_q[target_bank] <= intake_addr_q;
    end
  end

  // Look up each emitted column in its bank's shift table
  logic s1_valid_q;
  logic [BankW-1:0] s1_bank_q;
  block_col_t s1_col_q;
  logic [CircAddrW-1:0] s1_addr_q;
  logic s1_last_q;
  logic s2_valid_q;
  logic [BankW-1:0] s2_bank_q;
  block_col_t s2_col_q;
  logic [CircAddrW-1:0] s2_addr_q;
  logic s2_last_q;
  shift_t [NumBanks-1:0] shift_rdata;

  for (genvar b = 0; b < NumBanks; b++) begin : g_shift
    ks_ram_1r1w #(
        .WIDTH(ShiftW),
        .DEPTH(MaxCols)
    ) u_shift (
        .clk_i  (clk_i),
        .rst_ni (rst_ni),
        .we_i   (in_valid_q && in_bank_q == BankW'(b)),
        .waddr_i(in_col_q),
        .wdata_i(in_shift_q),
        .re_i   (s1_valid_q && s1_bank_q == BankW'(b)),
        .raddr_i(s1_col_q),
        .rdata_o(shift_rdata[b])
    );
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s1_valid_q <= 1'b0;
      s2_valid_q <= 1'b0;
    end else begin
      s1_valid_q <= pick;
      s2_valid_q <= s1_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (pick) begin
      s1_bank_q <= emit_bank_q;
      s1_col_q  <= encode(pick_onehot);
      s1_addr_q <= emit_addr_q;
      s1_last_q <= pick_end && emit_bank_q == HoldBank;
    end
    if (s1_valid_q) begin
      s2_bank_q <= s1_bank_q;
      s2_col_q  <= s1_col_q;
      s2_addr_q <= s1_addr_q;
      s2_last_q <= s1_last_q;
    end
  end

  assign out_valid_o = s2_valid_q;
  assign out_addr_o  = s2_addr_q;
  assign out_col_o   = s2_col_q;
  assign out_shift_o = shift_rdata[s2_bank_q];
  assign out_last_o  = s2_last_q;

  logic banks_free;
  always_comb begin
    banks_free = 1'b1;
    for (int unsigned b = 0; b < NumBanks; b++) begin
      banks_free &= state_q[b] == BankFree;
    end
  end

  assign busy_o = !banks_free || row_open_q || in_valid_q || done_valid_q || final_q ||
      s1_valid_q || s2_valid_q;

  // Check beat order
  `KS_ASSERT(beat_wait_stable_a,
             beat_valid_i && !beat_ready_o |=> beat_valid_i && $stable
             ({beat_row_i, beat_col_i, beat_shift_i, beat_row_last_i, beat_last_i}))
  `KS_ASSERT(beat_row_order_a,
             beat_fire |-> beat_row_i == (row_open_q ? row_q : first_row_q ? '0 : row_q + 1'b1))
  `KS_ASSERT(beat_last_row_a, beat_fire && beat_last_i |-> beat_row_last_i)
  `KS_ASSERT(start_idle_a, start_i |-> !busy_o)
  `KS_ASSERT(column_range_a, in_valid_q |-> 32'(in_col_q) < MaxCols)
  `KS_ASSERT(column_once_a, in_valid_q |-> !mask_q[in_bank_q][GroupFresh][in_col_q])

  // Check that every row emits exactly the entries it received
  for (genvar b = 0; b < NumBanks; b++) begin : g_check
    `KS_ASSERT(free_empty_a, state_q[b] == BankFree |-> count_q[b] == '0 && mask_q[b] == '0)
    `KS_ASSERT(ready_count_a,
               state_q[b] == BankReady |-> count_q[b] != '0 && 32'($countones(
                   mask_q[b]
               )) == 32'(count_q[b]))
    `KS_ASSERT(groups_apart_a,
               state_q[b] == BankReady |-> (mask_q[b][GroupFresh] & mask_q[b][
               GroupRecent]) == '0 && (mask_q[b][GroupFresh] & mask_q[b][GroupOlder]) == '0 && (
               mask_q[b][GroupRecent] & mask_q[b][GroupOlder]) == '0)
  end
  `KS_ASSERT(pick_one_a, pick |-> $onehot(pick_onehot))
  `KS_ASSERT(pick_end_empty_a, pick |-> pick_end == ((emit_mask & ~pick_clear) == '0))
  `KS_ASSERT(emit_bank_a, pick |-> state_q[emit_bank_q] == BankEmit)
  `KS_ASSERT(
      hold_last_a,
      pick && pick_end && emit_bank_q == HoldBank |-> !row_open_q && !in_valid_q && !done_valid_q && state_q[0] == BankFree && state_q[1] == BankFree)
  `KS_ASSERT(out_range_a, out_valid_o |-> 32'(out_addr_o) < 32'(intake_addr_q))

  `KS_COVER(bank_wait_c, beat_valid_i && !beat_ready_o)
  `KS_COVER(single_entry_row_c, emit_take && count_q[next_bank] == DegW'(1))
  `KS_COVER(full_row_c, done_valid_q && 32'(count_q[done_bank_q]) == MaxCols)
  `KS_COVER(row_zero_behind_c, emit_take && next_bank == HoldBank && emit_active_q)

endmodule
