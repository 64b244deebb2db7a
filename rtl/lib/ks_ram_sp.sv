// Single-port RAM

`include "ks_assert.svh"

module ks_ram_sp #(
    parameter int unsigned WIDTH = 32,
    parameter int unsigned DEPTH = 64,
    localparam int unsigned AddrWidth = $clog2(DEPTH)
) (
    input  logic                 clk_i,
    // Used by the checks only. An instance that leaves it open is also checked in reset.
    input  logic                 rst_ni = 1'b1,
    input  logic                 req_i,
    input  logic                 we_i,
    input  logic [AddrWidth-1:0] addr_i,
    input  logic [    WIDTH-1:0] wdata_i,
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

  // ASAP7 single-port macros: depth, width and area in 0.1 um2
  localparam int unsigned NumMacros = 9;
  localparam int unsigned MacroDepth[NumMacros] = '{256, 64, 2048, 128, 256, 256, 64, 64, 64};
  localparam int unsigned MacroWidth[NumMacros] = '{256, 256, 39, 64, 32, 34, 21, 25, 28};
  localparam int unsigned MacroArea[NumMacros] = '{
      27519,
      15174,
      33539,
      3440,
      3440,
      3655,
      564,
      672,
      752
  };

  // Charge each tile for its halo and output mux, so that a deep array is not
  // split into hundreds of small macros.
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

  if (!UseMacros) begin : g_array
    logic [WIDTH-1:0] mem_q[DEPTH];
    logic [WIDTH-1:0] rdata_q;

    always_ff @(posedge clk_i) begin
      if (req_i && we_i) begin
        mem_q[addr_i] <= wdata_i;
      end
      if (req_i && !we_i) begin
        rdata_q <= mem_q[addr_i];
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

    logic [TileAddrWidth-1:0] tile_addr;
    logic [RowWidth-1:0] row;
    logic [RowWidth-1:0] read_row_q;
    logic [PadWidth-1:0] wdata_pad;
    logic [PadWidth-1:0] tile_rdata[Rows];

    // Split the address into tile row and word within the tile
    assign tile_addr = TileAddrWidth'(addr_i[LowWidth-1:0]);
    if (Rows > 1) begin : g_rows
      assign row = RowWidth'(addr_i >> TileAddrWidth);
    end else begin : g_one_row
      assign row = '0;
    end

    assign wdata_pad = PadWidth'(wdata_i);

    // Remember which row the last read came from
    always_ff @(posedge clk_i) begin
      if (req_i && !we_i) begin
        read_row_q <= row;
      end
    end

    // The macros hold rd_out between reads, so the last read data stays
    // selected through writes to any row.
    assign rdata_o = tile_rdata[read_row_q][WIDTH-1:0];

    for (genvar r = 0; r < Rows; r++) begin : g_row
      logic enable;
      assign enable = req_i && row == RowWidth'(r);

      for (genvar c = 0; c < Columns; c++) begin : g_column
        logic [TileWidth-1:0] wd;
        logic [TileWidth-1:0] rd;

        assign wd = wdata_pad[c*TileWidth+:TileWidth];
        assign tile_rdata[r][c*TileWidth+:TileWidth] = rd;

        if (Macro == 0) begin : g_256x256
          fakeram7_256x256 u_macro (
              .clk    (clk_i),
              .ce_in  (enable),
              .we_in  (we_i),
              .addr_in(tile_addr),
              .wd_in  (wd),
              .rd_out (rd)
          );
        end else if (Macro == 1) begin : g_64x256
          fakeram7_64x256 u_macro (
              .clk    (clk_i),
              .ce_in  (enable),
              .we_in  (we_i),
              .addr_in(tile_addr),
              .wd_in  (wd),
              .rd_out (rd)
          );
        end else if (Macro == 2) begin : g_2048x39
          fakeram7_2048x39 u_macro (
              .clk    (clk_i),
              .ce_in  (enable),
              .we_in  (we_i),
              .addr_in(tile_addr),
              .wd_in  (wd),
              .rd_out (rd)
          );
        end else if (Macro == 3) begin : g_128x64
          fakeram7_128x64 u_macro (
              .clk    (clk_i),
              .ce_in  (enable),
              .we_in  (we_i),
              .addr_in(tile_addr),
              .wd_in  (wd),
              .rd_out (rd)
          );
        end else if (Macro == 4) begin : g_256x32
          fakeram7_256x32 u_macro (
              .clk    (clk_i),
              .ce_in  (enable),
              .we_in  (we_i),
              .addr_in(tile_addr),
              .wd_in  (wd),
              .rd_out (rd)
          );
        end else if (Macro == 5) begin : g_256x34
          fakeram7_256x34 u_macro (
              .clk    (clk_i),
              .ce_in  (enable),
              .we_in  (we_i),
              .addr_in(tile_addr),
              .wd_in  (wd),
              .rd_out (rd)
          );
        end else if (Macro == 6) begin : g_64x21
          fakeram7_64x21 u_macro (
              .clk    (clk_i),
              .ce_in  (enable),
              .we_in  (we_i),
              .addr_in(tile_addr),
              .wd_in  (wd),
              .rd_out (rd)
          );
        end else if (Macro == 7) begin : g_64x25
          fakeram7_64x25 u_macro (
              .clk    (clk_i),
              .ce_in  (enable),
              .we_in  (we_i),
              .addr_in(tile_addr),
              .wd_in  (wd),
              .rd_out (rd)
          );
        end else begin : g_64x28
          fakeram7_64x28 u_macro (
              .clk    (clk_i),
              .ce_in  (enable),
              .we_in  (we_i),
              .addr_in(tile_addr),
              .wd_in  (wd),
              .rd_out (rd)
          );
        end
      end
    end
  end

  // Check parameters and addresses
  `KS_ASSERT_INIT(g_width_check, WIDTH >= 1)
  `KS_ASSERT_INIT(g_depth_check, DEPTH >= 2)
  `KS_ASSERT(addr_in_range_a, req_i |-> 32'(addr_i) < DEPTH)

endmodule
