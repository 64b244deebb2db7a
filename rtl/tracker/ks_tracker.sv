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
    output logic miss_o
);

  localparam int unsigned Sets = TrackerEntries / TrackerWays;
  localparam int unsigned SetW = $clog2(Sets);
  localparam int unsigned WayW = $clog2(TrackerWays);
  localparam int unsigned KeyW = DieW + PageTypeW + RowAddrW;
  localparam int unsigned KeyTagW = KeyW - SetW;
  localparam int unsigned FoldParts = (KeyW + SetW - 1) / SetW;
  localparam int unsigned AnswerDepth = 4;
  localparam int unsigned AnswerCountW = $clog2(AnswerDepth + 1);
  localparam int unsigned BankDepth = 128;
  localparam int unsigned Banks = Sets / BankDepth;
  localparam int unsigned WordW = $clog2(BankDepth);

  typedef logic [SetW-1:0] set_t;
  typedef logic [KeyW-1:0] key_t;
  typedef logic [KeyTagW-1:0] key_tag_t;
  typedef logic [WayW-1:0] way_index_t;
  typedef logic [WordW-1:0] word_t;
  typedef logic [Banks-1:0] bank_mask_t;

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

  function automatic bank_mask_t bank_of(set_t set);
    return bank_mask_t'(1) << (set >> WordW);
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
  set_t r_set_q;
  key_tag_t r_tag_q;
  ctx_t r_ctx_q;
  offsets_t r_offsets_q;

  logic b_valid_q;
  op_e b_op_q;
  logic b_drop_q;
  set_t b_set_q;
  key_tag_t b_tag_q;
  ctx_t b_ctx_q;
  offsets_t b_offsets_q;

  bank_mask_t read_idle_q;
  word_t read_word_q;
  bank_mask_t write_idle_q;
  word_t write_word_q;
  set_t write_set_q;
  line_t write_line_q;
  logic write_op_q;
  line_t held_line_q;
  logic forward_near_q;
  logic forward_far_q;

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

  // Register the transfer and the line read of its set
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      r_valid_q <= 1'b0;
      r_op_q <= OpLookup;
      r_drop_q <= 1'b0;
      read_idle_q <= '1;
    end else begin
      r_valid_q   <= take;
      read_idle_q <= take ? ~bank_of(a_set) : '1;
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
      read_word_q <= a_set[WordW-1:0];
    end
  end

  // Compare the set with the two line writes that the read misses: the one
  // landing in this cycle and the one decided in this cycle, which lands in
  // the next. Register the result, so the compare stays off the write path.
  logic op_write;
  logic line_write;
  logic near_match;
  logic far_match;

  assign near_match = line_write && b_set_q == r_set_q;
  assign far_match  = write_op_q && write_set_q == r_set_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      b_valid_q <= 1'b0;
      b_op_q <= OpLookup;
      b_drop_q <= 1'b0;
      forward_near_q <= 1'b0;
      forward_far_q <= 1'b0;
    end else begin
      b_valid_q <= r_valid_q;
      forward_near_q <= near_match;
      forward_far_q <= far_match;
      if (r_valid_q) begin
        b_op_q   <= r_op_q;
        b_drop_q <= r_drop_q;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (r_valid_q) begin
      b_set_q <= r_set_q;
      b_tag_q <= r_tag_q;
      b_ctx_q <= r_ctx_q;
      b_offsets_q <= r_offsets_q;
    end
  end

  // Take the line from its bank, or from the newer of the two writes ahead
  logic [$bits(line_t)-1:0] bank_rdata[Banks];
  line_t ram_line;
  line_t b_line;

  assign ram_line = line_t'(bank_rdata[b_set_q[SetW-1:WordW]]);

  always_comb begin
    if (forward_near_q) begin
      b_line = write_line_q;
    end else if (forward_far_q) begin
      b_line = held_line_q;
    end else begin
      b_line = ram_line;
    end
  end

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

  // Skip the write of a transfer taken in the cycle before a clear pulse. It
  // meets the sweep here, which invalidates its set anyway.
  assign op_write   = b_valid_q && !b_drop_q && (b_op_q == OpUpdate || hit);
  assign line_write = op_write && !sweep_q;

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

  // Register the line write, from the sweep or from a transfer
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      write_idle_q <= '1;
      write_op_q   <= 1'b0;
    end else begin
      write_op_q <= line_write;
      if (sweep_write) begin
        write_idle_q <= ~bank_of(sweep_set_q);
      end else if (line_write) begin
        write_idle_q <= ~bank_of(b_set_q);
      end else begin
        write_idle_q <= '1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (sweep_write) begin
      write_set_q  <= sweep_set_q;
      write_word_q <= sweep_set_q[WordW-1:0];
      write_line_q <= cleared_line();
    end else if (line_write) begin
      write_set_q  <= b_set_q;
      write_word_q <= b_set_q[WordW-1:0];
      write_line_q <= new_line;
    end
    held_line_q <= write_line_q;
  end

  // Tag, offset and age memory, in banks of 128 sets. A bank is one row of
  // fakeregfile_128x64 macros, so the RAM wrapper adds no row decode, and
  // every macro address, data and enable pin is driven straight from a flop
  // above. The macro clocks arrive late, and a gate on these paths would
  // need hold buffers that eat its setup margin. An assertion cannot see
  // whether a gate sits between a flop and a pin, so the checks at the end
  // only show that each pin carries the value decided a cycle earlier.
  bank_mask_t read_enable;
  bank_mask_t write_enable;

  // Keep the enables inverted in flops that reset to one. ASAP7 flops with a
  // reset have only a QN output, so each enable pin then hangs on QN itself
  // instead of on an inverter behind it.
  assign read_enable  = ~read_idle_q;
  assign write_enable = ~write_idle_q;

  for (genvar bank = 0; bank < Banks; bank++) begin : g_bank
    ks_ram_1r1w #(
        .WIDTH($bits(line_t)),
        .DEPTH(BankDepth)
    ) u_lines (
        .clk_i  (clk_i),
        .rst_ni (rst_ni),
        .we_i   (write_enable[bank]),
        .waddr_i(write_word_q),
        .wdata_i(write_line_q),
        .re_i   (read_enable[bank]),
        .raddr_i(read_word_q),
        .rdata_o(bank_rdata[bank])
    );
  end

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
  `KS_ASSERT(ans_hold_a, ans_valid_o && !ans_ready_i |=> ans_valid_o && $stable(ans_o))
  `KS_ASSERT(one_transfer_a, !(take_lookup && take_update))
  `KS_ASSERT(one_ready_a, !(lk_ready_o && up_ready_o))
  `KS_ASSERT(lookup_credit_a, lk_ready_o |-> 32'(answers_ahead) < AnswerDepth)
  `KS_ASSERT(answer_room_a, answer_push |-> answer_ready)
  `KS_ASSERT(pulse_one_a, !(hit_o && miss_o))
  `KS_ASSERT_KNOWN(ans_valid_known_a, ans_valid_o)
  `KS_ASSERT_KNOWN(ready_known_a, {lk_ready_o, up_ready_o, busy_o, hit_o, miss_o})
  `KS_ASSERT_KNOWN(ans_known_a, ans_valid_o ? ans_o : '0)

  // The row split the register file allows
  `KS_ASSERT(split_range_a, cfg_i.group_shift <= cfg_i.wl_bits && 32'(cfg_i.wl_bits) < RowAddrW)

  // A transfer taken in the cycle of a write to its set, for the checks below
  logic take_behind;
  assign take_behind = take && line_write && b_set_q == a_set;

  // Pipeline hazards: a transfer takes the newer of the two writes to its set
  // that its read missed, and the sweep shares the write port only with the
  // skipped write of the transfer taken just before the clear pulse
  `KS_ASSERT(forward_used_a, b_valid_q && $past(near_match) |-> b_line == write_line_q)
  `KS_ASSERT(forward_far_a, b_valid_q && !$past(near_match) && $past(take_behind, 2)
                            |-> b_line == held_line_q)
  `KS_ASSERT(sweep_alone_a, sweep_q && op_write |-> $past(clear_i) && !$past(sweep_q))
  `KS_ASSERT(hit_one_way_a, b_valid_q && !b_drop_q |-> $onehot0(hit_way))

  // Macro inputs: every pin carries in this cycle what the pipeline decided
  // in the last one, and nothing from the current cycle's logic
  `KS_ASSERT(read_bank_a, take |=> read_enable == bank_of($past(a_set)))
  `KS_ASSERT(read_word_a, take |=> read_word_q == $past(a_set[WordW-1:0]))
  `KS_ASSERT(read_idle_a, !take |=> read_enable == '0)
  `KS_ASSERT(sweep_bank_a, sweep_write |=> write_enable == bank_of($past(sweep_set_q)))
  `KS_ASSERT(sweep_word_a, sweep_write |=> write_word_q == $past(sweep_set_q[WordW-1:0]))
  `KS_ASSERT(sweep_line_a, sweep_write |=> write_line_q == cleared_line())
  `KS_ASSERT(write_bank_a, line_write |=> write_enable == bank_of($past(b_set_q)))
  `KS_ASSERT(write_word_a, line_write |=> write_word_q == $past(b_set_q[WordW-1:0]))
  `KS_ASSERT(write_line_a, line_write |=> write_line_q == $past(new_line))
  `KS_ASSERT(write_idle_a, !sweep_write && !line_write |=> write_enable == '0)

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
  `KS_ASSERT(idle_in_reset_a, !active_q |-> !lk_ready_o && !up_ready_o)

endmodule
