// Soft decoder model of the adaptation proofs

module ks_adapt_dec_env
  import ks_pkg::*;
  import ks_adapt_pkg::*;
  import ks_adapt_env_pkg::*;
#(
    parameter int unsigned CTX_BITS = 2,
    parameter int unsigned MAX_Z = 4,
    parameter int unsigned LOAD_CYCLES = 8,
    localparam int unsigned LoadCountW = $clog2(LOAD_CYCLES + 1)
) (
    input logic clk_i,
    input logic rst_ni,

    input logic          disp_valid_i,
    input adapt_disp_t   disp_i,
    input logic          res_valid_i,
    input logic          res_converged_i,
    input logic          pay_valid_i,
    input payload_beat_t pay_i,
    input logic          credit_i,

    output dec_state_e                     state_o,
    output logic       [   LoadCountW-1:0] load_cycles_o,
    output logic       [     CTX_BITS-1:0] frame_ctx_o,
    output logic       [   BeatIndexW-1:0] beat_o,
    output logic       [PayloadBytesW-1:0] bytes_o,
    output logic                           failed_o,
    output logic                           converged_o,
    output logic                           last_o
);

  localparam int unsigned MaxBytes = index_rows(MAX_Z) * BeatBytes;
  localparam int unsigned PayloadBitsW = PayloadBytesW + 3;

  dec_state_e dec_q, dec_d;
  logic [LoadCountW-1:0] load_cycles_q;
  logic [CTX_BITS-1:0] frame_ctx_q;
  logic [BeatIndexW-1:0] beat_q;
  logic [PayloadBytesW-1:0] bytes_q;
  logic failed;
  logic converged;
  logic last;
  logic pay_start;

  assign failed = res_valid_i && !res_converged_i;
  assign converged = res_valid_i && res_converged_i;
  assign last = pay_valid_i && pay_i.last;

  // The decoder looks at the credit from its result handshake until the
  // first cycle in which it is high, and offers the first beat later
  assign pay_start = (converged || dec_q == DecWait) && credit_i;

  always_comb begin
    dec_d = dec_q;
    if (failed || last) begin
      dec_d = DecIdle;
    end
    if (converged) begin
      dec_d = pay_start ? DecPay : DecWait;
    end
    if (dec_q == DecWait && pay_start) begin
      dec_d = DecPay;
    end
    if (disp_valid_i) begin
      dec_d = DecLoad;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      dec_q <= DecIdle;
      load_cycles_q <= LoadCountW'(LOAD_CYCLES);
      beat_q <= '0;
    end else begin
      dec_q <= dec_d;
      if (disp_valid_i) begin
        load_cycles_q <= LoadCountW'(1);
      end else if (load_cycles_q != LoadCountW'(LOAD_CYCLES)) begin
        load_cycles_q <= load_cycles_q + 1'b1;
      end
      if (pay_valid_i) begin
        beat_q <= pay_i.last ? '0 : beat_q + 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (disp_valid_i) begin
      frame_ctx_q <= disp_i.tag.ctx[CTX_BITS-1:0];
    end
    if (pay_valid_i) begin
      bytes_q <= pay_i.bytes;
    end
  end

  // Hold the decoder's taps to the rules of the specification
  always_comb begin
    // The decoder takes the next dispatch only after the frame's last
    // payload beat or failed result, in that cycle at the earliest
    if (disp_valid_i) begin
      assume (dec_q == DecIdle || failed || last);
    end

    // One result a frame, LOAD_CYCLES after its dispatch at the earliest
    if (res_valid_i) begin
      assume (dec_q == DecLoad && load_cycles_q == LoadCountW'(LOAD_CYCLES));
    end

    // A converged frame's payload starts after the credit was seen high.
    // It carries its context, K = 8 x bytes bits of at most one codeword,
    // the same bytes on every beat and last on beat ceil(K / 256) - 1.
    if (pay_valid_i) begin
      assume (dec_q == DecPay);
      assume (pay_i.ctx == ctx_t'(frame_ctx_q));
      assume (pay_i.bytes != '0 && pay_i.bytes <= PayloadBytesW'(MaxBytes));
      assume (beat_q == '0 || pay_i.bytes == bytes_q);
      assume (pay_i.last == (PayloadBitsW'(beat_q + 1'b1) * PayloadBitsW'(BeatBytes) >=
                             PayloadBitsW'(pay_i.bytes)));
    end
  end

  assign state_o = dec_q;
  assign load_cycles_o = load_cycles_q;
  assign frame_ctx_o = frame_ctx_q;
  assign beat_o = beat_q;
  assign bytes_o = bytes_q;
  assign failed_o = failed;
  assign converged_o = converged;
  assign last_o = last;

endmodule
