// LLR adaptation population counts

`include "ks_assert.svh"

module ks_adapt_count
  import ks_pkg::*;
  import ks_adapt_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input logic        beat_valid_i,
    input logic        beat_last_i,
    input beat_t       beat_data_i,
    input beat_index_t beat_index_i,
    input beat_bits_t  beat_bits_i,

    output logic          done_valid_o,
    output frame_counts_t counts_o
);

  // Each count is a tree of full adders in which every node adds its two
  // children and one more input bit as the carry in, so the tree needs no
  // half adders. The lower half of the bits are the leaves, level l takes its
  // carries from bit BeatW - (BeatW >> l) on, and the last bit is added after
  // the top level.
  localparam int unsigned NumCounts = 2 * NumSoftIndex;
  localparam int unsigned TreeLevels = $clog2(BeatW);
  localparam int unsigned Leaves = BeatW / 2;
  localparam int unsigned SplitLevel = TreeLevels / 2;
  localparam int unsigned LateBase = BeatW - (BeatW >> (SplitLevel + 1));
  localparam int unsigned LateBits = BeatW - LateBase;

  function automatic int unsigned carry_base(int unsigned level);
    return BeatW - (BeatW >> level);
  endfunction

  function automatic int unsigned total_bits(beat_count_t [NumSoftIndex-1:0] bits);
    int unsigned total = 0;
    for (int i = 0; i < NumSoftIndex; i++) begin
      total += 32'(bits[i]);
    end
    return total;
  endfunction

  // Select the payload bits of each soft index, and those decoded as 1
  beat_t payload;
  beat_t [NumCounts-1:0] select;

  for (genvar j = 0; j < BeatW; j++) begin : g_bit
    logic [SoftIndexW-1:0] index;

    assign payload[j] = BeatBitsW'(j) < beat_bits_i;
    for (genvar p = 0; p < IndexPlanes; p++) begin : g_plane
      assign index[p] = beat_index_i[p][j];
    end

    for (genvar i = 0; i < NumSoftIndex; i++) begin : g_index
      assign select[i][j] = payload[j] && index == SoftIndexW'(i);
      assign select[NumSoftIndex+i][j] = select[i][j] && beat_data_i[j];
    end
  end

  // Count each selection, with registers after level SplitLevel and at the end
  beat_count_t [NumCounts-1:0] beat_count;

  for (genvar c = 0; c < NumCounts; c++) begin : g_count
    logic [LateBits-1:0] late_q;
    beat_count_t count_q;

    always_ff @(posedge clk_i) begin
      late_q <= select[c][BeatW-1:LateBase];
    end

    for (genvar l = 0; l < TreeLevels; l++) begin : g_level
      localparam int unsigned Nodes = Leaves >> l;
      localparam int unsigned Width = l + 1;

      logic [Nodes-1:0][Width-1:0] node;
      logic [Nodes-1:0][Width-1:0] node_out;

      if (l == 0) begin : g_leaf
        assign node = select[c][Leaves-1:0];
      end else begin : g_add
        for (genvar n = 0; n < Nodes; n++) begin : g_node
          logic [Width-2:0] left;
          logic [Width-2:0] right;
          logic [Width-1:0] carry;

          assign left  = g_level[l-1].node_out[2*n];
          assign right = g_level[l-1].node_out[2*n+1];

          if (l <= SplitLevel) begin : g_early
            assign carry[0] = select[c][carry_base(l)+n];
          end else begin : g_late
            assign carry[0] = late_q[carry_base(l)+n-LateBase];
          end

          for (genvar k = 0; k < Width - 1; k++) begin : g_full_adder
            assign node[n][k] = left[k] ^ right[k] ^ carry[k];
            assign carry[k+1] = left[k] & right[k] | carry[k] & (left[k] ^ right[k]);
          end
          assign node[n][Width-1] = carry[Width-1];
        end
      end

      if (l == SplitLevel) begin : g_stage
        always_ff @(posedge clk_i) begin
          node_out <= node;
        end
      end else begin : g_pass
        assign node_out = node;
      end
    end

    always_ff @(posedge clk_i) begin
      count_q <= BeatCountW'(g_level[TreeLevels-1].node_out[0]) + BeatCountW'(late_q[LateBits-1]);
    end

    assign beat_count[c] = count_q;
  end

  beat_counts_t beat_counts;

  assign beat_counts = beat_count;

  // Follow the beat through the count stages
  localparam int unsigned CountPipe = 2;

  logic [CountPipe-1:0] valid_q;
  logic [CountPipe-1:0] last_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= '0;
      last_q  <= '0;
    end else begin
      valid_q <= {valid_q[CountPipe-2:0], beat_valid_i};
      last_q  <= {last_q[CountPipe-2:0], beat_valid_i && beat_last_i};
    end
  end

  // Add the beat to the frame, starting over after a last beat
  logic count_valid;
  logic count_last;
  logic fresh_q;
  logic done_q;
  frame_counts_t counts_q;
  frame_counts_t base;

  assign count_valid = valid_q[CountPipe-1];
  assign count_last = last_q[CountPipe-1];
  assign base = fresh_q ? '0 : counts_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fresh_q <= 1'b1;
      done_q  <= 1'b0;
    end else begin
      done_q <= count_valid && count_last;
      if (count_valid) begin
        fresh_q <= count_last;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (count_valid) begin
      for (int i = 0; i < NumSoftIndex; i++) begin
        counts_q.bits[i] <= base.bits[i] + FrameCountW'(beat_counts.bits[i]);
        counts_q.ones[i] <= base.ones[i] + FrameCountW'(beat_counts.ones[i]);
      end
    end
  end

  assign done_valid_o = done_q;
  assign counts_o = counts_q;

  `KS_ASSERT_INIT(tree_check, BeatW == (1 << TreeLevels))

  // Checks
  `KS_ASSERT(bits_bound_a, beat_valid_i |-> 32'(beat_bits_i) <= BeatW && beat_bits_i != '0)
  for (genvar i = 0; i < NumSoftIndex; i++) begin : g_check
    `KS_ASSERT(ones_within_bits_a, count_valid |-> beat_counts.ones[i] <= beat_counts.bits[i])
    `KS_ASSERT(no_wrap_a,
               count_valid |-> 32'(base.bits[i]) + 32'(beat_counts.bits[i]) < (1 << FrameCountW))
  end
  `KS_ASSERT(index_total_a, count_valid |-> total_bits(beat_counts.bits) == 32'($past(beat_bits_i,
                                                                                      CountPipe)))
  `KS_ASSERT_KNOWN(done_known_a, done_valid_o)
  `KS_ASSERT_KNOWN(counts_known_a, done_valid_o ? counts_o : '0)

endmodule
