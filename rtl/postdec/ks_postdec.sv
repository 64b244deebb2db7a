// Post-decode check and completion writer

`include "ks_assert.svh"

module ks_postdec
  import ks_pkg::*;
#(
    parameter int unsigned NUM_SRC  = 5,
    parameter int unsigned HOST_CTX = 256
) (
    input logic clk_i,
    input logic rst_ni,

    input  logic          [NUM_SRC-1:0] pay_valid_i,
    output logic          [NUM_SRC-1:0] pay_ready_o,
    input  payload_beat_t [NUM_SRC-1:0] pay_i,

    // Tag and destination lookup in the intake, one cycle of latency
    output logic      info_req_o,
    output ctx_t      info_ctx_o,
    input  ctx_info_t info_i,

    output logic     verd_valid_o,
    input  logic     verd_ready_i,
    output verdict_t verd_o,

    // Member payloads and their CRC outcomes, to stripe rebuild
    output logic          mpay_valid_o,
    input  logic          mpay_ready_i,
    output payload_beat_t mpay_o,
    output logic          mcrc_valid_o,
    input  logic          mcrc_ready_i,
    output member_crc_t   mcrc_o,

    input  logic    fin_valid_i,
    output logic    fin_ready_o,
    input  finish_t fin_i,

    input  logic         rej_valid_i,
    output logic         rej_ready_o,
    input  desc_reject_t rej_i,

    output logic cpl_valid_o,
    input  logic cpl_ready_i,
    output cpl_t cpl_o,

    // Block of the completion, alongside cpl_o
    output die_t                 cpl_die_o,
    output logic [ RowAddrW-1:0] cpl_row_o,
    output logic [PageTypeW-1:0] cpl_page_type_o,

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

    output logic err_valid_o,
    output err_t err_o
);

  localparam int unsigned MaxPayloads = 8;
  localparam int unsigned MaxBursts = 16;
  localparam int unsigned CplDepth = 8;
  localparam int unsigned SrcW = NUM_SRC > 1 ? $clog2(NUM_SRC) : 1;
  localparam int unsigned BeatCountW = PayloadBytesW - 4;
  localparam int unsigned ByteOffW = $clog2(BeatBytes);

  // Issue INCR bursts of 32-byte beats, bufferable and modifiable
  localparam logic [2:0] AxiSize = 3'd5;
  localparam logic [1:0] AxiBurstIncr = 2'b01;
  localparam logic [3:0] AxiCache = 4'b0011;

  logic head_lookup_valid;
  ctx_t head_lookup_ctx;
  logic head_lookup_gnt;
  logic head_rsp_valid;
  logic cpl_lookup_valid;
  ctx_t cpl_lookup_ctx;
  logic cpl_lookup_gnt;
  logic cpl_rsp_valid;

  logic [NUM_SRC-1:0] src_done;
  logic retire;
  logic rec_valid;
  logic rec_ready;
  logic [SrcW-1:0] rec_src;
  ctx_t rec_ctx;
  logic rec_member;
  logic [AddrW-1:0] rec_dest;
  logic [ByteOffW-1:0] rec_tail;
  logic [BeatCountW-1:0] rec_beats;
  logic burst_valid;
  logic burst_ready;
  ctx_t burst_ctx;
  logic burst_last;
  logic crc_valid;
  logic crc_ok;
  logic crc_member;
  ctx_t crc_ctx;
  logic host_verd_valid;
  logic host_verd_ready;
  verdict_t host_verd;
  logic host_retire;

  // Share the info port between destination and tag lookups, round robin
  logic prefer_cpl_q;
  logic info_req_q;
  ctx_t info_ctx_q;
  logic info_for_cpl_q;
  logic rsp_valid_q;
  logic rsp_for_cpl_q;

  assign head_lookup_gnt = head_lookup_valid && (!cpl_lookup_valid || !prefer_cpl_q);
  assign cpl_lookup_gnt  = cpl_lookup_valid && !head_lookup_gnt;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      prefer_cpl_q <= 1'b0;
      info_req_q <= 1'b0;
      info_for_cpl_q <= 1'b0;
      rsp_valid_q <= 1'b0;
      rsp_for_cpl_q <= 1'b0;
    end else begin
      if (head_lookup_gnt) prefer_cpl_q <= 1'b1;
      if (cpl_lookup_gnt) prefer_cpl_q <= 1'b0;
      info_req_q <= head_lookup_gnt || cpl_lookup_gnt;
      info_for_cpl_q <= cpl_lookup_gnt;
      rsp_valid_q <= info_req_q;
      rsp_for_cpl_q <= info_for_cpl_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (head_lookup_gnt || cpl_lookup_gnt) begin
      info_ctx_q <= head_lookup_gnt ? head_lookup_ctx : cpl_lookup_ctx;
    end
  end

  assign info_req_o = info_req_q;
  assign info_ctx_o = info_ctx_q;
  assign head_rsp_valid = rsp_valid_q && !rsp_for_cpl_q;
  assign cpl_rsp_valid = rsp_valid_q && rsp_for_cpl_q;

  ks_postdec_head #(
      .NUM_SRC     (NUM_SRC),
      .HOST_CTX    (HOST_CTX),
      .MAX_PAYLOADS(MaxPayloads)
  ) u_head (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .pay_valid_i       (pay_valid_i),
      .pay_i             (pay_i),
      .src_done_i        (src_done),
      .retire_i          (retire),
      .lookup_valid_o    (head_lookup_valid),
      .lookup_ctx_o      (head_lookup_ctx),
      .lookup_gnt_i      (head_lookup_gnt),
      .lookup_rsp_valid_i(head_rsp_valid),
      .lookup_rsp_dest_i (info_i.dest),
      .rec_valid_o       (rec_valid),
      .rec_ready_i       (rec_ready),
      .rec_src_o         (rec_src),
      .rec_ctx_o         (rec_ctx),
      .rec_member_o      (rec_member),
      .rec_dest_o        (rec_dest),
      .rec_tail_o        (rec_tail),
      .rec_beats_o       (rec_beats)
  );

  ks_postdec_write #(
      .NUM_SRC(NUM_SRC)
  ) u_write (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .pay_valid_i  (pay_valid_i),
      .pay_ready_o  (pay_ready_o),
      .pay_i        (pay_i),
      .src_done_o   (src_done),
      .rec_valid_i  (rec_valid),
      .rec_ready_o  (rec_ready),
      .rec_src_i    (rec_src),
      .rec_ctx_i    (rec_ctx),
      .rec_member_i (rec_member),
      .rec_dest_i   (rec_dest),
      .rec_tail_i   (rec_tail),
      .rec_beats_i  (rec_beats),
      .awaddr_o     (awaddr_o),
      .awlen_o      (awlen_o),
      .awvalid_o    (awvalid_o),
      .awready_i    (awready_i),
      .wdata_o      (wdata_o),
      .wstrb_o      (wstrb_o),
      .wlast_o      (wlast_o),
      .wvalid_o     (wvalid_o),
      .wready_i     (wready_i),
      .burst_valid_o(burst_valid),
      .burst_ready_i(burst_ready),
      .burst_ctx_o  (burst_ctx),
      .burst_last_o (burst_last),
      .mpay_valid_o (mpay_valid_o),
      .mpay_ready_i (mpay_ready_i),
      .mpay_o       (mpay_o),
      .crc_valid_o  (crc_valid),
      .crc_ok_o     (crc_ok),
      .crc_member_o (crc_member),
      .crc_ctx_o    (crc_ctx)
  );

  assign awid_o    = '0;
  assign awsize_o  = AxiSize;
  assign awburst_o = AxiBurstIncr;
  assign awcache_o = AxiCache;
  assign awprot_o  = '0;

  ks_postdec_resp #(
      .MAX_BURSTS  (MaxBursts),
      .MAX_PAYLOADS(MaxPayloads)
  ) u_resp (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .burst_valid_i(burst_valid),
      .burst_ready_o(burst_ready),
      .burst_ctx_i  (burst_ctx),
      .burst_last_i (burst_last),
      .crc_valid_i  (crc_valid && !crc_member),
      .crc_ok_i     (crc_ok),
      .bid_i        (bid_i),
      .bresp_i      (bresp_i),
      .bvalid_i     (bvalid_i),
      .bready_o     (bready_o),
      .verd_valid_o (host_verd_valid),
      .verd_ready_i (host_verd_ready),
      .verd_o       (host_verd),
      .retire_o     (host_retire),
      .err_valid_o  (err_valid_o),
      .err_o        (err_o)
  );

  // Pass each member CRC outcome to the stripe unit, then its verdict to
  // recovery. The verdict waits for the outcome's handshake, so the member's
  // finish can never overtake its payload at the stripe unit.
  logic member_crc_ready;
  logic member_verd_valid;
  logic member_verd_ready;
  verdict_t member_verd;
  logic member_verd_in_ready;
  member_crc_t member_crc_in;
  logic verd_valid_q;
  verdict_t verd_q;
  logic verd_free;
  logic take_member;
  logic prefer_member_q;

  verdict_t member_verd_in;

  assign member_crc_in  = '{ctx: crc_ctx, crc_ok: crc_ok};
  assign member_verd_in = '{ctx: mcrc_o.ctx, crc_ok: mcrc_o.crc_ok, write_ok: 1'b1};

  ks_fifo #(
      .WIDTH($bits(member_crc_t)),
      .DEPTH(MaxPayloads)
  ) u_member_crc (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (crc_valid && crc_member),
      .in_ready_o (member_crc_ready),
      .in_data_i  (member_crc_in),
      .out_valid_o(mcrc_valid_o),
      .out_ready_i(mcrc_ready_i),
      .out_data_o (mcrc_o),
      /* verilator lint_off PINCONNECTEMPTY */
      // Fill level not needed, the payload credits bound it
      .count_o    ()
      /* verilator lint_on PINCONNECTEMPTY */
  );

  ks_fifo #(
      .WIDTH($bits(verdict_t)),
      .DEPTH(MaxPayloads)
  ) u_member_verd (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (mcrc_valid_o && mcrc_ready_i),
      .in_ready_o (member_verd_in_ready),
      .in_data_i  (member_verd_in),
      .out_valid_o(member_verd_valid),
      .out_ready_i(member_verd_ready),
      .out_data_o (member_verd),
      /* verilator lint_off PINCONNECTEMPTY */
      // Fill level not needed, the payload credits bound it
      .count_o    ()
      /* verilator lint_on PINCONNECTEMPTY */
  );

  // Merge host and member verdicts, alternating when both wait
  assign verd_free = !verd_valid_q || verd_ready_i;
  assign take_member = member_verd_valid && (!host_verd_valid || prefer_member_q);
  assign member_verd_ready = verd_free && take_member;
  assign host_verd_ready = verd_free && !take_member;
  assign retire = host_retire || (member_verd_valid && member_verd_ready);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      verd_valid_q <= 1'b0;
      prefer_member_q <= 1'b0;
    end else begin
      if (verd_free) begin
        verd_valid_q <= host_verd_valid || member_verd_valid;
      end
      if (verd_free && host_verd_valid && member_verd_valid) begin
        prefer_member_q <= !take_member;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (verd_free) begin
      verd_q <= take_member ? member_verd : host_verd;
    end
  end

  assign verd_valid_o = verd_valid_q;
  assign verd_o = verd_q;

  ks_postdec_cpl #(
      .DEPTH(CplDepth)
  ) u_cpl (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .fin_valid_i       (fin_valid_i),
      .fin_ready_o       (fin_ready_o),
      .fin_i             (fin_i),
      .rej_valid_i       (rej_valid_i),
      .rej_ready_o       (rej_ready_o),
      .rej_i             (rej_i),
      .lookup_valid_o    (cpl_lookup_valid),
      .lookup_ctx_o      (cpl_lookup_ctx),
      .lookup_gnt_i      (cpl_lookup_gnt),
      .lookup_rsp_valid_i(cpl_rsp_valid),
      .lookup_rsp_tag_i  (info_i.tag),
      .cpl_valid_o       (cpl_valid_o),
      .cpl_ready_i       (cpl_ready_i),
      .cpl_o             (cpl_o),
      .cpl_die_o         (cpl_die_o),
      .cpl_row_o         (cpl_row_o),
      .cpl_page_type_o   (cpl_page_type_o)
  );

  `KS_ASSERT_INIT(g_src_check, NUM_SRC >= 1)
  `KS_ASSERT_INIT(g_host_check, HOST_CTX >= 1 && HOST_CTX <= MaxHostCtx)

  // Check the member paths
  `KS_ASSERT(member_crc_room_a, crc_valid && crc_member |-> member_crc_ready)
  `KS_ASSERT(member_verd_room_a, mcrc_valid_o && mcrc_ready_i |-> member_verd_in_ready)
  `KS_ASSERT(member_crc_ctx_a, mcrc_valid_o |-> 32'(mcrc_o.ctx) >= HOST_CTX)
  `KS_ASSERT(member_beat_ctx_a, mpay_valid_o |-> 32'(mpay_o.ctx) >= HOST_CTX)
  `KS_ASSERT(one_retire_a, !(host_retire && member_verd_valid && member_verd_ready))
  `KS_ASSERT(mcrc_stable_a, mcrc_valid_o && !mcrc_ready_i |=> mcrc_valid_o && $stable(mcrc_o))
  `KS_ASSERT(verd_stable_a, verd_valid_o && !verd_ready_i |=> verd_valid_o && $stable(verd_o))
  `KS_ASSERT_KNOWN(mcrc_valid_known_a, mcrc_valid_o)
  `KS_ASSERT_KNOWN(verd_valid_known_a, verd_valid_o)

  // Check the info port sharing
  `KS_ASSERT(lookup_one_gnt_a, !(head_lookup_gnt && cpl_lookup_gnt))
  `KS_ASSERT(info_known_a, info_req_o |-> !$isunknown(info_ctx_o))
  `KS_ASSERT_KNOWN(info_req_known_a, info_req_o)

`ifndef SYNTHESIS
  // Count bursts accepted on AW and not yet answered
  int unsigned aw_open_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      aw_open_q <= 0;
    end else begin
      aw_open_q <= aw_open_q + 32'(awvalid_o && awready_i) - 32'(bvalid_i && bready_o);
    end
  end

  `KS_ASSERT(resp_after_aw_a, bvalid_i && bready_o |-> aw_open_q != 0)

  // Check the unit stays quiet in reset, once a clock edge has applied it. The
  // counter starts at zero from time zero because a reset held from there gives
  // the flops no reset event before the first edge.
  int unsigned reset_edges;
  logic outputs_active;

  initial reset_edges = 0;

  always @(posedge clk_i) begin
    reset_edges <= rst_ni ? 0 : reset_edges + 1;
  end

  assign outputs_active = awvalid_o || wvalid_o || bready_o || cpl_valid_o || verd_valid_o ||
      mpay_valid_o || mcrc_valid_o;

  `KS_ASSERT_CLK(quiet_in_reset_a, !rst_ni && reset_edges != 0 |-> !outputs_active, clk_i, 1'b1)
`endif

endmodule
