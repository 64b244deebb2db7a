// Read timeout sweep testbench

// The model is updated with blocking assignments in the clocked monitor
/* verilator lint_off BLKSEQ */

module tb_recovery_timer;
  import ks_pkg::*;
  import ks_unit_tb_pkg::*;

  parameter int unsigned NUM_CTX = 6;

  localparam longint unsigned Period = 1024;
  localparam logic [23:0] Timeout = 24'd2;
  localparam longint unsigned Earliest = Timeout * Period + 1;
  localparam longint unsigned Latest = (Timeout + 1) * Period + NUM_CTX + 8;

  // A detection already in the sweep when a read is disarmed can repeat its
  // expiry a few cycles later. The recovery core drops such a repeat by its
  // sequence number, so it is allowed here for a short window.
  localparam longint unsigned RepeatWindow = 2 * NUM_CTX + 8;

  typedef struct packed {
    ctx_t ctx;
    logic arm;
    seq_t seq;
  } write_t;

  logic clk = 1'b0;
  logic rst_n;
  always #5 clk = !clk;

  ks_tb_reset u_reset (
      .clk_i (clk),
      .rst_no(rst_n)
  );

  logic [23:0] read_timeout;
  logic wr_valid;
  ctx_t wr_ctx;
  logic wr_arm;
  seq_t wr_seq;
  logic expired_valid;
  logic expired_ready;
  read_tag_t expired_tag;

  ks_recovery_timer #(
      .NUM_CTX(NUM_CTX)
  ) u_dut (
      .clk_i          (clk),
      .rst_ni         (rst_n),
      .read_timeout_i (read_timeout),
      .wr_valid_i     (wr_valid),
      .wr_ctx_i       (wr_ctx),
      .wr_arm_i       (wr_arm),
      .wr_seq_i       (wr_seq),
      .expired_valid_o(expired_valid),
      .expired_ready_i(expired_ready),
      .expired_tag_o  (expired_tag)
  );

  string test_name;
  longint unsigned cycle_limit;
  longint unsigned since_reset = 0;
  int unsigned expiries = 0;
  int unsigned repeats = 0;

  // Model of every context: the armed read and the last one that ended
  bit armed[NUM_CTX];
  seq_t armed_seq[NUM_CTX];
  longint unsigned armed_at[NUM_CTX];
  bit must_expire[NUM_CTX];
  bit ended[NUM_CTX];
  seq_t ended_seq[NUM_CTX];
  longint unsigned ended_at[NUM_CTX];

  write_t write_queue[$];
  ctx_t disarm_queue[$];

  function automatic void finish_test();
    $display("[%0d] %0d expiries, %0d repeats", cycle, expiries, repeats);
    tb_finish(test_name);
  endfunction

  function automatic void clear_model();
    for (int c = 0; c < NUM_CTX; c++) begin
      armed[c] = 1'b0;
      must_expire[c] = 1'b0;
      ended[c] = 1'b0;
    end
    write_queue.delete();
    disarm_queue.delete();
  endfunction

  function automatic void end_read(input int c);
    if (armed[c]) begin
      armed[c] = 1'b0;
      ended[c] = 1'b1;
      ended_seq[c] = armed_seq[c];
      ended_at[c] = cycle;
    end
  endfunction

  // Check one expiry against the model and have it disarmed
  function automatic void take_expiry(input read_tag_t tag);
    int c = int'(tag.ctx);
    longint unsigned age;
    string what;
    if (c >= NUM_CTX) begin
      tb_fail($sformatf("expiry of context %0d, outside the %0d contexts", c, NUM_CTX));
    end else if (armed[c] && armed_seq[c] == tag.seq) begin
      age = cycle - armed_at[c];
      tb_check(must_expire[c], $sformatf("expiry of context %0d, whose read timeout is off", c));
      what = $sformatf("context %0d expired %0d cycles after it was armed", c, age);
      tb_check(age >= Earliest && age <= Latest, what);
      end_read(c);
      must_expire[c] = 1'b0;
      disarm_queue.push_back(ctx_t'(c));
      expiries++;
    end else if (ended[c] && ended_seq[c] == tag.seq && cycle - ended_at[c] <= RepeatWindow) begin
      repeats++;
    end else begin
      what = $sformatf("expiry of context %0d sequence %0d, not armed since reset", c, tag.seq);
      tb_fail(what);
    end
  endfunction

  // Write driver, one write a cycle, the disarms of expired reads first
  always @(negedge clk) begin
    write_t write;
    wr_valid = 1'b0;
    wr_ctx   = ctx_t'($urandom_range(NUM_CTX - 1));
    wr_arm   = 1'($urandom);
    wr_seq   = seq_t'($urandom);

    // Leave the timer alone while it disarms every context after reset
    if (rst_n && since_reset > NUM_CTX + 2) begin
      if (disarm_queue.size() > 0) begin
        wr_valid = 1'b1;
        wr_ctx   = disarm_queue.pop_front();
        wr_arm   = 1'b0;
      end else if (write_queue.size() > 0) begin
        write = write_queue.pop_front();
        wr_valid = 1'b1;
        wr_ctx = write.ctx;
        wr_arm = write.arm;
        wr_seq = write.seq;
      end
    end
  end

  // Monitor: apply every write and expiry to the model at the edge that takes it
  always @(posedge clk) begin
    cycle = cycle + 1;
    if (tb_watchdog(cycle_limit)) finish_test();
    if (!rst_n) begin
      since_reset = 0;
    end else begin
      since_reset++;
      if (wr_valid) begin
        if (wr_arm) begin
          armed[wr_ctx] = 1'b1;
          armed_seq[wr_ctx] = wr_seq;
          armed_at[wr_ctx] = cycle;
          must_expire[wr_ctx] = read_timeout != '0;
        end else begin
          end_read(int'(wr_ctx));
          must_expire[wr_ctx] = 1'b0;
        end
      end
      if (expired_valid && expired_ready) begin
        take_expiry(expired_tag);
      end
    end
  end

  // Accept every expiry at once, so the upper bound holds
  assign expired_ready = 1'b1;

  task automatic wait_cycles(input longint unsigned count);
    repeat (count) @(posedge clk);
  endtask

  task automatic wait_writes();
    while (write_queue.size() > 0 || disarm_queue.size() > 0) @(posedge clk);
    wait_cycles(2);
  endtask

  // Arm one context with a fresh sequence number
  task automatic arm(input int c);
    write_queue.push_back('{ctx: ctx_t'(c), arm: 1'b1, seq: seq_t'($urandom)});
  endtask

  task automatic disarm(input int c);
    write_queue.push_back('{ctx: ctx_t'(c), arm: 1'b0, seq: seq_t'($urandom)});
  endtask

  // Check that every read that had to time out did, and that nothing else is armed
  task automatic settle(input string what);
    int late = 0;
    wait_cycles(Latest + RepeatWindow);
    for (int c = 0; c < NUM_CTX; c++) begin
      if (must_expire[c]) begin
        late++;
      end
    end
    tb_check(late == 0, $sformatf("%s: %0d reads not expired after %0d cycles", what, late, Latest
             ));
  endtask

  task automatic apply_reset(input int unsigned length);
    u_reset.enter_now();
    clear_model();
    wait_cycles(length);
    u_reset.leave();
  endtask

  // Arm every context in turn, some of whose reads end early
  task automatic test_basic();
    for (int round = 0; round < 4; round++) begin
      $display("[%0d] round %0d: arm every context", cycle, round);
      read_timeout = Timeout;
      for (int c = 0; c < NUM_CTX; c++) begin
        wait_cycles($urandom_range(Period / 2));
        arm(c);
      end
      wait_writes();
      for (int c = 0; c < NUM_CTX; c++) begin
        if ($urandom_range(2) == 0) begin
          disarm(c);
        end
      end
      wait_writes();
      settle($sformatf("round %0d", round));
    end

    // A timeout of zero turns the sweep off
    $display("[%0d] timeout off", cycle);
    read_timeout = '0;
    for (int c = 0; c < NUM_CTX; c++) begin
      arm(c);
    end
    wait_writes();
    wait_cycles(2 * Latest);
    for (int c = 0; c < NUM_CTX; c++) begin
      disarm(c);
    end
    wait_writes();
    read_timeout = Timeout;
    settle("timeout off");
  endtask

  // Reset while every context is armed, then expect silence until the next arm
  task automatic test_reset();
    for (int round = 0; round < 6; round++) begin
      $display("[%0d] round %0d: reset with every context armed", cycle, round);
      read_timeout = Timeout;
      wait_cycles(Period + $urandom_range(Period));
      for (int c = 0; c < NUM_CTX; c++) begin
        arm(c);
      end
      wait_writes();
      wait_cycles($urandom_range(Period));
      apply_reset(1 + $urandom_range(3));
      expiries = 0;
      wait_cycles(2 * Latest);
      tb_check(expiries == 0, $sformatf("round %0d: no expiry after reset", round));

      $display("[%0d] round %0d: one read after reset", cycle, round);
      arm($urandom_range(NUM_CTX - 1));
      wait_writes();
      settle($sformatf("round %0d after reset", round));
      tb_check(expiries == 1, $sformatf("round %0d: %0d expiries after reset", round, expiries));
      expiries = 0;
    end
  endtask

  initial begin
    int unsigned seed;
    if (!$value$plusargs("test=%s", test_name)) test_name = "basic";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("cycles=%d", cycle_limit)) cycle_limit = 1000000;
    void'($urandom(seed));
    show_passes = $test$plusargs("trace");
    u_reset.power_on();
    $display("test %s, seed %0d, %0d contexts, expiries %0d to %0d cycles after arming", test_name,
             seed, NUM_CTX, Earliest, Latest);
    read_timeout = Timeout;
    clear_model();

    apply_reset(4);
    case (test_name)
      "basic": test_basic();
      "reset": test_reset();
      default: tb_fail($sformatf("unknown test %s", test_name));
    endcase
    tb_check(passed > 0, "checks were made");
    finish_test();
  end

endmodule
