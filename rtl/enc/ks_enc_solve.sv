// Encoder parity solver

`include "ks_assert.svh"

module ks_enc_solve
  import ks_pkg::*;
  import ks_enc_core_pkg::*;
#(
    parameter int unsigned MAX_Z = 256
) (
    input logic clk_i,
    input logic rst_ni,

    // Lambdas of one job
    input  logic                                    lam_valid_i,
    output logic                                    lam_ready_o,
    input  logic           [MaxRows-1:0][MAX_Z-1:0] lam_i,
    input  enc_solve_job_t                          lam_job_i,

    // Parity columns p_0 to p_(mb-1)
    output logic                     par_valid_o,
    input  logic                     par_ready_i,
    output enc_par_tag_t             par_tag_o,
    output logic         [MAX_Z-1:0] par_data_o
);

  localparam int unsigned ZIndexW = $clog2(MAX_Z + 1);
  localparam int unsigned ShiftIndexW = $clog2(MAX_Z);
  localparam int unsigned SumGroups = MaxRows / Rotators;
  localparam int unsigned RotatorPipe = 2;
  localparam int unsigned RotateSteps = 2 * RotatorPipe + 1;
  localparam int unsigned StepW = $clog2(RotateSteps);

  typedef enum logic [1:0] {
    SolveIdle,
    SolveSum,
    SolveRotate,
    SolveEmit
  } solve_state_e;

  solve_state_e state_q;
  logic [StepW-1:0] step_q;
  block_row_t col_q;
  logic load;

  // Own copy of the lambdas and the job
  logic [MaxRows-1:0][MAX_Z-1:0] lam_q;
  z_t z_q;
  block_row_t mb_q;
  logic [ShiftIndexW-1:0] shift_a_q;
  block_row_t row_r_q;
  logic [ShiftIndexW-1:0] inverse_b_q;

  // Sum of the lambdas, p_0 and P_a p_0
  logic [SumGroups-1:0][MAX_Z-1:0] part_q;
  logic [MAX_Z-1:0] sum_q;
  logic [MAX_Z-1:0] p0_q;
  logic [MAX_Z-1:0] pa_q;

  // Output register, which also holds p_j for the next step
  logic par_valid_q;
  enc_par_tag_t par_tag_q;
  logic [MAX_Z-1:0] par_data_q;
  logic out_free;
  logic emit;
  logic [MAX_Z-1:0] next_p;

  assign lam_ready_o = state_q == SolveIdle;
  assign load = lam_valid_i && lam_ready_o;
  assign out_free = !par_valid_q || par_ready_i;
  assign emit = state_q == SolveEmit && out_free;

  // Sum the lambdas in two steps and rotate in five, then send one parity
  // column a cycle
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= SolveIdle;
      step_q <= '0;
      col_q <= '0;
      par_valid_q <= 1'b0;
    end else begin
      unique case (state_q)
        SolveIdle: begin
          if (load) begin
            state_q <= SolveSum;
            step_q  <= '0;
          end
        end
        SolveSum: begin
          step_q <= step_q + 1'b1;
          if (step_q == StepW'(1)) begin
            state_q <= SolveRotate;
            step_q  <= '0;
          end
        end
        SolveRotate: begin
          step_q <= step_q + 1'b1;
          if (step_q == StepW'(RotateSteps - 1)) begin
            state_q <= SolveEmit;
            col_q   <= '0;
          end
        end
        SolveEmit: begin
          if (emit) begin
            col_q <= col_q + 1'b1;
            if (col_q == mb_q - 1'b1) begin
              state_q <= SolveIdle;
            end
          end
        end
        default: state_q <= SolveIdle;
      endcase

      if (emit) begin
        par_valid_q <= 1'b1;
      end else if (par_ready_i) begin
        par_valid_q <= 1'b0;
      end
    end
  end

  // Take the lambdas and the inverse of shift b
  always_ff @(posedge clk_i) begin
    if (load) begin
      lam_q <= lam_i;
      z_q <= lam_job_i.geom.z;
      mb_q <= lam_job_i.geom.mb;
      shift_a_q <= ShiftIndexW'(lam_job_i.parity.shift_a);
      row_r_q <= lam_job_i.parity.row_r;
      inverse_b_q <= lam_job_i.parity.shift_b == '0 ? '0 :
          ShiftIndexW'(lam_job_i.geom.z - z_t'(lam_job_i.parity.shift_b));
    end
  end

  // Sum the lambdas in two steps
  always_ff @(posedge clk_i) begin
    if (state_q == SolveSum && step_q == '0) begin
      for (int unsigned g = 0; g < SumGroups; g++) begin
        part_q[g] <= lam_q[Rotators*g] ^ lam_q[Rotators*g+1] ^ lam_q[Rotators*g+2] ^
            lam_q[Rotators*g+3];
      end
    end
    if (state_q == SolveSum && step_q == StepW'(1)) begin
      sum_q <= part_q[0] ^ part_q[1] ^ part_q[2];
    end
  end

  // Rotate the sum by -b into p_0, then p_0 by a, through one rotator
  logic rot_start_b;
  logic rot_start_a;
  logic [ZIndexW-1:0] rot_z;
  logic [ShiftIndexW-1:0] rot_shift;
  logic [MAX_Z-1:0] rot_in;
  logic [MAX_Z-1:0] rot_out;

  assign rot_start_b = state_q == SolveRotate && step_q == '0;
  assign rot_start_a = state_q == SolveRotate && step_q == StepW'(RotatorPipe);
  assign rot_z = rot_start_b || rot_start_a ? ZIndexW'(z_q) : '0;
  assign rot_shift = rot_start_b ? inverse_b_q : shift_a_q;
  assign rot_in = rot_start_b ? sum_q : rot_out;

  ks_cshift #(
      .LANES(MAX_Z),
      .LEFT (1'b0),
      .PIPE (RotatorPipe)
  ) u_rotate (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .z_i    (rot_z),
      .shift_i(rot_shift),
      .data_i (rot_in),
      .data_o (rot_out)
  );

  always_ff @(posedge clk_i) begin
    if (rot_start_a) begin
      p0_q <= rot_out;
    end
    if (state_q == SolveRotate && step_q == StepW'(2 * RotatorPipe)) begin
      pa_q <= rot_out;
    end
  end

  // Walk the dual diagonal from p_1 = lambda_0 + P_a p_0, adding P_b p_0
  // (the sum) after row r
  always_comb begin
    if (col_q == '0) begin
      next_p = p0_q;
    end else begin
      next_p = (col_q == block_row_t'(1) ? pa_q : par_data_q) ^ lam_q[col_q-1'b1];
      if (col_q - 1'b1 == row_r_q) begin
        next_p = next_p ^ sum_q;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (emit) begin
      par_data_q <= next_p;
      par_tag_q  <= '{first: col_q == '0, last: col_q == mb_q - 1'b1, z: z_q};
    end
  end

  assign par_valid_o = par_valid_q;
  assign par_tag_o   = par_tag_q;
  assign par_data_o  = par_data_q;

  // Check the parity structure of each job
  `KS_ASSERT(mb_range_a, load |-> lam_job_i.geom.mb >= block_row_t'(3))
  `KS_ASSERT(
      row_r_range_a,
      load |-> lam_job_i.parity.row_r != '0 && lam_job_i.parity.row_r < lam_job_i.geom.mb - 1'b1)
  `KS_ASSERT(
      shifts_range_a,
      load |-> z_t'(lam_job_i.parity.shift_a) < lam_job_i.geom.z && z_t'(lam_job_i.parity.shift_b) < lam_job_i.geom.z)

  // Check that rows from mb up and lanes from Z up hold nothing
  for (genvar i = 0; i < MaxRows; i++) begin : g_row_check
    `KS_ASSERT(unused_row_zero_a, load && block_row_t'(i) >= lam_job_i.geom.mb |-> lam_i[i] == '0)
  end
  `KS_ASSERT(sum_lanes_a, rot_start_b |-> (sum_q >> z_q) == '0)

  // Check the handshakes
  `KS_ASSERT(par_stable_a, par_valid_o && !par_ready_i |=> par_valid_o && $stable(par_tag_o)
                           && $stable(par_data_o))
  `KS_ASSERT(lam_stable_a, lam_valid_i && !lam_ready_o |=> lam_valid_i && $stable(lam_job_i))
  `KS_ASSERT_KNOWN(par_valid_known_a, par_valid_o)
  `KS_ASSERT_KNOWN(lam_ready_known_a, lam_ready_o)

  `KS_COVER(shift_b_zero_c, load && lam_job_i.parity.shift_b == '0)
  `KS_COVER(emit_stalled_c, state_q == SolveEmit && !out_free)

endmodule
