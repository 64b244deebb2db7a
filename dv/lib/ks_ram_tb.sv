// RAM wrapper testbench

module ks_ram_tb;

  import ks_lib_tb_pkg::*;

  localparam int unsigned TimeoutNs = 2_000_000;

  logic done;

  ks_ram_test u_ram (.done_o(done));

  initial begin
    // Let every test clear its done flag, which starts random
    #1;
    fork
      wait (done);
      #(TimeoutNs * 1ns);
    join_any
    if (!done) begin
      $display("FAIL timeout");
      failed++;
    end
    summary();
    if (failed != 0) begin
      $fatal(1);
    end
    $finish;
  end

endmodule
