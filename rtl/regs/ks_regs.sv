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

    output cfg_t    cfg_o,
    input  status_t status_i,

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
  localparam logic [31:0] VersionValue = 32'h0001_0000;
  localparam logic [31:0] Cap0Value = (32'(SOFT_LANES) << 16) | (32'(NUM_HARD_DEC) << 12) |
      32'(MAX_Z);
  localparam logic [31:0] Cap1Value = (32'(NUM_SLOTS) << 16) | (32'(MEMBER_CTX / 4) << 12) |
      32'(HOST_CTX);
  localparam logic [31:0] Cap2Value = (32'(NumProfiles) << 16) | 32'(NUM_DIES);

  // Settings at reset
  localparam logic ControlReset = 1'b1;
  localparam logic [IterW-1:0] HardCtrlReset = 8'h10;
  localparam logic [31:0] HardThresh0Reset = 32'h8765_4322;
  localparam logic [15:0] HardThresh1Reset = 16'hCBA9;
  localparam logic [ZeroCountW-1:0] ErasedThreshReset = 16'h0100;
  localparam logic [23:0] ReadTimeoutReset = 24'h0003E8;
  localparam logic [SlotW-1:0] RecoveryReserveReset = 9'd8;
  localparam logic [SlotW-1:0] MemberReserveReset = 9'd8;

  // Error log
  localparam int unsigned LogDepth = 32;
  localparam int unsigned LogPtrW = $clog2(LogDepth);
  localparam int unsigned LogCountW = LogPtrW + 1;
  localparam int unsigned LostW = 16;
  localparam int unsigned NumSources = NumErrSources + 1;
  localparam int unsigned SourceCountW = $clog2(NumSources + 1);
  localparam int unsigned IrqW = 2;
  localparam int unsigned IrqAdded = 0;
  localparam int unsigned IrqLost = 1;

  typedef enum logic [1:0] {
    ApbIdle,
    ApbForward,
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

  // Own error entries
  logic own_err_valid;
  err_t own_err;

  // Error log state
  logic log_pop;
  logic lost_clear;
  logic [NumSources-1:0] src_valid_q;
  err_t [NumSources-1:0] src_q;
  logic [SourceCountW-1:0] src_rank[NumSources];
  logic [LogCountW-1:0] log_space;
  logic [NumSources-1:0] src_keep;
  logic [SourceCountW-1:0] keep_count;
  logic [SourceCountW-1:0] lost_now;
  err_t log_mem_q[LogDepth];
  logic [LogPtrW-1:0] log_wr_ptr_q;
  logic [LogPtrW-1:0] log_rd_ptr_q;
  logic [LogCountW-1:0] log_count_q;
  logic [LostW-1:0] lost_count_d, lost_count_q;
  logic [LostW:0] lost_sum;
  err_t log_head;

  // Decode the access
  logic access;
  logic addr_aligned;
  logic is_forward;
  logic is_read_only;
  logic is_local;

  assign access = state_q == ApbIdle && psel_i && penable_i;
  assign addr_aligned = paddr_i[1:0] == 2'b00;

  always_comb begin
    is_forward = 1'b0;
    is_read_only = 1'b0;
    is_local = 1'b0;
    if (addr_aligned) begin
      unique case (paddr_i)
        AddrProfCmd, AddrProfGeom, AddrProfEntry, AddrLlrAddr, AddrLlrData: begin
          is_forward = 1'b1;
        end
        AddrProfStatus, AddrProfValid: begin
          is_forward   = !pwrite_i;
          is_read_only = 1'b1;
        end
        AddrId, AddrVersion, AddrCap0, AddrCap1, AddrCap2, AddrStatus, AddrSlotStatus,
            AddrErrlogData, AddrErrlogStatus: begin
          is_local = 1'b1;
          is_read_only = 1'b1;
        end
        AddrControl, AddrIrqStatus, AddrIrqEnable, AddrHardCtrl, AddrHardThresh0,
            AddrHardThresh1, AddrErasedThresh, AddrReadTimeout, AddrSlotReserve: begin
          is_local = 1'b1;
        end
        default: ;
      endcase
    end
  end

  // Read the local registers
  logic [31:0] local_rdata;

  always_comb begin
    local_rdata = '0;
    unique case (paddr_i)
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
      AddrErrlogData: local_rdata = log_count_q != '0 ? {log_head.info, log_head.code} : '0;
      AddrErrlogStatus: begin
        local_rdata[LogCountW-1:0] = log_count_q;
        local_rdata[16+:LostW] = lost_count_q;
      end
      default: ;
    endcase
  end

  // Sum the two reserves of a SLOT_RESERVE write
  assign reserve_over = 32'(pwdata_i[SlotW-1:0]) + 32'(pwdata_i[16+:SlotW]) > ReserveLimit;

  // Run the APB access
  always_comb begin
    state_d = state_q;
    pready_d = 1'b0;
    pslverr_d = 1'b0;
    prdata_d = '0;
    prof_req_valid_d = 1'b0;
    prof_req_d = prof_req_q;
    own_err_valid = 1'b0;
    own_err = '{code: ErrApbUnmapped, info: '0};
    log_pop = 1'b0;
    lost_clear = 1'b0;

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

    unique case (state_q)
      ApbIdle: begin
        if (access) begin
          if (is_read_only && pwrite_i) begin
            // Refuse a write to a read-only register
            state_d = ApbDone;
            pready_d = 1'b1;
            pslverr_d = 1'b1;
            own_err_valid = 1'b1;
            own_err = '{code: ErrApbReadOnly, info: ErrInfoW'(paddr_i)};
          end else if (pwrite_i && paddr_i == AddrSlotReserve && reserve_over) begin
            // Refuse reserves that leave no room for a whole read in the unreserved pool
            state_d = ApbDone;
            pready_d = 1'b1;
            pslverr_d = 1'b1;
            own_err_valid = 1'b1;
            own_err = '{code: ErrApbValue, info: ErrInfoW'(paddr_i)};
          end else if (is_forward) begin
            // Hand the access to the profile unit
            state_d = ApbForward;
            prof_req_valid_d = 1'b1;
            prof_req_d = '{write: pwrite_i, addr: paddr_i, wdata: pwdata_i};
          end else if (is_local) begin
            state_d  = ApbDone;
            pready_d = 1'b1;
            if (!pwrite_i) begin
              prdata_d = local_rdata;
              log_pop = paddr_i == AddrErrlogData && log_count_q != '0;
              lost_clear = paddr_i == AddrErrlogStatus;
            end else begin
              unique case (paddr_i)
                AddrControl: control_d = pwdata_i[0];
                AddrIrqStatus: irq_status_d = irq_status_q & ~pwdata_i[IrqW-1:0];
                AddrIrqEnable: irq_enable_d = pwdata_i[IrqW-1:0];
                AddrHardCtrl: hard_ctrl_d = pwdata_i[IterW-1:0];
                AddrHardThresh0: hard_thresh0_d = pwdata_i;
                AddrHardThresh1: hard_thresh1_d = pwdata_i[15:0];
                AddrErasedThresh: erased_thresh_d = pwdata_i[ZeroCountW-1:0];
                AddrReadTimeout: read_timeout_d = pwdata_i[23:0];
                AddrSlotReserve: begin
                  recovery_reserve_d = pwdata_i[SlotW-1:0];
                  member_reserve_d   = pwdata_i[16+:SlotW];
                end
                default: ;
              endcase
            end
          end else begin
            // Refuse an unmapped or unbuilt address
            state_d = ApbDone;
            pready_d = 1'b1;
            pslverr_d = 1'b1;
            own_err_valid = 1'b1;
            own_err = '{code: ErrApbUnmapped, info: ErrInfoW'({pwrite_i, paddr_i})};
          end
        end
      end
      ApbForward: begin
        if (prof_rsp_valid_i) begin
          state_d   = ApbDone;
          pready_d  = 1'b1;
          pslverr_d = prof_rsp_i.error;
          prdata_d  = prof_rsp_i.rdata;
        end
      end
      ApbDone: state_d = ApbIdle;
      default: state_d = ApbIdle;
    endcase

    // Raise interrupt causes after the write-one-to-clear
    if (keep_count != '0) begin
      irq_status_d[IrqAdded] = 1'b1;
    end
    if (lost_now != '0) begin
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
      irq_q <= 1'b0;
    end else begin
      state_q <= state_d;
      pready_q <= pready_d;
      pslverr_q <= pslverr_d;
      prdata_q <= prdata_d;
      prof_req_valid_q <= prof_req_valid_d;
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

  // Register the error sources, the register file's own entries last
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      src_valid_q <= '0;
    end else begin
      src_valid_q <= {own_err_valid, err_valid_i};
    end
  end

  always_ff @(posedge clk_i) begin
    src_q <= {own_err, err_i};
  end

  // Rank the entries of one cycle in source order
  always_comb begin
    for (int unsigned k = 0; k < NumSources; k++) begin
      src_rank[k] = '0;
      for (int unsigned j = 0; j < k; j++) begin
        src_rank[k] = src_rank[k] + SourceCountW'(src_valid_q[j]);
      end
    end
  end

  // Keep as many as fit, counting the slot freed by a pop in the same cycle
  assign log_space = LogCountW'(LogDepth) - log_count_q + LogCountW'(log_pop);

  always_comb begin
    keep_count = '0;
    lost_now   = '0;
    for (int unsigned k = 0; k < NumSources; k++) begin
      src_keep[k] = src_valid_q[k] && LogCountW'(src_rank[k]) < log_space;
      keep_count = keep_count + SourceCountW'(src_keep[k]);
      lost_now = lost_now + SourceCountW'(src_valid_q[k] && !src_keep[k]);
    end
  end

  // Write each kept entry at its rank past the write pointer
  logic [LogDepth-1:0] log_we;
  err_t log_wdata[LogDepth];

  always_comb begin
    for (int unsigned e = 0; e < LogDepth; e++) begin
      log_we[e] = 1'b0;
      log_wdata[e] = src_q[0];
      for (int unsigned k = 0; k < NumSources; k++) begin
        if (src_keep[k] && LogPtrW'(src_rank[k]) == LogPtrW'(e) - log_wr_ptr_q) begin
          log_we[e] = 1'b1;
          log_wdata[e] = src_q[k];
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    for (int unsigned e = 0; e < LogDepth; e++) begin
      if (log_we[e]) begin
        log_mem_q[e] <= log_wdata[e];
      end
    end
  end

  assign log_head = log_mem_q[log_rd_ptr_q];

  // Count lost entries, saturating
  assign lost_sum = (LostW + 1)'(lost_clear ? '0 : lost_count_q) + (LostW + 1)'(lost_now);
  assign lost_count_d = lost_sum[LostW] ? '1 : lost_sum[LostW-1:0];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      log_wr_ptr_q <= '0;
      log_rd_ptr_q <= '0;
      log_count_q  <= '0;
      lost_count_q <= '0;
    end else begin
      log_wr_ptr_q <= log_wr_ptr_q + LogPtrW'(keep_count);
      log_rd_ptr_q <= log_rd_ptr_q + LogPtrW'(log_pop);
      log_count_q  <= log_count_q - LogCountW'(log_pop) + LogCountW'(keep_count);
      lost_count_q <= lost_count_d;
    end
  end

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

  // Check the profile window handshake
  `KS_ASSERT(prof_rsp_expected_a, prof_rsp_valid_i |-> state_q == ApbForward)
  `KS_ASSERT(prof_req_pulse_a, prof_req_valid_o |=> !prof_req_valid_o)

  // Check the error log
  `KS_ASSERT(log_count_bound_a, 32'(log_count_q) <= LogDepth)
  `KS_ASSERT(log_pop_not_empty_a, log_pop |-> log_count_q != '0)
  `KS_ASSERT(
      log_fill_matches_a,
      log_count_q == LogCountW'(LogDepth) || LogPtrW'(log_count_q) == log_wr_ptr_q - log_rd_ptr_q)
  `KS_ASSERT(log_lost_only_when_full_a,
             lost_now != '0 |-> 32'(log_count_q) + 32'(keep_count) - 32'(log_pop) == LogDepth)
  `KS_ASSERT_KNOWN(err_valid_known_a, err_valid_i)
  `KS_ASSERT_KNOWN(irq_known_a, irq_o)

endmodule
