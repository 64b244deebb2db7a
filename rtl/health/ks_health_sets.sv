// Health table set memory

`include "ks_assert.svh"

module ks_health_sets
  import ks_pkg::*;
  import ks_health_pkg::*;
#(
    parameter  int unsigned SETS = 1024,
    localparam int unsigned SetW = $clog2(SETS)
) (
    input logic clk_i,
    input logic rst_ni,

    // Read of a set, and its line two cycles later
    input  logic                   read_i,
    input  logic        [SetW-1:0] read_set_i,
    input  logic        [SetW-1:0] line_set_i,
    output table_line_t            line_o,

    // Write of a line, registered before it reaches the macros
    input logic                   write_i,
    input logic        [SetW-1:0] write_set_i,
    input table_line_t            write_line_i,

    // Writes still on their way into the macros
    output logic                   write_valid_o,
    output logic        [SetW-1:0] write_set_o,
    output table_line_t            write_line_o,
    output table_line_t            held_line_o
);

  // Keep the lines in banks of 128 sets, one row of fakeregfile_128x64 each
  ks_ram_banked #(
      .SETS     (SETS),
      .WIDTH    ($bits(table_line_t)),
      .BANK_SETS(128)
  ) u_banks (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .read_i       (read_i),
      .read_set_i   (read_set_i),
      .line_set_i   (line_set_i),
      .line_o       (line_o),
      .write_i      (write_i),
      .write_set_i  (write_set_i),
      .write_line_i (write_line_i),
      .write_valid_o(write_valid_o),
      .write_set_o  (write_set_o),
      .write_line_o (write_line_o),
      .held_line_o  (held_line_o)
  );

  // Check the set count the table needs
  `KS_ASSERT_INIT(g_sets_check, SETS >= 2 && (1 << SetW) == SETS)

endmodule
