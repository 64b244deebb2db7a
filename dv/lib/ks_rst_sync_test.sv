// Reset synchronizer test

module ks_rst_sync_test (
    output logic done_o
);

  import ks_lib_tb_pkg::*;

  logic clk;
  logic rst_n;
  logic rst_sync_n;
  int unsigned errors;

  initial clk = 1'b0;
  always #5 clk = ~clk;

  ks_tb_reset u_reset (
      .clk_i (clk),
      .rst_no(rst_n)
  );

  // Start reset with a falling edge, as the flops reset on the edge
  initial u_reset.power_on();

  ks_rst_sync u_dut (
      .clk_i (clk),
      .rst_ni(rst_n),
      .rst_no(rst_sync_n)
  );

  // Release, count the edges until the output follows, then assert between edges
  task automatic cycle_reset(int unsigned low_cycles);
    repeat (low_cycles) @(negedge clk);
    if (rst_sync_n) begin
      errors++;
      $display("  rst_sync: output high in reset at %0t", $time);
    end
    u_reset.release_now();
    for (int unsigned edge_count = 1; edge_count <= 3; edge_count++) begin
      @(posedge clk);
      #1;
      if (rst_sync_n != (edge_count >= 2)) begin
        errors++;
        $display("  rst_sync: output %b after %0d edges", rst_sync_n, edge_count);
      end
    end
    repeat ($urandom_range(4)) @(posedge clk);
    #3;
    u_reset.enter_now();
    #1;
    if (rst_sync_n) begin
      errors++;
      $display("  rst_sync: reset did not assert at once at %0t", $time);
    end
  endtask

  initial begin
    done_o = 1'b0;
    errors = 0;
    void'($urandom(26));
    for (int unsigned round = 0; round < 5; round++) begin
      cycle_reset(1 + $urandom_range(3));
    end
    report("rst_sync: assert at once, release after two edges", errors);
    done_o = 1'b1;
  end

endmodule
