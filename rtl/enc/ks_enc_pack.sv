// Encoder parity packer

`include "ks_assert.svh"

module ks_enc_pack
  import ks_pkg::*;
  import ks_enc_core_pkg::*;
#(
    parameter int unsigned MAX_Z = 256
) (
    input logic clk_i,
    input logic rst_ni,

    // Parity columns from the solver
    input  logic                     par_valid_i,
    output logic                     par_ready_o,
    input  enc_par_tag_t             par_tag_i,
    input  logic         [MAX_Z-1:0] par_data_i,

    // Payload's last beat of each job
    input  logic       merge_valid_i,
    output logic       merge_ready_o,
    input  enc_merge_t merge_i,

    // Codeword beats from the one holding bit K to the end of the plane
    output logic      out_valid_o,
    input  logic      out_ready_i,
    output enc_beat_t out_o
);

  localparam int unsigned ZWords = MAX_Z / WordW;
  localparam int unsigned PlaceWords = 2 * BeatWords;
  localparam int unsigned OutDepth = 2;

  typedef logic [BeatWords-1:0][WordW-1:0] beat_words_t;

  // Partial beat and the word where the next column goes
  beat_words_t acc_q;
  word_index_t pos_q;
  logic flush_q;

  logic take;
  logic out_room;
  logic push;
  enc_beat_t push_beat;

  beat_words_t merged;
  beat_words_t base;
  word_index_t start_pos;
  word_count_t z_words;
  word_sum_t col_end;
  logic beat_full;
  logic [PlaceWords-1:0][WordW-1:0] placed;
  logic [ZWords-1:0][WordW-1:0] col_words;

  assign par_ready_o = out_room && !flush_q && (!par_tag_i.first || merge_valid_i);
  assign take = par_valid_i && par_ready_o;
  assign merge_ready_o = take && par_tag_i.first;

  // Start a job from the payload bits below K of its last beat
  logic [BeatWords-1:0] merge_mask;

  assign merge_mask = (BeatWords'(1) << merge_i.k_word) - 1'b1;
  for (genvar w = 0; w < BeatWords; w++) begin : g_merge
    assign merged[w] = merge_mask[w] ? merge_i.data[w*WordW+:WordW] : '0;
  end

  assign base = par_tag_i.first ? merged : acc_q;
  assign start_pos = par_tag_i.first ? merge_i.k_word : pos_q;
  assign z_words = word_count_t'(par_tag_i.z >> $clog2(WordW));
  assign col_end = word_sum_t'(start_pos) + word_sum_t'(z_words);
  assign beat_full = col_end >= word_sum_t'(BeatWords);
  assign col_words = par_data_i;

  // Place the column at its word offset
  for (genvar w = 0; w < PlaceWords; w++) begin : g_place
    logic [WordW-1:0] from_col;

    always_comb begin
      from_col = '0;
      for (int unsigned o = 0; o < ZWords; o++) begin
        if (32'(start_pos) + o == w) begin
          from_col = col_words[o];
        end
      end
    end

    if (w < BeatWords) begin : g_low
      assign placed[w] = base[w] | from_col;
    end else begin : g_high
      assign placed[w] = from_col;
    end
  end

  // Send a full beat, the job's final beat, or the carry of a last column
  // that crossed a beat boundary one cycle later
  always_comb begin
    push = 1'b0;
    push_beat = '{last: 1'b1, data: acc_q};
    if (flush_q) begin
      push = out_room;
    end else if (take && (beat_full || par_tag_i.last)) begin
      push = 1'b1;
      push_beat = '{
          last: par_tag_i.last && col_end <= word_sum_t'(BeatWords),
          data: placed[BeatWords-1:0]
      };
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pos_q   <= '0;
      flush_q <= 1'b0;
    end else begin
      if (flush_q) begin
        flush_q <= !out_room;
      end else if (take) begin
        pos_q   <= word_index_t'(col_end);
        flush_q <= par_tag_i.last && col_end > word_sum_t'(BeatWords);
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (take) begin
      acc_q <= beat_full ? placed[PlaceWords-1:BeatWords] : placed[BeatWords-1:0];
    end
  end

  ks_fifo #(
      .WIDTH($bits(enc_beat_t)),
      .DEPTH(OutDepth)
  ) u_out_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (push),
      .in_ready_o (out_room),
      .in_data_i  (push_beat),
      .out_valid_o(out_valid_o),
      .out_ready_i(out_ready_i),
      .out_data_o (out_o),
      /* verilator lint_off PINCONNECTEMPTY */
      // Fill level not needed
      .count_o    ()
      /* verilator lint_on PINCONNECTEMPTY */
  );

  // Check the columns and the handshakes
  `KS_ASSERT(par_lanes_a, par_valid_i |-> (par_data_i >> par_tag_i.z) == '0)
  `KS_ASSERT(push_room_a, push |-> out_room)
  `KS_ASSERT(par_stable_a, par_valid_i && !par_ready_o |=> par_valid_i && $stable(par_tag_i)
                           && $stable(par_data_i))
  `KS_ASSERT(out_stable_a, out_valid_o && !out_ready_i |=> out_valid_o && $stable(out_o))
  `KS_ASSERT_KNOWN(out_valid_known_a, out_valid_o)

  // Cover a merged first beat, an aligned one, and a last column that
  // ends past a beat boundary
  `KS_COVER(merge_c, take && par_tag_i.first && merge_i.k_word != '0)
  `KS_COVER(aligned_c, take && par_tag_i.first && merge_i.k_word == '0)
  `KS_COVER(flush_c, flush_q)

endmodule
