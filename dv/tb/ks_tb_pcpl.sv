// Program completion stream monitor

module ks_tb_pcpl
  import ks_pkg::*;
(
    input  logic      clk_i,
    input  logic      rst_ni,
    input  logic      pcpl_valid_i,
    output logic      pcpl_ready_o,
    input  prog_cpl_t pcpl_i
);

  int unsigned ready_percent = 70;
  int unsigned received = 0;
  bit hold = 0;
  prog_cpl_t held_cpl;
  bit was_stalled = 0;

  initial pcpl_ready_o = 0;

  // Drive random backpressure
  always @(posedge clk_i) begin
    pcpl_ready_o <= !hold && ($urandom_range(99) < ready_percent);
  end

  // Check that a stalled completion stays put
  always @(posedge clk_i) begin
    if (!rst_ni) begin
      was_stalled <= 0;
    end else begin
      if (was_stalled && (!pcpl_valid_i || pcpl_i !== held_cpl)) begin
        ks_tb_pkg::fail("pcpl: program completion changed or dropped while stalled");
      end
      if (pcpl_valid_i && pcpl_ready_o) received++;
      was_stalled <= pcpl_valid_i && !pcpl_ready_o;
      held_cpl <= pcpl_i;
    end
  end

endmodule
