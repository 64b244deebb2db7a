// RAM wrapper test

module ks_ram_test (
    output logic done_o
);

  localparam int unsigned Checks = 8;

  logic [Checks-1:0] done;
  int trace_fd;
  string trace_path;

  initial begin
    if (!$value$plusargs("trace=%s", trace_path)) begin
      trace_path = "ram_trace.txt";
    end
    trace_fd = $fopen(trace_path, "w");
    if (trace_fd == 0) begin
      $fatal(1, "cannot open %s", trace_path);
    end
  end

  ks_ram_check #(
      .WIDTH(32),
      .DEPTH(64),
      .SEED (11)
  ) u_sp_small (
      .trace_fd(trace_fd),
      .done_o  (done[0])
  );

  ks_ram_check #(
      .WIDTH(256),
      .DEPTH(600),
      .SEED (12)
  ) u_sp_wide (
      .trace_fd(trace_fd),
      .done_o  (done[1])
  );

  ks_ram_check #(
      .WIDTH(70),
      .DEPTH(300),
      .SEED (13)
  ) u_sp_tiled (
      .trace_fd(trace_fd),
      .done_o  (done[2])
  );

  ks_ram_check #(
      .WIDTH(8),
      .DEPTH(5168),
      .SEED (14)
  ) u_sp_deep (
      .trace_fd(trace_fd),
      .done_o  (done[3])
  );

  ks_ram_check #(
      .WIDTH   (256),
      .DEPTH   (152),
      .TWO_PORT(1'b1),
      .SEED    (15)
  ) u_1r1w_wide (
      .trace_fd(trace_fd),
      .done_o  (done[4])
  );

  ks_ram_check #(
      .WIDTH   (50),
      .DEPTH   (100),
      .TWO_PORT(1'b1),
      .SEED    (16)
  ) u_1r1w_padded (
      .trace_fd(trace_fd),
      .done_o  (done[5])
  );

  ks_ram_check #(
      .WIDTH   (20),
      .DEPTH   (300),
      .TWO_PORT(1'b1),
      .SEED    (17)
  ) u_1r1w_rows (
      .trace_fd(trace_fd),
      .done_o  (done[6])
  );

  ks_fifo_test #(
      .WIDTH  (64),
      .DEPTH  (130),
      .USE_RAM(1'b1),
      .SEED   (18)
  ) u_fifo_ram (
      .done_o(done[7])
  );

  initial begin
    done_o = 1'b0;
`ifdef KS_ASAP7_MACROS
    // Show that the large arrays were built from macro tiles
    $display("macro tiles: sp 600x256 %0d bits a row, sp 300x70 %0d, sp 5168x8 %0d",
             $bits(u_sp_wide.g_sp.u_dut.g_macro.wdata_pad),
             $bits(u_sp_tiled.g_sp.u_dut.g_macro.wdata_pad),
             $bits(u_sp_deep.g_sp.u_dut.g_macro.wdata_pad));
    $display("macro tiles: 1r1w 152x256 %0d, 100x50 %0d, 300x20 %0d, fifo 130x64 %0d",
             $bits(u_1r1w_wide.g_1r1w.u_dut.g_macro.wdata_pad),
             $bits(u_1r1w_padded.g_1r1w.u_dut.g_macro.wdata_pad),
             $bits(u_1r1w_rows.g_1r1w.u_dut.g_macro.wdata_pad),
             $bits(u_fifo_ram.u_dut.g_ram.u_ram.g_macro.wdata_pad));
`endif
    wait (&done);
    $fclose(trace_fd);
    done_o = 1'b1;
  end

endmodule
