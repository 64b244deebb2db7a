// CRC-32 over 256-bit beats

`include "ks_assert.svh"

// The CRC is linear, so a beat of n bytes from state S ends in
// A^(8n) S xor D(0...0 b0 ... bn-1), where A advances the register by one zero
// bit and D is the CRC of the beat from a zero state. Leading zeros do not
// change a zero state, so every beat is right-aligned and takes one 256-bit
// data term. Only the last beat of a message can be short, and nothing waits
// on its result, so its A^(8n) is applied in a separate pipeline and the
// running state only ever advances by whole beats.
module ks_crc32 (
    input logic clk_i,
    input logic rst_ni,

    input  logic         in_valid_i,
    output logic         in_ready_o,
    input  logic         in_first_i,
    input  logic         in_last_i,
    input  logic [255:0] in_data_i,
    input  logic [  5:0] in_bytes_i,

    output logic        out_valid_o,
    output logic [31:0] out_crc_o,
    output logic        out_residue_ok_o
);

  localparam int unsigned BeatBits = 256;
  localparam int unsigned BeatBytes = BeatBits / 8;
  localparam logic [31:0] Poly = 32'hEDB88320;
  localparam logic [31:0] Init = 32'hFFFFFFFF;
  localparam logic [31:0] FinalXor = 32'hFFFFFFFF;

  // Register contents after a message followed by its own CRC
  localparam logic [31:0] Residue = 32'hDEBB20E3;

  // Advance a state over zero bits, one bit at a time
  function automatic logic [31:0] shift_zeros(logic [31:0] state, int unsigned bits);
    logic [31:0] result = state;
    for (int unsigned i = 0; i < bits; i++) begin
      result = result[0] ? (result >> 1) ^ Poly : result >> 1;
    end
    return result;
  endfunction

  // Rows of the matrix that advances the state over zero bits
  function automatic logic [31:0][31:0] advance_rows(int unsigned bits);
    logic [31:0][31:0] rows = '0;
    for (int unsigned j = 0; j < 32; j++) begin
      logic [31:0] column = shift_zeros(32'(1) << j, bits);
      for (int unsigned i = 0; i < 32; i++) begin
        rows[i][j] = column[i];
      end
    end
    return rows;
  endfunction

  // Rows of the matrix that maps a beat to its CRC from a zero state. Data bit
  // p loads the polynomial and is then followed by 255 - p zero bits.
  function automatic logic [31:0][BeatBits-1:0] data_rows();
    logic [31:0][BeatBits-1:0] rows = '0;
    logic [31:0] column = Poly;
    for (int p = BeatBits - 1; p >= 0; p--) begin
      for (int unsigned i = 0; i < 32; i++) begin
        rows[i][p] = column[i];
      end
      column = shift_zeros(column, 1);
    end
    return rows;
  endfunction

  function automatic logic [31:0] multiply(logic [31:0][31:0] rows, logic [31:0] state);
    logic [31:0] result;
    for (int unsigned i = 0; i < 32; i++) begin
      result[i] = ^(rows[i] & state);
    end
    return result;
  endfunction

  localparam logic [31:0][BeatBits-1:0] DataRows = data_rows();
  localparam logic [31:0][31:0] Advance32 = advance_rows(256);
  localparam logic [31:0][31:0] Advance16 = advance_rows(128);
  localparam logic [31:0][31:0] Advance8 = advance_rows(64);
  localparam logic [31:0][31:0] Advance4 = advance_rows(32);
  localparam logic [31:0][31:0] Advance2 = advance_rows(16);
  localparam logic [31:0][31:0] Advance1 = advance_rows(8);

  logic in_ready_q;
  logic accept;
  logic open_q;

  assign in_ready_o = in_ready_q;
  assign accept = in_valid_i && in_ready_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      in_ready_q <= 1'b0;
      open_q <= 1'b0;
    end else begin
      in_ready_q <= 1'b1;
      if (accept) begin
        open_q <= !in_last_i;
      end
    end
  end

  // Right-align the beat and reduce it to its data term
  logic [4:0] pad_bytes;
  logic [BeatBits-1:0] aligned;
  logic [31:0] term;

  assign pad_bytes = 5'(6'(BeatBytes) - in_bytes_i);
  assign aligned   = in_data_i << {pad_bytes, 3'b000};

  for (genvar i = 0; i < 32; i++) begin : g_term
    assign term[i] = ^(aligned & DataRows[i]);
  end

  logic beat_valid_q;
  logic beat_first_q;
  logic beat_last_q;
  logic [5:0] beat_bytes_q;
  logic [31:0] beat_term_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      beat_valid_q <= 1'b0;
    end else begin
      beat_valid_q <= accept;
    end
  end

  always_ff @(posedge clk_i) begin
    if (accept) begin
      beat_first_q <= in_first_i;
      beat_last_q  <= in_last_i;
      beat_bytes_q <= in_bytes_i;
      beat_term_q  <= term;
    end
  end

  // Advance the running state by whole beats
  logic [31:0] state;
  logic [31:0] state_q;

  assign state = beat_first_q ? Init : state_q;

  always_ff @(posedge clk_i) begin
    if (beat_valid_q && !beat_last_q) begin
      state_q <= multiply(Advance32, state) ^ beat_term_q;
    end
  end

  // Apply the high length bits of the last beat
  logic [31:0] tail_state;
  logic tail_valid_q;
  logic [31:0] tail_state_q;
  logic [31:0] tail_term_q;
  logic [2:0] tail_bytes_q;

  always_comb begin
    tail_state = state;
    if (beat_bytes_q[5]) begin
      tail_state = multiply(Advance32, tail_state);
    end
    if (beat_bytes_q[4]) begin
      tail_state = multiply(Advance16, tail_state);
    end
    if (beat_bytes_q[3]) begin
      tail_state = multiply(Advance8, tail_state);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tail_valid_q <= 1'b0;
    end else begin
      tail_valid_q <= beat_valid_q && beat_last_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (beat_valid_q && beat_last_q) begin
      tail_state_q <= tail_state;
      tail_term_q  <= beat_term_q;
      tail_bytes_q <= beat_bytes_q[2:0];
    end
  end

  // Apply the low length bits, add the data term and finish
  logic [31:0] final_state;
  logic out_valid_q;
  logic [31:0] out_crc_q;
  logic out_residue_ok_q;

  always_comb begin
    final_state = tail_state_q;
    if (tail_bytes_q[2]) begin
      final_state = multiply(Advance4, final_state);
    end
    if (tail_bytes_q[1]) begin
      final_state = multiply(Advance2, final_state);
    end
    if (tail_bytes_q[0]) begin
      final_state = multiply(Advance1, final_state);
    end
    final_state = final_state ^ tail_term_q;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_valid_q <= 1'b0;
    end else begin
      out_valid_q <= tail_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (tail_valid_q) begin
      out_crc_q <= final_state ^ FinalXor;
      out_residue_ok_q <= final_state == Residue;
    end
  end

  assign out_valid_o = out_valid_q;
  assign out_crc_o = out_crc_q;
  assign out_residue_ok_o = out_residue_ok_q;

  // Check the beat protocol
  `KS_ASSERT(bytes_range_a, in_valid_i |-> in_bytes_i != '0 && in_bytes_i <= 6'(BeatBytes))
  `KS_ASSERT(short_only_last_a, in_valid_i && !in_last_i |-> in_bytes_i == 6'(BeatBytes))
  `KS_ASSERT(starts_with_first_a, in_valid_i && !open_q |-> in_first_i)
  `KS_ASSERT(stable_while_waiting_a, in_valid_i && !in_ready_o |=> in_valid_i && $stable
                                     ({in_first_i, in_last_i, in_data_i, in_bytes_i}))
  `KS_ASSERT_KNOWN(out_valid_known_a, out_valid_o)
  `KS_COVER(short_last_c, accept && in_last_i && in_bytes_i != 6'(BeatBytes))
  `KS_COVER(single_beat_c, accept && in_first_i && in_last_i)

endmodule
