// Soft decoder circulant list copy

`include "ks_assert.svh"

module ks_soft_dec_list
  import ks_pkg::*;
  import ks_soft_dec_pkg::*;
#(
    parameter int unsigned LANES = 128
) (
    input logic clk_i,
    input logic rst_ni,

    // Frame start and the copy it needs
    input  logic                                  start_i,
    input  profile_t                              profile_i,
    input  gen_t                                  gen_i,
    output logic                                  ready_o,
    output geom_t                                 geom_o,
    output logic     [        2:0]                split_o,
    output logic     [ WidthW-1:0]                width_o,
    output logic     [MaxRows-1:0][CircAddrW-1:0] row_start_o,
    output logic     [MaxRows-1:0][     DegW-1:0] row_degree_o,

    // Profile unit fetch port
    output logic       list_req_valid_o,
    input  logic       list_req_ready_i,
    output profile_t   list_req_profile_o,
    input  logic       list_valid_i,
    output logic       list_ready_o,
    input  circ_beat_t list_i,
    input  logic       inval_valid_i,
    input  profile_t   inval_profile_i,

    // Read port of the edge sequencer
    input  logic                        re_i,
    input  logic        [CircAddrW-1:0] raddr_i,
    output circ_entry_t                 rdata_o
);

  // Decode m and Q from z without a divider
  function automatic logic [2:0] split_rom(z_t z);
    logic [2:0] result = 3'd1;
    for (int unsigned k = 2; k <= 16; k++) begin
      if (32'(z >> 4) == k) begin
        result = 3'(split_of(ZUnit * k, LANES));
      end
    end
    return result;
  endfunction

  function automatic logic [WidthW-1:0] width_rom(z_t z);
    logic [WidthW-1:0] result = WidthW'(32);
    for (int unsigned k = 2; k <= 16; k++) begin
      if (32'(z >> 4) == k) begin
        result = WidthW'(ZUnit * k / split_of(ZUnit * k, LANES));
      end
    end
    return result;
  endfunction

  // Split a shift into floor(s / m) and s mod m. A third is taken as
  // s x 171 / 512, which is exact for every 8-bit shift.
  function automatic circ_entry_t split_shift(block_col_t col, shift_t shift, logic [2:0] split);
    circ_entry_t entry;
    logic [ShiftW+8:0] third;
    logic [RotW-1:0] quotient;
    third = (ShiftW + 9)'(shift) * (ShiftW + 9)'(171);
    case (split)
      3'd2: quotient = RotW'(shift >> 1);
      3'd3: quotient = RotW'(third >> 9);
      3'd4: quotient = RotW'(shift >> 2);
      default: quotient = RotW'(shift);
    endcase
    entry.col = col;
    entry.shift_div = quotient;
    entry.shift_mod = SubW'(shift - ShiftW'(quotient * RotW'(split)));
    return entry;
  endfunction

  typedef struct packed {
    logic     valid;
    profile_t profile;
    gen_t     gen;
  } copy_tag_t;

  copy_tag_t tag_q;
  logic hit;
  logic ready_q;
  logic fetching_q;
  logic tainted_q;
  logic req_valid_q;
  profile_t profile_q;
  gen_t gen_q;
  geom_t geom_q;
  logic [2:0] split_q;
  logic [WidthW-1:0] width_q;
  logic [MaxRows-1:0][CircAddrW-1:0] row_start_q;
  logic [MaxRows-1:0][DegW-1:0] row_degree_q;
  logic [CircCountW-1:0] count_q;
  logic [DegW-1:0] degree_q;
  logic row_open_q;
  logic beat_fire;
  logic inval_fetch;
  logic [2:0] beat_split;

  logic order_ready;
  logic order_valid;
  logic [CircAddrW-1:0] order_addr;
  block_col_t order_col;
  shift_t order_shift;
  logic order_last;
  logic order_busy;
  logic copying;

  logic write_q;
  logic write_last_q;
  logic [CircAddrW-1:0] waddr_q;
  circ_entry_t wdata_q;

  assign hit = tag_q.valid && tag_q.profile == profile_i && tag_q.gen == gen_i;
  assign beat_fire = list_valid_i && list_ready_o;
  assign copying = fetching_q || order_busy || write_q;
  assign inval_fetch = inval_valid_i && profile_q == inval_profile_i;
  assign beat_split = split_rom(list_i.geom.z);

  // Tag, fetch request and beat intake
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tag_q <= '0;
      ready_q <= 1'b0;
      fetching_q <= 1'b0;
      tainted_q <= 1'b0;
      req_valid_q <= 1'b0;
      profile_q <= '0;
      gen_q <= '0;
      count_q <= '0;
      degree_q <= '0;
      row_open_q <= 1'b0;
      write_q <= 1'b0;
      write_last_q <= 1'b0;
    end else begin
      write_q <= order_valid;
      write_last_q <= order_valid && order_last;

      // Drop the copy when its profile is reopened, and spoil a copy in flight
      if (inval_valid_i && tag_q.profile == inval_profile_i) begin
        tag_q.valid <= 1'b0;
      end
      if (inval_fetch && copying) begin
        tainted_q <= 1'b1;
      end

      if (start_i) begin
        profile_q <= profile_i;
        gen_q <= gen_i;
        tainted_q <= 1'b0;
        if (hit) begin
          ready_q <= 1'b1;
        end else begin
          ready_q <= 1'b0;
          tag_q.valid <= 1'b0;
          req_valid_q <= 1'b1;
          fetching_q <= 1'b1;
          count_q <= '0;
          row_open_q <= 1'b0;
        end
      end else begin
        if (list_req_valid_o && list_req_ready_i) begin
          req_valid_q <= 1'b0;
        end
        if (beat_fire) begin
          count_q <= count_q + 1'b1;
          degree_q <= row_open_q ? degree_q + 1'b1 : DegW'(1);
          row_open_q <= !list_i.row_last;
          if (list_i.last) begin
            fetching_q <= 1'b0;
          end
        end

        // The copy is usable once the last entry has landed, unless its
        // profile was reopened during the copy or is reopened now
        if (write_last_q) begin
          ready_q <= 1'b1;
          tag_q   <= '{valid: !tainted_q && !inval_fetch, profile: profile_q, gen: gen_q};
        end
      end
    end
  end

  // Geometry and block-row table of the copy
  always_ff @(posedge clk_i) begin
    if (beat_fire) begin
      geom_q  <= list_i.geom;
      split_q <= beat_split;
      width_q <= width_rom(list_i.geom.z);
      if (!row_open_q) begin
        row_start_q[list_i.row] <= CircAddrW'(count_q);
      end
      if (list_i.row_last) begin
        row_degree_q[list_i.row] <= row_open_q ? degree_q + 1'b1 : DegW'(1);
      end
    end
    if (order_valid) begin
      waddr_q <= order_addr;
      wdata_q <= split_shift(order_col, order_shift, split_q);
    end
  end

  // Put each row in processing order
  ks_soft_dec_order u_order (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .start_i        (start_i && !hit),
      .beat_valid_i   (list_valid_i && fetching_q),
      .beat_ready_o   (order_ready),
      .beat_row_i     (list_i.row),
      .beat_col_i     (list_i.col),
      .beat_shift_i   (list_i.shift),
      .beat_row_last_i(list_i.row_last),
      .beat_last_i    (list_i.last),
      .out_valid_o    (order_valid),
      .out_addr_o     (order_addr),
      .out_col_o      (order_col),
      .out_shift_o    (order_shift),
      .out_last_o     (order_last),
      .busy_o         (order_busy)
  );

  assign list_req_valid_o = req_valid_q;
  assign list_req_profile_o = profile_q;
  assign list_ready_o = fetching_q && order_ready;

  assign ready_o = ready_q && !start_i;
  assign geom_o = geom_q;
  assign split_o = split_q;
  assign width_o = width_q;
  assign row_start_o = row_start_q;
  assign row_degree_o = row_degree_q;

  // List RAM, written during the copy and read by the sequencer otherwise
  logic ram_req;
  logic ram_we;
  logic [CircAddrW-1:0] ram_addr;

  assign ram_we   = write_q;
  assign ram_req  = write_q || re_i;
  assign ram_addr = write_q ? waddr_q : raddr_i;

  ks_ram_sp #(
      .WIDTH($bits(circ_entry_t)),
      .DEPTH(MaxEntries)
  ) u_ram (
      .clk_i  (clk_i),
      .rst_ni(rst_ni),
      .req_i  (ram_req),
      .we_i   (ram_we),
      .addr_i (ram_addr),
      .wdata_i(wdata_q),
      .rdata_o(rdata_o)
  );

  // Fetch handshakes and beat order
  `KS_ASSERT(req_stable_a, list_req_valid_o && !list_req_ready_i |=> list_req_valid_o && $stable
                           (list_req_profile_o))
  `KS_ASSERT(beat_stable_a, list_valid_i && !list_ready_o |=> list_valid_i && $stable(list_i))
  `KS_ASSERT(beat_profile_a, beat_fire |-> list_i.profile == profile_q && list_i.gen == gen_q)
  `KS_ASSERT(beat_count_a, beat_fire |-> 32'(count_q) < MaxEntries)
  `KS_ASSERT(beat_shift_a, beat_fire |-> 32'(list_i.shift) < 32'(list_i.geom.z))
  `KS_ASSERT(beat_row_a, beat_fire |-> list_i.row < list_i.geom.mb)
  `KS_ASSERT(read_not_fetching_a, re_i |-> !copying)
  `KS_ASSERT(start_idle_a, start_i |-> !copying)
  `KS_ASSERT(last_alone_a, write_last_q |-> !fetching_q && !order_busy)
  `KS_ASSERT(reopen_drops_copy_a, write_last_q && inval_fetch |=> !tag_q.valid)

endmodule
