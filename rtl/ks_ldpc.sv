// Kingsnake-LDPC top level

`include "ks_assert.svh"

module ks_ldpc
  import ks_pkg::*;
#(
    parameter int unsigned MAX_Z = 256,
    parameter int unsigned NUM_HARD_DEC = 3,
    parameter int unsigned SOFT_LANES = 128,
    parameter int unsigned HOST_CTX = 256,
    parameter int unsigned MEMBER_CTX = 8,
    parameter int unsigned NUM_SLOTS = 272,
    parameter int unsigned NUM_DIES = 128,
    parameter int unsigned HEALTH_SETS = 1024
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

  localparam int unsigned NumCtx = HOST_CTX + MEMBER_CTX;
  localparam int unsigned NumReaders = NUM_HARD_DEC + 1;
  localparam int unsigned SoftReader = NUM_HARD_DEC;
  localparam int unsigned NumPaySrc = NUM_HARD_DEC + 2;
  localparam int unsigned SoftSrc = NUM_HARD_DEC;
  localparam int unsigned StripeSrc = NUM_HARD_DEC + 1;
  localparam int unsigned NumMapPorts = NUM_HARD_DEC + 1;
  localparam int unsigned EncMapPort = NUM_HARD_DEC;
  localparam bit BuildFits = MAX_Z <= MaxZ && NUM_HARD_DEC >= 1 && HOST_CTX <= MaxHostCtx &&
      MEMBER_CTX <= MaxMemberCtx && NUM_SLOTS <= MaxSlots && NUM_DIES <= MaxDies;

  logic rst_n;

  // Synchronize reset release
  ks_rst_sync u_rst_sync (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .rst_no(rst_n)
  );

  // Settings and status
  cfg_t cfg;
  soft_cfg_t soft_cfg;
  rec_cfg_t rec_cfg;
  trk_cfg_t trk_cfg;
  logic trk_clear;
  logic trk_busy;
  status_t status;
  stat_evt_t stat_d;
  stat_evt_t stat_q;

  // LLR adaptation settings, window, set writes and payload credit
  adapt_cfg_t adapt_cfg;
  logic adapt_clear;
  adapt_status_t adapt_status;
  adapt_stat_t adapt_stat;
  logic adapt_req_valid;
  reg_req_t adapt_req;
  logic adapt_rsp_valid;
  reg_rsp_t adapt_rsp;
  logic adapt_wr_valid, adapt_wr_ready;
  llr_write_t adapt_wr;
  logic adapt_credit;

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

  // Program acquire and release
  logic eacq_valid, eacq_ready;
  profile_t eacq_profile;
  logic eacq_rsp_valid;
  enc_acquire_rsp_t eacq_rsp;
  logic erel_valid, erel_ready;
  profile_t erel_profile;

  // Column map fetch of each hard decoder, then the encoder
  logic [NumMapPorts-1:0] map_req_valid, map_req_ready;
  profile_t [NumMapPorts-1:0] map_req_profile;
  logic [NumMapPorts-1:0] map_valid, map_ready;
  colmap_beat_t [NumMapPorts-1:0] map_beat;
  logic inval_valid;
  profile_t inval_profile;

  // Circulant list and LLR fetch of the soft decoder
  logic list_req_valid, list_req_ready;
  profile_t list_req_profile;
  logic list_valid, list_ready;
  circ_beat_t list_beat;
  logic llr_req_valid, llr_req_ready;
  llr_key_t llr_req;
  logic llr_rsp_valid;
  llr_set_t llr_rsp;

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

  // Staging readers: the hard decoders, then the soft decoder
  logic [NumReaders-1:0] rd_req_valid, rd_req_ready;
  stg_read_t [NumReaders-1:0] rd_req;
  logic [NumReaders-1:0] rd_data_valid;
  beat_t [NumReaders-1:0] rd_data;
  logic [NumReaders-1:0] free_valid, free_ready;
  slot_t [NumReaders-1:0] free_slot;

  // Hard decoders
  logic [NUM_HARD_DEC-1:0] disp_valid, disp_ready;
  hard_disp_t [NUM_HARD_DEC-1:0] disp;
  logic [NUM_HARD_DEC-1:0] hres_valid, hres_ready;
  hard_result_t [NUM_HARD_DEC-1:0] hres;

  // Soft decoder
  logic sdisp_valid, sdisp_ready;
  soft_disp_t sdisp;
  logic sres_valid, sres_ready;
  soft_result_t sres;

  // Payload sources: the hard decoders, the soft decoder and stripe rebuild
  logic [NumPaySrc-1:0] pay_valid, pay_ready;
  payload_beat_t [NumPaySrc-1:0] pay;

  // Threshold tracker
  logic trk_lk_valid, trk_lk_ready;
  trk_lookup_t trk_lk;
  logic trk_ans_valid, trk_ans_ready;
  trk_answer_t trk_ans;
  logic trk_up_valid, trk_up_ready;
  trk_update_t trk_up;
  logic trk_hit, trk_miss;

  // Stripe rebuild
  logic rb_valid, rb_ready;
  job_t rb;
  logic stres_valid, stres_ready;
  stripe_result_t stres;
  logic mfin_valid, mfin_ready;
  finish_t mfin;
  logic mabort_valid, mabort_ready;
  ctx_t mabort_ctx;
  logic mreq_valid, mreq_ready;
  member_req_t mreq;
  logic mgnt_valid;
  member_gnt_t mgnt;
  logic mpay_valid, mpay_ready;
  payload_beat_t mpay;
  logic mcrc_valid, mcrc_ready;
  member_crc_t mcrc;
  logic rebuild;

  // Post-decode check and recovery
  logic verd_valid, verd_ready;
  verdict_t verd;
  logic fin_valid, fin_ready;
  finish_t fin;
  rec_stat_t rec_stat;

  // Error log sources
  logic [NumErrSources-1:0] err_valid;
  err_t [NumErrSources-1:0] err;

  // Media health monitor settings, erase notifications and lost requests
  health_cfg_t health_cfg;
  logic health_clear;
  health_status_t health_status;
  logic walk_busy;
  logic erase_valid, erase_ready;
  health_erase_t erase;
  logic erase_fire;
  logic trk_erase_ready;
  logic health_erase_ready;
  logic [HealthLostW-1:0] refresh_lost;

  // Health events: flash requests, completions and member finishes
  logic health_sense_valid, health_sense_ready;
  health_sense_t health_sense;
  logic health_hdec_valid, health_hdec_ready;
  health_decode_t health_hdec;
  logic health_mdec_valid, health_mdec_ready;
  health_decode_t health_mdec;

  // Event sources ahead of the monitor's credit
  logic rec_freq_valid, rec_freq_ready;
  logic pd_cpl_valid, pd_cpl_ready;
  die_t cpl_die;
  logic [RowAddrW-1:0] cpl_row;
  logic [PageTypeW-1:0] cpl_page_type;
  logic cpl_scored;
  logic rec_mfin_valid, rec_mfin_ready;
  logic mfin_health;
  logic mfin_scored;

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

  // Gather the statistics events of each cycle
  always_comb begin
    stat_d = '0;
    stat_d.cpl = cpl_valid_o && cpl_ready_i;
    stat_d.status = cpl_o.status;
    stat_d.step = cpl_o.step;
    stat_d.read = freq_valid_o && freq_ready_i;
    stat_d.soft_read = freq_valid_o && freq_ready_i && freq_o.strobes > StrobeW'(1);
    stat_d.hard_dec = rec_stat.hard_dec;
    stat_d.soft_dec = rec_stat.soft_dec;
    stat_d.iterations = rec_stat.iterations;
    stat_d.corrected = rec_stat.corrected;
    stat_d.rebuild = rebuild;
    stat_d.tracker_hit = trk_hit;
    stat_d.tracker_miss = trk_miss;
    stat_d.read_timeout = rec_stat.read_timeout;
    stat_d.prog_cpl = pcpl_valid_o && pcpl_ready_i;
    stat_d.prog_status = pcpl_o.status;
    stat_d.refresh = refresh_valid_o && refresh_ready_i;
    stat_d.refresh_reason = refresh_o.reason;
    stat_d.refresh_lost = refresh_lost;
    stat_d.erase = erase_fire;
    stat_d.adapt = adapt_stat;
  end

  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      stat_q <= '0;
    end else begin
      stat_q <= stat_d;
    end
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
      .clk_i            (clk_i),
      .rst_ni           (rst_n),
      .paddr_i          (paddr_i),
      .psel_i           (psel_i),
      .penable_i        (penable_i),
      .pwrite_i         (pwrite_i),
      .pwdata_i         (pwdata_i),
      .pstrb_i          (pstrb_i),
      .pprot_i          (pprot_i),
      .pready_o         (pready_o),
      .prdata_o         (prdata_o),
      .pslverr_o        (pslverr_o),
      .cfg_o            (cfg),
      .soft_cfg_o       (soft_cfg),
      .rec_cfg_o        (rec_cfg),
      .trk_cfg_o        (trk_cfg),
      .trk_clear_o      (trk_clear),
      .status_i         (status),
      .trk_busy_i       (trk_busy),
      .stat_i           (stat_q),
      .adapt_cfg_o      (adapt_cfg),
      .adapt_clear_o    (adapt_clear),
      .adapt_status_i   (adapt_status),
      .adapt_req_valid_o(adapt_req_valid),
      .adapt_req_o      (adapt_req),
      .adapt_rsp_valid_i(adapt_rsp_valid),
      .adapt_rsp_i      (adapt_rsp),
      .prof_req_valid_o (prof_req_valid),
      .prof_req_o       (prof_req),
      .prof_rsp_valid_i (prof_rsp_valid),
      .prof_rsp_i       (prof_rsp),
      .err_valid_i      (err_valid),
      .err_i            (err),
      .health_cfg_o     (health_cfg),
      .health_clear_o   (health_clear),
      .health_status_i  (health_status),
      .walk_busy_i      (walk_busy),
      .erase_valid_o    (erase_valid),
      .erase_ready_i    (erase_ready),
      .erase_o          (erase),
      .irq_o            (irq_o)
  );

  ks_profile #(
      .MAX_Z        (MAX_Z),
      .NUM_MAP_PORTS(NumMapPorts)
  ) u_profile (
      .clk_i              (clk_i),
      .rst_ni             (rst_n),
      .reg_req_valid_i    (prof_req_valid),
      .reg_req_i          (prof_req),
      .reg_rsp_valid_o    (prof_rsp_valid),
      .reg_rsp_o          (prof_rsp),
      .acq_valid_i        (acq_valid),
      .acq_ready_o        (acq_ready),
      .acq_profile_i      (acq_profile),
      .acq_rsp_valid_o    (acq_rsp_valid),
      .acq_rsp_o          (acq_rsp),
      .rel_valid_i        (prel_valid),
      .rel_ready_o        (prel_ready),
      .rel_profile_i      (prel_profile),
      .enc_acq_valid_i    (eacq_valid),
      .enc_acq_ready_o    (eacq_ready),
      .enc_acq_profile_i  (eacq_profile),
      .enc_acq_rsp_valid_o(eacq_rsp_valid),
      .enc_acq_rsp_o      (eacq_rsp),
      .enc_rel_valid_i    (erel_valid),
      .enc_rel_ready_o    (erel_ready),
      .enc_rel_profile_i  (erel_profile),
      .map_req_valid_i    (map_req_valid),
      .map_req_ready_o    (map_req_ready),
      .map_req_profile_i  (map_req_profile),
      .map_valid_o        (map_valid),
      .map_ready_i        (map_ready),
      .map_o              (map_beat),
      .list_req_valid_i   (list_req_valid),
      .list_req_ready_o   (list_req_ready),
      .list_req_profile_i (list_req_profile),
      .list_valid_o       (list_valid),
      .list_ready_i       (list_ready),
      .list_o             (list_beat),
      .llr_req_valid_i    (llr_req_valid),
      .llr_req_ready_o    (llr_req_ready),
      .llr_req_i          (llr_req),
      .llr_rsp_valid_o    (llr_rsp_valid),
      .llr_rsp_o          (llr_rsp),
      .llr_wr_valid_i     (adapt_wr_valid),
      .llr_wr_ready_o     (adapt_wr_ready),
      .llr_wr_i           (adapt_wr),
      .llr_wr_allow_i     (adapt_cfg.mask),
      .inval_valid_o      (inval_valid),
      .inval_profile_o    (inval_profile),
      .err_valid_o        (err_valid[2]),
      .err_o              (err[2])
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
      .mreq_valid_i   (mreq_valid),
      .mreq_ready_o   (mreq_ready),
      .mreq_i         (mreq),
      .mgnt_valid_o   (mgnt_valid),
      .mgnt_o         (mgnt),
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
      .NUM_READERS(NumReaders)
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
      .rec_cfg_i      (rec_cfg),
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
      .freq_valid_o   (rec_freq_valid),
      .freq_ready_i   (rec_freq_ready),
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
      .trk_lk_valid_o (trk_lk_valid),
      .trk_lk_ready_i (trk_lk_ready),
      .trk_lk_o       (trk_lk),
      .trk_ans_valid_i(trk_ans_valid),
      .trk_ans_ready_o(trk_ans_ready),
      .trk_ans_i      (trk_ans),
      .trk_up_valid_o (trk_up_valid),
      .trk_up_ready_i (trk_up_ready),
      .trk_up_o       (trk_up),
      .sdisp_valid_o  (sdisp_valid),
      .sdisp_ready_i  (sdisp_ready),
      .sdisp_o        (sdisp),
      .sres_valid_i   (sres_valid),
      .sres_ready_o   (sres_ready),
      .sres_i         (sres),
      .rb_valid_o     (rb_valid),
      .rb_ready_i     (rb_ready),
      .rb_o           (rb),
      .stres_valid_i  (stres_valid),
      .stres_ready_o  (stres_ready),
      .stres_i        (stres),
      .mfin_valid_o   (rec_mfin_valid),
      .mfin_ready_i   (rec_mfin_ready),
      .mfin_o         (mfin),
      .mfin_health_o  (mfin_health),
      .mabort_valid_i (mabort_valid),
      .mabort_ready_o (mabort_ready),
      .mabort_ctx_i   (mabort_ctx),
      .held_ctx_o     (held_ctx),
      .stat_o         (rec_stat),
      .err_valid_o    (err_valid[3]),
      .err_o          (err[3])
  );

  ks_tracker u_tracker (
      .clk_i        (clk_i),
      .rst_ni       (rst_n),
      .cfg_i        (trk_cfg),
      .clear_i      (trk_clear),
      .busy_o       (trk_busy),
      .lk_valid_i   (trk_lk_valid),
      .lk_ready_o   (trk_lk_ready),
      .lk_i         (trk_lk),
      .ans_valid_o  (trk_ans_valid),
      .ans_ready_i  (trk_ans_ready),
      .ans_o        (trk_ans),
      .up_valid_i   (trk_up_valid),
      .up_ready_o   (trk_up_ready),
      .up_i         (trk_up),
      .hit_o        (trk_hit),
      .miss_o       (trk_miss),
      .erase_valid_i(erase_fire),
      .erase_ready_o(trk_erase_ready),
      .erase_i      (erase),
      .walk_busy_o  (walk_busy)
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

  ks_soft_dec #(
      .LANES(SOFT_LANES),
      .MAX_Z(MAX_Z)
  ) u_soft_dec (
      .clk_i             (clk_i),
      .rst_ni            (rst_n),
      .cfg_i             (soft_cfg),
      .disp_valid_i      (sdisp_valid),
      .disp_ready_o      (sdisp_ready),
      .disp_i            (sdisp),
      .list_req_valid_o  (list_req_valid),
      .list_req_ready_i  (list_req_ready),
      .list_req_profile_o(list_req_profile),
      .list_valid_i      (list_valid),
      .list_ready_o      (list_ready),
      .list_i            (list_beat),
      .inval_valid_i     (inval_valid),
      .inval_profile_i   (inval_profile),
      .llr_req_valid_o   (llr_req_valid),
      .llr_req_ready_i   (llr_req_ready),
      .llr_req_o         (llr_req),
      .llr_rsp_valid_i   (llr_rsp_valid),
      .llr_rsp_i         (llr_rsp),
      .rd_req_valid_o    (rd_req_valid[SoftReader]),
      .rd_req_ready_i    (rd_req_ready[SoftReader]),
      .rd_req_o          (rd_req[SoftReader]),
      .rd_data_valid_i   (rd_data_valid[SoftReader]),
      .rd_data_i         (rd_data[SoftReader]),
      .free_valid_o      (free_valid[SoftReader]),
      .free_ready_i      (free_ready[SoftReader]),
      .free_slot_o       (free_slot[SoftReader]),
      .res_valid_o       (sres_valid),
      .res_ready_i       (sres_ready),
      .res_o             (sres),
      .pay_valid_o       (pay_valid[SoftSrc]),
      .pay_ready_i       (pay_ready[SoftSrc]),
      .pay_o             (pay[SoftSrc]),
      .pay_credit_i      (adapt_credit)
  );

  // LLR adaptation unit: until it is built the block answers as a unit that
  // stays disabled, never asked for a bin read
  assign adapt_status = '0;
  assign adapt_stat = '0;
  assign adapt_rsp_valid = 1'b0;
  assign adapt_rsp = '0;
  assign adapt_wr_valid = 1'b0;
  assign adapt_wr = '0;
  assign adapt_credit = 1'b1;

  logic unused_adapt;
  assign unused_adapt = ^{adapt_cfg, adapt_clear, adapt_req_valid, adapt_req, adapt_wr_ready};

  ks_stripe #(
      .HOST_CTX  (HOST_CTX),
      .MEMBER_CTX(MEMBER_CTX),
      .NUM_DIES  (NUM_DIES),
      .MAX_Z     (MAX_Z)
  ) u_stripe (
      .clk_i         (clk_i),
      .rst_ni        (rst_n),
      .rb_valid_i    (rb_valid),
      .rb_ready_o    (rb_ready),
      .rb_i          (rb),
      .mreq_valid_o  (mreq_valid),
      .mreq_ready_i  (mreq_ready),
      .mreq_o        (mreq),
      .mgnt_valid_i  (mgnt_valid),
      .mgnt_i        (mgnt),
      .mfin_valid_i  (mfin_valid),
      .mfin_ready_o  (mfin_ready),
      .mfin_i        (mfin),
      .mabort_valid_o(mabort_valid),
      .mabort_ready_i(mabort_ready),
      .mabort_ctx_o  (mabort_ctx),
      .mpay_valid_i  (mpay_valid),
      .mpay_ready_o  (mpay_ready),
      .mpay_i        (mpay),
      .mcrc_valid_i  (mcrc_valid),
      .mcrc_ready_o  (mcrc_ready),
      .mcrc_i        (mcrc),
      .stres_valid_o (stres_valid),
      .stres_ready_i (stres_ready),
      .stres_o       (stres),
      .pay_valid_o   (pay_valid[StripeSrc]),
      .pay_ready_i   (pay_ready[StripeSrc]),
      .pay_o         (pay[StripeSrc]),
      .rebuild_o     (rebuild),
      .err_valid_o   (err_valid[5]),
      .err_o         (err[5])
  );

  ks_postdec #(
      .NUM_SRC (NumPaySrc),
      .HOST_CTX(HOST_CTX)
  ) u_postdec (
      .clk_i          (clk_i),
      .rst_ni         (rst_n),
      .pay_valid_i    (pay_valid),
      .pay_ready_o    (pay_ready),
      .pay_i          (pay),
      .info_req_o     (info_req),
      .info_ctx_o     (info_ctx),
      .info_i         (info),
      .verd_valid_o   (verd_valid),
      .verd_ready_i   (verd_ready),
      .verd_o         (verd),
      .fin_valid_i    (fin_valid),
      .fin_ready_o    (fin_ready),
      .fin_i          (fin),
      .rej_valid_i    (rej_valid),
      .rej_ready_o    (rej_ready),
      .rej_i          (rej),
      .mpay_valid_o   (mpay_valid),
      .mpay_ready_i   (mpay_ready),
      .mpay_o         (mpay),
      .mcrc_valid_o   (mcrc_valid),
      .mcrc_ready_i   (mcrc_ready),
      .mcrc_o         (mcrc),
      .cpl_valid_o    (pd_cpl_valid),
      .cpl_ready_i    (pd_cpl_ready),
      .cpl_o          (cpl_o),
      .cpl_die_o      (cpl_die),
      .cpl_row_o      (cpl_row),
      .cpl_page_type_o(cpl_page_type),
      .awid_o         (awid_o),
      .awaddr_o       (awaddr_o),
      .awlen_o        (awlen_o),
      .awsize_o       (awsize_o),
      .awburst_o      (awburst_o),
      .awcache_o      (awcache_o),
      .awprot_o       (awprot_o),
      .awvalid_o      (awvalid_o),
      .awready_i      (awready_i),
      .wdata_o        (wdata_o),
      .wstrb_o        (wstrb_o),
      .wlast_o        (wlast_o),
      .wvalid_o       (wvalid_o),
      .wready_i       (wready_i),
      .bid_i          (bid_i),
      .bresp_i        (bresp_i),
      .bvalid_i       (bvalid_i),
      .bready_o       (bready_o),
      .err_valid_o    (err_valid[4]),
      .err_o          (err[4])
  );

  ks_enc #(
      .MAX_Z   (MAX_Z),
      .NUM_DIES(NUM_DIES)
  ) u_enc (
      .clk_i            (clk_i),
      .rst_ni           (rst_n),
      .enable_i         (cfg.enable),
      .pdesc_valid_i    (pdesc_valid_i),
      .pdesc_ready_o    (pdesc_ready_o),
      .pdesc_i          (pdesc_i),
      .pcpl_valid_o     (pcpl_valid_o),
      .pcpl_ready_i     (pcpl_ready_i),
      .pcpl_o           (pcpl_o),
      .arid_o           (arid_o),
      .araddr_o         (araddr_o),
      .arlen_o          (arlen_o),
      .arsize_o         (arsize_o),
      .arburst_o        (arburst_o),
      .arcache_o        (arcache_o),
      .arprot_o         (arprot_o),
      .arvalid_o        (arvalid_o),
      .arready_i        (arready_i),
      .rid_i            (rid_i),
      .rdata_i          (rdata_i),
      .rresp_i          (rresp_i),
      .rlast_i          (rlast_i),
      .rvalid_i         (rvalid_i),
      .rready_o         (rready_o),
      .preq_valid_o     (preq_valid_o),
      .preq_ready_i     (preq_ready_i),
      .preq_o           (preq_o),
      .pd_tvalid_o      (pd_tvalid_o),
      .pd_tready_i      (pd_tready_i),
      .pd_tdata_o       (pd_tdata_o),
      .pd_tlast_o       (pd_tlast_o),
      .acq_valid_o      (eacq_valid),
      .acq_ready_i      (eacq_ready),
      .acq_profile_o    (eacq_profile),
      .acq_rsp_valid_i  (eacq_rsp_valid),
      .acq_rsp_i        (eacq_rsp),
      .rel_valid_o      (erel_valid),
      .rel_ready_i      (erel_ready),
      .rel_profile_o    (erel_profile),
      .map_req_valid_o  (map_req_valid[EncMapPort]),
      .map_req_ready_i  (map_req_ready[EncMapPort]),
      .map_req_profile_o(map_req_profile[EncMapPort]),
      .map_valid_i      (map_valid[EncMapPort]),
      .map_ready_o      (map_ready[EncMapPort]),
      .map_i            (map_beat[EncMapPort]),
      .inval_valid_i    (inval_valid),
      .inval_profile_i  (inval_profile),
      .err_valid_o      (err_valid[6]),
      .err_o            (err[6])
  );

  // Offer each event source's transfer only while the monitor's FIFO has room.
  // Its ready is a flop that falls only after a push of that source, so a
  // valid gated by it never drops without a handshake.
  assign freq_valid_o = rec_freq_valid && health_sense_ready;
  assign rec_freq_ready = freq_ready_i && health_sense_ready;
  assign health_sense_valid = freq_valid_o && freq_ready_i;
  assign health_sense = '{
          die: freq_o.die,
          row: freq_o.row,
          page_type: freq_o.page_type,
          strobes: freq_o.strobes
      };

  // Score completions that carry a decode outcome of their own
  assign cpl_scored = pd_cpl_valid &&
      cpl_o.status inside {StatusOk, StatusUncorrectable, StatusWriteError};
  assign cpl_valid_o = pd_cpl_valid && (!cpl_scored || health_hdec_ready);
  assign pd_cpl_ready = cpl_ready_i && (!cpl_scored || health_hdec_ready);
  assign health_hdec_valid = cpl_valid_o && cpl_ready_i && cpl_scored;
  assign health_hdec = '{
          die: cpl_die,
          row: cpl_row,
          page_type: cpl_page_type,
          status: cpl_o.status,
          step: cpl_o.step,
          iterations: cpl_o.iterations,
          corrected: cpl_o.corrected,
          offsets: cpl_o.offsets
      };

  // Score member finishes that recovery marked as decoded and not stopped
  assign mfin_scored = rec_mfin_valid && mfin_health;
  assign mfin_valid = rec_mfin_valid && (!mfin_scored || health_mdec_ready);
  assign rec_mfin_ready = mfin_ready && (!mfin_scored || health_mdec_ready);
  assign health_mdec_valid = mfin_valid && mfin_ready && mfin_scored;
  assign health_mdec = '{
          die: mfin.die,
          row: mfin.row,
          page_type: mfin.page_type,
          status: mfin.status,
          step: mfin.step,
          iterations: mfin.iterations,
          corrected: mfin.corrected,
          offsets: mfin.offsets
      };

  // Fork each erase notification to the tracker and the monitor at once
  assign erase_ready = trk_erase_ready && health_erase_ready;
  assign erase_fire = erase_valid && erase_ready;

  ks_health #(
      .SETS(HEALTH_SETS)
  ) u_health (
      .clk_i          (clk_i),
      .rst_ni         (rst_n),
      .cfg_i          (health_cfg),
      .clear_i        (health_clear),
      .wl_bits_i      (trk_cfg.wl_bits),
      .status_o       (health_status),
      .sense_valid_i  (health_sense_valid),
      .sense_ready_o  (health_sense_ready),
      .sense_i        (health_sense),
      .hdec_valid_i   (health_hdec_valid),
      .hdec_ready_o   (health_hdec_ready),
      .hdec_i         (health_hdec),
      .mdec_valid_i   (health_mdec_valid),
      .mdec_ready_o   (health_mdec_ready),
      .mdec_i         (health_mdec),
      .erase_valid_i  (erase_fire),
      .erase_ready_o  (health_erase_ready),
      .erase_i        (erase),
      .refresh_valid_o(refresh_valid_o),
      .refresh_ready_i(refresh_ready_i),
      .refresh_o      (refresh_o),
      .lost_o         (refresh_lost)
  );

  `KS_ASSERT_INIT(g_build_check, BuildFits)

  // Check the program ports in reset, from the edge that sees rst_ni low
  `KS_ASSERT_CLK(
      prog_quiet_in_reset_a,
      !rst_ni |=> !(pdesc_ready_o || pcpl_valid_o || arvalid_o || rready_o || preq_valid_o || pd_tvalid_o) [* 3],
      clk_i, 1'b1)

  // Check the refresh port and the gated event sources in reset
  `KS_ASSERT_CLK(health_quiet_in_reset_a,
                 !rst_ni |=> !(refresh_valid_o || freq_valid_o || cpl_valid_o || mfin_valid) [* 3],
                 clk_i, 1'b1)

  // Check that the credit gate never withdraws an offered transfer
  `KS_ASSERT_CLK(freq_hold_a, freq_valid_o && !freq_ready_i |=> freq_valid_o && $stable(freq_o),
                 clk_i, rst_n)
  `KS_ASSERT_CLK(cpl_hold_a, cpl_valid_o && !cpl_ready_i |=> cpl_valid_o && $stable(cpl_o), clk_i,
                 rst_n)
  `KS_ASSERT_CLK(mfin_hold_a, mfin_valid && !mfin_ready |=> mfin_valid && $stable(mfin), clk_i,
                 rst_n)
  `KS_ASSERT_CLK(refresh_hold_a, refresh_valid_o && !refresh_ready_i |=> refresh_valid_o && $stable
                                 (refresh_o), clk_i, rst_n)

  // Check one push per scored handshake, and erases only when both sinks have room
  `KS_ASSERT_CLK(sense_per_read_a, health_sense_valid == (freq_valid_o && freq_ready_i), clk_i,
                 rst_n)
  `KS_ASSERT_CLK(
      hdec_status_a,
      health_hdec_valid |-> health_hdec.status inside {StatusOk, StatusUncorrectable, StatusWriteError},
      clk_i, rst_n)
  `KS_ASSERT_CLK(mdec_status_a,
                 health_mdec_valid |-> health_mdec.status inside {StatusOk, StatusUncorrectable},
                 clk_i, rst_n)
  `KS_ASSERT_CLK(erase_fork_a, erase_fire |-> trk_erase_ready && health_erase_ready, clk_i, rst_n)

  // Check the AXI read bursts
  `KS_ASSERT_CLK(
      ar_fields_a,
      arvalid_o |-> arid_o == '0 && arsize_o == AxiBeatSize && arburst_o == AxiIncr && arcache_o == AxiCacheAttr && arprot_o == '0 && 32'(arlen_o) < AxiBurstMax,
      clk_i, rst_n)
  `KS_ASSERT_CLK(
      ar_page_a,
      arvalid_o |-> 32'(araddr_o[11:0]) + 32'(arlen_o) * BeatBytes < 4096 && araddr_o[4:0] == '0,
      clk_i, rst_n)

  // Check program requests against the build's largest codeword
  `KS_ASSERT_CLK(
      prog_plane_beats_a,
      preq_valid_o |-> preq_o.plane_beats != '0 && 32'(preq_o.plane_beats) <= (MaxCols * MAX_Z + BeatW - 1) / BeatW,
      clk_i, rst_n)
  `KS_ASSERT_CLK(prog_die_a, preq_valid_o |-> 32'(preq_o.die) < NUM_DIES, clk_i, rst_n)

  // Check the statistics events
  `KS_ASSERT_CLK(soft_read_strobes_a, stat_d.soft_read |-> freq_o.strobes inside {3'd3, 3'd7},
                 clk_i, rst_n)
  `KS_ASSERT_CLK(tracker_pulse_a, !(trk_hit && trk_miss), clk_i, rst_n)
  `KS_ASSERT_CLK(one_decode_stat_a, !(rec_stat.hard_dec && rec_stat.soft_dec), clk_i, rst_n)

endmodule
