// Adaptation update engine

`include "ks_assert.svh"

module ks_adapt_update
  import ks_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input logic       start_i,
    input adapt_key_t key_i,
    input bin_line_t  line_i,

    input media_group_t [NumProfiles-1:0] group_i,
    input logic         [  MinCountW-1:0] min_count_i,
    input logic         [      GainW-1:0] gain_i,

    output logic       wr_valid_o,
    input  logic       wr_ready_i,
    output llr_write_t wr_o,

    output logic done_o,
    output logic busy_o
);

  // Widths of the arithmetic
  localparam int unsigned PairW = BinW + 1;
  localparam int unsigned QuadW = BinW + 2;
  localparam int unsigned SumW = BinW + SoftIndexW;
  localparam int unsigned LogExpW = 5;
  localparam int unsigned LogFracW = 4;
  localparam int unsigned LogW = LogExpW + LogFracW;
  localparam int unsigned DiffW = 10;
  localparam int unsigned WideDiffW = DiffW + 1;
  localparam int unsigned ProductW = DiffW + GainW;
  localparam int unsigned RoundW = ProductW - GainW;
  localparam int unsigned NumPairs = NumSoftIndex / 2;
  localparam int unsigned NumQuads = NumSoftIndex / 4;
  localparam int unsigned LowIndices = 4;
  localparam int signed MaxDiff = 431;
  localparam int signed MaxLlr = 15;
  localparam int unsigned RoundHalf = 128;

  // Stage of the last result, and cycles from the start to the first write
  localparam int unsigned DiffStep = 8;
  localparam int unsigned LastStep = 12;
  localparam int unsigned StepW = $clog2(LastStep + 1);

  typedef logic [SumW-1:0] sum_t;
  typedef logic [LogW-1:0] log_t;
  typedef logic signed [DiffW-1:0] diff_t;
  typedef logic signed [WideDiffW-1:0] wide_diff_t;
  typedef logic signed [ProductW-1:0] product_t;
  typedef logic signed [RoundW-1:0] round_t;

  // lg(x) = 16e + f, e the leading one of x and f the four bits below it
  function automatic log_t lg(sum_t x);
    logic [SumW+LogFracW-1:0] padded;
    logic [SumW-1:0] leading;
    logic [SumW-1:0] above;
    log_t result;
    padded = {x, LogFracW'(0)};
    above[SumW-1] = 1'b0;
    for (int k = SumW - 2; k >= 0; k--) begin
      above[k] = above[k+1] | x[k+1];
    end
    leading = x & ~above;
    result  = '0;
    for (int k = 0; k < SumW; k++) begin
      if (leading[k]) begin
        result |= {LogExpW'(k), padded[k+:LogFracW]};
      end
    end
    return result;
  endfunction

  // Lowest set bit of a profile vector
  function automatic profile_t lowest(logic [NumProfiles-1:0] set);
    profile_t first;
    first = '0;
    for (int p = NumProfiles - 1; p >= 0; p--) begin
      if (set[p]) begin
        first = profile_t'(p);
      end
    end
    return first;
  endfunction

  // Control
  logic busy_d, busy_q;
  logic [StepW-1:0] step_d, step_q;
  logic wr_valid_d, wr_valid_q;
  logic [NumProfiles-1:0] pending_d, pending_q;
  profile_t profile_d, profile_q;
  logic take;
  logic [NumProfiles-1:0] rest;
  logic [NumProfiles-1:0] members;

  // Settings and line taken at the start
  adapt_key_t key_q;
  bin_line_t line_q;
  media_group_t [NumProfiles-1:0] group_q;
  logic [MinCountW-1:0] min_count_q;
  logic [GainW-1:0] gain_q;

  // Stages of the arithmetic, one a cycle from the start
  bin_t [NumSoftIndex-1:0] zeros_q;
  logic [NumSoftIndex-1:0] keep_q;
  logic [NumSoftIndex-1:0][PairW-1:0] zeros_plus_q;
  logic [NumSoftIndex-1:0][PairW-1:0] ones_plus_q;
  logic [NumPairs-1:0][PairW-1:0] zero_pair_q;
  logic [NumPairs-1:0][PairW-1:0] one_pair_q;
  log_t [NumSoftIndex-1:0] lg_zeros_q;
  log_t [NumSoftIndex-1:0] lg_ones_q;
  logic [NumQuads-1:0][QuadW-1:0] zero_quad_q;
  logic [NumQuads-1:0][QuadW-1:0] one_quad_q;
  diff_t [NumSoftIndex-1:0] index_diff_q;
  sum_t zero_total_q;
  sum_t one_total_q;
  sum_t zero_total_plus_q;
  sum_t one_total_plus_q;
  log_t lg_zero_total_q;
  log_t lg_one_total_q;
  diff_t class_diff_q;
  diff_t [NumSoftIndex-1:0] diff_q;
  product_t [NumSoftIndex-1:0] product_q;
  round_t [NumSoftIndex-1:0] round_q;
  llr_set_t value_q;

  // Take the line and the settings
  always_ff @(posedge clk_i) begin
    if (start_i) begin
      key_q <= key_i;
      line_q <= line_i;
      group_q <= group_i;
      min_count_q <= min_count_i;
      gain_q <= gain_i;
    end
  end

  // Run the arithmetic on the held line. Every stage recomputes each cycle
  // from the one before, so stage k is settled k cycles after the start.
  always_ff @(posedge clk_i) begin
    for (int i = 0; i < NumSoftIndex; i++) begin
      // Split each index into zeros, and keep those with enough bits
      zeros_q[i] <= line_q.bits[i] - line_q.ones[i];
      keep_q[i] <= line_q.bits[i] >= BinW'(min_count_q) && (key_q.seven || i < LowIndices);

      // Add one to each class count
      zeros_plus_q[i] <= PairW'(zeros_q[i]) + 1'b1;
      ones_plus_q[i] <= PairW'(line_q.ones[i]) + 1'b1;

      // Take logarithms, and their difference
      lg_zeros_q[i] <= lg(SumW'(zeros_plus_q[i]));
      lg_ones_q[i] <= lg(SumW'(ones_plus_q[i]));
      index_diff_q[i] <= diff_t'({1'b0, lg_zeros_q[i]}) - diff_t'({1'b0, lg_ones_q[i]});

      // Remove the class balance
      diff_q[i] <= index_diff_q[i] + class_diff_q;

      // Scale, round and clip
      product_q[i] <= product_t'(diff_q[i]) * $signed({1'b0, gain_q});
      round_q[i] <= RoundW'((product_q[i] + product_t'(RoundHalf)) >>> GainW);
      if (round_q[i] > RoundW'(MaxLlr)) begin
        value_q[i] <= llr_t'(MaxLlr);
      end else if (round_q[i] < -RoundW'(MaxLlr)) begin
        value_q[i] <= -llr_t'(MaxLlr);
      end else begin
        value_q[i] <= llr_t'(round_q[i]);
      end
    end

    // Sum each class over the eight indices
    for (int j = 0; j < NumPairs; j++) begin
      zero_pair_q[j] <= PairW'(zeros_q[2*j]) + PairW'(zeros_q[2*j+1]);
      one_pair_q[j]  <= PairW'(line_q.ones[2*j]) + PairW'(line_q.ones[2*j+1]);
    end
    for (int j = 0; j < NumQuads; j++) begin
      zero_quad_q[j] <= QuadW'(zero_pair_q[2*j]) + QuadW'(zero_pair_q[2*j+1]);
      one_quad_q[j]  <= QuadW'(one_pair_q[2*j]) + QuadW'(one_pair_q[2*j+1]);
    end
    zero_total_q <= SumW'(zero_quad_q[0]) + SumW'(zero_quad_q[1]);
    one_total_q <= SumW'(one_quad_q[0]) + SumW'(one_quad_q[1]);
    zero_total_plus_q <= zero_total_q + 1'b1;
    one_total_plus_q <= one_total_q + 1'b1;
    lg_zero_total_q <= lg(zero_total_plus_q);
    lg_one_total_q <= lg(one_total_plus_q);
    class_diff_q <= diff_t'({1'b0, lg_one_total_q}) - diff_t'({1'b0, lg_zero_total_q});
  end

  // Profiles of the key's group
  always_comb begin
    for (int p = 0; p < NumProfiles; p++) begin
      members[p] = group_q[p] == key_q.group;
    end
  end

  // Offer one set write per member, lowest profile first
  assign take = wr_valid_q && wr_ready_i;
  assign rest = pending_q & ~(NumProfiles'(1) << profile_q);

  always_comb begin
    busy_d = busy_q;
    step_d = step_q;
    wr_valid_d = wr_valid_q;
    pending_d = pending_q;
    profile_d = profile_q;
    done_o = 1'b0;

    if (start_i) begin
      busy_d = 1'b1;
      step_d = StepW'(1);
    end else if (busy_q && !wr_valid_q) begin
      if (step_q == StepW'(LastStep)) begin
        if (members == '0) begin
          done_o = 1'b1;
          busy_d = 1'b0;
        end else begin
          wr_valid_d = 1'b1;
          pending_d  = members;
          profile_d  = lowest(members);
        end
      end else begin
        step_d = step_q + 1'b1;
      end
    end

    if (take) begin
      pending_d = rest;
      profile_d = lowest(rest);
      if (rest == '0) begin
        wr_valid_d = 1'b0;
        busy_d = 1'b0;
        done_o = 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      busy_q <= 1'b0;
      step_q <= '0;
      wr_valid_q <= 1'b0;
      pending_q <= '0;
      profile_q <= '0;
    end else begin
      busy_q <= busy_d;
      step_q <= step_d;
      wr_valid_q <= wr_valid_d;
      pending_q <= pending_d;
      profile_q <= profile_d;
    end
  end

  assign wr_valid_o = wr_valid_q;
  assign wr_o = '{
          key: '{
              profile: profile_q,
              page_type: key_q.page_type,
              bucket: key_q.bucket,
              seven: key_q.seven
          },
          set: value_q,
          mask: keep_q
      };
  assign busy_o = busy_q;

  // Every value written must fit the symmetric clip
  logic values_fit;
  logic counts_ordered;
  logic [NumSoftIndex-1:0] clipped_high;
  logic [NumSoftIndex-1:0] clipped_low;
  logic diffs_fit;
  wide_diff_t wide_diff;
  always_comb begin
    values_fit = 1'b1;
    counts_ordered = 1'b1;
    diffs_fit = 1'b1;
    for (int i = 0; i < NumSoftIndex; i++) begin
      if (wr_o.mask[i]) begin
        values_fit &= wr_o.set[i] >= -llr_t'(MaxLlr) && wr_o.set[i] <= llr_t'(MaxLlr);
      end
      clipped_high[i] = wr_o.mask[i] && round_q[i] > RoundW'(MaxLlr);
      clipped_low[i]  = wr_o.mask[i] && round_q[i] < -RoundW'(MaxLlr);
      counts_ordered &= line_i.ones[i] <= line_i.bits[i];
      wide_diff = wide_diff_t'(index_diff_q[i]) + wide_diff_t'(class_diff_q);
      diffs_fit &= wide_diff >= -wide_diff_t'(MaxDiff) && wide_diff <= wide_diff_t'(MaxDiff);
    end
  end

  // Check the handshakes
  `KS_ASSERT(start_when_free_a, start_i |-> !busy_q)
  `KS_ASSERT(start_ordered_a, start_i |-> counts_ordered)
  `KS_ASSERT(wr_hold_a, wr_valid_o && !wr_ready_i |=> wr_valid_o && $stable(wr_o))
  `KS_ASSERT(wr_in_busy_a, wr_valid_o |-> busy_o)
  `KS_ASSERT(wr_values_a, wr_valid_o |-> values_fit)
  `KS_ASSERT(wr_member_a, wr_valid_o |-> group_q[wr_o.key.profile] == key_q.group)
  `KS_ASSERT(wr_ascending_a, take && rest != '0 |=> wr_valid_o && wr_o.key.profile > $past
                             (wr_o.key.profile))
  `KS_ASSERT(wr_three_strobes_a,
             wr_valid_o && !wr_o.key.seven |-> wr_o.mask[NumSoftIndex-1:LowIndices] == '0)
  `KS_ASSERT(done_in_busy_a, done_o |-> busy_o)
  `KS_ASSERT(done_ends_a, done_o |=> !busy_o)
  `KS_ASSERT(diff_range_a, busy_q && step_q >= StepW'(DiffStep) |-> diffs_fit)
  `KS_ASSERT_KNOWN(wr_valid_known_a, wr_valid_o)
  `KS_ASSERT_KNOWN(done_known_a, done_o)
  `KS_ASSERT(wr_known_a, wr_valid_o |-> !$isunknown(wr_o))
  `KS_COVER(group_empty_c, done_o && !wr_valid_o)
  `KS_COVER(wr_stall_c, wr_valid_o && !wr_ready_i)
  `KS_COVER(clip_high_c, wr_valid_o && wr_ready_i && clipped_high != '0)
  `KS_COVER(clip_low_c, wr_valid_o && wr_ready_i && clipped_low != '0)

endmodule
