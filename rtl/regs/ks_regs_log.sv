// Error log

`include "ks_assert.svh"

module ks_regs_log
  import ks_pkg::*;
#(
    parameter int unsigned NUM_SOURCES = NumErrSources + 1,
    localparam int unsigned LogCountW = 6,
    localparam int unsigned LostW = 16
) (
    input logic clk_i,
    input logic rst_ni,

    // Entries of one cycle, kept in source order
    input logic [NUM_SOURCES-1:0] err_valid_i,
    input err_t [NUM_SOURCES-1:0] err_i,

    input  logic                 pop_i,
    input  logic                 lost_clear_i,
    output err_t                 head_o,
    output logic [LogCountW-1:0] count_o,
    output logic [    LostW-1:0] lost_o,
    output logic                 added_o,
    output logic                 overflow_o
);

  localparam int unsigned LogDepth = 32;
  localparam int unsigned LogPtrW = $clog2(LogDepth);
  localparam int unsigned SourceCountW = $clog2(NUM_SOURCES + 1);

  logic [NUM_SOURCES-1:0] src_valid_q;
  err_t [NUM_SOURCES-1:0] src_q;
  logic [SourceCountW-1:0] src_rank[NUM_SOURCES];
  logic [LogCountW-1:0] log_space;
  logic [NUM_SOURCES-1:0] src_keep;
  logic [SourceCountW-1:0] keep_count;
  logic [SourceCountW-1:0] lost_now;
  err_t log_mem_q[LogDepth];
  logic [LogPtrW-1:0] log_wr_ptr_q;
  logic [LogPtrW-1:0] log_rd_ptr_q;
  logic [LogCountW-1:0] log_count_q;
  logic [LostW-1:0] lost_count_d, lost_count_q;
  logic [LostW:0] lost_sum;
  err_t log_head;

  // Register the error sources
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      src_valid_q <= '0;
    end else begin
      src_valid_q <= err_valid_i;
    end
  end

  always_ff @(posedge clk_i) begin
    src_q <= err_i;
  end

  // Rank the entries of one cycle in source order
  always_comb begin
    for (int unsigned k = 0; k < NUM_SOURCES; k++) begin
      src_rank[k] = '0;
      for (int unsigned j = 0; j < k; j++) begin
        src_rank[k] = src_rank[k] + SourceCountW'(src_valid_q[j]);
      end
    end
  end

  // Keep as many as fit, counting the slot freed by a pop in the same cycle
  assign log_space = LogCountW'(LogDepth) - log_count_q + LogCountW'(pop_i);

  always_comb begin
    keep_count = '0;
    lost_now   = '0;
    for (int unsigned k = 0; k < NUM_SOURCES; k++) begin
      src_keep[k] = src_valid_q[k] && LogCountW'(src_rank[k]) < log_space;
      keep_count = keep_count + SourceCountW'(src_keep[k]);
      lost_now = lost_now + SourceCountW'(src_valid_q[k] && !src_keep[k]);
    end
  end

  // Write each kept entry at its rank past the write pointer
  logic [LogDepth-1:0] log_we;
  err_t log_wdata[LogDepth];

  always_comb begin
    for (int unsigned e = 0; e < LogDepth; e++) begin
      log_we[e] = 1'b0;
      log_wdata[e] = src_q[0];
      for (int unsigned k = 0; k < NUM_SOURCES; k++) begin
        if (src_keep[k] && LogPtrW'(src_rank[k]) == LogPtrW'(e) - log_wr_ptr_q) begin
          log_we[e] = 1'b1;
          log_wdata[e] = src_q[k];
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    for (int unsigned e = 0; e < LogDepth; e++) begin
      if (log_we[e]) begin
        log_mem_q[e] <= log_wdata[e];
      end
    end
  end

  assign log_head = log_mem_q[log_rd_ptr_q];

  // Count lost entries, saturating
  assign lost_sum = (LostW + 1)'(lost_clear_i ? '0 : lost_count_q) + (LostW + 1)'(lost_now);
  assign lost_count_d = lost_sum[LostW] ? '1 : lost_sum[LostW-1:0];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      log_wr_ptr_q <= '0;
      log_rd_ptr_q <= '0;
      log_count_q  <= '0;
      lost_count_q <= '0;
    end else begin
      log_wr_ptr_q <= log_wr_ptr_q + LogPtrW'(keep_count);
      log_rd_ptr_q <= log_rd_ptr_q + LogPtrW'(pop_i);
      log_count_q  <= log_count_q - LogCountW'(pop_i) + LogCountW'(keep_count);
      lost_count_q <= lost_count_d;
    end
  end

  assign head_o = log_head;
  assign count_o = log_count_q;
  assign lost_o = lost_count_q;
  assign added_o = keep_count != '0;
  assign overflow_o = lost_now != '0;

  // Check the log
  `KS_ASSERT_INIT(g_count_check, LogCountW == LogPtrW + 1)
  `KS_ASSERT(log_count_bound_a, 32'(log_count_q) <= LogDepth)
  `KS_ASSERT(log_pop_not_empty_a, pop_i |-> log_count_q != '0)
  `KS_ASSERT(
      log_fill_matches_a,
      log_count_q == LogCountW'(LogDepth) || LogPtrW'(log_count_q) == log_wr_ptr_q - log_rd_ptr_q)
  `KS_ASSERT(log_lost_only_when_full_a,
             lost_now != '0 |-> 32'(log_count_q) + 32'(keep_count) - 32'(pop_i) == LogDepth)
  `KS_ASSERT_KNOWN(err_valid_known_a, err_valid_i)

endmodule
