// Client build of Kingsnake-LDPC

`include "ks_assert.svh"

module ks_ldpc_cli
  import ks_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // Job descriptors
    input  logic  desc_valid_i,
    output logic  desc_ready_o,
    input  desc_t desc_i,

    // Completions
    output logic cpl_valid_o,
    input  logic cpl_ready_i,
    output cpl_t cpl_o,

    // APB4 slave
    input  logic [ApbAddrW-1:0] paddr_i,
    input  logic                psel_i,
    input  logic                penable_i,
    input  logic                pwrite_i,
    input  logic [        31:0] pwdata_i,
    input  logic [         3:0] pstrb_i,
    input  logic [         2:0] pprot_i,
    output logic                pready_o,
    output logic [        31:0] prdata_o,
    output logic                pslverr_o,

    // AXI4 write master
    output logic [   AxiIdW-1:0] awid_o,
    output logic [    AddrW-1:0] awaddr_o,
    output logic [          7:0] awlen_o,
    output logic [          2:0] awsize_o,
    output logic [          1:0] awburst_o,
    output logic [          3:0] awcache_o,
    output logic [          2:0] awprot_o,
    output logic                 awvalid_o,
    input  logic                 awready_i,
    output logic [    BeatW-1:0] wdata_o,
    output logic [BeatBytes-1:0] wstrb_o,
    output logic                 wlast_o,
    output logic                 wvalid_o,
    input  logic                 wready_i,
    input  logic [   AxiIdW-1:0] bid_i,
    input  logic [          1:0] bresp_i,
    input  logic                 bvalid_i,
    output logic                 bready_o,

    // Flash read requests
    output logic       freq_valid_o,
    input  logic       freq_ready_i,
    output flash_req_t freq_o,

    // Flash data
    input  logic        fd_tvalid_i,
    output logic        fd_tready_o,
    input  beat_t       fd_tdata_i,
    input  logic        fd_tlast_i,
    input  flash_user_t fd_tuser_i,

    // Program descriptors
    input  logic       pdesc_valid_i,
    output logic       pdesc_ready_o,
    input  prog_desc_t pdesc_i,

    // Program completions
    output logic      pcpl_valid_o,
    input  logic      pcpl_ready_i,
    output prog_cpl_t pcpl_o,

    // AXI4 read master
    output logic [AxiIdW-1:0] arid_o,
    output logic [ AddrW-1:0] araddr_o,
    output logic [       7:0] arlen_o,
    output logic [       2:0] arsize_o,
    output logic [       1:0] arburst_o,
    output logic [       3:0] arcache_o,
    output logic [       2:0] arprot_o,
    output logic              arvalid_o,
    input  logic              arready_i,
    input  logic [AxiIdW-1:0] rid_i,
    input  logic [ BeatW-1:0] rdata_i,
    input  logic [       1:0] rresp_i,
    input  logic              rlast_i,
    input  logic              rvalid_i,
    output logic              rready_o,

    // Program requests
    output logic      preq_valid_o,
    input  logic      preq_ready_i,
    output prog_req_t preq_o,

    // Program data
    output logic  pd_tvalid_o,
    input  logic  pd_tready_i,
    output beat_t pd_tdata_o,
    output logic  pd_tlast_o,

    // Refresh requests
    output logic         refresh_valid_o,
    input  logic         refresh_ready_i,
    output refresh_req_t refresh_o,

    output logic irq_o
);

  // Build parameters
  localparam int unsigned LargestZ = 128;
  localparam int unsigned NumHardDec = 1;
  localparam int unsigned SoftLanes = 32;
  localparam int unsigned HostCtx = 64;
  localparam int unsigned MemberCtx = 4;
  localparam int unsigned NumSlots = 80;
  localparam int unsigned HealthSets = 256;
  localparam int unsigned NumDies = 32;

  // Largest codeword of the build
  localparam int unsigned MaxCodeBits = MaxCols * LargestZ;
  localparam int unsigned MaxCheckBits = MaxRows * LargestZ;
  localparam int unsigned MaxPlaneBeats = (MaxCodeBits + BeatW - 1) / BeatW;

  // Fields of every AXI burst
  localparam logic [2:0] AxiSize = 3'd5;
  localparam logic [1:0] AxiBurstIncr = 2'b01;
  localparam logic [3:0] AxiCache = 4'b0011;

  ks_ldpc #(
      .MAX_Z       (LargestZ),
      .NUM_HARD_DEC(NumHardDec),
      .SOFT_LANES  (SoftLanes),
      .HOST_CTX    (HostCtx),
      .MEMBER_CTX  (MemberCtx),
      .NUM_SLOTS   (NumSlots),
      .NUM_DIES    (NumDies),
      .HEALTH_SETS (HealthSets)
  ) u_ldpc (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .desc_valid_i(desc_valid_i),
      .desc_ready_o(desc_ready_o),
      .desc_i(desc_i),
      .cpl_valid_o(cpl_valid_o),
      .cpl_ready_i(cpl_ready_i),
      .cpl_o(cpl_o),
      .paddr_i(paddr_i),
      .psel_i(psel_i),
      .penable_i(penable_i),
      .pwrite_i(pwrite_i),
      .pwdata_i(pwdata_i),
      .pstrb_i(pstrb_i),
      .pprot_i(pprot_i),
      .pready_o(pready_o),
      .prdata_o(prdata_o),
      .pslverr_o(pslverr_o),
      .awid_o(awid_o),
      .awaddr_o(awaddr_o),
      .awlen_o(awlen_o),
      .awsize_o(awsize_o),
      .awburst_o(awburst_o),
      .awcache_o(awcache_o),
      .awprot_o(awprot_o),
      .awvalid_o(awvalid_o),
      .awready_i(awready_i),
      .wdata_o(wdata_o),
      .wstrb_o(wstrb_o),
      .wlast_o(wlast_o),
      .wvalid_o(wvalid_o),
      .wready_i(wready_i),
      .bid_i(bid_i),
      .bresp_i(bresp_i),
      .bvalid_i(bvalid_i),
      .bready_o(bready_o),
      .freq_valid_o(freq_valid_o),
      .freq_ready_i(freq_ready_i),
      .freq_o(freq_o),
      .fd_tvalid_i(fd_tvalid_i),
      .fd_tready_o(fd_tready_o),
      .fd_tdata_i(fd_tdata_i),
      .fd_tlast_i(fd_tlast_i),
      .fd_tuser_i(fd_tuser_i),
      .pdesc_valid_i(pdesc_valid_i),
      .pdesc_ready_o(pdesc_ready_o),
      .pdesc_i(pdesc_i),
      .pcpl_valid_o(pcpl_valid_o),
      .pcpl_ready_i(pcpl_ready_i),
      .pcpl_o(pcpl_o),
      .arid_o(arid_o),
      .araddr_o(araddr_o),
      .arlen_o(arlen_o),
      .arsize_o(arsize_o),
      .arburst_o(arburst_o),
      .arcache_o(arcache_o),
      .arprot_o(arprot_o),
      .arvalid_o(arvalid_o),
      .arready_i(arready_i),
      .rid_i(rid_i),
      .rdata_i(rdata_i),
      .rresp_i(rresp_i),
      .rlast_i(rlast_i),
      .rvalid_i(rvalid_i),
      .rready_o(rready_o),
      .preq_valid_o(preq_valid_o),
      .preq_ready_i(preq_ready_i),
      .preq_o(preq_o),
      .pd_tvalid_o(pd_tvalid_o),
      .pd_tready_i(pd_tready_i),
      .pd_tdata_o(pd_tdata_o),
      .pd_tlast_o(pd_tlast_o),
      .refresh_valid_o(refresh_valid_o),
      .refresh_ready_i(refresh_ready_i),
      .refresh_o(refresh_o),
      .irq_o(irq_o)
  );

  // Check the ports that no unit holds low in reset, from the edge that sees
  // rst_ni low until the top has left reset. ks_postdec checks its own outputs.
  `KS_ASSERT_CLK(quiet_in_reset_a,
                 !rst_ni |=> !(desc_ready_o || fd_tready_o || freq_valid_o || pready_o) [* 3],
                 clk_i, 1'b1)

  // Check the APB completer
  `KS_ASSERT(apb_error_with_ready_a, pslverr_o |-> pready_o)

  // Check the fixed AXI fields
  `KS_ASSERT(aw_burst_a, awvalid_o |-> awsize_o == AxiSize && awburst_o == AxiBurstIncr)
  `KS_ASSERT(aw_attributes_a, awvalid_o |-> awid_o == '0 && awcache_o == AxiCache && awprot_o == '0)

  // Check reads and completions against the build's largest codeword
  `KS_ASSERT(plane_beats_a,
             freq_valid_o |-> freq_o.plane_beats != '0 && 32'(freq_o.plane_beats) <= MaxPlaneBeats)
  `KS_ASSERT(cpl_corrected_a, cpl_valid_o |-> 32'(cpl_o.corrected) <= MaxCodeBits)
  `KS_ASSERT(cpl_weight_a, cpl_valid_o |-> 32'(cpl_o.syndrome_weight) <= MaxCheckBits)

endmodule
