// Health table way select

`include "ks_assert.svh"

module ks_health_way_select
  import ks_pkg::*;
  import ks_health_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input logic                          valid_i,
    input table_slot_e                   kind_i,
    input table_key_t                    key_i,
    input logic          [PageTypeW-1:0] page_type_i,
    input logic          [  StrobeW-1:0] strobes_i,
    input health_score_t                 score_i,
    input sense_count_t                  gap_i,
    input logic                          gap_none_i,
    input logic                          score_met_i,
    input table_line_t                   line_i,

    output table_line_t  line_o,
    output refresh_req_t request_o,
    output table_way_t   way_o,
    output logic         raise_o,
    output logic         walk_found_o,
    output logic         lost_o,
    output logic         erase_drop_o,
    output logic         floor_rise_o,
    output logic         saturated_o
);

  typedef logic [HealthWays-1:0] way_mask_t;

  // Compare every way at once
  way_mask_t valid;
  way_mask_t hit;
  way_mask_t pending;
  way_mask_t requested;
  way_mask_t above_floor;
  way_mask_t reaches;
  way_mask_t saturates;
  sense_count_t [HealthWays-1:0] bumped;
  logic [HealthWays-1:0][HealthWays-1:0] ahead;
  logic [SenseCountW:0] floor_sum;
  sense_count_t floor_bumped;
  logic floor_saturates;
  logic floor_reaches;

  always_comb begin
    for (int unsigned w = 0; w < HealthWays; w++) begin
      logic [SenseCountW:0] sum;
      valid[w] = line_i.way[w].valid;
      hit[w] = valid[w] && line_i.way[w].key == key_i;
      pending[w] = valid[w] && line_i.way[w].pending;
      requested[w] = line_i.way[w].requested;
      above_floor[w] = line_i.way[w].count > line_i.floor;
      reaches[w] = gap_none_i || line_i.way[w].count >= gap_i;
      sum = add_strobes(line_i.way[w].count, strobes_i);
      saturates[w] = sum[SenseCountW];
      bumped[w] = saturate_count(sum);
    end
    floor_sum = add_strobes(line_i.floor, strobes_i);
    floor_saturates = floor_sum[SenseCountW];
    floor_bumped = saturate_count(floor_sum);
    floor_reaches = gap_none_i || line_i.floor >= gap_i;

    // Rank the counts, the lower way first among equals
    for (int unsigned i = 0; i < HealthWays; i++) begin
      ahead[i][i] = 1'b1;
      for (int unsigned j = i + 1; j < HealthWays; j++) begin
        ahead[i][j] = line_i.way[i].count <= line_i.way[j].count;
        ahead[j][i] = !ahead[i][j];
      end
    end
  end

  // Pick the victim: the lowest free way, else the lowest count among the
  // ways without a pending request, else the lowest count of all
  way_mask_t free_way;
  way_mask_t eligible;
  way_mask_t victim;

  always_comb begin
    free_way = ~valid;
    eligible = valid & ~pending;
    if (eligible == '0) begin
      eligible = valid;
    end
    victim = '0;
    if (free_way != '0) begin
      for (int w = HealthWays - 1; w >= 0; w--) begin
        if (free_way[w]) begin
          victim = way_mask_t'(1) << w;
        end
      end
    end else begin
      for (int unsigned w = 0; w < HealthWays; w++) begin
        victim[w] = eligible[w];
        for (int unsigned j = 0; j < HealthWays; j++) begin
          if (eligible[j] && !ahead[w][j]) begin
            victim[w] = 1'b0;
          end
        end
      end
    end
  end

  // Pick the way that the slot works on and its values
  logic hit_any;
  logic evict;
  logic floor_rise;
  way_mask_t target;
  table_way_t target_index;
  sense_count_t target_count;
  sense_count_t target_bumped;
  logic target_saturates;
  logic target_reaches;
  logic target_pending;
  logic target_requested;

  assign hit_any = hit != '0;
  assign target  = hit_any ? hit : victim;

  always_comb begin
    target_index = '0;
    target_count = '0;
    target_bumped = '0;
    target_saturates = 1'b0;
    target_reaches = 1'b0;
    target_pending = 1'b0;
    target_requested = 1'b0;
    for (int unsigned w = 0; w < HealthWays; w++) begin
      if (target[w]) begin
        target_index = table_way_t'(w);
        target_count = line_i.way[w].count;
        target_bumped = bumped[w];
        target_saturates = saturates[w];
        target_reaches = reaches[w];
        target_pending = pending[w];
        target_requested = requested[w];
      end
    end
  end

  assign evict = !hit_any && (victim & valid) != '0;
  assign floor_rise = !hit_any && (victim & valid & above_floor) != '0;

  // A miss starts from the floor after the eviction, which is the victim's
  // count when that is above the old floor
  sense_count_t new_count;
  logic new_saturates;
  logic new_reaches;
  logic old_requested;
  logic raise;
  logic is_sense;
  logic is_decode;
  logic is_event;

  assign is_sense = kind_i == SlotSense;
  assign is_decode = kind_i == SlotDecode;
  assign is_event = is_sense || is_decode;
  assign new_count = hit_any || floor_rise ? target_bumped : floor_bumped;
  assign new_saturates = hit_any || floor_rise ? target_saturates : floor_saturates;
  assign new_reaches = hit_any || floor_rise ? target_reaches : floor_reaches;
  assign old_requested = hit_any && target_requested;
  assign raise = !old_requested && (is_sense && new_reaches || is_decode && score_met_i);

  // Find the first pending way for a walk visit
  logic walk_found;
  table_way_t walk_index;

  always_comb begin
    walk_found = pending != '0;
    walk_index = '0;
    for (int w = HealthWays - 1; w >= 0; w--) begin
      if (pending[w]) begin
        walk_index = table_way_t'(w);
      end
    end
  end

  // Write the slot into the line and form its request
  always_comb begin
    line_o = line_i;
    way_o = target_index;
    request_o = '{
        die: key_i[TableKeyW-1-:DieW],
        block: key_i[BlockW-1:0],
        page_type: page_type_i,
        reason: is_decode ? ReasonRetention : ReasonReadDisturb,
        count: new_count,
        score: is_decode ? score_i : '0
    };
    unique case (kind_i)
      SlotSense, SlotDecode: begin
        if (floor_rise) begin
          line_o.floor = target_count;
        end
        line_o.way[target_index].valid = 1'b1;
        line_o.way[target_index].key = key_i;
        line_o.way[target_index].count = new_count;
        line_o.way[target_index].requested = old_requested || raise;
        line_o.way[target_index].pending = hit_any && target_pending;
        if (raise || !hit_any) begin
          line_o.way[target_index].reason = request_o.reason;
          line_o.way[target_index].page_type = page_type_i;
        end
      end
      SlotErase: begin
        if (hit_any) begin
          line_o.way[target_index] = '0;
        end
      end
      default: begin
        way_o = walk_index;
        request_o = '{
            die: line_i.way[walk_index].key[TableKeyW-1-:DieW],
            block: line_i.way[walk_index].key[BlockW-1:0],
            page_type: line_i.way[walk_index].page_type,
            reason: line_i.way[walk_index].reason,
            count: line_i.way[walk_index].count,
            score: '0
        };
      end
    endcase
  end

  // Flag the outcome
  assign raise_o = is_event && raise;
  assign walk_found_o = kind_i == SlotWalk && walk_found;
  assign lost_o = is_event && evict && target_pending;
  assign erase_drop_o = kind_i == SlotErase && hit_any && target_pending;
  assign floor_rise_o = is_event && floor_rise;
  assign saturated_o = is_sense && new_saturates;

  // Check the line seen
  `KS_ASSERT(hit_one_way_a, valid_i |-> $onehot0(hit))
  `KS_ASSERT(victim_one_way_a, valid_i && !hit_any |-> $onehot(victim))
  for (genvar w = 0; w < HealthWays; w++) begin : g_way_check
    `KS_ASSERT(pending_requested_a, valid_i && pending[w] |-> requested[w])
    `KS_ASSERT(requested_valid_a, valid_i && line_i.way[w].requested |-> valid[w])
  end
  `KS_ASSERT(one_outcome_a, valid_i |-> $onehot0({raise_o, walk_found_o, erase_drop_o}))

endmodule
