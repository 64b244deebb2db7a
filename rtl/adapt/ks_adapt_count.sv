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

  // Register stages inside each population count
  localparam int unsigned CountPipe = 2;

  // Select the payload bits of each soft index
  beat_t payload;
  beat_t [NumSoftIndex-1:0] index_bits;
  beat_t [NumSoftIndex-1:0] index_ones;

  for (genvar j = 0; j < BeatW; j++) begin : g_bit
    logic [SoftIndexW-1:0] index;

    assign payload[j] = BeatBitsW'(j) < beat_bits_i;
    for (genvar p = 0; p < IndexPlanes; p++) begin : g_plane
      assign index[p] = beat_index_i[p][j];
    end

    for (genvar i = 0; i < NumSoftIndex; i++) begin : g_index
      assign index_bits[i][j] = payload[j] && index == SoftIndexW'(i);
      assign index_ones[i][j] = index_bits[i][j] && beat_data_i[j];
    end
  end

  // Count each selection over two register stages
  beat_counts_t beat_counts;

  for (genvar i = 0; i < NumSoftIndex; i++) begin : g_count
    ks_popcount #(
        .WIDTH(BeatW),
        .PIPE (CountPipe)
    ) u_bits (
        .clk_i  (clk_i),
        .data_i (index_bits[i]),
        .count_o(beat_counts.bits[i])
    );

    ks_popcount #(
        .WIDTH(BeatW),
        .PIPE (CountPipe)
    ) u_ones (
        .clk_i  (clk_i),
        .data_i (index_ones[i]),
        .count_o(beat_counts.ones[i])
    );
  end

  // Follow the beat through the count stages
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

  // Checks
  `KS_ASSERT(bits_bound_a, beat_valid_i |-> 32'(beat_bits_i) <= BeatW && beat_bits_i != '0)
  for (genvar i = 0; i < NumSoftIndex; i++) begin : g_check
    `KS_ASSERT(ones_within_bits_a, count_valid |-> beat_counts.ones[i] <= beat_counts.bits[i])
    `KS_ASSERT(no_wrap_a,
               count_valid |-> 32'(base.bits[i]) + 32'(beat_counts.bits[i]) < (1 << FrameCountW))
  end
  `KS_ASSERT_KNOWN(done_known_a, done_valid_o)
  `KS_ASSERT_KNOWN(counts_known_a, done_valid_o ? counts_o : '0)

endmodule
