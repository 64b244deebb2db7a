// Health table proof harness

module ks_health_table_formal
  import ks_pkg::*;
  import ks_health_pkg::*;
#(
    parameter int unsigned SETS = 2
) (
    input logic clk_i,
    input logic rst_ni,

    input health_cfg_t cfg_i,
    input logic        clear_i,

    input logic       take_i,
    input health_op_t op_i,

    input logic refresh_ready_i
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

  // Take events as the monitor does: none in a clear pulse cycle or while
  // the table sweeps, each handed on OpLatency cycles later
  logic sweep_busy;
  logic take;
  logic [OpLatency-1:0] taken_q;
  health_op_t [OpLatency-1:0] op_q;

  assign take = take_i && !clear_i && !sweep_busy;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      taken_q <= '0;
    end else begin
      taken_q <= {taken_q[OpLatency-2:0], take};
    end
  end

  always_ff @(posedge clk_i) begin
    op_q <= {op_q[OpLatency-2:0], op_i};
  end

  always_comb begin
    if (take_i) begin
      assume (op_i.kind inside {OpSense, OpDecode, OpErase});
    end
  end

  // Check that an event in flight was taken before the sweep, and after the
  // sweep that follows reset
  for (genvar i = 0; i < OpLatency; i++) begin : g_taken
    taken_before_sweep_a :
    assert property (@(posedge clk_i) disable iff (!rst_ni) (!taken_q[i] ||
        u_table.shadow_ready_q && (!u_table.sweep_q || 32'(u_table.sweep_count_q) < i)));
  end

  /* verilator lint_off PINCONNECTEMPTY */
  ks_health_table #(
      .SETS(SETS)
  ) u_table (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .cfg_i          (cfg_i),
      .clear_i        (clear_i),
      .sweep_busy_o   (sweep_busy),
      .floor_max_o    (),
      .op_valid_i     (taken_q[OpLatency-1]),
      .op_i           (op_q[OpLatency-1]),
      .refresh_valid_o(),
      .refresh_ready_i(refresh_ready_i),
      .refresh_o      (),
      .lost_o         ()
  );
  /* verilator lint_on PINCONNECTEMPTY */

endmodule
