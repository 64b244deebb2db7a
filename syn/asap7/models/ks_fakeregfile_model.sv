// Two-port register file macro model

module ks_fakeregfile_model #(
    parameter int unsigned WIDTH = 64,
    parameter int unsigned DEPTH = 128,
    localparam int unsigned AddrWidth = $clog2(DEPTH)
) (
    input  logic                 rclk,
    input  logic                 wclk,
    input  logic                 ren_in,
    input  logic                 wen_in,
    input  logic [AddrWidth-1:0] raddr_in,
    input  logic [AddrWidth-1:0] waddr_in,
    input  logic [    WIDTH-1:0] wdata_in,
    input  logic [    WIDTH-1:0] wmask_in,
    output logic [    WIDTH-1:0] rdata_out
);

  logic [WIDTH-1:0] mem_q[DEPTH];

  // Write the masked bits
  always_ff @(posedge wclk) begin
    if ($isunknown(wen_in) || (wen_in && $isunknown(waddr_in))) begin
      for (int unsigned i = 0; i < DEPTH; i++) begin
        mem_q[i] <= 'x;
      end
    end else if (wen_in) begin
      mem_q[waddr_in] <= (mem_q[waddr_in] & ~wmask_in) | (wdata_in & wmask_in);
    end
  end

  // Read the old contents on a collision; hold the output between reads
  always_ff @(posedge rclk) begin
    if ($isunknown(ren_in) || (ren_in && $isunknown(raddr_in))) begin
      rdata_out <= 'x;
    end else if (ren_in) begin
      rdata_out <= mem_q[raddr_in];
    end
  end

endmodule
