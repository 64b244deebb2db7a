// Soft decoder phase one

`include "ks_assert.svh"

module ks_soft_dec_read
  import ks_pkg::*;
  import ks_soft_dec_pkg::*;
#(
    parameter int unsigned LANES = 128,
    parameter int unsigned MAX_Z = 256,
    parameter int unsigned FIFO_DEPTH = 160,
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
    input logic                       flush_i,
    input logic [$clog2(LANES+1)-1:0] width_i,
    input logic [          LANES-1:0] lane_mask_i,

    // Edges from the sequencer
    input  logic  edge_valid_i,
    output logic  edge_ready_o,
    input  edge_t edge_i,

    // APP read port
    output logic                          app_re_o,
    output logic [AppAddrW-1:0]           app_raddr_o,
    input  logic [   LANES-1:0][AppW-1:0] app_rdata_i,

    // Decision copy, read for the second sub-layer of a syndrome pair
    output logic                hard_re_o,
    output logic [AppAddrW-1:0] hard_raddr_o,
    input  logic [   LANES-1:0] hard_rdata_i,

    // Edge FIFO to phase two
    output logic              fifo_push_o,
    output logic [EntryW-1:0] fifo_data_o,
    input  logic              fifo_pop_i,

    // Sub-layer results to phase two
    output logic                    done_valid_o,
    input  logic                    done_ready_i,
    output layer_t                  done_layer_o,
    output row_minima_t [LANES-1:0] done_minima_o,

    // Normalized minima of a sub-layer taken by phase two
    input logic                         check_we_i,
    input logic   [BlockRowW+WordW-1:0] check_waddr_i,
    input check_t [          LANES-1:0] check_wdata_i,

    // Phase two write-back: pending word cleared, edge signs stored
    input logic                                 clear_i,
    input logic [       AppAddrW-1:0]           clear_addr_i,
    input logic [          LANES-1:0][AppW-1:0] clear_data_i,
    input logic                                 sign_we_i,
    input logic [CircAddrW+WordW-1:0]           sign_waddr_i,
    input logic [          LANES-1:0]           sign_wdata_i,

    // Syndrome pass result
    output logic             synd_done_o,
    output logic [SyndW-1:0] synd_weight_o,

    output logic busy_o
);

  localparam int unsigned CheckDepth = MaxRows << WordW;
  localparam int unsigned CheckAddrW = $clog2(CheckDepth);
  localparam int unsigned SignDepth = MaxEntries << WordW;
  localparam int unsigned SignAddrW = $clog2(SignDepth);
  localparam int unsigned Grain = rot_grain(MAX_Z, LANES);
  localparam int unsigned LaneShiftW = $clog2(LANES);
  localparam int unsigned CreditW = $clog2(FIFO_DEPTH + 1);
  localparam int unsigned CountW = $clog2(2 * LANES + 1);
  localparam logic [AbsW-1:0] AbsMax = '1;

  // Issue

  logic [AppDepth-1:0] pending_q;
  logic [CreditW-1:0] credits_q;
  logic [1:0] held_q;
  logic [AppAddrW-1:0] head_addr;
  logic head_decode;
  logic [AppAddrW-1:0] head_addr2;
  logic bypass;
  logic hazard;
  logic issue;
  logic issue_decode;
  logic issue_last;
  logic done_take;

  assign head_addr = {edge_i.col[ColAddrW-1:0], edge_i.word[WordW-1:0]};
  assign head_decode = !edge_i.syndrome;

  // A word whose write-back happens this cycle may be read at once: the RAM
  // returns the old word, and stage 1 takes the written one instead
  assign bypass = clear_i && clear_addr_i == head_addr;
  assign head_addr2 = {edge_i.col[ColAddrW-1:0], edge_i.word2[WordW-1:0]};
  assign hazard = (pending_q[head_addr] && !bypass) || (edge_i.pair && pending_q[head_addr2]);

  // Hold an edge while its word waits for a write-back, while the FIFO has no
  // room, or, for a last edge, while an earlier sub-layer still waits for
  // phase two, so that the result register is free when it arrives.
  assign issue = edge_valid_i && !flush_i && !hazard &&
      (!head_decode || (credits_q != '0 && (!edge_i.last || held_q == '0)));
  assign issue_decode = issue && head_decode;
  assign issue_last = issue_decode && edge_i.last;
  assign edge_ready_o = flush_i || issue;
  assign done_take = done_valid_o && done_ready_i;

  // Read the APP whenever an edge waits, and use the data of an issued one
  assign app_re_o = edge_valid_i;
  assign app_raddr_o = head_addr;
  assign hard_re_o = edge_valid_i && edge_i.pair;
  assign hard_raddr_o = head_addr2;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pending_q <= '0;
      credits_q <= CreditW'(FIFO_DEPTH);
      held_q <= '0;
    end else begin
      if (start_i) begin
        pending_q <= '0;
      end else begin
        if (clear_i) begin
          pending_q[clear_addr_i] <= 1'b0;
        end
        if (issue_decode) begin
          pending_q[head_addr] <= 1'b1;
        end
      end
      credits_q <= credits_q - CreditW'(issue_decode) + CreditW'(fifo_pop_i);
      held_q <= held_q + 2'(issue_last) - 2'(done_take);
    end
  end

  // Pipeline valid bits and edge descriptors

  localparam int unsigned Stages = 4;

  logic  [Stages:1] valid_q;
  edge_t [Stages:1] stage_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= '0;
    end else begin
      valid_q <= {valid_q[Stages-1:1], issue};
    end
  end

  always_ff @(posedge clk_i) begin
    stage_q[1] <= edge_i;
    for (int s = 2; s <= Stages; s++) begin
      stage_q[s] <= stage_q[s-1];
    end
  end

  // Stage 0: edge signs and, for a first edge, the check storage are read
  // with the APP word. Like the APP read they run whenever an edge waits.

  logic sign_re;
  logic [SignAddrW-1:0] sign_raddr;
  logic [LANES-1:0] sign_rdata;
  logic check_re;
  logic [CheckAddrW-1:0] check_raddr;
  check_t [LANES-1:0] check_rdata;

  assign sign_re = edge_valid_i && !edge_i.syndrome && !edge_i.iter_first;
  assign sign_raddr = SignAddrW'({edge_i.circ, edge_i.sub[WordW-1:0]});
  assign check_re = sign_re && edge_i.first;
  assign check_raddr = CheckAddrW'({edge_i.row, edge_i.sub[WordW-1:0]});

  ks_ram_1r1w #(
      .WIDTH(LANES),
      .DEPTH(SignDepth)
  ) u_signs (
      .clk_i  (clk_i),
      .rst_ni(rst_ni),
      .we_i   (sign_we_i),
      .waddr_i(SignAddrW'(sign_waddr_i)),
      .wdata_i(sign_wdata_i),
      .re_i   (sign_re),
      .raddr_i(sign_raddr),
      .rdata_o(sign_rdata)
  );

  ks_ram_1r1w #(
      .WIDTH(LANES * CheckW),
      .DEPTH(CheckDepth)
  ) u_checks (
      .clk_i  (clk_i),
      .rst_ni(rst_ni),
      .we_i   (check_we_i),
      .waddr_i(CheckAddrW'(check_waddr_i)),
      .wdata_i(check_wdata_i),
      .re_i   (check_re),
      .raddr_i(check_raddr),
      .rdata_o(check_rdata)
  );

  // Stage 1: use the written word after a bypass

  logic bypass_q;
  logic [LANES-1:0][AppW-1:0] written_q;
  logic [LANES-1:0][AppW-1:0] word;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      bypass_q <= 1'b0;
    end else begin
      bypass_q <= issue && bypass;
    end
  end

  always_ff @(posedge clk_i) begin
    if (issue && bypass) begin
      written_q <= clear_data_i;
    end
  end

  assign word = bypass_q ? written_q : app_rdata_i;

  // Stages 1 and 2: rotate the word so lane j holds position (j + rot) mod Q

  logic [LANES-1:0][AppW-1:0] rotated;

  for (genvar b = 0; b < AppW; b++) begin : g_rotate
    logic [LANES-1:0] plane_in;
    logic [LANES-1:0] plane_out;
    for (genvar j = 0; j < LANES; j++) begin : g_lane
      assign plane_in[j]   = word[j][b];
      assign rotated[j][b] = plane_out[j];
    end

    ks_cshift #(
        .LANES(LANES),
        .LEFT (1'b0),
        .PIPE (2),
        .GRAIN(Grain)
    ) u_shift (
        .clk_i  (clk_i),
        .rst_ni (rst_ni),
        .z_i    (width_i),
        .shift_i(valid_q[1] ? LaneShiftW'(stage_q[1].rot) : '0),
        .data_i (plane_in),
        .data_o (plane_out)
    );
  end

  logic [LANES-1:0] rotated2;

  ks_cshift #(
      .LANES(LANES),
      .LEFT (1'b0),
      .PIPE (2),
      .GRAIN(Grain)
  ) u_shift2 (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .z_i    (width_i),
      .shift_i(valid_q[1] && stage_q[1].pair ? LaneShiftW'(stage_q[1].rot2) : '0),
      .data_i (hard_rdata_i),
      .data_o (rotated2)
  );

  // Stage 1: register the check storage and edge signs off the RAMs

  check_t [LANES-1:0] check1_q;
  logic   [LANES-1:0] sign1_q;

  always_ff @(posedge clk_i) begin
    check1_q <= check_rdata;
    sign1_q  <= sign_rdata;
  end

  // Stage 2: rebuild the old message of every lane while the word rotates

  check_t [LANES-1:0] hold_q;
  check_t [LANES-1:0] check_now;
  logic [LANES-1:0][MsgW-1:0] old3_q;

  assign check_now = stage_q[2].first ? check1_q : hold_q;

  always_ff @(posedge clk_i) begin
    if (valid_q[2] && stage_q[2].first) begin
      hold_q <= check1_q;
    end
    for (int j = 0; j < LANES; j++) begin
      logic [MagW-1:0] magnitude;
      logic negative;
      magnitude = stage_q[2].index == check_now[j].index ? check_now[j].min2 : check_now[j].min1;
      negative  = check_now[j].sign ^ sign1_q[j];
      if (stage_q[2].iter_first || stage_q[2].syndrome) begin
        old3_q[j] <= '0;
      end else begin
        old3_q[j] <= negative ? -MsgW'(magnitude) : MsgW'(magnitude);
      end
    end
  end

  // Stage 3: Q = A - R_old, its magnitude clipped to 63 and the hard decision

  logic [LANES-1:0][AppW:0] diff;
  logic [LANES-1:0][AppW:0] abs_diff;
  logic [LANES-1:0][AppW-1:0] q_value_q;
  logic [LANES-1:0][AbsW-1:0] q_abs_q;
  logic [LANES-1:0] hard_q;
  logic [LANES-1:0] hard2_q;

  always_comb begin
    for (int j = 0; j < LANES; j++) begin
      logic [AppW:0] neg_diff;
      diff[j] = (AppW + 1)'(signed'(rotated[j])) - (AppW + 1)'(signed'(old3_q[j]));
      neg_diff = (AppW + 1)'(signed'(old3_q[j])) - (AppW + 1)'(signed'(rotated[j]));
      abs_diff[j] = diff[j][AppW] ? neg_diff : diff[j];
    end
  end

  always_ff @(posedge clk_i) begin
    for (int j = 0; j < LANES; j++) begin
      q_abs_q[j] <= abs_diff[j] > (AppW + 1)'(AbsMax) ? AbsMax : AbsW'(abs_diff[j]);
      q_value_q[j] <= AppW'(diff[j]);
      hard_q[j] <= rotated[j][AppW-1];
    end
    hard2_q <= stage_q[3].pair ? rotated2 : '0;
  end

  // Stage 4: push the edge to phase two and fold it into the row minima

  typedef struct packed {
    logic sign;
    logic parity;
    logic [EdgeIdxW-1:0] index;
    logic [AbsW-1:0] min2;
    logic [AbsW-1:0] min1;
  } minima_t;

  update_t push_update;

  always_comb begin
    push_update = '{
        col: stage_q[4].col,
        word: stage_q[4].word,
        rot: stage_q[4].rot,
        circ: stage_q[4].circ,
        sub: stage_q[4].sub,
        index: stage_q[4].index,
        last: stage_q[4].last
    };
  end

  assign fifo_push_o = valid_q[4] && !stage_q[4].syndrome;
  assign fifo_data_o = {push_update, hard_q, q_value_q};

  minima_t [LANES-1:0] acc_q;
  minima_t [LANES-1:0] acc_next;

  always_comb begin
    for (int j = 0; j < LANES; j++) begin
      minima_t base;
      logic below1;
      logic below2;
      if (stage_q[4].first) begin
        base = '{sign: 1'b0, parity: 1'b0, index: '0, min2: AbsMax, min1: AbsMax};
      end else begin
        base = acc_q[j];
      end
      below1 = q_abs_q[j] < base.min1;
      below2 = q_abs_q[j] < base.min2;
      acc_next[j].min1 = below1 ? q_abs_q[j] : base.min1;
      acc_next[j].min2 = below1 ? base.min1 : below2 ? q_abs_q[j] : base.min2;
      acc_next[j].index = below1 ? stage_q[4].index : base.index;
      acc_next[j].sign = base.sign ^ q_value_q[j][AppW-1];
      acc_next[j].parity = base.parity ^ hard_q[j];
    end
  end

  // Finish the sub-layer: phase two normalizes the minima as it takes them

  logic last_decode;
  logic last_syndrome;
  logic [LANES-1:0] parity_masked;
  logic done_valid_q;
  layer_t done_layer_q;
  row_minima_t [LANES-1:0] done_minima_q;
  logic synd_fin_valid_q;
  logic synd_fin_last_q;
  logic [2*LANES-1:0] synd_parity_q;

  assign last_decode   = valid_q[4] && stage_q[4].last && !stage_q[4].syndrome;
  assign last_syndrome = valid_q[4] && stage_q[4].last && stage_q[4].syndrome;

  logic [LANES-1:0] parity2_q;
  logic [LANES-1:0] parity2_next;

  assign parity2_next = (stage_q[4].first ? '0 : parity2_q) ^ hard2_q;

  always_comb begin
    for (int j = 0; j < LANES; j++) begin
      parity_masked[j] = acc_next[j].parity && lane_mask_i[j];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      done_valid_q <= 1'b0;
      synd_fin_valid_q <= 1'b0;
      synd_fin_last_q <= 1'b0;
    end else begin
      synd_fin_valid_q <= last_syndrome;
      synd_fin_last_q  <= stage_q[4].layer_last;
      if (last_decode) begin
        done_valid_q <= 1'b1;
      end else if (done_ready_i) begin
        done_valid_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (valid_q[4]) begin
      acc_q <= acc_next;
      parity2_q <= parity2_next;
    end
    if (last_decode) begin
      done_layer_q <= '{
          row: stage_q[4].row,
          sub: stage_q[4].sub,
          odd: |parity_masked,
          iter_first: stage_q[4].iter_first,
          layer_first: stage_q[4].layer_first,
          layer_last: stage_q[4].layer_last,
          iter: stage_q[4].iter
      };
      for (int j = 0; j < LANES; j++) begin
        done_minima_q[j] <= '{
            sign: acc_next[j].sign,
            index: acc_next[j].index,
            min2: acc_next[j].min2,
            min1: acc_next[j].min1
        };
      end
    end
    if (last_syndrome) begin
      synd_parity_q <= {parity2_next & lane_mask_i, parity_masked};
    end
  end

  assign done_valid_o  = done_valid_q;
  assign done_layer_o  = done_layer_q;
  assign done_minima_o = done_minima_q;

  // Syndrome pass: count the odd check rows of every sub-layer

  logic synd_count_valid_q;
  logic synd_count_last_q;
  logic synd_sum_valid_q;
  logic synd_sum_last_q;
  logic [CountW-1:0] synd_count;
  logic [SyndW-1:0] synd_weight_q;
  logic synd_done_q;

  ks_popcount #(
      .WIDTH(2 * LANES),
      .PIPE (2)
  ) u_synd_count (
      .clk_i  (clk_i),
      .data_i (synd_parity_q),
      .count_o(synd_count)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      synd_count_valid_q <= 1'b0;
      synd_count_last_q <= 1'b0;
      synd_sum_valid_q <= 1'b0;
      synd_sum_last_q <= 1'b0;
      synd_weight_q <= '0;
      synd_done_q <= 1'b0;
    end else begin
      synd_count_valid_q <= synd_fin_valid_q;
      synd_count_last_q <= synd_fin_last_q;
      synd_sum_valid_q <= synd_count_valid_q;
      synd_sum_last_q <= synd_count_last_q;
      synd_done_q <= synd_sum_valid_q && synd_sum_last_q;
      if (start_i) begin
        synd_weight_q <= '0;
      end else if (synd_sum_valid_q) begin
        synd_weight_q <= synd_weight_q + SyndW'(synd_count);
      end
    end
  end

  assign synd_done_o = synd_done_q;
  assign synd_weight_o = synd_weight_q;

  assign busy_o = |valid_q || done_valid_q || synd_fin_valid_q ||
      synd_count_valid_q || synd_sum_valid_q;

  // Scoreboard, FIFO credits and result register
  `KS_ASSERT(issue_not_pending_a, issue |-> !pending_q[head_addr] || bypass)
  `KS_ASSERT(clear_pending_a, clear_i |-> pending_q[clear_addr_i])
  `KS_PROVE(credit_bound_a, 32'(credits_q) <= FIFO_DEPTH)
  `KS_ASSERT(credit_underflow_a, issue_decode |-> credits_q != '0)
  `KS_ASSERT(held_bound_a, held_q <= 2'd1)
  `KS_ASSERT(done_free_a, last_decode |-> !done_valid_q || done_ready_i)
  `KS_ASSERT(done_stable_a, done_valid_o && !done_ready_i |=> done_valid_o && $stable(done_layer_o))
  `KS_ASSERT(edge_col_a, issue |-> 32'(edge_i.col) < MaxCols)
  `KS_ASSERT(start_idle_a, start_i |-> !busy_o && credits_q == CreditW'(FIFO_DEPTH))
  `KS_ASSERT(synd_weight_bound_a, 32'(synd_weight_q) <= MaxRows * MaxZ)
  `KS_ASSERT_INIT(g_split_check, MaxSplit <= 4)
  `KS_ASSERT_INIT(g_q_bound_check, QBound < (1 << (AppW - 1)))

  // Q stays within its bound in every lane of the frame
  logic [LANES-1:0] q_within;

  for (genvar j = 0; j < LANES; j++) begin : g_q_within
    assign q_within[j] = !lane_mask_i[j] || 32'(abs_diff[j]) <= QBound;
  end

  `KS_ASSERT(q_bound_a, valid_q[3] |-> &q_within)

  // Stall cases
  `KS_COVER(hazard_stall_c, edge_valid_i && !flush_i && head_decode && hazard)
  `KS_COVER(bypass_c, issue_decode && bypass)
  `KS_COVER(pair_stall_c, edge_valid_i && edge_i.pair && pending_q[head_addr2])
  `KS_COVER(credit_stall_c, edge_valid_i && !flush_i && head_decode && !hazard && credits_q == '0)
  `KS_COVER(held_stall_c,
            edge_valid_i && !flush_i && head_decode && !hazard && edge_i.last && held_q != '0)

`ifndef KS_ASSERT_OFF
  // Count the write-backs due on each watched APP word. Simulation watches
  // every word and the proof one word of the solver's choice.
`ifdef FORMAL
  localparam int unsigned Watched = 1;
  logic [AppAddrW-1:0] watch_base;
  logic [AppAddrW-1:0] watch_pick;

  // Let the solver choose the word in every reset
  ks_formal_free #(.WIDTH(AppAddrW)) u_watch_pick (.value_o(watch_pick));

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      watch_base <= watch_pick;
    end
  end
`else
  localparam int unsigned Watched = AppDepth;
  logic [AppAddrW-1:0] watch_base;

  assign watch_base = '0;
`endif

  for (genvar k = 0; k < Watched; k++) begin : g_watch
    logic [AppAddrW-1:0] addr;
    logic [1:0] due_q;

    assign addr = watch_base + AppAddrW'(k);

    // Count a decode issue up and its write-back down. Phase two discards
    // the write-backs of a frame that stops early, so a frame start clears
    // the count as it clears the scoreboard.
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        due_q <= '0;
      end else if (start_i) begin
        due_q <= '0;
      end else begin
        due_q <= due_q + 2'(issue_decode && head_addr == addr) - 2'(clear_i && clear_addr_i == addr);
      end
    end

    // Check that no read of the word passes a write-back still due
    `KS_PROVE(app_read_after_write_a,
              !(issue && head_addr == addr) || due_q == '0 || due_q == 2'd1 && bypass)
    `KS_PROVE(hard_read_after_write_a, !(issue && edge_i.pair && head_addr2 == addr) || due_q == '0)
    `KS_PROVE(write_back_due_a, !clear_i || clear_addr_i != addr || due_q != '0)
    `KS_PROVE(due_bound_a, due_q <= 2'd1)
    `KS_PROVE(scoreboard_matches_a, 32'(addr) >= AppDepth || pending_q[addr] == (due_q != '0))
  end
`endif

endmodule
