// Write responses and verdicts

`include "ks_assert.svh"

module ks_postdec_resp
  import ks_pkg::*;
#(
    parameter int unsigned MAX_BURSTS   = 16,
    parameter int unsigned MAX_PAYLOADS = 8
) (
    input logic clk_i,
    input logic rst_ni,

    // Burst issued on AW
    input  logic burst_valid_i,
    output logic burst_ready_o,
    input  ctx_t burst_ctx_i,
    input  logic burst_last_i,

    // CRC check of each payload, in payload order
    input logic crc_valid_i,
    input logic crc_ok_i,

    input  logic [AxiIdW-1:0] bid_i,
    input  logic [       1:0] bresp_i,
    input  logic              bvalid_i,
    output logic              bready_o,

    output logic     verd_valid_o,
    input  logic     verd_ready_i,
    output verdict_t verd_o,

    // Verdict sent, so the payload's credit returns
    output logic retire_o,

    output logic err_valid_o,
    output err_t err_o
);

  localparam logic [1:0] RespOkay = 2'b00;

  typedef struct packed {
    ctx_t ctx;
    logic last;
  } burst_t;

  typedef struct packed {
    ctx_t ctx;
    logic write_ok;
  } done_t;

  burst_t burst_in, burst;
  done_t done_in, done;
  logic burst_pending;
  logic done_ready, done_valid;
  logic crc_ready, crc_pending, crc_ok;
  logic resp_take;
  logic resp_bad;
  logic done_push;
  logic verd_load;
  logic write_failed_q;
  logic verd_valid_q;
  verdict_t verd_q;
  logic err_valid_q;
  err_t err_q;

  // Track bursts in AW order, which is the response order of the single ID
  assign burst_in = '{ctx: burst_ctx_i, last: burst_last_i};

  ks_fifo #(
      .WIDTH($bits(burst_t)),
      .DEPTH(MAX_BURSTS)
  ) u_bursts (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (burst_valid_i),
      .in_ready_o (burst_ready_o),
      .in_data_i  (burst_in),
      .out_valid_o(burst_pending),
      .out_ready_i(resp_take),
      .out_data_o (burst),
      /* verilator lint_off PINCONNECTEMPTY */
      // Fill level not needed, the ready is enough
      .count_o    ()
      /* verilator lint_on PINCONNECTEMPTY */
  );

  // Take a response whenever the done queue has room
  assign bready_o  = done_ready;
  assign resp_take = bvalid_i && bready_o;
  assign resp_bad  = bresp_i != RespOkay;
  assign done_push = resp_take && burst.last;
  assign done_in   = '{ctx: burst.ctx, write_ok: !(write_failed_q || resp_bad)};

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      write_failed_q <= 1'b0;
      err_valid_q <= 1'b0;
    end else begin
      if (resp_take) begin
        write_failed_q <= !burst.last && (write_failed_q || resp_bad);
      end
      err_valid_q <= resp_take && resp_bad && !write_failed_q;
    end
  end

  // Log the first failing response of a payload
  always_ff @(posedge clk_i) begin
    if (resp_take && resp_bad && !write_failed_q) begin
      err_q.code <= ErrWriteResponse;
      err_q.info <= ErrInfoW'({bresp_i, 7'd0, burst.ctx});
    end
  end

  assign err_valid_o = err_valid_q;
  assign err_o = err_q;

  ks_fifo #(
      .WIDTH($bits(done_t)),
      .DEPTH(MAX_PAYLOADS)
  ) u_done (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (done_push),
      .in_ready_o (done_ready),
      .in_data_i  (done_in),
      .out_valid_o(done_valid),
      .out_ready_i(verd_load),
      .out_data_o (done),
      /* verilator lint_off PINCONNECTEMPTY */
      // Fill level not needed, the ready is enough
      .count_o    ()
      /* verilator lint_on PINCONNECTEMPTY */
  );

  ks_fifo #(
      .WIDTH(1),
      .DEPTH(MAX_PAYLOADS)
  ) u_crc (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (crc_valid_i),
      .in_ready_o (crc_ready),
      .in_data_i  (crc_ok_i),
      .out_valid_o(crc_pending),
      .out_ready_i(verd_load),
      .out_data_o (crc_ok),
      /* verilator lint_off PINCONNECTEMPTY */
      // Fill level not needed, the ready is enough
      .count_o    ()
      /* verilator lint_on PINCONNECTEMPTY */
  );

  // Join the write outcome with the CRC check of the same payload
  assign verd_load = done_valid && crc_pending && (!verd_valid_q || verd_ready_i);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      verd_valid_q <= 1'b0;
    end else if (verd_load) begin
      verd_valid_q <= 1'b1;
    end else if (verd_ready_i) begin
      verd_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (verd_load) begin
      verd_q <= '{ctx: done.ctx, crc_ok: crc_ok, write_ok: done.write_ok};
    end
  end

  assign verd_valid_o = verd_valid_q;
  assign verd_o = verd_q;
  assign retire_o = verd_valid_q && verd_ready_i;

  `KS_ASSERT_INIT(g_bursts_check, MAX_BURSTS >= 2)
  `KS_ASSERT_INIT(g_payloads_check, MAX_PAYLOADS >= 2)

  // Check the response channel against the bursts in flight
  `KS_ASSERT(resp_has_burst_a, resp_take |-> burst_pending)
  `KS_ASSERT(resp_id_a, resp_take |-> bid_i == '0)
  `KS_ASSERT(crc_no_overflow_a, crc_valid_i |-> crc_ready)
  `KS_ASSERT(done_no_overflow_a, done_push |-> done_ready)

  // Check the verdict stream
  `KS_ASSERT(verd_stable_a, verd_valid_o && !verd_ready_i |=> verd_valid_o && $stable(verd_o))
  `KS_ASSERT_KNOWN(bready_known_a, bready_o)
  `KS_ASSERT_KNOWN(verd_valid_known_a, verd_valid_o)
  `KS_ASSERT_KNOWN(verd_known_a, verd_valid_o ? verd_o : '0)
  `KS_ASSERT_KNOWN(err_known_a, err_valid_o ? err_o : '0)

endmodule
