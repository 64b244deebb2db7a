// Parity structure of a load

`include "ks_assert.svh"

module ks_profile_parity
  import ks_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // Accepted OPEN with the geometry of the load
    input logic       open_i,
    input block_row_t mb_i,
    input block_col_t nb_i,

    // Each stored entry, in load order
    input logic       entry_i,
    input block_row_t row_i,
    input block_col_t col_i,
    input shift_t     shift_i,

    // Structure of the entries stored so far
    output logic         encodable_o,
    output parity_info_t parity_o
);

  localparam int unsigned MinRows = 3;

  typedef enum logic [1:0] {
    MiddleNone = 2'd0,
    MiddleOne  = 2'd1,
    MiddleMany = 2'd2
  } middle_e;

  // Geometry of the load
  block_row_t mb_q;
  block_row_t last_row_q;
  block_col_t kb_q;

  // Column kb: rows 0 and mb - 1 with shift a, one row r between with shift b
  logic top_q;
  logic bottom_q;
  middle_e middle_q;
  shift_t shift_a_q;
  shift_t shift_b_q;
  block_row_t row_r_q;

  // Columns kb + j: rows j - 1 and j of shift 0 seen, or any other circulant
  logic [MaxRows-1:1] upper_q;
  logic [MaxRows-1:1] lower_q;
  logic [MaxRows-1:1] extra_q;

  // Place the entry among the parity columns
  logic [BlockColW:0] offset;
  logic in_parity;
  block_row_t column;
  logic zero_shift;

  assign offset = {1'b0, col_i} - {1'b0, kb_q};
  assign in_parity = !offset[BlockColW];
  assign column = offset[BlockRowW-1:0];
  assign zero_shift = shift_i == '0;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      mb_q <= '0;
      last_row_q <= '0;
      kb_q <= '0;
      top_q <= 1'b0;
      bottom_q <= 1'b0;
      middle_q <= MiddleNone;
      upper_q <= '0;
      lower_q <= '0;
      extra_q <= '0;
    end else if (open_i) begin
      mb_q <= mb_i;
      last_row_q <= mb_i - 1'b1;
      kb_q <= nb_i - BlockColW'(mb_i);
      top_q <= 1'b0;
      bottom_q <= 1'b0;
      middle_q <= MiddleNone;
      upper_q <= '0;
      lower_q <= '0;
      extra_q <= '0;
    end else if (entry_i && in_parity) begin
      if (column == '0) begin
        // Row 0 always comes before row mb - 1, so its shift is known there
        if (row_i == '0) begin
          top_q <= 1'b1;
        end else if (row_i == last_row_q) begin
          bottom_q <= top_q && shift_i == shift_a_q;
        end else begin
          middle_q <= middle_q == MiddleNone ? MiddleOne : MiddleMany;
        end
      end
      for (int unsigned j = 1; j < MaxRows; j++) begin
        if (column == BlockRowW'(j)) begin
          if (zero_shift && row_i == BlockRowW'(j - 1)) begin
            upper_q[j] <= 1'b1;
          end else if (zero_shift && row_i == BlockRowW'(j)) begin
            lower_q[j] <= 1'b1;
          end else begin
            extra_q[j] <= 1'b1;
          end
        end
      end
    end
  end

  // Keep the shifts and the row r of column kb
  always_ff @(posedge clk_i) begin
    if (entry_i && in_parity && column == '0) begin
      if (row_i == '0) begin
        shift_a_q <= shift_i;
      end else if (row_i != last_row_q && middle_q == MiddleNone) begin
        shift_b_q <= shift_i;
        row_r_q   <= row_i;
      end
    end
  end

  // Combine the flags of the columns that the geometry uses
  logic [MaxRows-1:1] column_ok;

  for (genvar j = 1; j < MaxRows; j++) begin : g_column
    assign column_ok[j] = BlockRowW'(j) >= mb_q || upper_q[j] && lower_q[j] && !extra_q[j];
  end

  assign encodable_o = 32'(mb_q) >= MinRows && top_q && bottom_q && middle_q == MiddleOne &&
      &column_ok;
  assign parity_o = '{shift_a: shift_a_q, shift_b: shift_b_q, row_r: row_r_q};

  // Check the entries against the geometry
  `KS_ASSERT(open_alone_a, open_i |-> !entry_i)
  `KS_ASSERT(entry_in_geometry_a, entry_i && in_parity |-> column < mb_q && row_i < mb_q)
  `KS_ASSERT(bottom_after_top_a, bottom_q |-> top_q)
  `KS_ASSERT(middle_between_a, middle_q != MiddleNone |-> row_r_q != '0 && row_r_q < last_row_q)
  `KS_ASSERT(middle_known_a, middle_q inside {MiddleNone, MiddleOne, MiddleMany})
  `KS_ASSERT_KNOWN(encodable_known_a, encodable_o)

endmodule
