// LLR table

`include "ks_assert.svh"

module ks_profile_llr
  import ks_pkg::*;
#(
    localparam int unsigned LlrIndexW = 12
) (
    input logic clk_i,
    input logic rst_ni,

    // One LLR_ADDR or LLR_DATA access at a time
    input  logic                 req_valid_i,
    input  logic                 req_write_i,
    input  logic                 req_data_i,
    input  logic [LlrIndexW-1:0] req_wdata_i,
    output logic                 rsp_valid_o,
    output logic [         31:0] rsp_rdata_o,

    // Whole LLR set of one key, two cycles after the request
    input  logic     set_req_valid_i,
    output logic     set_req_ready_o,
    input  llr_key_t set_req_i,
    output logic     set_rsp_valid_o,
    output llr_set_t set_rsp_o
);

  localparam int unsigned EntriesPerWord = 8;
  localparam int unsigned SelectW = $clog2(EntriesPerWord);
  localparam int unsigned WordW = EntriesPerWord * LlrW;
  localparam int unsigned NumWords = (1 << LlrIndexW) / EntriesPerWord;
  localparam int unsigned WordAddrW = $clog2(NumWords);

  typedef enum logic [1:0] {
    LlrIdle,
    LlrWaitClear,
    LlrRead,
    LlrMerge
  } llr_state_e;

  llr_state_e state_d, state_q;
  logic [LlrIndexW-1:0] index_d, index_q;
  logic write_d, write_q;
  logic [LlrW-1:0] value_d, value_q;
  logic clear_d, clear_q;
  logic [WordAddrW-1:0] clear_addr_d, clear_addr_q;
  logic rsp_valid_d, rsp_valid_q;
  logic [31:0] rsp_rdata_d, rsp_rdata_q;
  logic [WordW-1:0] word_d, word_q;

  logic ram_req;
  logic ram_we;
  logic [WordAddrW-1:0] ram_addr;
  logic [WordW-1:0] ram_wdata;
  logic [WordW-1:0] ram_rdata;
  logic [SelectW-1:0] select;

  // Set reads
  logic set_ready_q;
  logic set_fire;
  logic set_pending_q;
  logic set_rsp_valid_q;
  llr_set_t set_rsp_q;

  assign select   = index_q[SelectW-1:0];
  assign set_fire = set_req_valid_i && set_ready_q;

  // Leave the port to a waiting register access for a cycle after each set read
  logic port_wait;

  assign port_wait = (state_q == LlrWaitClear && !clear_q) || state_q == LlrMerge;

  always_comb begin
    state_d = state_q;
    index_d = index_q;
    write_d = write_q;
    value_d = value_q;
    clear_d = clear_q;
    clear_addr_d = clear_addr_q;
    rsp_valid_d = 1'b0;
    rsp_rdata_d = '0;
    word_d = word_q;
    ram_req = 1'b0;
    ram_we = 1'b0;
    ram_addr = index_q[LlrIndexW-1:SelectW];
    ram_wdata = word_q;

    // Clear the table after reset, one word a cycle
    if (clear_q) begin
      ram_req = 1'b1;
      ram_we = 1'b1;
      ram_addr = clear_addr_q;
      ram_wdata = '0;
      clear_addr_d = clear_addr_q + 1'b1;
      clear_d = clear_addr_q != WordAddrW'(NumWords - 1);
    end

    unique case (state_q)
      LlrIdle: begin
        if (req_valid_i) begin
          if (!req_data_i) begin
            // Serve LLR_ADDR at once
            rsp_valid_d = 1'b1;
            if (req_write_i) begin
              index_d = req_wdata_i;
            end else begin
              rsp_rdata_d = 32'(index_q);
            end
          end else begin
            state_d = LlrWaitClear;
            write_d = req_write_i;
            value_d = req_wdata_i[LlrW-1:0];
          end
        end
      end
      LlrWaitClear: begin
        if (!clear_q && !set_fire) begin
          ram_req = 1'b1;
          state_d = LlrRead;
        end
      end
      LlrRead: begin
        if (write_q) begin
          word_d = ram_rdata;
          word_d[select*LlrW+:LlrW] = value_q;
          state_d = LlrMerge;
        end else begin
          rsp_valid_d = 1'b1;
          rsp_rdata_d = 32'(ram_rdata[select*LlrW+:LlrW]);
          state_d = LlrIdle;
        end
      end
      LlrMerge: begin
        // Write the merged word back and step the index
        if (!set_fire) begin
          ram_req = 1'b1;
          ram_we = 1'b1;
          rsp_valid_d = 1'b1;
          index_d = index_q + 1'b1;
          state_d = LlrIdle;
        end
      end
      default: state_d = LlrIdle;
    endcase

    // Give a set read the port, because its answer has a fixed latency
    if (set_fire) begin
      ram_req  = 1'b1;
      ram_we   = 1'b0;
      ram_addr = WordAddrW'(set_req_i);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= LlrIdle;
      index_q <= '0;
      write_q <= 1'b0;
      clear_q <= 1'b1;
      clear_addr_q <= '0;
      rsp_valid_q <= 1'b0;
      rsp_rdata_q <= '0;
    end else begin
      state_q <= state_d;
      index_q <= index_d;
      write_q <= write_d;
      clear_q <= clear_d;
      clear_addr_q <= clear_addr_d;
      rsp_valid_q <= rsp_valid_d;
      rsp_rdata_q <= rsp_rdata_d;
    end
  end

  // Answer a set read from the RAM output one cycle after the read
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      set_ready_q <= 1'b0;
      set_pending_q <= 1'b0;
      set_rsp_valid_q <= 1'b0;
    end else begin
      set_ready_q <= !clear_d && !(set_fire && port_wait);
      set_pending_q <= set_fire;
      set_rsp_valid_q <= set_pending_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (set_pending_q) begin
      set_rsp_q <= llr_set_t'(ram_rdata);
    end
  end

  assign set_req_ready_o = set_ready_q;
  assign set_rsp_valid_o = set_rsp_valid_q;
  assign set_rsp_o = set_rsp_q;

  always_ff @(posedge clk_i) begin
    value_q <= value_d;
    word_q  <= word_d;
  end

  ks_ram_sp #(
      .WIDTH(WordW),
      .DEPTH(NumWords)
  ) u_table (
      .clk_i  (clk_i),
      .rst_ni(rst_ni),
      .req_i  (ram_req),
      .we_i   (ram_we),
      .addr_i (ram_addr),
      .wdata_i(ram_wdata),
      .rdata_o(ram_rdata)
  );

  assign rsp_valid_o = rsp_valid_q;
  assign rsp_rdata_o = rsp_rdata_q;

  // Check the access protocol, the clear sweep and the set reads
  `KS_ASSERT_INIT(g_key_check, $bits(llr_key_t) == WordAddrW)
  `KS_ASSERT(one_access_a, req_valid_i |-> state_q == LlrIdle)
  `KS_ASSERT(clear_owns_port_a, clear_q |-> !(state_q inside {LlrRead, LlrMerge}))
  `KS_ASSERT(rsp_pulse_a, rsp_valid_o |=> !rsp_valid_o)
  `KS_ASSERT(set_after_clear_a, set_fire |-> !clear_q)
  `KS_ASSERT(set_latency_a, set_fire |=> ##1 set_rsp_valid_o)
  `KS_ASSERT(set_rsp_only_a, set_rsp_valid_o |-> $past(set_fire, 2))
  `KS_ASSERT_KNOWN(set_ready_known_a, set_req_ready_o)
  `KS_ASSERT_KNOWN(set_rsp_valid_known_a, set_rsp_valid_o)

endmodule
