// Media health monitor

`include "ks_assert.svh"

module ks_health
  import ks_pkg::*;
#(
    parameter int unsigned SETS = 1024
) (
    input logic clk_i,
    input logic rst_ni,

    input  health_cfg_t                 cfg_i,
    input  logic                        clear_i,
    input  logic           [SplitW-1:0] wl_bits_i,
    output health_status_t              status_o,

    input  logic          sense_valid_i,
    output logic          sense_ready_o,
    input  health_sense_t sense_i,

    input  logic           hdec_valid_i,
    output logic           hdec_ready_o,
    input  health_decode_t hdec_i,

    input  logic           mdec_valid_i,
    output logic           mdec_ready_o,
    input  health_decode_t mdec_i,

    input  logic          erase_valid_i,
    output logic          erase_ready_o,
    input  health_erase_t erase_i,

    output logic         refresh_valid_o,
    input  logic         refresh_ready_i,
    output refresh_req_t refresh_o,

    output logic [HealthLostW-1:0] lost_o
);

  import ks_health_pkg::*;

  logic sweep_busy;
  sense_count_t floor_max;
  logic score_valid;
  health_decode_t score_event;
  logic scored_valid;
  health_score_t score;
  logic op_valid;
  health_op_t op;

  // Intake and arbiter
  ks_health_events u_events (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .enable_i     (cfg_i.enable),
      .clear_i      (clear_i),
      .sweep_busy_i (sweep_busy),
      .wl_bits_i    (wl_bits_i),
      .sense_valid_i(sense_valid_i),
      .sense_ready_o(sense_ready_o),
      .sense_i      (sense_i),
      .hdec_valid_i (hdec_valid_i),
      .hdec_ready_o (hdec_ready_o),
      .hdec_i       (hdec_i),
      .mdec_valid_i (mdec_valid_i),
      .mdec_ready_o (mdec_ready_o),
      .mdec_i       (mdec_i),
      .erase_valid_i(erase_valid_i),
      .erase_ready_o(erase_ready_o),
      .erase_i      (erase_i),
      .score_valid_o(score_valid),
      .score_event_o(score_event),
      .score_valid_i(scored_valid),
      .score_i      (score),
      .op_valid_o   (op_valid),
      .op_o         (op)
  );

  // Score pipeline
  ks_health_score u_score (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .cfg_i  (cfg_i),
      .valid_i(score_valid),
      .event_i(score_event),
      .valid_o(scored_valid),
      .score_o(score)
  );

  // Table, walk, sweep and refresh queue
  ks_health_table #(
      .SETS(SETS)
  ) u_table (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .cfg_i          (cfg_i),
      .clear_i        (clear_i),
      .sweep_busy_o   (sweep_busy),
      .floor_max_o    (floor_max),
      .op_valid_i     (op_valid),
      .op_i           (op),
      .refresh_valid_o(refresh_valid_o),
      .refresh_ready_i(refresh_ready_i),
      .refresh_o      (refresh_o),
      .lost_o         (lost_o)
  );

  // The register file reads the status when it decodes a read, and the
  // arbiter drops on the same sweep flag. Both come straight from the
  // table's flops, so a flop here would show SWEEP a cycle late.
  assign status_o = '{sweep_busy: sweep_busy, floor_max: floor_max};

  `KS_ASSERT_INIT(sets_check, SETS >= 2 && (SETS & (SETS - 1)) == 0)

  // Handshakes and status
  `KS_ASSERT(refresh_hold_a, refresh_valid_o && !refresh_ready_i |=> refresh_valid_o && $stable
                             (refresh_o))
  `KS_ASSERT(sweep_after_clear_a, clear_i && !status_o.sweep_busy |=> status_o.sweep_busy)
  `KS_ASSERT_KNOWN(refresh_valid_known_a, refresh_valid_o)
  `KS_ASSERT_KNOWN(refresh_known_a, refresh_valid_o ? refresh_o : '0)
  `KS_ASSERT_KNOWN(status_known_a, status_o)
  `KS_ASSERT_KNOWN(lost_known_a, lost_o)
  `KS_ASSERT_KNOWN(clear_known_a, clear_i)

  // Cover a clear ignored because a sweep runs
  `KS_COVER(clear_in_sweep_c, clear_i && status_o.sweep_busy)

endmodule
