// Kingsnake-LDPC top level

module ks_ldpc
  import ks_pkg::*;
#(
    parameter int unsigned MAX_Z = 256,
    parameter int unsigned NUM_HARD_DEC = 3,
    parameter int unsigned SOFT_LANES = 128,
    parameter int unsigned HOST_CTX = 256,
    parameter int unsigned MEMBER_CTX = 8,
    parameter int unsigned NUM_SLOTS = 272,
    parameter int unsigned NUM_DIES = 128
) (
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

    output logic irq_o
);

  localparam int unsigned NumCtx = HOST_CTX + MEMBER_CTX;

  logic rst_n;

  // Synchronize reset release
  ks_rst_sync u_rst_sync (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .rst_no(rst_n)
  );

  cfg_t cfg;
  status_t status;

  // Register window of the profile unit
  logic prof_req_valid;
  reg_req_t prof_req;
  logic prof_rsp_valid;
  reg_rsp_t prof_rsp;

  // Profile acquire and release
  logic acq_valid, acq_ready;
  profile_t acq_profile;
  logic acq_rsp_valid;
  acquire_rsp_t acq_rsp;
  logic prel_valid, prel_ready;
  profile_t prel_profile;

  // Column map fetch of each hard decoder
  logic [NUM_HARD_DEC-1:0] map_req_valid, map_req_ready;
  profile_t [NUM_HARD_DEC-1:0] map_req_profile;
  logic [NUM_HARD_DEC-1:0] map_valid, map_ready;
  colmap_beat_t [NUM_HARD_DEC-1:0] map_beat;
  logic inval_valid;
  profile_t inval_profile;

  // Intake to recovery, post-decode check
  logic job_valid, job_ready;
  job_t job;
  logic rej_valid, rej_ready;
  desc_reject_t rej;
  logic crel_valid, crel_ready;
  ctx_release_t crel;
  logic info_req;
  ctx_t info_ctx;
  ctx_info_t info;

  // Recovery and staging
  logic sreq_valid, sreq_ready;
  slot_req_t sreq;
  logic srel_valid, srel_ready;
  ctx_t srel_ctx;
  logic sevt_valid, sevt_ready;
  stg_event_t sevt;

  // Hard decoders
  logic [NUM_HARD_DEC-1:0] disp_valid, disp_ready;
  hard_disp_t [NUM_HARD_DEC-1:0] disp;
  logic [NUM_HARD_DEC-1:0] hres_valid, hres_ready;
  hard_result_t [NUM_HARD_DEC-1:0] hres;
  logic [NUM_HARD_DEC-1:0] rd_req_valid, rd_req_ready;
  stg_read_t [NUM_HARD_DEC-1:0] rd_req;
  logic [NUM_HARD_DEC-1:0] rd_data_valid;
  beat_t [NUM_HARD_DEC-1:0] rd_data;
  logic [NUM_HARD_DEC-1:0] free_valid, free_ready;
  slot_t [NUM_HARD_DEC-1:0] free_slot;
  logic [NUM_HARD_DEC-1:0] pay_valid, pay_ready;
  payload_beat_t [NUM_HARD_DEC-1:0] pay;

  // Post-decode check and recovery
  logic verd_valid, verd_ready;
  verdict_t verd;
  logic fin_valid, fin_ready;
  finish_t fin;

  // Error log sources
  logic [NumErrSources-1:0] err_valid;
  err_t [NumErrSources-1:0] err;

  // Status
  logic [CtxW:0] host_ctx_used;
  logic [CtxW:0] held_ctx;
  logic [SlotW:0] free_slots;

  assign status = '{
          host_ctx_used: host_ctx_used,
          held_ctx: held_ctx,
          free_slots: free_slots,
          intake_ready: desc_ready_o
      };

  ks_regs #(
      .MAX_Z       (MAX_Z),
      .NUM_HARD_DEC(NUM_HARD_DEC),
      .SOFT_LANES  (SOFT_LANES),
      .HOST_CTX    (HOST_CTX),
      .MEMBER_CTX  (MEMBER_CTX),
      .NUM_SLOTS   (NUM_SLOTS),
      .NUM_DIES    (NUM_DIES)
  ) u_regs (
      .clk_i           (clk_i),
      .rst_ni          (rst_n),
      .paddr_i         (paddr_i),
      .psel_i          (psel_i),
      .penable_i       (penable_i),
      .pwrite_i        (pwrite_i),
      .pwdata_i        (pwdata_i),
      .pstrb_i         (pstrb_i),
      .pprot_i         (pprot_i),
      .pready_o        (pready_o),
      .prdata_o        (prdata_o),
      .pslverr_o       (pslverr_o),
      .cfg_o           (cfg),
      .status_i        (status),
      .prof_req_valid_o(prof_req_valid),
      .prof_req_o      (prof_req),
      .prof_rsp_valid_i(prof_rsp_valid),
      .prof_rsp_i      (prof_rsp),
      .err_valid_i     (err_valid),
      .err_i           (err),
      .irq_o           (irq_o)
  );

  ks_profile #(
      .MAX_Z        (MAX_Z),
      .NUM_MAP_PORTS(NUM_HARD_DEC)
  ) u_profile (
      .clk_i            (clk_i),
      .rst_ni           (rst_n),
      .reg_req_valid_i  (prof_req_valid),
      .reg_req_i        (prof_req),
      .reg_rsp_valid_o  (prof_rsp_valid),
      .reg_rsp_o        (prof_rsp),
      .acq_valid_i      (acq_valid),
      .acq_ready_o      (acq_ready),
      .acq_profile_i    (acq_profile),
      .acq_rsp_valid_o  (acq_rsp_valid),
      .acq_rsp_o        (acq_rsp),
      .rel_valid_i      (prel_valid),
      .rel_ready_o      (prel_ready),
      .rel_profile_i    (prel_profile),
      .map_req_valid_i  (map_req_valid),
      .map_req_ready_o  (map_req_ready),
      .map_req_profile_i(map_req_profile),
      .map_valid_o      (map_valid),
      .map_ready_i      (map_ready),
      .map_o            (map_beat),
      .inval_valid_o    (inval_valid),
      .inval_profile_o  (inval_profile),
      .err_valid_o      (err_valid[2]),
      .err_o            (err[2])
  );

  ks_intake #(
      .HOST_CTX  (HOST_CTX),
      .MEMBER_CTX(MEMBER_CTX),
      .NUM_DIES  (NUM_DIES)
  ) u_intake (
      .clk_i          (clk_i),
      .rst_ni         (rst_n),
      .enable_i       (cfg.enable),
      .desc_valid_i   (desc_valid_i),
      .desc_ready_o   (desc_ready_o),
      .desc_i         (desc_i),
      .acq_valid_o    (acq_valid),
      .acq_ready_i    (acq_ready),
      .acq_profile_o  (acq_profile),
      .acq_rsp_valid_i(acq_rsp_valid),
      .acq_rsp_i      (acq_rsp),
      .prel_valid_o   (prel_valid),
      .prel_ready_i   (prel_ready),
      .prel_profile_o (prel_profile),
      .job_valid_o    (job_valid),
      .job_ready_i    (job_ready),
      .job_o          (job),
      .rej_valid_o    (rej_valid),
      .rej_ready_i    (rej_ready),
      .rej_o          (rej),
      .crel_valid_i   (crel_valid),
      .crel_ready_o   (crel_ready),
      .crel_i         (crel),
      // Member contexts are taken only by stripe rebuild, which is not built
      /* verilator lint_off PINCONNECTEMPTY */
      .member_req_i   (1'b0),
      .member_gnt_o   (),
      .member_ctx_o   (),
      /* verilator lint_on PINCONNECTEMPTY */
      .info_req_i     (info_req),
      .info_ctx_i     (info_ctx),
      .info_o         (info),
      .host_ctx_used_o(host_ctx_used),
      .err_valid_o    (err_valid[0]),
      .err_o          (err[0])
  );

  ks_staging #(
      .NUM_SLOTS  (NUM_SLOTS),
      .NUM_CTX    (NumCtx),
      .NUM_READERS(NUM_HARD_DEC)
  ) u_staging (
      .clk_i             (clk_i),
      .rst_ni            (rst_n),
      .recovery_reserve_i(cfg.recovery_reserve),
      .member_reserve_i  (cfg.member_reserve),
      .fd_valid_i        (fd_tvalid_i),
      .fd_ready_o        (fd_tready_o),
      .fd_data_i         (fd_tdata_i),
      .fd_last_i         (fd_tlast_i),
      .fd_user_i         (fd_tuser_i),
      .sreq_valid_i      (sreq_valid),
      .sreq_ready_o      (sreq_ready),
      .sreq_i            (sreq),
      .srel_valid_i      (srel_valid),
      .srel_ready_o      (srel_ready),
      .srel_ctx_i        (srel_ctx),
      .evt_valid_o       (sevt_valid),
      .evt_ready_i       (sevt_ready),
      .evt_o             (sevt),
      .rd_req_valid_i    (rd_req_valid),
      .rd_req_ready_o    (rd_req_ready),
      .rd_req_i          (rd_req),
      .rd_data_valid_o   (rd_data_valid),
      .rd_data_o         (rd_data),
      .free_valid_i      (free_valid),
      .free_ready_o      (free_ready),
      .free_slot_i       (free_slot),
      .free_slots_o      (free_slots),
      .err_valid_o       (err_valid[1]),
      .err_o             (err[1])
  );

  ks_recovery #(
      .NUM_CTX     (NumCtx),
      .HOST_CTX    (HOST_CTX),
      .NUM_DIES    (NUM_DIES),
      .NUM_HARD_DEC(NUM_HARD_DEC)
  ) u_recovery (
      .clk_i          (clk_i),
      .rst_ni         (rst_n),
      .erased_thresh_i(cfg.erased_thresh),
      .read_timeout_i (cfg.read_timeout),
      .job_valid_i    (job_valid),
      .job_ready_o    (job_ready),
      .job_i          (job),
      .sreq_valid_o   (sreq_valid),
      .sreq_ready_i   (sreq_ready),
      .sreq_o         (sreq),
      .srel_valid_o   (srel_valid),
      .srel_ready_i   (srel_ready),
      .srel_ctx_o     (srel_ctx),
      .sevt_valid_i   (sevt_valid),
      .sevt_ready_o   (sevt_ready),
      .sevt_i         (sevt),
      .freq_valid_o   (freq_valid_o),
      .freq_ready_i   (freq_ready_i),
      .freq_o         (freq_o),
      .disp_valid_o   (disp_valid),
      .disp_ready_i   (disp_ready),
      .disp_o         (disp),
      .hres_valid_i   (hres_valid),
      .hres_ready_o   (hres_ready),
      .hres_i         (hres),
      .verd_valid_i   (verd_valid),
      .verd_ready_o   (verd_ready),
      .verd_i         (verd),
      .fin_valid_o    (fin_valid),
      .fin_ready_i    (fin_ready),
      .fin_o          (fin),
      .crel_valid_o   (crel_valid),
      .crel_ready_i   (crel_ready),
      .crel_o         (crel),
      .held_ctx_o     (held_ctx),
      .err_valid_o    (err_valid[3]),
      .err_o          (err[3])
  );

  // Hard decoders
  for (genvar d = 0; d < NUM_HARD_DEC; d++) begin : g_hard_dec
    ks_hard_dec #(
        .LANES(MAX_Z)
    ) u_hard_dec (
        .clk_i            (clk_i),
        .rst_ni           (rst_n),
        .max_iter_i       (cfg.hard_max_iter),
        .thresh_i         (cfg.hard_thresh),
        .disp_valid_i     (disp_valid[d]),
        .disp_ready_o     (disp_ready[d]),
        .disp_i           (disp[d]),
        .map_req_valid_o  (map_req_valid[d]),
        .map_req_ready_i  (map_req_ready[d]),
        .map_req_profile_o(map_req_profile[d]),
        .inval_valid_i    (inval_valid),
        .inval_profile_i  (inval_profile),
        .map_valid_i      (map_valid[d]),
        .map_ready_o      (map_ready[d]),
        .map_i            (map_beat[d]),
        .rd_req_valid_o   (rd_req_valid[d]),
        .rd_req_ready_i   (rd_req_ready[d]),
        .rd_req_o         (rd_req[d]),
        .rd_data_valid_i  (rd_data_valid[d]),
        .rd_data_i        (rd_data[d]),
        .free_valid_o     (free_valid[d]),
        .free_ready_i     (free_ready[d]),
        .free_slot_o      (free_slot[d]),
        .res_valid_o      (hres_valid[d]),
        .res_ready_i      (hres_ready[d]),
        .res_o            (hres[d]),
        .pay_valid_o      (pay_valid[d]),
        .pay_ready_i      (pay_ready[d]),
        .pay_o            (pay[d])
    );
  end

  ks_postdec #(
      .NUM_SRC(NUM_HARD_DEC)
  ) u_postdec (
      .clk_i       (clk_i),
      .rst_ni      (rst_n),
      .pay_valid_i (pay_valid),
      .pay_ready_o (pay_ready),
      .pay_i       (pay),
      .info_req_o  (info_req),
      .info_ctx_o  (info_ctx),
      .info_i      (info),
      .verd_valid_o(verd_valid),
      .verd_ready_i(verd_ready),
      .verd_o      (verd),
      .fin_valid_i (fin_valid),
      .fin_ready_o (fin_ready),
      .fin_i       (fin),
      .rej_valid_i (rej_valid),
      .rej_ready_o (rej_ready),
      .rej_i       (rej),
      .cpl_valid_o (cpl_valid_o),
      .cpl_ready_i (cpl_ready_i),
      .cpl_o       (cpl_o),
      .awid_o      (awid_o),
      .awaddr_o    (awaddr_o),
      .awlen_o     (awlen_o),
      .awsize_o    (awsize_o),
      .awburst_o   (awburst_o),
      .awcache_o   (awcache_o),
      .awprot_o    (awprot_o),
      .awvalid_o   (awvalid_o),
      .awready_i   (awready_i),
      .wdata_o     (wdata_o),
      .wstrb_o     (wstrb_o),
      .wlast_o     (wlast_o),
      .wvalid_o    (wvalid_o),
      .wready_i    (wready_i),
      .bid_i       (bid_i),
      .bresp_i     (bresp_i),
      .bvalid_i    (bvalid_i),
      .bready_o    (bready_o),
      .err_valid_o (err_valid[4]),
      .err_o       (err[4])
  );

endmodule
