// Encoder column gearbox

`include "ks_assert.svh"

module ks_enc_gear
  import ks_pkg::*;
  import ks_enc_core_pkg::*;
#(
    parameter int unsigned MAX_Z = 256
) (
    input logic clk_i,
    input logic rst_ni,

    // Job being cut, taken when its last column leaves
    input  logic       job_valid_i,
    output logic       job_ready_o,
    input  enc_bound_t job_i,

    // Payload beats
    input  logic      beat_valid_i,
    output logic      beat_ready_o,
    input  enc_beat_t beat_i,

    // Block columns to the accumulator
    output logic                     col_valid_o,
    input  logic                     col_ready_i,
    output enc_col_tag_t             col_tag_o,
    output logic         [MAX_Z-1:0] col_data_o,

    // Payload's last beat to the merge queue
    output logic       merge_push_o,
    input  logic       merge_room_i,
    output enc_merge_t merge_o
);

  localparam int unsigned Slots = 2;
  localparam int unsigned ZWords = MAX_Z / WordW;
  localparam int unsigned WindowWords = Slots * BeatWords;
  localparam int unsigned SlotCountW = $clog2(Slots + 1);

  typedef logic [SlotCountW-1:0] slot_count_t;

  // Two-beat window
  beat_t        [Slots-1:0] slot_q;
  logic         [Slots-1:0] slot_last_q;
  beat_t        [Slots-1:0] slot_d;
  logic         [Slots-1:0] slot_last_d;
  slot_count_t              count_q;
  slot_count_t              count_d;
  logic                     ready_q;

  // Position of the next column
  word_index_t              off_q;
  block_col_t               col_q;

  // Column output register
  logic                     col_valid_q;
  enc_col_tag_t             col_tag_q;
  logic         [MAX_Z-1:0] col_data_q;

  word_count_t              z_words;
  word_sum_t                col_end;
  logic                     straddle;
  slot_count_t              need;
  block_col_t               last_col_index;
  logic                     last_col;
  logic                     out_free;
  logic                     emit;
  slot_count_t              pops;
  logic                     push;

  // Measure the next column against the window
  assign z_words = word_count_t'(job_i.job.geom.z >> $clog2(WordW));
  assign col_end = word_sum_t'(off_q) + word_sum_t'(z_words);
  assign straddle = col_end > word_sum_t'(BeatWords);
  assign need = straddle ? slot_count_t'(2) : slot_count_t'(1);
  assign last_col_index = job_i.job.geom.nb - block_col_t'(job_i.job.geom.mb) - 1'b1;
  assign last_col = col_q == last_col_index;
  assign out_free = !col_valid_q || col_ready_i;
  assign emit = job_valid_i && count_q >= need && out_free && (!last_col || merge_room_i);
  assign push = beat_valid_i && ready_q;

  // Free the beats the column used up, and at a job's end also the beat
  // with its padding
  always_comb begin
    pops = '0;
    if (emit) begin
      if (last_col) begin
        pops = need;
      end else if (col_end >= word_sum_t'(BeatWords)) begin
        pops = slot_count_t'(1);
      end
    end
  end

  // Shift the window and append the incoming beat
  always_comb begin
    for (int unsigned i = 0; i < Slots; i++) begin
      slot_d[i] = slot_q[i];
      slot_last_d[i] = slot_last_q[i];
      if (i + 32'(pops) < 32'(count_q) && i + 32'(pops) < Slots) begin
        slot_d[i] = slot_q[i+32'(pops)];
        slot_last_d[i] = slot_last_q[i+32'(pops)];
      end else if (i + 32'(pops) == 32'(count_q)) begin
        slot_d[i] = beat_i.data;
        slot_last_d[i] = beat_i.last;
      end
    end
  end

  assign count_d = count_q - pops + slot_count_t'(push);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      count_q <= '0;
      ready_q <= 1'b0;
      off_q <= '0;
      col_q <= '0;
      col_valid_q <= 1'b0;
    end else begin
      count_q <= count_d;
      ready_q <= count_d < slot_count_t'(Slots);
      if (emit) begin
        col_valid_q <= 1'b1;
        if (last_col) begin
          off_q <= '0;
          col_q <= '0;
        end else begin
          off_q <= word_index_t'(col_end);
          col_q <= col_q + 1'b1;
        end
      end else if (col_ready_i) begin
        col_valid_q <= 1'b0;
      end
    end
  end

  // Cut the column from the window
  logic [WindowWords-1:0][WordW-1:0] window;
  logic [ZWords-1:0][WordW-1:0] cut;

  assign window = {slot_q[1], slot_q[0]};
  for (genvar o = 0; o < ZWords; o++) begin : g_cut
    assign cut[o] = window[32'(off_q)+o];
  end

  always_ff @(posedge clk_i) begin
    slot_q <= slot_d;
    slot_last_q <= slot_last_d;
    if (emit) begin
      col_data_q <= cut;
      col_tag_q <= '{
          first: col_q == '0,
          last: last_col,
          col: col_q,
          copy: job_i.copy,
          profile: job_i.job.profile,
          gen: job_i.job.gen,
          geom: job_i.job.geom,
          parity: job_i.job.parity
      };
    end
  end

  assign beat_ready_o = ready_q;
  assign job_ready_o = emit && last_col;
  assign col_valid_o = col_valid_q;
  assign col_tag_o = col_tag_q;
  assign col_data_o = col_data_q;

  // Keep the beat that holds bit K - 1, with the offset of bit K in it
  assign merge_push_o = emit && last_col;
  assign merge_o = '{k_word: word_index_t'(col_end), data: straddle ? slot_q[1] : slot_q[0]};

  // Check the job's geometry while it is cut
  `KS_ASSERT(z_grain_a, job_valid_i |-> job_i.job.geom.z[$clog2(WordW)-1:0] == '0)
  `KS_ASSERT(z_range_a,
             job_valid_i |-> job_i.job.geom.z >= z_t'(2 * WordW) && 32'(job_i.job.geom.z) <= MAX_Z)
  `KS_ASSERT(payload_cols_a, job_valid_i |-> job_i.job.geom.nb > block_col_t'(job_i.job.geom.mb))

  // Check the handshakes and the window
  `KS_ASSERT(beat_stable_a, beat_valid_i && !beat_ready_o |=> beat_valid_i && $stable(beat_i))
  `KS_ASSERT(col_stable_a, col_valid_o && !col_ready_i |=> col_valid_o && $stable(col_tag_o)
                           && $stable(col_data_o))
  `KS_ASSERT(count_bound_a, 32'(count_q) <= Slots)
  `KS_ASSERT(pop_held_a, 32'(pops) <= 32'(count_q))
  `KS_ASSERT(push_room_a, push |-> 32'(count_q) - 32'(pops) < Slots)
  `KS_ASSERT_KNOWN(beat_ready_known_a, beat_ready_o)
  `KS_ASSERT_KNOWN(col_valid_known_a, col_valid_o)

  // Check that last marks exactly the beat with bit K - 1 and that the
  // payload is zero from bit K up
  for (genvar i = 0; i < Slots; i++) begin : g_last_check
    `KS_ASSERT(beat_last_a, 32'(pops) > i |-> slot_last_q[i] == (last_col && 32'(pops) == i + 1))
  end
  `KS_ASSERT(
      merge_padding_a,
      merge_push_o && merge_o.k_word != '0 |-> (merge_o.data >> (WordW * 32'(merge_o.k_word))) == '0)

`ifndef KS_ASSERT_OFF
  // Count the payload beats of each job: ceil(K / 256)
  localparam int unsigned BeatCountW = BeatIndexW + 1;
  logic [BeatCountW-1:0] job_beats_q;
  logic [BeatCountW-1:0] job_beats_expected;

  assign job_beats_expected = BeatCountW'((32'(job_i.job.geom.nb - block_col_t'(job_i.job.geom.mb))
      * 32'(job_i.job.geom.z) + BeatW - 1) / BeatW);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      job_beats_q <= '0;
    end else if (emit && last_col) begin
      job_beats_q <= '0;
    end else begin
      job_beats_q <= job_beats_q + BeatCountW'(pops);
    end
  end

  `KS_ASSERT(payload_beats_a,
             emit && last_col |-> job_beats_q + BeatCountW'(pops) == job_beats_expected)
`endif

  // Cover a column across two beats and a job that ends on one
  `KS_COVER(straddle_c, emit && straddle)
  `KS_COVER(straddle_last_c, emit && straddle && last_col)
  `KS_COVER(beat_aligned_end_c, emit && last_col && col_end == word_sum_t'(BeatWords))

endmodule
