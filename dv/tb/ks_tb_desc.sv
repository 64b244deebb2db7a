// Descriptor stream driver

module ks_tb_desc
  import ks_pkg::*;
(
    input  logic  clk_i,
    input  logic  rst_ni,
    output logic  desc_valid_o,
    input  logic  desc_ready_i,
    output desc_t desc_o
);

  desc_t pending[$];
  int unsigned gap_percent = 20;
  int unsigned sent = 0;
  longint unsigned last_accept_cycle = 0;

  initial begin
    desc_valid_o = 0;
    desc_o = '0;
  end

  function automatic void push(desc_t desc);
    pending.push_back(desc);
  endfunction

  function automatic int unsigned queued();
    return pending.size() + int'(desc_valid_o);
  endfunction

  // Present queued descriptors with random gaps, holding each until taken
  always @(posedge clk_i) begin
    if (desc_valid_o && desc_ready_i && rst_ni) begin
      sent++;
      last_accept_cycle = ks_tb_pkg::cycle;
      void'(pending.pop_front());
      desc_valid_o <= 0;
      if (pending.size() > 0 && $urandom_range(99) >= gap_percent) begin
        desc_valid_o <= 1;
        desc_o <= pending[0];
      end
    end else if (!desc_valid_o && pending.size() > 0 && $urandom_range(99) >= gap_percent) begin
      desc_valid_o <= 1;
      desc_o <= pending[0];
    end
  end

endmodule
