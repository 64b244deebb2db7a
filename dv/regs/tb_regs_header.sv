// Register header testbench

`timescale 1ns / 1ps

module tb_regs_header;
  import ks_pkg::*;

  parameter int unsigned MAX_Z = 256;
  parameter int unsigned NUM_HARD_DEC = 3;
  parameter int unsigned SOFT_LANES = 128;
  parameter int unsigned HOST_CTX = 256;
  parameter int unsigned MEMBER_CTX = 8;
  parameter int unsigned NUM_SLOTS = 272;
  parameter int unsigned NUM_DIES = 128;

  localparam int unsigned TimeoutCycles = 200000;

  int passed = 0;
  int failed = 0;

  task automatic check(input bit ok, input string what);
    if (ok) begin
      passed++;
      $display("PASS %s", what);
    end else begin
      failed++;
      $display("FAIL %s", what);
    end
  endtask

  task automatic check_constant(input string name, input logic [31:0] rtl,
                                input logic [31:0] header);
    check(rtl === header, $sformatf("%s: header 0x%0h, ks_pkg 0x%0h", name, header, rtl));
  endtask

  `include "regs_expected.svh"

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #1 clk = !clk;

  // APB requester
  logic [ApbAddrW-1:0] paddr = '0;
  logic psel = 1'b0;
  logic penable = 1'b0;
  logic pwrite = 1'b0;
  logic [31:0] pwdata = '0;
  logic pready;
  logic [31:0] prdata;
  logic pslverr;

  cfg_t cfg;
  status_t status;
  logic prof_req_valid;
  reg_req_t prof_req;
  logic prof_rsp_valid;
  reg_rsp_t prof_rsp;
  logic prof_err_valid;
  err_t prof_err;
  logic irq;
  logic [NumErrSources-1:0] err_valid;
  err_t [NumErrSources-1:0] err;

  // Show the status of an idle block after reset
  assign status = '{
          host_ctx_used: '0,
          held_ctx: '0,
          free_slots: (SlotW + 1)'(NUM_SLOTS),
          intake_ready: 1'b0
      };

  always_comb begin
    err_valid = '0;
    err = '0;
    err_valid[2] = prof_err_valid;
    err[2] = prof_err;
  end

  ks_regs #(
      .MAX_Z       (MAX_Z),
      .NUM_HARD_DEC(NUM_HARD_DEC),
      .SOFT_LANES  (SOFT_LANES),
      .HOST_CTX    (HOST_CTX),
      .MEMBER_CTX  (MEMBER_CTX),
      .NUM_SLOTS   (NUM_SLOTS),
      .NUM_DIES    (NUM_DIES)
  ) u_regs (
      .clk_i           (clk),
      .rst_ni          (rst_n),
      .paddr_i         (paddr),
      .psel_i          (psel),
      .penable_i       (penable),
      .pwrite_i        (pwrite),
      .pwdata_i        (pwdata),
      .pstrb_i         (4'hF),
      .pprot_i         (3'b000),
      .pready_o        (pready),
      .prdata_o        (prdata),
      .pslverr_o       (pslverr),
      .cfg_o           (cfg),
      .status_i        (status),
      .prof_req_valid_o(prof_req_valid),
      .prof_req_o      (prof_req),
      .prof_rsp_valid_i(prof_rsp_valid),
      .prof_rsp_i      (prof_rsp),
      .err_valid_i     (err_valid),
      .err_i           (err),
      .irq_o           (irq)
  );

  ks_profile #(
      .MAX_Z        (MAX_Z),
      .NUM_MAP_PORTS(NUM_HARD_DEC)
  ) u_profile (
      .clk_i            (clk),
      .rst_ni           (rst_n),
      .reg_req_valid_i  (prof_req_valid),
      .reg_req_i        (prof_req),
      .reg_rsp_valid_o  (prof_rsp_valid),
      .reg_rsp_o        (prof_rsp),
      .acq_valid_i      (1'b0),
      .acq_ready_o      (),
      .acq_profile_i    ('0),
      .acq_rsp_valid_o  (),
      .acq_rsp_o        (),
      .rel_valid_i      (1'b0),
      .rel_ready_o      (),
      .rel_profile_i    ('0),
      .map_req_valid_i  ('0),
      .map_req_ready_o  (),
      .map_req_profile_i('0),
      .map_valid_o      (),
      .map_ready_i      ('0),
      .map_o            (),
      .err_valid_o      (prof_err_valid),
      .err_o            (prof_err)
  );

  // Run one read, starting with the setup phase in the current cycle. The
  // select stays high for a following access, because Verilator applies two
  // nonblocking writes of one variable in one time step out of order after a
  // resumed event control.
  task automatic apb_read(input logic [ApbAddrW-1:0] addr, output logic [31:0] data,
                          output logic error);
    psel <= 1'b1;
    penable <= 1'b0;
    pwrite <= 1'b0;
    paddr <= addr;
    @(posedge clk);
    penable <= 1'b1;
    @(posedge clk);
    while (!pready) begin
      @(posedge clk);
    end
    data  = prdata;
    error = pslverr;
  endtask

  initial begin
    logic [31:0] data;
    logic error;

    // Present the first access in the first cycle after reset
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;

    // Read every register of the header once, in header order
    for (int unsigned i = 0; i < NumRegs; i++) begin
      string note;
      apb_read(RegOffset[i], data, error);
      note = "";
      if (error) begin
        note = " with PSLVERR";
      end
      check(!error && data === RegReset[i], $sformatf(
            "%s at 0x%03h: read 0x%08h%s, header reset 0x%08h",
            RegName[i],
            RegOffset[i],
            data,
            note,
            RegReset[i]
            ));
    end

    psel <= 1'b0;
    penable <= 1'b0;

    // Compare the header's codes with the shared package
    check_constants();

    $display("%0d passed, %0d failed", passed, failed);
    $finish;
  end

  // Stop a run that hangs
  initial begin
    repeat (TimeoutCycles) @(posedge clk);
    $display("FAIL timeout after %0d cycles", TimeoutCycles);
    $display("%0d passed, %0d failed", passed, failed + 1);
    $finish;
  end

endmodule
