// Soft decoder frame loader

`include "ks_assert.svh"

module ks_soft_dec_load
  import ks_pkg::*;
  import ks_soft_dec_pkg::*;
#(
    parameter int unsigned LANES = 128,
    parameter int unsigned MAX_Z = 256,
    localparam int unsigned MaxSplit = max_split(MAX_Z, LANES),
    localparam int unsigned WordW = MaxSplit > 1 ? $clog2(MaxSplit) : 1,
    localparam int unsigned AppDepth = MaxCols << WordW,
    localparam int unsigned AppAddrW = $clog2(AppDepth)
) (
    input logic clk_i,
    input logic rst_ni,

    // Frame to load
    input  logic                        start_i,
    input  slot_t    [MaxReadSlots-1:0] slots_i,
    input  logic                        seven_i,
    input  llr_set_t                    llr_i,
    input  logic     [   BlockColW-1:0] nb_i,
    input  logic     [     ZUnitsW-1:0] zu_i,
    input  logic     [             2:0] split_i,
    input  logic     [       LANES-1:0] lane_mask_i,
    output logic                        busy_o,
    output logic                        done_o,

    // Channel decisions unlike the hard-read bits, per word written
    output logic                       count_valid_o,
    output logic [$clog2(LANES+1)-1:0] count_o,

    // Staging read port
    output logic      rd_req_valid_o,
    input  logic      rd_req_ready_i,
    output stg_read_t rd_req_o,
    input  logic      rd_data_valid_i,
    input  beat_t     rd_data_i,

    // Slot release
    output logic  free_valid_o,
    input  logic  free_ready_i,
    output slot_t free_slot_o,

    // APP and hard-read writes
    output logic                          app_we_o,
    output logic [AppAddrW-1:0]           app_waddr_o,
    output logic [AppAddrW-1:0]           app_next_waddr_o,
    output logic [   LANES-1:0][AppW-1:0] app_wdata_o,
    output logic [   LANES-1:0]           hard_wdata_o
);

  localparam int unsigned RxDepth = 8;
  localparam int unsigned RxCountW = $clog2(RxDepth + 1);
  localparam int unsigned Planes = SoftIndexW;
  localparam int unsigned AccW = 2 * BeatW;
  localparam int unsigned UnitsPerBeat = BeatW / ZUnit;

  logic active_q;
  logic prep_q;
  logic seven_q;
  llr_set_t llr_q;
  slot_t [MaxReadSlots-1:0] slots_q;
  logic [BlockColW-1:0] nb_q;
  logic [ZUnitsW-1:0] zu_q;
  logic [2:0] split_q;
  logic [1:0] last_plane_q;
  logic [BeatsW-1:0] beats_q;
  logic [BlockColW+ZUnitsW-1:0] units_q;

  // Latch the frame and size the plane in beats
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      prep_q <= 1'b0;
    end else begin
      prep_q <= start_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (start_i) begin
      seven_q <= seven_i;
      llr_q <= llr_i;
      slots_q <= slots_i;
      nb_q <= nb_i;
      zu_q <= zu_i;
      split_q <= split_i;
      last_plane_q <= seven_i ? 2'd2 : 2'd1;
      units_q <= (BlockColW + ZUnitsW)'(nb_i) * (BlockColW + ZUnitsW)'(zu_i);
    end
    if (prep_q) begin
      beats_q <= BeatsW'((units_q + (BlockColW + ZUnitsW)'(UnitsPerBeat - 1)) >> 4);
    end
  end

  // Staging requests, beat by beat and plane by plane, within the credits

  logic req_valid_q;
  stg_read_t req_q;
  logic req_more_q;
  logic [BeatsW-1:0] req_beat_q;
  logic [1:0] req_plane_q;
  logic [RxCountW-1:0] credits_q;
  logic req_load;
  logic rx_pop;

  assign req_load = (!req_valid_q || rd_req_ready_i) && req_more_q && credits_q != '0;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      req_valid_q <= 1'b0;
      req_more_q  <= 1'b0;
      req_beat_q  <= '0;
      req_plane_q <= '0;
      credits_q   <= RxCountW'(RxDepth);
    end else begin
      if (prep_q) begin
        req_more_q  <= 1'b1;
        req_beat_q  <= '0;
        req_plane_q <= '0;
      end else if (req_load) begin
        if (req_plane_q == last_plane_q) begin
          req_plane_q <= '0;
          req_beat_q  <= req_beat_q + 1'b1;
          if (req_beat_q == beats_q - 1'b1) begin
            req_more_q <= 1'b0;
          end
        end else begin
          req_plane_q <= req_plane_q + 1'b1;
        end
      end
      if (req_load) begin
        req_valid_q <= 1'b1;
      end else if (rd_req_ready_i) begin
        req_valid_q <= 1'b0;
      end
      credits_q <= credits_q - RxCountW'(req_load) + RxCountW'(rx_pop);
    end
  end

  always_ff @(posedge clk_i) begin
    if (req_load) begin
      req_q <= '{slot: slots_q[req_plane_q], plane: req_plane_q, beat: BeatIndexW'(req_beat_q)};
    end
  end

  assign rd_req_valid_o = req_valid_q;
  assign rd_req_o = req_q;

  // Queue the returned rows, which the credits keep from overflowing

  logic rx_valid;
  logic rx_ready;
  beat_t rx_data;
  logic [RxCountW-1:0] rx_count;

  ks_fifo #(
      .WIDTH(BeatW),
      .DEPTH(RxDepth)
  ) u_rx (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (rd_data_valid_i),
      .in_ready_o (rx_ready),
      .in_data_i  (rd_data_i),
      .out_valid_o(rx_valid),
      .out_ready_i(rx_pop),
      .out_data_o (rx_data),
      .count_o    (rx_count)
  );

  // Gather the planes of a beat into soft indices

  logic [1:0] pop_plane_q;
  logic [BeatsW-1:0] pop_beat_q;
  beat_t plane0_q;
  beat_t plane1_q;
  logic beat_valid_q;
  beat_t [Planes-1:0] beat_q;
  logic beat_take;
  logic pop_last_plane;
  logic free_push;
  logic free_room;
  logic [2:0] free_count;

  assign pop_last_plane = pop_plane_q == last_plane_q;
  assign rx_pop = rx_valid && (!pop_last_plane || !beat_valid_q || beat_take);
  assign free_push = rx_pop && pop_beat_q == beats_q - 1'b1;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pop_plane_q  <= '0;
      pop_beat_q   <= '0;
      beat_valid_q <= 1'b0;
    end else begin
      if (prep_q) begin
        pop_plane_q <= '0;
        pop_beat_q  <= '0;
      end else if (rx_pop) begin
        if (pop_last_plane) begin
          pop_plane_q <= '0;
          pop_beat_q  <= pop_beat_q + 1'b1;
        end else begin
          pop_plane_q <= pop_plane_q + 1'b1;
        end
      end
      if (rx_pop && pop_last_plane) begin
        beat_valid_q <= 1'b1;
      end else if (beat_take) begin
        beat_valid_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (rx_pop && pop_plane_q == 2'd0) begin
      plane0_q <= rx_data;
    end
    if (rx_pop && pop_plane_q == 2'd1 && !pop_last_plane) begin
      plane1_q <= rx_data;
    end
    if (rx_pop && pop_last_plane) begin
      beat_q[0] <= plane0_q;
      beat_q[1] <= seven_q ? plane1_q : rx_data;
      beat_q[2] <= seven_q ? rx_data : '0;
    end
  end

  // Release each slot with its last row
  ks_fifo #(
      .WIDTH(SlotW),
      .DEPTH(4)
  ) u_free (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (free_push),
      .in_ready_o (free_room),
      .in_data_i  (slots_q[pop_plane_q]),
      .out_valid_o(free_valid_o),
      .out_ready_i(free_ready_i),
      .out_data_o (free_slot_o),
      .count_o    (free_count)
  );

  // Cut the bit stream into block columns of Z bits

  logic [Planes-1:0][AccW-1:0] acc_q;
  logic [ZUnitsW-1:0] fill_q;
  logic [BlockColW-1:0] cols_taken_q;
  logic col_valid_q;
  logic [Planes-1:0][BeatW-1:0] col_q;
  logic [1:0] word_q;
  logic [BlockColW-1:0] col_index_q;
  logic [BeatW-1:0] col_mask_q;
  logic col_free;
  logic take_col;
  logic [ZUnitsW-1:0] fill_after;
  logic col_last_word;
  logic write_last_q;

  assign col_last_word = col_valid_q && 32'(word_q) + 1 == 32'(split_q);
  assign col_free = !col_valid_q || col_last_word;
  assign take_col = active_q && fill_q >= zu_q && cols_taken_q != nb_q && col_free;
  assign fill_after = take_col ? fill_q - zu_q : fill_q;
  assign beat_take = beat_valid_q && fill_after < zu_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      active_q <= 1'b0;
      fill_q <= '0;
      cols_taken_q <= '0;
      col_valid_q <= 1'b0;
      word_q <= '0;
      col_index_q <= '0;
    end else begin
      if (start_i) begin
        active_q <= 1'b1;
        fill_q <= '0;
        cols_taken_q <= '0;
      end else begin
        fill_q <= fill_after + (beat_take ? ZUnitsW'(UnitsPerBeat) : '0);
        if (take_col) begin
          cols_taken_q <= cols_taken_q + 1'b1;
          col_index_q  <= cols_taken_q;
        end
        if (write_last_q) begin
          active_q <= 1'b0;
        end
      end
      if (take_col) begin
        col_valid_q <= 1'b1;
        word_q <= '0;
      end else if (col_last_word) begin
        col_valid_q <= 1'b0;
      end else if (col_valid_q) begin
        word_q <= word_q + 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (start_i) begin
      for (int x = 0; x < BeatW; x++) begin
        col_mask_q[x] <= 32'(x) < ZUnit * 32'(zu_i);
      end
      acc_q <= '0;
    end else begin
      for (int b = 0; b < Planes; b++) begin
        logic [AccW-1:0] kept;
        logic [AccW-1:0] added;
        kept  = take_col ? acc_q[b] >> (ZUnit * zu_q) : acc_q[b];
        added = beat_take ? AccW'(beat_q[b]) << (ZUnit * fill_after) : '0;
        acc_q[b] <= kept | added;
      end
    end
    for (int b = 0; b < Planes; b++) begin
      if (take_col) begin
        col_q[b] <= acc_q[b][BeatW-1:0] & col_mask_q;
      end else if (col_valid_q) begin
        col_q[b] <= col_q[b] >> 1;
      end
    end
  end

  // Write each word: lane p of word w takes column bit w + m x p

  logic word_valid_q;
  logic [AppAddrW-1:0] word_addr_q;
  logic [LANES-1:0][Planes-1:0] soft_q;
  logic write_q;
  logic [AppAddrW-1:0] waddr_q;
  logic [LANES-1:0][AppW-1:0] wdata_q;
  logic [LANES-1:0] hard_q;
  logic word_last_q;
  logic [AppAddrW-1:0] next_waddr;

  // Give the address a cycle ahead, zero when no write follows
  assign next_waddr = word_valid_q ? word_addr_q : '0;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      word_valid_q <= 1'b0;
      word_last_q <= 1'b0;
      write_q <= 1'b0;
      write_last_q <= 1'b0;
    end else begin
      word_valid_q <= col_valid_q;
      word_last_q <= col_last_word && col_index_q == nb_q - 1'b1;
      write_q <= word_valid_q;
      write_last_q <= word_valid_q && word_last_q;
    end
  end

  always_ff @(posedge clk_i) begin
    word_addr_q <= {col_index_q[ColAddrW-1:0], word_q[WordW-1:0]};
    for (int p = 0; p < LANES; p++) begin
      for (int b = 0; b < Planes; b++) begin
        logic bit_value;
        bit_value = 1'b0;
        for (int m = 1; m <= MaxSplit; m++) begin
          if (32'(split_q) == m && m * p < BeatW) begin
            bit_value = col_q[b][m*p];
          end
        end
        soft_q[p][b] <= bit_value;
      end
    end
    // Zero the APP port between writes, because the decoder ORs it with the
    // write-back port instead of selecting between them
    waddr_q <= next_waddr;
    for (int p = 0; p < LANES; p++) begin
      wdata_q[p] <= word_valid_q ? AppW'(signed'(llr_q[soft_q[p]])) <<< ChanShift : '0;
      hard_q[p]  <= seven_q ? soft_q[p] > 3'd3 : soft_q[p] > 3'd1;
    end
  end

  assign app_we_o = write_q;
  assign app_waddr_o = waddr_q;
  assign app_next_waddr_o = next_waddr;
  assign app_wdata_o = wdata_q;
  assign hard_wdata_o = hard_q;

  // Count the channel decisions that differ from the hard-read bits
  logic [LANES-1:0] differ;
  logic [2:1] count_valid_q;
  logic [2:1] count_last_q;

  for (genvar p = 0; p < LANES; p++) begin : g_differ
    assign differ[p] = (wdata_q[p][AppW-1] ^ hard_q[p]) && lane_mask_i[p];
  end

  ks_popcount #(
      .WIDTH(LANES),
      .PIPE (2)
  ) u_count (
      .clk_i  (clk_i),
      .data_i (differ),
      .count_o(count_o)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      count_valid_q <= '0;
      count_last_q  <= '0;
    end else begin
      count_valid_q <= {count_valid_q[1], write_q};
      count_last_q  <= {count_last_q[1], write_last_q};
    end
  end

  assign count_valid_o = count_valid_q[2];
  assign done_o = count_last_q[2];

  assign busy_o = active_q || prep_q || req_valid_q || req_more_q || rx_count != '0 ||
      free_count != '0 || |count_valid_q;

  // Handshakes, credits and the gearbox
  `KS_ASSERT(req_stable_a, rd_req_valid_o && !rd_req_ready_i |=> rd_req_valid_o && $stable(rd_req_o
                                                                                              ))
  `KS_ASSERT(free_stable_a, free_valid_o && !free_ready_i |=> free_valid_o && $stable(free_slot_o))
  `KS_ASSERT(rx_room_a, rd_data_valid_i |-> rx_ready)
  `KS_ASSERT(free_room_a, free_push |-> free_room)
  `KS_ASSERT(credit_bound_a, 32'(credits_q) + 32'(rx_count) <= RxDepth)
  `KS_ASSERT(fill_bound_a, 32'(fill_q) * ZUnit <= AccW - ZUnit)
  `KS_ASSERT(start_idle_a, start_i |-> !busy_o)
  `KS_ASSERT(done_drained_a, done_o |-> !req_more_q && !req_valid_q && rx_count == '0)

endmodule
