// Round-robin arbiter test

module ks_rr_arb_test #(
    parameter int unsigned N = 5,
    parameter int unsigned SEED = 1
) (
    output logic done_o
);

  import ks_lib_tb_pkg::*;

  localparam int unsigned IdxWidth = N > 1 ? $clog2(N) : 1;

  logic clk;
  logic rst_n;
  logic [N-1:0] req = '0;
  logic advance = 1'b0;
  logic [N-1:0] gnt;
  logic [IdxWidth-1:0] gnt_idx;
  logic valid;

  int unsigned errors;
  int unsigned next;
  int unsigned grants;
  string name;

  initial clk = 1'b0;
  always #5 clk = ~clk;

  ks_tb_reset u_reset (
      .clk_i (clk),
      .rst_no(rst_n)
  );

  // Start reset with a falling edge, as the flops reset on the edge
  initial u_reset.power_on();

  ks_rr_arb #(
      .N(N)
  ) u_dut (
      .clk_i    (clk),
      .rst_ni   (rst_n),
      .req_i    (req),
      .advance_i(advance),
      .gnt_o    (gnt),
      .gnt_idx_o(gnt_idx),
      .valid_o  (valid)
  );

  function automatic void error(string what);
    errors++;
    if (errors <= 5) begin
      $display("  %s: %s at %0t", name, what, $time);
    end
  endfunction

  // First requester at or after the pointer, wrapping around
  function automatic int expected_winner(logic [N-1:0] requests, int unsigned from);
    for (int unsigned k = 0; k < N; k++) begin
      int unsigned index;
      index = (from + k) % N;
      if (requests[index]) begin
        return int'(index);
      end
    end
    return -1;
  endfunction

  // Drive one cycle and compare the grant with the model
  task automatic step(logic [N-1:0] requests, logic take);
    int winner;
    @(negedge clk);
    req = requests;
    advance = take;
    #1;
    winner = expected_winner(requests, next);
    if (valid != (winner >= 0)) begin
      error("valid does not follow the requests");
    end
    if (winner >= 0 && (gnt != N'(1) << winner || 32'(gnt_idx) != winner)) begin
      error($sformatf("granted %b (%0d), expected %0d", gnt, gnt_idx, winner));
    end
    if (winner < 0 && gnt != '0) begin
      error("grant without a request");
    end
    @(posedge clk);
    if (take && winner >= 0) begin
      next = (winner + 1) % N;
      grants++;
    end
  endtask

  initial begin
    done_o = 1'b0;
    void'($urandom(SEED));
    name = $sformatf("rr_arb n %0d", N);
    next = 0;
    repeat (3) @(negedge clk);
    rst_n  = 1'b1;

    // Every requester in turn when all request
    errors = 0;
    for (int unsigned i = 0; i < 3 * N; i++) begin
      step('1, 1'b1);
      if (32'(gnt_idx) != i % N) begin
        error("all-request rotation out of order");
      end
    end
    report({name, ": rotation"}, errors);

    // Random requests, advancing some of the time
    errors = 0;
    grants = 0;
    for (int unsigned i = 0; i < 3000; i++) begin
      logic [N-1:0] requests;
      requests = N'({$urandom, $urandom});
      if ($urandom_range(3) == 0) begin
        requests = requests & N'({$urandom, $urandom});
      end
      step(requests, $urandom_range(2) != 0);
    end
    if (grants < 500) begin
      error($sformatf("only %0d grants", grants));
    end
    report({name, ": random requests"}, errors);

    // Reset returns the pointer to requester 0
    errors = 0;
    repeat (N / 2 + 1) step('1, 1'b1);
    @(negedge clk);
    u_reset.enter_now();
    req = '0;
    advance = 1'b0;
    @(negedge clk);
    u_reset.release_now();
    next  = 0;
    step('1, 1'b1);
    repeat (2 * N) step(N'({$urandom, $urandom}), 1'b1);
    report({name, ": reset"}, errors);

    done_o = 1'b1;
  end

endmodule
