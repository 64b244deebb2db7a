// FIFO test

module ks_fifo_test #(
    parameter int unsigned WIDTH = 16,
    parameter int unsigned DEPTH = 4,
    parameter bit USE_RAM = 1'b0,
    parameter int unsigned SEED = 1
) (
    output logic done_o
);

  import ks_lib_tb_pkg::*;

  localparam int unsigned CountWidth = $clog2(DEPTH + 1);

  logic clk;
  logic rst_n;
  logic in_valid = 1'b0;
  logic in_ready;
  logic [WIDTH-1:0] in_data = '0;
  logic out_valid;
  logic out_ready = 1'b0;
  logic [WIDTH-1:0] out_data;
  logic [CountWidth-1:0] count;

  logic [WIDTH-1:0] model[$];
  int unsigned errors;
  int unsigned pushes;
  int unsigned pops;
  logic held = 1'b0;
  string storage;
  string name;

  initial clk = 1'b0;
  always #5 clk = ~clk;

  ks_tb_reset u_reset (
      .clk_i (clk),
      .rst_no(rst_n)
  );

  // Start reset with a falling edge, as the flops reset on the edge
  initial u_reset.power_on();

  ks_fifo #(
      .WIDTH  (WIDTH),
      .DEPTH  (DEPTH),
      .USE_RAM(USE_RAM)
  ) u_dut (
      .clk_i      (clk),
      .rst_ni     (rst_n),
      .in_valid_i (in_valid),
      .in_ready_o (in_ready),
      .in_data_i  (in_data),
      .out_valid_o(out_valid),
      .out_ready_i(out_ready),
      .out_data_o (out_data),
      .count_o    (count)
  );

  function automatic logic [WIDTH-1:0] random_data();
    return WIDTH'({$urandom, $urandom});
  endfunction

  function automatic void error(string what);
    errors++;
    if (errors <= 5) begin
      $display("  %s: %s at %0t", name, what, $time);
    end
  endfunction

  // Run one cycle with the given valid and ready percentages
  task automatic step(int unsigned valid_pct, int unsigned ready_pct);
    logic push;
    logic pop;
    @(negedge clk);
    if (!held) begin
      in_valid = $urandom_range(99) < valid_pct;
      in_data  = random_data();
    end
    out_ready = $urandom_range(99) < ready_pct;
    #1;
    if (32'(count) != model.size()) begin
      error($sformatf("count %0d, expected %0d", count, model.size()));
    end
    if (in_ready != (model.size() < DEPTH)) begin
      error("in_ready does not follow the fill");
    end
    if (out_valid && out_data != model[0]) begin
      error($sformatf("out_data %h, expected %h", out_data, model[0]));
    end
    if (out_valid && model.size() == 0) begin
      error("out_valid while empty");
    end
    if (!USE_RAM && out_valid != (model.size() != 0)) begin
      error("out_valid does not follow the fill");
    end
    push = in_valid && in_ready;
    pop  = out_valid && out_ready;
    held = in_valid && !in_ready;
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

  // Reset for a few cycles, checking the outputs stay low
  task automatic apply_reset(int unsigned cycles);
    @(negedge clk);
    #2;
    u_reset.enter_now();
    #1;
    for (int unsigned i = 0; i < cycles; i++) begin
      if (in_ready || out_valid || count != '0) begin
        error("outputs not cleared in reset");
      end
      @(negedge clk);
    end
    model.delete();
    held  = 1'b0;
    u_reset.release_now();
  endtask

  // Hold a transfer across the release and check when it is taken
  task automatic first_access();
    logic [WIDTH-1:0] value;
    value = random_data();
    in_valid = 1'b1;
    in_data = value;
    out_ready = 1'b0;
    #1;
    if (in_ready) begin
      error("in_ready high in the release cycle");
    end
    @(negedge clk);
    if (!in_ready) begin
      error("in_ready low one cycle after release");
    end
    @(negedge clk);
    in_valid = 1'b0;
    #1;
    if (!out_valid || out_data != value || count != CountWidth'(1)) begin
      error("first transfer after reset lost");
    end
    @(negedge clk);
    out_ready = 1'b1;
    @(negedge clk);
    out_ready = 1'b0;
    #1;
    if (out_valid || count != '0) begin
      error("first transfer after reset not drained");
    end
  endtask

  initial begin
    done_o = 1'b0;
    void'($urandom(SEED));
    storage = USE_RAM ? "ram" : "flops";
    name = $sformatf("fifo depth %0d %s", DEPTH, storage);

    // Reset and first access
    errors = 0;
    repeat (3) @(negedge clk);
    if (in_ready || out_valid) begin
      error("outputs high in reset");
    end
    u_reset.release_now();
    first_access();
    report({name, ": reset and first access"}, errors);

    // Random traffic at several loads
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
    report({name, ": random traffic"}, errors);

    // One push and one pop every cycle, also from full
    errors = 0;
    repeat (5) step(100, 100);
    pushes = 0;
    pops   = 0;
    repeat (100) step(100, 100);
    if (pushes != 100 || pops != 100) begin
      error($sformatf("streaming took %0d and gave %0d in 100 cycles", pushes, pops));
    end
    while (model.size() < DEPTH) step(100, 0);
    step(0, 100);
    pushes = 0;
    pops   = 0;
    repeat (100) step(100, 100);
    if (pops != 100 || pushes < 99) begin
      error($sformatf("from full took %0d and gave %0d in 100 cycles", pushes, pops));
    end
    while (model.size() != 0) step(0, 100);
    report({name, ": full throughput"}, errors);

    // Reset in mid-traffic
    errors = 0;
    for (int unsigned round = 0; round < 4; round++) begin
      repeat (20 + $urandom_range(60)) step(70, 40);
      apply_reset(2 + $urandom_range(3));
      first_access();
      repeat (200) step(60, 60);
    end
    while (model.size() != 0) step(0, 100);
    report({name, ": reset in mid-traffic"}, errors);

    done_o = 1'b1;
  end

endmodule
