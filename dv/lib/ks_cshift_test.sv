// Cyclic shifter test

module ks_cshift_test #(
    parameter int unsigned LANES = 256,
    parameter bit LEFT = 1'b0,
    parameter int unsigned PIPE = 1,
    parameter int unsigned GRAIN = 16,
    parameter int unsigned SEED = 1
) (
    output logic done_o
);

  import ks_lib_tb_pkg::*;

  localparam int unsigned ZWidth = $clog2(LANES + 1);
  localparam int unsigned ShiftWidth = $clog2(LANES);

  logic clk;
  logic rst_n;
  logic [ZWidth-1:0] z;
  logic [ShiftWidth-1:0] shift;
  logic [LANES-1:0] data;
  logic [LANES-1:0] result;

  logic [LANES-1:0] history[$];
  int unsigned errors;
  int unsigned vectors;
  string direction;
  string name;

  initial clk = 1'b0;
  always #5 clk = ~clk;

  ks_tb_reset u_reset (
      .clk_i (clk),
      .rst_no(rst_n)
  );

  ks_cshift #(
      .LANES(LANES),
      .LEFT (LEFT),
      .PIPE (PIPE),
      .GRAIN(GRAIN)
  ) u_dut (
      .clk_i  (clk),
      .rst_ni (rst_n),
      .z_i    (z),
      .shift_i(shift),
      .data_i (data),
      .data_o (result)
  );

  function automatic logic [LANES-1:0] random_lanes();
    logic [LANES-1:0] value;
    value = '0;
    for (int unsigned i = 0; i < LANES; i += 32) begin
      value = (value << 32) | LANES'($urandom);
    end
    return value;
  endfunction

  // Rotate lane by lane, straight from the definition
  function automatic logic [LANES-1:0] reference(logic [LANES-1:0] value, int unsigned size,
                                                 int unsigned amount);
    logic [LANES-1:0] rotated;
    rotated = '0;
    for (int unsigned i = 0; i < size; i++) begin
      rotated[i] = LEFT ? value[(i+size-amount)%size] : value[(i+amount)%size];
    end
    return rotated;
  endfunction

  // Present one vector and check the one that entered PIPE cycles ago
  task automatic apply(int unsigned size, int unsigned amount);
    @(negedge clk);
    z = ZWidth'(size);
    shift = ShiftWidth'(amount);
    data = random_lanes();
    history.push_front(reference(data, size, amount));
    #1;
    if (history.size() > PIPE) begin
      if (result != history[PIPE]) begin
        errors++;
        if (errors <= 5) begin
          $display("  %s: z %0d shift %0d gave %h, expected %h", name, size, amount, result,
                   history[PIPE]);
        end
      end
      void'(history.pop_back());
      vectors++;
    end
  endtask

  initial begin
    // Start reset on an edge, while the inputs keep their random initial values
    u_reset.power_on();
    done_o = 1'b0;
    void'($urandom(SEED));
    direction = LEFT ? "left" : "right";
    name = $sformatf("cshift %0d lanes %s pipe %0d grain %0d", LANES, direction, PIPE, GRAIN);

    // Drive z and shifts outside the rules in reset, where the checks must stay quiet
    repeat (4) begin
      @(negedge clk);
      z = ZWidth'($urandom);
      shift = ShiftWidth'($urandom);
      data = random_lanes();
    end
    @(negedge clk);
    z = '0;
    u_reset.release_now();

    // Every z and every shift
    errors = 0;
    vectors = 0;
    for (int unsigned size = GRAIN; size <= LANES; size += GRAIN) begin
      for (int unsigned amount = 0; amount < size; amount++) begin
        apply(size, amount);
      end
    end
    repeat (PIPE) apply(0, 0);
    if (vectors < LANES) begin
      errors++;
    end
    report({name, ": exhaustive"}, errors);

    // Random z and shift changing every cycle, with idle cycles
    errors = 0;
    for (int unsigned i = 0; i < 2000; i++) begin
      int unsigned size;
      size = GRAIN * (1 + $urandom_range(LANES / GRAIN - 1));
      if ($urandom_range(9) == 0) begin
        apply(0, 0);
      end else begin
        apply(size, $urandom_range(size - 1));
      end
    end
    report({name, ": random"}, errors);

    done_o = 1'b1;
  end

endmodule
