// Encoder column accumulator

`include "ks_assert.svh"

module ks_enc_acc
  import ks_pkg::*;
  import ks_enc_core_pkg::*;
#(
    parameter int unsigned MAX_Z = 256
) (
    input logic clk_i,
    input logic rst_ni,

    // Block columns from the gearbox
    input  logic                     col_valid_i,
    output logic                     col_ready_o,
    input  enc_col_tag_t             col_tag_i,
    input  logic         [MAX_Z-1:0] col_data_i,

    // Column map read, data one cycle later
    output logic       rd_valid_o,
    output copy_t      rd_copy_o,
    output block_col_t rd_col_o,
    output logic       rd_last_o,
    output profile_t   rd_profile_o,
    output gen_t       rd_gen_o,
    input  logic       rd_allowed_i,
    input  colmap_t    rd_data_i,

    // Finished lambdas of a job, to the solver
    output logic                                    lam_valid_o,
    input  logic                                    lam_ready_i,
    output logic           [MaxRows-1:0][MAX_Z-1:0] lam_o,
    output enc_solve_job_t                          lam_job_o
);

  localparam int unsigned ZIndexW = $clog2(MAX_Z + 1);
  localparam int unsigned ShiftIndexW = $clog2(MAX_Z);
  localparam int unsigned RotatorPipe = 2;
  localparam int unsigned JobsW = 2;

  typedef logic [MaxRows-1:0] row_mask_t;

  // Jobs started and not yet handed to the solver
  logic [JobsW-1:0] jobs_q;
  logic start_ok;
  logic accept;

  // Column waiting for its map word
  logic b_valid_q;
  logic b_first_col_q;
  logic b_last_col_q;
  enc_solve_job_t b_job_q;
  logic [MAX_Z-1:0] b_data_q;
  logic b_free;

  // Column applied four circulants a cycle
  logic c_valid_q;
  logic c_first_col_q;
  logic c_last_col_q;
  enc_solve_job_t c_job_q;
  logic [MAX_Z-1:0] c_data_q;
  block_row_t [MaxRows-1:0] c_row_q;
  shift_t [MaxRows-1:0] c_shift_q;
  logic [DegreeW-1:0] c_left_q;
  logic c_first_group_q;
  logic c_last_group;
  logic c_free;
  logic c_take;

  // A job starts when at most one other is held, and that one can reach
  // the solver before the new job's first group lands
  assign start_ok = jobs_q == '0 || jobs_q == JobsW'(1) && lam_ready_i;
  assign accept = col_valid_i && b_free && rd_allowed_i && (!col_tag_i.first || start_ok);
  assign col_ready_o = accept;

  // Read the column's map word
  assign rd_valid_o = accept;
  assign rd_copy_o = col_tag_i.copy;
  assign rd_col_o = col_tag_i.col;
  assign rd_last_o = col_tag_i.last;
  assign rd_profile_o = col_tag_i.profile;
  assign rd_gen_o = col_tag_i.gen;

  // The map word stays on the RAM output while its column waits in stage B,
  // because the next read is issued only as the column moves on
  assign c_last_group = c_left_q <= DegreeW'(Rotators);
  assign c_free = !c_valid_q || c_last_group;
  assign c_take = b_valid_q && c_free;
  assign b_free = !b_valid_q || c_take;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      b_valid_q <= 1'b0;
      c_valid_q <= 1'b0;
      c_left_q <= '0;
      c_first_group_q <= 1'b0;
    end else begin
      if (accept) begin
        b_valid_q <= 1'b1;
      end else if (c_take) begin
        b_valid_q <= 1'b0;
      end

      if (c_take) begin
        c_valid_q <= 1'b1;
        c_left_q <= rd_data_i.degree;
        c_first_group_q <= 1'b1;
      end else if (c_valid_q) begin
        if (c_last_group) begin
          c_valid_q <= 1'b0;
        end else begin
          c_left_q <= c_left_q - DegreeW'(Rotators);
          c_first_group_q <= 1'b0;
        end
      end
    end
  end

  // Move the column and step through its circulants four at a time
  always_ff @(posedge clk_i) begin
    if (accept) begin
      b_first_col_q <= col_tag_i.first;
      b_last_col_q <= col_tag_i.last;
      b_job_q <= '{geom: col_tag_i.geom, parity: col_tag_i.parity};
      b_data_q <= col_data_i;
    end
    if (c_take) begin
      c_first_col_q <= b_first_col_q;
      c_last_col_q <= b_last_col_q;
      c_job_q <= b_job_q;
      c_data_q <= b_data_q;
      c_row_q <= rd_data_i.row;
      c_shift_q <= rd_data_i.shift;
    end else if (c_valid_q && !c_last_group) begin
      for (int unsigned e = 0; e < MaxRows; e++) begin
        c_row_q[e]   <= e + Rotators < MaxRows ? c_row_q[e+Rotators] : '0;
        c_shift_q[e] <= e + Rotators < MaxRows ? c_shift_q[e+Rotators] : '0;
      end
    end
  end

  // Issue one group to the rotators
  logic [Rotators-1:0][ZIndexW-1:0] rot_z;
  logic [Rotators-1:0][ShiftIndexW-1:0] rot_shift;
  logic [Rotators-1:0][MAX_Z-1:0] rot_out;
  row_mask_t [Rotators-1:0] issue_rows;
  logic issue_first;
  logic issue_last;

  for (genvar l = 0; l < Rotators; l++) begin : g_lane
    logic lane_valid;

    assign lane_valid = c_valid_q && c_left_q > DegreeW'(l);
    assign rot_z[l] = lane_valid ? ZIndexW'(c_job_q.geom.z) : '0;
    assign rot_shift[l] = ShiftIndexW'(c_shift_q[l]);
    assign issue_rows[l] = lane_valid ? row_mask_t'(1) << c_row_q[l] : '0;

    ks_cshift #(
        .LANES(MAX_Z),
        .LEFT (1'b0),
        .PIPE (RotatorPipe)
    ) u_rotate (
        .clk_i  (clk_i),
        .rst_ni (rst_ni),
        .z_i    (rot_z[l]),
        .shift_i(rot_shift[l]),
        .data_i (c_data_q),
        .data_o (rot_out[l])
    );
  end

  assign issue_first = c_valid_q && c_first_group_q && c_first_col_q;
  assign issue_last  = c_valid_q && c_last_group && c_last_col_q;

  // Carry the group's rows and job marks alongside the rotators
  logic [RotatorPipe-1:0] land_valid_q;
  logic [RotatorPipe-1:0] land_first_q;
  logic [RotatorPipe-1:0] land_last_q;
  row_mask_t [RotatorPipe-1:0][Rotators-1:0] land_rows_q;
  enc_solve_job_t [RotatorPipe-1:0] land_job_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      land_valid_q <= '0;
      land_first_q <= '0;
      land_last_q  <= '0;
    end else begin
      land_valid_q <= {land_valid_q[RotatorPipe-2:0], c_valid_q};
      land_first_q <= {land_first_q[RotatorPipe-2:0], issue_first};
      land_last_q  <= {land_last_q[RotatorPipe-2:0], issue_last};
    end
  end

  always_ff @(posedge clk_i) begin
    land_rows_q <= {land_rows_q[RotatorPipe-2:0], issue_rows};
    land_job_q  <= {land_job_q[RotatorPipe-2:0], c_job_q};
  end

  // XOR each rotated copy into the lambda of its block row, from zero at a
  // job's first group
  logic land_valid;
  logic land_first;
  logic land_last;
  logic [MaxRows-1:0][MAX_Z-1:0] lam_q;
  logic pend_q;
  logic handoff;
  enc_solve_job_t lam_job_q;

  assign land_valid = land_valid_q[RotatorPipe-1];
  assign land_first = land_first_q[RotatorPipe-1];
  assign land_last  = land_last_q[RotatorPipe-1];

  for (genvar i = 0; i < MaxRows; i++) begin : g_row
    logic [MAX_Z-1:0] contrib;

    always_comb begin
      contrib = '0;
      for (int unsigned l = 0; l < Rotators; l++) begin
        contrib = contrib | (rot_out[l] & {MAX_Z{land_rows_q[RotatorPipe-1][l][i]}});
      end
    end

    always_ff @(posedge clk_i) begin
      if (land_valid) begin
        lam_q[i] <= (land_first ? '0 : lam_q[i]) ^ contrib;
      end
    end
  end

  // Hand the finished lambdas to the solver
  assign handoff = pend_q && lam_ready_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pend_q <= 1'b0;
      jobs_q <= '0;
    end else begin
      if (land_valid && land_last) begin
        pend_q <= 1'b1;
      end else if (handoff) begin
        pend_q <= 1'b0;
      end
      jobs_q <= jobs_q + JobsW'(accept && col_tag_i.first) - JobsW'(handoff);
    end
  end

  always_ff @(posedge clk_i) begin
    if (land_valid && land_last) begin
      lam_job_q <= land_job_q[RotatorPipe-1];
    end
  end

  assign lam_valid_o = pend_q;
  assign lam_o = lam_q;
  assign lam_job_o = lam_job_q;

  // Check the pipeline and the hand-off of a job's lambdas
  `KS_ASSERT_INIT(g_pipe_check, RotatorPipe >= 2)
  `KS_ASSERT(jobs_bound_a, jobs_q <= JobsW'(2))
  `KS_ASSERT(first_after_handoff_a, land_valid && land_first && pend_q |-> handoff)
  `KS_ASSERT(pend_held_a, pend_q |-> jobs_q != '0)
  `KS_ASSERT(col_stable_a, col_valid_i && !col_ready_o |=> col_valid_i && $stable(col_tag_i)
                           && $stable(col_data_i))
  `KS_ASSERT(lam_stable_a, lam_valid_o && !lam_ready_i |=> lam_valid_o && $stable(lam_job_o))
  `KS_ASSERT_KNOWN(col_ready_known_a, col_ready_o)
  `KS_ASSERT_KNOWN(lam_valid_known_a, lam_valid_o)

  // Check that each map word has degree at most 12 and ascending rows below mb
  `KS_ASSERT(degree_bound_a, c_take |-> 32'(rd_data_i.degree) <= MaxRows)
  for (genvar e = 0; e < MaxRows; e++) begin : g_entry_check
    `KS_ASSERT(row_in_range_a,
               c_take && 32'(rd_data_i.degree) > e |-> rd_data_i.row[e] < b_job_q.geom.mb)
    if (e > 0) begin : g_order
      `KS_ASSERT(row_order_a,
                 c_take && 32'(rd_data_i.degree) > e |-> rd_data_i.row[e] > rd_data_i.row[e-1])
    end
  end

  // Cover a column of several groups and one of the largest degree
  `KS_COVER(multi_group_c, c_take && rd_data_i.degree > DegreeW'(Rotators))
  `KS_COVER(full_degree_c, c_take && rd_data_i.degree == DegreeW'(MaxRows))
  `KS_COVER(back_to_back_c, land_valid && land_first && pend_q)

endmodule
