// Register header testbench

// Model state is updated with blocking assignments in clocked processes
/* verilator lint_off BLKSEQ */

module tb_regs_header;
  import ks_pkg::*;
  import ks_unit_tb_pkg::*;
  import ks_tb_spec_pkg::SpecVersion;

  parameter int unsigned MAX_Z = 256;
  parameter int unsigned NUM_HARD_DEC = 3;
  parameter int unsigned SOFT_LANES = 128;
  parameter int unsigned HOST_CTX = 256;
  parameter int unsigned MEMBER_CTX = 8;
  parameter int unsigned NUM_SLOTS = 272;
  parameter int unsigned NUM_DIES = 128;

  localparam longint unsigned WatchdogCycles = 2_000_000;
  localparam int unsigned NumCounters = 33;
  localparam logic [31:0] StatMax = 32'hFFFF_FFFF;
  localparam int unsigned ProfileSource = 2;
  localparam int unsigned EncoderSource = 6;
  localparam int unsigned LogDepth = 32;

  // Figures of the register map in the specification
  localparam logic [31:0] SpecCap2 = 32'h0700_0000 | (32'd16 << 16) | 32'(NUM_DIES);
  localparam logic [11:0] SpecProfEncodable = 12'h054;
  localparam logic [31:0] SpecEncodableMask = 32'h0000_FFFF;
  localparam logic [11:0] SpecStatProgCpl = 12'h370;
  localparam int unsigned SpecProgStatuses = 3;
  localparam logic [7:0] SpecErrProgRead = 8'h0A;
  localparam logic [31:0] SpecCauseMask = 32'h0007_0000;
  localparam logic [31:0] SpecProgramMask = 32'h0008_0000;
  localparam int unsigned SpecCauseNotEncodable = 5;
  localparam logic [31:0] SpecRrespMask = 32'h0003_0000;

  // Figures of the health registers in the specification
  localparam int unsigned SweepCycles = 1024 + 8;
  localparam logic [11:0] SpecHealthCtrl = 12'h0D0;
  localparam logic [11:0] SpecHealthStatus = 12'h0D4;
  localparam logic [11:0] SpecHealthRdThresh = 12'h0D8;
  localparam logic [11:0] SpecHealthRetThresh = 12'h0DC;
  localparam logic [11:0] SpecHealthStepW0 = 12'h0E0;
  localparam logic [11:0] SpecHealthStepW1 = 12'h0E4;
  localparam logic [11:0] SpecHealthTermW = 12'h0E8;
  localparam logic [11:0] SpecHealthErase = 12'h0EC;
  localparam logic [11:0] SpecStatRefreshRd = 12'h380;
  localparam int unsigned NumHealthWords = 6;
  localparam logic [11:0] HealthWordAddr[NumHealthWords] = '{
      SpecHealthCtrl,
      SpecHealthRdThresh,
      SpecHealthRetThresh,
      SpecHealthStepW0,
      SpecHealthStepW1,
      SpecHealthTermW
  };
  localparam logic [31:0] HealthWordReset[NumHealthWords] = '{
      32'h0000_0000,
      32'h0001_86A0,
      32'h0000_0200,
      32'h3020_1000,
      32'hFFC0_8060,
      32'hFF04_0810
  };
  localparam logic [31:0] HealthWordMask[NumHealthWords] = '{
      32'h0000_0001,
      32'h000F_FFFF,
      32'h0000_FFFF,
      32'hFFFF_FFFF,
      32'hFFFF_FFFF,
      32'hFFFF_FFFF
  };
  localparam logic [31:0] SpecHealthStatusReset = 32'h0000_0001;
  localparam logic [31:0] SpecClearBit = 32'h0000_0002;

  // Compare one header constant with its ks_pkg value
  function automatic void check_constant(input string name, input logic [31:0] rtl,
                                         input logic [31:0] header);
    tb_check(rtl === header, $sformatf("%s: header 0x%0h, ks_pkg 0x%0h", name, header, rtl));
  endfunction

  `include "regs_expected.svh"

  // Place a value in a header field
  function automatic logic [31:0] put(input logic [31:0] value, input logic [31:0] mask,
                                      input logic [31:0] shift);
    return (value << shift) & mask;
  endfunction

  function automatic logic [31:0] get(input logic [31:0] word, input logic [31:0] mask,
                                      input logic [31:0] shift);
    return (word & mask) >> shift;
  endfunction

  // Clock, reset, cycle count and watchdog
  logic clk = 1'b0;
  logic rst_n;
  always #5 clk = !clk;

  ks_tb_reset u_reset (
      .clk_i (clk),
      .rst_no(rst_n)
  );

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (tb_watchdog(WatchdogCycles)) tb_finish("header");
  end

  // APB requester, driven on the falling edge
  logic [ApbAddrW-1:0] paddr = '0;
  logic psel = 1'b0;
  logic penable = 1'b0;
  logic pwrite = 1'b0;
  logic [31:0] pwdata = '0;
  logic pready;
  logic [31:0] prdata;
  logic pslverr;

  cfg_t cfg;
  soft_cfg_t soft_cfg;
  rec_cfg_t rec_cfg;
  trk_cfg_t trk_cfg;
  logic trk_clear;
  logic trk_busy = 1'b0;
  health_cfg_t health_cfg;
  logic health_clear;
  health_status_t health_status;
  logic walk_busy = 1'b0;
  adapt_cfg_t adapt_cfg;
  logic adapt_clear;
  adapt_status_t adapt_status;
  logic adapt_req_valid;
  reg_req_t adapt_req;
  logic adapt_rsp_valid;
  reg_rsp_t adapt_rsp;
  logic erase_valid;
  logic erase_ready = 1'b1;
  health_erase_t erase;
  stat_evt_t stat = '0;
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
  logic [NumErrSources-1:0] src_valid = '0;
  err_t [NumErrSources-1:0] src_err = '0;

  // Show the status of an idle block after reset
  assign status = '{
          host_ctx_used: '0,
          held_ctx: '0,
          free_slots: (SlotW + 1)'(NUM_SLOTS),
          intake_ready: 1'b0
      };

  always_comb begin
    err_valid = src_valid;
    err = src_err;
    if (prof_err_valid) begin
      err_valid[ProfileSource] = 1'b1;
      err[ProfileSource] = prof_err;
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
      .soft_cfg_o      (soft_cfg),
      .rec_cfg_o       (rec_cfg),
      .trk_cfg_o       (trk_cfg),
      .trk_clear_o     (trk_clear),
      .status_i        (status),
      .trk_busy_i      (trk_busy),
      .stat_i          (stat),
      .health_cfg_o    (health_cfg),
      .health_clear_o  (health_clear),
      .health_status_i (health_status),
      .walk_busy_i     (walk_busy),
      .erase_valid_o   (erase_valid),
      .erase_ready_i   (erase_ready),
      .erase_o         (erase),
      .adapt_cfg_o     (adapt_cfg),
      .adapt_clear_o   (adapt_clear),
      .adapt_status_i  (adapt_status),
      .adapt_req_valid_o(adapt_req_valid),
      .adapt_req_o     (adapt_req),
      .adapt_rsp_valid_i(adapt_rsp_valid),
      .adapt_rsp_i     (adapt_rsp),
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
      .NUM_MAP_PORTS(NUM_HARD_DEC + 1)
  ) u_profile (
      .clk_i              (clk),
      .rst_ni             (rst_n),
      .reg_req_valid_i    (prof_req_valid),
      .reg_req_i          (prof_req),
      .reg_rsp_valid_o    (prof_rsp_valid),
      .reg_rsp_o          (prof_rsp),
      .acq_valid_i        (1'b0),
      .acq_ready_o        (),
      .acq_profile_i      ('0),
      .acq_rsp_valid_o    (),
      .acq_rsp_o          (),
      .rel_valid_i        (1'b0),
      .rel_ready_o        (),
      .rel_profile_i      ('0),
      .enc_acq_valid_i    (1'b0),
      .enc_acq_ready_o    (),
      .enc_acq_profile_i  ('0),
      .enc_acq_rsp_valid_o(),
      .enc_acq_rsp_o      (),
      .enc_rel_valid_i    (1'b0),
      .enc_rel_ready_o    (),
      .enc_rel_profile_i  ('0),
      .map_req_valid_i    ('0),
      .map_req_ready_o    (),
      .map_req_profile_i  ('0),
      .map_valid_o        (),
      .map_ready_i        ('0),
      .map_o              (),
      .list_req_valid_i   (1'b0),
      .list_req_ready_o   (),
      .list_req_profile_i ('0),
      .list_valid_o       (),
      .list_ready_i       (1'b0),
      .list_o             (),
      .llr_req_valid_i    (1'b0),
      .llr_req_ready_o    (),
      .llr_req_i          ('0),
      .llr_rsp_valid_o    (),
      .llr_rsp_o          (),
      .llr_wr_valid_i     (1'b0),
      .llr_wr_ready_o     (),
      .llr_wr_i           ('0),
      .llr_wr_allow_i     ('0),
      .inval_valid_o      (),
      .inval_profile_o    (),
      .err_valid_o        (prof_err_valid),
      .err_o              (prof_err)
  );

  // Run one access from a falling edge, with the setup phase in the current
  // cycle. The transfer ends in the cycle whose pready_o is seen high.
  longint unsigned ready_cycle;
  health_cfg_t health_at_ready;
  health_cfg_t health_before_ready;

  task automatic apb(input bit write, input logic [ApbAddrW-1:0] addr, input logic [31:0] wdata,
                     output logic [31:0] rdata, output bit error);
    psel = 1'b1;
    penable = 1'b0;
    pwrite = write;
    paddr = addr;
    pwdata = wdata;
    @(negedge clk);
    penable = 1'b1;
    health_before_ready = health_cfg;
    @(negedge clk);
    while (!pready) begin
      health_before_ready = health_cfg;
      @(negedge clk);
    end
    ready_cycle = cycle;
    health_at_ready = health_cfg;
    rdata = prdata;
    error = pslverr;

    // Leave the access phase in the next cycle
    @(negedge clk);
    psel = 1'b0;
    penable = 1'b0;
  endtask

  task automatic apb_idle();
    @(negedge clk);
    psel = 1'b0;
    penable = 1'b0;
  endtask

  task automatic reg_read(input logic [ApbAddrW-1:0] addr, output logic [31:0] data);
    bit error;
    apb(1'b0, addr, '0, data, error);
    tb_check(!error, $sformatf("read of 0x%03h without PSLVERR", addr));
  endtask

  task automatic reg_write(input logic [ApbAddrW-1:0] addr, input logic [31:0] data);
    logic [31:0] rdata;
    bit error;
    apb(1'b1, addr, data, rdata, error);
    tb_check(!error, $sformatf("write of 0x%08h to 0x%03h without PSLVERR", data, addr));
  endtask

  task automatic expect_read(input logic [ApbAddrW-1:0] addr, input logic [31:0] want,
                             input string what);
    logic [31:0] data;
    bit error;
    string note;
    apb(1'b0, addr, '0, data, error);
    note = error ? " with PSLVERR" : "";
    tb_check(!error && data === want, $sformatf(
             "%s: read 0x%03h gave 0x%08h%s, want 0x%08h", what, addr, data, note, want));
  endtask

  // Check that the oldest log entry is the one given, and remove it
  task automatic expect_log(input logic [31:0] code, input logic [23:0] info, input string what);
    expect_read(KS_LDPC_ERRLOG_DATA_OFFSET, put(
                code, KS_LDPC_ERRLOG_DATA_CODE_MASK, KS_LDPC_ERRLOG_DATA_CODE_SHIFT) | put(
                32'(info), KS_LDPC_ERRLOG_DATA_INFO_MASK, KS_LDPC_ERRLOG_DATA_INFO_SHIFT), what);
  endtask

  // Write a value that must be refused and logged, and leave the register as it was
  task automatic expect_refused(input logic [ApbAddrW-1:0] addr, input logic [31:0] data,
                                input logic [31:0] code, input string what);
    logic [31:0] old_value;
    logic [31:0] rdata;
    bit error;
    rec_cfg_t rec_before;
    soft_cfg_t soft_before;
    trk_cfg_t trk_before;
    health_cfg_t health_before;
    old_value = '0;
    if (code != KS_LDPC_ERR_APB_UNMAPPED) begin
      apb(1'b0, addr, '0, old_value, error);
    end
    rec_before = rec_cfg;
    soft_before = soft_cfg;
    trk_before = trk_cfg;
    health_before = health_cfg;
    apb(1'b1, addr, data, rdata, error);
    tb_check(error, $sformatf("%s: write of 0x%08h to 0x%03h refused", what, data, addr));
    expect_log(code, code == KS_LDPC_ERR_APB_UNMAPPED ? {11'b0, 1'b1, addr} : {12'b0, addr}, what);
    if (code != KS_LDPC_ERR_APB_UNMAPPED) begin
      expect_read(addr, old_value, {what, ", value kept"});
    end
    tb_check(
        rec_cfg == rec_before && soft_cfg == soft_before && trk_cfg == trk_before &&
             health_cfg == health_before,
        $sformatf("%s: settings unchanged", what));
  endtask

  // Statistics events and their reference counts, indexed like the header
  // registers: STAT_CPL[0..5], STAT_STEP[0..6], READS to TIMEOUTS,
  // STAT_PROG_CPL[0..2], then REFRESH_RD, REFRESH_RET, REFRESH_LOST and ERASES
  typedef enum int {
    EvNone,
    EvRandom,
    EvAll,
    EvHardMax,
    EvSoftMax,
    EvOne
  } ev_mode_e;

  localparam int unsigned StepIdx = 6;
  localparam int unsigned ReadsIdx = 13;
  localparam int unsigned ProgIdx = 23;
  localparam int unsigned HealthIdx = 26;
  localparam int unsigned NumKinds = 24;

  ev_mode_e ev_mode = EvNone;
  bit ev_limited = 1'b0;
  int unsigned ev_left = 0;
  int unsigned ev_kind = 0;
  int unsigned ev_pct = 50;
  longint unsigned model[NumCounters];
  longint unsigned prev_add[NumCounters];
  bit clear_armed = 1'b0;
  longint unsigned clear_cycle = 0;
  int unsigned events = 0;

  function automatic logic [ApbAddrW-1:0] counter_addr(input int unsigned k);
    if (k >= HealthIdx) begin
      return ApbAddrW'(SpecStatRefreshRd + 4 * (k - HealthIdx));
    end else if (k >= ProgIdx) begin
      return ApbAddrW'(KS_LDPC_STAT_PROG_CPL_OFFSET + 4 * (k - ProgIdx));
    end else if (k < StepIdx) begin
      return ApbAddrW'(KS_LDPC_STAT_CPL_OFFSET + 4 * k);
    end else if (k < ReadsIdx) begin
      return ApbAddrW'(KS_LDPC_STAT_STEP_OFFSET + 4 * (k - StepIdx));
    end
    return ApbAddrW'(KS_LDPC_STAT_READS_OFFSET + 4 * (k - ReadsIdx));
  endfunction

  // Add one cycle's events to a set of counts
  function automatic void count_event(input stat_evt_t e, output longint unsigned add[NumCounters]);
    foreach (add[k]) add[k] = 0;
    if (e.cpl && int'(e.status) < StepIdx) begin
      add[int'(e.status)] = 1;
    end
    if (e.cpl && e.status == StatusOk && int'(e.step) < 7) begin
      add[StepIdx+int'(e.step)] = 1;
    end
    add[ReadsIdx+0] = e.read;
    add[ReadsIdx+1] = e.soft_read;
    add[ReadsIdx+2] = e.hard_dec ? e.iterations : 0;
    add[ReadsIdx+3] = e.hard_dec ? e.corrected : 0;
    add[ReadsIdx+4] = e.soft_dec ? e.iterations : 0;
    add[ReadsIdx+5] = e.soft_dec ? e.corrected : 0;
    add[ReadsIdx+6] = e.rebuild;
    add[ReadsIdx+7] = e.tracker_hit;
    add[ReadsIdx+8] = e.tracker_miss;
    add[ReadsIdx+9] = e.read_timeout;
    if (e.prog_cpl && int'(e.prog_status) < SpecProgStatuses) begin
      add[ProgIdx+int'(e.prog_status)] = 1;
    end
    add[HealthIdx+0] = e.refresh && e.refresh_reason == ReasonReadDisturb;
    add[HealthIdx+1] = e.refresh && e.refresh_reason == ReasonRetention;
    add[HealthIdx+2] = e.refresh_lost;
    add[HealthIdx+3] = e.erase;
    add[HealthIdx+4] = e.adapt.added;
    add[HealthIdx+5] = e.adapt.dropped;
    add[HealthIdx+6] = e.adapt.update;
  endfunction

  function automatic stat_evt_t make_event();
    stat_evt_t e;
    e = '0;
    unique case (ev_mode)
      EvRandom: begin
        int unsigned decode;
        e.cpl = $urandom_range(0, 99) < ev_pct;
        e.status = status_e'($urandom_range(0, 7));
        e.step = step_e'($urandom_range(0, 7));
        e.read = $urandom_range(0, 99) < ev_pct;
        e.soft_read = $urandom_range(0, 99) < ev_pct;
        decode = $urandom_range(0, 2);
        e.hard_dec = decode == 1 && $urandom_range(0, 99) < ev_pct;
        e.soft_dec = decode == 2 && $urandom_range(0, 99) < ev_pct;
        e.iterations = 8'($urandom());
        e.corrected = 16'($urandom());
        e.rebuild = $urandom_range(0, 99) < ev_pct;
        e.tracker_hit = $urandom_range(0, 99) < ev_pct;
        e.tracker_miss = $urandom_range(0, 99) < ev_pct;
        e.read_timeout = $urandom_range(0, 99) < ev_pct;
        e.prog_cpl = $urandom_range(0, 99) < ev_pct;
        e.prog_status = prog_status_e'($urandom_range(0, SpecProgStatuses - 1));
        e.refresh = $urandom_range(0, 99) < ev_pct;
        e.refresh_reason = refresh_reason_e'($urandom_range(0, 1));
        e.refresh_lost = $urandom_range(0, 99) < ev_pct ? 13'($urandom()) : '0;
        e.erase = $urandom_range(0, 99) < ev_pct;
        e.adapt.added = $urandom_range(0, 99) < ev_pct;
        e.adapt.dropped = $urandom_range(0, 99) < ev_pct ? 3'($urandom_range(1, 5)) : '0;
        e.adapt.update = $urandom_range(0, 99) < ev_pct;
      end
      EvAll: begin
        e = '1;
        e.status = StatusOk;
        e.step = step_e'(cycle % 7);
        e.prog_status = prog_status_e'(cycle % SpecProgStatuses);
        e.hard_dec = cycle % 2 == 0;
        e.soft_dec = cycle % 2 == 1;
        e.iterations = 8'(cycle);
        e.corrected = 16'(cycle * 7);
        e.refresh_reason = refresh_reason_e'(cycle % 2);
      end
      EvHardMax, EvSoftMax: begin
        e.hard_dec   = ev_mode == EvHardMax;
        e.soft_dec   = ev_mode == EvSoftMax;
        e.iterations = '1;
        e.corrected  = '1;
      end
      EvOne: begin
        if ($urandom_range(0, 99) < ev_pct) begin
          unique case (ev_kind)
            0, 1, 2, 3, 4, 5: begin
              e.cpl = 1'b1;
              e.status = status_e'(ev_kind);
              e.step = step_e'($urandom_range(0, 7));
            end
            6: e.read = 1'b1;
            7: e.soft_read = 1'b1;
            8, 9: begin
              e.hard_dec   = ev_kind == 8;
              e.soft_dec   = ev_kind == 9;
              e.iterations = 8'($urandom());
              e.corrected  = 16'($urandom());
            end
            10: e.rebuild = 1'b1;
            11: e.tracker_hit = 1'b1;
            12: e.tracker_miss = 1'b1;
            13: e.read_timeout = 1'b1;
            14, 15, 16: begin
              e.prog_cpl = 1'b1;
              e.prog_status = prog_status_e'(ev_kind - 14);
            end
            17, 18: begin
              e.refresh = 1'b1;
              e.refresh_reason = refresh_reason_e'(ev_kind - 17);
            end
            19: e.refresh_lost = 13'($urandom_range(1, 8191));
            20: e.erase = 1'b1;
            21: e.adapt.added = 1'b1;
            22: e.adapt.dropped = 3'($urandom_range(1, 5));
            default: e.adapt.update = 1'b1;
          endcase
        end
      end
      default: ;
    endcase
    return e;
  endfunction

  // Drive one event set a cycle and count it, with a STAT_CLEAR applied at
  // the edge where pready_o rises, so the previous cycle's events survive it
  always @(negedge clk) begin
    longint unsigned add[NumCounters];
    if (!rst_n) begin
      stat = '0;
      foreach (model[k]) begin
        model[k] = 0;
        prev_add[k] = 0;
      end
    end else begin
      if (!ev_limited) begin
        stat = make_event();
      end else if (ev_left != 0) begin
        stat = make_event();
        ev_left--;
      end else begin
        stat = '0;
      end
      count_event(stat, add);
      if (stat != '0) begin
        events++;
      end
      if (clear_armed && pready) begin
        clear_armed = 1'b0;
        clear_cycle = cycle;
        foreach (model[k]) model[k] = prev_add[k];
      end
      foreach (model[k]) begin
        model[k] += add[k];
        if (model[k] > StatMax) begin
          model[k] = StatMax;
        end
        prev_add[k] = add[k];
      end
    end
  end

  task automatic check_counters(input string what);
    for (int unsigned k = 0; k < NumCounters; k++) begin
      expect_read(counter_addr(k), 32'(model[k]), $sformatf("%s, counter %0d", what, k));
    end
  endtask

  // Stop the events and let the last ones land
  task automatic events_off();
    ev_mode = EvNone;
    repeat (3) @(negedge clk);
  endtask

  // Present exactly the given number of event cycles
  task automatic run_events(input ev_mode_e mode, input int unsigned count);
    ev_mode = mode;
    ev_left = count;
    ev_limited = 1'b1;
    while (ev_left != 0) @(negedge clk);
    ev_limited = 1'b0;
    events_off();
  endtask

  // Count the tracker clear pulses
  int unsigned clear_pulses = 0;
  bit clear_last = 1'b0;

  always @(negedge clk) begin
    if (rst_n && trk_clear) begin
      clear_pulses++;
      tb_check(!clear_last, "trk_clear_o is a one-cycle pulse");
    end
    clear_last = rst_n && trk_clear;
  end

  // Monitor status, from a model of the sweep or forced by a test
  bit sweep_auto = 1'b1;
  bit status_random = 1'b0;
  logic sweep_model;
  int unsigned sweep_left;
  logic sweep_forced = 1'b0;
  logic [SenseCountW-1:0] floor_value = '0;
  logic [31:0] status_ring[256];

  assign health_status = '{
          sweep_busy: sweep_auto ? sweep_model : sweep_forced,
          floor_max: floor_value
      };

  // Adaptation unit: its status follows the monitor's sweep model, and its bin
  // window answers two cycles after each access with the zero bins of reset
  logic [10:0] bin_addr;
  logic [1:0] adapt_due;
  reg_rsp_t adapt_answer;

  assign adapt_status = '{
          sweep_busy: health_status.sweep_busy,
          update_busy: 1'b0,
          queued: '0,
          last_key: '0
      };
  assign adapt_rsp_valid = adapt_due[1];
  assign adapt_rsp = adapt_answer;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bin_addr <= '0;
      adapt_due <= '0;
      adapt_answer <= '0;
    end else begin
      adapt_due <= {adapt_due[0], adapt_req_valid};
      if (adapt_req_valid) begin
        adapt_answer <= '0;
        if (adapt_req.addr == KS_LDPC_ADAPT_BIN_ADDR_OFFSET) begin
          if (adapt_req.write) bin_addr <= adapt_req.wdata[10:0];
          else adapt_answer.rdata <= 32'(bin_addr);
        end else begin
          bin_addr <= bin_addr + 1'b1;
        end
      end
    end
  end

  // Sweep after reset and after every clear pulse
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sweep_model <= 1'b1;
      sweep_left  <= SweepCycles - 1;
    end else if (health_clear) begin
      sweep_model <= 1'b1;
      sweep_left  <= SweepCycles - 1;
    end else if (sweep_left != 0) begin
      sweep_left <= sweep_left - 1;
    end else begin
      sweep_model <= 1'b0;
    end
  end

  // Change every status field each cycle when asked
  always @(negedge clk) begin
    if (status_random) begin
      sweep_forced = chance(50);
      walk_busy = chance(50);
      floor_value = chance(20) ? '1 : SenseCountW'($urandom());
    end
  end

  // Keep the HEALTH_STATUS word of each recent cycle as the flops see it
  always @(posedge clk) begin
    status_ring[cycle%256] = {4'b0, floor_value, 6'b0, walk_busy, health_status.sweep_busy};
  end

  function automatic logic [31:0] status_at(input longint unsigned at);
    return status_ring[at%256];
  endfunction

  // First cycle of each APB access phase
  longint unsigned access_start = 0;
  bit in_access = 1'b0;

  always @(posedge clk) begin
    if (psel && penable && !in_access) begin
      access_start = cycle;
    end
    in_access = psel && penable;
  end

  // Count the health clear pulses
  int unsigned health_pulses = 0;
  longint unsigned health_pulse_cycle = 0;
  bit health_clear_last = 1'b0;

  always @(posedge clk) begin
    if (rst_n && health_clear) begin
      health_pulses++;
      health_pulse_cycle = cycle;
      tb_check(!health_clear_last, "health_clear_o is a one-cycle pulse");
    end
    health_clear_last = rst_n && health_clear;
  end

  // Record every erase transfer with its first valid cycle
  typedef struct {
    health_erase_t   value;
    longint unsigned start;
    longint unsigned taken;
  } erase_record_t;

  erase_record_t erase_taken[$];
  bit erase_active = 1'b0;
  longint unsigned erase_start = 0;
  health_erase_t erase_first;

  always @(posedge clk) begin
    if (!rst_n) begin
      erase_active = 1'b0;
    end else if (erase_valid) begin
      if (!erase_active) begin
        erase_active = 1'b1;
        erase_start  = cycle;
        erase_first  = erase;
      end else if (erase !== erase_first) begin
        tb_fail("erase_o held while erase_ready_i is low");
      end
      if (erase_ready) begin
        erase_taken.push_back('{value: erase, start: erase_start, taken: cycle});
        erase_active = 1'b0;
      end
    end else if (erase_active) begin
      tb_fail("erase_valid_o held until its transfer");
      erase_active = 1'b0;
    end
  end

  // Hold erase_ready_i low for the first erase_stall cycles of each erase,
  // and toggle it at random while no erase is offered
  int unsigned erase_stall = 0;
  int unsigned stall_done = 0;

  always @(negedge clk) begin
    if (!rst_n || !erase_valid) begin
      stall_done  = 0;
      erase_ready = chance(50);
    end else if (stall_done < erase_stall) begin
      erase_ready = 1'b0;
      stall_done++;
    end else begin
      erase_ready = 1'b1;
    end
  end

  // Health register words as the specification lays them out
  logic [31:0] health_words[NumHealthWords];

  always @(negedge clk) begin
    if (!rst_n) begin
      health_words = HealthWordReset;
    end
  end

  function automatic health_cfg_t cfg_from_words(input logic [31:0] words[NumHealthWords]);
    health_cfg_t value;
    value.enable = words[0][0];
    value.rd_thresh = words[1][19:0];
    value.ret_thresh = words[2][15:0];
    for (int unsigned k = 0; k < 4; k++) begin
      value.step_weight[k]   = words[3][8*k+:8];
      value.step_weight[k+4] = words[4][8*k+:8];
    end
    value.corr_weight = words[5][7:0];
    value.iter_weight = words[5][15:8];
    value.neg_weight  = words[5][23:16];
    value.unc_weight  = words[5][31:24];
    return value;
  endfunction

  // Read every register of the header and compare with its reset value
  task automatic check_reset_values(input string what);
    for (int unsigned i = 0; i < NumRegs; i++) begin
      expect_read(RegOffset[i], RegReset[i], $sformatf("%s %s", what, RegName[i]));
    end
  endtask

  // Settings driven on the ports after reset
  task automatic check_reset_ports();
    tb_check(
        soft_cfg.max_iter == 8'(get(
        KS_LDPC_SOFT_CTRL_RESET, KS_LDPC_SOFT_CTRL_MAX_ITER_MASK, KS_LDPC_SOFT_CTRL_MAX_ITER_SHIFT
        )) && soft_cfg.norm == 5'(get(
        KS_LDPC_SOFT_CTRL_RESET, KS_LDPC_SOFT_CTRL_NORM_MASK, KS_LDPC_SOFT_CTRL_NORM_SHIFT)),
        "soft_cfg_o at reset");
    tb_check(
        rec_cfg.read_budget == 4'(KS_LDPC_READ_BUDGET_RESET) &&
              rec_cfg.retry_count == 4'(KS_LDPC_RETRY_COUNT_RESET) &&
              rec_cfg.valley_max == 4'(get(
        KS_LDPC_VALLEY_CTRL_RESET, KS_LDPC_VALLEY_CTRL_MAX_MASK, KS_LDPC_VALLEY_CTRL_MAX_SHIFT
        )) && rec_cfg.valley_step == 8'(get(
        KS_LDPC_VALLEY_CTRL_RESET, KS_LDPC_VALLEY_CTRL_STEP_MASK, KS_LDPC_VALLEY_CTRL_STEP_SHIFT
        )) && rec_cfg.score_sel == score_sel_e'(get(
        KS_LDPC_VALLEY_CTRL_RESET, KS_LDPC_VALLEY_CTRL_SCORE_MASK, KS_LDPC_VALLEY_CTRL_SCORE_SHIFT
        )) && rec_cfg.offset_min == 8'(KS_LDPC_VALLEY_RANGE_RESET) &&
            rec_cfg.offset_max == 8'(KS_LDPC_VALLEY_RANGE_RESET >> 8) && rec_cfg.per_die == 4
            '(KS_LDPC_RECOVERY_PER_DIE_RESET) && rec_cfg.soft_strobes == 3'(KS_LDPC_SOFT_READ_RESET)
            && rec_cfg.soft_spacing == 4'(KS_LDPC_SOFT_READ_RESET >> 8) && rec_cfg.retry == '0,
        "rec_cfg_o at reset");
    tb_check(
        trk_cfg.enable == KS_LDPC_TRACKER_CTRL_RESET[0] &&
              trk_cfg.wl_bits == 5'(KS_LDPC_TRACKER_SPLIT_RESET) &&
              trk_cfg.group_shift == 5'(KS_LDPC_TRACKER_SPLIT_RESET >> 8) && !trk_clear,
        "trk_cfg_o at reset");
    tb_check(health_cfg == cfg_from_words(HealthWordReset) && !health_clear && !erase_valid,
             "health_cfg_o at reset, no clear and no erase");
  endtask

  // Write legal values to every new register and read them back
  task automatic test_readback();
    $display("[%0d] read-back of the new registers", cycle);
    for (int round = 0; round < 24; round++) begin
      logic [31:0] value;
      logic [31:0] reserved;
      int unsigned a;
      int unsigned b;
      int signed low;
      int signed high;
      reserved = $urandom();

      // The first two rounds write the ends of each range
      a = round == 0 ? 0 : round == 1 ? 255 : $urandom_range(0, 255);
      b = round == 0 ? 0 : round == 1 ? KS_LDPC_SOFT_CTRL_NORM_MAX : $urandom_range(0, 16);
      value = put(a, KS_LDPC_SOFT_CTRL_MAX_ITER_MASK, KS_LDPC_SOFT_CTRL_MAX_ITER_SHIFT) |
          put(b, KS_LDPC_SOFT_CTRL_NORM_MASK, KS_LDPC_SOFT_CTRL_NORM_SHIFT);
      reg_write(
          KS_LDPC_SOFT_CTRL_OFFSET,
          value | (reserved & ~(KS_LDPC_SOFT_CTRL_MAX_ITER_MASK | KS_LDPC_SOFT_CTRL_NORM_MASK)));
      expect_read(KS_LDPC_SOFT_CTRL_OFFSET, value, "SOFT_CTRL");
      tb_check(soft_cfg.max_iter == 8'(a) && soft_cfg.norm == 5'(b),
               "soft_cfg_o follows SOFT_CTRL");

      a = round == 0 ? 1 : round == 1 ? KS_LDPC_READ_BUDGET_READS_MAX : $urandom_range(1, 12);
      reg_write(KS_LDPC_READ_BUDGET_OFFSET, a | (reserved & ~KS_LDPC_READ_BUDGET_READS_MASK));
      expect_read(KS_LDPC_READ_BUDGET_OFFSET, a, "READ_BUDGET");
      tb_check(rec_cfg.read_budget == 4'(a), "rec_cfg_o.read_budget");

      a = round == 0 ? 0 : round == 1 ? KS_LDPC_RETRY_COUNT_ENTRIES_MAX : $urandom_range(0, 8);
      reg_write(KS_LDPC_RETRY_COUNT_OFFSET, a | (reserved & ~KS_LDPC_RETRY_COUNT_ENTRIES_MASK));
      expect_read(KS_LDPC_RETRY_COUNT_OFFSET, a, "RETRY_COUNT");
      tb_check(rec_cfg.retry_count == 4'(a), "rec_cfg_o.retry_count");

      a = round == 0 ? 1 : round == 1 ? KS_LDPC_VALLEY_CTRL_STEP_MAX : $urandom_range(1, 127);
      b = $urandom_range(0, 15);
      value = put(b, KS_LDPC_VALLEY_CTRL_MAX_MASK, KS_LDPC_VALLEY_CTRL_MAX_SHIFT) |
          put(a, KS_LDPC_VALLEY_CTRL_STEP_MASK, KS_LDPC_VALLEY_CTRL_STEP_SHIFT) |
          put(round % 2, KS_LDPC_VALLEY_CTRL_SCORE_MASK, KS_LDPC_VALLEY_CTRL_SCORE_SHIFT);
      reg_write(KS_LDPC_VALLEY_CTRL_OFFSET, value | (reserved & 32'hFFFE_00F0));
      expect_read(KS_LDPC_VALLEY_CTRL_OFFSET, value, "VALLEY_CTRL");
      tb_check(
          rec_cfg.valley_max == 4'(b) && rec_cfg.valley_step == 8'(a) &&
                rec_cfg.score_sel == score_sel_e'(round % 2),
          "rec_cfg_o valley fields");

      low = round == 0 ? -128 : round == 1 ? 5 : $urandom_range(0, 255) - 128;
      high = round == 0 ? 127 : round == 1 ? 5 : $urandom_range(low + 128, 255) - 128;
      value = put(8'(low), KS_LDPC_VALLEY_RANGE_MIN_MASK, KS_LDPC_VALLEY_RANGE_MIN_SHIFT) |
          put(8'(high), KS_LDPC_VALLEY_RANGE_MAX_MASK, KS_LDPC_VALLEY_RANGE_MAX_SHIFT);
      reg_write(KS_LDPC_VALLEY_RANGE_OFFSET, value | (reserved & 32'hFFFF_0000));
      expect_read(KS_LDPC_VALLEY_RANGE_OFFSET, value, "VALLEY_RANGE");
      tb_check(int'(rec_cfg.offset_min) == low && int'(rec_cfg.offset_max) == high,
               "rec_cfg_o offset range");

      a = round == 0 ? 1 : round == 1 ? 15 : $urandom_range(1, 15);
      reg_write(KS_LDPC_RECOVERY_PER_DIE_OFFSET, a | (reserved & 32'hFFFF_FFF0));
      expect_read(KS_LDPC_RECOVERY_PER_DIE_OFFSET, a, "RECOVERY_PER_DIE");
      tb_check(rec_cfg.per_die == 4'(a), "rec_cfg_o.per_die");

      a = round % 2 == 0 ? 3 : 7;
      b = $urandom_range(0, 15);
      value = put(a, KS_LDPC_SOFT_READ_STROBES_MASK, KS_LDPC_SOFT_READ_STROBES_SHIFT) |
          put(b, KS_LDPC_SOFT_READ_SPACING_MASK, KS_LDPC_SOFT_READ_SPACING_SHIFT);
      reg_write(KS_LDPC_SOFT_READ_OFFSET, value | (reserved & 32'hFFFF_F0F8));
      expect_read(KS_LDPC_SOFT_READ_OFFSET, value, "SOFT_READ");
      tb_check(rec_cfg.soft_strobes == 3'(a) && rec_cfg.soft_spacing == 4'(b),
               "rec_cfg_o soft read fields");

      a = round == 0 ? 0 : round == 1 ? KS_LDPC_TRACKER_SPLIT_WL_BITS_MAX : $urandom_range(0, 23);
      b = round == 0 ? 0 : $urandom_range(0, a);
      value = put(a, KS_LDPC_TRACKER_SPLIT_WL_BITS_MASK, KS_LDPC_TRACKER_SPLIT_WL_BITS_SHIFT) |
          put(b, KS_LDPC_TRACKER_SPLIT_GROUP_SHIFT_MASK, KS_LDPC_TRACKER_SPLIT_GROUP_SHIFT_SHIFT);
      reg_write(KS_LDPC_TRACKER_SPLIT_OFFSET, value | (reserved & 32'hFFFF_E0E0));
      expect_read(KS_LDPC_TRACKER_SPLIT_OFFSET, value, "TRACKER_SPLIT");
      tb_check(trk_cfg.wl_bits == 5'(a) && trk_cfg.group_shift == 5'(b), "trk_cfg_o split fields");

      a = round % 2;
      reg_write(KS_LDPC_TRACKER_CTRL_OFFSET, a | (reserved & 32'hFFFF_FFFC));
      expect_read(KS_LDPC_TRACKER_CTRL_OFFSET, a, "TRACKER_CTRL");
      tb_check(trk_cfg.enable == a[0], "trk_cfg_o.enable");
    end

    // Fill the retry table and check each entry on the port
    begin
      logic [31:0] table_value[KS_LDPC_RETRY_TABLE_COUNT];
      for (int unsigned i = 0; i < KS_LDPC_RETRY_TABLE_COUNT; i++) begin
        table_value[i] = $urandom();
        reg_write(ApbAddrW'(KS_LDPC_RETRY_TABLE_OFFSET + 4 * i), table_value[i]);
      end
      for (int unsigned i = 0; i < KS_LDPC_RETRY_TABLE_COUNT; i++) begin
        int unsigned page;
        int unsigned entry;
        page  = i / KS_LDPC_RETRY_TABLE_PAGE_ENTRIES;
        entry = i % KS_LDPC_RETRY_TABLE_PAGE_ENTRIES;
        expect_read(ApbAddrW'(KS_LDPC_RETRY_TABLE_OFFSET + 4 * i), table_value[i], "RETRY_TABLE");
        tb_check(rec_cfg.retry[page][entry][0] == 8'(get(
                 table_value[i], KS_LDPC_RETRY_TABLE_OFFSET0_MASK, KS_LDPC_RETRY_TABLE_OFFSET0_SHIFT
                 )) && rec_cfg.retry[page][entry][1] == 8'(get(
                 table_value[i], KS_LDPC_RETRY_TABLE_OFFSET1_MASK, KS_LDPC_RETRY_TABLE_OFFSET1_SHIFT
                 )) && rec_cfg.retry[page][entry][2] == 8'(get(
                 table_value[i], KS_LDPC_RETRY_TABLE_OFFSET2_MASK, KS_LDPC_RETRY_TABLE_OFFSET2_SHIFT
                 )) && rec_cfg.retry[page][entry][3] == 8'(get(
                 table_value[i], KS_LDPC_RETRY_TABLE_OFFSET3_MASK, KS_LDPC_RETRY_TABLE_OFFSET3_SHIFT
                 )), $sformatf("rec_cfg_o.retry page %0d entry %0d", page, entry));
      end
    end
  endtask

  // Refused values, read-only writes and unmapped addresses
  task automatic test_refusals();
    logic [31:0] data;
    bit error;
    logic [ApbAddrW-1:0] unmapped[20] = '{
        12'h058,
        12'h05C,
        12'h0B8,
        12'h0BC,
        12'h0CC,
        12'h1A8,
        12'h318,
        12'h31C,
        12'h33C,
        12'h368,
        12'h36C,
        12'h372,
        12'h37C,
        12'h39C,
        12'h3A0,
        12'h0D2,
        12'h0F0,
        12'h3EC,
        12'h3F4,
        12'h3F2
    };

    $display("[%0d] refused values", cycle);
    expect_refused(KS_LDPC_SOFT_CTRL_OFFSET, put(
                   17, KS_LDPC_SOFT_CTRL_NORM_MASK, KS_LDPC_SOFT_CTRL_NORM_SHIFT),
                   KS_LDPC_ERR_APB_VALUE, "SOFT_CTRL norm 17");
    expect_refused(KS_LDPC_SOFT_CTRL_OFFSET, 32'hFFFF_FFFF, KS_LDPC_ERR_APB_VALUE,
                   "SOFT_CTRL norm 31");
    expect_refused(KS_LDPC_READ_BUDGET_OFFSET, 0, KS_LDPC_ERR_APB_VALUE, "READ_BUDGET 0");
    expect_refused(KS_LDPC_READ_BUDGET_OFFSET, 32'h10, KS_LDPC_ERR_APB_VALUE,
                   "READ_BUDGET 0 with reserved bits");
    expect_refused(KS_LDPC_READ_BUDGET_OFFSET, 13, KS_LDPC_ERR_APB_VALUE, "READ_BUDGET 13");
    expect_refused(KS_LDPC_READ_BUDGET_OFFSET, 15, KS_LDPC_ERR_APB_VALUE, "READ_BUDGET 15");
    expect_refused(KS_LDPC_RETRY_COUNT_OFFSET, 9, KS_LDPC_ERR_APB_VALUE, "RETRY_COUNT 9");
    expect_refused(KS_LDPC_RETRY_COUNT_OFFSET, 15, KS_LDPC_ERR_APB_VALUE, "RETRY_COUNT 15");
    expect_refused(KS_LDPC_VALLEY_CTRL_OFFSET, 32'h0001_0003, KS_LDPC_ERR_APB_VALUE,
                   "VALLEY_CTRL step 0");
    expect_refused(KS_LDPC_VALLEY_CTRL_OFFSET, 32'h0000_8005, KS_LDPC_ERR_APB_VALUE,
                   "VALLEY_CTRL step 128");
    expect_refused(KS_LDPC_VALLEY_CTRL_OFFSET, 32'h0001_FF05, KS_LDPC_ERR_APB_VALUE,
                   "VALLEY_CTRL step 255");
    expect_refused(KS_LDPC_VALLEY_RANGE_OFFSET, 32'h0000_0001, KS_LDPC_ERR_APB_VALUE,
                   "VALLEY_RANGE min 1 max 0");
    expect_refused(KS_LDPC_VALLEY_RANGE_OFFSET, 32'h0000_807F, KS_LDPC_ERR_APB_VALUE,
                   "VALLEY_RANGE min 127 max -128");
    expect_refused(KS_LDPC_VALLEY_RANGE_OFFSET, 32'h0000_FF00, KS_LDPC_ERR_APB_VALUE,
                   "VALLEY_RANGE min 0 max -1");
    expect_refused(KS_LDPC_RECOVERY_PER_DIE_OFFSET, 32'hFFFF_FFF0, KS_LDPC_ERR_APB_VALUE,
                   "RECOVERY_PER_DIE 0");
    for (int unsigned strobes = 0; strobes < 8; strobes++) begin
      if (strobes != 3 && strobes != 7) begin
        expect_refused(KS_LDPC_SOFT_READ_OFFSET, 32'h0000_0200 | strobes, KS_LDPC_ERR_APB_VALUE,
                       $sformatf("SOFT_READ strobes %0d", strobes));
      end
    end
    expect_refused(KS_LDPC_TRACKER_SPLIT_OFFSET, 24, KS_LDPC_ERR_APB_VALUE, "TRACKER_SPLIT 24");
    expect_refused(KS_LDPC_TRACKER_SPLIT_OFFSET, 31, KS_LDPC_ERR_APB_VALUE, "TRACKER_SPLIT 31");
    expect_refused(KS_LDPC_TRACKER_SPLIT_OFFSET, 32'h0000_0605, KS_LDPC_ERR_APB_VALUE,
                   "TRACKER_SPLIT group above wordline bits");
    expect_refused(KS_LDPC_TRACKER_SPLIT_OFFSET, 32'h0000_1F17, KS_LDPC_ERR_APB_VALUE,
                   "TRACKER_SPLIT group 31");

    expect_refused(KS_LDPC_ADAPT_WINDOW_OFFSET, 11, KS_LDPC_ERR_APB_VALUE, "ADAPT_WINDOW 11");
    expect_refused(KS_LDPC_ADAPT_WINDOW_OFFSET, 23, KS_LDPC_ERR_APB_VALUE, "ADAPT_WINDOW 23");
    expect_refused(KS_LDPC_ADAPT_WINDOW_OFFSET, 0, KS_LDPC_ERR_APB_VALUE, "ADAPT_WINDOW 0");

    $display("[%0d] read-only and unmapped addresses", cycle);
    expect_refused(KS_LDPC_ADAPT_STATUS_OFFSET, 32'h1, KS_LDPC_ERR_APB_READ_ONLY,
                   "ADAPT_STATUS write");
    expect_refused(KS_LDPC_ADAPT_BIN_DATA_OFFSET, $urandom(), KS_LDPC_ERR_APB_READ_ONLY,
                   "ADAPT_BIN_DATA write");
    expect_refused(KS_LDPC_TRACKER_STATUS_OFFSET, 32'h1, KS_LDPC_ERR_APB_READ_ONLY,
                   "TRACKER_STATUS write");
    expect_refused(KS_LDPC_PROF_STATUS_OFFSET, $urandom(), KS_LDPC_ERR_APB_READ_ONLY,
                   "PROF_STATUS write");
    expect_refused(KS_LDPC_PROF_VALID_OFFSET, $urandom(), KS_LDPC_ERR_APB_READ_ONLY,
                   "PROF_VALID write");
    expect_refused(KS_LDPC_PROF_ENCODABLE_OFFSET, 32'hFFFF_FFFF, KS_LDPC_ERR_APB_READ_ONLY,
                   "PROF_ENCODABLE write");
    for (int unsigned k = 0; k < NumCounters; k++) begin
      expect_refused(counter_addr(k), $urandom(), KS_LDPC_ERR_APB_READ_ONLY, $sformatf(
                     "counter %0d write", k));
    end
    foreach (unmapped[i]) begin
      apb(1'b0, unmapped[i], '0, data, error);
      tb_check(error && data == '0, $sformatf("read of unmapped 0x%03h refused", unmapped[i]));
      expect_log(KS_LDPC_ERR_APB_UNMAPPED, {12'b0, unmapped[i]}, "unmapped read");
      expect_refused(unmapped[i], $urandom(), KS_LDPC_ERR_APB_UNMAPPED, $sformatf(
                     "write of unmapped 0x%03h", unmapped[i]));
    end
    expect_read(KS_LDPC_STAT_CLEAR_OFFSET, '0, "STAT_CLEAR reads 0");
    expect_read(KS_LDPC_ERRLOG_STATUS_OFFSET, '0, "log empty after the refusals");
  endtask

  // Addresses, fields and values of the program path against the specification
  task automatic test_spec_figures();
    $display("[%0d] program path registers against the specification", cycle);
    check_constant("VERSION reset", KS_LDPC_VERSION_RESET, SpecVersion);
    for (int unsigned i = 0; i < NumRegs; i++) begin
      if (RegName[i] == "KS_LDPC_CAP2") begin
        check_constant("CAP2 reset of this build", RegReset[i], SpecCap2);
      end
    end
    check_constant("CAP2 PROGRAM field", KS_LDPC_CAP2_PROGRAM_MASK, 32'h0100_0000);
    check_constant("CAP2 PROGRAM shift", KS_LDPC_CAP2_PROGRAM_SHIFT, 24);
    check_constant("CAP2 HEALTH field", KS_LDPC_CAP2_HEALTH_MASK, 32'h0200_0000);
    check_constant("CAP2 HEALTH shift", KS_LDPC_CAP2_HEALTH_SHIFT, 25);
    check_constant("PROF_ENCODABLE offset", KS_LDPC_PROF_ENCODABLE_OFFSET, 32'(SpecProfEncodable));
    check_constant("PROF_ENCODABLE field", KS_LDPC_PROF_ENCODABLE_ENCODABLE_MASK,
                   SpecEncodableMask);
    check_constant("STAT_PROG_CPL offset", KS_LDPC_STAT_PROG_CPL_OFFSET, 32'(SpecStatProgCpl));
    check_constant("STAT_PROG_CPL count", KS_LDPC_STAT_PROG_CPL_COUNT, SpecProgStatuses);
    check_constant("ErrProgRead code", KS_LDPC_ERR_PROG_READ, 32'(SpecErrProgRead));
    check_constant("ErrDescriptor cause field", KS_LDPC_DESC_INFO_CAUSE_MASK, SpecCauseMask);
    check_constant("ErrDescriptor program field", KS_LDPC_DESC_INFO_PROGRAM_MASK, SpecProgramMask);
    check_constant("cause not encodable", KS_LDPC_DESC_CAUSE_NOT_ENCODABLE, SpecCauseNotEncodable);
    check_constant("ErrProgRead rresp field", KS_LDPC_PROG_READ_INFO_RRESP_MASK, SpecRrespMask);
    check_constant("program status READ_ERROR", KS_LDPC_PROG_STATUS_READ_ERROR,
                   SpecProgStatuses - 1);
    expect_read(KS_LDPC_VERSION_OFFSET, SpecVersion, "VERSION");
    expect_read(KS_LDPC_CAP2_OFFSET, SpecCap2, "CAP2");
    tb_check(get(SpecCap2, KS_LDPC_CAP2_PROGRAM_MASK, KS_LDPC_CAP2_PROGRAM_SHIFT) == 1,
             "CAP2.PROGRAM set");
  endtask

  // Write one profile load through the register file
  task automatic load_profile(input int unsigned p, input int unsigned mb, input int unsigned nb,
                              input int unsigned z, input logic [31:0] entries[$]);
    reg_write(KS_LDPC_PROF_GEOM_OFFSET, put(
              mb, KS_LDPC_PROF_GEOM_MB_MASK, KS_LDPC_PROF_GEOM_MB_SHIFT) | put(
              nb, KS_LDPC_PROF_GEOM_NB_MASK, KS_LDPC_PROF_GEOM_NB_SHIFT) | put(
              z, KS_LDPC_PROF_GEOM_Z_MASK, KS_LDPC_PROF_GEOM_Z_SHIFT));
    reg_write(KS_LDPC_PROF_CMD_OFFSET, put(
              p, KS_LDPC_PROF_CMD_PROFILE_MASK, KS_LDPC_PROF_CMD_PROFILE_SHIFT) | put(
              KS_LDPC_PROF_CMD_OPEN, KS_LDPC_PROF_CMD_CMD_MASK, KS_LDPC_PROF_CMD_CMD_SHIFT));
    foreach (entries[i]) begin
      reg_write(KS_LDPC_PROF_ENTRY_OFFSET, entries[i]);
    end
  endtask

  function automatic logic [31:0] entry(input int unsigned row, input int unsigned col,
                                        input int unsigned shift);
    return put(row, KS_LDPC_PROF_ENTRY_ROW_MASK, KS_LDPC_PROF_ENTRY_ROW_SHIFT) |
        put(col, KS_LDPC_PROF_ENTRY_COL_MASK, KS_LDPC_PROF_ENTRY_COL_SHIFT) |
        put(shift, KS_LDPC_PROF_ENTRY_SHIFT_MASK, KS_LDPC_PROF_ENTRY_SHIFT_SHIFT);
  endfunction

  // PROF_ENCODABLE through the register file, for a profile of the encoder's
  // parity structure (mb = 3, kb = 1, r = 1) and one with a shifted diagonal
  task automatic test_profile_window();
    logic [31:0] commit;
    logic [31:0] abort;
    logic [31:0] entries[$];
    $display("[%0d] PROF_ENCODABLE through the register file", cycle);
    commit = put(KS_LDPC_PROF_CMD_COMMIT, KS_LDPC_PROF_CMD_CMD_MASK, KS_LDPC_PROF_CMD_CMD_SHIFT);
    abort = put(KS_LDPC_PROF_CMD_ABORT, KS_LDPC_PROF_CMD_CMD_MASK, KS_LDPC_PROF_CMD_CMD_SHIFT);
    entries = '{
        entry(0, 0, 5),
        entry(0, 1, 7),
        entry(0, 2, 0),
        entry(1, 3, 0),
        entry(1, 1, 30),
        entry(1, 2, 0),
        entry(2, 0, 1),
        entry(2, 1, 7),
        entry(2, 3, 0)
    };
    load_profile(9, 3, 4, 32, entries);
    reg_write(KS_LDPC_PROF_CMD_OFFSET, commit);
    entries[5] = entry(1, 2, 3);
    load_profile(4, 3, 4, 32, entries);
    reg_write(KS_LDPC_PROF_CMD_OFFSET, commit);
    expect_read(KS_LDPC_PROF_VALID_OFFSET, put(
                (1 << 9) | (1 << 4), KS_LDPC_PROF_VALID_VALID_MASK, KS_LDPC_PROF_VALID_VALID_SHIFT),
                "PROF_VALID after two loads");
    expect_read(
        KS_LDPC_PROF_ENCODABLE_OFFSET, put(
        1 << 9, KS_LDPC_PROF_ENCODABLE_ENCODABLE_MASK, KS_LDPC_PROF_ENCODABLE_ENCODABLE_SHIFT),
        "PROF_ENCODABLE of profile 9 only");

    // Reopen the encodable profile, then abort the load
    entries.delete();
    load_profile(9, 3, 4, 32, entries);
    expect_read(KS_LDPC_PROF_ENCODABLE_OFFSET, '0, "PROF_ENCODABLE cleared by OPEN");
    reg_write(KS_LDPC_PROF_CMD_OFFSET, abort);
    expect_read(KS_LDPC_PROF_ENCODABLE_OFFSET, '0, "PROF_ENCODABLE clear after ABORT");
    expect_read(KS_LDPC_PROF_VALID_OFFSET, put(
                1 << 4, KS_LDPC_PROF_VALID_VALID_MASK, KS_LDPC_PROF_VALID_VALID_SHIFT),
                "PROF_VALID after the abort");
  endtask

  // The tracker clear pulse and the busy flag
  task automatic test_tracker();
    int unsigned pulses;
    $display("[%0d] tracker clear and status", cycle);
    pulses = clear_pulses;
    reg_write(KS_LDPC_TRACKER_CTRL_OFFSET, KS_LDPC_TRACKER_CTRL_CLEAR_MASK);
    repeat (3) @(negedge clk);
    tb_check(clear_pulses == pulses + 1, "one pulse for a CLEAR write");
    tb_check(!trk_cfg.enable, "ENABLE written with CLEAR");
    expect_read(KS_LDPC_TRACKER_CTRL_OFFSET, '0, "CLEAR reads 0");
    reg_write(KS_LDPC_TRACKER_CTRL_OFFSET, KS_LDPC_TRACKER_CTRL_ENABLE_MASK);
    reg_write(KS_LDPC_TRACKER_CTRL_OFFSET,
              KS_LDPC_TRACKER_CTRL_ENABLE_MASK | KS_LDPC_TRACKER_CTRL_CLEAR_MASK);
    reg_write(KS_LDPC_TRACKER_CTRL_OFFSET,
              KS_LDPC_TRACKER_CTRL_ENABLE_MASK | KS_LDPC_TRACKER_CTRL_CLEAR_MASK);
    repeat (3) @(negedge clk);
    tb_check(clear_pulses == pulses + 3, "one pulse per CLEAR write, none without");
    tb_check(trk_cfg.enable, "ENABLE kept by a CLEAR write");
    trk_busy = 1'b1;
    expect_read(KS_LDPC_TRACKER_STATUS_OFFSET, KS_LDPC_TRACKER_STATUS_BUSY_MASK, "BUSY set");
    trk_busy = 1'b0;
    expect_read(KS_LDPC_TRACKER_STATUS_OFFSET, '0, "BUSY clear");
  endtask

  // Counters per event kind, mixed, saturated and cleared
  task automatic test_statistics();
    $display("[%0d] statistics: one event kind at a time", cycle);
    ev_pct = 60;
    for (int unsigned kind = 0; kind < NumKinds; kind++) begin
      ev_kind = kind;
      ev_mode = EvOne;
      repeat ($urandom_range(5, 40)) @(negedge clk);
      events_off();
      check_counters($sformatf("kind %0d", kind));
    end

    $display("[%0d] statistics: random events while reading", cycle);
    for (int unsigned pct = 10; pct <= 90; pct += 40) begin
      ev_pct  = pct;
      ev_mode = EvRandom;
      for (int unsigned k = 0; k < 20; k++) begin
        logic [31:0] data;
        reg_read(counter_addr($urandom_range(0, NumCounters - 1)), data);
      end
      events_off();
      check_counters($sformatf("random events at %0d%%", pct));
    end

    $display("[%0d] statistics: clear against increments of the same cycle", cycle);
    for (int unsigned round = 0; round < 4; round++) begin
      logic [31:0] rdata;
      bit error;
      ev_mode = round % 2 == 0 ? EvAll : EvRandom;
      ev_pct  = 70;
      repeat ($urandom_range(3, 30)) @(negedge clk);
      clear_armed = 1'b1;
      apb(1'b1, KS_LDPC_STAT_CLEAR_OFFSET, KS_LDPC_STAT_CLEAR_ALL_MASK, rdata, error);
      repeat (round * 3) @(negedge clk);
      events_off();
      tb_check(!error && !clear_armed && clear_cycle == ready_cycle, "STAT_CLEAR write");
      check_counters($sformatf("clear round %0d", round));
    end

    // A write of 0 clears nothing
    ev_mode = EvAll;
    repeat (10) @(negedge clk);
    events_off();
    reg_write(KS_LDPC_STAT_CLEAR_OFFSET, ~KS_LDPC_STAT_CLEAR_ALL_MASK);
    check_counters("STAT_CLEAR write of 0");

    // Reach saturation of the sums with the largest values, one event a cycle
    $display("[%0d] statistics: corrected-bit sums to saturation", cycle);
    reg_write(KS_LDPC_STAT_CLEAR_OFFSET, KS_LDPC_STAT_CLEAR_ALL_MASK);
    repeat (3) @(negedge clk);
    foreach (model[k]) model[k] = 0;
    for (int unsigned mode = 0; mode < 2; mode++) begin
      ev_mode_e max_mode;
      max_mode = mode == 0 ? EvHardMax : EvSoftMax;
      run_events(max_mode, 65536);
      check_counters("one event short of the largest sum");
      tb_check(model[ReadsIdx+3+2*mode] == 32'hFFFF_0000, "65536 events of 0xFFFF");
      run_events(max_mode, 1);
      check_counters("largest sum reached");
      tb_check(model[ReadsIdx+3+2*mode] == StatMax, "65537 events of 0xFFFF");
      run_events(max_mode, 2);
      check_counters("sum held at its largest value");
    end

    // Preset every counter near its end through the flops, a test-only shortcut
    $display("[%0d] statistics: counters preset near saturation", cycle);
    for (int unsigned round = 0; round < 2; round++) begin
      @(negedge clk);
      for (int unsigned k = 0; k < NumCounters; k++) begin
        u_regs.u_stat.count_q[k] = StatMax - 32'd40;
      end
      foreach (model[k]) model[k] = StatMax - 32'd40;
      ev_mode = round == 0 ? EvAll : EvRandom;
      ev_pct  = 90;
      repeat (60) @(negedge clk);
      events_off();
      check_counters($sformatf("preset round %0d", round));
    end
    reg_write(KS_LDPC_STAT_CLEAR_OFFSET, KS_LDPC_STAT_CLEAR_ALL_MASK);
    foreach (model[k]) model[k] = 0;
    check_counters("cleared after saturation");
  endtask

  // Present one entry from every source in one cycle, with the register
  // file's own entry for an unmapped read in that cycle too
  task automatic log_all_sources(input logic [11:0] unmapped_addr);
    logic [31:0] data;
    bit error;
    fork
      apb(1'b0, unmapped_addr, '0, data, error);
      begin
        repeat (2) @(negedge clk);
        for (int unsigned s = 0; s < NumErrSources; s++) begin
          src_valid[s] = 1'b1;
          src_err[s]   = '{code: ErrStaleBeat, info: ErrInfoW'(24'h5A0000 | s)};
        end

        // Log the encoder's own kinds of entry as source 6
        src_err[EncoderSource] = '{
            code: err_code_e'(KS_LDPC_ERR_DESCRIPTOR),
            info:
            ErrInfoW
            '(
            put
            (
                32'h1234, KS_LDPC_DESC_INFO_TAG_MASK, KS_LDPC_DESC_INFO_TAG_SHIFT
            ) |
            put
            (
                KS_LDPC_DESC_CAUSE_NOT_ENCODABLE,
                KS_LDPC_DESC_INFO_CAUSE_MASK,
                KS_LDPC_DESC_INFO_CAUSE_SHIFT
            ) |
            KS_LDPC_DESC_INFO_PROGRAM_MASK
            )
        };
        @(negedge clk);
        src_valid = '0;
      end
    join
    tb_check(error, $sformatf("unmapped read of 0x%03h beside the sources", unmapped_addr));
  endtask

  // Entries of every source in one cycle are logged in source order
  task automatic test_log_order();
    logic [31:0] want;
    $display("[%0d] error log order of %0d sources and the register file", cycle, NumErrSources);
    log_all_sources(12'h37C);
    repeat (3) @(negedge clk);
    expect_read(KS_LDPC_ERRLOG_STATUS_OFFSET, NumErrSources + 1, "entries held");
    for (int unsigned s = 0; s < NumErrSources; s++) begin
      if (s == EncoderSource) begin
        expect_log(KS_LDPC_ERR_DESCRIPTOR, 24'h0D_1234, "encoder source, program cause 5");
      end else begin
        expect_log(KS_LDPC_ERR_STALE_BEAT, 24'h5A0000 | 24'(s), $sformatf("source %0d", s));
      end
    end
    expect_log(KS_LDPC_ERR_APB_UNMAPPED, 24'h00037C, "register file entry last");

    // Leave room for three, so the first three sources are kept
    $display("[%0d] error log with room for three of %0d entries", cycle, NumErrSources + 1);
    for (int unsigned k = 0; k < LogDepth - 3; k++) begin
      @(negedge clk);
      src_valid[0] = 1'b1;
      src_err[0]   = '{code: ErrProgRead, info: ErrInfoW'(k)};
    end
    @(negedge clk);
    src_valid = '0;
    log_all_sources(12'h058);
    repeat (3) @(negedge clk);
    want = put(LogDepth, KS_LDPC_ERRLOG_STATUS_HELD_MASK, KS_LDPC_ERRLOG_STATUS_HELD_SHIFT) |
        put(NumErrSources - 2, KS_LDPC_ERRLOG_STATUS_LOST_MASK, KS_LDPC_ERRLOG_STATUS_LOST_SHIFT);
    expect_read(KS_LDPC_ERRLOG_STATUS_OFFSET, want, "log full, the last five entries lost");
    for (int unsigned k = 0; k < LogDepth - 3; k++) begin
      expect_log(KS_LDPC_ERR_PROG_READ, 24'(k), "filler entry");
    end
    for (int unsigned s = 0; s < 3; s++) begin
      expect_log(KS_LDPC_ERR_STALE_BEAT, 24'h5A0000 | 24'(s), $sformatf("kept source %0d", s));
    end
    expect_read(KS_LDPC_ERRLOG_STATUS_OFFSET, '0, "log empty");
    reg_write(KS_LDPC_IRQ_STATUS_OFFSET, KS_LDPC_IRQ_LOG_ADDED | KS_LDPC_IRQ_LOG_OVERFLOW);
  endtask

  // Reset under traffic, then an access in the first cycle after reset
  task automatic test_reset();
    logic [31:0] data;
    bit error;
    $display("[%0d] reset under traffic", cycle);
    reg_write(KS_LDPC_READ_BUDGET_OFFSET, 3);
    reg_write(KS_LDPC_RETRY_TABLE_OFFSET, 32'h1234_5678);
    ev_mode = EvAll;
    repeat (20) @(negedge clk);
    fork
      begin
        apb(1'b1, KS_LDPC_SOFT_CTRL_OFFSET, 32'h0000_0105, data, error);
      end
      begin
        @(negedge clk);
        u_reset.enter();
      end
    join_any
    disable fork;
    psel = 1'b0;
    penable = 1'b0;
    ev_mode = EvNone;
    repeat (3) @(negedge clk);
    tb_check(!pready && !trk_clear && !prof_req_valid && !irq, "outputs idle in reset");
    u_reset.release_now();
    check_reset_values("after reset");
    check_reset_ports();
  endtask

  // Health register figures of the header against the specification
  task automatic test_health_figures();
    $display("[%0d] health registers of the header against the specification", cycle);
    check_constant("HEALTH_CTRL offset", KS_LDPC_HEALTH_CTRL_OFFSET, 32'(SpecHealthCtrl));
    check_constant("HEALTH_STATUS offset", KS_LDPC_HEALTH_STATUS_OFFSET, 32'(SpecHealthStatus));
    check_constant("HEALTH_RD_THRESH offset", KS_LDPC_HEALTH_RD_THRESH_OFFSET,
                   32'(SpecHealthRdThresh));
    check_constant("HEALTH_RET_THRESH offset", KS_LDPC_HEALTH_RET_THRESH_OFFSET,
                   32'(SpecHealthRetThresh));
    check_constant("HEALTH_STEP_W0 offset", KS_LDPC_HEALTH_STEP_W0_OFFSET, 32'(SpecHealthStepW0));
    check_constant("HEALTH_STEP_W1 offset", KS_LDPC_HEALTH_STEP_W1_OFFSET, 32'(SpecHealthStepW1));
    check_constant("HEALTH_TERM_W offset", KS_LDPC_HEALTH_TERM_W_OFFSET, 32'(SpecHealthTermW));
    check_constant("HEALTH_ERASE offset", KS_LDPC_HEALTH_ERASE_OFFSET, 32'(SpecHealthErase));
    check_constant("HEALTH_CTRL reset", KS_LDPC_HEALTH_CTRL_RESET, HealthWordReset[0]);
    check_constant("HEALTH_RD_THRESH reset", KS_LDPC_HEALTH_RD_THRESH_RESET, HealthWordReset[1]);
    check_constant("HEALTH_RET_THRESH reset", KS_LDPC_HEALTH_RET_THRESH_RESET, HealthWordReset[2]);
    check_constant("HEALTH_STEP_W0 reset", KS_LDPC_HEALTH_STEP_W0_RESET, HealthWordReset[3]);
    check_constant("HEALTH_STEP_W1 reset", KS_LDPC_HEALTH_STEP_W1_RESET, HealthWordReset[4]);
    check_constant("HEALTH_TERM_W reset", KS_LDPC_HEALTH_TERM_W_RESET, HealthWordReset[5]);
    check_constant("HEALTH_STATUS reset", KS_LDPC_HEALTH_STATUS_RESET, SpecHealthStatusReset);
    check_constant("HEALTH_CTRL CLEAR", KS_LDPC_HEALTH_CTRL_CLEAR_MASK, SpecClearBit);
    check_constant("HEALTH_RD_THRESH field", KS_LDPC_HEALTH_RD_THRESH_SENSES_MASK,
                   HealthWordMask[1]);
    check_constant("HEALTH_RET_THRESH field", KS_LDPC_HEALTH_RET_THRESH_SCORE_MASK,
                   HealthWordMask[2]);
    check_constant("HEALTH_STATUS FLOOR field", KS_LDPC_HEALTH_STATUS_FLOOR_MASK, 32'h0FFF_FF00);
    check_constant("HEALTH_STATUS WALK field", KS_LDPC_HEALTH_STATUS_WALK_MASK, 32'h0000_0002);
    check_constant("HEALTH_ERASE DIE field", KS_LDPC_HEALTH_ERASE_DIE_MASK, 32'h0000_007F);
    check_constant("HEALTH_ERASE BLOCK field", KS_LDPC_HEALTH_ERASE_BLOCK_MASK, 32'hFFFF_FF00);
    check_constant("HEALTH_TERM_W UNC field", KS_LDPC_HEALTH_TERM_W_UNC_MASK, 32'hFF00_0000);
    check_constant("STAT_REFRESH_RD offset", KS_LDPC_STAT_REFRESH_RD_OFFSET,
                   32'(SpecStatRefreshRd));
    check_constant("STAT_ERASES offset", KS_LDPC_STAT_ERASES_OFFSET, 32'(SpecStatRefreshRd) + 12);
  endtask

  // Write one health word and check its read-back and the port in the pulse cycle
  task automatic write_health_word(input int unsigned index, input logic [31:0] value,
                                   input bit pulse_expected, input string what);
    logic [31:0] rdata;
    bit error;
    health_cfg_t old_cfg;
    int unsigned pulses;
    cfg_t cfg_before;
    rec_cfg_t rec_before;
    trk_cfg_t trk_before;

    old_cfg = cfg_from_words(health_words);
    pulses = health_pulses;
    cfg_before = cfg;
    rec_before = rec_cfg;
    trk_before = trk_cfg;
    apb(1'b1, HealthWordAddr[index], value, rdata, error);
    health_words[index] = value & HealthWordMask[index];
    tb_check(!error, $sformatf("%s: write of 0x%08h accepted", what, value));
    tb_check(ready_cycle == access_start + 2, $sformatf("%s: two wait states", what));
    tb_check(health_before_ready == old_cfg, $sformatf(
             "%s: health_cfg_o unchanged before pready_o", what));
    tb_check(health_at_ready == cfg_from_words(health_words), $sformatf(
             "%s: health_cfg_o in the pready_o cycle", what));
    tb_check(cfg == cfg_before && rec_cfg == rec_before && trk_cfg == trk_before, $sformatf(
             "%s: other settings unchanged", what));
    if (pulse_expected) begin
      tb_check(health_pulses == pulses + 1 && health_pulse_cycle == ready_cycle, $sformatf(
               "%s: one clear pulse in the pready_o cycle", what));
    end else begin
      tb_check(health_pulses == pulses, $sformatf("%s: no clear pulse", what));
    end
  endtask

  // Read-back, reserved bits and the settings port of every health word
  task automatic test_health_readback();
    $display("[%0d] health registers: read-back, reserved bits and health_cfg_o", cycle);
    sweep_auto   = 1'b0;
    sweep_forced = 1'b1;
    for (int unsigned round = 0; round < 24; round++) begin
      for (int unsigned index = 0; index < NumHealthWords; index++) begin
        logic [31:0] value;
        value = round == 0 ? '0 : round == 1 ? '1 : $urandom();
        write_health_word(index, value, 1'b0, $sformatf(
                          "health word 0x%03h round %0d", HealthWordAddr[index], round));
        expect_read(HealthWordAddr[index], health_words[index], "read-back with reserved bits 0");
      end
    end
    for (int unsigned index = 0; index < NumHealthWords; index++) begin
      write_health_word(index, HealthWordReset[index], 1'b0, "health word back to reset");
    end

    // Read the write-only erase register and refuse a status write
    begin
      int unsigned taken;
      taken = erase_taken.size();
      expect_read(SpecHealthErase, '0, "HEALTH_ERASE reads 0");
      tb_check(erase_taken.size() == taken && !erase_valid,
               "a read of HEALTH_ERASE erases nothing");
      expect_refused(SpecHealthStatus, 32'hFFFF_FFFF, KS_LDPC_ERR_APB_READ_ONLY,
                     "HEALTH_STATUS write");
      tb_check(erase_taken.size() == taken, "refused status write erases nothing");
    end
    sweep_auto = 1'b1;
  endtask

  // HEALTH_STATUS reads the flags of the decode cycle, the cycle before pready_o
  task automatic test_health_status();
    logic [31:0] data;
    $display("[%0d] HEALTH_STATUS fields", cycle);
    sweep_auto = 1'b0;
    for (int unsigned k = 0; k < 8; k++) begin
      sweep_forced = k[0];
      walk_busy = k[1];
      floor_value = k[2] ? '1 : SenseCountW'(20'h5A5A5);
      reg_read(SpecHealthStatus, data);
      tb_check(data == {4'b0, floor_value, 6'b0, walk_busy, sweep_forced}, $sformatf(
               "HEALTH_STATUS steady case %0d gave 0x%08h", k, data));
    end

    $display("[%0d] HEALTH_STATUS with its flags changing every cycle", cycle);
    status_random = 1'b1;
    for (int unsigned k = 0; k < 40; k++) begin
      reg_read(SpecHealthStatus, data);
      tb_check(data == status_at(ready_cycle - 1), $sformatf(
               "HEALTH_STATUS read %0d gave 0x%08h, decode cycle had 0x%08h",
               k,
               data,
               status_at(
                   ready_cycle - 1
               )
               ));
    end
    status_random = 1'b0;
    sweep_forced = 1'b0;
    walk_busy = 1'b0;
    floor_value = '0;
    sweep_auto = 1'b1;
  endtask

  // Wait for the modelled sweep to end
  task automatic wait_sweep_done();
    int unsigned waited = 0;
    while (health_status.sweep_busy && waited < 4 * SweepCycles) begin
      @(negedge clk);
      waited++;
    end
    tb_check(!health_status.sweep_busy, "sweep ended");
  endtask

  // Run a HEALTH_CTRL write and set the sweep flag from the pready_o cycle on
  task automatic clear_with_flag_change(input logic [31:0] value, input bit sweep_decode,
                                        input bit sweep_pulse, output int unsigned pulses);
    logic [31:0] rdata;
    bit error;
    int unsigned earlier;
    earlier = health_pulses;
    sweep_forced = sweep_decode;
    fork
      apb(1'b1, SpecHealthCtrl, value, rdata, error);
      begin
        @(negedge clk iff pready);
        sweep_forced = sweep_pulse;
      end
    join
    health_words[0] = value & HealthWordMask[0];
    tb_check(!error, "HEALTH_CTRL write accepted");
    pulses = health_pulses - earlier;
  endtask

  // The clear pulse, its suppression while sweeping and ENABLE written beside it
  task automatic test_health_clear();
    int unsigned pulses;
    $display("[%0d] health clear pulse", cycle);
    sweep_auto = 1'b1;
    wait_sweep_done();
    write_health_word(0, 32'h3, 1'b1, "CLEAR with ENABLE, sweep idle");
    tb_check(health_status.sweep_busy, "sweep runs after the pulse");
    expect_read(SpecHealthCtrl, 32'h1, "CLEAR reads 0, ENABLE reads 1");
    write_health_word(0, 32'h2, 1'b0, "CLEAR without ENABLE during the sweep");
    tb_check(!health_cfg.enable, "ENABLE written by an ignored CLEAR");
    write_health_word(0, 32'hFFFF_FFFF, 1'b0, "CLEAR with every bit set during the sweep");
    wait_sweep_done();
    write_health_word(0, 32'h1, 1'b0, "ENABLE without CLEAR");
    write_health_word(0, 32'hFFFF_FFFD, 1'b0, "every bit but CLEAR");
    write_health_word(0, 32'h2, 1'b1, "CLEAR alone, sweep idle");
    tb_check(!health_cfg.enable, "ENABLE cleared by a CLEAR write");

    $display("[%0d] health clear against a sweep flag that changes", cycle);
    sweep_auto = 1'b0;
    clear_with_flag_change(32'h3, 1'b1, 1'b0, pulses);
    tb_check(pulses == 1 && health_pulse_cycle == ready_cycle,
             "sweep ends in the pulse cycle: clear pulsed");
    clear_with_flag_change(32'h3, 1'b0, 1'b1, pulses);
    tb_check(pulses == 0, "sweep starts in the pulse cycle: clear suppressed");
    clear_with_flag_change(32'h2, 1'b1, 1'b1, pulses);
    tb_check(pulses == 0, "sweep running throughout: clear suppressed");
    clear_with_flag_change(32'h2, 1'b0, 1'b0, pulses);
    tb_check(pulses == 1 && health_pulse_cycle == ready_cycle, "no sweep: clear pulsed");
    sweep_forced = 1'b0;
    write_health_word(0, 32'h0, 1'b0, "HEALTH_CTRL back to reset");
    sweep_auto = 1'b1;
  endtask

  // Write HEALTH_ERASE with erase_ready_i low for stall cycles of the erase
  task automatic write_erase(input logic [31:0] word, input int unsigned stall, input string what);
    logic [31:0] rdata;
    bit error;
    int unsigned earlier;
    erase_record_t record;
    earlier = erase_taken.size();
    erase_stall = stall;
    apb(1'b1, SpecHealthErase, word, rdata, error);
    erase_stall = 0;
    if (32'(word[6:0]) < NUM_DIES) begin
      tb_check(!error, $sformatf("%s: accepted", what));
      tb_check(erase_taken.size() == earlier + 1, $sformatf("%s: one erase transfer", what));
      if (erase_taken.size() == earlier + 1) begin
        record = erase_taken[$];
        tb_check(32'(record.value.die) == 32'(word[6:0]) && 32'(record.value.block) == word >> 8,
                 $sformatf("%s: erase_o carries die and block", what));
        tb_check(record.start == access_start + 1, $sformatf(
                 "%s: erase_valid_o from the second access cycle", what));
        tb_check(record.taken == record.start + stall, $sformatf(
                 "%s: transfer after %0d cycles of erase_ready_i low", what, stall));
        tb_check(ready_cycle == record.taken + 1, $sformatf(
                 "%s: pready_o in the cycle after the transfer", what));
        tb_check(ready_cycle == access_start + 2 + stall, $sformatf(
                 "%s: %0d wait states", what, 2 + stall));
      end
    end else begin
      tb_check(error && ready_cycle == access_start + 2, $sformatf(
               "%s: die %0d refused with PSLVERR after two wait states", what, word[6:0]));
      tb_check(erase_taken.size() == earlier, $sformatf("%s: no erase transfer", what));
      expect_log(KS_LDPC_ERR_APB_VALUE, {12'b0, SpecHealthErase}, {what, ", ErrApbValue"});
    end
  endtask

  // Erase transfers, their wait states and the refused dies
  task automatic test_health_erase();
    int unsigned stalls[7] = '{0, 1, 2, 3, 5, 17, 64};
    $display("[%0d] HEALTH_ERASE wait states", cycle);
    foreach (stalls[i]) begin
      logic [31:0] word;
      word = {
        $urandom_range(0, 1) ? 24'hFFFFFF : 24'($urandom()),
        1'($urandom()),
        7'($urandom_range(0, NUM_DIES - 1))
      };
      write_erase(word, stalls[i], $sformatf("erase with %0d stall cycles", stalls[i]));
    end
    write_erase({24'h000000, 1'b1, 7'(NUM_DIES - 1)}, 0, "erase of the last die");
    write_erase(32'h0000_0000, 1, "erase of die 0 block 0");

    $display("[%0d] HEALTH_ERASE refused dies", cycle);
    if (NUM_DIES < 128) begin
      write_erase({24'hABCDEF, 1'b0, 7'(NUM_DIES)}, 0, "erase of die NUM_DIES");
      write_erase({24'h000001, 1'b1, 7'h7F}, 3, "erase of die 127");
      write_erase({24'($urandom()), 1'b0, 7'($urandom_range(NUM_DIES, 127))}, 0,
                  "erase of a random unbuilt die");
    end else begin
      $display("[%0d] NOTE every 7-bit die is below NUM_DIES = %0d, so no die can be refused",
               cycle, NUM_DIES);
    end
    expect_read(KS_LDPC_ERRLOG_STATUS_OFFSET, '0, "log empty after the erase tests");
  endtask

  // Random accesses to every health register with changing flags and stalls
  task automatic test_health_random();
    $display("[%0d] health registers: random accesses", cycle);
    sweep_auto = 1'b0;
    status_random = 1'b1;
    for (int unsigned k = 0; k < 300; k++) begin
      int unsigned choice;
      logic [31:0] data;
      logic [31:0] rdata;
      bit error;
      choice = $urandom_range(0, 9);
      if (choice < 3) begin
        int unsigned index;
        int unsigned earlier;
        index = $urandom_range(0, NumHealthWords - 1);
        data = $urandom();
        earlier = health_pulses;
        apb(1'b1, HealthWordAddr[index], data, rdata, error);
        health_words[index] = data & HealthWordMask[index];
        tb_check(!error && health_at_ready == cfg_from_words(health_words), $sformatf(
                 "random write %0d of 0x%03h reaches health_cfg_o", k, HealthWordAddr[index]));
        if (index == 0) begin
          bit pulse;
          pulse = data[1] && !status_at(ready_cycle) [0];
          tb_check(
              health_pulses == earlier + 32'(pulse) &&
                   (!pulse || health_pulse_cycle == ready_cycle),
              $sformatf(
              "random CLEAR %0d: pulse %0d with the sweep flag of the pulse cycle", k, pulse));
        end else begin
          tb_check(health_pulses == earlier, "no pulse from another register");
        end
      end else if (choice < 6) begin
        int unsigned index;
        index = $urandom_range(0, NumHealthWords - 1);
        expect_read(HealthWordAddr[index], health_words[index], $sformatf(
                    "random read %0d of 0x%03h", k, HealthWordAddr[index]));
      end else if (choice < 8) begin
        reg_read(SpecHealthStatus, data);
        tb_check(data == status_at(ready_cycle - 1), $sformatf("random HEALTH_STATUS read %0d", k));
      end else begin
        logic [31:0] word;
        word = {24'($urandom()), 1'($urandom()), 7'($urandom_range(0, 127))};
        if (chance(70)) word[6:0] = 7'($urandom_range(0, NUM_DIES - 1));
        write_erase(word, $urandom_range(0, 6), $sformatf("random erase %0d", k));
      end
    end
    status_random = 1'b0;
    sweep_forced = 1'b0;
    walk_busy = 1'b0;
    floor_value = '0;
    for (int unsigned index = 0; index < NumHealthWords; index++) begin
      expect_read(HealthWordAddr[index], health_words[index], "health word after random accesses");
    end
    tb_check(health_cfg == cfg_from_words(health_words), "health_cfg_o after random accesses");
    sweep_auto = 1'b1;
  endtask

  // Reset in the middle of an erase wait, then an access in the first cycle
  task automatic test_health_reset();
    logic [31:0] rdata;
    bit error;
    int unsigned taken;
    $display("[%0d] reset during an erase wait", cycle);
    write_health_word(1, 32'h0000_1234, 1'b0, "RD_THRESH before reset");
    write_health_word(0, 32'h1, 1'b0, "ENABLE before reset");
    taken = erase_taken.size();
    erase_stall = 1000;
    fork
      apb(1'b1, SpecHealthErase, 32'h0012_3401, rdata, error);
      begin
        repeat (12) @(negedge clk);
        tb_check(erase_valid && !pready && !erase_ready, "erase waiting with pready_o low");
        u_reset.enter_now();
      end
    join_any
    disable fork;
    psel = 1'b0;
    penable = 1'b0;
    erase_stall = 0;
    repeat (2) @(negedge clk);
    tb_check(!erase_valid && !pready && !health_clear,
             "erase_valid_o, pready_o and clear low in reset");
    tb_check(erase_taken.size() == taken, "no erase transfer before or in reset");
    u_reset.release_now();
    write_erase(32'hFEDC_BA00 | 32'(NUM_DIES - 1), 2, "erase in the first cycle after reset");
    tb_check(erase_taken.size() == taken + 1, "only the new erase transferred");
    tb_check(health_cfg == cfg_from_words(HealthWordReset), "health_cfg_o back to reset");
    for (int unsigned index = 0; index < NumHealthWords; index++) begin
      expect_read(HealthWordAddr[index], HealthWordReset[index], "health word after reset");
    end
    expect_read(SpecHealthStatus, SpecHealthStatusReset, "HEALTH_STATUS sweeping after reset");
  endtask

  initial begin
    int unsigned seed;
    if ($value$plusargs("seed=%d", seed)) begin
      void'($urandom(seed));
    end
    show_passes = $test$plusargs("trace");
    u_reset.power_on();

    // Present the first access in the first cycle after reset
    repeat (4) @(negedge clk);
    u_reset.release_now();
    $display("[%0d] reset values of %0d registers", cycle, NumRegs);
    check_reset_values("reset");
    check_reset_ports();

    // Compare the header's codes and addresses with the shared package
    check_constants();

    test_spec_figures();
    test_readback();
    test_refusals();
    test_profile_window();
    test_tracker();
    test_health_figures();
    test_health_readback();
    test_health_status();
    test_health_clear();
    test_health_erase();
    test_health_random();
    test_log_order();
    test_statistics();
    test_health_reset();
    test_reset();
    apb_idle();

    $display("[%0d] %0d statistics event cycles", cycle, events);
    tb_finish("header");
  end

endmodule
