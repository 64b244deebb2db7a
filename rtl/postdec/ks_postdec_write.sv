// AXI write address and data

`include "ks_assert.svh"

module ks_postdec_write
  import ks_pkg::*;
#(
    parameter int unsigned NUM_SRC = 3,
    localparam int unsigned SrcW = NUM_SRC > 1 ? $clog2(NUM_SRC) : 1,
    localparam int unsigned BeatCountW = PayloadBytesW - 4,
    localparam int unsigned ByteOffW = $clog2(BeatBytes)
) (
    input logic clk_i,
    input logic rst_ni,

    input  logic          [NUM_SRC-1:0] pay_valid_i,
    output logic          [NUM_SRC-1:0] pay_ready_o,
    input  payload_beat_t [NUM_SRC-1:0] pay_i,

    // Last beat of a source's payload taken
    output logic [NUM_SRC-1:0] src_done_o,

    // Payload record from the head
    input  logic                  rec_valid_i,
    output logic                  rec_ready_o,
    input  logic [      SrcW-1:0] rec_src_i,
    input  ctx_t                  rec_ctx_i,
    input  logic                  rec_member_i,
    input  logic [     AddrW-1:0] rec_dest_i,
    input  logic [  ByteOffW-1:0] rec_tail_i,
    input  logic [BeatCountW-1:0] rec_beats_i,

    output logic [    AddrW-1:0] awaddr_o,
    output logic [          7:0] awlen_o,
    output logic                 awvalid_o,
    input  logic                 awready_i,
    output logic [    BeatW-1:0] wdata_o,
    output logic [BeatBytes-1:0] wstrb_o,
    output logic                 wlast_o,
    output logic                 wvalid_o,
    input  logic                 wready_i,

    // Burst issued, for the response tracker
    output logic burst_valid_o,
    input  logic burst_ready_i,
    output ctx_t burst_ctx_o,
    output logic burst_last_o,

    // Beats of member payloads, which are not written
    output logic          mpay_valid_o,
    input  logic          mpay_ready_i,
    output payload_beat_t mpay_o,

    // CRC check of each payload, in payload order
    output logic crc_valid_o,
    output logic crc_ok_o,
    output logic crc_member_o,
    output ctx_t crc_ctx_o
);

  localparam int unsigned MaxBurst = 16;
  localparam int unsigned PageBytes = 4096;
  localparam int unsigned PageBeats = PageBytes / BeatBytes;
  localparam int unsigned PageBeatW = $clog2(PageBeats);
  localparam int unsigned PageW = $clog2(PageBytes);
  localparam int unsigned CrcBytesW = 6;
  localparam int unsigned WDepth = 2;
  localparam int unsigned WCountW = $clog2(WDepth + 1);
  localparam int unsigned RecDepth = 2;
  localparam int unsigned CrcDepth = 4;

  typedef struct packed {
    ctx_t ctx;
    logic [AddrW-1:0] dest;
    logic [BeatCountW-1:0] beats;
  } aw_rec_t;

  typedef struct packed {
    logic [SrcW-1:0] src;
    ctx_t ctx;
    logic member;
    logic [PageBeatW-1:0] page;
    logic [ByteOffW-1:0] tail;
    logic [BeatCountW-1:0] beats;
  } w_rec_t;

  typedef struct packed {
    beat_t data;
    logic [BeatBytes-1:0] strb;
    logic last;
  } w_beat_t;

  // Limit a burst to 16 beats inside its 4 KiB page
  function automatic logic [BeatCountW-1:0] burst_beats(input logic [BeatCountW-1:0] left,
                                                        input logic [PageBeatW-1:0] page);
    logic [BeatCountW-1:0] to_page_end;
    logic [BeatCountW-1:0] beats;
    to_page_end = BeatCountW'(PageBeats) - BeatCountW'(page);
    beats = BeatCountW'(MaxBurst);
    if (left < beats) beats = left;
    if (to_page_end < beats) beats = to_page_end;
    return beats;
  endfunction

  // Queue each record for the address and data sides
  logic aw_rec_ready, w_rec_ready;
  logic rec_push;
  aw_rec_t aw_rec_in, aw_rec;
  w_rec_t w_rec_in, w_rec;
  logic aw_rec_valid, w_rec_valid;
  logic aw_load, w_load;

  assign rec_ready_o = aw_rec_ready && w_rec_ready;
  assign rec_push = rec_valid_i && rec_ready_o;

  assign aw_rec_in = '{ctx: rec_ctx_i, dest: rec_dest_i, beats: rec_beats_i};
  assign w_rec_in = '{
          src: rec_src_i,
          ctx: rec_ctx_i,
          member: rec_member_i,
          page: rec_dest_i[PageW-1:ByteOffW],
          tail: rec_tail_i,
          beats: rec_beats_i
      };

  ks_fifo #(
      .WIDTH($bits(aw_rec_t)),
      .DEPTH(RecDepth)
  ) u_aw_rec (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (rec_push && !rec_member_i),
      .in_ready_o (aw_rec_ready),
      .in_data_i  (aw_rec_in),
      .out_valid_o(aw_rec_valid),
      .out_ready_i(aw_load),
      .out_data_o (aw_rec),
      /* verilator lint_off PINCONNECTEMPTY */
      // Fill level not needed, the ready is enough
      .count_o    ()
      /* verilator lint_on PINCONNECTEMPTY */
  );

  ks_fifo #(
      .WIDTH($bits(w_rec_t)),
      .DEPTH(RecDepth)
  ) u_w_rec (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (rec_push),
      .in_ready_o (w_rec_ready),
      .in_data_i  (w_rec_in),
      .out_valid_o(w_rec_valid),
      .out_ready_i(w_load),
      .out_data_o (w_rec),
      /* verilator lint_off PINCONNECTEMPTY */
      // Fill level not needed, the ready is enough
      .count_o    ()
      /* verilator lint_on PINCONNECTEMPTY */
  );

  // Generate the bursts of each payload

  logic aw_active_q;
  ctx_t aw_ctx_q;
  logic [AddrW-1:0] aw_addr_q;
  logic [BeatCountW-1:0] aw_left_q;
  logic awvalid_q;
  logic [AddrW-1:0] awaddr_q;
  logic [7:0] awlen_q;

  logic aw_slot_free;
  logic aw_issue;
  logic [BeatCountW-1:0] aw_len;
  logic aw_last;
  logic [PageBeatW:0] aw_page_sum;
  logic [AddrW-PageW-1:0] aw_page_next;
  logic [AddrW-1:0] aw_addr_next;

  assign aw_slot_free = !awvalid_q || awready_i;
  assign aw_len = burst_beats(aw_left_q, aw_addr_q[PageW-1:ByteOffW]);
  assign aw_last = aw_left_q == aw_len;
  assign burst_valid_o = aw_active_q && aw_slot_free;
  assign aw_issue = burst_valid_o && burst_ready_i;
  assign aw_load = aw_rec_valid && (!aw_active_q || (aw_issue && aw_last));

  // Step the address, carrying into the page number at a page end
  assign aw_page_sum = {1'b0, aw_addr_q[PageW-1:ByteOffW]} + (PageBeatW + 1)'(aw_len);
  assign aw_page_next = aw_addr_q[AddrW-1:PageW] + 1'b1;
  assign aw_addr_next = {
    aw_page_sum[PageBeatW] ? aw_page_next : aw_addr_q[AddrW-1:PageW],
    aw_page_sum[PageBeatW-1:0],
    ByteOffW'(0)
  };

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      aw_active_q <= 1'b0;
      aw_left_q   <= '0;
      awvalid_q   <= 1'b0;
    end else begin
      if (aw_load) begin
        aw_active_q <= 1'b1;
        aw_left_q   <= aw_rec.beats;
      end else if (aw_issue) begin
        aw_active_q <= !aw_last;
        aw_left_q   <= aw_left_q - aw_len;
      end
      if (aw_issue) begin
        awvalid_q <= 1'b1;
      end else if (awready_i) begin
        awvalid_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (aw_load) begin
      aw_ctx_q  <= aw_rec.ctx;
      aw_addr_q <= aw_rec.dest;
    end else if (aw_issue) begin
      aw_addr_q <= aw_addr_next;
    end
    if (aw_issue) begin
      awaddr_q <= aw_addr_q;
      awlen_q  <= 8'(aw_len - 1'b1);
    end
  end

  assign awvalid_o = awvalid_q;
  assign awaddr_o = awaddr_q;
  assign awlen_o = awlen_q;
  assign burst_ctx_o = aw_ctx_q;
  assign burst_last_o = aw_last;

  // Stream the beats of each payload

  logic cur_valid_q, cur_valid_d;
  logic [SrcW-1:0] cur_src_q, cur_src_d;
  ctx_t cur_ctx_q, cur_ctx_d;
  logic [BeatCountW-1:0] cur_left_q, cur_left_d;
  logic [BeatCountW-1:0] cur_burst_q, cur_burst_d;
  logic [PageBeatW-1:0] cur_page_q, cur_page_d;
  logic [ByteOffW-1:0] cur_tail_q, cur_tail_d;
  logic cur_first_q, cur_first_d;
  logic cur_member_q, cur_member_d;
  logic [NUM_SRC-1:0] src_ready_q, src_ready_d;

  logic crc_ready;
  logic offer;
  logic take;
  payload_beat_t beat;
  logic beat_last;
  logic beat_wlast;
  logic [BeatBytes-1:0] tail_strb;
  logic [CrcBytesW-1:0] beat_bytes;
  w_beat_t w_in;
  w_beat_t w_out;
  logic w_ready;
  logic w_pop;
  logic [WCountW-1:0] w_count;
  logic [WCountW-1:0] w_count_next;
  logic w_room;
  logic w_push;
  logic m_push;
  logic m_pop;
  logic m_ready;
  logic [WCountW-1:0] m_count;
  logic [WCountW-1:0] m_count_next;
  logic m_room;

  // Offer the current source's beat to the W queue and the CRC together
  assign offer = |(pay_valid_i & src_ready_q);
  assign take = offer && crc_ready;
  assign pay_ready_o = crc_ready ? src_ready_q : '0;

  always_comb begin
    beat = '0;
    for (int unsigned i = 0; i < NUM_SRC; i++) begin
      if (cur_src_q == SrcW'(i)) beat = pay_i[i];
    end
  end

  assign beat_last  = cur_left_q == BeatCountW'(1);
  assign beat_wlast = cur_burst_q == BeatCountW'(1);

  // Strobe only the payload's own bytes on a partial last beat
  always_comb begin
    for (int unsigned i = 0; i < BeatBytes; i++) begin
      tail_strb[i] = ByteOffW'(i) < cur_tail_q;
    end
  end

  always_comb begin
    w_in.data  = beat.data;
    w_in.strb  = '1;
    w_in.last  = beat_wlast;
    beat_bytes = CrcBytesW'(BeatBytes);
    if (beat_last && cur_tail_q != '0) begin
      w_in.strb  = tail_strb;
      beat_bytes = CrcBytesW'(cur_tail_q);
    end
  end

  // Advance within the payload and load the next record at its end
  always_comb begin
    cur_valid_d = cur_valid_q;
    cur_src_d = cur_src_q;
    cur_ctx_d = cur_ctx_q;
    cur_left_d = cur_left_q;
    cur_burst_d = cur_burst_q;
    cur_page_d = cur_page_q;
    cur_tail_d = cur_tail_q;
    cur_first_d = cur_first_q;
    cur_member_d = cur_member_q;
    if (take) begin
      cur_left_d  = cur_left_q - 1'b1;
      cur_page_d  = cur_page_q + 1'b1;
      cur_first_d = 1'b0;
      if (beat_wlast) begin
        cur_burst_d = burst_beats(cur_left_q - 1'b1, cur_page_q + 1'b1);
      end else begin
        cur_burst_d = cur_burst_q - 1'b1;
      end
      if (beat_last) begin
        cur_valid_d = 1'b0;
      end
    end
    if (w_load) begin
      cur_valid_d = 1'b1;
      cur_src_d = w_rec.src;
      cur_ctx_d = w_rec.ctx;
      cur_left_d = w_rec.beats;
      cur_burst_d = burst_beats(w_rec.beats, w_rec.page);
      cur_page_d = w_rec.page;
      cur_tail_d = w_rec.tail;
      cur_first_d = 1'b1;
      cur_member_d = w_rec.member;
    end
  end

  assign w_load = w_rec_valid && (!cur_valid_q || (take && beat_last));

  // Grant next cycle's beat only while its queue keeps a free entry
  assign w_push = take && !cur_member_q;
  assign m_push = take && cur_member_q;
  assign w_pop = wvalid_o && wready_i;
  assign m_pop = mpay_valid_o && mpay_ready_i;
  assign w_count_next = w_count + WCountW'(w_push) - WCountW'(w_pop);
  assign m_count_next = m_count + WCountW'(m_push) - WCountW'(m_pop);
  assign w_room = w_count_next != WCountW'(WDepth);
  assign m_room = m_count_next != WCountW'(WDepth);

  always_comb begin
    src_ready_d = '0;
    for (int unsigned i = 0; i < NUM_SRC; i++) begin
      src_ready_d[i] = (cur_member_d ? m_room : w_room) && cur_valid_d && cur_src_d == SrcW'(i);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cur_valid_q <= 1'b0;
      cur_src_q <= '0;
      cur_ctx_q <= '0;
      cur_left_q <= '0;
      cur_burst_q <= '0;
      cur_page_q <= '0;
      cur_tail_q <= '0;
      cur_first_q <= 1'b0;
      cur_member_q <= 1'b0;
      src_ready_q <= '0;
    end else begin
      cur_valid_q <= cur_valid_d;
      cur_src_q <= cur_src_d;
      cur_ctx_q <= cur_ctx_d;
      cur_left_q <= cur_left_d;
      cur_burst_q <= cur_burst_d;
      cur_page_q <= cur_page_d;
      cur_tail_q <= cur_tail_d;
      cur_first_q <= cur_first_d;
      cur_member_q <= cur_member_d;
      src_ready_q <= src_ready_d;
    end
  end

  always_comb begin
    src_done_o = '0;
    for (int unsigned i = 0; i < NUM_SRC; i++) begin
      src_done_o[i] = take && beat_last && cur_src_q == SrcW'(i);
    end
  end

  ks_fifo #(
      .WIDTH($bits(w_beat_t)),
      .DEPTH(WDepth)
  ) u_w_queue (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (w_push),
      .in_ready_o (w_ready),
      .in_data_i  (w_in),
      .out_valid_o(wvalid_o),
      .out_ready_i(wready_i),
      .out_data_o (w_out),
      .count_o    (w_count)
  );

  assign wdata_o = w_out.data;
  assign wstrb_o = w_out.strb;
  assign wlast_o = w_out.last;

  ks_fifo #(
      .WIDTH($bits(payload_beat_t)),
      .DEPTH(WDepth)
  ) u_member_queue (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (m_push),
      .in_ready_o (m_ready),
      .in_data_i  (beat),
      .out_valid_o(mpay_valid_o),
      .out_ready_i(mpay_ready_i),
      .out_data_o (mpay_o),
      .count_o    (m_count)
  );

  // Tag each CRC outcome with its payload, which ends 3 cycles earlier
  logic tag_ready;
  logic tag_valid;
  logic [CtxW:0] tag;

  ks_fifo #(
      .WIDTH(CtxW + 1),
      .DEPTH(CrcDepth)
  ) u_crc_tag (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (take && beat_last),
      .in_ready_o (tag_ready),
      .in_data_i  ({cur_member_q, cur_ctx_q}),
      .out_valid_o(tag_valid),
      .out_ready_i(crc_valid_o),
      .out_data_o (tag),
      /* verilator lint_off PINCONNECTEMPTY */
      // Fill level not needed, the ready is enough
      .count_o    ()
      /* verilator lint_on PINCONNECTEMPTY */
  );

  assign crc_member_o = tag[CtxW];
  assign crc_ctx_o = tag[CtxW-1:0];

  // Check the payload with its own trailing CRC field
  ks_crc32 u_crc (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .in_valid_i      (offer),
      .in_ready_o      (crc_ready),
      .in_first_i      (cur_first_q),
      .in_last_i       (beat_last),
      .in_data_i       (beat.data),
      .in_bytes_i      (beat_bytes),
      .out_valid_o     (crc_valid_o),
      /* verilator lint_off PINCONNECTEMPTY */
      // The residue check covers the CRC field, so the CRC value is not needed
      .out_crc_o       (),
      /* verilator lint_on PINCONNECTEMPTY */
      .out_residue_ok_o(crc_ok_o)
  );

  // Check the records
  `KS_ASSERT(rec_beats_nonzero_a, rec_valid_i |-> rec_beats_i != '0)

  // Check the AXI address and data channels
  `KS_ASSERT(aw_stable_a, awvalid_o && !awready_i |=> awvalid_o && $stable({awaddr_o, awlen_o}))
  `KS_ASSERT(w_stable_a, wvalid_o && !wready_i |=> wvalid_o && $stable({wdata_o, wstrb_o, wlast_o}))
  `KS_ASSERT(aw_burst_max_a, awvalid_o |-> 32'(awlen_o) < MaxBurst)
  `KS_ASSERT(aw_page_a, awvalid_o |-> 32'(awaddr_o[PageW-1:ByteOffW]) + 32'(awlen_o) < PageBeats)
  `KS_ASSERT(aw_aligned_a, awvalid_o |-> awaddr_o[ByteOffW-1:0] == '0)
  `KS_ASSERT(aw_len_nonzero_a, aw_active_q |-> aw_len != '0)
  `KS_ASSERT(aw_burst_ready_a, aw_issue |-> aw_slot_free)
  `KS_ASSERT_KNOWN(aw_valid_known_a, awvalid_o)
  `KS_ASSERT_KNOWN(w_valid_known_a, wvalid_o)
  `KS_ASSERT_KNOWN(aw_known_a, awvalid_o ? {awaddr_o, awlen_o} : '0)
  `KS_ASSERT_KNOWN(w_ctrl_known_a, wvalid_o ? {wstrb_o, wlast_o} : '0)

  // Check the beats a source hands over
  `KS_ASSERT(ready_onehot_a, $onehot0(src_ready_q))
  `KS_ASSERT(w_queue_room_a, w_push |-> w_ready)
  `KS_ASSERT(member_queue_room_a, m_push |-> m_ready)
  `KS_ASSERT(crc_tag_room_a, take && beat_last |-> tag_ready)
  `KS_ASSERT(crc_tag_valid_a, crc_valid_o |-> tag_valid)
  `KS_ASSERT(mpay_stable_a, mpay_valid_o && !mpay_ready_i |=> mpay_valid_o && $stable(mpay_o))
  `KS_ASSERT_KNOWN(mpay_valid_known_a, mpay_valid_o)
  `KS_ASSERT(beat_ctx_a, take |-> beat.ctx == cur_ctx_q)
  `KS_ASSERT(beat_last_a, take |-> beat.last == beat_last)
  `KS_ASSERT(beat_tail_a, take |-> beat.bytes[ByteOffW-1:0] == cur_tail_q)
  `KS_ASSERT(burst_left_a, cur_valid_q |-> cur_burst_q != '0 && cur_burst_q <= cur_left_q)
  `KS_ASSERT_KNOWN(pay_ready_known_a, pay_ready_o)

`ifndef SYNTHESIS
  // Match the beats of every W burst against its awlen, whichever channel runs ahead
  int unsigned aw_beats_queue[$];
  int unsigned w_beats_queue [$];
  int unsigned w_beats_seen;

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      aw_beats_queue.delete();
      w_beats_queue.delete();
      w_beats_seen <= 0;
    end else begin
      if (awvalid_o && awready_i) begin
        aw_beats_queue.push_back(32'(awlen_o) + 1);
      end
      if (wvalid_o && wready_i && wlast_o) begin
        w_beats_queue.push_back(w_beats_seen + 1);
        w_beats_seen <= 0;
      end else if (wvalid_o && wready_i) begin
        w_beats_seen <= w_beats_seen + 1;
      end
      while (aw_beats_queue.size() != 0 && w_beats_queue.size() != 0) begin
        w_burst_length_a :
        assert (aw_beats_queue[0] == w_beats_queue[0])
        else
          $error("%m: W burst of %0d beats for awlen %0d", w_beats_queue[0], aw_beats_queue[0] - 1);
        void'(aw_beats_queue.pop_front());
        void'(w_beats_queue.pop_front());
      end
    end
  end
`endif

endmodule
