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
    output llr_set_t set_rsp_o,

    // Whole-set writes with an entry mask, dropped for a profile not allowed
    input  logic                         wr_valid_i,
    output logic                         wr_ready_o,
    input  llr_write_t                   wr_i,
    input  logic       [NumProfiles-1:0] wr_allow_i
);

  localparam int unsigned EntriesPerWord = 8;
  localparam int unsigned SelectW = $clog2(EntriesPerWord);
  localparam int unsigned WordW = EntriesPerWord * LlrW;
  localparam int unsigned NumWords = (1 << LlrIndexW) / EntriesPerWord;
  localparam int unsigned WordAddrW = $clog2(NumWords);
  localparam llr_t LlrOutside = llr_t'(-16);

  typedef enum logic [2:0] {
    LlrIdle,
    LlrRegWait,
    LlrRegData,
    LlrRegWrite,
    LlrSetWait,
    LlrSetData,
    LlrSetWrite
  } llr_state_e;

  llr_state_e state_d, state_q;
  logic [LlrIndexW-1:0] index_d, index_q;
  logic reg_pend_d, reg_pend_q;
  logic write_d, write_q;
  logic [LlrW-1:0] value_d, value_q;
  logic clear_d, clear_q;
  logic [WordAddrW-1:0] clear_addr_d, clear_addr_q;
  logic rsp_valid_d, rsp_valid_q;
  logic [31:0] rsp_rdata_d, rsp_rdata_q;
  logic [WordW-1:0] word_d, word_q;

  // Held set write
  logic wr_fire;
  logic wr_held_d, wr_held_q;
  logic wr_ready_q;
  logic wr_drop_q;
  llr_write_t wr_q;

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
  assign wr_fire  = wr_valid_i && wr_ready_q;

  // A set read takes the port ahead of a waiting access, which then waits a cycle
  logic port_free;
  logic port_wait;

  assign port_free = !clear_q && !set_fire;
  assign port_wait = !clear_q && (state_q inside {LlrRegWait, LlrRegWrite, LlrSetWait, LlrSetWrite} ||
      (state_q == LlrIdle && (reg_pend_q || wr_held_q)));

  // Merge the set write into the word it read
  logic [WordW-1:0] set_word;

  always_comb begin
    set_word = ram_rdata;
    for (int unsigned i = 0; i < EntriesPerWord; i++) begin
      if (wr_q.mask[i]) begin
        set_word[i*LlrW+:LlrW] = wr_q.set[i];
      end
    end
  end

  always_comb begin
    state_d = state_q;
    index_d = index_q;
    reg_pend_d = reg_pend_q;
    write_d = write_q;
    value_d = value_q;
    clear_d = clear_q;
    clear_addr_d = clear_addr_q;
    rsp_valid_d = 1'b0;
    rsp_rdata_d = '0;
    word_d = word_q;
    wr_held_d = wr_held_q;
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

    // Take a register access; LLR_ADDR needs no table cycle
    if (req_valid_i) begin
      if (!req_data_i) begin
        rsp_valid_d = 1'b1;
        if (req_write_i) begin
          index_d = req_wdata_i;
        end else begin
          rsp_rdata_d = 32'(index_q);
        end
      end else begin
        reg_pend_d = 1'b1;
        write_d = req_write_i;
        value_d = req_wdata_i[LlrW-1:0];
      end
    end

    if (wr_fire) begin
      wr_held_d = 1'b1;
    end

    unique case (state_q)
      LlrIdle: begin
        // Serve the older of a waiting register access and a held set write
        if (reg_pend_q) begin
          state_d = LlrRegWait;
          if (port_free) begin
            ram_req = 1'b1;
            state_d = LlrRegData;
          end
        end else if (wr_held_q) begin
          state_d = LlrSetWait;
          if (port_free) begin
            ram_req  = 1'b1;
            ram_addr = WordAddrW'(wr_q.key);
            state_d  = LlrSetData;
          end
        end
      end
      LlrRegWait: begin
        if (port_free) begin
          ram_req = 1'b1;
          state_d = LlrRegData;
        end
      end
      LlrRegData: begin
        if (write_q) begin
          word_d = ram_rdata;
          word_d[select*LlrW+:LlrW] = value_q;
          state_d = LlrRegWrite;
        end else begin
          rsp_valid_d = 1'b1;
          rsp_rdata_d = 32'(ram_rdata[select*LlrW+:LlrW]);
          reg_pend_d = 1'b0;
          state_d = LlrIdle;
        end
      end
      LlrRegWrite: begin
        // Write the merged word back and step the index
        if (port_free) begin
          ram_req = 1'b1;
          ram_we = 1'b1;
          rsp_valid_d = 1'b1;
          index_d = index_q + 1'b1;
          reg_pend_d = 1'b0;
          state_d = LlrIdle;
        end
      end
      LlrSetWait: begin
        if (port_free) begin
          ram_req  = 1'b1;
          ram_addr = WordAddrW'(wr_q.key);
          state_d  = LlrSetData;
        end
      end
      LlrSetData: begin
        word_d  = set_word;
        state_d = LlrSetWrite;
      end
      LlrSetWrite: begin
        // A dropped write keeps its cycles and writes nothing
        if (port_free) begin
          ram_req = !wr_drop_q;
          ram_we = 1'b1;
          ram_addr = WordAddrW'(wr_q.key);
          wr_held_d = 1'b0;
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
      reg_pend_q <= 1'b0;
      write_q <= 1'b0;
      clear_q <= 1'b1;
      clear_addr_q <= '0;
      rsp_valid_q <= 1'b0;
      rsp_rdata_q <= '0;
      wr_held_q <= 1'b0;
      wr_ready_q <= 1'b0;
    end else begin
      state_q <= state_d;
      index_q <= index_d;
      reg_pend_q <= reg_pend_d;
      write_q <= write_d;
      clear_q <= clear_d;
      clear_addr_q <= clear_addr_d;
      rsp_valid_q <= rsp_valid_d;
      rsp_rdata_q <= rsp_rdata_d;
      wr_held_q <= wr_held_d;
      wr_ready_q <= !wr_held_d && !clear_d;
    end
  end

  // Check the profile's allow bit in the cycle the write is taken
  always_ff @(posedge clk_i) begin
    if (wr_fire) begin
      wr_q <= wr_i;
      wr_drop_q <= !wr_allow_i[wr_i.key.profile];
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
  assign wr_ready_o = wr_ready_q;

  always_ff @(posedge clk_i) begin
    value_q <= value_d;
    word_q  <= word_d;
  end

  ks_ram_sp #(
      .WIDTH(WordW),
      .DEPTH(NumWords)
  ) u_table (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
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
  `KS_ASSERT(one_access_a, req_valid_i |-> !reg_pend_q)
  `KS_ASSERT(clear_owns_port_a,
             clear_q |-> !(state_q inside {LlrRegData, LlrRegWrite, LlrSetData, LlrSetWrite}))
  `KS_ASSERT(rsp_pulse_a, rsp_valid_o |=> !rsp_valid_o)
  `KS_ASSERT(set_after_clear_a, set_fire |-> !clear_q)
  `KS_ASSERT(set_latency_a, set_fire |=> ##1 set_rsp_valid_o)
  `KS_ASSERT(set_rsp_only_a, set_rsp_valid_o |-> $past(set_fire, 2))
  `KS_ASSERT_KNOWN(set_ready_known_a, set_req_ready_o)
  `KS_ASSERT_KNOWN(set_rsp_valid_known_a, set_rsp_valid_o)

  // Check the set writes: held one at a time, never mixed with a register
  // access, and every written value within -15 to +15
  `KS_ASSERT(wr_stable_a, wr_valid_i && !wr_ready_o |=> wr_valid_i && $stable(wr_i))
  `KS_ASSERT(wr_one_held_a, wr_fire |-> !wr_held_q)
  `KS_ASSERT(wr_not_in_reg_a, state_q inside {LlrSetData, LlrSetWrite} |-> wr_held_q)
  for (genvar i = 0; i < EntriesPerWord; i++) begin : g_wr_range
    `KS_ASSERT(wr_value_range_a, wr_fire && wr_i.mask[i] |-> wr_i.set[i] != LlrOutside)
  end
  `KS_ASSERT_KNOWN(wr_ready_known_a, wr_ready_o)
  `KS_ASSERT_KNOWN(wr_valid_known_a, wr_valid_i)

endmodule
