// Decode event score

`include "ks_assert.svh"

module ks_health_score
  import ks_pkg::*;
  import ks_health_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // Only the weights and the completion fields are scored
    /* verilator lint_off UNUSEDSIGNAL */
    input health_cfg_t    cfg_i,
    input logic           valid_i,
    input health_decode_t event_i,
    /* verilator lint_on UNUSEDSIGNAL */

    output logic          valid_o,
    output health_score_t score_o
);

  localparam int unsigned CorrShift = 6;
  localparam int unsigned IterShift = 4;
  localparam int unsigned MagnitudeW = OffsetW;
  localparam int unsigned CorrTermW = CorrW + WeightW - CorrShift;
  localparam int unsigned IterTermW = IterW + WeightW - IterShift;
  localparam int unsigned NegTermW = WeightW + MagnitudeW;
  localparam int unsigned BaseW = WeightW + 1;
  localparam int unsigned SumW = CorrTermW + 1;

  typedef logic [MagnitudeW-1:0] magnitude_t;

  function automatic offset_t lower(offset_t a, offset_t b);
    return a < b ? a : b;
  endfunction

  // Charge loss moves the thresholds down, so only negative offsets count.
  // -128 gives 8'h80, which is 128 read unsigned.
  function automatic magnitude_t negative_magnitude(offsets_t offsets);
    offset_t lowest;
    lowest = lower(lower(offsets[0], offsets[1]), lower(offsets[2], offsets[3]));
    return lowest < 0 ? magnitude_t'(-lowest) : '0;
  endfunction

  // Capture the event and the weights of the take cycle
  logic load_valid_q;
  logic [CorrW-1:0] corrected_q;
  logic [IterW-1:0] iterations_q;
  magnitude_t magnitude_q;
  weight_t step_weight_q;
  weight_t unc_weight_q;
  weight_t corr_weight_q;
  weight_t iter_weight_q;
  weight_t neg_weight_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      load_valid_q <= 1'b0;
    end else begin
      load_valid_q <= valid_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (valid_i) begin
      corrected_q   <= event_i.corrected;
      iterations_q  <= event_i.iterations;
      magnitude_q   <= negative_magnitude(event_i.offsets);
      step_weight_q <= cfg_i.step_weight[event_i.step];
      unc_weight_q  <= event_i.status == StatusUncorrectable ? cfg_i.unc_weight : '0;
      corr_weight_q <= cfg_i.corr_weight;
      iter_weight_q <= cfg_i.iter_weight;
      neg_weight_q  <= cfg_i.neg_weight;
    end
  end

  // Form the three products and the fixed part. The shifts truncate, so the
  // low product bits are dropped.
  /* verilator lint_off UNUSEDSIGNAL */
  logic [CorrW+WeightW-1:0] corr_product;
  logic [IterW+WeightW-1:0] iter_product;
  /* verilator lint_on UNUSEDSIGNAL */
  logic term_valid_q;
  logic [CorrTermW-1:0] corr_term_q;
  logic [IterTermW-1:0] iter_term_q;
  logic [NegTermW-1:0] neg_term_q;
  logic [BaseW-1:0] base_q;

  assign corr_product = corrected_q * corr_weight_q;
  assign iter_product = iterations_q * iter_weight_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      term_valid_q <= 1'b0;
    end else begin
      term_valid_q <= load_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (load_valid_q) begin
      corr_term_q <= corr_product[CorrW+WeightW-1:CorrShift];
      iter_term_q <= iter_product[IterW+WeightW-1:IterShift];
      neg_term_q <= neg_weight_q * magnitude_q;
      base_q <= BaseW'(step_weight_q) + BaseW'(unc_weight_q);
    end
  end

  // Add and saturate. The sum is wide enough for every term at its maximum.
  logic [SumW-1:0] sum;
  logic valid_q;
  health_score_t score_q;

  assign sum = SumW'(corr_term_q) + SumW'(iter_term_q) + SumW'(neg_term_q) + SumW'(base_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= 1'b0;
    end else begin
      valid_q <= term_valid_q;
    end
  end

  // Hold zero between decode events so that sense and erase ops carry a zero score
  always_ff @(posedge clk_i) begin
    if (!term_valid_q) begin
      score_q <= '0;
    end else if (sum[SumW-1:HealthScoreW] != '0) begin
      score_q <= '1;
    end else begin
      score_q <= sum[HealthScoreW-1:0];
    end
  end

  assign valid_o = valid_q;
  assign score_o = score_q;

  // Check the pipeline shape
  `KS_ASSERT_INIT(latency_check, OpLatency == 3)
  `KS_ASSERT_INIT(sum_width_check,
                  CorrTermW >= NegTermW + 2 && NegTermW >= IterTermW && NegTermW >= BaseW)

  `KS_ASSERT_KNOWN(valid_known_a, valid_o)
  `KS_ASSERT_KNOWN(score_known_a, valid_o ? score_o : '0)
  `KS_ASSERT_KNOWN(
      event_known_a,
      valid_i ? {event_i.status, event_i.step, event_i.iterations, event_i.corrected, event_i.offsets} : '0)
  `KS_ASSERT(idle_zero_a, !valid_o |-> score_o == '0)

`ifndef KS_ASSERT_OFF
  // Score each event in plain integers as it enters, and compare three
  // cycles later. The count keeps the check off samples from before a reset.
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic int unsigned plain_score(health_cfg_t cfg, health_decode_t event_in);
    int unsigned magnitude;
    int unsigned total;
    magnitude = 0;
    for (int unsigned i = 0; i < NumOffsets; i++) begin
      if (event_in.offsets[i] < 0 && 32'(-int'(event_in.offsets[i])) > magnitude) begin
        magnitude = 32'(-int'(event_in.offsets[i]));
      end
    end
    total = 32'(cfg.step_weight[event_in.step]) +
        32'(event_in.corrected) * 32'(cfg.corr_weight) / 64 +
        32'(event_in.iterations) * 32'(cfg.iter_weight) / 16 + 32'(cfg.neg_weight) * magnitude;
    if (event_in.status == StatusUncorrectable) begin
      total += 32'(cfg.unc_weight);
    end
    return total > 32'hFFFF ? 32'hFFFF : total;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  int unsigned expected_in;
  logic [1:0] settled_q;

  assign expected_in = plain_score(cfg_i, event_i);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      settled_q <= '0;
    end else if (settled_q != 2'd3) begin
      settled_q <= settled_q + 1'b1;
    end
  end

  `KS_ASSERT(latency_a, settled_q == 2'd3 |-> valid_o == $past(valid_i, 3))
  `KS_ASSERT(score_a, settled_q == 2'd3 && valid_o |-> 32'(score_o) == $past(expected_in, 3))
`endif

  // Cover saturation and the largest negative offset
  `KS_COVER(saturated_c, term_valid_q && sum[SumW-1:HealthScoreW] != '0)
  `KS_COVER(offset_floor_c, valid_i && negative_magnitude(event_i.offsets) == magnitude_t'(128))

endmodule
