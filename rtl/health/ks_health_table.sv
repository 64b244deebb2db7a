// Health table pipeline

`include "ks_assert.svh"

module ks_health_table
  import ks_pkg::*;
  import ks_health_pkg::*;
#(
    parameter int unsigned SETS = 1024
) (
    input logic clk_i,
    input logic rst_ni,

    // Thresholds (rd_thresh, ret_thresh) of the settings
    input health_cfg_t cfg_i,

    // Clear pulse, ignored while the sweep runs, and the sweep state
    input  logic         clear_i,
    output logic         sweep_busy_o,
    output sense_count_t floor_max_o,

    // One op a cycle, no ready: the op of an event taken in cycle c arrives in cycle c + OpLatency
    input logic       op_valid_i,
    input health_op_t op_i,

    // Refresh requests
    output logic         refresh_valid_o,
    input  logic         refresh_ready_i,
    output refresh_req_t refresh_o,

    // Requests lost in this cycle
    output logic [HealthLostW-1:0] lost_o
);

  localparam int unsigned SetW = $clog2(SETS);
  localparam int unsigned FoldParts = (TableKeyW + SetW - 1) / SetW;
  localparam int unsigned PendingW = $clog2(HealthWays * SETS + 1);
  localparam int unsigned SweepW = $clog2(SETS + SweepLag);
  localparam int unsigned QueueCountW = $clog2(RefreshDepth + 1);
  localparam int unsigned CommitDelay = RaiseLatency - OpLatency;

  typedef logic [SetW-1:0] set_t;
  typedef logic [PendingW-1:0] pending_count_t;
  typedef logic [SweepW-1:0] sweep_count_t;

  // One pipeline slot: an op, or a visit of the pending walk
  typedef struct packed {
    table_slot_e kind;
    set_t set;
    table_key_t key;
    logic [PageTypeW-1:0] page_type;
    logic [StrobeW-1:0] strobes;
    health_score_t score;
  } slot_t;

  localparam sweep_count_t SweepStart = sweep_count_t'(SweepLag - 1);
  localparam sweep_count_t SweepFirst = sweep_count_t'(SweepLag);
  localparam sweep_count_t SweepLast = sweep_count_t'(SETS + SweepLag - 1);

  function automatic set_t fold_key(table_key_t key);
    logic [FoldParts*SetW-1:0] padded;
    set_t folded;
    padded = (FoldParts * SetW)'(key);
    folded = '0;
    for (int unsigned i = 0; i < FoldParts; i++) begin
      folded = folded ^ padded[i*SetW+:SetW];
    end
    return folded;
  endfunction

  function automatic table_slot_e slot_of(health_op_e kind);
    unique case (kind)
      OpDecode: return SlotDecode;
      OpErase:  return SlotErase;
      default:  return SlotSense;
    endcase
  endfunction

  logic sweep_q;
  sweep_count_t sweep_count_q;
  pending_count_t pending_count_q;
  logic queue_ready;
  table_line_t commit_line;

  // Delay the thresholds by OpLatency cycles. An op must compare against the
  // settings of the cycle in which its event was taken.
  sense_count_t [OpLatency-1:0] rd_thresh_q;
  health_score_t [OpLatency-1:0] ret_thresh_q;

  always_ff @(posedge clk_i) begin
    rd_thresh_q  <= {rd_thresh_q[OpLatency-2:0], cfg_i.rd_thresh};
    ret_thresh_q <= {ret_thresh_q[OpLatency-2:0], cfg_i.ret_thresh};
  end

  // Mark the unused settings
  logic unused_cfg;
  assign unused_cfg = ^{cfg_i.enable, cfg_i.step_weight, cfg_i.corr_weight, cfg_i.iter_weight,
                        cfg_i.neg_weight, cfg_i.unc_weight};

  // Accept an op, or a walk visit in a cycle without one
  set_t  walk_set_q;
  logic  walk_issue;
  slot_t a_slot;
  logic  a_valid;

  assign walk_issue = !op_valid_i && pending_count_q != '0 && !sweep_q && !clear_i;
  assign a_valid = op_valid_i || walk_issue;

  always_comb begin
    a_slot.kind = op_valid_i ? slot_of(op_i.kind) : SlotWalk;
    a_slot.key = {op_i.die, op_i.block};
    a_slot.set = op_valid_i ? fold_key({op_i.die, op_i.block}) : walk_set_q;
    a_slot.page_type = op_i.page_type;
    a_slot.strobes = op_i.kind == OpSense ? op_i.strobes : '0;
    a_slot.score = op_i.score;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      walk_set_q <= '0;
    end else if (walk_issue) begin
      walk_set_q <= walk_set_q + 1'b1;
    end
  end

  // Register the slot
  logic r_valid_q;
  slot_t r_slot_q;
  sense_count_t r_rd_thresh_q;
  health_score_t r_ret_thresh_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      r_valid_q <= 1'b0;
    end else begin
      r_valid_q <= a_valid;
    end
  end

  always_ff @(posedge clk_i) begin
    if (a_valid) begin
      r_slot_q <= a_slot;
      r_rd_thresh_q <= rd_thresh_q[OpLatency-1];
      r_ret_thresh_q <= ret_thresh_q[OpLatency-1];
    end
  end

  // Turn the thresholds into a count to reach before the strobes are added
  // and a decision on the score. A sense meets the threshold when the count
  // before it is at least rd_thresh - strobes, so the compare needs no add.
  logic [SenseCountW:0] r_gap;
  assign r_gap = {1'b0, r_rd_thresh_q} - (SenseCountW + 1)'(r_slot_q.strobes);

  // Compare the set with the three writes that its read misses: the commit
  // in the next cycle, the write in flight and the write landing now
  logic l_valid_q;
  slot_t l_slot_q;
  sense_count_t l_gap_q;
  logic l_gap_none_q;
  logic l_score_met_q;
  logic l_from_commit_q;
  logic l_from_write_q;
  logic l_from_held_q;

  logic m_valid_q;
  slot_t m_slot_q;
  sense_count_t m_gap_q;
  logic m_gap_none_q;
  logic m_score_met_q;
  logic m_from_commit_q;
  table_line_t m_line_q;

  logic u_valid_q;
  slot_t u_slot_q;
  sense_count_t u_gap_q;
  logic u_gap_none_q;
  logic u_score_met_q;
  logic u_from_commit_q;
  table_line_t u_line_q;

  logic c_valid_q;
  table_slot_e c_kind_q;
  set_t c_set_q;
  table_key_t c_key_q;
  logic [StrobeW-1:0] c_strobes_q;

  logic write_valid;
  set_t write_set;
  table_line_t write_line;
  table_line_t held_line;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      l_valid_q <= 1'b0;
    end else begin
      l_valid_q <= r_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (r_valid_q) begin
      l_slot_q <= r_slot_q;
      l_gap_q <= r_gap[SenseCountW-1:0];
      l_gap_none_q <= r_gap[SenseCountW];
      l_score_met_q <= r_slot_q.score >= r_ret_thresh_q;
      l_from_commit_q <= u_valid_q && u_slot_q.set == r_slot_q.set;
      l_from_write_q <= c_valid_q && c_set_q == r_slot_q.set;
      l_from_held_q <= write_valid && write_set == r_slot_q.set;
    end
  end

  // Take the set's line unless a newer one is in flight
  table_line_t ram_line;
  table_line_t l_line;

  always_comb begin
    if (l_from_commit_q) begin
      l_line = commit_line;
    end else if (l_from_write_q) begin
      l_line = write_line;
    end else if (l_from_held_q) begin
      l_line = held_line;
    end else begin
      l_line = ram_line;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      m_valid_q <= 1'b0;
    end else begin
      m_valid_q <= l_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (l_valid_q) begin
      m_slot_q <= l_slot_q;
      m_gap_q <= l_gap_q;
      m_gap_none_q <= l_gap_none_q;
      m_score_met_q <= l_score_met_q;
      m_line_q <= l_line;
      m_from_commit_q <= u_valid_q && u_slot_q.set == l_slot_q.set;
    end
  end

  // Merge the commit of the op ahead
  table_line_t m_line;
  assign m_line = m_from_commit_q ? commit_line : m_line_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      u_valid_q <= 1'b0;
    end else begin
      u_valid_q <= m_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (m_valid_q) begin
      u_slot_q <= m_slot_q;
      u_gap_q <= m_gap_q;
      u_gap_none_q <= m_gap_none_q;
      u_score_met_q <= m_score_met_q;
      u_line_q <= m_line;
      u_from_commit_q <= u_valid_q && u_slot_q.set == m_slot_q.set;
    end
  end

  // Update stage. Back-to-back ops on one set close their loop here through
  // the commit line, so everything that does not depend on the line was
  // formed upstream, and every count sum and compare is made for all four
  // ways at once and picked afterwards.
  table_line_t u_line;
  table_line_t u_new_line;
  refresh_req_t u_request;
  table_way_t u_way;
  logic u_raise;
  logic u_walk_found;
  logic u_lost;
  logic u_erase_drop;
  logic u_floor_rise;
  logic u_saturated;

  assign u_line = u_from_commit_q ? commit_line : u_line_q;

  ks_health_way_select u_select (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .valid_i     (u_valid_q),
      .kind_i      (u_slot_q.kind),
      .key_i       (u_slot_q.key),
      .page_type_i (u_slot_q.page_type),
      .strobes_i   (u_slot_q.strobes),
      .score_i     (u_slot_q.score),
      .gap_i       (u_gap_q),
      .gap_none_i  (u_gap_none_q),
      .score_met_i (u_score_met_q),
      .line_i      (u_line),
      .line_o      (u_new_line),
      .request_o   (u_request),
      .way_o       (u_way),
      .raise_o     (u_raise),
      .walk_found_o(u_walk_found),
      .lost_o      (u_lost),
      .erase_drop_o(u_erase_drop),
      .floor_rise_o(u_floor_rise),
      .saturated_o (u_saturated)
  );

  // Register the update
  logic c_raise_q;
  logic c_walk_send_q;
  logic c_lost_q;
  logic c_erase_drop_q;
  logic c_floor_rise_q;
  logic c_saturated_q;
  logic c_forwarded_q;
  table_way_t c_way_q;
  table_line_t c_line_q;
  refresh_req_t c_request_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      c_valid_q <= 1'b0;
      c_raise_q <= 1'b0;
      c_walk_send_q <= 1'b0;
      c_lost_q <= 1'b0;
      c_erase_drop_q <= 1'b0;
      c_floor_rise_q <= 1'b0;
      c_saturated_q <= 1'b0;
    end else begin
      c_valid_q <= u_valid_q;
      c_raise_q <= u_valid_q && u_raise;
      c_walk_send_q <= u_valid_q && u_walk_found;
      c_lost_q <= u_valid_q && u_lost;
      c_erase_drop_q <= u_valid_q && u_erase_drop;
      c_floor_rise_q <= u_valid_q && u_floor_rise;
      c_saturated_q <= u_valid_q && u_saturated;
    end
  end

  always_ff @(posedge clk_i) begin
    if (u_valid_q) begin
      c_kind_q <= u_slot_q.kind;
      c_set_q <= u_slot_q.set;
      c_key_q <= u_slot_q.key;
      c_strobes_q <= u_slot_q.strobes;
      c_way_q <= u_way;
      c_line_q <= u_new_line;
      c_request_q <= u_request;
      c_forwarded_q <= u_from_commit_q;
    end
  end

  // Queue a raised request when the queue has room at the start of the
  // cycle, and keep it pending in its entry otherwise. A walk visit sends its
  // entry only into room, and neither pushes into a full queue.
  logic queue_push;
  logic pend_raised;
  logic walk_sent;

  assign queue_push  = c_valid_q && (c_raise_q || c_walk_send_q);
  assign pend_raised = c_valid_q && c_raise_q && !queue_ready;
  assign walk_sent   = c_valid_q && c_walk_send_q && queue_ready;

  always_comb begin
    commit_line = c_line_q;
    if (pend_raised) begin
      commit_line.way[c_way_q].pending = 1'b1;
    end
    if (walk_sent) begin
      commit_line.way[c_way_q].pending = 1'b0;
    end
  end

  // Count the pending requests
  logic sweep_start;
  logic pending_drop;

  assign pending_drop = c_valid_q && (c_lost_q || c_erase_drop_q) || walk_sent;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pending_count_q <= '0;
    end else if (sweep_start) begin
      pending_count_q <= '0;
    end else begin
      pending_count_q <= pending_count_q + pending_count_t'(pend_raised) -
          pending_count_t'(pending_drop);
    end
  end

  // Count lost requests and follow the largest floor
  logic [HealthLostW-1:0] lost_q;
  sense_count_t floor_max_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lost_q <= '0;
      floor_max_q <= '0;
    end else begin
      if (sweep_start) begin
        lost_q <= HealthLostW'(pending_count_q);
      end else begin
        lost_q <= HealthLostW'(c_valid_q && c_lost_q);
      end
      if (sweep_start) begin
        floor_max_q <= '0;
      end else if (c_valid_q && c_floor_rise_q && c_line_q.floor > floor_max_q) begin
        floor_max_q <= c_line_q.floor;
      end
    end
  end

  assign lost_o = lost_q;
  assign floor_max_o = floor_max_q;

  // Sweep after reset and after an accepted clear. The first SweepLag cycles
  // let the ops taken before the pulse commit, then pending requests are
  // counted lost and one set a cycle is written empty.
  logic sweep_write;
  set_t sweep_set;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sweep_q <= 1'b1;
      sweep_count_q <= '0;
    end else if (sweep_q) begin
      sweep_count_q <= sweep_count_q + 1'b1;
      sweep_q <= sweep_count_q != SweepLast;
    end else if (clear_i) begin
      sweep_q <= 1'b1;
      sweep_count_q <= '0;
    end
  end

  assign sweep_busy_o = sweep_q;
  assign sweep_start = sweep_q && sweep_count_q == SweepStart;
  assign sweep_write = sweep_q && sweep_count_q >= SweepFirst;
  assign sweep_set = set_t'(sweep_count_q - SweepFirst);

  // Write every line, from the sweep or from a commit. Each slot writes its
  // line back, changed or not, which keeps the forwarding above the same for
  // every kind of slot.
  ks_health_sets #(
      .SETS(SETS)
  ) u_sets (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .read_i       (a_valid),
      .read_set_i   (a_slot.set),
      .line_set_i   (l_slot_q.set),
      .line_o       (ram_line),
      .write_i      (sweep_write || c_valid_q),
      .write_set_i  (sweep_write ? sweep_set : c_set_q),
      .write_line_i (sweep_write ? '0 : commit_line),
      .write_valid_o(write_valid),
      .write_set_o  (write_set),
      .write_line_o (write_line),
      .held_line_o  (held_line)
  );

  // Queue the requests
  logic [QueueCountW-1:0] queue_count;

  ks_fifo #(
      .WIDTH($bits(refresh_req_t)),
      .DEPTH(RefreshDepth)
  ) u_queue (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (queue_push),
      .in_ready_o (queue_ready),
      .in_data_i  (c_request_q),
      .out_valid_o(refresh_valid_o),
      .out_ready_i(refresh_ready_i),
      .out_data_o (refresh_o),
      .count_o    (queue_count)
  );

  // Check the parameters
  `KS_ASSERT_INIT(g_sets_check, SETS >= 2 && (1 << SetW) == SETS)
  `KS_ASSERT_INIT(g_latency_check, OpLatency >= 2 && CommitDelay == 5)
  `KS_ASSERT_INIT(g_lost_width_check, PendingW <= HealthLostW)

  // Check the handshake and the outputs
  `KS_ASSERT(refresh_hold_a, refresh_valid_o && !refresh_ready_i |=> refresh_valid_o && $stable
                             (refresh_o))
  `KS_ASSERT_KNOWN(refresh_valid_known_a, refresh_valid_o)
  `KS_ASSERT_KNOWN(refresh_known_a, refresh_valid_o ? refresh_o : '0)
  `KS_ASSERT_KNOWN(status_known_a, {sweep_busy_o, floor_max_o, lost_o})
  `KS_ASSERT_KNOWN(op_valid_known_a, op_valid_i)

  // Check the op contract. After a clear pulse only the ops of events taken
  // before it arrive.
  `KS_ASSERT(op_kind_a, op_valid_i |-> op_i.kind inside {OpSense, OpDecode, OpErase})
  `KS_ASSERT(op_outside_sweep_a, op_valid_i && sweep_q |-> 32'(sweep_count_q) < OpLatency - 1)
  `KS_ASSERT(walk_alone_a, walk_issue |-> !op_valid_i)

  // Check the request timing and the queue room
  `KS_ASSERT(commit_latency_a, op_valid_i |-> ##CommitDelay c_valid_q && c_kind_q != SlotWalk)
  `KS_ASSERT(queue_room_a, queue_push && queue_ready |-> 32'(queue_count) < RefreshDepth)
  `KS_ASSERT(one_push_a, !(c_raise_q && c_walk_send_q))
  `KS_ASSERT(raise_kind_a, c_valid_q && c_raise_q |-> c_kind_q inside {SlotSense, SlotDecode})

  // Check the lines written
  for (genvar w = 0; w < HealthWays; w++) begin : g_commit_check
    `KS_ASSERT(commit_requested_a,
               c_valid_q && commit_line.way[w].requested |-> commit_line.way[w].valid)
    `KS_ASSERT(commit_pending_a,
               c_valid_q && commit_line.way[w].pending |-> commit_line.way[w].requested)
    for (genvar v = w + 1; v < HealthWays; v++) begin : g_pair
      `KS_ASSERT(commit_keys_a,
                 c_valid_q && commit_line.way[w].valid && commit_line.way[v].valid
                 |-> commit_line.way[w].key != commit_line.way[v].key)
    end
  end
  logic [HealthWays-1:0] u_pending;

  always_comb begin
    for (int unsigned w = 0; w < HealthWays; w++) begin
      u_pending[w] = u_line.way[w].valid && u_line.way[w].pending;
    end
  end

  `KS_ASSERT(pending_counted_a,
             u_valid_q && u_pending != '0 |-> pending_count_q != '0 || pend_raised)
  `KS_ASSERT(pending_bound_a, 32'(pending_count_q) <= HealthWays * SETS)
  `KS_ASSERT(pending_no_wrap_a, pending_drop |-> pending_count_q != '0)

  // Check the sweep length and that it writes alone
  `KS_ASSERT(sweep_steps_a, sweep_q |=> sweep_count_q == $past(sweep_count_q) + 1'b1 || !sweep_q)
  `KS_ASSERT(sweep_ends_a, sweep_q && sweep_count_q == SweepLast |=> !sweep_q)
  `KS_ASSERT(sweep_runs_a, sweep_q && sweep_count_q != SweepLast |=> sweep_q)
  `KS_ASSERT(sweep_starts_a, !sweep_q && clear_i |=> sweep_q && sweep_count_q == '0)
  `KS_ASSERT(sweep_alone_a, sweep_q && sweep_count_q >= SweepStart |-> !c_valid_q && !u_valid_q)
  `KS_ASSERT(lost_one_source_a, !(sweep_start && c_valid_q))

  // Check that the writes reach the set memory in order
  `KS_ASSERT(write_alone_a, !(sweep_write && c_valid_q))
  `KS_ASSERT(write_line_a, c_valid_q |=> write_valid && write_set == $past(c_set_q)
                           && write_line == $past(commit_line))
  `KS_ASSERT(sweep_line_a, sweep_write |=> write_valid && write_set == $past(sweep_set)
                           && write_line == '0)

  // Cover the corner cases
  logic forwarded;
  assign forwarded = l_valid_q && (l_from_commit_q || l_from_write_q || l_from_held_q) ||
      m_valid_q && m_from_commit_q || u_valid_q && u_from_commit_q;

  `KS_COVER(forwarded_set_c, forwarded && u_valid_q && u_slot_q.kind != SlotWalk)
  `KS_COVER(back_to_back_c, c_valid_q && c_forwarded_q && c_kind_q == SlotSense)
  `KS_COVER(floor_rise_c, c_valid_q && c_floor_rise_q)
  `KS_COVER(walk_send_c, walk_sent)
  `KS_COVER(lost_c, lost_o != '0)
  `KS_COVER(saturated_count_c, c_valid_q && c_saturated_q)
  `KS_COVER(pending_raise_c, pend_raised)

`ifndef KS_ASSERT_OFF
  // Keep a copy of every committed line, as it stands once the writes in
  // flight land. The proof flow reads no memory inside a property, so there
  // the copy is a flop vector.
`ifdef FORMAL
  table_line_t [SETS-1:0] shadow_q;
`else
  table_line_t shadow_q[SETS];
`endif
  logic shadow_ready_q;

  always_ff @(posedge clk_i) begin
    if (sweep_write) begin
      shadow_q[sweep_set] <= '0;
    end else if (c_valid_q) begin
      shadow_q[c_set_q] <= commit_line;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      shadow_ready_q <= 1'b0;
    end else if (sweep_q && sweep_count_q == SweepLast) begin
      shadow_ready_q <= 1'b1;
    end
  end

  function automatic pending_count_t pending_in(table_entry_t [HealthWays-1:0] ways);
    pending_count_t count;
    count = '0;
    for (int unsigned w = 0; w < HealthWays; w++) begin
      count = count + pending_count_t'(ways[w].pending);
    end
    return count;
  endfunction

  // Count the pending bits of the committed lines
  pending_count_t pending_seen_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pending_seen_q <= '0;
    end else if (sweep_start) begin
      pending_seen_q <= '0;
    end else if (c_valid_q) begin
      pending_seen_q <= pending_seen_q + pending_in(commit_line.way) -
          pending_in(shadow_q[c_set_q].way);
    end
  end

  // Count requests raised, sent, lost and dropped by an erase
  localparam int unsigned GhostW = 16;
  typedef logic [GhostW-1:0] ghost_t;

  ghost_t raised_q;
  ghost_t sent_q;
  ghost_t lost_total_q;
  ghost_t erased_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      raised_q <= '0;
      sent_q <= '0;
      lost_total_q <= '0;
      erased_q <= '0;
    end else begin
      raised_q <= raised_q + ghost_t'(c_valid_q && c_raise_q);
      sent_q <= sent_q + ghost_t'(refresh_valid_o && refresh_ready_i);
      lost_total_q <= lost_total_q + ghost_t'(lost_o);
      erased_q <= erased_q + ghost_t'(c_valid_q && c_erase_drop_q);
    end
  end

  // Follow one block. The proof picks it freely, and simulation follows the
  // block of the first sense op after reset.
  table_key_t track_pick;
  table_key_t track_key_q;
  logic track_set_q;
  sense_count_t senses_q;

`ifdef FORMAL
  ks_formal_free #(.WIDTH(TableKeyW)) u_track_pick (.value_o(track_pick));
`else
  assign track_pick = {op_i.die, op_i.block};
`endif

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      track_set_q <= 1'b0;
    end else if (!track_set_q) begin
`ifdef FORMAL
      track_set_q <= 1'b1;
`else
      track_set_q <= op_valid_i && op_i.kind == OpSense;
`endif
    end
  end

  always_ff @(posedge clk_i) begin
    if (!track_set_q) begin
      track_key_q <= track_pick;
    end
  end

  // Count the senses of the followed block since its last erase op, clear or reset
  logic [SenseCountW:0] senses_bumped;
  assign senses_bumped = add_strobes(senses_q, c_strobes_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      senses_q <= '0;
    end else if (sweep_start) begin
      senses_q <= '0;
    end else if (c_valid_q && track_set_q && c_key_q == track_key_q) begin
      if (c_kind_q == SlotErase) begin
        senses_q <= '0;
      end else if (c_kind_q == SlotSense) begin
        senses_q <= saturate_count(senses_bumped);
      end
    end
  end

  // Look the followed block up in its committed line
  table_line_t track_line;
  logic track_found;
  sense_count_t track_count;

  always_comb begin
    track_line  = shadow_q[fold_key(track_key_q)];
    track_found = 1'b0;
    track_count = track_line.floor;
    for (int unsigned w = 0; w < HealthWays; w++) begin
      if (track_line.way[w].valid && track_line.way[w].key == track_key_q) begin
        track_found = 1'b1;
        track_count = track_line.way[w].count;
      end
    end
  end

  // Note the line that a read should return, the committed line of its set
  // apart from a write landing at the edge of the read
  table_line_t read_expected_q;
  table_line_t expected_line;

  always_ff @(posedge clk_i) begin
    if (r_valid_q) begin
      read_expected_q <= shadow_q[r_slot_q.set];
    end
  end

  assign expected_line = c_valid_q && c_set_q == u_slot_q.set ? commit_line :
      shadow_q[u_slot_q.set];

  // Check that the set memory returns the last line written to it. The
  // proof takes this as given, because it cannot see into the memory.
  `KS_PROVE(
      ram_read_a,
      !(l_valid_q && shadow_ready_q && !l_from_commit_q && !l_from_write_q && !l_from_held_q) || ram_line == read_expected_q)

  // Check that the update stage sees every earlier op, whatever the sets
  `KS_PROVE(forward_used_a, !(u_valid_q && shadow_ready_q) || u_line == expected_line)

  // Check that the pending counter holds the pending entries
  `KS_PROVE(pending_exact_a, pending_count_q == pending_seen_q)

  // Check that every raised request is sent once, waits in the queue, is
  // pending, is counted lost or was dropped by an erase of its entry
  `KS_PROVE(
      requests_kept_a,
      raised_q == sent_q + ghost_t'(queue_count) + ghost_t'(pending_count_q) + lost_total_q + ghost_t'(lost_o) + erased_q)

  // Check that the followed block's count, or its set's floor when it is
  // out of the table, is never below its senses
  `KS_PROVE(count_bound_a, !(shadow_ready_q && track_set_q) || track_count >= senses_q)
  `KS_COVER(track_out_c, shadow_ready_q && track_set_q && !track_found && senses_q != '0)

  // Check that nothing enters the pipeline before the sweep after reset
  // ends, and that a clear meets only the slots taken before it
  `KS_PROVE(
      idle_until_ready_a,
      shadow_ready_q || !(r_valid_q || l_valid_q || m_valid_q || u_valid_q || c_valid_q) && pending_count_q == '0 && pending_seen_q == '0 && sweep_q)
  `KS_PROVE(read_before_sweep_a, !r_valid_q || !sweep_q || 32'(sweep_count_q) < OpLatency)
  `KS_PROVE(line_before_sweep_a, !l_valid_q || !sweep_q || 32'(sweep_count_q) < OpLatency + 1)
  `KS_PROVE(merge_before_sweep_a, !m_valid_q || !sweep_q || 32'(sweep_count_q) < OpLatency + 2)
  `KS_PROVE(update_before_sweep_a, !u_valid_q || !sweep_q || 32'(sweep_count_q) < OpLatency + 3)
  `KS_PROVE(commit_before_sweep_a, !c_valid_q || !sweep_q || 32'(sweep_count_q) < OpLatency + 4)

`ifdef FORMAL
  // Hold every committed line to the rules that a commit keeps, so that the
  // induction starts from tables the pipeline can reach
  pending_count_t pending_bits;

  always_comb begin
    pending_bits = '0;
    for (int unsigned s = 0; s < SETS; s++) begin
      pending_bits = pending_bits + pending_in(shadow_q[s].way);
    end
  end

  for (genvar s = 0; s < SETS; s++) begin : g_shadow_check
    for (genvar w = 0; w < HealthWays; w++) begin : g_way
      `KS_PROVE(requested_valid_a,
                !shadow_ready_q || !shadow_q[s].way[w].requested || shadow_q[s].way[w].valid)
      `KS_PROVE(pending_requested_a,
                !shadow_ready_q || !shadow_q[s].way[w].pending || shadow_q[s].way[w].requested)
      for (genvar v = w + 1; v < HealthWays; v++) begin : g_pair
        `KS_PROVE(keys_distinct_a,
                  !shadow_ready_q || !(shadow_q[s].way[w].valid && shadow_q[s].way[v].valid) ||
                      shadow_q[s].way[w].key != shadow_q[s].way[v].key)
      end
    end
  end

  // Match the pending count to the lines up to the sweep, which drops the
  // count before it empties the lines
  `KS_PROVE(
      pending_bits_a,
      !shadow_ready_q || sweep_q && sweep_count_q > SweepStart || pending_seen_q == pending_bits)
`endif
`endif

endmodule
