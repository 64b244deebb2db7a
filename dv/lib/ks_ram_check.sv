// RAM wrapper check

module ks_ram_check #(
    parameter int unsigned WIDTH = 32,
    parameter int unsigned DEPTH = 64,
    parameter bit TWO_PORT = 1'b0,
    parameter int unsigned SEED = 1
) (
    input  int   trace_fd,
    output logic done_o
);

  import ks_lib_tb_pkg::*;

  localparam int unsigned AddrWidth = $clog2(DEPTH);

  logic clk;
  logic rst_n;
  logic req;
  logic we;
  logic re;
  logic [AddrWidth-1:0] addr;
  logic [AddrWidth-1:0] raddr;
  logic [WIDTH-1:0] wdata;
  logic [WIDTH-1:0] rdata;

  logic [WIDTH-1:0] model[int unsigned];
  logic [WIDTH-1:0] last_read;
  logic last_read_known;
  logic trace_pending;
  int unsigned trace_addr;
  int unsigned errors;
  int unsigned reads;
  int unsigned state;
  string kind;
  string name;

  initial clk = 1'b0;
  always #5 clk = ~clk;

  ks_tb_reset u_reset (
      .clk_i (clk),
      .rst_no(rst_n)
  );

  if (!TWO_PORT) begin : g_sp
    ks_ram_sp #(
        .WIDTH(WIDTH),
        .DEPTH(DEPTH)
    ) u_dut (
        .clk_i  (clk),
        .rst_ni (rst_n),
        .req_i  (req),
        .we_i   (we),
        .addr_i (addr),
        .wdata_i(wdata),
        .rdata_o(rdata)
    );
  end else begin : g_1r1w
    ks_ram_1r1w #(
        .WIDTH(WIDTH),
        .DEPTH(DEPTH)
    ) u_dut (
        .clk_i  (clk),
        .rst_ni (rst_n),
        .we_i   (we),
        .waddr_i(addr),
        .wdata_i(wdata),
        .re_i   (re),
        .raddr_i(raddr),
        .rdata_o(rdata)
    );
  end

  // Draw from a private xorshift generator, so that both builds of the
  // testbench see the same sequence whatever order the checks run in
  function automatic int unsigned random_number();
    state = state ^ (state << 13);
    state = state ^ (state >> 17);
    state = state ^ (state << 5);
    return state;
  endfunction

  function automatic int unsigned random_below(int unsigned limit);
    return random_number() % limit;
  endfunction

  function automatic logic [WIDTH-1:0] random_word();
    logic [WIDTH-1:0] value;
    value = '0;
    for (int unsigned i = 0; i < WIDTH; i += 32) begin
      value = (value << 32) | WIDTH'(random_number());
    end
    return value;
  endfunction

  // Check the previous read, which must hold until the next one, then drive
  // one cycle
  task automatic step(logic write, logic read, int unsigned write_addr, int unsigned read_addr);
    logic reading;
    @(negedge clk);
    if (last_read_known && rdata != last_read) begin
      errors++;
      if (errors <= 5) begin
        $display("  %s: read %h, expected %h at %0t", name, rdata, last_read, $time);
      end
    end
    if (trace_pending) begin
      $fdisplay(trace_fd, "%s %0d %0d %h", name, reads, trace_addr, rdata);
      trace_pending = 1'b0;
    end

    wdata = random_word();
    if (!TWO_PORT) begin
      req = write || read;
      we = write;
      addr = AddrWidth'(write ? write_addr : read_addr);
      reading = read && !write;
    end else begin
      we = write;
      re = read;
      addr = AddrWidth'(write_addr);
      raddr = AddrWidth'(read_addr);
      reading = read;
    end

    // The read sees the contents before this cycle's write
    if (reading) begin
      last_read_known = model.exists(read_addr);
      last_read = last_read_known ? model[read_addr] : '0;
      trace_pending = last_read_known;
      trace_addr = read_addr;
      reads++;
    end
    if (write) begin
      model[write_addr] = wdata;
    end
  endtask

  initial begin
    // Start reset on an edge, while the inputs keep their random initial values
    u_reset.power_on();
    done_o = 1'b0;
    state = SEED * 32'h9E3779B9 + 1;
    kind = TWO_PORT ? "ram_1r1w" : "ram_sp";
    name = $sformatf("%s %0dx%0d", kind, DEPTH, WIDTH);
    last_read_known = 1'b0;
    trace_pending = 1'b0;
    last_read = '0;
    errors = 0;
    reads = 0;

    // Drive random enables and addresses, out of range included, in reset.
    // The range checks must stay quiet, and the fill below overwrites any word hit.
    repeat (4) begin
      @(negedge clk);
      req = 1'(random_number());
      we = 1'(random_number());
      re = 1'(random_number());
      addr = AddrWidth'(random_number());
      raddr = AddrWidth'(random_number());
      wdata = random_word();
    end
    @(negedge clk);
    req = 1'b0;
    we = 1'b0;
    re = 1'b0;
    u_reset.release_now();

    // Fill every word, then read it back
    for (int unsigned a = 0; a < DEPTH; a++) begin
      step(1'b1, 1'b0, a, 0);
    end
    for (int unsigned a = 0; a < DEPTH; a++) begin
      step(1'b0, 1'b1, 0, a);
    end
    step(1'b0, 1'b0, 0, 0);
    report({name, ": fill and read back"}, errors);

    // Random reads and writes, writes next to reads of the same word, and idle
    // cycles that must hold the read data
    errors = 0;
    for (int unsigned i = 0; i < 2000; i++) begin
      int unsigned write_addr;
      int unsigned read_addr;
      write_addr = random_below(DEPTH);
      read_addr  = random_below(4) == 0 ? write_addr : random_below(DEPTH);
      step(random_below(2) == 1, random_below(3) != 0, write_addr, read_addr);
    end
    if (reads < 500) begin
      errors++;
    end
    step(1'b0, 1'b0, 0, 0);
    report({name, ": random access"}, errors);

    done_o = 1'b1;
  end

endmodule
