// Adaptation count bins

`include "ks_assert.svh"

module ks_adapt_bins
  import ks_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input logic               enable_i,
    input logic [WindowW-1:0] window_i,
    input logic               decay_clear_i,
    input logic               clear_i,

    input  logic          add_valid_i,
    output logic          add_ready_o,
    input  adapt_key_t    add_key_i,
    input  frame_counts_t add_counts_i,

    output logic       upd_start_o,
    output adapt_key_t upd_key_o,
    output bin_line_t  upd_line_o,
    input  logic       upd_done_i,

    // ADAPT_BIN_ADDR and ADAPT_BIN_DATA
    input  logic     reg_req_valid_i,
    input  reg_req_t reg_req_i,
    output logic     reg_rsp_valid_o,
    output reg_rsp_t reg_rsp_o,

    output logic sweep_o,
    output logic added_o
);

  localparam int unsigned NumLines = 1 << AdaptKeyW;
  localparam int unsigned LineW = $bits(bin_line_t);
  localparam int unsigned HalfW = BinW + 2;
  localparam int unsigned TotalW = BinW + SoftIndexW;
  localparam int unsigned HalfIndex = NumSoftIndex / 2;
  localparam int unsigned BinAddrW = AdaptKeyW + SoftIndexW + 1;
  localparam logic [AdaptKeyW-1:0] LastLine = AdaptKeyW'(NumLines - 1);

  typedef enum logic [2:0] {
    BinsIdle,
    BinsAddData,
    BinsAddWrite,
    BinsCompare,
    BinsUpdate,
    BinsDecay
  } bins_state_e;

  typedef enum logic [1:0] {
    RspAddr,
    RspData,
    RspWrite,
    RspError
  } rsp_kind_e;

  typedef struct packed {
    logic [SoftIndexW-1:0] index;
    logic ones;
  } bin_select_t;

  // Add one frame to a line, each count saturating on its own
  function automatic bin_line_t add_frame(bin_line_t line, frame_counts_t counts);
    bin_line_t sum;
    logic [BinW:0] bits_sum;
    logic [BinW:0] ones_sum;
    for (int i = 0; i < NumSoftIndex; i++) begin
      bits_sum = {1'b0, line.bits[i]} + (BinW + 1)'(counts.bits[i]);
      ones_sum = {1'b0, line.ones[i]} + (BinW + 1)'(counts.ones[i]);
      sum.bits[i] = bits_sum[BinW] ? '1 : bits_sum[BinW-1:0];
      sum.ones[i] = ones_sum[BinW] ? '1 : ones_sum[BinW-1:0];
    end
    return sum;
  endfunction

  // Halve every count, so that ones never exceed bits
  function automatic bin_line_t halve(bin_line_t line);
    bin_line_t half;
    for (int i = 0; i < NumSoftIndex; i++) begin
      half.bits[i] = line.bits[i] >> 1;
      half.ones[i] = line.ones[i] >> 1;
    end
    return half;
  endfunction

  bins_state_e state_d, state_q;
  adapt_key_t key_d, key_q;
  frame_counts_t counts_q;
  bin_line_t line_d, line_q;
  logic [HalfW-1:0] low_sum_q;
  logic [HalfW-1:0] high_sum_q;
  logic [TotalW-1:0] total;
  logic due;

  // Sweep
  logic sweep_d, sweep_q;
  logic [AdaptKeyW-1:0] sweep_line_d, sweep_line_q;

  // Bin read window
  logic [BinAddrW-1:0] bin_addr_d, bin_addr_q;
  logic data_read;
  logic read_wait_d, read_wait_q;
  logic serve;
  logic stage_valid_d, stage_valid_q;
  rsp_kind_e stage_kind_d, stage_kind_q;
  bin_select_t stage_select_d, stage_select_q;
  logic [BinAddrW-1:0] stage_addr_q;
  logic rsp_valid_q;
  reg_rsp_t rsp_d, rsp_q;

  // RAM port
  logic ram_req;
  logic ram_we;
  logic [AdaptKeyW-1:0] ram_addr;
  bin_line_t ram_wdata;
  bin_line_t ram_rdata;
  logic [LineW-1:0] ram_rdata_raw;

  logic bins_free;
  logic take_add;

  // Decode the register access
  assign data_read = reg_req_valid_i && !reg_req_i.write && reg_req_i.addr == AddrAdaptBinData;

  // Serve a waiting read ahead of an add
  assign bins_free = state_q == BinsIdle && !sweep_q;
  assign serve = bins_free && (read_wait_q || data_read);
  assign add_ready_o = bins_free && !read_wait_q && !data_read;
  assign take_add = add_valid_i && add_ready_o;

  // Compare the total with the live window
  assign total = TotalW'(low_sum_q) + TotalW'(high_sum_q);
  assign due = (total >> window_i) != '0;

  always_comb begin
    state_d = state_q;
    key_d = key_q;
    line_d = line_q;
    sweep_d = sweep_q;
    sweep_line_d = sweep_line_q;
    upd_start_o = 1'b0;
    added_o = 1'b0;
    ram_req = 1'b0;
    ram_we = 1'b0;
    ram_addr = key_q;
    ram_wdata = line_q;

    // Hold a clear until the bins are free. A clear while one waits or runs is ignored.
    if (clear_i && !sweep_q) begin
      sweep_d = 1'b1;
    end

    unique case (state_q)
      BinsIdle: begin
        if (sweep_q) begin
          ram_req = 1'b1;
          ram_we = 1'b1;
          ram_addr = sweep_line_q;
          ram_wdata = '0;
          sweep_line_d = sweep_line_q + 1'b1;
          if (sweep_line_q == LastLine) begin
            sweep_d = 1'b0;
          end
        end else if (serve) begin
          ram_req  = 1'b1;
          ram_addr = bin_addr_q[BinAddrW-1-:AdaptKeyW];
        end else if (take_add) begin
          ram_req = 1'b1;
          ram_addr = add_key_i;
          key_d = add_key_i;
          state_d = BinsAddData;
        end
      end
      BinsAddData: begin
        line_d  = add_frame(ram_rdata, counts_q);
        state_d = BinsAddWrite;
      end
      BinsAddWrite: begin
        ram_req = 1'b1;
        ram_we  = 1'b1;
        added_o = 1'b1;
        state_d = BinsCompare;
      end
      BinsCompare: begin
        // A clear from the line read on lets the add finish but starts no update
        if (due && enable_i && !sweep_q && !clear_i) begin
          upd_start_o = 1'b1;
          state_d = BinsUpdate;
        end else begin
          state_d = BinsIdle;
        end
      end
      BinsUpdate: begin
        if (upd_done_i) begin
          state_d = BinsDecay;
        end
      end
      BinsDecay: begin
        ram_req = 1'b1;
        ram_we = 1'b1;
        ram_wdata = decay_clear_i ? '0 : halve(line_q);
        state_d = BinsIdle;
      end
      default: state_d = BinsIdle;
    endcase
  end

  // Hold the frame and the new line, and sum each half for the total
  always_ff @(posedge clk_i) begin
    if (take_add) begin
      counts_q <= add_counts_i;
    end
    if (state_q == BinsAddData) begin
      line_q <= line_d;
    end
    if (state_q == BinsAddWrite) begin
      low_sum_q <= HalfW'(line_q.bits[0]) + HalfW'(line_q.bits[1]) +
                   HalfW'(line_q.bits[2]) + HalfW'(line_q.bits[3]);
      high_sum_q <= HalfW'(line_q.bits[HalfIndex]) + HalfW'(line_q.bits[HalfIndex+1]) +
                    HalfW'(line_q.bits[HalfIndex+2]) + HalfW'(line_q.bits[HalfIndex+3]);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= BinsIdle;
      key_q <= '0;
      sweep_q <= 1'b1;
      sweep_line_q <= '0;
    end else begin
      state_q <= state_d;
      key_q <= key_d;
      sweep_q <= sweep_d;
      sweep_line_q <= sweep_line_d;
    end
  end

  ks_ram_sp #(
      .WIDTH(LineW),
      .DEPTH(NumLines)
  ) u_ram (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .req_i  (ram_req),
      .we_i   (ram_we),
      .addr_i (ram_addr),
      .wdata_i(ram_wdata),
      .rdata_o(ram_rdata_raw)
  );

  assign ram_rdata = bin_line_t'(ram_rdata_raw);

  // Answer every window access two cycles after it is taken
  always_comb begin
    bin_addr_d = bin_addr_q;
    read_wait_d = read_wait_q;
    stage_valid_d = 1'b0;
    stage_kind_d = RspError;
    stage_select_d = stage_select_q;

    if (reg_req_valid_i) begin
      unique case (reg_req_i.addr)
        AddrAdaptBinAddr: begin
          stage_valid_d = 1'b1;
          if (reg_req_i.write) begin
            stage_kind_d = RspWrite;
            bin_addr_d   = reg_req_i.wdata[BinAddrW-1:0];
          end else begin
            stage_kind_d = RspAddr;
          end
        end
        AddrAdaptBinData: read_wait_d = 1'b1;
        default: stage_valid_d = 1'b1;
      endcase
    end

    if (serve) begin
      read_wait_d = 1'b0;
      stage_valid_d = 1'b1;
      stage_kind_d = RspData;
      stage_select_d = bin_addr_q[SoftIndexW:0];
      bin_addr_d = bin_addr_q + 1'b1;
    end
  end

  // The register file refuses a write of ADAPT_BIN_DATA itself, so none reaches the window
  `KS_ASSERT(bin_data_read_only_a,
             reg_req_valid_i && reg_req_i.addr == AddrAdaptBinData |-> !reg_req_i.write)

  // Select the count of the read
  always_comb begin
    rsp_d = '0;
    unique case (stage_kind_q)
      RspAddr:  rsp_d.rdata = 32'(stage_addr_q);
      RspData: begin
        rsp_d.rdata = stage_select_q.ones ? 32'(ram_rdata.ones[stage_select_q.index]) :
            32'(ram_rdata.bits[stage_select_q.index]);
      end
      RspWrite: rsp_d.rdata = '0;
      default:  rsp_d.error = 1'b1;
    endcase
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      bin_addr_q <= '0;
      read_wait_q <= 1'b0;
      stage_valid_q <= 1'b0;
      rsp_valid_q <= 1'b0;
    end else begin
      bin_addr_q <= bin_addr_d;
      read_wait_q <= read_wait_d;
      stage_valid_q <= stage_valid_d;
      rsp_valid_q <= stage_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (stage_valid_d) begin
      stage_kind_q   <= stage_kind_d;
      stage_select_q <= stage_select_d;
      stage_addr_q   <= bin_addr_q;
    end
    if (stage_valid_q) begin
      rsp_q <= rsp_d;
    end
  end

  assign reg_rsp_valid_o = rsp_valid_q;
  assign reg_rsp_o = rsp_q;

  // Status
  assign sweep_o = sweep_q;
  assign upd_key_o = key_q;
  assign upd_line_o = line_q;

  // No count of ones may exceed its count of bits
  logic ones_fit;
  always_comb begin
    ones_fit = 1'b1;
    for (int i = 0; i < NumSoftIndex; i++) begin
      ones_fit &= line_q.ones[i] <= line_q.bits[i];
    end
  end

  // Check the handshakes
  `KS_ASSERT(add_no_sweep_a, add_valid_i |-> !sweep_q)
  `KS_ASSERT(add_not_at_clear_a, clear_i |-> !add_valid_i)
  `KS_ASSERT(done_in_update_a, upd_done_i |-> state_q == BinsUpdate)
  `KS_ASSERT(start_pulse_a, upd_start_o |=> !upd_start_o)
  `KS_ASSERT(one_access_a, reg_req_valid_i |-> !read_wait_q && !stage_valid_q && !rsp_valid_q)
  `KS_ASSERT(rsp_pulse_a, reg_rsp_valid_o |=> !reg_rsp_valid_o)

  // Check the RAM port and the line
  `KS_ASSERT(ram_addr_range_a, ram_req |-> 32'(ram_addr) < NumLines)
  `KS_ASSERT(ram_one_user_a, $onehot0({state_q == BinsIdle && sweep_q, serve, take_add,
                                       state_q == BinsAddWrite, state_q == BinsDecay}))
  `KS_ASSERT(sweep_write_a, ram_req && state_q == BinsIdle && sweep_q |-> ram_we)
  `KS_ASSERT(ones_in_bits_a, state_q == BinsAddWrite |-> ones_fit)
  `KS_ASSERT_KNOWN(state_known_a, state_q)
  `KS_ASSERT_KNOWN(add_ready_known_a, add_ready_o)
  `KS_ASSERT_KNOWN(start_known_a, upd_start_o)
  `KS_ASSERT_KNOWN(rsp_valid_known_a, reg_rsp_valid_o)
  `KS_ASSERT(add_data_known_a, take_add |-> !$isunknown({add_key_i, add_counts_i}))
  `KS_ASSERT(upd_line_known_a, upd_start_o |-> !$isunknown(upd_line_o))
  `KS_COVER(read_beats_add_c, data_read && add_valid_i && bins_free)
  `KS_COVER(clear_in_add_c, clear_i && state_q != BinsIdle)
  `KS_COVER(read_in_update_c, read_wait_q && state_q == BinsUpdate)

endmodule
