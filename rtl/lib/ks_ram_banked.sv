// Banked line memory, one read and one write port

`include "ks_assert.svh"

module ks_ram_banked #(
    parameter  int unsigned SETS      = 1024,
    parameter  int unsigned WIDTH     = 64,
    parameter  int unsigned BANK_SETS = 128,
    localparam int unsigned SetW      = $clog2(SETS)
) (
    input logic clk_i,
    input logic rst_ni,

    // Read of a set, and its line two cycles later
    input  logic             read_i,
    input  logic [ SetW-1:0] read_set_i,
    input  logic [ SetW-1:0] line_set_i,
    output logic [WIDTH-1:0] line_o,

    // Write of a line, registered before it reaches the banks
    input logic             write_i,
    input logic [ SetW-1:0] write_set_i,
    input logic [WIDTH-1:0] write_line_i,

    // Write at the bank inputs in this cycle, and the line written in the last
    output logic             write_valid_o,
    output logic [ SetW-1:0] write_set_o,
    output logic [WIDTH-1:0] write_line_o,
    output logic [WIDTH-1:0] held_line_o
);

  localparam int unsigned BankDepth = SETS < BANK_SETS ? SETS : BANK_SETS;
  localparam int unsigned Banks = (SETS + BankDepth - 1) / BankDepth;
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
  logic [WIDTH-1:0] write_line_q;
  logic [WIDTH-1:0] held_line_q;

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

  // Every address, data and enable pin of the banks is driven straight from a
  // flop. The macro clocks arrive late in layout, and a gate on these paths
  // would need hold buffers that eat its setup margin. The enables are kept
  // inverted in flops that reset to one, because ASAP7 flops with a reset
  // have only a QN output, so each pin hangs on QN without an inverter. The
  // checks below cannot see a gate between flop and pin. They only show that
  // each pin carries the request of the cycle before.
  bank_mask_t read_enable;
  bank_mask_t write_enable;
  logic [Banks-1:0][WIDTH-1:0] bank_rdata;

  assign read_enable  = ~read_idle_q;
  assign write_enable = ~write_idle_q;

  // Place one bank per row of macros, so the RAM wrapper adds no row decode
  for (genvar bank = 0; bank < Banks; bank++) begin : g_bank
    ks_ram_1r1w #(
        .WIDTH(WIDTH),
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

  assign line_o = bank_rdata[bank_index(line_set_i)];

  // Check the parameters
  `KS_ASSERT_INIT(g_width_check, WIDTH >= 1)
  `KS_ASSERT_INIT(g_bank_sets_check, BANK_SETS >= 2 && (1 << $clog2(BANK_SETS)) == BANK_SETS)
  `KS_ASSERT_INIT(g_sets_check, SETS >= 2 && Banks * BankDepth == SETS)

  // Check the sets of every access
  `KS_PROVE(read_range_a, !read_i || 32'(read_set_i) < SETS)
  `KS_PROVE(write_range_a, !write_i || 32'(write_set_i) < SETS)
  `KS_PROVE(read_one_bank_a, (read_enable & (read_enable - 1'b1)) == '0)
  `KS_PROVE(write_one_bank_a, (write_enable & (write_enable - 1'b1)) == '0)

  // Check that the bank pins carry the requests of the cycle before
  `KS_ASSERT(read_bank_a, read_i |=> read_enable == bank_of($past(read_set_i)))
  `KS_ASSERT(read_word_a, read_i |=> read_word_q == $past(read_set_i[WordW-1:0]))
  `KS_ASSERT(read_idle_a, !read_i |=> read_enable == '0)
  `KS_ASSERT(write_bank_a, write_i |=> write_enable == bank_of($past(write_set_i)))
  `KS_ASSERT(write_set_a, write_i |=> write_set_q == $past(write_set_i))
  `KS_ASSERT(write_line_a, write_i |=> write_line_q == $past(write_line_i))
  `KS_ASSERT(write_idle_a, !write_i |=> write_enable == '0)
  `KS_ASSERT(write_valid_a, write_valid_q == (write_enable != '0))

  // Check the line outputs: the read line comes from the bank of the read two
  // cycles back, and a bank not read keeps its last line
  `KS_ASSERT(line_set_a, read_i |=> ##1 bank_index(line_set_i) == bank_index($past(read_set_i, 2)))
  `KS_ASSERT(held_line_a, write_valid_q |=> held_line_q == $past(write_line_q))
  `KS_ASSERT(held_stable_a, !write_valid_q |=> $stable(held_line_q))
  for (genvar bank = 0; bank < Banks; bank++) begin : g_bank_check
    `KS_ASSERT(line_kept_a, !read_enable[bank] |=> $stable(bank_rdata[bank]))
  end

endmodule
