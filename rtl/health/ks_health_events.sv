// Health event intake and arbiter

`include "ks_assert.svh"

module ks_health_events
  import ks_pkg::*;
  import ks_health_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input logic              enable_i,
    input logic              clear_i,
    input logic              sweep_busy_i,
    input logic [SplitW-1:0] wl_bits_i,

    input  logic          sense_valid_i,
    output logic          sense_ready_o,
    input  health_sense_t sense_i,

    input  logic           hdec_valid_i,
    output logic           hdec_ready_o,
    input  health_decode_t hdec_i,

    input  logic           mdec_valid_i,
    output logic           mdec_ready_o,
    input  health_decode_t mdec_i,

    input  logic          erase_valid_i,
    output logic          erase_ready_o,
    input  health_erase_t erase_i,

    // Decode event to the score pipeline, and its score OpLatency cycles later
    output logic           score_valid_o,
    output health_decode_t score_event_o,
    input  logic           score_valid_i,
    input  health_score_t  score_i,

    output logic       op_valid_o,
    output health_op_t op_o
);

  localparam int unsigned CountW = $clog2(EventDepth + 1);
  localparam logic [CountW-1:0] Full = CountW'(EventDepth);

  typedef struct packed {
    health_op_e kind;
    die_t die;
    logic [BlockW-1:0] block;
    logic [PageTypeW-1:0] page_type;
    logic [StrobeW-1:0] strobes;
  } stage_t;

  logic take_sense;
  logic take_hdec;
  logic take_mdec;
  logic take_erase;

  // Queue the events of each source
  logic sense_wait;
  logic hdec_wait;
  logic mdec_wait;
  logic erase_wait;
  health_sense_t sense_head;
  health_decode_t hdec_head;
  health_decode_t mdec_head;
  health_erase_t erase_head;
  logic [CountW-1:0] sense_count;
  logic [CountW-1:0] hdec_count;
  logic [CountW-1:0] mdec_count;
  logic [CountW-1:0] erase_count;

  ks_fifo #(
      .WIDTH($bits(health_sense_t)),
      .DEPTH(EventDepth)
  ) u_sense_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (sense_valid_i),
      .in_ready_o (sense_ready_o),
      .in_data_i  (sense_i),
      .out_valid_o(sense_wait),
      .out_ready_i(take_sense),
      .out_data_o (sense_head),
      .count_o    (sense_count)
  );

  ks_fifo #(
      .WIDTH($bits(health_decode_t)),
      .DEPTH(EventDepth)
  ) u_hdec_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (hdec_valid_i),
      .in_ready_o (hdec_ready_o),
      .in_data_i  (hdec_i),
      .out_valid_o(hdec_wait),
      .out_ready_i(take_hdec),
      .out_data_o (hdec_head),
      .count_o    (hdec_count)
  );

  ks_fifo #(
      .WIDTH($bits(health_decode_t)),
      .DEPTH(EventDepth)
  ) u_mdec_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (mdec_valid_i),
      .in_ready_o (mdec_ready_o),
      .in_data_i  (mdec_i),
      .out_valid_o(mdec_wait),
      .out_ready_i(take_mdec),
      .out_data_o (mdec_head),
      .count_o    (mdec_count)
  );

  ks_fifo #(
      .WIDTH($bits(health_erase_t)),
      .DEPTH(EventDepth)
  ) u_erase_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (erase_valid_i),
      .in_ready_o (erase_ready_o),
      .in_data_i  (erase_i),
      .out_valid_o(erase_wait),
      .out_ready_i(take_erase),
      .out_data_o (erase_head),
      .count_o    (erase_count)
  );

  // Pick one head: erase first, then sense and decode in turn
  logic decode_wait;
  logic take_decode;
  logic take;
  logic sense_turn_q;

  assign decode_wait = hdec_wait || mdec_wait;
  assign take_erase = erase_wait;
  assign take_sense = !erase_wait && sense_wait && (!decode_wait || sense_turn_q);
  assign take_decode = !erase_wait && decode_wait && (!sense_wait || !sense_turn_q);
  assign take_hdec = take_decode && hdec_wait;
  assign take_mdec = take_decode && !hdec_wait;
  assign take = erase_wait || sense_wait || decode_wait;

  // Reset to sense's turn, so sense goes first when both wait
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sense_turn_q <= 1'b1;
    end else if (take_sense) begin
      sense_turn_q <= 1'b0;
    end else if (take_decode) begin
      sense_turn_q <= 1'b1;
    end
  end

  // Drop what the table must not see
  logic sweeping;
  logic drop;
  logic pass;

  assign sweeping = clear_i || sweep_busy_i;
  assign drop = sweeping || (!take_erase && !enable_i);
  assign pass = take && !drop;

  // Copy W at an accepted clear
  logic [SplitW-1:0] wl_bits_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wl_bits_q <= WlBitsReset;
    end else if (clear_i && !sweep_busy_i) begin
      wl_bits_q <= wl_bits_i;
    end
  end

  // Form the op of the head taken. An erase names its block already.
  health_decode_t decode_head;
  logic [RowAddrW-1:0] take_row;
  stage_t take_stage;

  assign decode_head = hdec_wait ? hdec_head : mdec_head;
  assign take_row = take_sense ? sense_head.row : decode_head.row;

  always_comb begin
    take_stage = '{
        kind: OpDecode,
        die: decode_head.die,
        block: BlockW'(take_row >> wl_bits_q),
        page_type: decode_head.page_type,
        strobes: '0
    };
    if (take_erase) begin
      take_stage = '{
          kind: OpErase,
          die: erase_head.die,
          block: erase_head.block,
          page_type: '0,
          strobes: '0
      };
    end else if (take_sense) begin
      take_stage.kind = OpSense;
      take_stage.die = sense_head.die;
      take_stage.page_type = sense_head.page_type;
      take_stage.strobes = sense_head.strobes;
    end
  end

  // Hand decode events to the score pipeline
  assign score_valid_o = take_decode && !drop;
  assign score_event_o = decode_head;

  // Delay every op kind alike, so the table sees them in take order
  logic [OpLatency-1:0] stage_valid_q;
  stage_t stage_q[OpLatency];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stage_valid_q <= '0;
    end else begin
      stage_valid_q <= {stage_valid_q[OpLatency-2:0], pass};
    end
  end

  always_ff @(posedge clk_i) begin
    if (pass) begin
      stage_q[0] <= take_stage;
    end
    for (int unsigned s = 1; s < OpLatency; s++) begin
      if (stage_valid_q[s-1]) begin
        stage_q[s] <= stage_q[s-1];
      end
    end
  end

  // Join the score to its op
  stage_t out_stage;

  assign out_stage = stage_q[OpLatency-1];
  assign op_valid_o = stage_valid_q[OpLatency-1];
  assign op_o = '{
          kind: out_stage.kind,
          die: out_stage.die,
          block: out_stage.block,
          page_type: out_stage.page_type,
          strobes: out_stage.strobes,
          score: score_i
      };

  `KS_ASSERT_INIT(latency_check, OpLatency >= 2)
  `KS_ASSERT_INIT(depth_check, EventDepth >= 2)

  // Sources push only against the registered credit, so no push is lost
  `KS_ASSERT(sense_credit_a, sense_valid_i |-> sense_ready_o && sense_count < Full)
  `KS_ASSERT(hdec_credit_a, hdec_valid_i |-> hdec_ready_o && hdec_count < Full)
  `KS_ASSERT(mdec_credit_a, mdec_valid_i |-> mdec_ready_o && mdec_count < Full)
  `KS_ASSERT(erase_credit_a, erase_valid_i |-> erase_ready_o && erase_count < Full)

  // A ready falls only after a push
  `KS_ASSERT(sense_ready_fall_a, $fell(sense_ready_o) |-> $past(sense_valid_i))
  `KS_ASSERT(hdec_ready_fall_a, $fell(hdec_ready_o) |-> $past(hdec_valid_i))
  `KS_ASSERT(mdec_ready_fall_a, $fell(mdec_ready_o) |-> $past(mdec_valid_i))
  `KS_ASSERT(erase_ready_fall_a, $fell(erase_ready_o) |-> $past(erase_valid_i))

  // Arbiter: one head a cycle, never idle while one waits
  `KS_ASSERT(one_take_a, $onehot0({take_sense, take_hdec, take_mdec, take_erase}))
  `KS_ASSERT(take_waiting_a, take == (take_sense || take_hdec || take_mdec || take_erase))
  `KS_ASSERT(erase_first_a, erase_wait |-> take_erase)
  `KS_ASSERT(host_first_a, take_mdec |-> !hdec_wait)
  `KS_ASSERT(sense_alone_a, sense_wait && !decode_wait && !erase_wait |-> take_sense)
  `KS_ASSERT(decode_alone_a, decode_wait && !sense_wait && !erase_wait |-> take_decode)
  `KS_ASSERT(alternate_a, sense_wait && decode_wait && !erase_wait && $past(take_sense)
                          |-> take_decode)
  `KS_ASSERT(alternate_back_a, sense_wait && decode_wait && !erase_wait && $past(take_decode)
                               |-> take_sense)

  // Dropped events and the score
  `KS_ASSERT(drop_sweep_a, take && sweeping |-> !pass)
  `KS_ASSERT(drop_disabled_a, (take_sense || take_decode) && !enable_i |-> !pass)
  `KS_ASSERT(erase_disabled_a, take_erase && !sweeping |-> pass)
  `KS_ASSERT(score_with_decode_a, op_valid_o && op_o.kind == OpDecode |-> score_valid_i)
  `KS_ASSERT(score_alone_a, score_valid_i |-> op_valid_o && op_o.kind == OpDecode)

  // W changes only at an accepted clear
  `KS_ASSERT(split_load_a, clear_i && !sweep_busy_i |=> wl_bits_q == $past(wl_bits_i))
  `KS_ASSERT(split_hold_a, !(clear_i && !sweep_busy_i) |=> $stable(wl_bits_q))

  `KS_ASSERT_KNOWN(ready_known_a, {sense_ready_o, hdec_ready_o, mdec_ready_o, erase_ready_o})
  `KS_ASSERT_KNOWN(valid_known_a, {sense_valid_i, hdec_valid_i, mdec_valid_i, erase_valid_i})
  `KS_ASSERT_KNOWN(control_known_a, {enable_i, clear_i, sweep_busy_i})
  `KS_ASSERT_KNOWN(op_valid_known_a, op_valid_o)
  `KS_ASSERT_KNOWN(op_known_a, op_valid_o ? op_o : '0)

`ifndef KS_ASSERT_OFF
  // Check that each op passed reaches the table exactly OpLatency cycles
  // after its take, with its fields. The count keeps the check off samples
  // from before a reset.
  localparam int unsigned SettleW = $clog2(OpLatency + 1);
  logic [SettleW-1:0] settled_q;
  logic settled;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      settled_q <= '0;
    end else if (!settled) begin
      settled_q <= settled_q + 1'b1;
    end
  end

  assign settled = 32'(settled_q) == OpLatency;

  `KS_ASSERT(op_latency_a, settled |-> op_valid_o == $past(pass, OpLatency))
  `KS_ASSERT(op_fields_a, settled && op_valid_o |-> out_stage == $past(take_stage, OpLatency))
`endif

  // Cover the meetings at the arbiter
  `KS_COVER(both_wait_c, sense_wait && decode_wait)
  `KS_COVER(host_member_wait_c, hdec_wait && mdec_wait)
  `KS_COVER(erase_ahead_c, take_erase && (sense_wait || decode_wait))
  `KS_COVER(drop_disabled_c, (take_sense || take_decode) && !enable_i && !sweeping)
  `KS_COVER(drop_sweeping_c, take && sweep_busy_i)
  `KS_COVER(drop_clear_c, take && clear_i && !sweep_busy_i)
  `KS_COVER(erase_disabled_c, take_erase && !enable_i && !sweeping)
  `KS_COVER(split_load_c, clear_i && !sweep_busy_i && wl_bits_i != wl_bits_q)
  `KS_COVER(sense_full_c, sense_wait && !sense_ready_o)

endmodule
