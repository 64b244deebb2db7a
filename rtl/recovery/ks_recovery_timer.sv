// Read timeout sweep

`include "ks_assert.svh"

module ks_recovery_timer
  import ks_pkg::*;
#(
    parameter int unsigned NUM_CTX = 264
) (
    input logic clk_i,
    input logic rst_ni,

    input logic [23:0] read_timeout_i,

    // Arm at read issue, disarm when the read ends or times out
    input logic wr_valid_i,
    input ctx_t wr_ctx_i,
    input logic wr_arm_i,
    input seq_t wr_seq_i,

    output logic      expired_valid_o,
    input  logic      expired_ready_i,
    output read_tag_t expired_tag_o
);

  localparam int unsigned PrescaleW = 10;
  localparam int unsigned TimeoutW = 24;
  localparam int unsigned TickW = TimeoutW + 1;
  localparam int unsigned CtxAddrW = $clog2(NUM_CTX);
  localparam logic [CtxAddrW-1:0] LastCtx = CtxAddrW'(NUM_CTX - 1);

  typedef struct packed {
    logic armed;
    seq_t seq;
    logic [TickW-1:0] stamp;
  } timer_entry_t;

  logic [PrescaleW-1:0] prescale_q;
  logic [TickW-1:0] tick_q;
  logic init_q;
  logic [CtxAddrW-1:0] init_ctx_q;
  logic ram_we;
  logic [CtxAddrW-1:0] ram_waddr;
  timer_entry_t ram_wdata;
  timer_entry_t ram_rdata;
  logic [CtxAddrW-1:0] sweep_ctx_q;
  logic look_valid_q;
  logic [CtxAddrW-1:0] look_ctx_q;
  logic check_valid_q;
  logic [TickW-1:0] check_elapsed_q;
  read_tag_t check_tag_q;
  logic expired;
  logic expired_valid_q;
  read_tag_t expired_tag_q;

  // Count ticks of 1,024 cycles
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      prescale_q <= '0;
      tick_q <= '0;
    end else begin
      prescale_q <= prescale_q + 1'b1;
      if (&prescale_q) begin
        tick_q <= tick_q + 1'b1;
      end
    end
  end

  // Disarm every context after reset
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      init_q <= 1'b1;
      init_ctx_q <= '0;
    end else if (init_q) begin
      init_q <= init_ctx_q != LastCtx;
      init_ctx_q <= init_ctx_q + 1'b1;
    end
  end

  assign ram_we = init_q || wr_valid_i;
  assign ram_waddr = init_q ? init_ctx_q : CtxAddrW'(wr_ctx_i);
  assign ram_wdata = '{armed: !init_q && wr_arm_i, seq: wr_seq_i, stamp: tick_q};

  ks_ram_1r1w #(
      .WIDTH($bits(timer_entry_t)),
      .DEPTH(NUM_CTX)
  ) u_ram (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .we_i   (ram_we),
      .waddr_i(ram_waddr),
      .wdata_i(ram_wdata),
      .re_i   (!init_q),
      .raddr_i(sweep_ctx_q),
      .rdata_o(ram_rdata)
  );

  // Visit one context per cycle, so a timeout can fire up to NUM_CTX cycles
  // late. A read times out after more than READ_TIMEOUT whole ticks, which is
  // at least READ_TIMEOUT x 1,024 cycles after it was issued.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sweep_ctx_q   <= '0;
      look_valid_q  <= 1'b0;
      check_valid_q <= 1'b0;
    end else begin
      if (!init_q) begin
        sweep_ctx_q <= sweep_ctx_q == LastCtx ? '0 : sweep_ctx_q + 1'b1;
      end
      look_valid_q  <= !init_q;
      check_valid_q <= look_valid_q && ram_rdata.armed;
    end
  end

  always_ff @(posedge clk_i) begin
    look_ctx_q <= sweep_ctx_q;
    check_elapsed_q <= tick_q - ram_rdata.stamp;
    check_tag_q <= '{ctx: ctx_t'(look_ctx_q), seq: ram_rdata.seq};
  end

  // Drop an expiry while the previous one waits; the next sweep finds it again
  assign expired = check_valid_q && read_timeout_i != '0 &&
      check_elapsed_q > TickW'(read_timeout_i);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      expired_valid_q <= 1'b0;
    end else if (!expired_valid_q) begin
      expired_valid_q <= expired;
    end else if (expired_ready_i) begin
      expired_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (!expired_valid_q) begin
      expired_tag_q <= check_tag_q;
    end
  end

  assign expired_valid_o = expired_valid_q;
  assign expired_tag_o   = expired_tag_q;

  `KS_ASSERT_INIT(g_ctx_check, NUM_CTX >= 2 && NUM_CTX <= MaxCtx)

  `KS_ASSERT(wr_ctx_range_a, wr_valid_i |-> 32'(wr_ctx_i) < NUM_CTX)
  `KS_ASSERT(no_write_in_init_a, init_q |-> !wr_valid_i)
  `KS_ASSERT(expired_stable_a, expired_valid_o && !expired_ready_i |=> expired_valid_o && $stable
                               (expired_tag_o))
  `KS_ASSERT_KNOWN(expired_valid_known_a, expired_valid_o)

  `KS_COVER(expired_dropped_c, expired && expired_valid_q)

endmodule
