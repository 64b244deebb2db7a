// CRC-32 test

module ks_crc32_test #(
    parameter int unsigned SEED = 1
) (
    output logic done_o
);

  import ks_lib_tb_pkg::*;

  typedef byte unsigned bytes_t[$];

  typedef struct {
    logic [31:0] crc;
    logic residue_ok;
    int unsigned last_cycle;
  } expect_t;

  // CRC of any message followed by its own CRC, least significant byte first
  localparam logic [31:0] ResidueCrc = 32'h2144DF1C;

  logic clk;
  logic rst_n;
  logic in_valid = 1'b0;
  logic in_ready;
  logic in_first = 1'b0;
  logic in_last = 1'b0;
  logic [255:0] in_data = '0;
  logic [5:0] in_bytes = '0;
  logic out_valid;
  logic [31:0] out_crc;
  logic out_residue_ok;

  expect_t expected[$];
  int unsigned cycle;
  int unsigned errors;
  int unsigned results;
  int latency;

  initial clk = 1'b0;
  always #5 clk = ~clk;

  ks_tb_reset u_reset (
      .clk_i (clk),
      .rst_no(rst_n)
  );

  // Start reset with a falling edge, as the flops reset on the edge
  initial u_reset.power_on();

  ks_crc32 u_dut (
      .clk_i           (clk),
      .rst_ni          (rst_n),
      .in_valid_i      (in_valid),
      .in_ready_o      (in_ready),
      .in_first_i      (in_first),
      .in_last_i       (in_last),
      .in_data_i       (in_data),
      .in_bytes_i      (in_bytes),
      .out_valid_o     (out_valid),
      .out_crc_o       (out_crc),
      .out_residue_ok_o(out_residue_ok)
  );

  // Reference CRC, one bit at a time
  function automatic logic [31:0] reference(bytes_t message);
    logic [31:0] state;
    state = 32'hFFFFFFFF;
    foreach (message[k]) begin
      state = state ^ 32'(message[k]);
      for (int unsigned bit_index = 0; bit_index < 8; bit_index++) begin
        state = state[0] ? (state >> 1) ^ 32'hEDB88320 : state >> 1;
      end
    end
    return ~state;
  endfunction

  function automatic bytes_t random_message(int unsigned length);
    bytes_t message;
    for (int unsigned k = 0; k < length; k++) begin
      message.push_back(8'($urandom));
    end
    return message;
  endfunction

  function automatic bytes_t text(string value);
    bytes_t message;
    for (int k = 0; k < value.len(); k++) begin
      message.push_back(value[k]);
    end
    return message;
  endfunction

  function automatic void error(string what);
    errors++;
    if (errors <= 8) begin
      $display("  crc32: %s at %0t", what, $time);
    end
  endfunction

  initial begin
    cycle = 0;
    forever begin
      @(posedge clk);
      cycle <= cycle + 1;
    end
  end

  // Check each result against the oldest finished message
  initial begin
    forever begin
      @(posedge clk);
      if (!rst_n || !out_valid) begin
        continue;
      end
      if (expected.size() == 0) begin
        error("result without a message");
      end else begin
        expect_t head;
        int this_latency;
        head = expected.pop_front();
        this_latency = int'(cycle - head.last_cycle);
        if (latency < 0) begin
          latency = this_latency;
        end
        if (this_latency != latency) begin
          error($sformatf("latency %0d, earlier %0d", this_latency, latency));
        end
        if (out_crc != head.crc) begin
          error($sformatf("crc %h, expected %h", out_crc, head.crc));
        end
        if (out_residue_ok != head.residue_ok) begin
          error($sformatf("residue flag %b, expected %b", out_residue_ok, head.residue_ok));
        end
        results++;
      end
    end
  end

  // Send a message as beats of 32 bytes, idling between beats at random. With
  // now set the first beat is driven at once instead of at the next negedge.
  task automatic send(bytes_t message, int unsigned idle_pct, bit now = 1'b0);
    int unsigned beats;
    beats = (message.size() + 31) / 32;
    for (int unsigned beat = 0; beat < beats; beat++) begin
      int unsigned count;
      count = message.size() - 32 * beat;
      if (count > 32) begin
        count = 32;
      end
      while ($urandom_range(
          99
      ) < idle_pct) begin
        @(negedge clk);
        in_valid = 1'b0;
        in_data  = {8{$urandom}};
      end
      if (!now || beat != 0) begin
        @(negedge clk);
      end
      in_valid = 1'b1;
      in_first = beat == 0;
      in_last  = beat == beats - 1;
      in_bytes = 6'(count);
      for (int unsigned k = 0; k < 32; k++) begin
        in_data[8*k+:8] = k < count ? message[32*beat+k] : 8'($urandom);
      end
      #1;
      while (!in_ready) begin
        @(negedge clk);
        #1;
      end
      if (in_last) begin
        expect_t entry;
        entry.crc = reference(message);
        entry.residue_ok = entry.crc == ResidueCrc;
        entry.last_cycle = cycle;
        expected.push_back(entry);
      end
    end
  endtask

  // Let the pipeline drain and check every message came out
  task automatic drain(string scenario, int unsigned messages);
    @(negedge clk);
    in_valid = 1'b0;
    repeat (8) @(negedge clk);
    if (expected.size() != 0 || results != messages) begin
      error($sformatf("%0d results for %0d messages", results, messages));
      expected.delete();
    end
    report({"crc32: ", scenario}, errors);
    errors  = 0;
    results = 0;
  endtask

  initial begin
    bytes_t message;
    logic [31:0] crc;
    done_o  = 1'b0;
    errors  = 0;
    results = 0;
    latency = -1;
    void'($urandom(SEED));

    // Check the reference itself against published values
    if (reference(
            text("123456789")
        ) != 32'hCBF43926 || reference(
            text("The quick brown fox jumps over the lazy dog")
        ) != 32'h414FA339) begin
      error("reference CRC disagrees with the published check values");
    end
    report("crc32: reference check values", errors);
    errors = 0;

    // Reset, then a message presented in the first cycle after it
    repeat (3) @(negedge clk);
    if (in_ready || out_valid) begin
      error("outputs high in reset");
    end
    u_reset.release_now();
    #1;
    if (in_ready) begin
      error("in_ready high in the release cycle");
    end
    send(text("123456789"), 0, 1'b1);
    drain("check value after reset", 1);

    // Every length from 1 to 200 bytes, back to back
    for (int unsigned length = 1; length <= 200; length++) begin
      send(random_message(length), 0);
    end
    drain("lengths 1 to 200 back to back", 200);

    // Random lengths with idle cycles
    for (int unsigned i = 0; i < 300; i++) begin
      send(random_message(1 + $urandom_range(199)), $urandom_range(1) == 1 ? 0 : 30);
    end
    drain("random lengths and gaps", 300);

    // Messages that carry their own CRC, and the same with one bit flipped
    for (int unsigned i = 0; i < 100; i++) begin
      message = random_message(1 + $urandom_range(150));
      crc = reference(message);
      for (int unsigned k = 0; k < 4; k++) begin
        message.push_back(crc[8*k+:8]);
      end
      if (i % 2 == 1) begin
        int unsigned position;
        position = $urandom_range(message.size() - 1);
        message[position] = message[position] ^ (8'(1) << $urandom_range(7));
      end
      send(message, 10);
    end
    drain("residue of messages with their own CRC", 100);

    // Reset in the middle of a message, then send again at once
    for (int unsigned round = 0; round < 4; round++) begin
      fork
        send(random_message(300 + $urandom_range(100)), 0);
        begin
          repeat (2 + $urandom_range(3)) @(negedge clk);
          #2;
          u_reset.enter_now();
        end
      join_any
      disable fork;
      in_valid = 1'b0;
      #1;
      if (in_ready || out_valid) begin
        error("outputs not cleared at reset");
      end
      expected.delete();
      results = 0;
      repeat (2) @(negedge clk);
      u_reset.release_now();
      send(random_message(1 + $urandom_range(80)), 0, 1'b1);
    end
    drain("reset in mid-message", 1);

    if (latency < 1 || latency > 4) begin
      error($sformatf("latency %0d cycles", latency));
    end
    report($sformatf("crc32: fixed latency of %0d cycles", latency), errors);

    done_o = 1'b1;
  end

endmodule
