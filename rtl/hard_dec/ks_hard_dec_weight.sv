// Syndrome weight counter

`include "ks_assert.svh"

module ks_hard_dec_weight
  import ks_pkg::*;
#(
    parameter int unsigned LANES = 256
) (
    input logic clk_i,
    input logic rst_ni,

    input  logic                          start_i,
    input  logic [MaxRows-1:0][LANES-1:0] synd_i,
    output logic                          busy_o,
    output logic                          done_o,
    output logic [  SyndW-1:0]            weight_o
);

  localparam int unsigned RowIdxW = $clog2(MaxRows);
  localparam int unsigned CountPipe = 2;
  localparam int unsigned CountW = $clog2(LANES + 1);
  localparam int unsigned Latency = CountPipe + 1;
  localparam logic [RowIdxW-1:0] LastRow = RowIdxW'(MaxRows - 1);

  logic               run_q;
  logic [RowIdxW-1:0] row_q;
  logic [  LANES-1:0] row_data_q;
  logic [Latency-1:0] count_valid_q;
  logic [Latency-1:0] count_last_q;
  logic [ CountW-1:0] row_count;
  logic [  SyndW-1:0] weight_q;
  logic               done_q;

  // Walk the rows, one a cycle
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      run_q <= 1'b0;
      row_q <= '0;
      count_valid_q <= '0;
      count_last_q <= '0;
      done_q <= 1'b0;
    end else begin
      if (start_i) begin
        run_q <= 1'b1;
        row_q <= '0;
      end else if (run_q) begin
        run_q <= row_q != LastRow;
        row_q <= row_q + 1'b1;
      end
      count_valid_q <= {count_valid_q[Latency-2:0], run_q};
      count_last_q <= {count_last_q[Latency-2:0], run_q && row_q == LastRow};
      done_q <= count_valid_q[Latency-1] && count_last_q[Latency-1];
    end
  end

  always_ff @(posedge clk_i) begin
    row_data_q <= synd_i[row_q];
  end

  ks_popcount #(
      .WIDTH(LANES),
      .PIPE (CountPipe)
  ) u_count (
      .clk_i  (clk_i),
      .data_i (row_data_q),
      .count_o(row_count)
  );

  // Sum the row counts
  always_ff @(posedge clk_i) begin
    if (start_i) begin
      weight_q <= '0;
    end else if (count_valid_q[Latency-1]) begin
      weight_q <= weight_q + SyndW'(row_count);
    end
  end

  assign busy_o   = run_q || |count_valid_q;
  assign done_o   = done_q;
  assign weight_o = weight_q;

  `KS_ASSERT(start_when_idle_a, start_i |-> !busy_o)
  `KS_ASSERT_INIT(g_row_width_check, MaxRows >= 2)

endmodule
