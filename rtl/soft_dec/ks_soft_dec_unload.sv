// Soft decoder payload

`include "ks_assert.svh"

module ks_soft_dec_unload
  import ks_pkg::*;
  import ks_soft_dec_pkg::*;
#(
    parameter int unsigned LANES = 128,
    parameter int unsigned MAX_Z = 256,
    localparam int unsigned MaxSplit = max_split(MAX_Z, LANES),
    localparam int unsigned WordW = MaxSplit > 1 ? $clog2(MaxSplit) : 1,
    localparam int unsigned AppDepth = MaxCols << WordW,
    localparam int unsigned AppAddrW = $clog2(AppDepth)
) (
    input logic clk_i,
    input logic rst_ni,

    // Frame
    input  logic                     pay_start_i,
    input  ctx_t                     ctx_i,
    input  logic [    BlockColW-1:0] kb_i,
    input  logic [      ZUnitsW-1:0] zu_i,
    input  logic [              2:0] split_i,
    input  logic [        LANES-1:0] lane_mask_i,
    input  logic [PayloadBytesW-1:0] bytes_i,
    output logic                     pay_done_o,

    // Two words a cycle: one from the APP, the next from the decision copy
    output logic                          re_o,
    output logic [AppAddrW-1:0]           app_raddr_o,
    output logic [AppAddrW-1:0]           next_raddr_o,
    input  logic [   LANES-1:0][AppW-1:0] app_rdata_i,
    output logic [AppAddrW-1:0]           hard_raddr_o,
    input  logic [   LANES-1:0]           hard_rdata_i,

    // Payload stream
    output logic          pay_valid_o,
    input  logic          pay_ready_i,
    output payload_beat_t pay_o,

    output logic busy_o
);

  localparam int unsigned OutDepth = 4;
  localparam int unsigned OutCountW = $clog2(OutDepth + 1);
  localparam int unsigned UnitsPerBeat = BeatW / ZUnit;

  // Read walk: with m = 1 a step takes two block columns, otherwise two words
  // of one column

  logic paying_q;
  logic [BlockColW-1:0] col_d;
  logic [BlockColW-1:0] col_q;
  logic [1:0] word_d;
  logic [1:0] word_q;
  logic [BlockColW-1:0] cols_q;
  logic [ZUnitsW-1:0] fill_q;
  logic [OutCountW-1:0] credits_q;
  logic [ZUnitsW-1:0] zu_q;
  logic [2:0] split_q;
  ctx_t ctx_q;
  logic [PayloadBytesW-1:0] bytes_q;
  logic out_pop;

  logic single;
  logic two;
  logic chunk_end;
  logic col_last;
  logic [ZUnitsW:0] chunk_units;
  logic [ZUnitsW+1:0] fill_sum;
  logic emit;
  logic [ZUnitsW-1:0] fill_rest;
  logic tail;
  logic [OutCountW-1:0] need;
  logic read;

  assign single = split_q == 3'd1;
  assign two = single ? col_q + 1'b1 != cols_q : 32'(word_q) + 2 <= 32'(split_q);
  assign chunk_end = single || 32'(word_q) + (two ? 2 : 1) == 32'(split_q);
  assign col_last = (two && single ? col_q + 1'b1 : col_q) == cols_q - 1'b1;
  assign chunk_units = single && two ? (ZUnitsW + 1)'(zu_q) << 1 : (ZUnitsW + 1)'(zu_q);
  assign fill_sum = (ZUnitsW + 2)'(fill_q) + (ZUnitsW + 2)'(chunk_units);
  assign emit = fill_sum >= (ZUnitsW + 2)'(UnitsPerBeat);
  assign fill_rest = ZUnitsW'(emit ? fill_sum - (ZUnitsW + 2)'(UnitsPerBeat) : fill_sum);
  assign tail = col_last && fill_rest != '0;
  assign need = OutCountW'(emit) + OutCountW'(tail);

  // The step that completes a chunk reserves room for the beats it fills
  assign read = paying_q && (!chunk_end || credits_q >= need);

  // Step the read address, which the decoder also takes a cycle ahead
  always_comb begin
    col_d  = col_q;
    word_d = word_q;
    if (pay_start_i) begin
      col_d  = '0;
      word_d = '0;
    end else if (read) begin
      if (!chunk_end) begin
        word_d = word_q + 2'd2;
      end else begin
        word_d = '0;
        col_d  = col_q + (single && two ? BlockColW'(2) : BlockColW'(1));
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      paying_q <= 1'b0;
      col_q <= '0;
      word_q <= '0;
      cols_q <= '0;
      fill_q <= '0;
      credits_q <= OutCountW'(OutDepth);
    end else begin
      col_q  <= col_d;
      word_q <= word_d;
      if (pay_start_i) begin
        paying_q <= 1'b1;
        cols_q   <= kb_i;
        fill_q   <= '0;
      end else if (read && chunk_end) begin
        if (col_last) begin
          paying_q <= 1'b0;
        end
        fill_q <= fill_rest;
      end
      credits_q <= credits_q - (read && chunk_end ? need : '0) + OutCountW'(out_pop);
    end
  end

  always_ff @(posedge clk_i) begin
    if (pay_start_i) begin
      zu_q <= zu_i;
      split_q <= split_i;
      ctx_q <= ctx_i;
      bytes_q <= bytes_i;
    end
  end

  assign re_o = read;
  assign app_raddr_o = {col_q[ColAddrW-1:0], word_q[WordW-1:0]};
  assign next_raddr_o = {col_d[ColAddrW-1:0], word_d[WordW-1:0]};
  assign hard_raddr_o = single ? {col_q[ColAddrW-1:0] + 1'b1, WordW'(0)} :
      {col_q[ColAddrW-1:0], word_q[WordW-1:0] + 1'b1};

  // Steps in flight

  typedef struct packed {
    logic first;
    logic two;
    logic chunk_end;
    logic emit;
    logic tail;
    logic col_last;
    logic [ZUnitsW-1:0] fill;
  } flight_t;

  logic read1_q;
  flight_t flight1_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read1_q <= 1'b0;
    end else begin
      read1_q <= read;
    end
  end

  always_ff @(posedge clk_i) begin
    flight1_q <= '{
        first: word_q == '0,
        two: two,
        chunk_end: chunk_end,
        emit: emit,
        tail: tail,
        col_last: col_last,
        fill: fill_q
    };
  end

  logic [LANES-1:0] first_word;
  logic [LANES-1:0] second_word;
  for (genvar p = 0; p < LANES; p++) begin : g_decision
    assign first_word[p]  = app_rdata_i[p][AppW-1] && lane_mask_i[p];
    assign second_word[p] = hard_rdata_i[p] && lane_mask_i[p] && flight1_q.two;
  end

  // Interleave the m words of a column, bit w + m x p from lane p of word w.
  // Each word enters at the top and earlier ones move down a bit per word.

  function automatic logic [BeatW-1:0] spread(logic [LANES-1:0] word, logic [2:0] split);
    logic [BeatW-1:0] result = '0;
    for (int p = 0; p < LANES; p++) begin
      for (int m = 1; m <= MaxSplit; m++) begin
        if (32'(split) == m && m * p + m - 1 < BeatW) begin
          result[m*p+m-1] = word[p];
        end
      end
    end
    return result;
  endfunction

  logic [BeatW-1:0] chunk_q;
  logic [BeatW-1:0] chunk_next;
  logic [BeatW-1:0] kept;
  logic chunk_valid_q;
  logic chunk_emit_q;
  logic chunk_tail_q;
  logic chunk_last_q;
  logic [ZUnitsW-1:0] chunk_fill_q;

  always_comb begin
    kept = '0;
    if (single) begin
      chunk_next = BeatW'(first_word) | (BeatW'(second_word) << (ZUnit * zu_q));
    end else begin
      kept = flight1_q.first ? '0 : flight1_q.two ? chunk_q >> 2 : chunk_q >> 1;
      chunk_next = kept | (flight1_q.two ? spread(first_word, split_q) >> 1 : '0) |
          spread(flight1_q.two ? second_word : first_word, split_q);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      chunk_valid_q <= 1'b0;
    end else begin
      chunk_valid_q <= read1_q && flight1_q.chunk_end;
    end
  end

  always_ff @(posedge clk_i) begin
    if (read1_q) begin
      chunk_q <= chunk_next;
    end
    chunk_emit_q <= flight1_q.emit;
    chunk_tail_q <= flight1_q.tail;
    chunk_last_q <= flight1_q.col_last;
    chunk_fill_q <= flight1_q.fill;
  end

  // Pack chunks into beats of 256 bits

  logic [2*BeatW-1:0] wide;
  logic [BeatW-1:0] rest_q;
  logic tail_q;
  logic out_push;
  payload_beat_t out_beat;
  logic out_room;
  logic [OutCountW-1:0] out_count;
  logic pay_done_q;

  assign wide = (2 * BeatW)'(rest_q) | ((2 * BeatW)'(chunk_q) << (ZUnit * chunk_fill_q));

  always_comb begin
    out_push = 1'b0;
    out_beat = '{ctx: ctx_q, bytes: bytes_q, last: 1'b0, data: '0};
    if (tail_q) begin
      out_push = 1'b1;
      out_beat.last = 1'b1;
      out_beat.data = rest_q;
    end else if (chunk_valid_q && chunk_emit_q) begin
      out_push = 1'b1;
      out_beat.last = chunk_last_q && !chunk_tail_q;
      out_beat.data = wide[BeatW-1:0];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tail_q <= 1'b0;
      pay_done_q <= 1'b0;
    end else begin
      tail_q <= chunk_valid_q && chunk_tail_q;
      pay_done_q <= out_pop && pay_o.last;
    end
  end

  always_ff @(posedge clk_i) begin
    if (pay_start_i) begin
      rest_q <= '0;
    end else if (chunk_valid_q) begin
      rest_q <= chunk_emit_q ? wide[2*BeatW-1:BeatW] : wide[BeatW-1:0];
    end
  end

  ks_fifo #(
      .WIDTH($bits(payload_beat_t)),
      .DEPTH(OutDepth)
  ) u_out (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (out_push),
      .in_ready_o (out_room),
      .in_data_i  (out_beat),
      .out_valid_o(pay_valid_o),
      .out_ready_i(pay_ready_i),
      .out_data_o (pay_o),
      .count_o    (out_count)
  );

  assign out_pop = pay_valid_o && pay_ready_i;
  assign pay_done_o = pay_done_q;

  assign busy_o = paying_q || read1_q || chunk_valid_q || tail_q || out_count != '0;

  `KS_ASSERT(out_room_a, out_push |-> out_room)
  `KS_ASSERT(credit_bound_a, 32'(credits_q) + 32'(out_count) <= OutDepth)
  `KS_ASSERT(pay_stable_a, pay_valid_o && !pay_ready_i |=> pay_valid_o && $stable(pay_o))
  `KS_ASSERT(tail_alone_a, tail_q |-> !chunk_valid_q)
  `KS_ASSERT(start_idle_a, pay_start_i |-> !busy_o)
  `KS_ASSERT(chunk_fits_a, paying_q |-> 32'(chunk_units) <= UnitsPerBeat)

endmodule
