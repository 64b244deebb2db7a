// Library testbench

module ks_lib_tb;

  import ks_lib_tb_pkg::*;

  localparam int unsigned Tests = 24;
  localparam int unsigned TimeoutNs = 2_000_000;

  logic [Tests-1:0] done;

  // FIFOs in flops and in RAM
  ks_fifo_test #(
      .WIDTH(8),
      .DEPTH(2),
      .SEED (1)
  ) u_fifo_2 (
      .done_o(done[0])
  );

  ks_fifo_test #(
      .WIDTH(40),
      .DEPTH(5),
      .SEED (3)
  ) u_fifo_5 (
      .done_o(done[1])
  );

  ks_fifo_test #(
      .WIDTH(33),
      .DEPTH(16),
      .SEED (4)
  ) u_fifo_16 (
      .done_o(done[2])
  );

  ks_fifo_test #(
      .WIDTH  (16),
      .DEPTH  (4),
      .USE_RAM(1'b1),
      .SEED   (5)
  ) u_fifo_ram_4 (
      .done_o(done[3])
  );

  ks_fifo_test #(
      .WIDTH  (64),
      .DEPTH  (35),
      .USE_RAM(1'b1),
      .SEED   (7)
  ) u_fifo_ram_35 (
      .done_o(done[4])
  );

  // Register slice
  ks_reg_slice_test #(
      .WIDTH(24),
      .SEED (8)
  ) u_reg_slice (
      .done_o(done[5])
  );

  // Arbiters
  ks_rr_arb_test #(
      .N   (1),
      .SEED(9)
  ) u_rr_arb_1 (
      .done_o(done[6])
  );

  ks_rr_arb_test #(
      .N   (2),
      .SEED(10)
  ) u_rr_arb_2 (
      .done_o(done[7])
  );

  ks_rr_arb_test #(
      .N   (5),
      .SEED(11)
  ) u_rr_arb_5 (
      .done_o(done[8])
  );

  ks_rr_arb_test #(
      .N   (16),
      .SEED(12)
  ) u_rr_arb_16 (
      .done_o(done[9])
  );

  // Cyclic shifters
  ks_cshift_test #(
      .LANES(256),
      .LEFT (1'b0),
      .PIPE (1),
      .SEED (13)
  ) u_cshift_right_1 (
      .done_o(done[10])
  );

  ks_cshift_test #(
      .LANES(256),
      .LEFT (1'b1),
      .PIPE (1),
      .SEED (14)
  ) u_cshift_left_1 (
      .done_o(done[11])
  );

  ks_cshift_test #(
      .LANES(256),
      .LEFT (1'b0),
      .PIPE (0),
      .SEED (15)
  ) u_cshift_right_0 (
      .done_o(done[12])
  );

  ks_cshift_test #(
      .LANES(256),
      .LEFT (1'b1),
      .PIPE (2),
      .SEED (16)
  ) u_cshift_left_2 (
      .done_o(done[13])
  );

  ks_cshift_test #(
      .LANES(128),
      .LEFT (1'b1),
      .PIPE (1),
      .GRAIN(1),
      .SEED (18)
  ) u_cshift_left_grain_1 (
      .done_o(done[14])
  );

  ks_cshift_test #(
      .LANES(32),
      .LEFT (1'b0),
      .PIPE (0),
      .GRAIN(1),
      .SEED (19)
  ) u_cshift_right_grain_1 (
      .done_o(done[15])
  );

  ks_cshift_test #(
      .LANES(96),
      .LEFT (1'b1),
      .PIPE (1),
      .GRAIN(8),
      .SEED (20)
  ) u_cshift_left_96 (
      .done_o(done[16])
  );

  // Population counts
  ks_popcount_test #(
      .WIDTH(256),
      .PIPE (1),
      .SEED (21)
  ) u_popcount_256 (
      .done_o(done[17])
  );

  ks_popcount_test #(
      .WIDTH(300),
      .PIPE (3),
      .SEED (22)
  ) u_popcount_300 (
      .done_o(done[18])
  );

  ks_popcount_test #(
      .WIDTH(37),
      .PIPE (0),
      .SEED (23)
  ) u_popcount_37 (
      .done_o(done[19])
  );

  ks_popcount_test #(
      .WIDTH(5),
      .PIPE (4),
      .SEED (24)
  ) u_popcount_5 (
      .done_o(done[20])
  );

  // CRC
  ks_crc32_test #(.SEED(25)) u_crc32 (.done_o(done[21]));

  // RAM wrappers
  ks_ram_test u_ram (.done_o(done[22]));

  // Reset synchronizer
  ks_rst_sync_test u_rst_sync (.done_o(done[23]));

  initial begin
    // Let every test clear its done flag, which starts random
    #1;
    fork
      wait (&done);
      #(TimeoutNs * 1ns);
    join_any
    if (!(&done)) begin
      $display("FAIL timeout with tests %b done", done);
      failed++;
    end
    summary();
    if (failed != 0) begin
      $fatal(1);
    end
    $finish;
  end

endmodule
