// Single-port SRAM macro model

module ks_fakeram_sp_model #(
    parameter int unsigned WIDTH = 64,
    parameter int unsigned DEPTH = 128,
    localparam int unsigned AddrWidth = $clog2(DEPTH)
) (
    input  logic                 clk,
    input  logic                 ce_in,
    input  logic                 we_in,
    input  logic [AddrWidth-1:0] addr_in,
    input  logic [    WIDTH-1:0] wd_in,
    output logic [    WIDTH-1:0] rd_out
);

  logic [WIDTH-1:0] mem_q[DEPTH];

  // Model the output latch of a compiled SRAM: rd_out changes only on a read
  // and holds through writes and idle cycles. An unknown control input
  // corrupts what it could have touched.
  always_ff @(posedge clk) begin
    if ($isunknown(ce_in) || (ce_in && $isunknown({we_in, addr_in}))) begin
      rd_out <= 'x;
      if (we_in !== 1'b0) begin
        for (int unsigned i = 0; i < DEPTH; i++) begin
          mem_q[i] <= 'x;
        end
      end
    end else if (ce_in && we_in) begin
      mem_q[addr_in] <= wd_in;
    end else if (ce_in) begin
      rd_out <= mem_q[addr_in];
    end
  end

endmodule
