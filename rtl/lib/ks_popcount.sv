// Population count

`include "ks_assert.svh"

// The count is a binary adder tree. The PIPE register stages are spread
// evenly over its levels, the last one at the output.
module ks_popcount #(
    parameter int unsigned WIDTH = 256,
    parameter int unsigned PIPE = 1,
    localparam int unsigned CountWidth = $clog2(WIDTH + 1)
) (
    // Unused when PIPE is 0
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic                  clk_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic [     WIDTH-1:0] data_i,
    output logic [CountWidth-1:0] count_o
);

  localparam int unsigned Levels = $clog2(WIDTH);

  // Number of register stages placed after a level
  function automatic int unsigned stages_after(int unsigned level);
    int unsigned stages = 0;
    for (int unsigned k = 1; k <= PIPE; k++) begin
      if ((k * Levels + PIPE - 1) / PIPE == level) begin
        stages++;
      end
    end
    return stages;
  endfunction

  function automatic int unsigned nodes(int unsigned level);
    return (WIDTH + (1 << level) - 1) >> level;
  endfunction

  function automatic int unsigned node_width(int unsigned level);
    return level + 1 < CountWidth ? level + 1 : CountWidth;
  endfunction

  for (genvar l = 0; l <= Levels; l++) begin : g_level
    localparam int unsigned Nodes = nodes(l);
    localparam int unsigned NodeWidth = node_width(l);
    localparam int unsigned Stages = stages_after(l);

    logic [Nodes*NodeWidth-1:0] sum;
    logic [Nodes*NodeWidth-1:0] stage[Stages+1];
    logic [Nodes*NodeWidth-1:0] level_out;

    // Add pairs of the level below
    if (l == 0) begin : g_leaves
      assign sum = data_i;
    end else begin : g_add
      localparam int unsigned BelowWidth = node_width(l - 1);
      localparam int unsigned BelowNodes = nodes(l - 1);
      for (genvar j = 0; j < Nodes; j++) begin : g_node
        logic [NodeWidth-1:0] left;
        assign left = NodeWidth'(g_level[l-1].level_out[2*j*BelowWidth+:BelowWidth]);
        if (2 * j + 1 < BelowNodes) begin : g_pair
          logic [NodeWidth-1:0] right;
          assign right = NodeWidth'(g_level[l-1].level_out[(2*j+1)*BelowWidth+:BelowWidth]);
          assign sum[j*NodeWidth+:NodeWidth] = left + right;
        end else begin : g_single
          assign sum[j*NodeWidth+:NodeWidth] = left;
        end
      end
    end

    // Register the level as often as placed
    assign stage[0] = sum;
    for (genvar s = 1; s <= Stages; s++) begin : g_stage
      always_ff @(posedge clk_i) begin
        stage[s] <= stage[s-1];
      end
    end
    assign level_out = stage[Stages];
  end

  assign count_o = g_level[Levels].level_out;

  `KS_ASSERT_INIT(g_width_check, WIDTH >= 2)
  `KS_ASSERT_INIT(g_pipe_check, PIPE <= 8)

endmodule
