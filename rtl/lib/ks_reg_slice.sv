// Register slice with skid buffer

`include "ks_assert.svh"

module ks_reg_slice #(
    parameter int unsigned WIDTH = 32
) (
    input logic clk_i,
    input logic rst_ni,

    input  logic             in_valid_i,
    output logic             in_ready_o,
    input  logic [WIDTH-1:0] in_data_i,

    output logic             out_valid_o,
    input  logic             out_ready_i,
    output logic [WIDTH-1:0] out_data_o
);

  logic in_ready_q;
  logic out_valid_q;
  logic skid_valid_q;
  logic [WIDTH-1:0] out_data_q;
  logic [WIDTH-1:0] skid_data_q;
  logic push;
  logic out_free;
  logic skid_valid_d;

  assign push = in_valid_i && in_ready_q;
  assign out_free = !out_valid_q || out_ready_i;

  // Park a beat in the skid while the output stalls
  assign skid_valid_d = out_free ? 1'b0 : skid_valid_q || push;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      in_ready_q   <= 1'b0;
      out_valid_q  <= 1'b0;
      skid_valid_q <= 1'b0;
    end else begin
      in_ready_q   <= !skid_valid_d;
      skid_valid_q <= skid_valid_d;
      if (out_free) begin
        out_valid_q <= skid_valid_q || push;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (out_free) begin
      out_data_q <= skid_valid_q ? skid_data_q : in_data_i;
    end
    if (!out_free && push) begin
      skid_data_q <= in_data_i;
    end
  end

  assign in_ready_o  = in_ready_q;
  assign out_valid_o = out_valid_q;
  assign out_data_o  = out_data_q;

  `KS_ASSERT_INIT(g_width_check, WIDTH >= 1)

  `KS_ASSERT(skid_blocks_input_a, skid_valid_q |-> !in_ready_o)
  `KS_ASSERT(skid_implies_out_a, skid_valid_q |-> out_valid_o)
  `KS_ASSERT(out_stable_a, out_valid_o && !out_ready_i |=> out_valid_o && $stable(out_data_o))
  `KS_ASSERT_KNOWN(out_valid_known_a, out_valid_o)
  `KS_ASSERT_KNOWN(in_ready_known_a, in_ready_o)

endmodule
