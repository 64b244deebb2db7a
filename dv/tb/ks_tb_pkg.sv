// Testbench shared state and reporting

package ks_tb_pkg;
  import ks_pkg::*;
  import ks_nand_vt_pkg::mix64;

  // Test seed from +seed, the root of every private stream
  int unsigned test_seed = 1;

  // Kinds of private stream, so that a job and a read never share a seed
  typedef enum int {
    StreamJob = 1,
    StreamRead = 2,
    StreamInject = 3,
    StreamProgram = 4
  } stream_e;

  // Fold the test seed, a stream kind and up to six fields into one seed
  function automatic longint unsigned seed_of(stream_e kind, longint unsigned a = 0,
                                              longint unsigned b = 0, longint unsigned c = 0,
                                              longint unsigned d = 0, longint unsigned e = 0,
                                              longint unsigned f = 0);
    longint unsigned h;
    h = mix64({32'(kind), test_seed});
    h = mix64(h ^ a);
    h = mix64(h ^ b);
    h = mix64(h ^ c);
    h = mix64(h ^ d);
    h = mix64(h ^ e);
    return mix64(h ^ f);
  endfunction

  // Private random stream (xorshift64*). Draws from it never move the shared $urandom stream,
  // which in Verilator is one per thread; $urandom(seed) would reseed that shared stream instead.
  class draw_stream;
    longint unsigned state;

    function new(longint unsigned seed);
      state = seed == 0 ? 64'h9E37_79B9_7F4A_7C15 : seed;
    endfunction

    function int unsigned word();
      longint unsigned product;
      state ^= state >> 12;
      state ^= state << 25;
      state ^= state >> 27;
      product = state * 64'h2545_F491_4F6C_DD1D;
      return product[63:32];
    endfunction

    // Draw from [low, high], the bounds in either order as for $urandom_range
    function int unsigned range(int unsigned a, int unsigned b = 0);
      longint unsigned low, span;
      low  = a < b ? a : b;
      span = longint'(a < b ? b - a : a - b) + 1;
      return int'(low + ((longint'(word()) * span) >> 32));
    endfunction

    function beat_t beat();
      beat_t b;
      for (int k = 0; k < BeatW / 32; k++) b[32*k+:32] = word();
      return b;
    endfunction
  endclass

  // Faults the channel model can put on a read
  typedef enum int {
    FaultNone,
    FaultErrorBeat,
    FaultShortPlane,
    FaultLongPlane,
    FaultStaleBeat,
    FaultWrongPlane
  } fault_e;

  // A fault hits read number on_read of its row (first read 0), every read when on_read is
  // AnyRead, or the row's first soft read when it is SoftRead. A wrong-length fault hits plane
  // 'plane' of that read.
  localparam int AnyRead = -1;
  localparam int SoftRead = -2;

  typedef struct {
    fault_e kind;
    int param;
    int plane;
    int on_read;
  } fault_t;

  // Outcome of a read at the channel
  typedef enum int {
    ReadPending,
    ReadComplete,
    ReadErrorBeat,
    ReadWrongLength,
    ReadDropped
  } read_outcome_e;

  // One read as the channel model serves it
  class flash_read;
    int id;
    flash_req_t req;
    fault_t fault;
    longint unsigned issue_cycle;
    longint unsigned ready_cycle;
    longint unsigned end_cycle;
    bit held;
    int sent;
    int total;
    read_outcome_e outcome;
    int row_read;
    int unsigned job_tag;
    int job_read;
    draw_stream stream;
    longint unsigned digest;
    beat_t fault_data;
    int fault_plane;
    bit fault_last;
    bit fault_error;
    beat_t planes[$];
    beat_t beat_data[$];
    bit beat_last[$];
    int beat_plane[$];
  endclass

  longint unsigned cycle = 0;
  int unsigned error_count = 0;
  int unsigned error_limit = 20;
  bit verbose = 0;

  // Buffer memory behind the AXI slave, one entry per 32-byte line
  typedef struct {
    logic [255:0] data;
    logic [31:0]  written;
  } mem_line_t;

  mem_line_t mem[longint unsigned];

  function automatic void mem_write(longint unsigned addr, logic [255:0] data, logic [31:0] strb);
    longint unsigned line;
    line = addr >> 5;
    if (!mem.exists(line)) begin
      mem[line].data = '0;
      mem[line].written = '0;
    end
    for (int b = 0; b < 32; b++) begin
      if (strb[b]) begin
        mem[line].data[8*b+:8] = data[8*b+:8];
        mem[line].written[b]   = 1'b1;
      end
    end
  endfunction

  // Return one byte and whether it was ever written
  function automatic bit mem_byte(longint unsigned addr, output logic [7:0] value);
    longint unsigned line;
    line  = addr >> 5;
    value = '0;
    if (!mem.exists(line)) return 0;
    value = mem[line].data[8*addr[4:0]+:8];
    return mem[line].written[addr[4:0]];
  endfunction

  // Count a check failure and print it
  function automatic void fail(string msg);
    error_count++;
    if (error_count <= error_limit) begin
      $display("ERROR [cycle %0d] %s", cycle, msg);
    end else if (error_count == error_limit + 1) begin
      $display("ERROR [cycle %0d] further errors are counted but not printed", cycle);
    end
  endfunction

  function automatic void note(string msg);
    $display("[cycle %0d] %s", cycle, msg);
  endfunction

  function automatic void debug(string msg);
    if (verbose) $display("[cycle %0d] %s", cycle, msg);
  endfunction

endpackage
