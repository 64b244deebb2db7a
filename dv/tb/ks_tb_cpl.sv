// Completion stream monitor

module ks_tb_cpl
  import ks_pkg::*;
(
    input  logic clk_i,
    input  logic rst_ni,
    input  logic cpl_valid_i,
    output logic cpl_ready_o,
    input  cpl_t cpl_i
);

  int unsigned ready_percent = 70;
  int unsigned received = 0;
  bit hold = 0;
  cpl_t held_cpl;
  bit was_stalled = 0;

  initial cpl_ready_o = 0;

  // Drive random backpressure
  always @(posedge clk_i) begin
    cpl_ready_o <= !hold && ($urandom_range(99) < ready_percent);
  end

  // Check that a stalled completion stays put
  always @(posedge clk_i) begin
    if (!rst_ni) begin
      was_stalled <= 0;
    end else begin
      if (was_stalled && (!cpl_valid_i || cpl_i !== held_cpl)) begin
        ks_tb_pkg::fail("cpl: completion changed or dropped while stalled");
      end
      if (cpl_valid_i && cpl_ready_o) received++;
      was_stalled <= cpl_valid_i && !cpl_ready_o;
      held_cpl <= cpl_i;
    end
  end

endmodule
