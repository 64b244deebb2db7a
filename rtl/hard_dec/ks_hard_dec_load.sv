// Hard decoder frame loader

`include "ks_assert.svh"

module ks_hard_dec_load
  import ks_pkg::*;
#(
    parameter int unsigned LANES = 256,
    localparam int unsigned ColAddrW = $clog2(MaxCols),
    localparam int unsigned ColCountW = $clog2(MaxCols + 1)
) (
    input logic clk_i,
    input logic rst_ni,

    // Frame to load
    input  logic              start_i,
    input  slot_t             slot_i,
    output logic              busy_o,
    output logic              done_o,
    output logic  [SyndW-1:0] weight_o,

    // Column map progress of the set
    input logic                  geom_valid_i,
    input geom_t                 geom_i,
    input logic  [ColCountW-1:0] map_cols_i,

    // Staging read port and slot release
    output logic      rd_req_valid_o,
    input  logic      rd_req_ready_i,
    output stg_read_t rd_req_o,
    input  logic      rd_data_valid_i,
    input  beat_t     rd_data_i,

    output logic  free_valid_o,
    input  logic  free_ready_i,
    output slot_t free_slot_o,

    // Frame set ports
    output logic                y_we_o,
    output logic [ColAddrW-1:0] y_waddr_o,
    output logic [   LANES-1:0] y_wdata_o,
    output logic                y_re_o,
    output logic [ColAddrW-1:0] y_raddr_o,
    input  logic [   LANES-1:0] y_rdata_i,

    output logic                   map_re_o,
    output logic    [ColAddrW-1:0] map_raddr_o,
    input  colmap_t                map_rdata_i,

    output logic                                      synd_clear_o,
    output logic       [MaxCircPerCol-1:0]            synd_xor_en_o,
    output block_row_t [MaxCircPerCol-1:0]            synd_xor_row_o,
    output logic       [MaxCircPerCol-1:0][LANES-1:0] synd_xor_data_o,
    input  logic       [      MaxRows-1:0][LANES-1:0] synd_i
);

  localparam int unsigned Unit = 16;
  localparam int unsigned RowUnits = BeatW / Unit;
  localparam int unsigned LaneUnits = LANES / Unit;
  localparam int unsigned UnitW = $clog2(RowUnits);
  localparam int unsigned ZUnitsW = $clog2(RowUnits + 1);
  localparam int unsigned ZLaneW = $clog2(LANES + 1);
  localparam int unsigned ShiftLaneW = $clog2(LANES);
  localparam int unsigned RowDepth = 6;
  localparam int unsigned RowCountW = $clog2(RowDepth + 1);
  localparam int unsigned BeatCountW = BeatIndexW + 1;
  localparam int unsigned UnitCountW = BlockColW + ZUnitsW;
  localparam int unsigned EntryIdxW = $clog2(MaxRows + MaxCircPerCol);

  typedef enum logic [1:0] {
    LdIdle,
    LdSetup,
    LdRun,
    LdWeight
  } load_state_e;

  function automatic logic [1:0] col_groups(logic [DegreeW-1:0] degree);
    if (degree > DegreeW'(2 * MaxCircPerCol)) begin
      return 2'd3;
    end else if (degree > DegreeW'(MaxCircPerCol)) begin
      return 2'd2;
    end
    return 2'd1;
  endfunction

  load_state_e state_q;
  slot_t slot_q;
  logic [BlockColW-1:0] nb_q;
  logic [ZUnitsW-1:0] zu_q;
  logic [ZLaneW-1:0] z_q;
  logic [BeatCountW-1:0] beats_q;
  logic [LANES-1:0] lane_mask_q;
  logic run;

  assign run = state_q == LdRun;

  // Staging requests and row buffer

  logic [BeatCountW-1:0] req_idx_q;
  logic req_valid_q;
  logic [BeatIndexW-1:0] req_beat_q;
  logic [RowCountW-1:0] reserved_q;
  logic [BeatCountW-1:0] rows_in_q;
  logic free_valid_q;
  logic free_sent_q;
  logic present;
  logic row_pop;
  logic row_valid;
  beat_t row_data;
  logic row_in_ready;
  logic [RowCountW-1:0] row_count;

  // Present a request only while its row has a place in the buffer
  assign present = run && req_idx_q < beats_q && (!req_valid_q || rd_req_ready_i) &&
      (reserved_q < RowCountW'(RowDepth) || row_pop);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      req_idx_q <= '0;
      req_valid_q <= 1'b0;
      req_beat_q <= '0;
      reserved_q <= '0;
      rows_in_q <= '0;
      free_valid_q <= 1'b0;
      free_sent_q <= 1'b0;
    end else begin
      if (start_i) begin
        req_idx_q   <= '0;
        rows_in_q   <= '0;
        free_sent_q <= 1'b0;
      end else begin
        if (present) begin
          req_idx_q  <= req_idx_q + 1'b1;
          req_beat_q <= req_idx_q[BeatIndexW-1:0];
        end
        if (rd_data_valid_i) begin
          rows_in_q <= rows_in_q + 1'b1;
        end
      end

      if (present) begin
        req_valid_q <= 1'b1;
      end else if (rd_req_ready_i) begin
        req_valid_q <= 1'b0;
      end
      reserved_q <= reserved_q + RowCountW'(present) - RowCountW'(row_pop);

      // Release the slot once its last row is in
      if (run && !free_sent_q && !free_valid_q && rows_in_q == beats_q) begin
        free_valid_q <= 1'b1;
      end else if (free_valid_q && free_ready_i) begin
        free_valid_q <= 1'b0;
        free_sent_q  <= 1'b1;
      end
    end
  end

  assign rd_req_valid_o = req_valid_q;
  assign rd_req_o = '{slot: slot_q, plane: '0, beat: req_beat_q};
  assign free_valid_o = free_valid_q;
  assign free_slot_o = slot_q;

  ks_fifo #(
      .WIDTH(BeatW),
      .DEPTH(RowDepth)
  ) u_rows (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (rd_data_valid_i),
      .in_ready_o (row_in_ready),
      .in_data_i  (rd_data_i),
      .out_valid_o(row_valid),
      .out_ready_i(row_pop),
      .out_data_o (row_data),
      .count_o    (row_count)
  );

  // Repack rows into block columns

  beat_t cur_q;
  logic cur_valid_q;
  logic [UnitW-1:0] off_q;
  logic [ColCountW-1:0] pack_col_q;
  logic [ZUnitsW:0] end_unit;
  logic straddle;
  logic produce;
  logic refill;
  logic [LANES-1:0] column;
  logic y_we_q;
  logic [ColAddrW-1:0] y_waddr_q;
  logic [LANES-1:0] y_wdata_q;
  logic [ColCountW-1:0] cols_written_q;

  assign end_unit = (ZUnitsW + 1)'(off_q) + (ZUnitsW + 1)'(zu_q);
  assign straddle = end_unit > (ZUnitsW + 1)'(RowUnits);
  assign produce  = run && cur_valid_q && pack_col_q < ColCountW'(nb_q) && (!straddle || row_valid);

  // Refill the current row when a column used it up or it is empty
  always_comb begin
    refill = 1'b0;
    if (produce) begin
      refill = end_unit >= (ZUnitsW + 1)'(RowUnits) && row_valid;
    end else if (!cur_valid_q) begin
      refill = row_valid;
    end
  end

  assign row_pop = refill;

  // Select the column's units from the current and the next row
  assign column  = LANES'({row_data, cur_q} >> (Unit * off_q)) & lane_mask_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cur_valid_q <= 1'b0;
      off_q <= '0;
      pack_col_q <= '0;
      y_we_q <= 1'b0;
      cols_written_q <= '0;
    end else begin
      if (start_i) begin
        cur_valid_q <= 1'b0;
        off_q <= '0;
        pack_col_q <= '0;
        cols_written_q <= '0;
      end else begin
        if (produce) begin
          pack_col_q <= pack_col_q + 1'b1;
          off_q <= UnitW'(end_unit);
          if (end_unit >= (ZUnitsW + 1)'(RowUnits)) begin
            cur_valid_q <= row_valid;
          end
        end else if (refill) begin
          cur_valid_q <= 1'b1;
        end
        if (y_we_q) begin
          cols_written_q <= cols_written_q + 1'b1;
        end
      end
      y_we_q <= produce;
    end
  end

  always_ff @(posedge clk_i) begin
    if (refill) begin
      cur_q <= row_data;
    end
    if (produce) begin
      y_waddr_q <= ColAddrW'(pack_col_q);
      y_wdata_q <= column;
    end
  end

  assign y_we_o = y_we_q;
  assign y_waddr_o = y_waddr_q;
  assign y_wdata_o = y_wdata_q;

  // Accumulate the initial syndrome

  logic [ColCountW-1:0] acc_col_q;
  logic act_q;
  logic fresh_q;
  logic [1:0] grp_q;
  colmap_t entry_q;
  logic [LANES-1:0] ydata_q;
  colmap_t entry;
  logic [LANES-1:0] ydata;
  logic at_last;
  logic col_read;
  logic acc_done;
  logic [MaxCircPerCol-1:0] xor_en_q;
  block_row_t [MaxCircPerCol-1:0] xor_row_q;
  logic [MaxCircPerCol-1:0] circ_en;
  logic [MaxCircPerCol-1:0][LANES-1:0] shift_in;
  logic [MaxCircPerCol-1:0][ShiftLaneW-1:0] shift_by;
  block_row_t [MaxCircPerCol-1:0] circ_row;

  assign entry = fresh_q ? map_rdata_i : entry_q;
  assign ydata = fresh_q ? y_rdata_i : ydata_q;
  assign at_last = act_q && grp_q == col_groups(entry.degree) - 2'd1;
  assign col_read = run && acc_col_q < ColCountW'(nb_q) && acc_col_q < cols_written_q &&
      acc_col_q < map_cols_i && (!act_q || at_last);
  assign acc_done = acc_col_q == ColCountW'(nb_q) && !act_q && xor_en_q == '0;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      acc_col_q <= '0;
      act_q <= 1'b0;
      fresh_q <= 1'b0;
      grp_q <= '0;
      xor_en_q <= '0;
    end else begin
      if (start_i) begin
        acc_col_q <= '0;
      end else if (col_read) begin
        acc_col_q <= acc_col_q + 1'b1;
      end
      fresh_q <= col_read;
      if (col_read) begin
        act_q <= 1'b1;
        grp_q <= '0;
      end else if (at_last) begin
        act_q <= 1'b0;
      end else if (act_q) begin
        grp_q <= grp_q + 1'b1;
      end
      xor_en_q <= circ_en;
    end
  end

  always_ff @(posedge clk_i) begin
    if (fresh_q) begin
      entry_q <= map_rdata_i;
      ydata_q <= y_rdata_i;
    end
    xor_row_q <= circ_row;
  end

  // Pick the group's circulants
  always_comb begin
    for (int unsigned k = 0; k < MaxCircPerCol; k++) begin
      logic [EntryIdxW-1:0] idx;
      idx = EntryIdxW'(grp_q) * EntryIdxW'(MaxCircPerCol) + EntryIdxW'(k);
      circ_en[k] = act_q && idx < EntryIdxW'(entry.degree);
      circ_row[k] = '0;
      shift_by[k] = '0;
      if (idx < EntryIdxW'(MaxRows)) begin
        circ_row[k] = entry.row[idx];
        if (circ_en[k]) begin
          shift_by[k] = ShiftLaneW'(entry.shift[idx]);
        end
      end
      shift_in[k] = circ_en[k] ? ydata : '0;
    end
  end

  for (genvar k = 0; k < MaxCircPerCol; k++) begin : g_shift
    ks_cshift #(
        .LANES(LANES),
        .LEFT (1'b0),
        .PIPE (1)
    ) u_shift (
        .clk_i  (clk_i),
        .rst_ni (rst_ni),
        .z_i    (z_q),
        .shift_i(shift_by[k]),
        .data_i (shift_in[k]),
        .data_o (synd_xor_data_o[k])
    );
  end

  assign y_re_o = col_read;
  assign y_raddr_o = ColAddrW'(acc_col_q);
  assign map_re_o = col_read;
  assign map_raddr_o = ColAddrW'(acc_col_q);
  assign synd_clear_o = start_i;
  assign synd_xor_en_o = xor_en_q;
  assign synd_xor_row_o = xor_row_q;

  // Control and initial weight

  logic weight_start;
  logic weight_busy;
  logic weight_done;
  logic [UnitCountW-1:0] unit_total;

  assign unit_total   = UnitCountW'(geom_i.nb) * UnitCountW'(geom_i.z >> $clog2(Unit));
  assign weight_start = run && acc_done && free_sent_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= LdIdle;
      nb_q <= '0;
      zu_q <= '0;
      z_q <= '0;
      beats_q <= '0;
    end else begin
      unique case (state_q)
        LdIdle: begin
          if (start_i) begin
            state_q <= LdSetup;
          end
        end
        LdSetup: begin
          if (geom_valid_i) begin
            state_q <= LdRun;
            nb_q <= geom_i.nb;
            zu_q <= ZUnitsW'(geom_i.z >> $clog2(Unit));
            z_q <= ZLaneW'(geom_i.z);
            beats_q <= BeatCountW'((unit_total + UnitCountW'(RowUnits - 1)) >> $clog2(RowUnits));
          end
        end
        LdRun: begin
          if (weight_start) begin
            state_q <= LdWeight;
          end
        end
        LdWeight: begin
          if (weight_done) begin
            state_q <= LdIdle;
          end
        end
        default: state_q <= LdIdle;
      endcase
    end
  end

  always_ff @(posedge clk_i) begin
    if (start_i) begin
      slot_q <= slot_i;
    end
    if (state_q == LdSetup) begin
      for (int unsigned u = 0; u < LaneUnits; u++) begin
        lane_mask_q[u*Unit+:Unit] <= u < 32'(geom_i.z >> $clog2(Unit)) ? '1 : '0;
      end
    end
  end

  ks_hard_dec_weight #(
      .LANES(LANES)
  ) u_weight (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .start_i (weight_start),
      .synd_i  (synd_i),
      .busy_o  (weight_busy),
      .done_o  (weight_done),
      .weight_o(weight_o)
  );

  assign busy_o = state_q != LdIdle;
  assign done_o = state_q == LdWeight && weight_done;

  // Handshakes and buffers
  logic rd_req_held;
  logic free_held;

  assign rd_req_held = rd_req_valid_o && !rd_req_ready_i;
  assign free_held   = free_valid_o && !free_ready_i;

  `KS_ASSERT(rd_req_stable_a, rd_req_held |=> rd_req_valid_o && $stable(rd_req_o))
  `KS_ASSERT(free_stable_a, free_held |=> free_valid_o && $stable(free_slot_o))
  `KS_ASSERT(row_space_a, rd_data_valid_i |-> row_in_ready)
  `KS_ASSERT(row_expected_a, rd_data_valid_i |-> run && rows_in_q < beats_q)
  `KS_ASSERT(reserved_bound_a, reserved_q <= RowCountW'(RowDepth))
  `KS_ASSERT(start_when_idle_a, start_i |-> state_q == LdIdle)
  `KS_ASSERT(weight_idle_a, weight_start |-> !weight_busy)

  // Geometry the lanes can hold
  logic geom_taken;
  logic z_fits;
  logic nb_fits;

  assign geom_taken = state_q == LdSetup && geom_valid_i;
  assign z_fits = geom_i.z <= z_t'(LANES) && geom_i.z >= z_t'(2 * Unit) && geom_i.z[3:0] == '0;
  assign nb_fits = geom_i.nb <= BlockColW'(MaxCols) && geom_i.nb > BlockColW'(geom_i.mb);

  `KS_ASSERT(z_fits_a, geom_taken |-> z_fits)
  `KS_ASSERT(nb_fits_a, geom_taken |-> nb_fits)

  // Every row was used by the time the frame is done
  `KS_ASSERT(rows_used_a, done_o |-> row_count == '0 && !row_valid && reserved_q == '0)

endmodule
