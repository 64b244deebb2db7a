// Cyclic shifter within Z lanes

`include "ks_assert.svh"

// A rotation by shift = GRAIN x a + b runs as a rotation by b lanes, done per
// word of GRAIN lanes with its neighbour, then a rotation by a whole words.
// With PIPE >= 1 a register sits between the two steps, and with PIPE = 2 a
// second one at the output. A z_i of zero is the idle value and gives a zero
// output.
module ks_cshift #(
    parameter int unsigned LANES = 256,
    parameter bit LEFT = 1'b0,
    parameter int unsigned PIPE = 1,
    parameter int unsigned GRAIN = 16,
    localparam int unsigned ZWidth = $clog2(LANES + 1),
    localparam int unsigned ShiftWidth = $clog2(LANES)
) (
    // Unused when PIPE is 0
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic                  clk_i,
    /* verilator lint_on UNUSEDSIGNAL */
    // Used by the checks only. An instance that leaves it open is also checked in reset.
    input  logic                  rst_ni = 1'b1,
    input  logic [    ZWidth-1:0] z_i,
    input  logic [ShiftWidth-1:0] shift_i,
    input  logic [     LANES-1:0] data_i,
    output logic [     LANES-1:0] data_o
);

  localparam int unsigned Words = LANES / GRAIN;
  localparam int unsigned FineWidth = $clog2(GRAIN);
  localparam int unsigned WordCountWidth = $clog2(Words + 1);
  localparam int unsigned WordShiftWidth = $clog2(Words);
  localparam int unsigned FineSafeWidth = FineWidth > 0 ? FineWidth : 1;

  logic [WordCountWidth-1:0] words;
  logic [WordShiftWidth-1:0] word_shift;
  logic [WordCountWidth-1:0] wrap;
  // Unused when GRAIN is 1
  /* verilator lint_off UNUSEDSIGNAL */
  logic [ FineSafeWidth-1:0] fine_shift;
  /* verilator lint_on UNUSEDSIGNAL */

  // Split z and the shift into words and lanes
  assign words = WordCountWidth'(z_i >> FineWidth);
  assign word_shift = WordShiftWidth'(shift_i >> FineWidth);
  assign wrap = words - WordCountWidth'(word_shift);
  if (FineWidth > 0) begin : g_fine_shift
    assign fine_shift = shift_i[FineSafeWidth-1:0];
  end else begin : g_no_fine_shift
    assign fine_shift = '0;
  end

  // Rotate by the lanes within a word, pulling the rest from the next word
  // in the ring of z / GRAIN words
  logic [LANES-1:0] fine;

  if (FineWidth == 0) begin : g_no_fine
    assign fine = data_i;
  end else if (!LEFT) begin : g_fine_right
    for (genvar p = 0; p < Words; p++) begin : g_word
      logic [GRAIN-1:0] next_word;
      if (p == Words - 1) begin : g_last
        assign next_word = data_i[GRAIN-1:0];
      end else begin : g_inner
        assign next_word = words == WordCountWidth'(p + 1) ?
            data_i[GRAIN-1:0] : data_i[(p+1)*GRAIN+:GRAIN];
      end
      assign fine[p*GRAIN+:GRAIN] = GRAIN'({next_word, data_i[p*GRAIN+:GRAIN]} >> fine_shift);
    end
  end else begin : g_fine_left
    logic [GRAIN-1:0] last_word;
    always_comb begin
      last_word = '0;
      for (int unsigned p = 0; p < Words; p++) begin
        if (words == WordCountWidth'(p + 1)) begin
          last_word = data_i[p*GRAIN+:GRAIN];
        end
      end
    end

    for (genvar p = 0; p < Words; p++) begin : g_word
      logic [GRAIN-1:0] previous_word;
      if (p == 0) begin : g_first
        assign previous_word = last_word;
      end else begin : g_inner
        assign previous_word = data_i[(p-1)*GRAIN+:GRAIN];
      end
      assign fine[p*GRAIN+:GRAIN] =
          GRAIN'(({data_i[p*GRAIN+:GRAIN], previous_word} << fine_shift) >> GRAIN);
    end
  end

  // Decode per word whether it wraps and whether it lies below z
  logic [Words-1:0] take_wrapped;
  logic [Words-1:0] keep;

  for (genvar p = 0; p < Words; p++) begin : g_decode
    if (!LEFT) begin : g_right
      assign take_wrapped[p] = WordCountWidth'(p) >= wrap;
    end else begin : g_left
      assign take_wrapped[p] = WordCountWidth'(word_shift) > WordCountWidth'(p);
    end
    assign keep[p] = WordCountWidth'(p) < words;
  end

  // Register between the fine and coarse steps
  logic [LANES-1:0] fine_q;
  logic [WordShiftWidth-1:0] word_shift_q;
  logic [WordCountWidth-1:0] wrap_q;
  logic [Words-1:0] take_wrapped_q;
  logic [Words-1:0] keep_q;

  if (PIPE >= 1) begin : g_mid_reg
    always_ff @(posedge clk_i) begin
      fine_q <= fine;
      word_shift_q <= word_shift;
      wrap_q <= wrap;
      take_wrapped_q <= take_wrapped;
      keep_q <= keep;
    end
  end else begin : g_mid_wire
    assign fine_q = fine;
    assign word_shift_q = word_shift;
    assign wrap_q = wrap;
    assign take_wrapped_q = take_wrapped;
    assign keep_q = keep;
  end

  // Rotate whole words: each output word comes from one of two plain shifts,
  // chosen by which side of the wrap it lies on
  logic [LANES-1:0] straight;
  logic [LANES-1:0] wrapped;
  logic [LANES-1:0] result;

  if (!LEFT) begin : g_coarse_right
    assign straight = fine_q >> (GRAIN * word_shift_q);
    assign wrapped  = fine_q << (GRAIN * wrap_q);
  end else begin : g_coarse_left
    assign straight = fine_q << (GRAIN * word_shift_q);
    assign wrapped  = fine_q >> (GRAIN * wrap_q);
  end

  // Clear the lanes at and above z
  for (genvar p = 0; p < Words; p++) begin : g_select
    assign result[p*GRAIN+:GRAIN] = !keep_q[p] ? '0 :
        take_wrapped_q[p] ? wrapped[p*GRAIN+:GRAIN] : straight[p*GRAIN+:GRAIN];
  end

  if (PIPE >= 2) begin : g_out_reg
    logic [LANES-1:0] result_q;
    always_ff @(posedge clk_i) begin
      result_q <= result;
    end
    assign data_o = result_q;
  end else begin : g_out_wire
    assign data_o = result;
  end

  // Check parameters
  `KS_ASSERT_INIT(g_grain_check, GRAIN >= 1 && (GRAIN & (GRAIN - 1)) == 0)
  `KS_ASSERT_INIT(g_lanes_check, LANES % GRAIN == 0 && Words >= 2)
  `KS_ASSERT_INIT(g_pipe_check, PIPE <= 2)

  // Check z and the shift whenever z is not idle
  `KS_ASSERT(z_grain_a, (z_i & ZWidth'(GRAIN - 1)) == '0)
  `KS_ASSERT(z_range_a, z_i <= ZWidth'(LANES))
  `KS_ASSERT(shift_range_a, z_i != '0 |-> 32'(shift_i) < 32'(z_i))

endmodule
