// LLR adaptation frame tracking and index buffer

`include "ks_assert.svh"

module ks_adapt_frame
  import ks_pkg::*;
  import ks_adapt_pkg::*;
#(
    parameter int unsigned HOST_CTX = MaxHostCtx,
    parameter int unsigned MAX_Z = MaxZ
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

    input  logic room_i,
    output logic credit_o,

    output logic       open_valid_o,
    output adapt_tag_t open_tag_o,
    output adapt_key_t open_key_o,

    output logic        beat_valid_o,
    output logic        beat_last_o,
    output beat_t       beat_data_o,
    output beat_index_t beat_index_o,
    output beat_bits_t  beat_bits_o,

    output logic drop_o
);

  localparam int unsigned Rows = index_rows(MAX_Z);
  localparam int unsigned IndexAddrW = $clog2(Rows);
  localparam int unsigned PendingDepth = 8;
  localparam int unsigned PendingCountW = $clog2(PendingDepth + 1);
  localparam int unsigned PayloadBitsW = PayloadBytesW + 3;

  // Decide at dispatch whether the frame is counted
  logic disp_counted;
  adapt_key_t disp_key;

  assign disp_counted = 32'(disp_i.tag.ctx) < HOST_CTX && enable_i && mask_i[disp_i.profile] &&
      !sweep_i && !flush_i;

  assign disp_key = '{
          group: group_i[disp_i.profile],
          page_type: disp_i.page_type,
          bucket: disp_i.bucket,
          seven: disp_i.seven
      };

  // Frame state
  logic frame_d, frame_q;
  logic counted_d, counted_q;
  logic opened_d, opened_q;
  logic converged_d, converged_q;
  adapt_tag_t tag_q;
  adapt_key_t key_q;
  logic [BeatIndexW-1:0] pay_beat_q;
  logic failed;
  logic pay_first;
  logic pay_counted;
  logic drop;

  assign failed = res_valid_i && !res_converged_i;
  assign pay_first = pay_valid_i && counted_q && !opened_q;
  assign pay_counted = pay_valid_i && counted_q && (opened_q || !flush_i);

  // A frame without an entry is dropped at a failed result or a flush
  assign drop = counted_q && !opened_q && (flush_i || failed);

  always_comb begin
    frame_d = frame_q;
    counted_d = counted_q;
    opened_d = opened_q;
    converged_d = converged_q;
    if (drop) begin
      counted_d = 1'b0;
    end
    if (failed) begin
      frame_d = 1'b0;
    end
    if (res_valid_i && res_converged_i) begin
      converged_d = 1'b1;
    end
    if (pay_counted) begin
      opened_d = 1'b1;
    end
    if (pay_valid_i && pay_i.last) begin
      frame_d = 1'b0;
      counted_d = 1'b0;
      opened_d = 1'b0;
      converged_d = 1'b0;
    end
    if (disp_valid_i) begin
      frame_d = 1'b1;
      counted_d = disp_counted;
      opened_d = 1'b0;
      converged_d = 1'b0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      frame_q <= 1'b0;
      counted_q <= 1'b0;
      opened_q <= 1'b0;
      converged_q <= 1'b0;
      pay_beat_q <= '0;
    end else begin
      frame_q <= frame_d;
      counted_q <= counted_d;
      opened_q <= opened_d;
      converged_q <= converged_d;
      if (pay_valid_i) begin
        pay_beat_q <= pay_i.last ? '0 : pay_beat_q + 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (disp_valid_i) begin
      tag_q <= disp_i.tag;
      key_q <= disp_key;
    end
  end

  assign drop_o = drop;

  // Register the credit from the frame's counted bit and the queue room
  logic credit_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      credit_q <= 1'b1;
    end else begin
      credit_q <= !counted_d || room_i;
    end
  end

  assign credit_o = credit_q;

  // Pair each returned row with its request
  adapt_row_t pending_row;
  logic pending_valid;
  logic pending_ready;
  logic [PendingCountW-1:0] pending_count;

  ks_fifo #(
      .WIDTH($bits(adapt_row_t)),
      .DEPTH(PendingDepth)
  ) u_pending (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (row_valid_i),
      .in_ready_o (pending_ready),
      .in_data_i  (row_i),
      .out_valid_o(pending_valid),
      .out_ready_i(row_data_valid_i),
      .out_data_o (pending_row),
      .count_o    (pending_count)
  );

  // Register the row write of a counted frame. The rows come from the staging
  // RAM output, so the extra cycle keeps the index RAMs off that path.
  logic write_q;
  adapt_row_t write_row_q;
  beat_t write_data_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      write_q <= 1'b0;
    end else begin
      write_q <= row_data_valid_i && counted_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (row_data_valid_i) begin
      write_row_q  <= pending_row;
      write_data_q <= row_data_i;
    end
  end

  // Read the row of the next payload beat in every cycle of a counted
  // payload, so that no handshake reaches the RAM enables
  logic read;
  beat_index_t index_rdata;

  assign read = counted_q && converged_q;

  for (genvar p = 0; p < IndexPlanes; p++) begin : g_plane
    logic write;
    logic [IndexAddrW-1:0] addr;

    assign write = write_q && 32'(write_row_q.plane) == p;
    assign addr  = write ? IndexAddrW'(write_row_q.beat) : IndexAddrW'(pay_beat_q);

    ks_ram_sp #(
        .WIDTH(BeatW),
        .DEPTH(Rows)
    ) u_index (
        .clk_i  (clk_i),
        .rst_ni (rst_ni),
        .req_i  (write || read),
        .we_i   (write),
        .addr_i (addr),
        .wdata_i(write_data_q),
        .rdata_o(index_rdata[p])
    );
  end

  // Count the payload bits of the beat
  logic [PayloadBitsW-1:0] payload_bits;
  logic [PayloadBitsW-1:0] beat_start;
  logic [PayloadBitsW-1:0] remaining;
  beat_bits_t beat_bits;

  assign payload_bits = {pay_i.bytes, 3'b000};
  assign beat_start = PayloadBitsW'({pay_beat_q, 8'h00});
  assign remaining = payload_bits - beat_start;

  always_comb begin
    if (payload_bits <= beat_start) begin
      beat_bits = '0;
    end else if (remaining >= PayloadBitsW'(BeatW)) begin
      beat_bits = BeatBitsW'(BeatW);
    end else begin
      beat_bits = BeatBitsW'(remaining);
    end
  end

  // Hand the beat to the counts and open the entry at the first beat
  logic beat_valid_q;
  logic beat_last_q;
  logic open_valid_q;
  logic beat_seven_q;
  beat_t beat_data_q;
  beat_bits_t beat_bits_q;
  adapt_tag_t open_tag_q;
  adapt_key_t open_key_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      beat_valid_q <= 1'b0;
      beat_last_q  <= 1'b0;
      open_valid_q <= 1'b0;
    end else begin
      beat_valid_q <= pay_counted;
      beat_last_q  <= pay_counted && pay_i.last;
      open_valid_q <= pay_first && !flush_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (pay_counted) begin
      beat_data_q  <= pay_i.data;
      beat_bits_q  <= beat_bits;
      beat_seven_q <= key_q.seven;
    end
    if (pay_first) begin
      open_tag_q <= tag_q;
      open_key_q <= key_q;
    end
  end

  assign open_valid_o = open_valid_q;
  assign open_tag_o   = open_tag_q;
  assign open_key_o   = open_key_q;

  assign beat_valid_o = beat_valid_q;
  assign beat_last_o  = beat_last_q;
  assign beat_data_o  = beat_data_q;
  assign beat_bits_o  = beat_bits_q;

  // Plane 2 of a three-strobe frame holds an older frame's rows
  always_comb begin
    beat_index_o = index_rdata;
    if (!beat_seven_q) begin
      beat_index_o[IndexPlanes-1] = '0;
    end
  end

  `KS_ASSERT_INIT(rows_check, Rows >= 2 && Rows <= (1 << BeatIndexW))

  // Taps
  `KS_ASSERT(disp_idle_a, disp_valid_i |-> !frame_q || failed || pay_valid_i && pay_i.last)
  `KS_ASSERT(res_in_frame_a, res_valid_i |-> frame_q && !converged_q)
  `KS_ASSERT(pay_after_result_a, pay_valid_i && counted_q |-> converged_q)
  `KS_ASSERT(pay_context_a, pay_counted |-> pay_i.ctx == tag_q.ctx)
  `KS_ASSERT(pay_bits_a, pay_counted |-> beat_bits != '0)
  `KS_ASSERT(row_pending_room_a, row_valid_i |-> pending_ready)
  `KS_ASSERT(row_data_pending_a, row_data_valid_i |-> pending_valid)
  `KS_ASSERT(pending_bound_a, 32'(pending_count) <= PendingDepth)

  // Index buffer
  `KS_ASSERT(index_write_not_read_a, !(write_q && read))
  `KS_ASSERT(index_write_row_a,
             write_q |-> 32'(write_row_q.beat) < Rows && 32'(write_row_q.plane) < IndexPlanes)
  `KS_ASSERT(index_read_row_a, pay_counted |-> 32'(pay_beat_q) < Rows)

  // Frame state
  `KS_ASSERT(counted_in_frame_a, counted_q |-> frame_q)
  `KS_ASSERT(opened_counted_a, opened_q |-> counted_q && converged_q)
  `KS_ASSERT(open_before_beats_a, beat_valid_o && !$past(opened_q) |-> open_valid_o)
  `KS_ASSERT_KNOWN(credit_known_a, credit_o)
  `KS_ASSERT_KNOWN(open_valid_known_a, open_valid_o)
  `KS_ASSERT_KNOWN(beat_valid_known_a, beat_valid_o)
  `KS_ASSERT_KNOWN(drop_known_a, drop_o)

  `KS_COVER(flush_before_open_c, flush_i && pay_first)
  `KS_COVER(credit_held_c, res_valid_i && res_converged_i && counted_q && !credit_o)

endmodule
