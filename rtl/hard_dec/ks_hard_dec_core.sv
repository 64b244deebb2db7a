// Hard decoder bit-flipping core

`include "ks_assert.svh"

module ks_hard_dec_core
  import ks_pkg::*;
#(
    parameter int unsigned LANES = 256,
    localparam int unsigned ColAddrW = $clog2(MaxCols),
    localparam int unsigned LaneCountW = $clog2(LANES + 1)
) (
    input logic clk_i,
    input logic rst_ni,

    // Frame start, with the set's geometry and initial syndrome state
    input  logic                              start_i,
    output logic                              busy_o,
    input  z_t                                z_i,
    input  logic [BlockColW-1:0]              nb_i,
    input  logic [          1:0]              groups_i,
    input  logic                              init_zero_i,
    input  logic [    SyndW-1:0]              init_weight_i,
    input  logic [    IterW-1:0]              max_iter_i,
    input  logic [  MaxRows-1:0][ThreshW-1:0] thresh_i,

    // Frame set ports
    output logic                   map_re_o,
    output logic    [ColAddrW-1:0] map_raddr_o,
    input  colmap_t                map_rdata_i,

    output logic                bits_re_o,
    output logic [ColAddrW-1:0] bits_raddr_o,
    input  logic [   LANES-1:0] x_rdata_i,
    input  logic [   LANES-1:0] y_rdata_i,

    output logic                x_we_o,
    output logic [ColAddrW-1:0] x_waddr_o,
    output logic [   LANES-1:0] x_wdata_o,

    input  logic [MaxRows-1:0][LANES-1:0] synd_i,
    output logic                          fold_o,
    output logic [MaxRows-1:0][LANES-1:0] delta_o,

    // Outcome, held until taken
    output logic             done_valid_o,
    input  logic             done_ready_i,
    output logic             converged_o,
    output logic [IterW-1:0] iterations_o,
    output logic [CorrW-1:0] corrected_o,
    output logic [SyndW-1:0] final_weight_o
);

  localparam int unsigned ZLaneW = $clog2(LANES + 1);
  localparam int unsigned ShiftLaneW = $clog2(LANES);
  localparam int unsigned LaneUnits = LANES / 16;
  localparam int unsigned Circ = MaxCircPerCol;
  localparam int unsigned EntryIdxW = $clog2(MaxRows + MaxCircPerCol);
  localparam int unsigned SumW = $clog2(MaxRows + 2);
  localparam int unsigned ReplayMax = 6;
  localparam int unsigned FlipDepth = 4;
  localparam int unsigned CountPipe = 2;
  localparam logic [3:0] RelaxMax = 4'd15;

  typedef enum logic [2:0] {
    CoreIdle,
    CoreRun,
    CoreDrain,
    CoreCheck,
    CoreWeight,
    CoreDone
  } core_state_e;

  // One issued group of up to four circulants of a block column
  typedef struct packed {
    logic                  first;
    logic                  last;
    logic [ColAddrW-1:0]   col;
    logic                  checked;
    logic [ThreshW-1:0]    thresh;
    logic [Circ-1:0]       mask;
    block_row_t [Circ-1:0] row;
    shift_t [Circ-1:0]     shift;
  } group_t;

  function automatic logic [1:0] col_groups(logic [DegreeW-1:0] degree);
    if (degree > DegreeW'(2 * Circ)) begin
      return 2'd3;
    end else if (degree > DegreeW'(Circ)) begin
      return 2'd2;
    end
    return 2'd1;
  endfunction

  core_state_e state_q;
  logic [ZLaneW-1:0] z_q;
  logic [BlockColW-1:0] nb_q;
  logic [2:0] replay_q;
  logic [IterW-1:0] max_iter_q;
  logic [MaxRows-1:0][ThreshW-1:0] thresh_q;
  logic [3:0] relax_q;
  logic [IterW-1:0] iter_q;
  logic first_iter_q;
  logic [LANES-1:0] lane_mask_q;

  // Issue one group a cycle, reading the column map a cycle ahead

  logic [ColAddrW-1:0] col_q;
  logic [1:0] grp_q;
  logic fresh_q;
  colmap_t entry_q;
  colmap_t entry;
  logic issue;
  logic issue_last;
  logic iter_issued;
  logic map_read;
  logic [ColAddrW-1:0] map_addr;
  group_t issued;
  logic issued_valid;
  logic continue_iter;
  logic finish_zero;
  logic finish_limit;
  logic finish_cycle;
  logic cycle_found;
  logic start_iter;
  logic flipped_q;
  logic [MaxRows-1:0] row_nonzero_q;
  logic synd_zero;
  logic drained;

  assign entry = fresh_q ? map_rdata_i : entry_q;
  assign synd_zero = row_nonzero_q == '0;
  assign continue_iter = state_q == CoreCheck && !synd_zero && iter_q != max_iter_q &&
      !finish_cycle;
  assign finish_zero = state_q == CoreCheck && synd_zero;
  assign finish_limit = state_q == CoreCheck && !synd_zero && (iter_q == max_iter_q || finish_cycle);

  // A frame whose flips repeat those of the iteration before alternates between two words
  // until the limit, so it fails at once when the limit falls on the word it holds
  assign finish_cycle = state_q == CoreCheck && !synd_zero && cycle_found &&
      max_iter_q[0] == iter_q[0];
  assign issue = state_q == CoreRun || continue_iter;
  assign issued_valid = issue;
  assign issue_last = grp_q == col_groups(entry.degree) - 2'd1;
  assign iter_issued = issue && issue_last && col_q == ColAddrW'(nb_q - 1'b1);

  // Build the group from the column entry
  always_comb begin
    logic [ThreshW-1:0] base;
    issued = '0;
    issued.first = grp_q == '0;
    issued.last = issue_last;
    issued.col = col_q;
    issued.checked = entry.degree != '0;
    base = '0;
    for (int unsigned d = 1; d <= MaxRows; d++) begin
      if (entry.degree == DegreeW'(d)) begin
        base = thresh_q[d-1];
      end
    end
    issued.thresh = base > ThreshW'(relax_q) ? base - ThreshW'(relax_q) : ThreshW'(1);
    for (int unsigned k = 0; k < Circ; k++) begin
      logic [EntryIdxW-1:0] idx;
      idx = EntryIdxW'(grp_q) * EntryIdxW'(Circ) + EntryIdxW'(k);
      issued.mask[k] = issue && idx < EntryIdxW'(entry.degree);
      if (idx < EntryIdxW'(MaxRows)) begin
        issued.row[k]   = entry.row[idx];
        issued.shift[k] = issued.mask[k] ? entry.shift[idx] : '0;
      end
    end
  end

  // Read the next column's map entry in the cycle its predecessor issues its last group
  always_comb begin
    map_read = 1'b0;
    map_addr = '0;
    if (state_q == CoreIdle && start_i) begin
      map_read = 1'b1;
    end else if (issue && issue_last && !iter_issued) begin
      map_read = 1'b1;
      map_addr = col_q + 1'b1;
    end else if (state_q == CoreDrain && drained) begin
      map_read = 1'b1;
    end
  end

  assign map_re_o = map_read;
  assign map_raddr_o = map_addr;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      col_q   <= '0;
      grp_q   <= '0;
      fresh_q <= 1'b0;
    end else begin
      fresh_q <= map_read;
      if (map_read) begin
        col_q <= map_addr;
        grp_q <= '0;
      end else if (issue) begin
        grp_q <= grp_q + 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (fresh_q) begin
      entry_q <= map_rdata_i;
    end
  end

  // Select, align, count and decide

  logic [ReplayMax-1:0] line_valid_q;
  group_t [ReplayMax-1:0] line_q;
  // Each stage reads only some fields of its group
  /* verilator lint_off UNUSEDSIGNAL */
  group_t t1;
  group_t t2;
  group_t t3;
  /* verilator lint_on UNUSEDSIGNAL */
  logic t1_valid;
  logic t2_valid;
  logic t3_valid;

  // Carry every group down a delay line; its length is the replay distance
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      line_valid_q <= '0;
    end else begin
      line_valid_q[0] <= issued_valid;
      for (int unsigned i = 1; i < ReplayMax; i++) begin
        line_valid_q[i] <= line_valid_q[i-1] && 3'(i) < replay_q;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    line_q <= {line_q[ReplayMax-2:0], issued};
  end

  assign t1 = line_q[0];
  assign t2 = line_q[1];
  assign t3 = line_q[2];
  assign t1_valid = line_valid_q[0];
  assign t2_valid = line_valid_q[1];
  assign t3_valid = line_valid_q[2];

  // Align the syndrome rows of the group to the column
  logic [Circ-1:0][LANES-1:0] synd_rows;
  logic [Circ-1:0][LANES-1:0] aligned;

  always_comb begin
    for (int unsigned k = 0; k < Circ; k++) begin
      synd_rows[k] = '0;
      if (t1_valid && t1.mask[k]) begin
        synd_rows[k] = synd_i[t1.row[k]];
      end
    end
  end

  for (genvar k = 0; k < Circ; k++) begin : g_inverse
    ks_cshift #(
        .LANES(LANES),
        .LEFT (1'b1),
        .PIPE (1)
    ) u_shift (
        .clk_i  (clk_i),
        .rst_ni (rst_ni),
        .z_i    (z_q),
        .shift_i(ShiftLaneW'(t1.shift[k])),
        .data_i (synd_rows[k]),
        .data_o (aligned[k])
    );
  end

  // Count unsatisfied checks per lane over the column's groups
  logic [LANES-1:0][SumW-1:0] unsat_q;
  logic [LANES-1:0][SumW-1:0] unsat_d;

  always_comb begin
    for (int unsigned j = 0; j < LANES; j++) begin
      unsat_d[j] = t2.first ? '0 : unsat_q[j];
      for (int unsigned k = 0; k < Circ; k++) begin
        unsat_d[j] = unsat_d[j] + SumW'(aligned[k][j]);
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (t2_valid) begin
      unsat_q <= unsat_d;
    end
  end

  assign bits_re_o = t2_valid && t2.last;
  assign bits_raddr_o = t2.col;

  // Flip where the energy reaches the column's threshold
  logic [LANES-1:0] flip;
  logic [LANES-1:0] x_cur;
  logic decide;

  assign decide = t3_valid && t3.last;
  assign x_cur  = first_iter_q ? y_rdata_i : x_rdata_i;

  always_comb begin
    for (int unsigned j = 0; j < LANES; j++) begin
      flip[j] = t3.checked && lane_mask_q[j] &&
          {1'b0, unsat_q[j]} + (SumW + 1)'(x_cur[j] ^ y_rdata_i[j]) >= (SumW + 1)'(t3.thresh);
    end
  end

  logic t4_valid_q;
  logic [ColAddrW-1:0] t4_col_q;
  logic [LANES-1:0] x_new_q;
  logic [LANES-1:0] differ_q;
  logic t4_flipped_q;
  logic [LANES-1:0] flip_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      t4_valid_q <= 1'b0;
    end else begin
      t4_valid_q <= decide;
    end
  end

  always_ff @(posedge clk_i) begin
    if (decide) begin
      t4_col_q <= t3.col;
      x_new_q <= x_cur ^ flip;
      differ_q <= x_cur ^ flip ^ y_rdata_i;
      t4_flipped_q <= |flip;
      flip_q <= flip;
    end
  end

  assign x_we_o = t4_valid_q;
  assign x_waddr_o = t4_col_q;
  assign x_wdata_o = x_new_q;

  // Compare each column's flips with those of the iteration before
  logic [LANES-1:0] last_flip;
  logic [LANES-1:0] last_flip_q;
  logic same_valid_q;
  logic same_q;
  logic same_iter_q;

  ks_ram_1r1w #(
      .WIDTH(LANES),
      .DEPTH(MaxCols)
  ) u_last_flips (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .we_i   (t4_valid_q),
      .waddr_i(t4_col_q),
      .wdata_i(flip_q),
      .re_i   (bits_re_o),
      .raddr_i(bits_raddr_o),
      .rdata_o(last_flip)
  );

  always_ff @(posedge clk_i) begin
    if (decide) begin
      last_flip_q <= last_flip;
    end
    same_q <= flip_q == last_flip_q;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      same_valid_q <= 1'b0;
      same_iter_q  <= 1'b0;
    end else begin
      same_valid_q <= t4_valid_q;
      if (start_iter) begin
        same_iter_q <= 1'b1;
      end else if (same_valid_q && !same_q) begin
        same_iter_q <= 1'b0;
      end
    end
  end

  // The flips of the first iteration have nothing to repeat
  assign cycle_found = same_iter_q && flipped_q && !first_iter_q;

  // Count bits that differ from the channel word, for the iteration's result
  logic [LaneCountW-1:0] differ_count;
  logic [CountPipe-1:0] count_valid_q;
  logic [CorrW-1:0] corrected_q;

  ks_popcount #(
      .WIDTH(LANES),
      .PIPE (CountPipe)
  ) u_differ_count (
      .clk_i  (clk_i),
      .data_i (differ_q),
      .count_o(differ_count)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      count_valid_q <= '0;
      flipped_q <= 1'b0;
    end else begin
      count_valid_q <= {count_valid_q[CountPipe-2:0], t4_valid_q};
      if (start_iter) begin
        flipped_q <= 1'b0;
      end else if (t4_valid_q && t4_flipped_q) begin
        flipped_q <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (start_iter) begin
      corrected_q <= '0;
    end else if (count_valid_q[CountPipe-1]) begin
      corrected_q <= corrected_q + CorrW'(differ_count);
    end
  end

  // Replay the groups to spread the flips into the delta bank

  logic flip_push;
  logic flip_in_ready;
  logic flip_valid;
  logic flip_pop;
  logic [LANES-1:0] flip_head;
  logic [$clog2(FlipDepth+1)-1:0] flip_count;
  /* verilator lint_off UNUSEDSIGNAL */
  group_t replay;
  /* verilator lint_on UNUSEDSIGNAL */
  logic replay_valid;
  logic [Circ-1:0][LANES-1:0] spread_in;
  logic [Circ-1:0][LANES-1:0] spread;
  logic [Circ-1:0][ShiftLaneW-1:0] spread_by;
  logic f1_valid_q;
  logic [Circ-1:0] f1_mask_q;
  block_row_t [Circ-1:0] f1_row_q;
  logic [MaxRows-1:0][LANES-1:0] delta_q;

  assign flip_push = decide;
  assign replay = line_q[replay_q-1'b1];
  assign replay_valid = line_valid_q[replay_q-1'b1];
  assign flip_pop = replay_valid && replay.last;

  ks_fifo #(
      .WIDTH(LANES),
      .DEPTH(FlipDepth)
  ) u_flips (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (flip_push),
      .in_ready_o (flip_in_ready),
      .in_data_i  (flip),
      .out_valid_o(flip_valid),
      .out_ready_i(flip_pop),
      .out_data_o (flip_head),
      .count_o    (flip_count)
  );

  always_comb begin
    for (int unsigned k = 0; k < Circ; k++) begin
      spread_in[k] = replay_valid && replay.mask[k] ? flip_head : '0;
      spread_by[k] = replay_valid ? ShiftLaneW'(replay.shift[k]) : '0;
    end
  end

  for (genvar k = 0; k < Circ; k++) begin : g_forward
    ks_cshift #(
        .LANES(LANES),
        .LEFT (1'b0),
        .PIPE (1)
    ) u_shift (
        .clk_i  (clk_i),
        .rst_ni (rst_ni),
        .z_i    (z_q),
        .shift_i(spread_by[k]),
        .data_i (spread_in[k]),
        .data_o (spread[k])
    );
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      f1_valid_q <= 1'b0;
      f1_mask_q  <= '0;
    end else begin
      f1_valid_q <= replay_valid;
      f1_mask_q  <= replay_valid ? replay.mask : '0;
    end
  end

  always_ff @(posedge clk_i) begin
    f1_row_q <= replay.row;
  end

  // Accumulate the flips' checks; the bank empties when it folds into the syndrome
  logic [MaxRows-1:0][LANES-1:0] delta_change;

  always_comb begin
    for (int unsigned r = 0; r < MaxRows; r++) begin
      delta_change[r] = '0;
      for (int unsigned k = 0; k < Circ; k++) begin
        if (f1_mask_q[k] && f1_row_q[k] == block_row_t'(r)) begin
          delta_change[r] = delta_change[r] ^ spread[k];
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (start_i || fold_o) begin
      delta_q <= '0;
    end else begin
      delta_q <= delta_q ^ delta_change;
    end
  end

  assign delta_o = delta_q;

  // Iteration control

  logic weight_start;
  logic weight_busy;
  logic weight_done;
  logic [SyndW-1:0] weight;
  logic converged_q;
  logic [SyndW-1:0] final_weight_q;
  logic [CorrW-1:0] result_corrected_q;

  assign drained = line_valid_q == '0 && !f1_valid_q && !t4_valid_q && count_valid_q == '0 &&
      !same_valid_q;
  assign fold_o = state_q == CoreDrain && drained;
  assign start_iter = (state_q == CoreIdle && start_i) || continue_iter;
  assign weight_start = finish_limit;

  // Note which rows are nonzero as the delta folds in
  always_ff @(posedge clk_i) begin
    if (fold_o) begin
      for (int unsigned r = 0; r < MaxRows; r++) begin
        row_nonzero_q[r] <= |(synd_i[r] ^ delta_q[r]);
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= CoreIdle;
      z_q <= '0;
      nb_q <= '0;
      replay_q <= 3'(ReplayMax);
      max_iter_q <= '0;
      thresh_q <= '0;
      relax_q <= '0;
      iter_q <= '0;
      first_iter_q <= 1'b0;
      converged_q <= 1'b0;
      final_weight_q <= '0;
      result_corrected_q <= '0;
    end else begin
      unique case (state_q)
        CoreIdle: begin
          if (start_i) begin
            z_q <= ZLaneW'(z_i);
            nb_q <= nb_i;
            replay_q <= 3'(groups_i) + 3'd3;
            max_iter_q <= max_iter_i;
            thresh_q <= thresh_i;
            relax_q <= '0;
            iter_q <= IterW'(1);
            first_iter_q <= 1'b1;
            result_corrected_q <= '0;
            if (init_zero_i) begin
              state_q <= CoreDone;
              converged_q <= 1'b1;
              iter_q <= '0;
              final_weight_q <= '0;
            end else if (max_iter_i == '0) begin
              state_q <= CoreDone;
              converged_q <= 1'b0;
              iter_q <= '0;
              final_weight_q <= init_weight_i;
            end else begin
              state_q <= CoreRun;
            end
          end
        end
        CoreRun: begin
          if (iter_issued) begin
            state_q <= CoreDrain;
          end
        end
        CoreDrain: begin
          if (drained) begin
            state_q <= CoreCheck;
            if (!flipped_q && relax_q != RelaxMax) begin
              relax_q <= relax_q + 1'b1;
            end
          end
        end
        CoreCheck: begin
          result_corrected_q <= corrected_q;
          if (finish_zero) begin
            state_q <= CoreDone;
            converged_q <= 1'b1;
            final_weight_q <= '0;
          end else if (finish_limit) begin
            state_q <= CoreWeight;
            converged_q <= 1'b0;
            iter_q <= max_iter_q;
          end else begin
            state_q <= iter_issued ? CoreDrain : CoreRun;
            iter_q <= iter_q + 1'b1;
            first_iter_q <= 1'b0;
          end
        end
        CoreWeight: begin
          if (weight_done) begin
            state_q <= CoreDone;
            final_weight_q <= weight;
          end
        end
        CoreDone: begin
          if (done_ready_i) begin
            state_q <= CoreIdle;
          end
        end
        default: state_q <= CoreIdle;
      endcase
    end
  end

  always_ff @(posedge clk_i) begin
    if (state_q == CoreIdle && start_i) begin
      for (int unsigned u = 0; u < LaneUnits; u++) begin
        lane_mask_q[u*16+:16] <= u < 32'(z_i >> 4) ? '1 : '0;
      end
    end
  end

  ks_hard_dec_weight #(
      .LANES(LANES)
  ) u_weight (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .start_i (weight_start),
      .synd_i  (synd_i),
      .busy_o  (weight_busy),
      .done_o  (weight_done),
      .weight_o(weight)
  );

  assign busy_o = state_q != CoreIdle;
  assign done_valid_o = state_q == CoreDone;
  assign converged_o = converged_q;
  assign iterations_o = iter_q;
  assign corrected_o = result_corrected_q;
  assign final_weight_o = final_weight_q;

  // Buffers and pipeline invariants
  `KS_ASSERT(flip_space_a, flip_push |-> flip_in_ready)
  `KS_ASSERT(flip_ready_a, replay_valid |-> flip_valid)
  `KS_ASSERT(flip_bound_a, flip_count <= 3'(replay_q) - 3'd3)
  `KS_ASSERT(start_when_idle_a, start_i |-> state_q == CoreIdle)
  `KS_ASSERT(weight_idle_a, weight_start |-> !weight_busy)
  `KS_ASSERT(replay_range_a, state_q != CoreIdle |-> replay_q >= 3'd4 && replay_q <= 3'(ReplayMax))
  `KS_ASSERT(groups_fit_a, issue |-> 3'(col_groups(entry.degree)) <= replay_q - 3'd3)
  `KS_ASSERT(degree_range_a, issue |-> entry.degree <= DegreeW'(MaxRows))

  // A repeated pair of words ends a frame before its limit
  `KS_COVER(cycle_stop_c, finish_cycle && iter_q != max_iter_q)

  // A frame is never reported converged with a nonzero syndrome
  `KS_ASSERT(converged_zero_a, done_valid_o && converged_o |-> synd_i == '0)

  // The outcome holds while it waits
  logic done_held;
  logic [IterW+CorrW+SyndW:0] outcome;

  assign done_held = done_valid_o && !done_ready_i;
  assign outcome   = {converged_o, iterations_o, corrected_o, final_weight_o};

  `KS_ASSERT(done_stable_a, done_held |=> done_valid_o && $stable(outcome))

endmodule
