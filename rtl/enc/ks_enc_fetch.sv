// Data part reads and input FIFO

`include "ks_assert.svh"

module ks_enc_fetch
  import ks_pkg::*;
  import ks_enc_pkg::*;
#(
    parameter int unsigned FIFO_DEPTH = EncFifoDepth
) (
    input logic clk_i,
    input logic rst_ni,

    input  logic       job_valid_i,
    output logic       job_ready_o,
    input  enc_fetch_t job_i,

    output logic [AxiIdW-1:0] arid_o,
    output logic [ AddrW-1:0] araddr_o,
    output logic [       7:0] arlen_o,
    output logic [       2:0] arsize_o,
    output logic [       1:0] arburst_o,
    output logic [       3:0] arcache_o,
    output logic [       2:0] arprot_o,
    output logic              arvalid_o,
    input  logic              arready_i,
    input  logic [AxiIdW-1:0] rid_i,
    input  logic [ BeatW-1:0] rdata_i,
    input  logic [       1:0] rresp_i,
    input  logic              rlast_i,
    input  logic              rvalid_i,
    output logic              rready_o,

    output logic           beat_valid_o,
    input  logic           beat_ready_i,
    output enc_read_beat_t beat_o
);

  localparam int unsigned PageBytes = 4096;
  localparam int unsigned PageBeats = PageBytes / BeatBytes;
  localparam int unsigned PageW = $clog2(PageBytes);
  localparam int unsigned RoomW = $clog2(FIFO_DEPTH + 1);
  localparam logic [2:0] ArSize = 3'($clog2(BeatBytes));
  localparam logic [1:0] ArBurstIncr = 2'b01;
  localparam logic [3:0] ArCache = 4'b0011;

  logic active_q;
  logic [BeatAddrW-1:0] addr_q;
  beat_count_t left_q;
  logic take_job;
  beat_count_t page_left;
  beat_count_t burst_len;
  logic [RoomW-1:0] room_d, room_q;
  logic ar_free;
  logic issue;
  logic arvalid_q;
  logic [AddrW-1:0] araddr_q;
  logic [7:0] arlen_q;
  logic rready_q;
  logic push;
  logic pop;
  enc_read_beat_t fifo_in;
  logic fifo_in_ready;
  logic [RoomW-1:0] fifo_count;

  // Take the next job when the last one has issued every burst. An empty
  // data part leaves at once without a read.
  assign job_ready_o = !active_q;
  assign take_job = job_valid_i && !active_q;

  // Limit a burst to 16 beats, to the beats left and to the 4 KiB page
  assign page_left = BeatIndexW'(PageBeats) - BeatIndexW'(addr_q[PageW-ByteOffW-1:0]);

  always_comb begin
    burst_len = left_q;
    if (burst_len > BeatIndexW'(AxiBurstMax)) begin
      burst_len = BeatIndexW'(AxiBurstMax);
    end
    if (burst_len > page_left) begin
      burst_len = page_left;
    end
  end

  // Issue a burst only into room of the input FIFO that no other burst holds
  assign ar_free = !arvalid_q || arready_i;
  assign issue   = active_q && ar_free && RoomW'(burst_len) <= room_q;
  assign room_d  = room_q - (issue ? RoomW'(burst_len) : '0) + RoomW'(pop);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      active_q  <= 1'b0;
      left_q    <= '0;
      room_q    <= RoomW'(FIFO_DEPTH);
      arvalid_q <= 1'b0;
      rready_q  <= 1'b0;
    end else begin
      rready_q <= 1'b1;
      room_q   <= room_d;
      if (take_job) begin
        active_q <= job_i.beats != '0;
        left_q   <= job_i.beats;
      end else if (issue) begin
        active_q <= left_q != burst_len;
        left_q   <= left_q - burst_len;
      end
      if (issue) begin
        arvalid_q <= 1'b1;
      end else if (arready_i) begin
        arvalid_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (take_job) begin
      addr_q <= job_i.src;
    end else if (issue) begin
      addr_q <= addr_q + BeatAddrW'(burst_len);
    end
    if (issue) begin
      araddr_q <= {addr_q, ByteOffW'(0)};
      arlen_q  <= 8'(burst_len - 1'b1);
    end
  end

  assign arid_o    = '0;
  assign araddr_o  = araddr_q;
  assign arlen_o   = arlen_q;
  assign arsize_o  = ArSize;
  assign arburst_o = ArBurstIncr;
  assign arcache_o = ArCache;
  assign arprot_o  = '0;
  assign arvalid_o = arvalid_q;
  assign rready_o  = rready_q;

  // Keep every R beat, its response with it
  assign push = rvalid_i && rready_q;
  assign pop  = beat_valid_o && beat_ready_i;
  assign fifo_in = '{rresp: rresp_i, data: rdata_i};

  ks_fifo #(
      .WIDTH  ($bits(enc_read_beat_t)),
      .DEPTH  (FIFO_DEPTH),
      .USE_RAM(1'b1)
  ) u_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (push),
      .in_ready_o (fifo_in_ready),
      .in_data_i  (fifo_in),
      .out_valid_o(beat_valid_o),
      .out_ready_i(beat_ready_i),
      .out_data_o (beat_o),
      .count_o    (fifo_count)
  );

  // Check parameters
  `KS_ASSERT_INIT(g_depth_check, FIFO_DEPTH >= AxiBurstMax && FIFO_DEPTH < 256)

  // Check the AR channel
  `KS_ASSERT(ar_stable_a, arvalid_o && !arready_i |=> arvalid_o && $stable({araddr_o, arlen_o}))
  `KS_ASSERT(ar_len_a, arvalid_o |-> 32'(arlen_o) < AxiBurstMax)
  `KS_ASSERT(ar_page_a,
             arvalid_o |-> 32'(araddr_o[PageW-1:0]) + (32'(arlen_o) + 1) * BeatBytes <= PageBytes)
  `KS_ASSERT(ar_aligned_a, arvalid_o |-> araddr_o[ByteOffW-1:0] == '0)
  `KS_ASSERT(issue_has_beats_a, issue |-> burst_len != '0)
  `KS_ASSERT_KNOWN(arvalid_known_a, arvalid_o)
  `KS_ASSERT_KNOWN(rready_known_a, rready_o)

  // Check the input FIFO against its reservations
  `KS_ASSERT(fifo_no_overflow_a, push |-> fifo_in_ready)
  `KS_ASSERT(room_bound_a, 32'(room_q) <= FIFO_DEPTH)
  `KS_ASSERT(beat_stable_a, beat_valid_o && !beat_ready_i |=> beat_valid_o && $stable(beat_o))

`ifndef KS_ASSERT_OFF
  // Count the beats of every burst requested and not yet returned, and check
  // the R channel against the bursts in request order
  localparam int unsigned Bursts = FIFO_DEPTH;
  localparam int unsigned BurstIdxW = $clog2(Bursts);

  logic [7:0] burst_len_q[Bursts];
  logic [BurstIdxW-1:0] burst_wr_q;
  logic [BurstIdxW-1:0] burst_rd_q;
  logic [7:0] burst_beat_q;
  logic [RoomW:0] owed_q;
  logic ar_fire;
  logic r_last_beat;

  assign ar_fire = arvalid_o && arready_i;
  assign r_last_beat = burst_beat_q == burst_len_q[burst_rd_q];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      burst_wr_q <= '0;
      burst_rd_q <= '0;
      burst_beat_q <= '0;
      owed_q <= '0;
    end else begin
      owed_q <= owed_q + (ar_fire ? (RoomW + 1)'(arlen_o) + 1'b1 : '0) - (RoomW + 1)'(push);
      if (ar_fire) begin
        burst_wr_q <= 32'(burst_wr_q) == Bursts - 1 ? '0 : burst_wr_q + 1'b1;
      end
      if (push) begin
        if (r_last_beat) begin
          burst_beat_q <= '0;
          burst_rd_q   <= 32'(burst_rd_q) == Bursts - 1 ? '0 : burst_rd_q + 1'b1;
        end else begin
          burst_beat_q <= burst_beat_q + 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (ar_fire) begin
      burst_len_q[burst_wr_q] <= arlen_o;
    end
  end

  `KS_ASSERT(r_requested_a, rvalid_i && rready_o |-> owed_q != '0)
  `KS_ASSERT(r_last_a, rvalid_i && rready_o |-> rlast_i == r_last_beat)
  `KS_ASSERT(r_id_a, rvalid_i && rready_o |-> rid_i == '0)
  `KS_ASSERT(
      r_room_a,
      32'(room_q) + 32'(fifo_count) + 32'(owed_q) + (arvalid_o ? 32'(arlen_o) + 1 : 0) == FIFO_DEPTH)
  `KS_ASSERT(r_never_held_a, $past(rst_ni) |-> rready_o)
`endif

endmodule
