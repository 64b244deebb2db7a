// Threshold tracker

`include "ks_assert.svh"

module ks_tracker
  import ks_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input  trk_cfg_t cfg_i,
    input  logic     clear_i,
    output logic     busy_o,

    // Lookups and their answers
    input  logic        lk_valid_i,
    output logic        lk_ready_o,
    input  trk_lookup_t lk_i,
    output logic        ans_valid_o,
    input  logic        ans_ready_i,
    output trk_answer_t ans_o,

    // Updates
    input  logic        up_valid_i,
    output logic        up_ready_o,
    input  trk_update_t up_i,

    // Statistics pulses
    output logic hit_o,
    output logic miss_o,

    // Erase notifications and the walk that serves them
    input  logic          erase_valid_i,
    output logic          erase_ready_o,
    input  health_erase_t erase_i,
    output logic          walk_busy_o
);

  localparam int unsigned Sets = TrackerEntries / TrackerWays;
  localparam int unsigned SetW = $clog2(Sets);
  localparam int unsigned WayW = $clog2(TrackerWays);
  localparam int unsigned KeyW = DieW + PageTypeW + RowAddrW;
  localparam int unsigned KeyTagW = KeyW - SetW;
  localparam int unsigned FoldParts = (KeyW + SetW - 1) / SetW;
  localparam int unsigned AnswerDepth = 4;
  localparam int unsigned AnswerCountW = $clog2(AnswerDepth + 1);

  typedef logic [SetW-1:0] set_t;
  typedef logic [KeyW-1:0] key_t;
  typedef logic [KeyTagW-1:0] key_tag_t;
  typedef logic [WayW-1:0] way_index_t;
  typedef logic [RowAddrW-1:0] row_t;
  typedef logic [EraseQueueDepth-1:0] slot_mask_t;

  typedef struct packed {
    logic valid;
    key_tag_t tag;
    offsets_t offsets;
  } way_t;

  // Age 0 is the most recently used way; the ages of a line are a permutation
  typedef struct packed {
    way_index_t [TrackerWays-1:0] age;
    way_t [TrackerWays-1:0] way;
  } line_t;

  // Erase notification in the form the walk compares: the die, and the block
  // moved into the row field of the key
  typedef struct packed {
    logic live;
    die_t die;
    row_t pattern;
    row_t mask;
  } erase_entry_t;

  typedef erase_entry_t [EraseQueueDepth-1:0] erase_entries_t;

  typedef enum logic {
    OpLookup = 1'b0,
    OpUpdate = 1'b1
  } op_e;

  localparam way_index_t Oldest = way_index_t'(TrackerWays - 1);
  localparam set_t LastSet = set_t'(Sets - 1);

  // Block and wordline group together are row bits 23 to GROUP_SHIFT, so
  // WL_BITS moves no bit in or out of the key.
  function automatic key_t make_key(die_t die, logic [RowAddrW-1:0] row,
                                    logic [PageTypeW-1:0] page_type, logic [SplitW-1:0] shift);
    return {die, page_type, row >> shift};
  endfunction

  function automatic set_t fold_key(key_t key);
    logic [FoldParts*SetW-1:0] padded;
    set_t folded;
    padded = (FoldParts * SetW)'(key);
    folded = '0;
    for (int unsigned i = 0; i < FoldParts; i++) begin
      folded = folded ^ padded[i*SetW+:SetW];
    end
    return folded;
  endfunction

  // Recover the low key bits from the set, which is their XOR with the fold
  // of the tag
  function automatic key_t rebuild_key(key_tag_t tag, set_t set);
    return {tag, set ^ fold_key({tag, set_t'(0)})};
  endfunction

  // Match a key against the served notifications, page type ignored
  function automatic logic erased(key_t key, slot_mask_t served, erase_entries_t entries);
    key_t pattern;
    key_t mask;
    logic found;
    found = 1'b0;
    for (int unsigned n = 0; n < EraseQueueDepth; n++) begin
      pattern = {entries[n].die, PageTypeW'(0), entries[n].pattern};
      mask = {{DieW{1'b1}}, PageTypeW'(0), entries[n].mask};
      if (served[n] && entries[n].live && ((key ^ pattern) & mask) == '0) begin
        found = 1'b1;
      end
    end
    return found;
  endfunction

  // A cleared line: every way invalid, ages in way order
  function automatic line_t cleared_line();
    line_t line;
    line = '0;
    for (int unsigned w = 0; w < TrackerWays; w++) begin
      line.age[w] = way_index_t'(w);
    end
    return line;
  endfunction

  logic active_q;
  logic sweep_q;
  set_t sweep_set_q;
  logic prefer_update_q;
  logic [AnswerCountW-1:0] answer_count;

  logic r_valid_q;
  op_e r_op_q;
  logic r_drop_q;
  logic r_walk_q;
  logic r_walking_q;
  set_t r_set_q;
  key_tag_t r_tag_q;
  ctx_t r_ctx_q;
  offsets_t r_offsets_q;

  logic b_valid_q;
  op_e b_op_q;
  logic b_drop_q;
  logic b_erased_q;
  logic b_walk_q;
  set_t b_set_q;
  key_tag_t b_tag_q;
  ctx_t b_ctx_q;
  offsets_t b_offsets_q;

  logic write_op_q;
  logic forward_q;
  logic forward_pending_q;
  logic forward_near_q;

  logic erase_ready_q;
  slot_mask_t queued_q;
  slot_mask_t served_q;
  erase_entries_t erase_entry_q;

  logic walk_q;
  logic walk_tail_q;
  set_t walk_set_q;
  logic pending_q;
  set_t pending_set_q;
  line_t pending_line_q;

  // Accept one transfer a cycle, alternating when both ports offer. The
  // grant is chosen a cycle ahead and held in the ready flops, so no input
  // valid reaches a ready output in the same cycle. A port that starts to
  // offer while the other holds the grant waits one cycle for it.
  logic lk_ready_q;
  logic up_ready_q;
  logic take_lookup;
  logic take_update;
  logic take;
  logic drop;
  logic lookup_waits;
  logic update_waits;
  logic answer_pop;
  logic [AnswerCountW:0] answers_ahead;
  logic [AnswerCountW:0] answers_next;
  logic credit_next;
  logic grant_update;

  assign lk_ready_o = lk_ready_q;
  assign up_ready_o = up_ready_q;
  assign take_lookup = lk_valid_i && lk_ready_q;
  assign take_update = up_valid_i && up_ready_q;
  assign take = take_lookup || take_update;
  assign drop = clear_i || sweep_q || !cfg_i.enable;

  // Count the answers held or on their way after this cycle
  assign answer_pop = ans_valid_o && ans_ready_i;
  assign answers_ahead = (AnswerCountW + 1)'(answer_count) +
      (AnswerCountW + 1)'(r_valid_q && r_op_q == OpLookup) +
      (AnswerCountW + 1)'(b_valid_q && b_op_q == OpLookup);
  assign answers_next = answers_ahead + (AnswerCountW + 1)'(take_lookup) -
      (AnswerCountW + 1)'(answer_pop);
  assign credit_next = 32'(answers_next) < AnswerDepth;

  // Pick the port for the next cycle
  assign lookup_waits = lk_valid_i && !take_lookup;
  assign update_waits = up_valid_i && !take_update;

  always_comb begin
    if (update_waits && (!lookup_waits || !credit_next || prefer_update_q)) begin
      grant_update = 1'b1;
    end else if (lookup_waits && credit_next) begin
      grant_update = 1'b0;
    end else begin
      grant_update = up_ready_q || !credit_next;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      active_q <= 1'b0;
      prefer_update_q <= 1'b0;
      lk_ready_q <= 1'b0;
      up_ready_q <= 1'b0;
    end else begin
      active_q   <= 1'b1;
      lk_ready_q <= !grant_update && credit_next;
      up_ready_q <= grant_update;
      if (take_lookup) begin
        prefer_update_q <= 1'b1;
      end else if (take_update) begin
        prefer_update_q <= 1'b0;
      end
    end
  end

  // Erase queue. A notification is held in a slot from the cycle after it is
  // taken until the walk that serves it ends. One taken in a clear pulse or
  // while the sweep runs is discarded, because the sweep clears its entries.
  logic erase_push;
  slot_mask_t erase_slot;
  slot_mask_t erase_pop;
  slot_mask_t queued_next;
  logic [SplitW-1:0] erase_shift;
  erase_entry_t erase_entry;
  logic walk_end;

  assign erase_ready_o = erase_ready_q;
  assign erase_push = erase_valid_i && erase_ready_q && !clear_i && !sweep_q;

  // Take the lowest free slot
  assign erase_slot = ~queued_q & (queued_q + 1'b1);

  // Match the block under the split that stands now: block bits sit at row
  // field bit W - G and up, and a block too wide for the field matches nothing
  assign erase_shift = cfg_i.wl_bits - cfg_i.group_shift;
  assign erase_entry.die = erase_i.die;
  assign erase_entry.pattern = row_t'(erase_i.block << erase_shift);
  assign erase_entry.mask = row_t'({RowAddrW{1'b1}} << erase_shift);
  assign erase_entry.live = (erase_entry.pattern >> erase_shift) == erase_i.block;

  assign erase_pop = walk_end ? served_q : '0;

  always_comb begin
    queued_next = queued_q & ~erase_pop;
    if (erase_push) begin
      queued_next = queued_next | erase_slot;
    end
    if (clear_i) begin
      queued_next = '0;
    end
  end

  // Walk control. A walk serves the notifications held when it starts and
  // visits one set in each cycle that takes no transfer, 0 to the last. It
  // ends when its last set leaves the compare stage, two cycles after the
  // visit. The served mask is kept past the end, because the drop compare of
  // an update taken in the last cycle of the walk still reads it.
  logic walk_start;
  logic walk_run;
  logic walk_open;
  logic walk_visit;
  logic walk_last;

  assign walk_start = !walk_q && !sweep_q && |queued_q;
  assign walk_run = walk_start || walk_q;
  assign walk_open = walk_start || (walk_q && !walk_tail_q);
  assign walk_visit = walk_open && !take;
  assign walk_last = walk_visit && walk_set_q == LastSet;
  assign walk_end = walk_tail_q && b_walk_q && b_set_q == LastSet;
  assign walk_busy_o = walk_q || |queued_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      erase_ready_q <= 1'b0;
      queued_q <= '0;
      served_q <= '0;
    end else begin
      erase_ready_q <= !(&queued_next);
      queued_q <= queued_next;
      if (walk_start) begin
        served_q <= queued_q;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    for (int unsigned n = 0; n < EraseQueueDepth; n++) begin
      if (erase_push && erase_slot[n]) begin
        erase_entry_q[n] <= erase_entry;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      walk_q <= 1'b0;
      walk_tail_q <= 1'b0;
      walk_set_q <= '0;
    end else if (clear_i) begin
      walk_q <= 1'b0;
      walk_tail_q <= 1'b0;
      walk_set_q <= '0;
    end else begin
      if (walk_start) begin
        walk_q <= 1'b1;
      end else if (walk_end) begin
        walk_q <= 1'b0;
      end
      if (walk_visit) begin
        walk_set_q <= walk_set_q + 1'b1;
      end
      if (walk_last) begin
        walk_tail_q <= 1'b1;
      end else if (walk_end) begin
        walk_tail_q <= 1'b0;
      end
    end
  end

  // Form both keys and their sets, and pick one by the registered grant. At
  // most one ready flop is high, so the grant names the port of any transfer
  // taken, and the input valids only enable the stage flops.
  key_t lookup_key;
  key_t update_key;
  key_tag_t a_tag;
  set_t a_set;

  assign lookup_key = make_key(lk_i.die, lk_i.row, lk_i.page_type, cfg_i.group_shift);
  assign update_key = make_key(up_i.die, up_i.row, up_i.page_type, cfg_i.group_shift);
  assign a_tag = up_ready_q ? update_key[KeyW-1:SetW] : lookup_key[KeyW-1:SetW];
  assign a_set = up_ready_q ? fold_key(update_key) : fold_key(lookup_key);

  // Register the transfer or the walk visit, and the line read of its set
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      r_valid_q <= 1'b0;
      r_op_q <= OpLookup;
      r_drop_q <= 1'b0;
      r_walk_q <= 1'b0;
    end else begin
      r_valid_q <= take;
      r_walk_q  <= walk_visit;
      if (take) begin
        r_op_q   <= up_ready_q ? OpUpdate : OpLookup;
        r_drop_q <= drop;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (take) begin
      r_set_q <= a_set;
      r_tag_q <= a_tag;
      r_ctx_q <= lk_i.ctx;
      r_offsets_q <= up_i.offsets;
      r_walking_q <= walk_run;
    end else if (walk_open) begin
      r_set_q <= walk_set_q;
    end
  end

  // Read the set of the transfer or the walk visit
  logic bank_read;
  set_t bank_read_set;

  assign bank_read = take || walk_open;
  assign bank_read_set = take ? a_set : walk_set_q;

  // Drop an update taken during a walk whose key has a served block. Its key
  // is rebuilt from the registered tag and set, off the input paths.
  logic update_erased;

  assign update_erased = erased(rebuild_key(r_tag_q, r_set_q), served_q, erase_entry_q);

  // Compare the set with the writes that its read misses: the write landing in
  // this cycle, the write decided in this cycle, and the walk line still
  // waiting for the write port. Register the result, so the compare stays off
  // the write path.
  logic  op_write;
  logic  line_write;
  logic  walk_write;
  logic  pending_keep;
  logic  near_match;
  logic  far_match;
  logic  pending_match;
  set_t  write_set;
  line_t write_line;
  line_t held_line;

  assign near_match = (line_write && b_set_q == r_set_q) ||
      (walk_write && pending_set_q == r_set_q);
  assign far_match = write_op_q && write_set == r_set_q;
  assign pending_match = (b_walk_q && b_set_q == r_set_q) ||
      (pending_keep && pending_set_q == r_set_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      b_valid_q <= 1'b0;
      b_op_q <= OpLookup;
      b_drop_q <= 1'b0;
      b_erased_q <= 1'b0;
      b_walk_q <= 1'b0;
      forward_q <= 1'b0;
      forward_pending_q <= 1'b0;
      forward_near_q <= 1'b0;
    end else begin
      b_valid_q <= r_valid_q;
      b_walk_q <= r_walk_q && !sweep_q;
      b_erased_q <= r_valid_q && r_op_q == OpUpdate && r_walking_q && update_erased;
      forward_q <= near_match || far_match || pending_match;
      forward_pending_q <= pending_match;
      forward_near_q <= near_match;
      if (r_valid_q) begin
        b_op_q   <= r_op_q;
        b_drop_q <= r_drop_q;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (r_valid_q || r_walk_q) begin
      b_set_q <= r_set_q;
    end
    if (r_valid_q) begin
      b_tag_q <= r_tag_q;
      b_ctx_q <= r_ctx_q;
      b_offsets_q <= r_offsets_q;
    end
  end

  // Take the line from its bank, or from the newest write ahead. The
  // forwarded line is picked from flops first, so the late bank data passes
  // one mux.
  line_t ram_line;
  line_t forward_line;
  line_t b_line;

  always_comb begin
    if (forward_pending_q) begin
      forward_line = pending_line_q;
    end else if (forward_near_q) begin
      forward_line = write_line;
    end else begin
      forward_line = held_line;
    end
  end

  assign b_line = forward_q ? forward_line : ram_line;

  // Compare the four tags
  logic [TrackerWays-1:0] hit_way;
  logic [TrackerWays-1:0] free_way;
  logic hit;
  way_index_t hit_index;
  way_index_t victim;
  way_index_t target;

  always_comb begin
    hit_index = '0;
    for (int unsigned w = 0; w < TrackerWays; w++) begin
      hit_way[w]  = b_line.way[w].valid && b_line.way[w].tag == b_tag_q;
      free_way[w] = !b_line.way[w].valid;
    end
    for (int unsigned w = 0; w < TrackerWays; w++) begin
      if (hit_way[w]) begin
        hit_index = way_index_t'(w);
      end
    end

    // Allocate the lowest invalid way, else the least recently used. The ages
    // are a permutation, so the last way is the oldest when no other way is.
    victim = way_index_t'(TrackerWays - 1);
    for (int unsigned w = TrackerWays - 1; w > 0; w--) begin
      if (b_line.age[w-1] == Oldest) begin
        victim = way_index_t'(w - 1);
      end
    end
    for (int unsigned w = TrackerWays; w > 0; w--) begin
      if (free_way[w-1]) begin
        victim = way_index_t'(w - 1);
      end
    end
  end

  assign hit = |hit_way && !b_drop_q;
  assign target = |hit_way ? hit_index : victim;

  // Raise the target to most recently used and write an update into it
  line_t new_line;

  always_comb begin
    new_line = b_line;
    for (int unsigned w = 0; w < TrackerWays; w++) begin
      if (way_index_t'(w) == target) begin
        new_line.age[w] = '0;
      end else if (b_line.age[w] < b_line.age[target]) begin
        new_line.age[w] = b_line.age[w] + 1'b1;
      end
    end
    if (b_op_q == OpUpdate) begin
      new_line.way[target] = '{valid: 1'b1, tag: b_tag_q, offsets: b_offsets_q};
    end
  end

  // Invalidate the ways of served blocks in a walk line, ages kept
  logic [TrackerWays-1:0] walk_match;
  line_t walk_line;

  always_comb begin
    walk_line = b_line;
    for (int unsigned w = 0; w < TrackerWays; w++) begin
      walk_match[w] = erased(rebuild_key(b_line.way[w].tag, b_set_q), served_q, erase_entry_q);
      if (walk_match[w]) begin
        walk_line.way[w].valid = 1'b0;
      end
    end
  end

  // Skip the write of a transfer taken in the cycle before a clear pulse. It
  // meets the sweep here, which invalidates its set anyway.
  assign op_write = b_valid_q && !b_drop_q && !b_erased_q && (b_op_q == OpUpdate || hit);
  assign line_write = op_write && !sweep_q;

  // Hold the walk line for the write port. It is written in the next cycle
  // whose transfer writes nothing, at the latest by the next visit, and it is
  // dropped when a transfer on its set writes first, because that transfer
  // took the walk line as its own.
  assign walk_write = pending_q && !sweep_q && !line_write;
  assign pending_keep = pending_q && line_write && pending_set_q != b_set_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pending_q <= 1'b0;
    end else begin
      pending_q <= !sweep_q && (b_walk_q || pending_keep);
    end
  end

  always_ff @(posedge clk_i) begin
    if (b_walk_q) begin
      pending_set_q  <= b_set_q;
      pending_line_q <= walk_line;
    end
  end

  // Clear by a sweep over the sets, which also runs after reset
  logic sweep_write;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sweep_q <= 1'b1;
      sweep_set_q <= '0;
    end else if (sweep_q) begin
      if (active_q) begin
        sweep_set_q <= sweep_set_q + 1'b1;
        sweep_q <= sweep_set_q != LastSet;
      end
    end else if (clear_i) begin
      sweep_q <= 1'b1;
      sweep_set_q <= '0;
    end
  end

  assign busy_o = sweep_q;
  assign sweep_write = sweep_q && active_q;

  // Write the line of the sweep, a transfer or the walk
  logic  bank_write;
  set_t  bank_write_set;
  line_t bank_write_line;

  assign bank_write = sweep_write || line_write || walk_write;

  always_comb begin
    if (sweep_write) begin
      bank_write_set  = sweep_set_q;
      bank_write_line = cleared_line();
    end else if (line_write) begin
      bank_write_set  = b_set_q;
      bank_write_line = new_line;
    end else begin
      bank_write_set  = pending_set_q;
      bank_write_line = pending_line_q;
    end
  end

  // Mark the writes that the forwarding compare sees. A sweep write is left
  // out, because only dropped transfers run behind it.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      write_op_q <= 1'b0;
    end else begin
      write_op_q <= line_write || walk_write;
    end
  end

  // Keep the tag, offset and age lines in banks of 128 sets, one row of
  // fakeregfile_128x64 macros each
  ks_ram_banked #(
      .SETS     (Sets),
      .WIDTH    ($bits(line_t)),
      .BANK_SETS(128)
  ) u_lines (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .read_i       (bank_read),
      .read_set_i   (bank_read_set),
      .line_set_i   (b_set_q),
      .line_o       (ram_line),
      .write_i      (bank_write),
      .write_set_i  (bank_write_set),
      .write_line_i (bank_write_line),
      /* verilator lint_off PINCONNECTEMPTY */
      // Counts the sweep writes too, which the forwarding compare leaves out
      .write_valid_o(),
      /* verilator lint_on PINCONNECTEMPTY */
      .write_set_o  (write_set),
      .write_line_o (write_line),
      .held_line_o  (held_line)
  );

  // Answer every lookup; the credit check above keeps a place for it
  trk_answer_t b_answer;
  logic answer_push;
  logic answer_ready;

  assign answer_push = b_valid_q && b_op_q == OpLookup;
  assign b_answer = '{ctx: b_ctx_q, hit: hit, offsets: hit ? b_line.way[hit_index].offsets : '0};

  ks_fifo #(
      .WIDTH($bits(trk_answer_t)),
      .DEPTH(AnswerDepth)
  ) u_answers (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (answer_push),
      .in_ready_o (answer_ready),
      .in_data_i  (b_answer),
      .out_valid_o(ans_valid_o),
      .out_ready_i(ans_ready_i),
      .out_data_o (ans_o),
      .count_o    (answer_count)
  );

  // Count answered lookups
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      hit_o  <= 1'b0;
      miss_o <= 1'b0;
    end else begin
      hit_o  <= ans_valid_o && ans_ready_i && ans_o.hit;
      miss_o <= ans_valid_o && ans_ready_i && !ans_o.hit;
    end
  end

  // Handshakes
  `KS_ASSERT(lk_hold_a, lk_valid_i && !lk_ready_o |=> lk_valid_i && $stable(lk_i))
  `KS_ASSERT(up_hold_a, up_valid_i && !up_ready_o |=> up_valid_i && $stable(up_i))
  `KS_ASSERT(erase_hold_a, erase_valid_i && !erase_ready_o |=> erase_valid_i && $stable(erase_i))
  `KS_ASSERT(ans_hold_a, ans_valid_o && !ans_ready_i |=> ans_valid_o && $stable(ans_o))
  `KS_ASSERT(one_transfer_a, !(take_lookup && take_update))
  `KS_ASSERT(one_ready_a, !(lk_ready_o && up_ready_o))
  `KS_ASSERT(lookup_credit_a, lk_ready_o |-> 32'(answers_ahead) < AnswerDepth)
  `KS_ASSERT(answer_room_a, answer_push |-> answer_ready)
  `KS_ASSERT(pulse_one_a, !(hit_o && miss_o))
  `KS_ASSERT_KNOWN(ans_valid_known_a, ans_valid_o)
  `KS_ASSERT_KNOWN(ready_known_a, {lk_ready_o, up_ready_o, erase_ready_o, busy_o, walk_busy_o,
                                   hit_o, miss_o})
  `KS_ASSERT_KNOWN(ans_known_a, ans_valid_o ? ans_o : '0)

  // The row split the register file allows
  `KS_ASSERT(split_range_a, cfg_i.group_shift <= cfg_i.wl_bits && 32'(cfg_i.wl_bits) < RowAddrW)

  // An access entering the pipeline in the cycle of a write to its set, for
  // the checks below
  set_t enter_set;
  logic enter_behind;

  assign enter_set = take ? a_set : walk_set_q;
  assign enter_behind = (take || walk_visit) &&
      ((line_write && b_set_q == enter_set) || (walk_write && pending_set_q == enter_set));

  // Pipeline hazards: an access takes the newest of the writes to its set
  // that its read missed, and the sweep shares the write port only with the
  // skipped write of the transfer taken just before the clear pulse
  logic b_access;
  assign b_access = b_valid_q || b_walk_q;

  `KS_ASSERT(forward_one_a, !(near_match && pending_match))
  `KS_ASSERT(
      forward_pending_a,
      b_access && pending_q && pending_set_q == b_set_q |-> forward_pending_q && b_line == pending_line_q)
  `KS_ASSERT(forward_used_a, b_access && $past(near_match) && !$past(pending_match)
                             |-> b_line == write_line)
  `KS_ASSERT(forward_far_a, b_access && !$past(near_match) && !$past(pending_match) && $past
                            (enter_behind, 2) |-> b_line == held_line)
  `KS_ASSERT(sweep_alone_a, sweep_q && op_write |-> $past(clear_i) && !$past(sweep_q))
  `KS_ASSERT(write_one_a, $onehot0({sweep_write, line_write, walk_write}))
  `KS_ASSERT(hit_one_way_a, b_valid_q && !b_drop_q |-> $onehot0(hit_way))

  // Line memory requests: the pipeline asks for exactly the set and line it
  // decided, and the memory puts them on the macro pins a cycle later
  `KS_ASSERT(read_take_a, take |-> bank_read && bank_read_set == a_set)
  `KS_ASSERT(read_walk_a, walk_visit |-> bank_read && bank_read_set == walk_set_q)
  `KS_ASSERT(read_idle_a, !take && !walk_visit |-> !bank_read)
  `KS_ASSERT(sweep_set_a, sweep_write |=> write_set == $past(sweep_set_q))
  `KS_ASSERT(sweep_line_a, sweep_write |=> write_line == cleared_line())
  `KS_ASSERT(write_set_a, line_write |=> write_set == $past(b_set_q))
  `KS_ASSERT(write_line_a, line_write |=> write_line == $past(new_line))
  `KS_ASSERT(walk_write_set_a, walk_write |=> write_set == $past(pending_set_q))
  `KS_ASSERT(walk_write_line_a, walk_write |=> write_line == $past(pending_line_q))
  `KS_ASSERT(write_op_a, write_op_q |-> $past(bank_write) && !$past(sweep_write))

  // A live line keeps its ages a permutation and its valid tags distinct
  for (genvar a = 0; a < TrackerWays; a++) begin : g_line_check
    for (genvar b = a + 1; b < TrackerWays; b++) begin : g_pair
      `KS_ASSERT(ages_distinct_a, b_valid_q && !b_drop_q |-> b_line.age[a] != b_line.age[b])
      `KS_ASSERT(tags_distinct_a,
                 b_valid_q && !b_drop_q && b_line.way[a].valid && b_line.way[b].valid |->
                 b_line.way[a].tag != b_line.way[b].tag)
    end
  end

  // Sweep: one set a cycle from 0 to the last, and nothing taken into the
  // table while it runs
  `KS_ASSERT(sweep_steps_a, sweep_q && active_q |=> sweep_set_q == $past(sweep_set_q) + 1'b1)
  `KS_ASSERT(sweep_runs_a, sweep_q && active_q && sweep_set_q != LastSet |=> sweep_q)
  `KS_ASSERT(sweep_ends_a, active_q && sweep_q && sweep_set_q == LastSet |=> !sweep_q)
  `KS_ASSERT(sweep_starts_a, !sweep_q && clear_i |=> sweep_q && sweep_set_q == '0)
  `KS_ASSERT(busy_drops_a, take && sweep_q |=> r_drop_q)
  `KS_ASSERT(idle_in_reset_a, !active_q |-> !lk_ready_o && !up_ready_o && !erase_ready_o)

  // Erase queue: ready exactly while a slot is free, never pushed full, and
  // every notification held until the walk that serves it ends
  `KS_ASSERT(erase_ready_a, erase_ready_o == (active_q && !(&queued_q)))
  `KS_ASSERT(erase_room_a, erase_push |-> erase_slot != '0 && (erase_slot & queued_q) == '0)
  `KS_ASSERT(erase_kept_a, !clear_i |=> ($past(queued_q) & ~$past(erase_pop) & ~queued_q) == '0)
  `KS_ASSERT(erase_emptied_a, clear_i || sweep_q |=> queued_q == '0)
  `KS_ASSERT(erase_served_a, walk_start |=> served_q == $past(queued_q))
  `KS_ASSERT(erase_served_held_a, walk_q |-> (served_q & ~queued_q) == '0)
  `KS_ASSERT(erase_later_a, erase_push && walk_run |=> (served_q & $past(erase_slot)) == '0)
  `KS_ASSERT(erase_popped_a, walk_end && !clear_i |=> (queued_q & $past(served_q)) == '0)
  `KS_ASSERT(walk_busy_a, walk_busy_o == (walk_q || queued_q != '0))

  // Walk: sets in order from 0, one in each cycle that takes no transfer,
  // ending two cycles after the last set
  `KS_ASSERT(walk_first_a, walk_start |-> walk_set_q == '0)
  `KS_ASSERT(walk_free_a, walk_open && !take |-> walk_visit)
  `KS_ASSERT(walk_steps_a, walk_visit && !clear_i |=> walk_set_q == $past(walk_set_q) + 1'b1)
  `KS_ASSERT(walk_waits_a, !walk_visit && !clear_i |=> $stable(walk_set_q))
  `KS_ASSERT(walk_last_a, walk_last && !clear_i |=> walk_tail_q && !walk_open)
  `KS_ASSERT(walk_ends_a, walk_end |-> $past(walk_last, 2))
  `KS_ASSERT(walk_done_a, $past(walk_last, 2) && !$past(clear_i) && !$past(clear_i, 2) |-> walk_end)
  `KS_ASSERT(walk_stops_a, walk_end && !clear_i |=> !walk_q)
  `KS_ASSERT(walk_not_sweep_a, walk_q |-> !sweep_q)
  `KS_ASSERT(walk_op_a, b_walk_q |-> !b_valid_q)

  // Updates of served blocks: one taken during the walk writes nothing, and a
  // set that the walk has passed holds no way of a served block while it runs
  `KS_ASSERT(walk_drop_a, b_erased_q |-> b_valid_q && b_op_q == OpUpdate && !op_write)
  `KS_ASSERT(walk_clean_a, b_access && walk_q && $past(walk_q) && $past(walk_q, 2) && ($past
                           (walk_tail_q, 2) || b_set_q < $past(walk_set_q, 2)
                           ) |-> (walk_match & ~free_way) == '0)

  `KS_COVER(walk_multi_c, walk_start && $countones(queued_q) > 1)
  `KS_COVER(walk_full_c, &queued_q)
  `KS_COVER(walk_update_drop_c, b_erased_q)
  `KS_COVER(walk_write_waits_c, pending_keep)
  `KS_COVER(walk_line_taken_c, pending_q && line_write && pending_set_q == b_set_q)

endmodule
