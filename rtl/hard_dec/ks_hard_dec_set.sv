// Hard decoder frame set

`include "ks_assert.svh"

module ks_hard_dec_set
  import ks_pkg::*;
#(
    parameter int unsigned LANES = 256,
    parameter int unsigned XOR_PORTS = 4,
    localparam int unsigned ColAddrW = $clog2(MaxCols)
) (
    input logic clk_i,
    input logic rst_ni,

    // Channel bits
    input  logic                y_we_i,
    input  logic [ColAddrW-1:0] y_waddr_i,
    input  logic [   LANES-1:0] y_wdata_i,
    input  logic                y_re_i,
    input  logic [ColAddrW-1:0] y_raddr_i,
    output logic [   LANES-1:0] y_rdata_o,

    // Current bits
    input  logic                x_we_i,
    input  logic [ColAddrW-1:0] x_waddr_i,
    input  logic [   LANES-1:0] x_wdata_i,
    input  logic                x_re_i,
    input  logic [ColAddrW-1:0] x_raddr_i,
    output logic [   LANES-1:0] x_rdata_o,

    // Column map copy
    input  logic                   map_we_i,
    input  logic    [ColAddrW-1:0] map_waddr_i,
    input  colmap_t                map_wdata_i,
    input  logic                   map_re_i,
    input  logic    [ColAddrW-1:0] map_raddr_i,
    output colmap_t                map_rdata_o,

    // Syndrome bank
    input  logic                                  synd_clear_i,
    input  logic       [XOR_PORTS-1:0]            synd_xor_en_i,
    input  block_row_t [XOR_PORTS-1:0]            synd_xor_row_i,
    input  logic       [XOR_PORTS-1:0][LANES-1:0] synd_xor_data_i,
    input  logic                                  synd_fold_i,
    input  logic       [  MaxRows-1:0][LANES-1:0] synd_fold_data_i,
    output logic       [  MaxRows-1:0][LANES-1:0] synd_o
);

  ks_ram_1r1w #(
      .WIDTH(LANES),
      .DEPTH(MaxCols)
  ) u_channel (
      .clk_i  (clk_i),
      .rst_ni(rst_ni),
      .we_i   (y_we_i),
      .waddr_i(y_waddr_i),
      .wdata_i(y_wdata_i),
      .re_i   (y_re_i),
      .raddr_i(y_raddr_i),
      .rdata_o(y_rdata_o)
  );

  ks_ram_1r1w #(
      .WIDTH(LANES),
      .DEPTH(MaxCols)
  ) u_current (
      .clk_i  (clk_i),
      .rst_ni(rst_ni),
      .we_i   (x_we_i),
      .waddr_i(x_waddr_i),
      .wdata_i(x_wdata_i),
      .re_i   (x_re_i),
      .raddr_i(x_raddr_i),
      .rdata_o(x_rdata_o)
  );

  ks_ram_1r1w #(
      .WIDTH($bits(colmap_t)),
      .DEPTH(MaxCols)
  ) u_colmap (
      .clk_i  (clk_i),
      .rst_ni(rst_ni),
      .we_i   (map_we_i),
      .waddr_i(map_waddr_i),
      .wdata_i(map_wdata_i),
      .re_i   (map_re_i),
      .raddr_i(map_raddr_i),
      .rdata_o(map_rdata_o)
  );

  // Syndrome rows: cleared before a load, accumulated by the loader, folded by the core
  logic [MaxRows-1:0][LANES-1:0] synd_q;
  logic [MaxRows-1:0][LANES-1:0] synd_flips;

  always_comb begin
    for (int unsigned r = 0; r < MaxRows; r++) begin
      synd_flips[r] = synd_fold_i ? synd_fold_data_i[r] : '0;
      for (int unsigned k = 0; k < XOR_PORTS; k++) begin
        if (synd_xor_en_i[k] && synd_xor_row_i[k] == block_row_t'(r)) begin
          synd_flips[r] = synd_flips[r] ^ synd_xor_data_i[k];
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (synd_clear_i) begin
      synd_q <= '0;
    end else begin
      synd_q <= synd_q ^ synd_flips;
    end
  end

  assign synd_o = synd_q;

  // One writer of the bank at a time
  `KS_ASSERT(synd_one_writer_a, $onehot0({synd_clear_i, |synd_xor_en_i, synd_fold_i}))

  // Accumulating ports name distinct rows within the matrix
  for (genvar a = 0; a < XOR_PORTS; a++) begin : g_port_check
    `KS_ASSERT(xor_row_range_a, synd_xor_en_i[a] |-> synd_xor_row_i[a] < block_row_t'(MaxRows))
    for (genvar b = a + 1; b < XOR_PORTS; b++) begin : g_pair
      `KS_ASSERT(xor_rows_distinct_a,
                 synd_xor_en_i[a] && synd_xor_en_i[b] |-> synd_xor_row_i[a] != synd_xor_row_i[b])
    end
  end

endmodule
