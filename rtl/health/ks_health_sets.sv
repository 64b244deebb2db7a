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

    // Read of a set, and its line one cycle later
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

  localparam int unsigned MacroDepth = 128;
  localparam int unsigned BankDepth = SETS < MacroDepth ? SETS : MacroDepth;
  localparam int unsigned Banks = SETS / BankDepth;
  localparam int unsigned WordW = $clog2(BankDepth);
  localparam int unsigned BankW = Banks > 1 ? $clog2(Banks) : 1;

  typedef logic [SetW-1:0] set_t;
  typedef logic [Banks-1:0] bank_mask_t;
  typedef logic [BankW-1:0] bank_t;
  typedef logic [WordW-1:0] word_t;

  // Shift a wider copy, so that a single bank (SetW == WordW) selects bank 0
  // without a shift past the operand
  function automatic bank_t bank_index(set_t set);
    logic [SetW:0] wide;
    wide = {1'b0, set};
    return bank_t'(wide >> WordW);
  endfunction

  function automatic bank_mask_t bank_of(set_t set);
    return bank_mask_t'(1) << bank_index(set);
  endfunction

  // Register the read address
  bank_mask_t read_idle_q;
  word_t read_word_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_idle_q <= '1;
    end else begin
      read_idle_q <= read_i ? ~bank_of(read_set_i) : '1;
    end
  end

  always_ff @(posedge clk_i) begin
    if (read_i) begin
      read_word_q <= read_set_i[WordW-1:0];
    end
  end

  // Register the write, and keep the line that lands in this cycle
  logic write_valid_q;
  bank_mask_t write_idle_q;
  set_t write_set_q;
  table_line_t write_line_q;
  table_line_t held_line_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      write_valid_q <= 1'b0;
      write_idle_q  <= '1;
    end else begin
      write_valid_q <= write_i;
      write_idle_q  <= write_i ? ~bank_of(write_set_i) : '1;
    end
  end

  always_ff @(posedge clk_i) begin
    if (write_i) begin
      write_set_q  <= write_set_i;
      write_line_q <= write_line_i;
    end
    held_line_q <= write_line_q;
  end

  assign write_valid_o = write_valid_q;
  assign write_set_o   = write_set_q;
  assign write_line_o  = write_line_q;
  assign held_line_o   = held_line_q;

  // Banks of 128 sets, one row of fakeregfile_128x64 macros each. The macro
  // clocks arrive late in layout, so every address, data and enable pin is
  // driven straight from a flop. The enables are kept inverted in flops that
  // reset to one, because ASAP7 flops with a reset only have a QN output and
  // the pin can then hang on it without an inverter.
  bank_mask_t read_enable;
  bank_mask_t write_enable;
  logic [$bits(table_line_t)-1:0] bank_rdata[Banks];

  assign read_enable  = ~read_idle_q;
  assign write_enable = ~write_idle_q;

  for (genvar bank = 0; bank < Banks; bank++) begin : g_bank
    ks_ram_1r1w #(
        .WIDTH($bits(table_line_t)),
        .DEPTH(BankDepth)
    ) u_lines (
        .clk_i  (clk_i),
        .rst_ni (rst_ni),
        .we_i   (write_enable[bank]),
        .waddr_i(write_set_q[WordW-1:0]),
        .wdata_i(write_line_q),
        .re_i   (read_enable[bank]),
        .raddr_i(read_word_q),
        .rdata_o(bank_rdata[bank])
    );
  end

  assign line_o = table_line_t'(bank_rdata[bank_index(line_set_i)]);

  // Check the parameters
  `KS_ASSERT_INIT(g_sets_check, SETS >= 2 && (1 << SetW) == SETS && Banks * BankDepth == SETS)

  // Check that the macro pins carry the requests of the cycle before
  `KS_ASSERT(read_bank_a, read_i |=> read_enable == bank_of($past(read_set_i)))
  `KS_ASSERT(read_word_a, read_i |=> read_word_q == $past(read_set_i[WordW-1:0]))
  `KS_ASSERT(read_idle_a, !read_i |=> read_enable == '0)
  `KS_ASSERT(write_bank_a, write_i |=> write_enable == bank_of($past(write_set_i)))
  `KS_ASSERT(write_line_a, write_i |=> write_line_q == $past(write_line_i))
  `KS_ASSERT(write_idle_a, !write_i |=> write_enable == '0)
  `KS_ASSERT(line_set_a, read_i |=> ##1 bank_index(line_set_i) == bank_index($past(read_set_i, 2)))

endmodule
