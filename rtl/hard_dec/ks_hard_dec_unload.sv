// Hard decoder payload unloader

`include "ks_assert.svh"

module ks_hard_dec_unload
  import ks_pkg::*;
#(
    parameter int unsigned LANES = 256,
    localparam int unsigned ColAddrW = $clog2(MaxCols),
    localparam int unsigned ZUnitsW = $clog2(BeatW / 16 + 1)
) (
    input logic clk_i,
    input logic rst_ni,

    // Converged frame to send
    input  logic                     job_valid_i,
    output logic                     job_ready_o,
    input  ctx_t                     job_ctx_i,
    input  logic [    BlockColW-1:0] job_kb_i,
    input  logic [      ZUnitsW-1:0] job_zu_i,
    input  logic [PayloadBytesW-1:0] job_bytes_i,
    output logic                     busy_o,
    output logic                     done_o,

    // Bit array of the frame's set
    output logic                re_o,
    output logic [ColAddrW-1:0] raddr_o,
    input  logic [   LANES-1:0] rdata_i,

    // Payload stream
    output logic          pay_valid_o,
    input  logic          pay_ready_i,
    output payload_beat_t pay_o
);

  localparam int unsigned Unit = 16;
  localparam int unsigned RowUnits = BeatW / Unit;
  localparam int unsigned UnitW = $clog2(RowUnits);
  localparam int unsigned OutDepth = 4;
  localparam int unsigned OutCountW = $clog2(OutDepth + 1);

  logic active_q;
  ctx_t ctx_q;
  logic [BlockColW-1:0] kb_q;
  logic [ZUnitsW-1:0] zu_q;
  logic [PayloadBytesW-1:0] bytes_q;
  logic [BlockColW-1:0] read_col_q;
  logic reads_done_q;
  logic arrive_q;
  logic arrive_last_q;
  logic flush_q;
  logic job_take;
  logic col_read;
  logic [OutCountW-1:0] out_count;
  logic out_ready;

  assign job_take = job_valid_i && !active_q;
  assign job_ready_o = !active_q;

  // Read columns while the output buffer has room for their beats and the tail
  assign col_read = active_q && !reads_done_q &&
      32'(out_count) + 32'(arrive_q) + 32'(flush_q) + 2 <= OutDepth;

  // Place each column behind the bits already gathered
  logic [BeatW-1:0] gather_q;
  logic [UnitW-1:0] fill_q;
  logic [ZUnitsW:0] end_unit;
  logic [2*BeatW-1:0] placed;
  logic push;
  logic push_last;
  beat_t push_data;
  payload_beat_t push_beat;
  logic finish;

  assign end_unit = (ZUnitsW + 1)'(fill_q) + (ZUnitsW + 1)'(zu_q);
  assign placed   = {{BeatW{1'b0}}, gather_q} | ((2 * BeatW)'(rdata_i) << (Unit * fill_q));

  always_comb begin
    push = 1'b0;
    push_last = 1'b0;
    push_data = placed[BeatW-1:0];
    if (flush_q) begin
      push = 1'b1;
      push_last = 1'b1;
      push_data = gather_q;
    end else if (arrive_q) begin
      push = end_unit >= (ZUnitsW + 1)'(RowUnits) || arrive_last_q;
      push_last = arrive_last_q && end_unit <= (ZUnitsW + 1)'(RowUnits);
    end
  end

  assign finish = push && push_last;
  assign push_beat = '{ctx: ctx_q, bytes: bytes_q, last: push_last, data: push_data};

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      active_q <= 1'b0;
      read_col_q <= '0;
      reads_done_q <= 1'b0;
      arrive_q <= 1'b0;
      arrive_last_q <= 1'b0;
      flush_q <= 1'b0;
      fill_q <= '0;
    end else begin
      arrive_q <= col_read;
      arrive_last_q <= col_read && read_col_q == kb_q - 1'b1;
      flush_q <= arrive_q && arrive_last_q && end_unit > (ZUnitsW + 1)'(RowUnits);
      if (job_take) begin
        active_q <= 1'b1;
        read_col_q <= '0;
        reads_done_q <= 1'b0;
        fill_q <= '0;
      end else begin
        if (col_read) begin
          read_col_q   <= read_col_q + 1'b1;
          reads_done_q <= read_col_q == kb_q - 1'b1;
        end
        if (arrive_q) begin
          fill_q <= UnitW'(end_unit);
        end
        if (finish) begin
          active_q <= 1'b0;
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (job_take) begin
      ctx_q <= job_ctx_i;
      kb_q <= job_kb_i;
      zu_q <= job_zu_i;
      bytes_q <= job_bytes_i;
      gather_q <= '0;
    end else if (arrive_q) begin
      gather_q <= end_unit >= (ZUnitsW + 1)'(RowUnits) ? placed[2*BeatW-1:BeatW] :
          placed[BeatW-1:0];
    end
  end

  assign re_o = col_read;
  assign raddr_o = ColAddrW'(read_col_q);

  ks_fifo #(
      .WIDTH($bits(payload_beat_t)),
      .DEPTH(OutDepth)
  ) u_out (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (push),
      .in_ready_o (out_ready),
      .in_data_i  (push_beat),
      .out_valid_o(pay_valid_o),
      .out_ready_i(pay_ready_i),
      .out_data_o (pay_o),
      .count_o    (out_count)
  );

  assign busy_o = active_q;
  assign done_o = finish;

  logic pay_held;
  logic job_shape_ok;

  assign pay_held = pay_valid_o && !pay_ready_i;
  assign job_shape_ok = job_kb_i != '0 && job_zu_i >= ZUnitsW'(2) && 32'(job_zu_i) * Unit <= LANES;

  `KS_ASSERT(out_space_a, push |-> out_ready)
  `KS_ASSERT(pay_stable_a, pay_held |=> pay_valid_o && $stable(pay_o))
  `KS_ASSERT(job_shape_a, job_take |-> job_shape_ok)
  `KS_ASSERT(flush_alone_a, flush_q |-> !arrive_q)

endmodule
