// Register file and error log

`include "ks_assert.svh"

module ks_regs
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

    output cfg_t      cfg_o,
    output soft_cfg_t soft_cfg_o,
    output rec_cfg_t  rec_cfg_o,
    output trk_cfg_t  trk_cfg_o,
    output logic      trk_clear_o,
    input  status_t   status_i,
    input  logic      trk_busy_i,
    input  stat_evt_t stat_i,

    // Media health monitor and the tracker's erase queue
    output health_cfg_t    health_cfg_o,
    output logic           health_clear_o,
    input  health_status_t health_status_i,
    input  logic           walk_busy_i,
    output logic           erase_valid_o,
    input  logic           erase_ready_i,
    output health_erase_t  erase_o,

    // LLR adaptation settings, status and bin read window
    output adapt_cfg_t    adapt_cfg_o,
    output logic          adapt_clear_o,
    input  adapt_status_t adapt_status_i,
    output logic          adapt_req_valid_o,
    output reg_req_t      adapt_req_o,
    input  logic          adapt_rsp_valid_i,
    input  reg_rsp_t      adapt_rsp_i,

    // Profile window and LLR registers
    output logic     prof_req_valid_o,
    output reg_req_t prof_req_o,
    input  logic     prof_rsp_valid_i,
    input  reg_rsp_t prof_rsp_i,

    input logic [NumErrSources-1:0] err_valid_i,
    input err_t [NumErrSources-1:0] err_i,

    output logic irq_o
);

  // Largest sum of the two slot reserves
  localparam int unsigned ReserveLimit = NUM_SLOTS - MaxReadSlots;

  // Identification and capabilities
  localparam logic [31:0] IdValue = 32'h4B53_4C44;
  localparam logic [31:0] VersionValue = 32'h0001_0003;
  localparam logic [31:0] Cap0Value = (32'(SOFT_LANES) << 16) | (32'(NUM_HARD_DEC) << 12) |
      32'(MAX_Z);
  localparam logic [31:0] Cap1Value = (32'(NUM_SLOTS) << 16) | (32'(MEMBER_CTX / 4) << 12) |
      32'(HOST_CTX);
  localparam int unsigned ProgramBit = 24;
  localparam int unsigned HealthBit = 25;
  localparam int unsigned AdaptBit = 26;
  localparam logic [31:0] Cap2Value = (32'(1) << AdaptBit) | (32'(1) << HealthBit) |
      (32'(1) << ProgramBit) |
      (32'(NumProfiles) << 16) | 32'(NUM_DIES);

  // Settings at reset
  localparam logic ControlReset = 1'b1;
  localparam logic [IterW-1:0] HardCtrlReset = 8'h10;
  localparam logic [31:0] HardThresh0Reset = 32'h8765_4322;
  localparam logic [15:0] HardThresh1Reset = 16'hCBA9;
  localparam logic [ZeroCountW-1:0] ErasedThreshReset = 16'h0100;
  localparam logic [23:0] ReadTimeoutReset = 24'h0003E8;
  localparam logic [SlotW-1:0] RecoveryReserveReset = 9'd8;
  localparam logic [SlotW-1:0] MemberReserveReset = 9'd8;
  localparam soft_cfg_t SoftCfgReset = '{max_iter: 8'd20, norm: 5'd11};
  localparam logic [ReadsW-1:0] ReadBudgetReset = 4'd12;
  localparam logic [ReadsW-1:0] RetryCountReset = 4'd8;
  localparam logic [ReadsW-1:0] ValleyMaxReset = 4'd8;
  localparam logic [OffsetW-1:0] ValleyStepReset = 8'd2;
  localparam score_sel_e ScoreSelReset = ScoreBalance;
  localparam offset_t OffsetMinReset = -8'sd64;
  localparam offset_t OffsetMaxReset = 8'sd63;
  localparam logic [PerDieW-1:0] PerDieReset = 4'd4;
  localparam logic [StrobeW-1:0] SoftStrobesReset = 3'd7;
  localparam logic [SpacingW-1:0] SoftSpacingReset = 4'd2;
  localparam trk_cfg_t TrkCfgReset = '{enable: 1'b1, wl_bits: 5'd10, group_shift: 5'd3};
  localparam health_cfg_t HealthCfgReset = '{
      enable: 1'b0,
      rd_thresh: 20'd100_000,
      ret_thresh: 16'd512,
      step_weight: 64'hFFC0_8060_3020_1000,
      corr_weight: 8'h10,
      iter_weight: 8'h08,
      neg_weight: 8'h04,
      unc_weight: 8'hFF
  };

  localparam adapt_cfg_t AdaptCfgReset = '{
      enable: 1'b0,
      decay_clear: 1'b0,
      mask: '0,
      group: '0,
      window: 5'd16,
      min_count: 20'd256,
      gain: 8'h20
  };

  // Limits of written values
  localparam int unsigned NormMax = 16;
  localparam int unsigned ValleyStepMax = 127;
  localparam int unsigned WlBitsMax = RowAddrW - 1;
  localparam int unsigned SoftStrobesFew = 3;
  localparam int unsigned SoftStrobesMany = 7;

  // Retry table words, entry e of page type p at word NumRetry x p + e
  localparam int unsigned RetryWords = NumPageTypes * NumRetry;
  localparam int unsigned RetryIndexW = $clog2(RetryWords);

  // Error log and interrupt causes
  localparam int unsigned LogCountW = 6;
  localparam int unsigned LostW = 16;
  localparam int unsigned NumSources = NumErrSources + 1;
  localparam int unsigned IrqW = 2;
  localparam int unsigned IrqAdded = 0;
  localparam int unsigned IrqLost = 1;

  typedef enum logic [2:0] {
    ApbIdle,
    ApbDecode,
    ApbForward,
    ApbErase,
    ApbDone
  } apb_state_e;

  // Unused inputs
  logic unused_inputs;
  assign unused_inputs = ^{pstrb_i, pprot_i, status_i.intake_ready};

  // APB state
  apb_state_e state_d, state_q;
  logic pready_d, pready_q;
  logic pslverr_d, pslverr_q;
  logic reserve_over;
  logic [31:0] prdata_d, prdata_q;
  logic prof_req_valid_d, prof_req_valid_q;
  reg_req_t prof_req_d, prof_req_q;
  logic adapt_req_valid_d, adapt_req_valid_q;
  reg_req_t acc_q;

  // Settings
  logic control_d, control_q;
  logic [IrqW-1:0] irq_status_d, irq_status_q;
  logic [IrqW-1:0] irq_enable_d, irq_enable_q;
  logic [IterW-1:0] hard_ctrl_d, hard_ctrl_q;
  logic [31:0] hard_thresh0_d, hard_thresh0_q;
  logic [15:0] hard_thresh1_d, hard_thresh1_q;
  logic [ZeroCountW-1:0] erased_thresh_d, erased_thresh_q;
  logic [23:0] read_timeout_d, read_timeout_q;
  logic [SlotW-1:0] recovery_reserve_d, recovery_reserve_q;
  logic [SlotW-1:0] member_reserve_d, member_reserve_q;
  logic irq_q;

  // Soft decoder, recovery and tracker settings
  soft_cfg_t soft_cfg_d, soft_cfg_q;
  logic [ReadsW-1:0] read_budget_d, read_budget_q;
  logic [ReadsW-1:0] retry_count_d, retry_count_q;
  logic [ReadsW-1:0] valley_max_d, valley_max_q;
  logic [OffsetW-1:0] valley_step_d, valley_step_q;
  score_sel_e score_sel_d, score_sel_q;
  offset_t offset_min_d, offset_min_q;
  offset_t offset_max_d, offset_max_q;
  logic [PerDieW-1:0] per_die_d, per_die_q;
  logic [StrobeW-1:0] soft_strobes_d, soft_strobes_q;
  logic [SpacingW-1:0] soft_spacing_d, soft_spacing_q;
  logic [RetryWords-1:0][31:0] retry_d, retry_q;
  trk_cfg_t trk_cfg_d, trk_cfg_q;
  logic trk_clear_d, trk_clear_q;
  logic stat_clear;

  // Health monitor settings
  health_cfg_t health_cfg_d, health_cfg_q;
  logic health_clear_d, health_clear_q;

  // LLR adaptation settings
  adapt_cfg_t adapt_cfg_d, adapt_cfg_q;
  logic adapt_clear_d, adapt_clear_q;

  // Own error entries
  logic own_err_valid;
  err_t own_err;

  // Error log state
  logic log_pop;
  logic lost_clear;
  logic [LogCountW-1:0] log_count;
  logic [LostW-1:0] lost_count;
  logic log_added;
  logic log_overflow;
  err_t log_head;

  // Statistics read port
  logic stat_mapped;
  logic [31:0] stat_rdata;

  // Hold the access, so the decode and the read mux start from flops
  logic access;
  logic [ApbAddrW-1:0] addr;
  logic [31:0] wdata;
  logic write;

  assign access = state_q == ApbIdle && psel_i && penable_i;

  always_ff @(posedge clk_i) begin
    if (access) begin
      acc_q <= '{write: pwrite_i, addr: paddr_i, wdata: pwdata_i};
    end
  end

  assign addr  = acc_q.addr;
  assign wdata = acc_q.wdata;
  assign write = acc_q.write;

  // Decode the access
  logic addr_aligned;
  logic is_retry;
  logic is_forward;
  logic is_adapt;
  logic is_read_only;
  logic is_local;
  logic [RetryIndexW-1:0] retry_index;

  assign addr_aligned = addr[1:0] == 2'b00;
  assign is_retry = addr_aligned && addr >= AddrRetryTable &&
      addr < AddrRetryTable + ApbAddrW'(4 * RetryWords);
  assign retry_index = RetryIndexW'((addr - AddrRetryTable) >> 2);

  always_comb begin
    is_forward = 1'b0;
    is_adapt = 1'b0;
    is_read_only = 1'b0;
    is_local = is_retry;
    if (addr_aligned) begin
      unique case (addr)
        AddrProfCmd, AddrProfGeom, AddrProfEntry, AddrLlrAddr, AddrLlrData: begin
          is_forward = 1'b1;
        end
        AddrAdaptBinAddr: begin
          is_forward = 1'b1;
          is_adapt   = 1'b1;
        end
        AddrAdaptBinData: begin
          is_forward = !write;
          is_adapt = 1'b1;
          is_read_only = 1'b1;
        end
        AddrProfStatus, AddrProfValid, AddrProfEncodable: begin
          is_forward   = !write;
          is_read_only = 1'b1;
        end
        AddrId, AddrVersion, AddrCap0, AddrCap1, AddrCap2, AddrStatus, AddrSlotStatus,
            AddrErrlogData, AddrErrlogStatus, AddrTrackerStatus, AddrHealthStatus,
            AddrAdaptStatus: begin
          is_local = 1'b1;
          is_read_only = 1'b1;
        end
        AddrControl, AddrIrqStatus, AddrIrqEnable, AddrHardCtrl, AddrHardThresh0,
            AddrHardThresh1, AddrErasedThresh, AddrReadTimeout, AddrSlotReserve, AddrSoftCtrl,
            AddrReadBudget, AddrRetryCount, AddrValleyCtrl, AddrValleyRange, AddrRecoveryPerDie,
            AddrSoftRead, AddrTrackerCtrl, AddrTrackerSplit, AddrHealthCtrl, AddrHealthRdThresh,
            AddrHealthRetThresh, AddrHealthStepW0, AddrHealthStepW1, AddrHealthTermW,
            AddrHealthErase, AddrAdaptCtrl, AddrAdaptMask, AddrAdaptGroups, AddrAdaptWindow,
            AddrAdaptMin, AddrAdaptGain, AddrStatClear: begin
          is_local = 1'b1;
        end
        default: begin
          if (stat_mapped) begin
            is_local = 1'b1;
            is_read_only = 1'b1;
          end
        end
      endcase
    end
  end

  // Check the written values that a register refuses
  logic value_bad;

  assign reserve_over = 32'(wdata[SlotW-1:0]) + 32'(wdata[16+:SlotW]) > ReserveLimit;

  always_comb begin
    value_bad = 1'b0;
    unique case (addr)
      AddrSlotReserve: value_bad = reserve_over;
      AddrSoftCtrl: value_bad = 32'(wdata[8+:NormW]) > NormMax;
      AddrReadBudget: value_bad = wdata[ReadsW-1:0] == '0 || 32'(wdata[ReadsW-1:0]) > ReadBudgetMax;
      AddrRetryCount: value_bad = 32'(wdata[ReadsW-1:0]) > NumRetry;
      AddrValleyCtrl: value_bad = wdata[8+:OffsetW] == '0 || 32'(wdata[8+:OffsetW]) > ValleyStepMax;
      AddrValleyRange: value_bad = $signed(wdata[7:0]) > $signed(wdata[15:8]);
      AddrRecoveryPerDie: value_bad = wdata[PerDieW-1:0] == '0;
      AddrSoftRead: begin
        value_bad = 32'(wdata[StrobeW-1:0]) != SoftStrobesFew &&
            32'(wdata[StrobeW-1:0]) != SoftStrobesMany;
      end
      AddrTrackerSplit: begin
        value_bad = 32'(wdata[SplitW-1:0]) > WlBitsMax || wdata[8+:SplitW] > wdata[SplitW-1:0];
      end
      AddrHealthErase: value_bad = 32'(wdata[DieW-1:0]) >= NUM_DIES;
      AddrAdaptWindow: begin
        value_bad = 32'(wdata[WindowW-1:0]) < WindowMin || 32'(wdata[WindowW-1:0]) > WindowMax;
      end
      default: ;
    endcase
  end

  // Accept an erase whose die is built, decoded apart from value_bad to keep
  // the reserve adder off the path to erase_valid_o
  logic erase_write;

  assign erase_write = write && addr == AddrHealthErase && 32'(wdata[DieW-1:0]) < NUM_DIES;

  // Read the local registers
  logic [31:0] local_rdata;

  always_comb begin
    local_rdata = '0;
    unique case (addr)
      AddrId: local_rdata = IdValue;
      AddrVersion: local_rdata = VersionValue;
      AddrCap0: local_rdata = Cap0Value;
      AddrCap1: local_rdata = Cap1Value;
      AddrCap2: local_rdata = Cap2Value;
      AddrControl: local_rdata = 32'(control_q);
      AddrStatus: begin
        local_rdata[CtxW:0] = status_i.host_ctx_used;
        local_rdata[16+:CtxW+1] = status_i.held_ctx;
      end
      AddrSlotStatus: local_rdata[SlotW:0] = status_i.free_slots;
      AddrIrqStatus: local_rdata = 32'(irq_status_q);
      AddrIrqEnable: local_rdata = 32'(irq_enable_q);
      AddrHardCtrl: local_rdata = 32'(hard_ctrl_q);
      AddrHardThresh0: local_rdata = hard_thresh0_q;
      AddrHardThresh1: local_rdata = 32'(hard_thresh1_q);
      AddrErasedThresh: local_rdata = 32'(erased_thresh_q);
      AddrReadTimeout: local_rdata = 32'(read_timeout_q);
      AddrSlotReserve: begin
        local_rdata[SlotW-1:0] = recovery_reserve_q;
        local_rdata[16+:SlotW] = member_reserve_q;
      end
      AddrSoftCtrl: begin
        local_rdata[IterW-1:0] = soft_cfg_q.max_iter;
        local_rdata[8+:NormW]  = soft_cfg_q.norm;
      end
      AddrReadBudget: local_rdata = 32'(read_budget_q);
      AddrRetryCount: local_rdata = 32'(retry_count_q);
      AddrValleyCtrl: begin
        local_rdata[ReadsW-1:0] = valley_max_q;
        local_rdata[8+:OffsetW] = valley_step_q;
        local_rdata[16] = score_sel_q;
      end
      AddrValleyRange: local_rdata = {16'b0, offset_max_q, offset_min_q};
      AddrRecoveryPerDie: local_rdata = 32'(per_die_q);
      AddrSoftRead: begin
        local_rdata[StrobeW-1:0] = soft_strobes_q;
        local_rdata[8+:SpacingW] = soft_spacing_q;
      end
      AddrTrackerCtrl: local_rdata = 32'(trk_cfg_q.enable);
      AddrTrackerSplit: begin
        local_rdata[SplitW-1:0] = trk_cfg_q.wl_bits;
        local_rdata[8+:SplitW]  = trk_cfg_q.group_shift;
      end
      AddrTrackerStatus: local_rdata = 32'(trk_busy_i);
      AddrHealthCtrl: local_rdata = 32'(health_cfg_q.enable);
      AddrHealthStatus: begin
        local_rdata[0] = health_status_i.sweep_busy;
        local_rdata[1] = walk_busy_i;
        local_rdata[8+:SenseCountW] = health_status_i.floor_max;
      end
      AddrHealthRdThresh: local_rdata = 32'(health_cfg_q.rd_thresh);
      AddrHealthRetThresh: local_rdata = 32'(health_cfg_q.ret_thresh);
      AddrHealthStepW0: local_rdata = health_cfg_q.step_weight[3:0];
      AddrHealthStepW1: local_rdata = health_cfg_q.step_weight[7:4];
      AddrHealthTermW: begin
        local_rdata = {
          health_cfg_q.unc_weight,
          health_cfg_q.neg_weight,
          health_cfg_q.iter_weight,
          health_cfg_q.corr_weight
        };
      end
      AddrAdaptCtrl: begin
        local_rdata[0] = adapt_cfg_q.enable;
        local_rdata[2] = adapt_cfg_q.decay_clear;
      end
      AddrAdaptStatus: begin
        local_rdata[0] = adapt_status_i.sweep_busy;
        local_rdata[1] = adapt_status_i.update_busy;
        local_rdata[8+:AdaptQueueW] = adapt_status_i.queued;
        local_rdata[16+:AdaptKeyW] = adapt_status_i.last_key;
      end
      AddrAdaptMask: local_rdata = 32'(adapt_cfg_q.mask);
      AddrAdaptGroups: local_rdata = adapt_cfg_q.group;
      AddrAdaptWindow: local_rdata = 32'(adapt_cfg_q.window);
      AddrAdaptMin: local_rdata = 32'(adapt_cfg_q.min_count);
      AddrAdaptGain: local_rdata = 32'(adapt_cfg_q.gain);
      AddrErrlogData: local_rdata = log_count != '0 ? {log_head.info, log_head.code} : '0;
      AddrErrlogStatus: begin
        local_rdata[LogCountW-1:0] = log_count;
        local_rdata[16+:LostW] = lost_count;
      end
      default: begin
        if (is_retry) begin
          local_rdata = retry_q[retry_index];
        end else begin
          local_rdata = stat_rdata;
        end
      end
    endcase
  end

  // Run the APB access
  always_comb begin
    state_d = state_q;
    pready_d = 1'b0;
    pslverr_d = 1'b0;
    prdata_d = '0;
    prof_req_valid_d = 1'b0;
    adapt_req_valid_d = 1'b0;
    prof_req_d = prof_req_q;
    own_err_valid = 1'b0;
    own_err = '{code: ErrApbUnmapped, info: '0};
    log_pop = 1'b0;
    lost_clear = 1'b0;
    trk_clear_d = 1'b0;
    health_clear_d = 1'b0;
    adapt_clear_d = 1'b0;
    stat_clear = 1'b0;

    control_d = control_q;
    irq_enable_d = irq_enable_q;
    hard_ctrl_d = hard_ctrl_q;
    hard_thresh0_d = hard_thresh0_q;
    hard_thresh1_d = hard_thresh1_q;
    erased_thresh_d = erased_thresh_q;
    read_timeout_d = read_timeout_q;
    recovery_reserve_d = recovery_reserve_q;
    member_reserve_d = member_reserve_q;
    irq_status_d = irq_status_q;
    soft_cfg_d = soft_cfg_q;
    read_budget_d = read_budget_q;
    retry_count_d = retry_count_q;
    valley_max_d = valley_max_q;
    valley_step_d = valley_step_q;
    score_sel_d = score_sel_q;
    offset_min_d = offset_min_q;
    offset_max_d = offset_max_q;
    per_die_d = per_die_q;
    soft_strobes_d = soft_strobes_q;
    soft_spacing_d = soft_spacing_q;
    retry_d = retry_q;
    trk_cfg_d = trk_cfg_q;
    health_cfg_d = health_cfg_q;
    adapt_cfg_d = adapt_cfg_q;

    unique case (state_q)
      ApbIdle: begin
        if (access) begin
          state_d = ApbDecode;
        end
      end
      ApbDecode: begin
        if (is_read_only && write) begin
          // Refuse a write to a read-only register
          state_d = ApbDone;
          pready_d = 1'b1;
          pslverr_d = 1'b1;
          own_err_valid = 1'b1;
          own_err = '{code: ErrApbReadOnly, info: ErrInfoW'(addr)};
        end else if (is_local && write && value_bad) begin
          // Refuse a value outside the register's range and keep the old one
          state_d = ApbDone;
          pready_d = 1'b1;
          pslverr_d = 1'b1;
          own_err_valid = 1'b1;
          own_err = '{code: ErrApbValue, info: ErrInfoW'(addr)};
        end else if (is_forward) begin
          // Hand the access to the profile unit or the adaptation unit
          state_d = ApbForward;
          prof_req_valid_d = !is_adapt;
          adapt_req_valid_d = is_adapt;
          prof_req_d = acc_q;
        end else if (erase_write) begin
          // Hold the access until the erase is taken
          if (erase_ready_i) begin
            state_d  = ApbDone;
            pready_d = 1'b1;
          end else begin
            state_d = ApbErase;
          end
        end else if (is_local) begin
          state_d  = ApbDone;
          pready_d = 1'b1;
          if (!write) begin
            prdata_d = local_rdata;
            log_pop = addr == AddrErrlogData && log_count != '0;
            lost_clear = addr == AddrErrlogStatus;
          end else if (is_retry) begin
            retry_d[retry_index] = wdata;
          end else begin
            unique case (addr)
              AddrControl: control_d = wdata[0];
              AddrIrqStatus: irq_status_d = irq_status_q & ~wdata[IrqW-1:0];
              AddrIrqEnable: irq_enable_d = wdata[IrqW-1:0];
              AddrHardCtrl: hard_ctrl_d = wdata[IterW-1:0];
              AddrHardThresh0: hard_thresh0_d = wdata;
              AddrHardThresh1: hard_thresh1_d = wdata[15:0];
              AddrErasedThresh: erased_thresh_d = wdata[ZeroCountW-1:0];
              AddrReadTimeout: read_timeout_d = wdata[23:0];
              AddrSlotReserve: begin
                recovery_reserve_d = wdata[SlotW-1:0];
                member_reserve_d   = wdata[16+:SlotW];
              end
              AddrSoftCtrl: begin
                soft_cfg_d = '{max_iter: wdata[IterW-1:0], norm: wdata[8+:NormW]};
              end
              AddrReadBudget: read_budget_d = wdata[ReadsW-1:0];
              AddrRetryCount: retry_count_d = wdata[ReadsW-1:0];
              AddrValleyCtrl: begin
                valley_max_d  = wdata[ReadsW-1:0];
                valley_step_d = wdata[8+:OffsetW];
                score_sel_d   = score_sel_e'(wdata[16]);
              end
              AddrValleyRange: begin
                offset_min_d = wdata[7:0];
                offset_max_d = wdata[15:8];
              end
              AddrRecoveryPerDie: per_die_d = wdata[PerDieW-1:0];
              AddrSoftRead: begin
                soft_strobes_d = wdata[StrobeW-1:0];
                soft_spacing_d = wdata[8+:SpacingW];
              end
              AddrTrackerCtrl: begin
                trk_cfg_d.enable = wdata[0];
                trk_clear_d = wdata[1];
              end
              AddrTrackerSplit: begin
                trk_cfg_d.wl_bits = wdata[SplitW-1:0];
                trk_cfg_d.group_shift = wdata[8+:SplitW];
              end
              AddrHealthCtrl: begin
                health_cfg_d.enable = wdata[0];
                health_clear_d = wdata[1];
              end
              AddrHealthRdThresh: health_cfg_d.rd_thresh = wdata[SenseCountW-1:0];
              AddrHealthRetThresh: health_cfg_d.ret_thresh = wdata[HealthScoreW-1:0];
              AddrHealthStepW0: health_cfg_d.step_weight[3:0] = wdata;
              AddrHealthStepW1: health_cfg_d.step_weight[7:4] = wdata;
              AddrHealthTermW: begin
                health_cfg_d.corr_weight = wdata[7:0];
                health_cfg_d.iter_weight = wdata[15:8];
                health_cfg_d.neg_weight  = wdata[23:16];
                health_cfg_d.unc_weight  = wdata[31:24];
              end
              AddrAdaptCtrl: begin
                adapt_cfg_d.enable = wdata[0];
                adapt_clear_d = wdata[1];
                adapt_cfg_d.decay_clear = wdata[2];
              end
              AddrAdaptMask: adapt_cfg_d.mask = wdata[NumProfiles-1:0];
              AddrAdaptGroups: adapt_cfg_d.group = wdata;
              AddrAdaptWindow: adapt_cfg_d.window = wdata[WindowW-1:0];
              AddrAdaptMin: adapt_cfg_d.min_count = wdata[MinCountW-1:0];
              AddrAdaptGain: adapt_cfg_d.gain = wdata[GainW-1:0];
              AddrStatClear: stat_clear = wdata[0];
              default: ;
            endcase
          end
        end else begin
          // Refuse an unmapped or unbuilt address
          state_d = ApbDone;
          pready_d = 1'b1;
          pslverr_d = 1'b1;
          own_err_valid = 1'b1;
          own_err = '{code: ErrApbUnmapped, info: ErrInfoW'({write, addr})};
        end
      end
      ApbForward: begin
        if (prof_rsp_valid_i) begin
          state_d   = ApbDone;
          pready_d  = 1'b1;
          pslverr_d = prof_rsp_i.error;
          prdata_d  = prof_rsp_i.rdata;
        end else if (adapt_rsp_valid_i) begin
          state_d   = ApbDone;
          pready_d  = 1'b1;
          pslverr_d = adapt_rsp_i.error;
          prdata_d  = adapt_rsp_i.rdata;
        end
      end
      ApbErase: begin
        if (erase_ready_i) begin
          state_d  = ApbDone;
          pready_d = 1'b1;
        end
      end
      ApbDone: state_d = ApbIdle;
      default: state_d = ApbIdle;
    endcase

    // Raise interrupt causes after the write-one-to-clear
    if (log_added) begin
      irq_status_d[IrqAdded] = 1'b1;
    end
    if (log_overflow) begin
      irq_status_d[IrqLost] = 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= ApbIdle;
      pready_q <= 1'b0;
      pslverr_q <= 1'b0;
      prdata_q <= '0;
      prof_req_valid_q <= 1'b0;
      adapt_req_valid_q <= 1'b0;
      control_q <= ControlReset;
      irq_status_q <= '0;
      irq_enable_q <= '0;
      hard_ctrl_q <= HardCtrlReset;
      hard_thresh0_q <= HardThresh0Reset;
      hard_thresh1_q <= HardThresh1Reset;
      erased_thresh_q <= ErasedThreshReset;
      read_timeout_q <= ReadTimeoutReset;
      recovery_reserve_q <= RecoveryReserveReset;
      member_reserve_q <= MemberReserveReset;
      soft_cfg_q <= SoftCfgReset;
      read_budget_q <= ReadBudgetReset;
      retry_count_q <= RetryCountReset;
      valley_max_q <= ValleyMaxReset;
      valley_step_q <= ValleyStepReset;
      score_sel_q <= ScoreSelReset;
      offset_min_q <= OffsetMinReset;
      offset_max_q <= OffsetMaxReset;
      per_die_q <= PerDieReset;
      soft_strobes_q <= SoftStrobesReset;
      soft_spacing_q <= SoftSpacingReset;
      retry_q <= '0;
      trk_cfg_q <= TrkCfgReset;
      trk_clear_q <= 1'b0;
      health_cfg_q <= HealthCfgReset;
      health_clear_q <= 1'b0;
      adapt_cfg_q <= AdaptCfgReset;
      adapt_clear_q <= 1'b0;
      irq_q <= 1'b0;
    end else begin
      state_q <= state_d;
      pready_q <= pready_d;
      pslverr_q <= pslverr_d;
      prdata_q <= prdata_d;
      prof_req_valid_q <= prof_req_valid_d;
      adapt_req_valid_q <= adapt_req_valid_d;
      control_q <= control_d;
      irq_status_q <= irq_status_d;
      irq_enable_q <= irq_enable_d;
      hard_ctrl_q <= hard_ctrl_d;
      hard_thresh0_q <= hard_thresh0_d;
      hard_thresh1_q <= hard_thresh1_d;
      erased_thresh_q <= erased_thresh_d;
      read_timeout_q <= read_timeout_d;
      recovery_reserve_q <= recovery_reserve_d;
      member_reserve_q <= member_reserve_d;
      soft_cfg_q <= soft_cfg_d;
      read_budget_q <= read_budget_d;
      retry_count_q <= retry_count_d;
      valley_max_q <= valley_max_d;
      valley_step_q <= valley_step_d;
      score_sel_q <= score_sel_d;
      offset_min_q <= offset_min_d;
      offset_max_q <= offset_max_d;
      per_die_q <= per_die_d;
      soft_strobes_q <= soft_strobes_d;
      soft_spacing_q <= soft_spacing_d;
      retry_q <= retry_d;
      trk_cfg_q <= trk_cfg_d;
      trk_clear_q <= trk_clear_d;
      health_cfg_q <= health_cfg_d;
      health_clear_q <= health_clear_d;
      adapt_cfg_q <= adapt_cfg_d;
      adapt_clear_q <= adapt_clear_d;
      irq_q <= |(irq_status_d & irq_enable_d);
    end
  end

  always_ff @(posedge clk_i) begin
    prof_req_q <= prof_req_d;
  end

  assign pready_o = pready_q;
  assign pslverr_o = pslverr_q;
  assign prdata_o = prdata_q;
  assign prof_req_valid_o = prof_req_valid_q;
  assign prof_req_o = prof_req_q;
  assign adapt_req_valid_o = adapt_req_valid_q;
  assign adapt_req_o = prof_req_q;
  assign irq_o = irq_q;

  // Drive the settings
  assign cfg_o = '{
          enable: control_q,
          hard_max_iter: hard_ctrl_q,
          hard_thresh: {hard_thresh1_q, hard_thresh0_q},
          erased_thresh: erased_thresh_q,
          read_timeout: read_timeout_q,
          recovery_reserve: recovery_reserve_q,
          member_reserve: member_reserve_q
      };

  assign soft_cfg_o = soft_cfg_q;

  assign rec_cfg_o = '{
          read_budget: read_budget_q,
          retry_count: retry_count_q,
          valley_max: valley_max_q,
          valley_step: valley_step_q,
          score_sel: score_sel_q,
          offset_min: offset_min_q,
          offset_max: offset_max_q,
          per_die: per_die_q,
          soft_strobes: soft_strobes_q,
          soft_spacing: soft_spacing_q,
          retry: retry_table_t'(retry_q)
      };

  assign trk_cfg_o = trk_cfg_q;
  assign trk_clear_o = trk_clear_q;
  assign health_cfg_o = health_cfg_q;

  // Gate the clear with the sweep flag of the pulse cycle itself, because a
  // sweep can end between the decode and the pulse
  assign health_clear_o = health_clear_q && !health_status_i.sweep_busy;

  assign adapt_cfg_o = adapt_cfg_q;
  assign adapt_clear_o = adapt_clear_q && !adapt_status_i.sweep_busy;

  // Offer the erase from the decode cycle on, so two wait states suffice
  assign erase_valid_o = (state_q == ApbDecode && erase_write) || state_q == ApbErase;
  assign erase_o = '{die: wdata[DieW-1:0], block: wdata[31-:BlockW]};

  // Count the statistics
  ks_regs_stat u_stat (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .stat_i  (stat_i),
      .clear_i (stat_clear),
      .addr_i  (addr),
      .mapped_o(stat_mapped),
      .rdata_o (stat_rdata)
  );

  // Keep the error log, the register file's own entries last in each cycle
  ks_regs_log #(
      .NUM_SOURCES(NumSources)
  ) u_log (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .err_valid_i ({own_err_valid, err_valid_i}),
      .err_i       ({own_err, err_i}),
      .pop_i       (log_pop),
      .lost_clear_i(lost_clear),
      .head_o      (log_head),
      .count_o     (log_count),
      .lost_o      (lost_count),
      .added_o     (log_added),
      .overflow_o  (log_overflow)
  );

  // Check parameters
  `KS_ASSERT_INIT(g_z_check, MAX_Z < 512)
  `KS_ASSERT_INIT(g_ctx_check, HOST_CTX < 1024 && MEMBER_CTX % 4 == 0 && MEMBER_CTX < 64)
  `KS_ASSERT_INIT(g_slots_check, NUM_SLOTS < 1024)

  // Check the APB protocol
  `KS_ASSERT(apb_enable_needs_select_a, penable_i |-> psel_i)
  `KS_ASSERT(apb_access_after_setup_a, psel_i && penable_i |-> $past(psel_i) && !$past
                                       (penable_i && pready_o))
  `KS_ASSERT(apb_stable_a, psel_i && penable_i |-> $stable(paddr_i) && $stable(pwrite_i) && $stable
                           (pwdata_i))
  `KS_ASSERT(apb_ready_in_access_a, pready_o |-> psel_i && penable_i)
  `KS_ASSERT(apb_wait_state_a, pready_o |-> $past(psel_i && penable_i && !pready_o))
  `KS_ASSERT_KNOWN(apb_ready_known_a, pready_o)

  // Check that only accepted values reach the settings
  `KS_ASSERT(read_budget_range_a, read_budget_q != '0 && 32'(read_budget_q) <= ReadBudgetMax)
  `KS_ASSERT(retry_count_range_a, 32'(retry_count_q) <= NumRetry)
  `KS_ASSERT(valley_step_range_a, valley_step_q != '0 && 32'(valley_step_q) <= ValleyStepMax)
  `KS_ASSERT(valley_range_order_a, offset_min_q <= offset_max_q)
  `KS_ASSERT(per_die_range_a, per_die_q != '0)
  `KS_ASSERT(soft_strobes_range_a, 32'(soft_strobes_q) inside {SoftStrobesFew, SoftStrobesMany})
  `KS_ASSERT(norm_range_a, 32'(soft_cfg_q.norm) <= NormMax)
  `KS_ASSERT(split_range_a,
             32'(trk_cfg_q.wl_bits) <= WlBitsMax && trk_cfg_q.group_shift <= trk_cfg_q.wl_bits)
  `KS_ASSERT(trk_clear_pulse_a, trk_clear_o |=> !trk_clear_o)
  `KS_ASSERT_KNOWN(trk_clear_known_a, trk_clear_o)
  `KS_ASSERT(health_clear_pulse_a, health_clear_o |=> !health_clear_o)
  `KS_ASSERT(health_clear_ready_a, health_clear_o |-> pready_o)
  `KS_ASSERT_KNOWN(health_clear_known_a, health_clear_o)

  // Check the erase handshake
  `KS_ASSERT(erase_hold_a, erase_valid_o && !erase_ready_i |=> erase_valid_o && $stable(erase_o))
  `KS_ASSERT(erase_ready_next_a, erase_valid_o && erase_ready_i |=> pready_o && !erase_valid_o)
  `KS_ASSERT(erase_die_a, erase_valid_o |-> 32'(erase_o.die) < NUM_DIES)
  `KS_ASSERT_KNOWN(erase_valid_known_a, erase_valid_o)
  `KS_ASSERT_KNOWN(erase_known_a, erase_valid_o ? erase_o : '0)
  `KS_ASSERT_KNOWN(erase_ready_known_a, erase_valid_o ? erase_ready_i : 1'b0)

  // Check the profile window handshake
  `KS_ASSERT(prof_rsp_expected_a, prof_rsp_valid_i |-> state_q == ApbForward)
  `KS_ASSERT(prof_req_pulse_a, prof_req_valid_o |=> !prof_req_valid_o)
  `KS_ASSERT(one_rsp_a, !(prof_rsp_valid_i && adapt_rsp_valid_i))

  // Check the adaptation window handshake and settings
  `KS_ASSERT(adapt_rsp_expected_a, adapt_rsp_valid_i |-> state_q == ApbForward)
  `KS_ASSERT(adapt_req_pulse_a, adapt_req_valid_o |=> !adapt_req_valid_o)
  `KS_ASSERT(one_forward_a, !(adapt_req_valid_o && prof_req_valid_o))
  `KS_ASSERT(adapt_window_range_a,
             32'(adapt_cfg_q.window) >= WindowMin && 32'(adapt_cfg_q.window) <= WindowMax)
  `KS_ASSERT(adapt_clear_pulse_a, adapt_clear_o |=> !adapt_clear_o)
  `KS_ASSERT(adapt_clear_ready_a, adapt_clear_o |-> pready_o)
  `KS_ASSERT_KNOWN(adapt_clear_known_a, adapt_clear_o)

  // Check the error log inputs
  `KS_ASSERT_KNOWN(err_valid_known_a, err_valid_i)
  `KS_ASSERT_KNOWN(irq_known_a, irq_o)

endmodule
