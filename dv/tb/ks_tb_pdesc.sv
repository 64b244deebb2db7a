// Program descriptor stream driver

module ks_tb_pdesc
  import ks_pkg::*;
(
    input  logic       clk_i,
    input  logic       rst_ni,
    output logic       pdesc_valid_o,
    input  logic       pdesc_ready_i,
    output prog_desc_t pdesc_o
);

  prog_desc_t pending[$];
  int unsigned gap_percent = 20;
  int unsigned sent = 0;

  initial begin
    pdesc_valid_o = 0;
    pdesc_o = '0;
  end

  function automatic void push(prog_desc_t desc);
    pending.push_back(desc);
  endfunction

  // The descriptor on offer stays at the head of the queue until it is taken
  function automatic int unsigned queued();
    return pending.size();
  endfunction

  // Present queued descriptors with random gaps, holding each until taken
  always @(posedge clk_i) begin
    if (pdesc_valid_o && pdesc_ready_i && rst_ni) begin
      sent++;
      void'(pending.pop_front());
      pdesc_valid_o <= 0;
      if (pending.size() > 0 && $urandom_range(99) >= gap_percent) begin
        pdesc_valid_o <= 1;
        pdesc_o <= pending[0];
      end
    end else if (!pdesc_valid_o && pending.size() > 0 && $urandom_range(99) >= gap_percent) begin
      pdesc_valid_o <= 1;
      pdesc_o <= pending[0];
    end
  end

endmodule
