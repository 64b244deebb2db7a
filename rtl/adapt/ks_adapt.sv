// LLR adaptation unit

`include "ks_assert.svh"

module ks_adapt
  import ks_pkg::*;
  import ks_adapt_pkg::*;
#(
    parameter int unsigned HOST_CTX = MaxHostCtx,
    parameter int unsigned MAX_Z = MaxZ
) (
    input logic clk_i,
    input logic rst_ni,

    input  adapt_cfg_t    cfg_i,
    input  logic          clear_i,
    output adapt_status_t status_o,
    output adapt_stat_t   stat_o,

    // ADAPT_BIN_ADDR and ADAPT_BIN_DATA
    input  logic     reg_req_valid_i,
    input  reg_req_t reg_req_i,
    output logic     reg_rsp_valid_o,
    output reg_rsp_t reg_rsp_o,

    // Taps of the soft path
    input logic        disp_valid_i,
    input adapt_disp_t disp_i,

    input logic res_valid_i,
    input logic res_converged_i,

    input logic       row_valid_i,
    input adapt_row_t row_i,

    input logic  row_data_valid_i,
    input beat_t row_data_i,

    input logic          pay_valid_i,
    input payload_beat_t pay_i,

    input logic           verd_valid_i,
    input adapt_verdict_t verd_i,

    output logic credit_o,

    // Set writes to the profile unit
    output logic       wr_valid_o,
    input  logic       wr_ready_i,
    output llr_write_t wr_o
);

  // Flush at a clear and in the cycle in which ENABLE falls
  logic enable_q;
  logic flush;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      enable_q <= 1'b0;
    end else begin
      enable_q <= cfg_i.enable;
    end
  end

  assign flush = clear_i || enable_q && !cfg_i.enable;

  // Frame tracking and index buffer
  logic sweep;
  logic room;
  logic open_valid;
  adapt_tag_t open_tag;
  adapt_key_t open_key;
  logic beat_valid;
  logic beat_last;
  beat_t beat_data;
  beat_index_t beat_index;
  beat_bits_t beat_bits;
  logic frame_drop;

  ks_adapt_frame #(
      .HOST_CTX(HOST_CTX),
      .MAX_Z   (MAX_Z)
  ) u_frame (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .enable_i        (cfg_i.enable),
      .mask_i          (cfg_i.mask),
      .group_i         (cfg_i.group),
      .sweep_i         (sweep),
      .flush_i         (flush),
      .disp_valid_i    (disp_valid_i),
      .disp_i          (disp_i),
      .res_valid_i     (res_valid_i),
      .res_converged_i (res_converged_i),
      .row_valid_i     (row_valid_i),
      .row_i           (row_i),
      .row_data_valid_i(row_data_valid_i),
      .row_data_i      (row_data_i),
      .pay_valid_i     (pay_valid_i),
      .pay_i           (pay_i),
      .room_i          (room),
      .credit_o        (credit_o),
      .open_valid_o    (open_valid),
      .open_tag_o      (open_tag),
      .open_key_o      (open_key),
      .beat_valid_o    (beat_valid),
      .beat_last_o     (beat_last),
      .beat_data_o     (beat_data),
      .beat_index_o    (beat_index),
      .beat_bits_o     (beat_bits),
      .drop_o          (frame_drop)
  );

  // Population counts
  logic done_valid;
  frame_counts_t counts;

  ks_adapt_count u_count (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .beat_valid_i(beat_valid),
      .beat_last_i (beat_last),
      .beat_data_i (beat_data),
      .beat_index_i(beat_index),
      .beat_bits_i (beat_bits),
      .done_valid_o(done_valid),
      .counts_o    (counts)
  );

  // Frames awaiting their verdicts
  logic add_valid;
  logic add_ready;
  adapt_key_t add_key;
  frame_counts_t add_counts;
  logic [AdaptQueueW-1:0] queued;
  logic [AdaptDropW-1:0] queue_drop;

  ks_adapt_queue u_queue (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .open_valid_i(open_valid),
      .open_tag_i  (open_tag),
      .open_key_i  (open_key),
      .done_valid_i(done_valid),
      .counts_i    (counts),
      .verd_valid_i(verd_valid_i),
      .verd_i      (verd_i),
      .flush_i     (flush),
      .add_valid_o (add_valid),
      .add_ready_i (add_ready),
      .add_key_o   (add_key),
      .add_counts_o(add_counts),
      .room_o      (room),
      .queued_o    (queued),
      .drop_o      (queue_drop)
  );

  // Bins and bin read window
  logic upd_start;
  adapt_key_t upd_key;
  bin_line_t upd_line;
  logic upd_done;
  logic added;

  ks_adapt_bins u_bins (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .enable_i       (cfg_i.enable),
      .window_i       (cfg_i.window),
      .decay_clear_i  (cfg_i.decay_clear),
      .clear_i        (clear_i),
      .add_valid_i    (add_valid),
      .add_ready_o    (add_ready),
      .add_key_i      (add_key),
      .add_counts_i   (add_counts),
      .upd_start_o    (upd_start),
      .upd_key_o      (upd_key),
      .upd_line_o     (upd_line),
      .upd_done_i     (upd_done),
      .reg_req_valid_i(reg_req_valid_i),
      .reg_req_i      (reg_req_i),
      .reg_rsp_valid_o(reg_rsp_valid_o),
      .reg_rsp_o      (reg_rsp_o),
      .sweep_o        (sweep),
      .added_o        (added)
  );

  // Update arithmetic and set writes
  logic upd_busy;

  ks_adapt_update u_update (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .start_i    (upd_start),
      .key_i      (upd_key),
      .line_i     (upd_line),
      .group_i    (cfg_i.group),
      .min_count_i(cfg_i.min_count),
      .gain_i     (cfg_i.gain),
      .wr_valid_o (wr_valid_o),
      .wr_ready_i (wr_ready_i),
      .wr_o       (wr_o),
      .done_o     (upd_done),
      .busy_o     (upd_busy)
  );

  // Status. SWEEP and QUEUE come from the flops of the bins and the queue,
  // because the register file reads the status when it decodes the read.
  logic update_q;
  adapt_key_t last_key_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      update_q   <= 1'b0;
      last_key_q <= '0;
    end else begin
      if (upd_start) begin
        update_q   <= 1'b1;
        last_key_q <= upd_key;
      end else if (upd_done) begin
        update_q <= 1'b0;
      end
    end
  end

  assign status_o = '{
          sweep_busy: sweep,
          update_busy: update_q,
          queued: queued,
          last_key: last_key_q
      };

  // Register the statistics events, one cycle after they happen. The update
  // start depends on the live window and drives the line capture of the
  // update engine, so straight to a port it leaves the port too little of
  // the cycle.
  adapt_stat_t stat_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stat_q <= '0;
    end else begin
      stat_q <= '{
          added: added,
          dropped: queue_drop + AdaptDropW'(frame_drop),
          update: upd_start
      };
    end
  end

  assign stat_o = stat_q;

  // Controls
  `KS_ASSERT(clear_not_in_sweep_a, clear_i |-> !status_o.sweep_busy)
  `KS_ASSERT(add_not_in_sweep_a, add_valid && add_ready |-> !sweep)
  `KS_ASSERT(update_matches_engine_a, update_q == upd_busy)
  `KS_ASSERT(start_when_idle_a, upd_start |-> !update_q)
  `KS_ASSERT(drops_bound_a, 32'(queue_drop) + 32'(frame_drop) <= AdaptQueueDepth + 1)

  // Set writes
  `KS_ASSERT(wr_hold_a, wr_valid_o && !wr_ready_i |=> wr_valid_o && $stable(wr_o))
  for (genvar i = 0; i < NumSoftIndex; i++) begin : g_value
    `KS_ASSERT(
        wr_value_range_a,
        wr_valid_o && wr_o.mask[i] |-> $signed(wr_o.set[i]) >= -15 && $signed(wr_o.set[i]) <= 15)
  end

  // Register window
  `KS_ASSERT(reg_rsp_pulse_a, reg_rsp_valid_o |=> !reg_rsp_valid_o)
  `KS_ASSERT_KNOWN(status_known_a, status_o)
  `KS_ASSERT_KNOWN(stat_known_a, stat_o)
  `KS_ASSERT_KNOWN(credit_known_a, credit_o)
  `KS_ASSERT_KNOWN(wr_valid_known_a, wr_valid_o)
  `KS_ASSERT_KNOWN(wr_known_a, wr_valid_o ? wr_o : '0)
  `KS_ASSERT_KNOWN(reg_rsp_valid_known_a, reg_rsp_valid_o)

  `KS_COVER(disable_flush_c, enable_q && !cfg_i.enable)
  `KS_COVER(verdict_in_update_c, verd_valid_i && status_o.update_busy)
  `KS_COVER(wr_masked_c, wr_valid_o && wr_ready_i && !cfg_i.mask[wr_o.key.profile])

endmodule
