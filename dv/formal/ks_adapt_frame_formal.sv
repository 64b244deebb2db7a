// Adaptation frame tracker proof harness

module ks_adapt_frame_formal
  import ks_pkg::*;
  import ks_adapt_pkg::*;
  import ks_adapt_env_pkg::*;
#(
    parameter int unsigned HOST_CTX = 2,
    parameter int unsigned MAX_Z = 4,
    parameter int unsigned CTX_BITS = 2,
    parameter int unsigned LOAD_CYCLES = 8
) (
    input logic clk_i,
    input logic rst_ni,

    input logic                           enable_i,
    input logic         [NumProfiles-1:0] mask_i,
    input media_group_t [NumProfiles-1:0] group_i,
    input logic                           sweep_i,
    input logic                           flush_i,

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

    input logic room_i
);

  localparam int unsigned Rows = index_rows(MAX_Z);
  localparam int unsigned PayloadBitsW = PayloadBytesW + 3;
  localparam int unsigned LoadCountW = $clog2(LOAD_CYCLES + 1);

  logic credit;
  logic open_valid;
  adapt_tag_t open_tag;
  adapt_key_t open_key;
  logic beat_valid;
  logic beat_last;
  beat_t beat_data;
  beat_index_t beat_index;
  beat_bits_t beat_bits;
  logic drop;

  ks_adapt_frame #(
      .HOST_CTX(HOST_CTX),
      .MAX_Z   (MAX_Z)
  ) u_frame (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .enable_i        (enable_i),
      .mask_i          (mask_i),
      .group_i         (group_i),
      .sweep_i         (sweep_i),
      .flush_i         (flush_i),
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
      .room_i          (room_i),
      .credit_o        (credit),
      .open_valid_o    (open_valid),
      .open_tag_o      (open_tag),
      .open_key_o      (open_key),
      .beat_valid_o    (beat_valid),
      .beat_last_o     (beat_last),
      .beat_data_o     (beat_data),
      .beat_index_o    (beat_index),
      .beat_bits_o     (beat_bits),
      .drop_o          (drop)
  );

  logic started_q = 1'b0;

  // Start in reset
  always_ff @(posedge clk_i) begin
    started_q <= 1'b1;
  end

  always_comb begin
    if (!started_q) begin
      assume (!rst_ni);
    end
  end

  // Soft decoder as the taps see it
  dec_state_e dec_q;
  logic [LoadCountW-1:0] load_cycles_q;
  logic [CTX_BITS-1:0] frame_ctx_q;
  logic [BeatIndexW-1:0] beat_q;
  logic [PayloadBytesW-1:0] bytes_q;
  logic failed;
  logic converged;
  logic last;

  // Load for at least eight cycles, because the first staging row of a
  // frame returns at least eight cycles after its dispatch and the decoder
  // loads before it decodes
  ks_adapt_dec_env #(
      .CTX_BITS   (CTX_BITS),
      .MAX_Z      (MAX_Z),
      .LOAD_CYCLES(LOAD_CYCLES)
  ) u_dec (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .disp_valid_i   (disp_valid_i),
      .disp_i         (disp_i),
      .res_valid_i    (res_valid_i),
      .res_converged_i(res_converged_i),
      .pay_valid_i    (pay_valid_i),
      .pay_i          (pay_i),
      .credit_i       (credit),
      .state_o        (dec_q),
      .load_cycles_o  (load_cycles_q),
      .frame_ctx_o    (frame_ctx_q),
      .beat_o         (beat_q),
      .bytes_o        (bytes_q),
      .failed_o       (failed),
      .converged_o    (converged),
      .last_o         (last)
  );

  // Hold the other taps to the rules of the specification
  always_comb begin
    // Contexts below 2^CTX_BITS, of which HOST_CTX are host contexts
    assume (disp_i.tag.ctx < ctx_t'(1 << CTX_BITS));

    // Staging rows return while the frame loads
    if (row_data_valid_i) begin
      assume (dec_q == DecLoad && load_cycles_q == LoadCountW'(LOAD_CYCLES) && !res_valid_i);
    end
  end

  // Counted state of the current frame, by the rules of the specification
  typedef enum logic [1:0] {
    FrameUncounted = 2'd0,
    FrameWaiting   = 2'd1,
    FrameOpened    = 2'd2
  } frame_state_e;

  frame_state_e state_q, state_d;
  adapt_tag_t tag_q;
  adapt_key_t key_q;
  logic counted_at_dispatch;
  logic expect_drop;
  logic expect_open;
  logic expect_beat;
  logic [PayloadBitsW-1:0] payload_bits;
  logic [PayloadBitsW-1:0] beat_start;
  beat_bits_t expect_bits;

  assign counted_at_dispatch = disp_i.tag.ctx < ctx_t'(HOST_CTX) && enable_i &&
      mask_i[disp_i.profile] && !sweep_i && !flush_i;

  assign expect_drop = state_q == FrameWaiting && (failed || flush_i);
  assign expect_open = state_q == FrameWaiting && pay_valid_i && !flush_i;
  assign expect_beat = pay_valid_i && (state_q == FrameOpened || expect_open);

  // Count min(256, K - 256b) bits in beat b
  assign payload_bits = PayloadBitsW'(pay_i.bytes) * PayloadBitsW'(8);
  assign beat_start = PayloadBitsW'(beat_q) * PayloadBitsW'(BeatW);
  assign expect_bits = payload_bits - beat_start >= PayloadBitsW'(BeatW) ?
      BeatBitsW'(BeatW) : BeatBitsW'(payload_bits - beat_start);

  always_comb begin
    state_d = state_q;
    if (expect_drop) begin
      state_d = FrameUncounted;
    end
    if (expect_open) begin
      state_d = FrameOpened;
    end
    if (last) begin
      state_d = FrameUncounted;
    end
    if (disp_valid_i) begin
      state_d = counted_at_dispatch ? FrameWaiting : FrameUncounted;
    end
  end

  // Expected outputs, one cycle after the tap handshakes
  logic credit_q;
  logic room_q;
  logic open_q;
  logic beat_valid_q;
  logic beat_last_q;
  beat_bits_t beat_bits_q;
  adapt_tag_t open_tag_q;
  adapt_key_t open_key_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= FrameUncounted;
      credit_q <= 1'b1;
      room_q <= 1'b0;
      open_q <= 1'b0;
      beat_valid_q <= 1'b0;
      beat_last_q <= 1'b0;
    end else begin
      state_q <= state_d;
      credit_q <= state_d == FrameUncounted || room_i;
      room_q <= room_i;
      open_q <= expect_open;
      beat_valid_q <= expect_beat;
      beat_last_q <= expect_beat && last;
    end
  end

  always_ff @(posedge clk_i) begin
    if (disp_valid_i) begin
      tag_q <= disp_i.tag;
      key_q <= '{
          group: group_i[disp_i.profile],
          page_type: disp_i.page_type,
          bucket: disp_i.bucket,
          seven: disp_i.seven
      };
    end
    if (expect_open) begin
      open_tag_q <= tag_q;
      open_key_q <= key_q;
    end
    if (expect_beat) begin
      beat_bits_q <= expect_bits;
    end
  end

  // Check that the credit follows the room one cycle later and stays high
  // for a frame that is not counted
  credit_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (credit == credit_q));

  credit_room_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (!room_q || credit));

  credit_uncounted_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (state_q != FrameUncounted || credit));

  // Check every output event against the frame's state
  open_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (open_valid == open_q));

  open_fields_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (!open_valid ||
      open_tag == open_tag_q && open_key == open_key_q));

  drop_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (drop == expect_drop));

  beat_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (beat_valid == beat_valid_q &&
      beat_last == beat_last_q));

  beat_bits_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (!beat_valid ||
      beat_bits == beat_bits_q && beat_bits != '0));

  // Count the opens, drops and last beats of each frame at the outputs. An
  // open or a beat belongs to the frame of the cycle before, which is the
  // previous frame in the cycle after a dispatch.
  localparam int unsigned EventW = 2;

  typedef struct packed {
    logic counted;
    logic [EventW-1:0] opens;
    logic [EventW-1:0] drops;
    logic [EventW-1:0] lasts;
  } frame_record_t;

  frame_record_t current_q, current_d;
  frame_record_t previous_q, previous_d;
  logic dispatched_q;
  logic previous_ok;

  always_comb begin
    current_d  = current_q;
    previous_d = previous_q;
    current_d.drops += EventW'(drop);
    if (dispatched_q) begin
      previous_d.opens += EventW'(open_valid);
      previous_d.lasts += EventW'(beat_last);
    end else begin
      current_d.opens += EventW'(open_valid);
      current_d.lasts += EventW'(beat_last);
    end

    // A counted frame ends once, by a drop before its first beat or by its
    // last beat after one open. A frame not counted leaves no event.
    previous_ok = previous_d.counted ?
        previous_d.drops + previous_d.lasts == EventW'(1) && previous_d.opens == previous_d.lasts :
        previous_d.drops == '0 && previous_d.opens == '0 && previous_d.lasts == '0;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      current_q <= '0;
      previous_q <= '0;
      dispatched_q <= 1'b0;
    end else begin
      dispatched_q <= disp_valid_i;
      previous_q <= previous_d;
      current_q <= current_d;
      if (disp_valid_i) begin
        previous_q <= current_d;
        current_q  <= '{counted: counted_at_dispatch, default: '0};
      end
    end
  end

  frame_events_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (current_d.opens <= EventW'(1) &&
      current_d.drops + current_d.lasts <= EventW'(1) && current_d.opens >= current_d.lasts &&
      (current_d.counted || current_d == '0)));

  frame_end_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (!dispatched_q || previous_ok));

  // Check that the index buffer is never written while it is read, and is
  // read only within its rows
  index_exclusive_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (!(u_frame.write_q && u_frame.read)));

  index_row_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (!u_frame.read ||
      32'(u_frame.pay_beat_q) < Rows));

  // Cover a counted frame held by the credit, and one dropped by a flush
  // after its result
  credit_held_c :
  cover property (@(posedge clk_i) disable iff (!rst_ni) (dec_q == DecWait && !credit &&
      state_q == FrameWaiting));

  flush_drop_c :
  cover property (@(posedge clk_i) disable iff (!rst_ni) (flush_i && dec_q == DecWait &&
      state_q == FrameWaiting));

endmodule
