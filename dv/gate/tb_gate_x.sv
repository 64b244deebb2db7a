// Reset from unknown state on the gate netlist

`timescale 1ps / 1ps

module tb_gate_x;
  import ks_pkg::*;

  localparam int unsigned HalfPeriodPs = 1176;
  localparam int unsigned ResetCycles = 8;
  localparam int unsigned ResetSettleCycles = 2;
  localparam int unsigned CheckCycles = 200;

  logic clk;
  logic rst_n;

  logic desc_ready;
  logic cpl_valid;
  cpl_t cpl;
  logic pready;
  logic [31:0] prdata;
  logic pslverr;
  logic [AxiIdW-1:0] awid;
  logic [AddrW-1:0] awaddr;
  logic [7:0] awlen;
  logic [2:0] awsize;
  logic [1:0] awburst;
  logic [3:0] awcache;
  logic [2:0] awprot;
  logic awvalid;
  logic [BeatW-1:0] wdata;
  logic [BeatBytes-1:0] wstrb;
  logic wlast;
  logic wvalid;
  logic bready;
  logic freq_valid;
  flash_req_t freq;
  logic fd_tready;
  logic irq;
  logic pdesc_ready;
  logic pcpl_valid;
  prog_cpl_t pcpl;
  logic [AxiIdW-1:0] arid;
  logic [AddrW-1:0] araddr;
  logic [7:0] arlen;
  logic [2:0] arsize;
  logic [1:0] arburst;
  logic [3:0] arcache;
  logic [2:0] arprot;
  logic arvalid;
  logic rready;
  logic preq_valid;
  prog_req_t preq;
  logic pd_tvalid;
  beat_t pd_tdata;
  logic pd_tlast;
  logic refresh_valid;
  refresh_req_t refresh;

  // Hold the inputs idle and known, with every ready asserted
  ks_ldpc_gate u_dut (
      .clk_i       (clk),
      .rst_ni      (rst_n),
      .desc_valid_i(1'b0),
      .desc_ready_o(desc_ready),
      .desc_i      ('0),
      .cpl_valid_o (cpl_valid),
      .cpl_ready_i (1'b1),
      .cpl_o       (cpl),
      .paddr_i     ('0),
      .psel_i      (1'b0),
      .penable_i   (1'b0),
      .pwrite_i    (1'b0),
      .pwdata_i    ('0),
      .pstrb_i     ('0),
      .pprot_i     ('0),
      .pready_o    (pready),
      .prdata_o    (prdata),
      .pslverr_o   (pslverr),
      .awid_o      (awid),
      .awaddr_o    (awaddr),
      .awlen_o     (awlen),
      .awsize_o    (awsize),
      .awburst_o   (awburst),
      .awcache_o   (awcache),
      .awprot_o    (awprot),
      .awvalid_o   (awvalid),
      .awready_i   (1'b1),
      .wdata_o     (wdata),
      .wstrb_o     (wstrb),
      .wlast_o     (wlast),
      .wvalid_o    (wvalid),
      .wready_i    (1'b1),
      .bid_i       ('0),
      .bresp_i     ('0),
      .bvalid_i    (1'b0),
      .bready_o    (bready),
      .freq_valid_o(freq_valid),
      .freq_ready_i(1'b1),
      .freq_o      (freq),
      .fd_tvalid_i (1'b0),
      .fd_tready_o (fd_tready),
      .fd_tdata_i  ('0),
      .fd_tlast_i  (1'b0),
      .fd_tuser_i  ('0),
      .pdesc_valid_i(1'b0),
      .pdesc_ready_o(pdesc_ready),
      .pdesc_i      ('0),
      .pcpl_valid_o (pcpl_valid),
      .pcpl_ready_i (1'b1),
      .pcpl_o       (pcpl),
      .arid_o       (arid),
      .araddr_o     (araddr),
      .arlen_o      (arlen),
      .arsize_o     (arsize),
      .arburst_o    (arburst),
      .arcache_o    (arcache),
      .arprot_o     (arprot),
      .arvalid_o    (arvalid),
      .arready_i    (1'b1),
      .rid_i        ('0),
      .rdata_i      ('0),
      .rresp_i      ('0),
      .rlast_i      (1'b0),
      .rvalid_i     (1'b0),
      .rready_o     (rready),
      .preq_valid_o (preq_valid),
      .preq_ready_i (1'b1),
      .preq_o       (preq),
      .pd_tvalid_o  (pd_tvalid),
      .pd_tready_i  (1'b1),
      .pd_tdata_o   (pd_tdata),
      .pd_tlast_o   (pd_tlast),
      .refresh_valid_o(refresh_valid),
      .refresh_ready_i(1'b1),
      .refresh_o      (refresh),
      .irq_o       (irq)
  );

  // Generate the clock
  initial clk = 1'b0;
  always #(HalfPeriodPs) clk = ~clk;

  function automatic string control_outputs();
    return $sformatf(
        "desc_ready %b cpl_valid %b pready %b pslverr %b awvalid %b wvalid %b bready %b freq_valid %b fd_tready %b irq %b pdesc_ready %b pcpl_valid %b arvalid %b rready %b preq_valid %b pd_tvalid %b refresh_valid %b",
        desc_ready,
        cpl_valid,
        pready,
        pslverr,
        awvalid,
        wvalid,
        bready,
        freq_valid,
        fd_tready,
        irq,
        pdesc_ready,
        pcpl_valid,
        arvalid,
        rready,
        preq_valid,
        pd_tvalid,
        refresh_valid
    );
  endfunction

  function automatic bit control_unknown();
    return $isunknown(
        {
          desc_ready,
          cpl_valid,
          pready,
          pslverr,
          awvalid,
          wvalid,
          bready,
          freq_valid,
          fd_tready,
          irq,
          pdesc_ready,
          pcpl_valid,
          arvalid,
          rready,
          preq_valid,
          pd_tvalid,
          refresh_valid
        }
    );
  endfunction

  int unsigned errors = 0;

  initial begin
    // Start with reset released, so that every flop and macro holds X
    rst_n = 1'b1;
    #(HalfPeriodPs / 2);
    $display("before reset: %s", control_outputs());
    if (!control_unknown()) begin
      errors++;
      $display(
          "ERROR: every control output is known before reset, so the run did not start from X");
    end

    // Assert reset by an edge and hold it
    rst_n = 1'b0;
    $display("reset asserted for %0d cycles", ResetCycles);
    for (int unsigned cycle = 0; cycle < ResetCycles; cycle++) begin
      @(negedge clk);
      if (cycle >= ResetSettleCycles && control_unknown()) begin
        errors++;
        $display("ERROR: reset cycle %0d: X or Z on a control output: %s", cycle,
                 control_outputs());
      end
    end
    $display("in reset: %s", control_outputs());

    // Release reset away from the clock edge
    @(negedge clk);
    rst_n = 1'b1;
    $display("reset released, checking %0d cycles", CheckCycles);

    // Check each control output every cycle
    for (int unsigned cycle = 0; cycle < CheckCycles; cycle++) begin
      @(negedge clk);
      if (control_unknown()) begin
        errors++;
        if (errors <= 10) begin
          $display("ERROR: cycle %0d after release: X or Z on a control output: %s", cycle,
                   control_outputs());
        end
      end
      if (cycle % 50 == 0) begin
        $display("cycle %0d after release: %s", cycle, control_outputs());
      end
    end

    if (errors == 0) begin
      $display("TEST PASSED: every control output known in reset and for %0d cycles after",
               CheckCycles);
    end else begin
      $display("TEST FAILED: %0d errors", errors);
    end
    $finish;
  end

endmodule
