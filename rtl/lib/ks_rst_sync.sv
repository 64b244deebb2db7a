// Reset synchronizer

`include "ks_assert.svh"

module ks_rst_sync #(
    parameter int unsigned STAGES = 2
) (
    input  logic clk_i,
    input  logic rst_ni,
    output logic rst_no
);

  // The released reset is also sampled as data by simulation checks that
  // outputs stay quiet in reset, which Verilator reports as a mixed use
  /* verilator lint_off SYNCASYNCNET */
  logic [STAGES-1:0] sync_q;
  /* verilator lint_on SYNCASYNCNET */

  // Assert at once, release through the flop chain
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sync_q <= '0;
    end else begin
      sync_q <= {sync_q[STAGES-2:0], 1'b1};
    end
  end

  assign rst_no = sync_q[STAGES-1];

  `KS_ASSERT_INIT(g_stages_check, STAGES >= 2)
  `KS_ASSERT(release_after_stages_a, $rose(rst_no) |-> $past(rst_ni, STAGES))
  `KS_ASSERT_CLK(low_in_reset_a, !rst_ni ##1 !rst_ni |-> !rst_no, clk_i, 1'b1)

endmodule
