// Two-port RAM, one read and one write port

`include "ks_assert.svh"

module ks_ram_1r1w #(
    parameter int unsigned WIDTH = 32,
    parameter int unsigned DEPTH = 64,
    localparam int unsigned AddrWidth = $clog2(DEPTH)
) (
    input  logic                 clk_i,
    // Used by the checks only. An instance that leaves it open is also checked in reset.
    input  logic                 rst_ni = 1'b1,
    input  logic                 we_i,
    input  logic [AddrWidth-1:0] waddr_i,
    input  logic [    WIDTH-1:0] wdata_i,
    input  logic                 re_i,
    input  logic [AddrWidth-1:0] raddr_i,
    output logic [    WIDTH-1:0] rdata_o
);

  // Arrays above this size go to macros, because the flow refuses them
  localparam int unsigned MaxFlopBits = 4096;

`ifdef KS_ASAP7_MACROS
  localparam bit MacrosEnabled = 1'b1;
`else
  localparam bit MacrosEnabled = 1'b0;
`endif
  localparam bit UseMacros = MacrosEnabled && WIDTH * DEPTH > MaxFlopBits;

  // ASAP7 two-port register files: depth, width and area in 0.1 um2
  localparam int unsigned NumMacros = 3;
  localparam int unsigned MacroDepth[NumMacros] = '{128, 64, 32};
  localparam int unsigned MacroWidth[NumMacros] = '{64, 64, 46};
  localparam int unsigned MacroArea[NumMacros] = '{2752, 2293, 824};

  // Charge each tile for its halo and output mux, as in the single-port RAM
  localparam int unsigned TileOverhead = 3000;

  // Pick the macro with the smallest total cost
  function automatic int unsigned best_macro();
    int unsigned best = 0;
    int unsigned best_cost = 0;
    for (int unsigned i = 0; i < NumMacros; i++) begin
      int unsigned rows = (DEPTH + MacroDepth[i] - 1) / MacroDepth[i];
      int unsigned columns = (WIDTH + MacroWidth[i] - 1) / MacroWidth[i];
      int unsigned cost = rows * columns * (MacroArea[i] + TileOverhead);
      if (i == 0 || cost < best_cost) begin
        best = i;
        best_cost = cost;
      end
    end
    return best;
  endfunction

  // A read of the address written in the same cycle returns the old data in
  // both implementations. Users must not depend on it.
  if (!UseMacros) begin : g_array
    logic [WIDTH-1:0] mem_q[DEPTH];
    logic [WIDTH-1:0] rdata_q;

    always_ff @(posedge clk_i) begin
      if (we_i) begin
        mem_q[waddr_i] <= wdata_i;
      end
      if (re_i) begin
        rdata_q <= mem_q[raddr_i];
      end
    end

    assign rdata_o = rdata_q;

  end else begin : g_macro
    localparam int unsigned Macro = best_macro();
    localparam int unsigned TileDepth = MacroDepth[Macro];
    localparam int unsigned TileWidth = MacroWidth[Macro];
    localparam int unsigned TileAddrWidth = $clog2(TileDepth);
    localparam int unsigned Rows = (DEPTH + TileDepth - 1) / TileDepth;
    localparam int unsigned Columns = (WIDTH + TileWidth - 1) / TileWidth;
    localparam int unsigned RowWidth = Rows > 1 ? $clog2(Rows) : 1;
    localparam int unsigned PadWidth = Columns * TileWidth;
    localparam int unsigned LowWidth = AddrWidth < TileAddrWidth ? AddrWidth : TileAddrWidth;

    logic [TileAddrWidth-1:0] tile_waddr;
    logic [TileAddrWidth-1:0] tile_raddr;
    logic [RowWidth-1:0] write_row;
    logic [RowWidth-1:0] read_row;
    logic [RowWidth-1:0] read_row_q;
    logic [PadWidth-1:0] wdata_pad;
    logic [PadWidth-1:0] wmask_pad;
    logic [PadWidth-1:0] tile_rdata[Rows];

    // Split the addresses into tile row and word within the tile
    assign tile_waddr = TileAddrWidth'(waddr_i[LowWidth-1:0]);
    assign tile_raddr = TileAddrWidth'(raddr_i[LowWidth-1:0]);
    if (Rows > 1) begin : g_rows
      assign write_row = RowWidth'(waddr_i >> TileAddrWidth);
      assign read_row  = RowWidth'(raddr_i >> TileAddrWidth);
    end else begin : g_one_row
      assign write_row = '0;
      assign read_row  = '0;
    end

    // Write whole words; the padding bits stay masked
    assign wdata_pad = PadWidth'(wdata_i);
    assign wmask_pad = PadWidth'({WIDTH{1'b1}});

    // Remember which row the last read came from
    always_ff @(posedge clk_i) begin
      if (re_i) begin
        read_row_q <= read_row;
      end
    end

    assign rdata_o = tile_rdata[read_row_q][WIDTH-1:0];

    for (genvar r = 0; r < Rows; r++) begin : g_row
      logic write_enable;
      logic read_enable;
      assign write_enable = we_i && write_row == RowWidth'(r);
      assign read_enable  = re_i && read_row == RowWidth'(r);

      for (genvar c = 0; c < Columns; c++) begin : g_column
        logic [TileWidth-1:0] wdata;
        logic [TileWidth-1:0] wmask;
        logic [TileWidth-1:0] rdata;

        assign wdata = wdata_pad[c*TileWidth+:TileWidth];
        assign wmask = wmask_pad[c*TileWidth+:TileWidth];
        assign tile_rdata[r][c*TileWidth+:TileWidth] = rdata;

        if (Macro == 0) begin : g_128x64
          fakeregfile_128x64 u_macro (
              .rclk     (clk_i),
              .wclk     (clk_i),
              .ren_in   (read_enable),
              .wen_in   (write_enable),
              .raddr_in (tile_raddr),
              .waddr_in (tile_waddr),
              .wdata_in (wdata),
              .wmask_in (wmask),
              .rdata_out(rdata)
          );
        end else if (Macro == 1) begin : g_64x64
          fakeregfile_64x64 u_macro (
              .rclk     (clk_i),
              .wclk     (clk_i),
              .ren_in   (read_enable),
              .wen_in   (write_enable),
              .raddr_in (tile_raddr),
              .waddr_in (tile_waddr),
              .wdata_in (wdata),
              .wmask_in (wmask),
              .rdata_out(rdata)
          );
        end else begin : g_32x46
          fakeregfile_32x46 u_macro (
              .rclk     (clk_i),
              .wclk     (clk_i),
              .ren_in   (read_enable),
              .wen_in   (write_enable),
              .raddr_in (tile_raddr),
              .waddr_in (tile_waddr),
              .wdata_in (wdata),
              .wmask_in (wmask),
              .rdata_out(rdata)
          );
        end
      end
    end
  end

  // Check parameters and addresses
  `KS_ASSERT_INIT(g_width_check, WIDTH >= 1)
  `KS_ASSERT_INIT(g_depth_check, DEPTH >= 2)
  `KS_ASSERT(waddr_in_range_a, we_i |-> 32'(waddr_i) < DEPTH)
  `KS_ASSERT(raddr_in_range_a, re_i |-> 32'(raddr_i) < DEPTH)

endmodule
