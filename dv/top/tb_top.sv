// Kingsnake-LDPC top-level testbench

`ifdef KS_GATE
`define KS_TB_WRAPPER ks_ldpc_gate
`elsif KS_CLIENT
`define KS_TB_WRAPPER ks_ldpc_cli
`else
`define KS_TB_WRAPPER ks_ldpc_ent
`endif

module tb_top;
  import ks_pkg::*;
  import ks_tb_pkg::*;
  import ks_ref_code_pkg::*;
  import ks_ref_pkg::*;
  import ks_ref_prog_pkg::*;
  import ks_tb_spec_pkg::SpecVersion;

`ifdef KS_GATE
  localparam string BuildName = "gate";
  localparam int unsigned BuildMaxZ = 64;
  localparam int unsigned NumHardDec = 1;
  localparam int unsigned SoftLanes = 32;
  localparam int unsigned HostCtx = 16;
  localparam int unsigned MemberCtx = 4;
  localparam int unsigned NumSlots = 32;
  localparam int unsigned NumDies = 16;
`elsif KS_CLIENT
  localparam string BuildName = "cli";
  localparam int unsigned BuildMaxZ = 128;
  localparam int unsigned NumHardDec = 1;
  localparam int unsigned SoftLanes = 32;
  localparam int unsigned HostCtx = 64;
  localparam int unsigned MemberCtx = 4;
  localparam int unsigned NumSlots = 80;
  localparam int unsigned NumDies = 32;
`else
  localparam string BuildName = "ent";
  localparam int unsigned BuildMaxZ = 256;
  localparam int unsigned NumHardDec = 3;
  localparam int unsigned SoftLanes = 128;
  localparam int unsigned HostCtx = 256;
  localparam int unsigned MemberCtx = 8;
  localparam int unsigned NumSlots = 272;
  localparam int unsigned NumDies = 128;
`endif

  localparam int unsigned HalfPeriodPs = 1176;
  localparam real ClockHz = 425.0e6;

  // Register map
  localparam logic [ApbAddrW-1:0] RegId = 12'h000;
  localparam logic [ApbAddrW-1:0] RegVersion = 12'h004;
  localparam logic [ApbAddrW-1:0] RegCap0 = 12'h008;
  localparam logic [ApbAddrW-1:0] RegCap1 = 12'h00C;
  localparam logic [ApbAddrW-1:0] RegCap2 = 12'h010;
  localparam logic [ApbAddrW-1:0] RegControl = 12'h014;
  localparam logic [ApbAddrW-1:0] RegStatus = 12'h018;
  localparam logic [ApbAddrW-1:0] RegSlotStatus = 12'h01C;
  localparam logic [ApbAddrW-1:0] RegIrqStatus = 12'h020;
  localparam logic [ApbAddrW-1:0] RegIrqEnable = 12'h024;
  localparam logic [ApbAddrW-1:0] RegProfCmd = 12'h040;
  localparam logic [ApbAddrW-1:0] RegProfGeom = 12'h044;
  localparam logic [ApbAddrW-1:0] RegProfEntry = 12'h048;
  localparam logic [ApbAddrW-1:0] RegProfStatus = 12'h04C;
  localparam logic [ApbAddrW-1:0] RegProfValid = 12'h050;
  localparam logic [ApbAddrW-1:0] RegLlrAddr = 12'h060;
  localparam logic [ApbAddrW-1:0] RegLlrData = 12'h064;
  localparam logic [ApbAddrW-1:0] RegHardCtrl = 12'h080;
  localparam logic [ApbAddrW-1:0] RegHardThresh0 = 12'h084;
  localparam logic [ApbAddrW-1:0] RegHardThresh1 = 12'h088;
  localparam logic [ApbAddrW-1:0] RegSoftCtrl = 12'h08C;
  localparam logic [ApbAddrW-1:0] RegErasedThresh = 12'h090;
  localparam logic [ApbAddrW-1:0] RegReadTimeout = 12'h094;
  localparam logic [ApbAddrW-1:0] RegSlotReserve = 12'h098;
  localparam logic [ApbAddrW-1:0] RegErrlogData = 12'h200;
  localparam logic [ApbAddrW-1:0] RegErrlogStatus = 12'h204;

  localparam logic [1:0] CmdOpen = 2'd1;
  localparam logic [1:0] CmdCommit = 2'd2;
  localparam logic [1:0] CmdAbort = 2'd3;

  localparam longint unsigned DestBase = 64'h0000_0123_4000_0000;

  logic clk;
  logic rst_n;

  logic desc_valid, desc_ready;
  desc_t desc;
  logic cpl_valid, cpl_ready;
  cpl_t cpl;
  logic [ApbAddrW-1:0] paddr;
  logic psel, penable, pwrite;
  logic [31:0] pwdata;
  logic [3:0] pstrb;
  logic [2:0] pprot;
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
  logic awvalid, awready;
  logic [BeatW-1:0] wdata;
  logic [BeatBytes-1:0] wstrb;
  logic wlast, wvalid, wready;
  logic [AxiIdW-1:0] bid;
  logic [1:0] bresp;
  logic bvalid, bready;
  logic freq_valid, freq_ready;
  flash_req_t freq;
  logic fd_tvalid, fd_tready;
  beat_t fd_tdata;
  logic fd_tlast;
  flash_user_t fd_tuser;
  logic irq;
  logic pdesc_valid, pdesc_ready;
  prog_desc_t pdesc;
  logic pcpl_valid, pcpl_ready;
  prog_cpl_t pcpl;
  logic [AxiIdW-1:0] arid;
  logic [AddrW-1:0] araddr;
  logic [7:0] arlen;
  logic [2:0] arsize;
  logic [1:0] arburst;
  logic [3:0] arcache;
  logic [2:0] arprot;
  logic arvalid, arready;
  logic [AxiIdW-1:0] rid;
  logic [BeatW-1:0] rdata;
  logic [1:0] rresp;
  logic rlast, rvalid, rready;
  logic preq_valid, preq_ready;
  prog_req_t preq;
  logic pd_tvalid, pd_tready;
  beat_t pd_tdata;
  logic pd_tlast;
  logic refresh_valid, refresh_ready;
  refresh_req_t refresh;
  logic mdec_valid, mdec_ready;
  health_decode_t mdec;

  // Generate the clock
  initial clk = 0;
  always #(HalfPeriodPs) clk = ~clk;

  // Count cycles
  always @(posedge clk) cycle <= cycle + 1;

  `KS_TB_WRAPPER u_dut (
      .clk_i       (clk),
      .rst_ni      (rst_n),
      .desc_valid_i(desc_valid),
      .desc_ready_o(desc_ready),
      .desc_i      (desc),
      .cpl_valid_o (cpl_valid),
      .cpl_ready_i (cpl_ready),
      .cpl_o       (cpl),
      .paddr_i     (paddr),
      .psel_i      (psel),
      .penable_i   (penable),
      .pwrite_i    (pwrite),
      .pwdata_i    (pwdata),
      .pstrb_i     (pstrb),
      .pprot_i     (pprot),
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
      .awready_i   (awready),
      .wdata_o     (wdata),
      .wstrb_o     (wstrb),
      .wlast_o     (wlast),
      .wvalid_o    (wvalid),
      .wready_i    (wready),
      .bid_i       (bid),
      .bresp_i     (bresp),
      .bvalid_i    (bvalid),
      .bready_o    (bready),
      .freq_valid_o(freq_valid),
      .freq_ready_i(freq_ready),
      .freq_o      (freq),
      .fd_tvalid_i (fd_tvalid),
      .fd_tready_o (fd_tready),
      .fd_tdata_i  (fd_tdata),
      .fd_tlast_i  (fd_tlast),
      .fd_tuser_i  (fd_tuser),
      .pdesc_valid_i(pdesc_valid),
      .pdesc_ready_o(pdesc_ready),
      .pdesc_i      (pdesc),
      .pcpl_valid_o (pcpl_valid),
      .pcpl_ready_i (pcpl_ready),
      .pcpl_o       (pcpl),
      .arid_o       (arid),
      .araddr_o     (araddr),
      .arlen_o      (arlen),
      .arsize_o     (arsize),
      .arburst_o    (arburst),
      .arcache_o    (arcache),
      .arprot_o     (arprot),
      .arvalid_o    (arvalid),
      .arready_i    (arready),
      .rid_i        (rid),
      .rdata_i      (rdata),
      .rresp_i      (rresp),
      .rlast_i      (rlast),
      .rvalid_i     (rvalid),
      .rready_o     (rready),
      .preq_valid_o (preq_valid),
      .preq_ready_i (preq_ready),
      .preq_o       (preq),
      .pd_tvalid_o  (pd_tvalid),
      .pd_tready_i  (pd_tready),
      .pd_tdata_o   (pd_tdata),
      .pd_tlast_o   (pd_tlast),
      .refresh_valid_o(refresh_valid),
      .refresh_ready_i(refresh_ready),
      .refresh_o      (refresh),
      .irq_o       (irq)
  );

  // Take member decode events from inside the block, which the netlist does not keep
