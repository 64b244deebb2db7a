// Register slice test

module ks_reg_slice_test #(
    parameter int unsigned WIDTH = 24,
    parameter int unsigned SEED  = 1
) (
    output logic done_o
);

  import ks_lib_tb_pkg::*;

  logic clk;
  logic rst_n;
  logic in_valid = 1'b0;
  logic in_ready;
  logic [WIDTH-1:0] in_data = '0;
  logic out_valid;
  logic out_ready = 1'b0;
  logic [WIDTH-1:0] out_data;

  logic [WIDTH-1:0] model[$];
  int unsigned errors;
  int unsigned pushes;
  int unsigned pops;
  logic held = 1'b0;
  logic out_held = 1'b0;
  logic [WIDTH-1:0] out_held_data;

  initial clk = 1'b0;
  always #5 clk = ~clk;

  ks_tb_reset u_reset (
      .clk_i (clk),
      .rst_no(rst_n)
  );

  // Start reset with a falling edge, as the flops reset on the edge
  initial u_reset.power_on();

  ks_reg_slice #(
      .WIDTH(WIDTH)
  ) u_dut (
      .clk_i      (clk),
      .rst_ni     (rst_n),
      .in_valid_i (in_valid),
      .in_ready_o (in_ready),
      .in_data_i  (in_data),
      .out_valid_o(out_valid),
      .out_ready_i(out_ready),
      .out_data_o (out_data)
  );

  function automatic void error(string what);
    errors++;
    if (errors <= 5) begin
      $display("  reg_slice: %s at %0t", what, $time);
    end
  endfunction

  // Run one cycle with the given valid and ready percentages
  task automatic step(int unsigned valid_pct, int unsigned ready_pct);
    logic push;
    logic pop;
    @(negedge clk);
    if (!held) begin
      in_valid = $urandom_range(99) < valid_pct;
      in_data  = WIDTH'($urandom);
    end
    out_ready = $urandom_range(99) < ready_pct;
    #1;
    if (out_valid && out_data != model[0]) begin
      error($sformatf("out_data %h, expected %h", out_data, model[0]));
    end
    if (out_valid != (model.size() != 0)) begin
      error("out_valid does not follow the contents");
    end
    if (in_ready != (model.size() < 2)) begin
      error("in_ready does not follow the contents");
    end
    if (out_held && (!out_valid || out_data != out_held_data)) begin
      error("output changed while stalled");
    end
    push = in_valid && in_ready;
    pop = out_valid && out_ready;
    held = in_valid && !in_ready;
    out_held = out_valid && !out_ready;
    out_held_data = out_data;
    @(posedge clk);
    if (pop) begin
      void'(model.pop_front());
      pops++;
    end
    if (push) begin
      model.push_back(in_data);
      pushes++;
    end
  endtask

  initial begin
    done_o = 1'b0;
    void'($urandom(SEED));

    // Reset and first access
    errors   = 0;
    in_valid = 1'b1;
    in_data  = WIDTH'($urandom);
    repeat (3) @(negedge clk);
    if (in_ready || out_valid) begin
      error("outputs high in reset");
    end
    u_reset.release_now();
    #1;
    if (in_ready) begin
      error("in_ready high in the release cycle");
    end
    held = 1'b1;
    repeat (3) step(0, 0);
    if (model.size() != 1) begin
      error("first transfer after reset not taken once");
    end
    while (model.size() != 0) step(0, 100);
    report("reg_slice: reset and first access", errors);

    // Random traffic
    errors = 0;
    pushes = 0;
    pops   = 0;
    for (int unsigned phase = 0; phase < 8; phase++) begin
      int unsigned valid_pct;
      int unsigned ready_pct;
      valid_pct = 10 + $urandom_range(90);
      ready_pct = 10 + $urandom_range(90);
      repeat (500) step(valid_pct, ready_pct);
    end
    while (model.size() != 0) step(0, 100);
    if (pushes < 500 || pushes != pops) begin
      error($sformatf("only %0d pushes and %0d pops", pushes, pops));
    end
    report("reg_slice: random traffic", errors);

    // One transfer every cycle
    errors = 0;
    repeat (3) step(100, 100);
    pushes = 0;
    pops   = 0;
    repeat (100) step(100, 100);
    if (pushes != 100 || pops != 100) begin
      error($sformatf("streaming took %0d and gave %0d in 100 cycles", pushes, pops));
    end
    while (model.size() != 0) step(0, 100);
    report("reg_slice: full throughput", errors);

    // Reset in mid-traffic
    errors = 0;
    for (int unsigned round = 0; round < 4; round++) begin
      repeat (10 + $urandom_range(40)) step(70, 50);
      @(negedge clk);
      #3;
      u_reset.enter_now();
      #1;
      if (in_ready || out_valid) begin
        error("outputs not cleared at reset");
      end
      repeat (2) @(negedge clk);
      model.delete();
      held = 1'b0;
      out_held = 1'b0;
      u_reset.release_now();
      repeat (200) step(60, 60);
    end
    while (model.size() != 0) step(0, 100);
    report("reg_slice: reset in mid-traffic", errors);

    done_o = 1'b1;
  end

endmodule
