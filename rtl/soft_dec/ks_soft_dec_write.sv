// Soft decoder phase two

`include "ks_assert.svh"

module ks_soft_dec_write
  import ks_pkg::*;
  import ks_soft_dec_pkg::*;
#(
    parameter int unsigned LANES = 128,
    parameter int unsigned MAX_Z = 256,
    localparam int unsigned MaxSplit = max_split(MAX_Z, LANES),
    localparam int unsigned WordW = MaxSplit > 1 ? $clog2(MaxSplit) : 1,
    localparam int unsigned AppDepth = MaxCols << WordW,
    localparam int unsigned AppAddrW = $clog2(AppDepth),
    localparam int unsigned EntryW = $bits(update_t) + LANES * (AppW + 1)
) (
    input logic clk_i,
    input logic rst_ni,

    // Frame settings
    input logic                       start_i,
    input logic                       discard_i,
    input logic [          NormW-1:0] norm_i,
    input logic [$clog2(LANES+1)-1:0] width_i,
    input logic [          LANES-1:0] lane_mask_i,

    // Edge FIFO head
    input  logic              fifo_valid_i,
    output logic              fifo_pop_o,
    input  logic [EntryW-1:0] fifo_data_i,

    // Sub-layer results from phase one
    input  logic                    done_valid_i,
    output logic                    done_ready_o,
    input  layer_t                  done_layer_i,
    input  row_minima_t [LANES-1:0] done_minima_i,

    // Normalized minima into the check storage
    output logic                         check_we_o,
    output logic   [BlockRowW+WordW-1:0] check_waddr_o,
    output check_t [          LANES-1:0] check_wdata_o,

    // APP write port, which also clears the pending word
    output logic                          app_we_o,
    output logic [AppAddrW-1:0]           app_waddr_o,
    output logic [   LANES-1:0][AppW-1:0] app_wdata_o,

    // Edge signs
    output logic                       sign_we_o,
    output logic [CircAddrW+WordW-1:0] sign_waddr_o,
    output logic [          LANES-1:0] sign_wdata_o,

    // Hard-read bits and the change of the corrected count
    output logic                       hard_re_o,
    output logic [       AppAddrW-1:0] hard_raddr_o,
    input  logic [          LANES-1:0] hard_rdata_i,
    output logic                       delta_valid_o,
    output logic [$clog2(LANES+1)-1:0] delta_away_o,
    output logic [$clog2(LANES+1)-1:0] delta_back_o,

    // Iteration outcome
    output logic             verdict_valid_o,
    output logic             verdict_clean_o,
    output logic [IterW-1:0] verdict_iter_o,

    output logic busy_o,
    output logic settled_o
);

  localparam int unsigned Grain = rot_grain(MAX_Z, LANES);
  localparam int unsigned LaneShiftW = $clog2(LANES);
  localparam int unsigned CountW = $clog2(LANES + 1);

  update_t head_update;
  logic [LANES-1:0] head_hard;
  logic [LANES-1:0][AppW-1:0] head_value;

  assign {head_update, head_hard, head_value} = fifo_data_i;

  // Active sub-layer

  logic active_q;
  layer_t active_layer_q;
  check_t [LANES-1:0] active_check_q;
  logic [IterW-1:0] verdict_iter_q;
  logic verdict_clean_q;
  logic pop;
  logic pop_last;
  logic gate;

  assign pop = fifo_valid_i && (discard_i || active_q);
  assign pop_last = pop && head_update.last;

  // The first sub-layer of an iteration waits for the verdict of the one
  // before, because a clean iteration must not be written over.
  assign gate = !done_layer_i.layer_first || done_layer_i.iter_first ||
      (verdict_iter_q == done_layer_i.iter - 1'b1 && !verdict_clean_q);
  assign done_ready_o = done_valid_i && (discard_i || ((!active_q || pop_last) && gate));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      active_q <= 1'b0;
    end else begin
      if (discard_i) begin
        active_q <= 1'b0;
      end else if (done_ready_o) begin
        active_q <= 1'b1;
      end else if (pop_last) begin
        active_q <= 1'b0;
      end
    end
  end

  // Normalize the minima as the sub-layer becomes active, and store them for
  // the next iteration in the cycle after
  logic check_we_q;
  logic [BlockRowW+WordW-1:0] check_waddr_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      check_we_q <= 1'b0;
    end else begin
      check_we_q <= done_ready_o && !discard_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (done_ready_o && !discard_i) begin
      active_layer_q <= done_layer_i;
      check_waddr_q  <= {done_layer_i.row, done_layer_i.sub[WordW-1:0]};
      for (int j = 0; j < LANES; j++) begin
        active_check_q[j] <= '{
            sign: done_minima_i[j].sign,
            index: done_minima_i[j].index,
            min2: normalize(done_minima_i[j].min2, norm_i),
            min1: normalize(done_minima_i[j].min1, norm_i)
        };
      end
    end
  end

  assign check_we_o = check_we_q;
  assign check_waddr_o = check_waddr_q;
  assign check_wdata_o = active_check_q;

  assign fifo_pop_o = pop;

  // Stage 1: R_new from the row minima and A = Q + R_new, with the lanes whose
  // hard decision flips

  logic [3:1] valid_q;
  update_t [3:1] update_q;
  layer_t [2:1] layer_q;
  logic [LANES-1:0][AppW-1:0] app1_q;
  logic [LANES-1:0] sign1_q;
  logic [LANES-1:0] changed1_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= '0;
    end else begin
      valid_q <= {valid_q[2:1], pop && !discard_i};
    end
  end

  always_ff @(posedge clk_i) begin
    update_q[1] <= head_update;
    layer_q[1]  <= active_layer_q;
    for (int s = 2; s <= 3; s++) begin
      update_q[s] <= update_q[s-1];
    end
    layer_q[2] <= layer_q[1];
    for (int j = 0; j < LANES; j++) begin
      logic [MagW-1:0] magnitude;
      logic negative;
      logic [AppW-1:0] result;
      magnitude = head_update.index == active_check_q[j].index ?
          active_check_q[j].min2 : active_check_q[j].min1;
      negative = active_check_q[j].sign ^ head_value[j][AppW-1];
      result = negative ? head_value[j] - AppW'(magnitude) : head_value[j] + AppW'(magnitude);
      app1_q[j] <= result;
      sign1_q[j] <= head_value[j][AppW-1];
      changed1_q[j] <= (result[AppW-1] ^ head_hard[j]) && lane_mask_i[j];
    end
  end

  // Store the sign of Q of every edge for the next iteration
  assign sign_we_o = valid_q[1];
  assign sign_waddr_o = {update_q[1].circ, update_q[1].sub[WordW-1:0]};
  assign sign_wdata_o = sign1_q;

  // Stages 2 and 3: rotate back so position p takes lane (p - rot) mod Q,
  // with the flipped lanes as a ninth plane

  localparam int unsigned Planes = AppW + 1;

  logic [LANES-1:0][AppW-1:0] unrotated;
  logic [LANES-1:0] flipped;

  for (genvar b = 0; b < Planes; b++) begin : g_rotate
    logic [LANES-1:0] plane_in;
    logic [LANES-1:0] plane_out;
    for (genvar j = 0; j < LANES; j++) begin : g_lane
      if (b < AppW) begin : g_app
        assign plane_in[j] = app1_q[j][b];
        assign unrotated[j][b] = plane_out[j];
      end else begin : g_flip
        assign plane_in[j] = changed1_q[j];
        assign flipped[j]  = plane_out[j];
      end
    end

    ks_cshift #(
        .LANES(LANES),
        .LEFT (1'b1),
        .PIPE (2),
        .GRAIN(Grain)
    ) u_shift (
        .clk_i  (clk_i),
        .rst_ni (rst_ni),
        .z_i    (valid_q[1] ? width_i : '0),
        .shift_i(valid_q[1] ? LaneShiftW'(update_q[1].rot) : '0),
        .data_i (plane_in),
        .data_o (plane_out)
    );
  end

  // Zero the APP port between writes, because the decoder ORs it with the
  // load port. The shifters give zero for an idle z.
  assign app_we_o = valid_q[3];
  assign app_waddr_o = valid_q[3] ? {update_q[3].col[ColAddrW-1:0], update_q[3].word[WordW-1:0]} :
      '0;
  assign app_wdata_o = unrotated;

  // Corrected bits: a flip to a value unlike the hard read adds one, a flip
  // back takes one away. The hard-read word is read one cycle ahead.

  logic [LANES-1:0] away;
  logic [LANES-1:0] back;
  logic [CountW-1:0] away_count;
  logic [CountW-1:0] back_count;
  logic [2:1] count_valid_q;

  assign hard_re_o = valid_q[2];
  assign hard_raddr_o = valid_q[2] ? {update_q[2].col[ColAddrW-1:0], update_q[2].word[WordW-1:0]} :
      '0;

  for (genvar j = 0; j < LANES; j++) begin : g_flip_count
    assign away[j] = flipped[j] && (unrotated[j][AppW-1] ^ hard_rdata_i[j]);
    assign back[j] = flipped[j] && !(unrotated[j][AppW-1] ^ hard_rdata_i[j]);
  end

  ks_popcount #(
      .WIDTH(LANES),
      .PIPE (2)
  ) u_away (
      .clk_i  (clk_i),
      .data_i (away),
      .count_o(away_count)
  );

  ks_popcount #(
      .WIDTH(LANES),
      .PIPE (2)
  ) u_back (
      .clk_i  (clk_i),
      .data_i (back),
      .count_o(back_count)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      count_valid_q <= '0;
    end else begin
      count_valid_q <= {count_valid_q[1], valid_q[3]};
    end
  end

  assign delta_valid_o = count_valid_q[2];
  assign delta_away_o  = away_count;
  assign delta_back_o  = back_count;

  // Iteration verdict: clean when no parity was odd and no decision flipped

  logic changed2_q;
  logic changed_acc_q;
  logic dirty_q;
  logic verdict_valid_q;
  logic sub_changed;
  logic dirty_next;

  assign sub_changed = changed_acc_q || changed2_q;
  assign dirty_next  = dirty_q || sub_changed || layer_q[2].odd;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      changed2_q <= 1'b0;
      changed_acc_q <= 1'b0;
      dirty_q <= 1'b0;
      verdict_valid_q <= 1'b0;
      verdict_clean_q <= 1'b0;
      verdict_iter_q <= '0;
    end else begin
      changed2_q <= valid_q[1] && |changed1_q;
      verdict_valid_q <= 1'b0;
      if (start_i) begin
        changed_acc_q <= 1'b0;
        dirty_q <= 1'b0;
        verdict_clean_q <= 1'b0;
        verdict_iter_q <= '0;
      end else if (valid_q[2]) begin
        if (!update_q[2].last) begin
          changed_acc_q <= sub_changed;
        end else begin
          changed_acc_q <= 1'b0;
          if (layer_q[2].layer_last) begin
            dirty_q <= 1'b0;
            verdict_valid_q <= 1'b1;
            verdict_clean_q <= !dirty_next;
            verdict_iter_q <= layer_q[2].iter;
          end else begin
            dirty_q <= dirty_next;
          end
        end
      end
    end
  end

  assign verdict_valid_o = verdict_valid_q;
  assign verdict_clean_o = verdict_clean_q;
  assign verdict_iter_o = verdict_iter_q;

  assign busy_o = active_q || |valid_q || verdict_valid_q || |count_valid_q || check_we_q;
  assign settled_o = !(|valid_q) && !(|count_valid_q);

  // Handshakes and ordering
  `KS_ASSERT(pop_in_layer_a, pop && !discard_i |-> active_q)
  `KS_ASSERT(start_idle_a, start_i |-> !busy_o)
  `KS_ASSERT(verdict_order_a, verdict_valid_q |-> verdict_iter_q != '0)
  `KS_ASSERT(clean_even_a, verdict_valid_q && verdict_clean_q |-> !$past(dirty_next))

  `KS_COVER(verdict_wait_c, done_valid_i && !discard_i && !active_q && !gate)
  `KS_COVER(discard_c, discard_i && fifo_valid_i)
  `KS_COVER(clean_verdict_c, verdict_valid_q && verdict_clean_q)

endmodule