`ifdef KS_GATE
  localparam int unsigned HealthSets = 16;
  assign mdec_valid = 1'b0;
  assign mdec_ready = 1'b0;
  assign mdec = '0;
`else
  localparam int unsigned HealthSets = BuildMaxZ >= 256 ? 1024 : 256;
  assign mdec_valid = u_dut.u_ldpc.health_mdec_valid;
  assign mdec_ready = u_dut.u_ldpc.health_mdec_ready;
  assign mdec = u_dut.u_ldpc.health_mdec;
`endif

  ks_tb_health #(
      .SETS    (HealthSets),
      .NUM_DIES(NumDies)
  ) u_health (
      .clk_i          (clk),
      .rst_ni         (rst_n),
      .freq_valid_i   (freq_valid),
      .freq_ready_i   (freq_ready),
      .freq_i         (freq),
      .cpl_valid_i    (cpl_valid),
      .cpl_ready_i    (cpl_ready),
      .cpl_i          (cpl),
      .mdec_valid_i   (mdec_valid),
      .mdec_ready_i   (mdec_ready),
      .mdec_i         (mdec),
      .paddr_i        (paddr),
      .psel_i         (psel),
      .penable_i      (penable),
      .pwrite_i       (pwrite),
      .pwdata_i       (pwdata),
      .pready_i       (pready),
      .pslverr_i      (pslverr),
      .refresh_valid_i(refresh_valid),
      .refresh_ready_o(refresh_ready),
      .refresh_i      (refresh)
  );

  ks_tb_adapt #(
      .HOST_CTX(HostCtx)
  ) u_adapt (
      .clk_i       (clk),
      .rst_ni      (rst_n),
      .paddr_i     (paddr),
      .psel_i      (psel),
      .penable_i   (penable),
      .pwrite_i    (pwrite),
      .pwdata_i    (pwdata),
      .pready_i    (pready),
      .prdata_i    (prdata),
      .pslverr_i   (pslverr),
      .freq_valid_i(freq_valid),
      .freq_ready_i(freq_ready),
      .freq_i      (freq),
      .fd_tvalid_i (fd_tvalid),
      .fd_tready_i (fd_tready),
      .fd_tdata_i  (fd_tdata),
      .fd_tlast_i  (fd_tlast),
      .fd_tuser_i  (fd_tuser),
      .awvalid_i   (awvalid),
      .awready_i   (awready),
      .awaddr_i    (awaddr),
      .awlen_i     (awlen),
      .wvalid_i    (wvalid),
      .wready_i    (wready),
      .bvalid_i    (bvalid),
      .bready_i    (bready),
      .bresp_i     (bresp),
      .cpl_valid_i (cpl_valid),
      .cpl_ready_i (cpl_ready),
      .cpl_i       (cpl)
  );

  ks_tb_apb u_apb (
      .clk_i    (clk),
      .rst_ni   (rst_n),
      .paddr_o  (paddr),
      .psel_o   (psel),
      .penable_o(penable),
      .pwrite_o (pwrite),
      .pwdata_o (pwdata),
      .pstrb_o  (pstrb),
      .pprot_o  (pprot),
      .pready_i (pready),
      .prdata_i (prdata),
      .pslverr_i(pslverr)
  );

  ks_tb_desc u_desc (
      .clk_i       (clk),
      .rst_ni      (rst_n),
      .desc_valid_o(desc_valid),
      .desc_ready_i(desc_ready),
      .desc_o      (desc)
  );

  ks_tb_cpl u_cpl (
      .clk_i      (clk),
      .rst_ni     (rst_n),
      .cpl_valid_i(cpl_valid),
      .cpl_ready_o(cpl_ready),
      .cpl_i      (cpl)
  );

  ks_tb_pdesc u_pdesc (
      .clk_i        (clk),
      .rst_ni       (rst_n),
      .pdesc_valid_o(pdesc_valid),
      .pdesc_ready_i(pdesc_ready),
      .pdesc_o      (pdesc)
  );

  ks_tb_pcpl u_pcpl (
      .clk_i       (clk),
      .rst_ni      (rst_n),
      .pcpl_valid_i(pcpl_valid),
      .pcpl_ready_o(pcpl_ready),
      .pcpl_i      (pcpl)
  );

  ks_tb_axi_mem u_mem (
      .clk_i    (clk),
      .rst_ni   (rst_n),
      .awid_i   (awid),
      .awaddr_i (awaddr),
      .awlen_i  (awlen),
      .awsize_i (awsize),
      .awburst_i(awburst),
      .awcache_i(awcache),
      .awprot_i (awprot),
      .awvalid_i(awvalid),
      .awready_o(awready),
      .wdata_i  (wdata),
      .wstrb_i  (wstrb),
      .wlast_i  (wlast),
      .wvalid_i (wvalid),
      .wready_o (wready),
      .bid_o    (bid),
      .bresp_o  (bresp),
      .bvalid_o (bvalid),
      .bready_i (bready),
      .arid_i   (arid),
      .araddr_i (araddr),
      .arlen_i  (arlen),
      .arsize_i (arsize),
      .arburst_i(arburst),
      .arcache_i(arcache),
      .arprot_i (arprot),
      .arvalid_i(arvalid),
      .arready_o(arready),
      .rid_o    (rid),
      .rdata_o  (rdata),
      .rresp_o  (rresp),
      .rlast_o  (rlast),
      .rvalid_o (rvalid),
      .rready_i (rready)
  );

  ks_tb_chan u_chan (
      .clk_i       (clk),
      .rst_ni      (rst_n),
      .freq_valid_i(freq_valid),
      .freq_ready_o(freq_ready),
      .freq_i      (freq),
      .fd_tvalid_o (fd_tvalid),
      .fd_tready_i (fd_tready),
      .fd_tdata_o  (fd_tdata),
      .fd_tlast_o  (fd_tlast),
      .fd_tuser_o  (fd_tuser),
      .preq_valid_i(preq_valid),
      .preq_ready_o(preq_ready),
      .preq_i      (preq),
      .pd_tvalid_i (pd_tvalid),
      .pd_tready_o (pd_tready),
      .pd_tdata_i  (pd_tdata),
      .pd_tlast_i  (pd_tlast)
  );

  // Feed handshakes to the reference model
  always @(posedge clk) begin
    if (rst_n) begin
      if (desc_valid && desc_ready) on_desc(desc);
      if (cpl_valid && cpl_ready) on_cpl(cpl);
      if (pdesc_valid && pdesc_ready) ks_ref_prog_pkg::on_pdesc(pdesc);
      if (pcpl_valid && pcpl_ready) ks_ref_prog_pkg::on_pcpl(pcpl);
      if (preq_valid && preq_ready) ks_ref_prog_pkg::on_preq(preq);
      if (pd_tvalid && pd_tready) ks_ref_prog_pkg::on_pd_beat(pd_tdata, pd_tlast);
    end
  end

  // Tell the models about every reset
  always @(negedge rst_n) begin
    on_reset();
    ks_ref_prog_pkg::prog_reset();
  end

  longint unsigned reset_release_cycle = 0;
  always @(posedge rst_n) reset_release_cycle = cycle;

  // Check ports stay quiet in reset and until the synchronizer releases. The program tests also
  // check that rready stays high out of reset.
  int unsigned cycles_out_of_reset = 0;
  bit check_rready = 0;
  always @(posedge clk) begin
    if (!rst_n) cycles_out_of_reset <= 0;
    else if (cycles_out_of_reset < 1000) cycles_out_of_reset <= cycles_out_of_reset + 1;
    if (cycle < 2) begin
      // Ports settle at the first clock edge in reset
    end else if (!rst_n || cycles_out_of_reset < 2) begin
      if (desc_ready !== 1'b0 || fd_tready !== 1'b0 || cpl_valid !== 1'b0 ||
          freq_valid !== 1'b0 || awvalid !== 1'b0 || wvalid !== 1'b0 || bready !== 1'b0 ||
          pready !== 1'b0) begin
        fail($sformatf(
             "reset: port active in reset (desc_ready %b fd_tready %b cpl_valid %b freq_valid %b awvalid %b wvalid %b bready %b pready %b)",
             desc_ready,
             fd_tready,
             cpl_valid,
             freq_valid,
             awvalid,
             wvalid,
             bready,
             pready
             ));
      end
      if (pdesc_ready !== 1'b0 || pcpl_valid !== 1'b0 || arvalid !== 1'b0 || rready !== 1'b0 ||
          preq_valid !== 1'b0 || pd_tvalid !== 1'b0) begin
        fail($sformatf(
             "reset: program port active in reset (pdesc_ready %b pcpl_valid %b arvalid %b rready %b preq_valid %b pd_tvalid %b)",
             pdesc_ready,
             pcpl_valid,
             arvalid,
             rready,
             preq_valid,
             pd_tvalid
             ));
      end
    end else begin
      if ($isunknown({pdesc_ready, pcpl_valid, arvalid, rready, preq_valid, pd_tvalid})) begin
        fail("ports: unknown value on a program handshake output");
      end
      if (check_rready && cycles_out_of_reset >= 4 && rready !== 1'b1) begin
        fail("axi: rready low while the block is out of reset");
      end
      if (pcpl_valid && $isunknown(pcpl)) fail("pcpl: unknown completion bits");
      if (preq_valid && $isunknown(preq)) fail("preq: unknown request bits");
      if (pd_tvalid && $isunknown({pd_tdata, pd_tlast})) fail("pd: unknown program data bits");
      if (arvalid && $isunknown({arid, araddr, arlen, arsize, arburst, arcache, arprot})) begin
        fail("axi: unknown read address bits");
      end
      if ($isunknown(
              {desc_ready, fd_tready, cpl_valid, freq_valid, awvalid, wvalid, bready, irq}
          )) begin
        fail("ports: unknown value on a handshake output");
      end
      if (psel && $isunknown(pready)) fail("apb: pready unknown");
      if (psel && penable && pready && $isunknown({prdata, pslverr})) begin
        fail("apb: prdata or pslverr unknown");
      end
      if (cpl_valid && $isunknown(cpl)) fail("cpl: unknown completion bits");
      if (freq_valid && $isunknown(freq)) fail("freq: unknown request bits");
      if (awvalid && $isunknown({awid, awaddr, awlen, awsize, awburst, awcache, awprot})) begin
        fail("axi: unknown write address bits");
      end
      if (wvalid && $isunknown({wstrb, wlast})) fail("axi: unknown write strobe or last");
    end
  end

  // Check a stalled flash request stays put
  logic freq_stalled;
  flash_req_t freq_held;
  always @(posedge clk) begin
    if (!rst_n) begin
      freq_stalled <= 0;
    end else begin
      if (freq_stalled && (!freq_valid || freq !== freq_held)) begin
        fail("freq: request changed or dropped while stalled");
      end
      freq_stalled <= freq_valid && !freq_ready;
      freq_held <= freq;
    end
  end

  // Count soft-plane beats offered and taken at the flash data input, and those offered while
  // a hard read sends beats
  longint unsigned soft_beats_offered = 0;
  longint unsigned soft_beats_taken = 0;
  longint unsigned soft_beats_beside_hard = 0;
  always @(posedge clk) begin
    if (rst_n && fd_tvalid && !fd_tuser.error && fd_tuser.plane != 0) begin
      soft_beats_offered++;
      if (fd_tready) soft_beats_taken++;
      if (u_chan.hard_active() > 0) soft_beats_beside_hard++;
    end
  end

  // Watch the post-decode check merge the verdicts of written and member payloads. Each time
  // both wait, the verdict taken must be of the other kind than at the last such meeting.
  longint unsigned verdict_meets = 0;
`ifndef KS_GATE
  bit verdict_meet_seen = 0;
  bit verdict_meet_taken = 0;
  bit verdict_last_member = 0;
  always @(posedge clk) begin
    if (!rst_n) begin
      verdict_meet_seen  <= 0;
      verdict_meet_taken <= 0;
    end else begin
      if (verdict_meet_taken) begin
        automatic bit member = int'(u_dut.u_ldpc.u_postdec.verd_o.ctx) >= int'(HostCtx);
        if (!u_dut.u_ldpc.u_postdec.verd_valid_o) begin
          fail("postdec: no verdict offered after host and member verdicts met");
        end else if (verdict_meet_seen && member == verdict_last_member) begin
          fail($sformatf("postdec: %s verdict taken at two meetings in a row",
                         member ? "member" : "host"));
        end
        verdict_last_member <= member;
        verdict_meet_seen   <= 1;
      end
      verdict_meet_taken <= u_dut.u_ldpc.u_postdec.verd_free &&
          u_dut.u_ldpc.u_postdec.host_verd_valid && u_dut.u_ldpc.u_postdec.member_verd_valid;
      if (u_dut.u_ldpc.u_postdec.verd_free && u_dut.u_ldpc.u_postdec.host_verd_valid &&
          u_dut.u_ldpc.u_postdec.member_verd_valid) begin
        verdict_meets++;
      end
    end
  end
