// First-word fall-through FIFO

`include "ks_assert.svh"

module ks_fifo #(
    parameter int unsigned WIDTH = 32,
    parameter int unsigned DEPTH = 4,
    parameter bit USE_RAM = 1'b0,
    localparam int unsigned CountWidth = $clog2(DEPTH + 1)
) (
    input logic clk_i,
    input logic rst_ni,

    input  logic             in_valid_i,
    output logic             in_ready_o,
    input  logic [WIDTH-1:0] in_data_i,

    output logic             out_valid_o,
    input  logic             out_ready_i,
    output logic [WIDTH-1:0] out_data_o,

    output logic [CountWidth-1:0] count_o
);

  localparam logic [CountWidth-1:0] Full = CountWidth'(DEPTH);

  logic push;
  logic pop;
  logic in_ready_q;
  logic [CountWidth-1:0] count_d;
  logic [CountWidth-1:0] count_q;
  logic head_valid_q;
  logic [WIDTH-1:0] head_q;

  assign push = in_valid_i && in_ready_q;
  assign pop = head_valid_q && out_ready_i;

  // Track the total fill and register the ready for the next cycle
  assign count_d = count_q + CountWidth'(push) - CountWidth'(pop);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      count_q <= '0;
      in_ready_q <= 1'b0;
    end else begin
      count_q <= count_d;
      in_ready_q <= count_d != Full;
    end
  end

  assign in_ready_o  = in_ready_q;
  assign out_valid_o = head_valid_q;
  assign out_data_o  = head_q;
  assign count_o     = count_q;

  if (!USE_RAM) begin : g_flops
    // The head register holds the oldest entry and the rest wait in a ring
    localparam int unsigned Ring = DEPTH - 1;
    localparam int unsigned PtrWidth = Ring > 1 ? $clog2(Ring) : 1;
    localparam int unsigned RingCountWidth = $clog2(Ring + 1);
    localparam logic [PtrWidth-1:0] LastSlot = PtrWidth'(Ring - 1);

    logic [WIDTH-1:0] ring_q[Ring];
    logic [PtrWidth-1:0] write_ptr_q;
    logic [PtrWidth-1:0] read_ptr_q;
    logic [RingCountWidth-1:0] ring_count_q;
    logic head_free;
    logic ring_empty;
    logic refill;
    logic bypass;
    logic ring_write;

    assign head_free  = !head_valid_q || pop;
    assign ring_empty = ring_count_q == '0;
    assign refill     = head_free && !ring_empty;
    assign bypass     = push && head_free && ring_empty;
    assign ring_write = push && !bypass;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        head_valid_q <= 1'b0;
        write_ptr_q  <= '0;
        read_ptr_q   <= '0;
        ring_count_q <= '0;
      end else begin
        if (head_free) begin
          head_valid_q <= refill || bypass;
        end
        if (ring_write) begin
          write_ptr_q <= write_ptr_q == LastSlot ? '0 : write_ptr_q + 1'b1;
        end
        if (refill) begin
          read_ptr_q <= read_ptr_q == LastSlot ? '0 : read_ptr_q + 1'b1;
        end
        ring_count_q <= ring_count_q + RingCountWidth'(ring_write) - RingCountWidth'(refill);
      end
    end

    // Move data without reset
    always_ff @(posedge clk_i) begin
      if (ring_write) begin
        ring_q[write_ptr_q] <= in_data_i;
      end
      if (refill) begin
        head_q <= ring_q[read_ptr_q];
      end else if (bypass) begin
        head_q <= in_data_i;
      end
    end

    `KS_ASSERT(ring_count_bound_a, 32'(ring_count_q) <= Ring)
    `KS_ASSERT(ring_implies_head_a, !ring_empty |-> head_valid_q)
    `KS_ASSERT(fill_matches_a, 32'(count_q) == 32'(ring_count_q) + 32'(head_valid_q))

  end else begin : g_ram
    // The RAM feeds a two-entry prefetch (head and skid) one cycle after each
    // read. Writes bypass the RAM while it is empty and nothing is in flight,
    // so an idle FIFO still answers in one cycle.
    localparam int unsigned RamDepth = DEPTH - 2;
    localparam int unsigned PtrWidth = $clog2(RamDepth);
    localparam int unsigned RamCountWidth = $clog2(RamDepth + 1);
    localparam logic [PtrWidth-1:0] LastSlot = PtrWidth'(RamDepth - 1);

    logic skid_valid_q;
    logic [WIDTH-1:0] skid_q;
    logic in_flight_q;
    logic [PtrWidth-1:0] write_ptr_q;
    logic [PtrWidth-1:0] read_ptr_q;
    logic [RamCountWidth-1:0] ram_count_q;
    logic ram_empty;
    logic head_free;
    logic bypass;
    logic ram_write;
    logic ram_read;
    logic [WIDTH-1:0] ram_rdata;
    logic arrive;
    logic [WIDTH-1:0] arrive_data;
    logic [1:0] pending;

    assign ram_empty = ram_count_q == '0;
    assign head_free = !head_valid_q || pop;

    // Bypass only when the skid will be free and nothing older is in flight
    assign bypass = push && ram_empty && !in_flight_q && !(skid_valid_q && !pop);
    assign ram_write = push && !bypass;

    // Read ahead while the prefetch can take the word next cycle
    assign pending = 2'(head_valid_q) + 2'(skid_valid_q) + 2'(in_flight_q);
    assign ram_read = !ram_empty && pending <= 2'd1 + 2'(pop);

    assign arrive = in_flight_q || bypass;
    assign arrive_data = in_flight_q ? ram_rdata : in_data_i;

    // Drive the RAM addresses from copies of the pointers without reset. A
    // pointer that reaches every macro of a wide FIFO is too slow to step
    // itself within the cycle.
    logic [PtrWidth-1:0] write_ptr_next;
    logic [PtrWidth-1:0] read_ptr_next;
    logic [PtrWidth-1:0] ram_waddr_q;
    logic [PtrWidth-1:0] ram_raddr_q;

    assign write_ptr_next = !ram_write ? write_ptr_q : write_ptr_q == LastSlot ? '0 :
        write_ptr_q + 1'b1;
    assign read_ptr_next = !ram_read ? read_ptr_q : read_ptr_q == LastSlot ? '0 : read_ptr_q + 1'b1;

    always_ff @(posedge clk_i) begin
      ram_waddr_q <= write_ptr_next;
      ram_raddr_q <= read_ptr_next;
    end

    ks_ram_1r1w #(
        .WIDTH(WIDTH),
        .DEPTH(RamDepth)
    ) u_ram (
        .clk_i  (clk_i),
        .rst_ni (rst_ni),
        .we_i   (ram_write),
        .waddr_i(ram_waddr_q),
        .wdata_i(in_data_i),
        .re_i   (ram_read),
        .raddr_i(ram_raddr_q),
        .rdata_o(ram_rdata)
    );

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        head_valid_q <= 1'b0;
        skid_valid_q <= 1'b0;
        in_flight_q  <= 1'b0;
        write_ptr_q  <= '0;
        read_ptr_q   <= '0;
        ram_count_q  <= '0;
      end else begin
        if (head_free) begin
          head_valid_q <= skid_valid_q || arrive;
          skid_valid_q <= skid_valid_q && arrive;
        end else if (arrive) begin
          skid_valid_q <= 1'b1;
        end
        in_flight_q <= ram_read;
        write_ptr_q <= write_ptr_next;
        read_ptr_q  <= read_ptr_next;
        ram_count_q <= ram_count_q + RamCountWidth'(ram_write) - RamCountWidth'(ram_read);
      end
    end

    // Shift the prefetch without reset
    always_ff @(posedge clk_i) begin
      if (head_free) begin
        if (skid_valid_q) begin
          head_q <= skid_q;
          skid_q <= arrive_data;
        end else begin
          head_q <= arrive_data;
        end
      end else if (arrive) begin
        skid_q <= arrive_data;
      end
    end

    `KS_ASSERT(ram_count_bound_a, 32'(ram_count_q) <= RamDepth)
    `KS_ASSERT(ram_waddr_copy_a, ram_write |-> ram_waddr_q == write_ptr_q)
    `KS_ASSERT(ram_raddr_copy_a, ram_read |-> ram_raddr_q == read_ptr_q)
    `KS_ASSERT(skid_implies_head_a, skid_valid_q |-> head_valid_q)
    `KS_ASSERT(skid_no_overwrite_a, arrive && !head_free |-> !skid_valid_q)
    `KS_ASSERT(fill_matches_a, 32'(count_q) == 32'(ram_count_q) + 32'(pending))
    `KS_ASSERT(no_long_bubble_a, count_q != '0 |-> ##[0:1] out_valid_o)
  end

  // Check parameters
  `KS_ASSERT_INIT(g_depth_check, DEPTH >= 2)
  `KS_ASSERT_INIT(g_ram_depth_check, !USE_RAM || DEPTH >= 4)

  // Check the handshakes and the fill
  `KS_ASSERT(push_not_full_a, in_valid_i && in_ready_o |-> count_o < Full)
  `KS_ASSERT(pop_not_empty_a, out_valid_o && out_ready_i |-> count_o != '0)
  `KS_ASSERT(count_bound_a, 32'(count_o) <= DEPTH)
  `KS_ASSERT(ready_not_full_a, in_ready_o |-> count_o != Full)
  `KS_ASSERT(out_stable_a, out_valid_o && !out_ready_i |=> out_valid_o && $stable(out_data_o))
  `KS_ASSERT_KNOWN(out_valid_known_a, out_valid_o)
  `KS_ASSERT_KNOWN(in_ready_known_a, in_ready_o)

`ifndef KS_ASSERT_OFF
  // Follow one entry from its push to its pop. Simulation follows the next
  // push whenever it is free, and the proof lets the solver pick the push.
  logic [CountWidth-1:0] fill_q;
  logic track_pick;
  logic track_start;
  logic track_valid_q;
  logic [CountWidth-1:0] track_ahead_q;
  logic [WIDTH-1:0] track_data_q;
  logic late_q;
  logic held_q;
  logic [WIDTH-1:0] held_data_q;

`ifdef FORMAL
  ks_formal_free u_track_pick (.value_o(track_pick));
`else
  assign track_pick = 1'b1;
`endif

  assign track_start = push && track_pick && (!track_valid_q || pop && track_ahead_q == '0);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fill_q <= '0;
      track_valid_q <= 1'b0;
      track_ahead_q <= '0;
      late_q <= 1'b0;
      held_q <= 1'b0;
    end else begin
      fill_q <= fill_q + CountWidth'(push) - CountWidth'(pop);
      late_q <= fill_q != '0 && !out_valid_o;
      held_q <= out_valid_o && !out_ready_i;

      // Count down the entries ahead of the followed one
      if (track_start) begin
        track_valid_q <= 1'b1;
        track_ahead_q <= fill_q - CountWidth'(pop);
      end else if (track_valid_q && pop) begin
        if (track_ahead_q == '0) begin
          track_valid_q <= 1'b0;
        end else begin
          track_ahead_q <= track_ahead_q - 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (track_start) begin
      track_data_q <= in_data_i;
    end
    held_data_q <= out_data_o;
  end

  // Check that the fill follows the handshakes
  `KS_PROVE(fill_tracks_handshakes_a, fill_q == count_o)
  `KS_PROVE(fill_bound_a, 32'(fill_q) <= DEPTH)
  `KS_PROVE(pop_from_fill_a, !out_valid_o || fill_q != '0)
  `KS_PROVE(push_into_room_a, !in_ready_o || fill_q != Full)
  `KS_PROVE(track_within_fill_a, !track_valid_q || track_ahead_q < fill_q)

  // Check that the followed entry leaves intact and in order
  `KS_PROVE(track_order_a,
            !(track_valid_q && track_ahead_q == '0 && out_valid_o) || out_data_o == track_data_q)

  // Check the head within one cycle and held while stalled
  `KS_PROVE(head_latency_a, !late_q || out_valid_o)
  `KS_PROVE(head_held_a, !held_q || out_valid_o && out_data_o == held_data_q)
`endif

endmodule
