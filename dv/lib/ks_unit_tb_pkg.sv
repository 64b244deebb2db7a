// Unit testbench checks

package ks_unit_tb_pkg;

  import ks_pkg::BeatBytes;
  import ks_pkg::beat_t;

  typedef bit [7:0] byte_list_t[];

  longint unsigned cycle = 0;
  int unsigned passed = 0;
  int unsigned failed = 0;
  bit show_passes = 1'b1;

  // Draw true in the given percent of calls
  function automatic bit chance(int unsigned percent);
    return $urandom_range(99) < percent;
  endfunction

  // Count and print one check
  function automatic void tb_pass(string what);
    passed++;
    if (show_passes) $display("[%0d] PASS %s", cycle, what);
  endfunction

  function automatic void tb_fail(string what);
    failed++;
    $display("[%0d] FAIL %s", cycle, what);
  endfunction

  function automatic void tb_check(bit ok, string what);
    if (ok) tb_pass(what);
    else tb_fail(what);
  endfunction

  // Fail once the cycle count reaches the limit, and say so
  function automatic bit tb_watchdog(longint unsigned limit);
    if (cycle != limit) return 1'b0;
    tb_fail($sformatf("watchdog: test still running after %0d cycles", limit));
    return 1'b1;
  endfunction

  // Print the closing line that the run scripts read, and stop
  function automatic void tb_finish(string test_name);
    $display("%s: %0d passed, %0d failed", test_name, passed, failed);
    $finish;
  endfunction

  // Compute the zlib CRC-32 of the first count bytes
  function automatic bit [31:0] crc32(byte_list_t data, int unsigned count);
    bit [31:0] crc = 32'hFFFF_FFFF;
    for (int unsigned i = 0; i < count; i++) begin
      crc = crc ^ 32'(data[i]);
      for (int b = 0; b < 8; b++) crc = crc[0] ? (crc >> 1) ^ 32'hEDB8_8320 : crc >> 1;
    end
    return crc ^ 32'hFFFF_FFFF;
  endfunction

  // Cut beat index from a byte payload. Bytes past the payload carry junk,
  // because a decoder gives no promise about them.
  function automatic beat_t payload_beat(byte_list_t data, int unsigned index);
    beat_t beat;
    for (int i = 0; i < BeatBytes; i++) begin
      beat[8*i+:8] = index * BeatBytes + i < data.size() ? data[index*BeatBytes+i] : 8'($urandom);
    end
    return beat;
  endfunction

endpackage