`endif

  // Count the events that the sequencer takes for a stopped member context, by kind, with the
  // failed decodes among them, and log every member finish that leaves for stripe rebuild
  longint unsigned stopped_decode_fails = 0;
  longint unsigned stopped_events[string];
  finish_t member_finishes[$];
`ifndef KS_GATE
  always @(posedge clk) begin
    if (rst_n) begin
      if (u_dut.u_ldpc.u_recovery.u_core.s1_valid_q && !u_dut.u_ldpc.u_recovery.u_core.stale &&
          u_dut.u_ldpc.u_recovery.u_core.cur.aborted) begin
        stopped_events[u_dut.u_ldpc.u_recovery.u_core.event_q.kind.name()]++;
        if (u_dut.u_ldpc.u_recovery.u_core.u_step.fail) stopped_decode_fails++;
      end
      if (u_dut.u_ldpc.mfin_valid && u_dut.u_ldpc.mfin_ready) begin
        member_finishes.push_back(u_dut.u_ldpc.mfin);
      end
    end
  end
`endif

  // Stop a hung test
  longint unsigned watchdog_limit = 2_000_000;
  always @(posedge clk) begin
    if (cycle > watchdog_limit) begin
      fail($sformatf("watchdog: test still running after %0d cycles", watchdog_limit));
      $display("TEST FAILED: %s on %s with %0d errors", test_name, BuildName, error_count);
      $finish;
    end
  end

  string test_name;
  string cases_dir;
  ref_profile profiles[string];
  ref_cw_set codewords[string];
  int unsigned next_tag = 1;
  longint unsigned next_job = 0;
  draw_stream job_stream;
  longint unsigned job_stream_of = 64'hFFFF_FFFF_FFFF_FFFF;
  int unsigned next_row = 16;
  longint unsigned next_dest = DestBase;
  bit log_drain_on = 0;
  bit log_draining = 0;
  bit churn_on = 0;
  bit churn_busy = 0;
  longint unsigned log_lost = 0;
  longint unsigned log_lost_allowed = 0;

  // Names of the profiles used on each build
  string big_name;
  string small_name;

  // Serve register accesses from one process, so that each call site stays small
  typedef struct {
    bit write;
    logic [ApbAddrW-1:0] addr;
    logic [31:0] data;
  } apb_cmd_t;

  apb_cmd_t apb_queue[$];
  int unsigned apb_issued = 0;
  int unsigned apb_done = 0;
  logic [31:0] apb_rdata;
  bit apb_slverr;
  bit apb_aborted;

  initial begin
    forever begin
      apb_cmd_t cmd;
      wait (apb_queue.size() > 0);
      cmd = apb_queue[0];
      u_apb.access(cmd.write, cmd.addr, cmd.data, apb_rdata, apb_slverr, apb_aborted);
      void'(apb_queue.pop_front());
      apb_done++;
    end
  end

  // Test helpers and tests, kept as class methods so that each stays one C++ function
  class top_env;

    static task apb_op(input bit write, input logic [ApbAddrW-1:0] addr, input logic [31:0] data,
                       output logic [31:0] rdata, output bit slverr);
      int unsigned id;
      apb_cmd_t cmd;
      cmd.write = write;
      cmd.addr = addr;
      cmd.data = data;
      id = apb_issued++;
      apb_queue.push_back(cmd);
      wait (apb_done > id);
      rdata  = apb_rdata;
      slverr = apb_slverr;
    endtask

    // Register access helpers
    static task reg_read(input logic [ApbAddrW-1:0] addr, output logic [31:0] data);
      bit slverr;
      apb_op(0, addr, '0, data, slverr);
      if (slverr) fail($sformatf("apb: read of 0x%03x ended with PSLVERR", addr));
    endtask

    static task reg_expect(input logic [ApbAddrW-1:0] addr, input logic [31:0] want,
                           input logic [31:0] mask = '1, input string what = "");
      logic [31:0] data;
      bit slverr;
      apb_op(0, addr, '0, data, slverr);
      if (slverr) fail($sformatf("apb: read of 0x%03x ended with PSLVERR", addr));
      if ((data & mask) !== (want & mask)) begin
        fail($sformatf(
             "apb: %s register 0x%03x reads 0x%08x, expected 0x%08x (mask 0x%08x)",
             what,
             addr,
             data,
             want,
             mask
             ));
      end
    endtask

    static task reg_write(input logic [ApbAddrW-1:0] addr, input logic [31:0] data);
      logic [31:0] rdata;
      bit slverr;
      apb_op(1, addr, data, rdata, slverr);
      if (slverr) fail($sformatf("apb: write of 0x%08x to 0x%03x ended with PSLVERR", data, addr));
      else on_reg_write(addr, data);
    endtask

    // Write and expect PSLVERR with one log entry
    static task reg_write_refused(input logic [ApbAddrW-1:0] addr, input logic [31:0] data,
                                  input err_code_e code, input logic [ErrInfoW-1:0] info,
                                  input string what);
      logic [31:0] rdata;
      bit slverr;
      apb_op(1, addr, data, rdata, slverr);
      if (!slverr) fail($sformatf("apb: %s (0x%08x to 0x%03x) was not refused", what, data, addr));
      expect_log(code, info);
    endtask

    static function logic [31:0] prof_cmd(int number, logic [1:0] command);
      return {22'b0, command, 4'b0, 4'(number)};
    endfunction

    static function logic [31:0] geom_word(int unsigned mb, int unsigned nb, int unsigned z);
      return {7'b0, 9'(z), 8'(nb), 4'b0, 4'(mb)};
    endfunction

    static function logic [31:0] entry_word(int unsigned row, int unsigned col, int unsigned shift);
      return {8'b0, 8'(shift), 8'(col), 4'b0, 4'(row)};
    endfunction

    // Load a profile through the window and check every step is accepted
    static task load_profile(input int number, input ref_profile p);
      reg_write(RegProfGeom, geom_word(p.mb, p.nb, p.z));
      reg_write(RegProfCmd, prof_cmd(number, CmdOpen));
      on_prof_open(number);
      foreach (p.entry_row[e]) begin
        reg_write(RegProfEntry, entry_word(p.entry_row[e], p.entry_col[e], p.entry_shift[e]));
      end
      reg_expect(RegProfStatus, {5'b0, 11'(p.entry_row.size()), 10'b0, 2'b01, 4'(number)},
                 32'h07FF_003F, "PROF_STATUS before commit");
      reg_write(RegProfCmd, prof_cmd(number, CmdCommit));
      on_prof_commit(number, p);
    endtask

    // Case files
    static function ref_profile get_profile(string name);
      if (!profiles.exists(name)) begin
        profiles[name] = ref_load_profile({cases_dir, "/", name, ".prof"});
      end
      return profiles[name];
    endfunction

    static function ref_cw_set get_codewords(string name);
      if (!codewords.exists(name)) codewords[name] = ref_load_cw({cases_dir, "/", name, ".cw"});
      return codewords[name];
    endfunction

    // Read the error log into the model
    static task drain_log();
      logic [31:0] status;
      logic [31:0] data;
      wait (!log_draining);
      log_draining = 1;
      reg_read(RegErrlogStatus, status);
      if (status[31:16] != 0) begin
        log_lost += status[31:16];
        if (log_lost > log_lost_allowed) begin
          fail($sformatf("log: %0d entries lost", status[31:16]));
        end
      end
      repeat (status[5:0]) begin
        reg_read(RegErrlogData, data);
        if (data == 0) fail("log: ERRLOG_DATA read empty while entries were held");
        else on_log_entry(data);
      end
      log_draining = 0;
    endtask

    static task drain_log_all();
      logic [31:0] status;
      repeat (4) drain_log();
      reg_read(RegErrlogStatus, status);
      if (status[5:0] != 0) fail($sformatf("log: %0d entries remain after draining", status[5:0]));
    endtask

    // Draw stimulus from the stream of the job about to be queued, seeded by its tag and number,
    // so that what a job reads does not hang on when the test reached it
    static function draw_stream stim();
      if (job_stream_of != next_job) begin
        job_stream = new(seed_of(StreamJob, next_tag, next_job));
        job_stream_of = next_job;
      end
      return job_stream;
    endfunction

    static function int unsigned stim_range(int unsigned a, int unsigned b = 0);
      return stim().range(a, b);
    endfunction

    static function int unsigned stim_word();
      return stim().word();
    endfunction

    static function beat_t stim_beat();
      return stim().beat();
    endfunction

    // Register a job under the next tag, which moves the test on to the following job's stream
    static function void new_job(desc_t d, ref_word_t codeword[]);
      if (int'(d.tag) != int'(next_tag)) begin
        fail($sformatf("test: job queued with tag 0x%04x, next tag 0x%04x", d.tag, next_tag));
      end
      void'(add_job(d, codeword));
      next_tag = (next_tag + 1) % 65536;
      next_job++;
    endfunction

    // Allocate a payload area whose 4 KiB position varies
    static function longint unsigned alloc_dest(int unsigned bytes);
      longint unsigned dest;
      dest = next_dest + 32 * longint'(stim_range(127));
      next_dest = dest + ((longint'(bytes) + 31) / 32) * 32 + 64;
      return dest;
    endfunction

    static function offsets_t small_offsets();
      offsets_t o;
      for (int k = 0; k < NumOffsets; k++) o[k] = OffsetW'(stim_range(2) - 1);
      return o;
    endfunction

    static function desc_t base_desc(int number, int die, int page, longint unsigned dest);
      desc_t d;
      d = '0;
      d.tag = TagW'(next_tag);
      d.die = DieW'(die);
      d.row = RowAddrW'(next_row);
      next_row++;
      d.cw_index = CwIndexW'(stim_range(3));
      d.page_type = PageTypeW'(page);
      d.profile = ProfileW'(number);
      d.bucket = BucketW'(0);
      d.dest = dest;
      d.offsets = '0;
      return d;
    endfunction

    static function int pick_die();
      return stim_range(NumDies - 1);
    endfunction

    static function int pick_page(int die);
      return stim_range(ks_nand_pkg::num_pages(die) - 1);
    endfunction

    // Program a codeword, register the job and queue its descriptor
    static function desc_t submit(int number, string name, int index, int die = -1, int bucket = 0,
                                  bit push = 1);
      desc_t d;
      ref_profile p;
      ref_cw_set set;
      ref_word_t cw[];
      beat_t q[$];
      p   = get_profile(name);
      set = get_codewords(name);
      set.get(index % set.count, cw);
      if (die < 0) die = pick_die();
      d = base_desc(number, die, pick_page(die), alloc_dest(p.payload_bytes()));
      d.bucket = BucketW'(bucket);
      d.offsets = small_offsets();
      foreach (cw[b]) q.push_back(cw[b]);
      ks_nand_pkg::erase_wordline(d.die, d.row, d.cw_index);
      ks_nand_pkg::program_page(d.die, d.row, d.cw_index, d.page_type, q, bucket);
      new_job(d, cw);
      if (push) u_desc.push(d);
      return d;
    endfunction

    // Queue a job whose read returns exactly the given plane
    static function desc_t submit_forced(int number, string name, const ref ref_word_t plane[],
                                         const ref ref_word_t original[]);
      desc_t d;
      ref_profile p;
      beat_t q[$];
      int die;
      p = get_profile(name);
      die = pick_die();
      d = base_desc(number, die, pick_page(die), alloc_dest(p.payload_bytes()));
      d.offsets = small_offsets();
      foreach (plane[b]) q.push_back(plane[b]);
      ks_nand_pkg::erase_wordline(d.die, d.row, d.cw_index);
      ks_nand_pkg::force_plane(d.die, d.row, d.cw_index, d.page_type, q);
      new_job(d, original);
      u_desc.push(d);
      return d;
    endfunction

    // Wait until every queued job has completed
    static task wait_jobs(input longint unsigned limit = 400_000, input string what = "jobs");
      longint unsigned start;
      start = cycle;
      while (u_desc.queued() > 0 || live_jobs() > 0) begin
        @(posedge clk);
        if (cycle - start > limit) begin
          fail($sformatf(
               "%s: %0d descriptors queued and %0d jobs live after %0d cycles",
               what,
               u_desc.queued(),
               live_jobs(),
               limit
               ));
          break;
        end
      end
      note($sformatf(
           "%s done: %0d completions so far (OK %0d, ERASED %0d, UNCORRECTABLE %0d, DESC_ERROR %0d, FLASH_ERROR %0d, WRITE_ERROR %0d)",
           what,
           completions,
           status_count[0],
           status_count[1],
           status_count[2],
           status_count[3],
           status_count[4],
           status_count[5]
           ));
    endtask

    static task wait_channel_idle(input longint unsigned limit = 200_000);
      longint unsigned start;
      start = cycle;
      while (u_chan.in_flight() > 0) begin
        @(posedge clk);
        if (cycle - start > limit) begin
          fail($sformatf("chan: %0d reads still in flight", u_chan.in_flight()));
          break;
        end
      end
    endtask

    // Check the block is idle with every resource back
    static task check_idle(input string what);
      note($sformatf("%s: checking the block is idle", what));
      repeat (200) @(posedge clk);
      reg_expect(RegStatus, 32'h0, 32'h03FF_03FF, {what, " STATUS"});
      reg_expect(RegSlotStatus, NumSlots, 32'h3FF, {what, " SLOT_STATUS"});
      reg_expect(RegProfValid, 32'h0, 32'hFFFF_0000, {what, " PROF_VALID use bits"});
    endtask

    static task reset_block(input int unsigned cycles = 8);
      @(negedge clk);
      rst_n = 0;
      repeat (cycles) @(negedge clk);
      rst_n = 1;
    endtask

    // Bring the block out of reset with the usual profiles loaded
    static task start_block(input bit load = 1);
      reset_block();
      repeat (4) @(posedge clk);
      if (load) begin
        load_profile(0, get_profile(big_name));
        load_profile(1, get_profile("z32"));
      end
      note($sformatf("block out of reset%s", load ? ", profiles 0 and 1 loaded" : ""));
    endtask

    // Count completions by status over a set of tags
    static function int count_status(int first_tag, int last_tag, status_e status);
      int n = 0;
      for (int t = first_tag; t < last_tag; t++) begin
        if (jobs.exists(t) && jobs[t].completed && jobs[t].cpl.status == status) n++;
      end
      return n;
    endfunction

    static function void require(bit condition, string what);
      if (!condition) fail($sformatf("coverage: %s", what));
    endfunction

    static task finish_test();
      drain_log_all();
      check_log();
      check_all_done();
      ks_ref_prog_pkg::prog_check_done();
      if (ks_ref_prog_pkg::prog_accepted > 0) begin
        $display(
            "summary: %0d program completions (OK %0d, DESC_ERROR %0d, READ_ERROR %0d), %0d requests, %0d planes (%0d stored at the channel), %0d read bursts, %0d R beats",
            ks_ref_prog_pkg::prog_completions, ks_ref_prog_pkg::prog_status_count[ProgOk],
            ks_ref_prog_pkg::prog_status_count[ProgDescError],
            ks_ref_prog_pkg::prog_status_count[ProgReadError], ks_ref_prog_pkg::prog_requests,
            ks_ref_prog_pkg::prog_planes, u_chan.programs_stored, u_mem.read_bursts,
            ks_ref_prog_pkg::prog_r_beats);
      end
      $display(
          "summary: %0d completions (OK %0d, ERASED %0d, UNCORRECTABLE %0d, DESC_ERROR %0d, FLASH_ERROR %0d, WRITE_ERROR %0d), %0d decodes, average iterations %0.2f",
          completions, status_count[0], status_count[1], status_count[2], status_count[3],
          status_count[4], status_count[5], decode_count,
          decode_count ? real'(iteration_sum) / real'(decode_count) : 0.0);
      $display("summary: %0d cycles, %0d reads, %0d beats, %0d bursts", cycle, u_chan.reads_issued,
               u_chan.beats_sent, u_mem.bursts);
      if (stopped_events.size() > 0) begin
        string kinds;
        kinds = "";
        foreach (stopped_events[kind]) begin
          kinds = {kinds, $sformatf(" %s %0d", kind, stopped_events[kind])};
        end
        $display("stopped members: events taken%s, %0d failed decodes among them", kinds,
                 stopped_decode_fails);
      end
      if (error_count == 0) $display("TEST PASSED: %s on %s", test_name, BuildName);
      else $display("TEST FAILED: %s on %s with %0d errors", test_name, BuildName, error_count);
      $finish;
    endtask

    // Change settings that may change at any time, leaving the block enabled
    static task churn_settings();
      int unsigned pick;
      churn_busy = 1;
      pick = $urandom_range(4);
      note($sformatf("settings change %0d while traffic runs", pick));
      case (pick)
        0: begin
          reg_write(RegControl, 32'h0);
          repeat ($urandom_range(400, 50)) @(posedge clk);
          reg_write(RegControl, 32'h1);
        end
        1: reg_write(RegHardCtrl, 32'($urandom_range(20, 6)));
        2: reg_write(RegHardThresh0, $urandom_range(1) ? 32'h8765_4322 : 32'h8765_4332);
        3: reg_write(RegErasedThresh, 32'($urandom_range(56, 40)));
        default:
        reg_write(RegSlotReserve, {7'b0, 9'($urandom_range(16)), 7'b0, 9'($urandom_range(40))});
      endcase
      churn_busy = 0;
    endtask

  endclass

  // Change settings while traffic runs
  initial begin
    forever begin
      repeat (2000) @(posedge clk);
      if (churn_on && rst_n) top_env::churn_settings();
    end
  end

  `include "tb_tests.svh"
  `include "tb_rec_tests.svh"
  `include "tb_stripe_tests.svh"
  `include "tb_prog_tests.svh"
  `include "tb_prog_flow_tests.svh"
  `include "tb_health_tests.svh"
  `include "tb_adapt_tests.svh"
  `include "tb_adapt_flow_tests.svh"
  `include "tb_adapt_more_tests.svh"

  // Keep the log from overflowing during long runs
  initial begin
    forever begin
      repeat (1500) @(posedge clk);
      if (log_drain_on && rst_n) top_env::drain_log();
    end
  end

  bit test_go = 0;
  bit test_done = 0;
  bit test_known = 0;

  // Run each test in its own process
  `define KS_RUN_TEST(suite, name) \
  initial begin \
    wait (test_go); \
    if (test_name == `"name`") begin \
      test_known = 1; \
      suite::test_``name(); \
      test_done = 1; \
    end \
  end

  `KS_RUN_TEST(top_tests, regs)
  `KS_RUN_TEST(top_tests, prof_load)
  `KS_RUN_TEST(top_tests, clean)
  `KS_RUN_TEST(top_tests, correctable)
  `KS_RUN_TEST(top_tests, uncorrectable)
  `KS_RUN_TEST(top_tests, mixed_z)
  `KS_RUN_TEST(top_tests, z48)
  `KS_RUN_TEST(top_tests, desc_error)
  `KS_RUN_TEST(top_tests, erased)
  `KS_RUN_TEST(top_tests, erased_run)
  `KS_RUN_TEST(top_tests, flash_error)
  `KS_RUN_TEST(top_tests, wrong_length)
  `KS_RUN_TEST(top_tests, stale_beats)
  `KS_RUN_TEST(top_tests, write_error)
  `KS_RUN_TEST(top_tests, miscorrect)
  `KS_RUN_TEST(top_tests, reload)
  `KS_RUN_TEST(top_tests, slot_pressure)
  `KS_RUN_TEST(top_tests, max_inflight)
  `KS_RUN_TEST(top_tests, timeout)
  `KS_RUN_TEST(top_tests, reset_mid)
  `KS_RUN_TEST(top_tests, random_mix)
  `KS_RUN_TEST(top_tests, throughput)
  `KS_RUN_TEST(top_tests, release_race)
  `KS_RUN_TEST(top_tests, cpl_backpressure)
  `KS_RUN_TEST(top_tests, log_saturate)
  `KS_RUN_TEST(top_tests, write_map)

  `KS_RUN_TEST(rec_tests, rec_regs)
  `KS_RUN_TEST(rec_tests, recovery_bound)
  `KS_RUN_TEST(rec_tests, rec_steps)
  `KS_RUN_TEST(rec_tests, valley_edges)
  `KS_RUN_TEST(rec_tests, valley_start)
  `KS_RUN_TEST(rec_tests, valley_wide)
  `KS_RUN_TEST(rec_tests, fairness)
  `KS_RUN_TEST(rec_tests, rec_flash_errors)
  `KS_RUN_TEST(rec_tests, soft_settings)
  `KS_RUN_TEST(rec_tests, soft_interleave)
  `KS_RUN_TEST(rec_tests, soft_rate)
  `KS_RUN_TEST(rec_tests, rec_stats)
  `KS_RUN_TEST(rec_tests, timeout_window)

  `KS_RUN_TEST(stripe_tests, stripe_one)
  `KS_RUN_TEST(stripe_tests, stripe_wide)
  `KS_RUN_TEST(stripe_tests, stripe_two_fail)
  `KS_RUN_TEST(stripe_tests, stripe_own_die)
  `KS_RUN_TEST(stripe_tests, stripe_member_rec)
  `KS_RUN_TEST(stripe_tests, stripe_queue)
  `KS_RUN_TEST(stripe_tests, stripe_reload)
  `KS_RUN_TEST(stripe_tests, stripe_reset)
  `KS_RUN_TEST(stripe_tests, stripe_mix)
  `KS_RUN_TEST(stripe_tests, stripe_member_crc)
  `KS_RUN_TEST(stripe_tests, stripe_fairness)
  `KS_RUN_TEST(stripe_tests, stripe_stop_slot)
  `KS_RUN_TEST(stripe_tests, stripe_late_place)
  `KS_RUN_TEST(stripe_tests, stripe_verdicts)
  `KS_RUN_TEST(stripe_tests, stripe_stop_decode)
  `KS_RUN_TEST(stripe_tests, stripe_stop_seq)

  `KS_RUN_TEST(prog_tests, program_readback)
  `KS_RUN_TEST(prog_tests, program_interleave)
  `KS_RUN_TEST(prog_tests, program_read_error)
  `KS_RUN_TEST(prog_tests, program_desc_error)
  `KS_RUN_TEST(prog_tests, program_profile_open)
  `KS_RUN_TEST(prog_tests, program_reset)
  `KS_RUN_TEST(prog_tests, program_throughput)
  `KS_RUN_TEST(prog_tests, program_boundary)

  `KS_RUN_TEST(prog_flow_tests, program_enable)
  `KS_RUN_TEST(prog_flow_tests, program_cpl_held)
  `KS_RUN_TEST(prog_flow_tests, program_no_acquire)
  `KS_RUN_TEST(prog_flow_tests, program_boundary_error)
  `KS_RUN_TEST(prog_flow_tests, program_open_race)

  `KS_RUN_TEST(health_tests, health_regs)
  `KS_RUN_TEST(health_tests, health_hot_set)
  `KS_RUN_TEST(health_tests, health_held)
  `KS_RUN_TEST(health_tests, health_erase_tracker)
  `KS_RUN_TEST(health_tests, health_erase_disabled)
  `KS_RUN_TEST(health_tests, health_split)
  `KS_RUN_TEST(health_tests, health_same_block)
  `KS_RUN_TEST(health_tests, health_stripe)
  `KS_RUN_TEST(health_tests, health_refresh_bp)
  `KS_RUN_TEST(health_tests, health_reset)
  `KS_RUN_TEST(health_tests, health_clear)
  `KS_RUN_TEST(health_tests, health_meet)
  `KS_RUN_TEST(health_tests, health_disturb)
  `KS_RUN_TEST(health_tests, throughput_health)

  `KS_RUN_TEST(adapt_tests, adapt_basic)
  `KS_RUN_TEST(adapt_tests, adapt_clip)
  `KS_RUN_TEST(adapt_tests, adapt_drop)
  `KS_RUN_TEST(adapt_tests, adapt_groups)
  `KS_RUN_TEST(adapt_tests, adapt_mask)
  `KS_RUN_TEST(adapt_tests, adapt_race)
  `KS_RUN_TEST(adapt_tests, adapt_reset)
  `KS_RUN_TEST(adapt_tests, throughput_adapt)

  `KS_RUN_TEST(adapt_flow_tests, adapt_converge)
  `KS_RUN_TEST(adapt_flow_tests, adapt_stripe)
  `KS_RUN_TEST(adapt_flow_tests, adapt_client)

  `KS_RUN_TEST(adapt_more_tests, adapt_random)
  `KS_RUN_TEST(adapt_more_tests, adapt_reset_traffic)
  `KS_RUN_TEST(adapt_more_tests, adapt_window_edges)

  `undef KS_RUN_TEST

  initial begin
    int unsigned seed;
    int unsigned salt;

    // Move the shared random stream on by a number of draws. Only timing is drawn from it (latency,
    // interleave, backpressure and gaps), so two runs that differ in the salt alone must read
    // the same data for every read they both make.
    if ($value$plusargs("timing_salt=%d", salt) && salt != 0) begin
      $display("timing draws salted by %0d", salt);
      repeat (salt) void'($urandom());
    end

    // Drive reset from high to low after time zero, so that the synchronizer's asynchronous
    // assert is an event. When the synchronizer starts at zero its output has no edge, but the
    // flops behind it reset at the first clock and the checks stay disabled until it releases.
    rst_n = 1;
    #(HalfPeriodPs / 4) rst_n = 0;

    if (!$value$plusargs("test=%s", test_name)) test_name = "clean";
    if (!$value$plusargs("cases=%s", cases_dir)) cases_dir = "dv/tests/cases";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    test_seed = seed;
    if ($test$plusargs("verbose")) verbose = 1;
    if ($value$plusargs("watchdog=%d", watchdog_limit)) begin
      $display("watchdog at %0d cycles", watchdog_limit);
    end
    big_name   = BuildMaxZ >= 256 ? "ent_z256" : BuildMaxZ >= 128 ? "cli_z128" : "mixed_z64";
    small_name = "z32";
    ks_nand_pkg::init(3.0);
    ks_nand_vt_pkg::model_seed ^= longint'(seed) * 64'h9E37_79B9_7F4A_7C15;
    for (int d = NumDies / 2; d < NumDies; d++)
    ks_nand_vt_pkg::die_media[d] = ks_nand_vt_pkg::MediaQlc;
    set_build(NumDies, HostCtx, MemberCtx, NumSlots, BuildMaxZ);
    init();
    $display("test %s on the %s build, seed %0d", test_name, BuildName, seed);
    test_go = 1;
    repeat (2) @(posedge clk);
    if (!test_known) begin
      fail($sformatf("no test named %s", test_name));
      test_done = 1;
    end
    wait (test_done);
    top_env::finish_test();
  end

endmodule
