// Population count test

module ks_popcount_test #(
    parameter int unsigned WIDTH = 256,
    parameter int unsigned PIPE  = 1,
    parameter int unsigned SEED  = 1
) (
    output logic done_o
);

  import ks_lib_tb_pkg::*;

  localparam int unsigned CountWidth = $clog2(WIDTH + 1);

  logic clk;
  logic [WIDTH-1:0] data = '0;
  logic [CountWidth-1:0] count;

  int unsigned history[$];
  int unsigned errors;
  int unsigned vectors;
  string name;

  initial clk = 1'b0;
  always #5 clk = ~clk;

  ks_popcount #(
      .WIDTH(WIDTH),
      .PIPE (PIPE)
  ) u_dut (
      .clk_i  (clk),
      .data_i (data),
      .count_o(count)
  );

  // Draw a vector with a density of ones of 1/8, 1/4, 1/2, 3/4 or 7/8
  function automatic logic [WIDTH-1:0] random_vector(int unsigned density);
    logic [WIDTH-1:0] value;
    value = '0;
    for (int unsigned i = 0; i < WIDTH; i += 32) begin
      logic [31:0] word;
      word = $urandom;
      case (density)
        0: word = word & $urandom & $urandom;
        1: word = word & $urandom;
        3: word = word | $urandom;
        4: word = word | $urandom | $urandom;
        default: ;
      endcase
      value = (value << 32) | WIDTH'(word);
    end
    return value;
  endfunction

  // Present one vector and check the one that entered PIPE cycles ago
  task automatic apply(logic [WIDTH-1:0] value);
    @(negedge clk);
    data = value;
    history.push_front($countones(value));
    #1;
    if (history.size() > PIPE) begin
      if (32'(count) != history[PIPE]) begin
        errors++;
        if (errors <= 5) begin
          $display("  %s: counted %0d, expected %0d", name, count, history[PIPE]);
        end
      end
      void'(history.pop_back());
      vectors++;
    end
  endtask

  initial begin
    done_o = 1'b0;
    void'($urandom(SEED));
    name = $sformatf("popcount width %0d pipe %0d", WIDTH, PIPE);

    // Extremes and single bits
    errors = 0;
    vectors = 0;
    apply('0);
    apply('1);
    for (int unsigned i = 0; i < WIDTH; i++) begin
      apply(WIDTH'(1) << i);
      apply(~(WIDTH'(1) << i));
    end
    repeat (PIPE) apply('0);
    if (vectors < 2 * WIDTH) begin
      errors++;
    end
    report({name, ": directed"}, errors);

    // Random vectors of every density
    errors = 0;
    for (int unsigned i = 0; i < 1500; i++) begin
      apply(random_vector($urandom_range(4)));
    end
    repeat (PIPE) apply('0);
    report({name, ": random"}, errors);

    done_o = 1'b1;
  end

endmodule
