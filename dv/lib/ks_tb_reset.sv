// Unit testbench reset driver

module ks_tb_reset (
    input  logic clk_i,
    output logic rst_no
);

  // Fall just after time zero, so that every asynchronous reset sees an edge
  // before the first clock, whatever the flops start at
  task automatic power_on();
    rst_no = 1'b1;
    #1 rst_no = 1'b0;
  endtask

  // Assert now, or at the next falling clock edge
  task automatic enter_now();
    rst_no = 1'b0;
  endtask

  task automatic enter();
    @(negedge clk_i);
    rst_no = 1'b0;
  endtask

  // Release now, or at the next falling clock edge
  task automatic release_now();
    rst_no = 1'b1;
  endtask

  task automatic leave();
    @(negedge clk_i);
    rst_no = 1'b1;
  endtask

endmodule
