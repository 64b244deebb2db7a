// Threshold tracker testbench

// The model keeps its state in blocking assignments inside the clocked
// monitor, and rst_n drives both the tracker's asynchronous reset and the
// monitor's clocked checks
/* verilator lint_off BLKSEQ */
/* verilator lint_off DECLFILENAME */
/* verilator lint_off SYNCASYNCNET */

module tb_tracker;
  import ks_pkg::*;
  import ks_unit_tb_pkg::*;

  localparam int unsigned Sets = TrackerEntries / TrackerWays;
  localparam int unsigned ClearCycles = Sets;
  localparam int unsigned ResetBusyCycles = Sets + 1;
  localparam int unsigned AnswerLatency = 3;
  localparam int unsigned KeyW = DieW + PageTypeW + RowAddrW;
  localparam int unsigned EraseDepth = 8;

  // The specification bounds neither the start of a walk nor the write of a
  // visited set. The model allows a start up to WalkStartSlack cycles late, a
  // write up to WalkWriteLag cycles after its visit, and a walk up to
  // WalkLead sets ahead of the free cycles that it has had.
  localparam int unsigned WalkStartSlack = 4;
  localparam int unsigned WalkWriteLag = 8;
  localparam int unsigned WalkLead = 2;
  localparam int unsigned WalkShortest = Sets;
  localparam int unsigned WalkLongest = Sets + WalkStartSlack + WalkWriteLag - 1;
  localparam int unsigned MaxStates = 256;

  typedef logic [KeyW-1:0] key_t;
  typedef logic [RowAddrW-1:0] row_t;
  typedef logic [PageTypeW-1:0] page_t;

  typedef struct packed {
    key_t key;
    offsets_t offsets;
  } model_entry_t;

  typedef struct packed {
    logic [31:0] serial;
    logic hit;
    offsets_t offsets;
  } guess_t;

  typedef struct {
    ctx_t ctx;
    bit dropped;
    int unsigned set;
    int unsigned serial;
    longint unsigned taken;
    int unsigned tag;
  } outstanding_t;

  // Progress of the walk that serves a notification, as seen from one set
  typedef enum int {
    NoteQueued  = 0,
    NoteWalking = 1,
    NotePassed  = 2,
    NoteDone    = 3
  } note_state_e;

  // Erase notification with the earliest and latest walk that may serve it
  class Note;
    die_t die;
    logic [BlockW-1:0] block;
    int unsigned wl_bits;
    int unsigned group_shift;
    longint unsigned taken;

    bit early_started;
    bit early_done;
    longint unsigned early_start;
    int unsigned early_visits;
    int unsigned early_after[$];

    bit late_started;
    bit late_after_sweep;
    int unsigned late_wait;
    longint unsigned late_start;
    int unsigned late_visits;
    int unsigned late_after[$];

    function bit covers(key_t key);
      logic [RowAddrW-1:0] shifted;
      shifted = key[RowAddrW-1:0] >> (wl_bits - group_shift);
      return key[KeyW-1-:DieW] == die && shifted == block;
    endfunction
  endclass

  // One possible content of a set, with the answers it gives to lookups in flight
  class SetState;
    model_entry_t entries[$];
    note_state_e walked[int unsigned];
    guess_t answers[$];

    function SetState copy();
      SetState other = new;
      other.entries = entries;
      other.walked  = walked;
      other.answers = answers;
      return other;
    endfunction

    function bit same(SetState other);
      if (entries.size() != other.entries.size() || answers.size() != other.answers.size() ||
          walked.num() != other.walked.num()) begin
        return 1'b0;
      end
      foreach (entries[i]) if (entries[i] != other.entries[i]) return 1'b0;
      foreach (answers[i]) if (answers[i] != other.answers[i]) return 1'b0;
      foreach (walked[id]) begin
        if (!other.walked.exists(id) || other.walked[id] != walked[id]) return 1'b0;
      end
      return 1'b1;
    endfunction

    function int find(key_t key);
      foreach (entries[i]) if (entries[i].key == key) return i;
      return -1;
    endfunction

    function void invalidate(Note note);
      model_entry_t kept[$];
      foreach (entries[i]) if (!note.covers(entries[i].key)) kept.push_back(entries[i]);
      entries = kept;
    endfunction

    function void lookup(key_t key, int unsigned serial);
      int found;
      model_entry_t entry;
      found = find(key);
      if (found < 0) begin
        answers.push_back('{serial: serial, hit: 1'b0, offsets: '0});
      end else begin
        entry = entries[found];
        entries.delete(found);
        entries.push_front(entry);
        answers.push_back('{serial: serial, hit: 1'b1, offsets: entry.offsets});
      end
    endfunction

    function void update(key_t key, offsets_t offsets);
      int found;
      found = find(key);
      if (found >= 0) entries.delete(found);
      entries.push_front('{key: key, offsets: offsets});
      if (entries.size() > TrackerWays) void'(entries.pop_back());
    endfunction
  endclass

  logic clk = 1'b0;
  logic rst_n;
  always #5 clk = !clk;

  ks_tb_reset u_reset (
      .clk_i (clk),
      .rst_no(rst_n)
  );

  // Tracker and its ports
  trk_cfg_t cfg;
  logic clear;
  logic busy;
  logic lk_valid;
  logic lk_ready;
  trk_lookup_t lk;
  logic ans_valid;
  logic ans_ready;
  trk_answer_t ans;
  logic up_valid;
  logic up_ready;
  trk_update_t up;
  logic hit_pulse;
  logic miss_pulse;
  logic erase_valid;
  logic erase_ready;
  health_erase_t erase;
  logic walk_busy;

  ks_tracker u_dut (
      .clk_i        (clk),
      .rst_ni       (rst_n),
      .cfg_i        (cfg),
      .clear_i      (clear),
      .busy_o       (busy),
      .lk_valid_i   (lk_valid),
      .lk_ready_o   (lk_ready),
      .lk_i         (lk),
      .ans_valid_o  (ans_valid),
      .ans_ready_i  (ans_ready),
      .ans_o        (ans),
      .up_valid_i   (up_valid),
      .up_ready_o   (up_ready),
      .up_i         (up),
      .hit_o        (hit_pulse),
      .miss_o       (miss_pulse),
      .erase_valid_i(erase_valid),
      .erase_ready_o(erase_ready),
      .erase_i      (erase),
      .walk_busy_o  (walk_busy)
  );

  // Test state
  string test_name;
  bit trace;
  longint unsigned cycle_limit;
  int unsigned lk_gap;
  int unsigned up_gap;
  int unsigned erase_gap;
  int unsigned stall;
  int unsigned hits_seen;
  int unsigned misses_seen;
  int unsigned lookups_taken;
  int unsigned updates_taken;
  int unsigned erases_taken;
  int unsigned erases_discarded;
  int unsigned erases_in_pulse;
  longint unsigned erase_taken_at;
  longint unsigned idle_cycles;
  int unsigned walk_high;
  int unsigned last_walk_length;
  int unsigned tag_hits[int unsigned];
  int unsigned tag_misses[int unsigned];

  // Reference model, written from the specification
  SetState possible[int unsigned][$];
  Note notes[int unsigned];
  int unsigned note_serial;
  int unsigned lookup_serial;
  int unsigned widest;
  outstanding_t expected[$];
  longint unsigned history_cycle[$];
  bit history_idle[$];
  int unsigned fastest_answer;
  int unsigned slowest_answer;
  int unsigned busy_left;
  bit hit_pulse_due;
  bit miss_pulse_due;
  bit room_before;

  function automatic key_t model_key(die_t die, row_t row, page_t page_type, int unsigned shift);
    return {die, page_type, row_t'(row >> shift)};
  endfunction

  function automatic int unsigned model_set(key_t key);
    logic [39:0] padded;
    logic [ 9:0] folded;
    padded = 40'(key);
    folded = padded[9:0] ^ padded[19:10] ^ padded[29:20] ^ padded[39:30];
    return int'(folded);
  endfunction

  function automatic void touch_set(int unsigned set);
    SetState blank;
    if (possible.exists(set) && possible[set].size() > 0) return;
    blank = new;
    possible[set].push_back(blank);
  endfunction

  function automatic bit model_holds(int unsigned set, key_t key);
    SetState states[$];
    if (!possible.exists(set)) return 1'b0;
    states = possible[set];
    foreach (states[p]) if (states[p].find(key) >= 0) return 1'b1;
    return 1'b0;
  endfunction

  function automatic int unsigned model_entries();
    int unsigned total = 0;
    foreach (possible[s]) if (possible[s].size() > 0) total += possible[s][0].entries.size();
    return total;
  endfunction

  // Drop every repeated state of a set
  function automatic void merge(int unsigned set);
    SetState states[$];
    SetState kept[$];
    states = possible[set];
    foreach (states[p]) begin
      bit seen = 1'b0;
      foreach (kept[k]) if (kept[k].same(states[p])) seen = 1'b1;
      if (!seen) kept.push_back(states[p]);
    end
    if (kept.size() > widest) widest = kept.size();
    if (kept.size() > MaxStates) begin
      tb_fail($sformatf("model: set %0d has %0d possible states", set, kept.size()));
      kept = kept[0:MaxStates-1];
    end
    possible[set] = kept;
  endfunction

  // Walk state that a note has surely reached on a set
  function automatic note_state_e surest_state(Note note, int unsigned set);
    if (note.late_started && note.late_visits > set) return NotePassed;
    if (note.late_started) return NoteWalking;
    return NoteQueued;
  endfunction

  // Walk state that a note may have reached on a set
  function automatic note_state_e furthest_state(Note note, int unsigned set);
    if (note.early_done) return NoteDone;
    if (note.early_started && note.early_visits + WalkLead > set) return NotePassed;
    if (note.early_started) return NoteWalking;
    return NoteQueued;
  endfunction

  function automatic bit note_touches(Note note, SetState state, key_t key);
    if (note.covers(key)) return 1'b1;
    foreach (state.entries[i]) if (note.covers(state.entries[i].key)) return 1'b1;
    return 1'b0;
  endfunction

  // Split each state of a set on every walk that may have passed it since
  function automatic void advance(int unsigned set, key_t key);
    SetState states[$];
    SetState result[$];
    states = possible[set];
    foreach (states[p]) begin
      SetState branches[$];
      branches.push_back(states[p]);
      foreach (notes[id]) begin
        SetState grown[$];
        int low;
        int high;
        if (!note_touches(notes[id], states[p], key)) continue;
        low  = int'(surest_state(notes[id], set));
        high = int'(furthest_state(notes[id], set));
        foreach (branches[b]) begin
          int now;
          int first;
          int last;
          now   = branches[b].walked.exists(id) ? int'(branches[b].walked[id]) : int'(NoteQueued);
          first = now > low ? now : low;
          last  = high > first ? high : first;
          for (int s = first; s <= last; s++) begin
            SetState child;
            child = s == last ? branches[b] : branches[b].copy();
            if (now < int'(NotePassed) && s >= int'(NotePassed)) child.invalidate(notes[id]);
            child.walked[id] = note_state_e'(s);
            grown.push_back(child);
          end
        end
        branches = grown;
      end
      foreach (branches[b]) result.push_back(branches[b]);
    end
    possible[set] = result;
    merge(set);
  endfunction

  function automatic bit walk_drops(SetState state, key_t key);
    foreach (state.walked[id]) begin
      if (notes.exists(id) && state.walked[id] inside {NoteWalking, NotePassed} &&
          notes[id].covers(key)) begin
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  function automatic int unsigned model_lookup(trk_lookup_t request, int unsigned serial);
    key_t key;
    int unsigned set;
    SetState states[$];
    key = model_key(request.die, request.row, request.page_type, int'(cfg.group_shift));
    set = model_set(key);
    touch_set(set);
    advance(set, key);
    states = possible[set];
    foreach (states[p]) states[p].lookup(key, serial);
    return set;
  endfunction

  function automatic void model_update(trk_update_t request);
    key_t key;
    int unsigned set;
    SetState states[$];
    key = model_key(request.die, request.row, request.page_type, int'(cfg.group_shift));
    set = model_set(key);
    touch_set(set);
    advance(set, key);
    states = possible[set];
    foreach (states[p]) if (!walk_drops(states[p], key)) states[p].update(key, request.offsets);
    merge(set);
  endfunction

  // Keep the states of a set that gave this answer
  function automatic bit model_answer(int unsigned set, int unsigned serial, trk_answer_t answer,
                                      output string choices);
    SetState states[$];
    SetState kept[$];
    choices = "";
    states  = possible[set];
    foreach (states[p]) begin
      guess_t guess;
      guess = states[p].answers.pop_front();
      if (guess.serial != serial) tb_fail($sformatf("model: answer %0d out of order", serial));
      choices = {choices, guess.hit ? $sformatf(" hit %h", guess.offsets) : " miss"};
      if (guess.hit == answer.hit && guess.offsets == answer.offsets) kept.push_back(states[p]);
    end
    if (kept.size() == 0) return 1'b0;
    possible[set] = kept;
    merge(set);
    return 1'b1;
  endfunction

  // Invalidate a note's keys in every state that its walk has not passed yet
  function automatic void retire(int unsigned id);
    foreach (possible[set]) begin
      SetState states[$];
      states = possible[set];
      foreach (states[p]) begin
        if (!(states[p].walked.exists(id) && states[p].walked[id] >= NotePassed)) begin
          states[p].invalidate(notes[id]);
        end
        states[p].walked.delete(id);
      end
      merge(set);
    end
    notes.delete(id);
  endfunction

  // Empty every set, keeping the answers in flight
  function automatic void model_clear();
    foreach (possible[set]) begin
      SetState states[$];
      states = possible[set];
      foreach (states[p]) begin
        states[p].entries.delete();
        states[p].walked.delete();
      end
      merge(set);
    end
    notes.delete();
  endfunction

  function automatic void take_note(health_erase_t request, bit in_clear_pulse);
    Note note;
    note = new;
    note.die = request.die;
    note.block = request.block;
    note.wl_bits = int'(cfg.wl_bits);
    note.group_shift = int'(cfg.group_shift);
    note.taken = cycle;
    foreach (notes[id]) begin
      note.late_after.push_back(id);
      if (notes[id].late_started && !notes[id].early_done) note.early_after.push_back(id);
    end

    // A notification taken in the cycle of the clear pulse may be discarded
    // or kept for a walk after the sweep, so the model allows both
    if (in_clear_pulse) begin
      note.early_done = 1'b1;
      note.late_after_sweep = 1'b1;
    end
    notes[note_serial] = note;
    note_serial++;
    if (trace) begin
      $display("[%0d] erase die %0d block %h, split %0d/%0d%s", cycle, request.die, request.block,
               cfg.wl_bits, cfg.group_shift, in_clear_pulse ? " (clear pulse)" : "");
    end
  endfunction

  // Move the earliest and latest walks on by one cycle
  function automatic void walk_step(bit idle, bit sweep_next);
    int unsigned finished[$];

    // Count the visits of the earliest walks
    foreach (notes[id]) begin
      Note note;
      note = notes[id];
      if (note.early_started && !note.early_done && note.early_start < cycle && idle) begin
        note.early_visits++;
        if (note.early_visits == Sets) note.early_done = 1'b1;
      end
    end

    // Start each earliest walk once the walk before it can have ended
    foreach (notes[id]) begin
      Note note;
      bit free;
      note = notes[id];
      free = 1'b1;
      if (note.early_started || note.early_done) continue;
      foreach (note.early_after[i]) begin
        if (notes.exists(note.early_after[i]) && !notes[note.early_after[i]].early_done) begin
          free = 1'b0;
        end
      end
      if (free) begin
        note.early_started = 1'b1;
        note.early_start   = cycle;
      end
    end

    // Count the visits of the latest walks once their writes are due
    history_cycle.push_back(cycle);
    history_idle.push_back(idle);
    while (history_cycle.size() > 0 && history_cycle[0] + longint'(WalkWriteLag) <= cycle) begin
      longint unsigned visit;
      bit visit_idle;
      visit = history_cycle.pop_front();
      visit_idle = history_idle.pop_front();
      foreach (notes[id]) begin
        Note note;
        note = notes[id];
        if (note.late_started && note.late_start < visit && visit_idle && note.late_visits < Sets)
        begin
          note.late_visits++;
          if (note.late_visits == Sets) finished.push_back(id);
        end
      end
    end
    foreach (finished[i]) retire(finished[i]);

    // Start each latest walk after every earlier one has surely ended
    foreach (notes[id]) begin
      Note note;
      bit free;
      note = notes[id];
      free = 1'b1;
      if (note.late_started || (note.late_after_sweep && sweep_next)) continue;
      foreach (note.late_after[i]) if (notes.exists(note.late_after[i])) free = 1'b0;
      if (free) begin
        note.late_wait++;
        if (note.late_wait >= WalkStartSlack) begin
          note.late_started = 1'b1;
          note.late_start   = cycle;
        end
      end
    end
  endfunction

  // Build a row whose key with this shift falls in the given set
  function automatic trk_update_t make_in_set(int unsigned set, int unsigned shift);
    trk_update_t request;
    row_t shifted;
    key_t key;
    logic [9:0] low;
    request.die = die_t'($urandom);
    request.page_type = page_t'($urandom);
    shifted = row_t'($urandom) & row_t'((32'h1 << (RowAddrW - shift)) - 1) & ~row_t'(10'h3FF);
    key = {request.die, request.page_type, shifted};
    low = 10'(set) ^ 10'(model_set(key));
    shifted = shifted | row_t'(low);
    request.row = row_t'(shifted << shift) | row_t'($urandom & ((32'h1 << shift) - 1));
    for (int unsigned i = 0; i < NumOffsets; i++) request.offsets[i] = offset_t'($urandom);
    return request;
  endfunction

  function automatic trk_update_t random_update();
    trk_update_t request;
    request.die = die_t'($urandom);
    request.row = row_t'($urandom);
    request.page_type = page_t'($urandom);
    for (int unsigned i = 0; i < NumOffsets; i++) request.offsets[i] = offset_t'($urandom);
    return request;
  endfunction

  function automatic trk_update_t new_offsets(trk_update_t request);
    for (int unsigned i = 0; i < NumOffsets; i++) request.offsets[i] = offset_t'($urandom);
    return request;
  endfunction

  function automatic trk_lookup_t lookup_of(trk_update_t request);
    trk_lookup_t lookup;
    lookup.ctx = ctx_t'($urandom);
    lookup.die = request.die;
    lookup.row = request.row;
    lookup.page_type = request.page_type;
    return lookup;
  endfunction

  // Entry of a block under the current split, on any wordline and page type
  function automatic trk_update_t block_entry(die_t die, int unsigned block);
    trk_update_t request;
    request = random_update();
    request.die = die;
    request.row = row_t'(block << cfg.wl_bits) | row_t'($urandom & ((32'h1 << cfg.wl_bits) - 1));
    return request;
  endfunction

  // Entry of a block whose key under the current split falls in the given set
  function automatic bit block_entry_in_set(die_t die, int unsigned block, int unsigned set,
                                            output trk_update_t request);
    int unsigned group_bits;
    int unsigned span;
    int unsigned upper;
    group_bits = int'(cfg.wl_bits) - int'(cfg.group_shift);
    span = group_bits < 10 ? 32'h1 << group_bits : 1024;
    upper = group_bits > 10 ? $urandom & ((32'h1 << group_bits) - 1) & ~32'h3FF : 0;
    request = random_update();
    request.die = die;
    for (int attempt = 0; attempt < 4; attempt++) begin
      request.page_type = page_t'($urandom);
      for (int unsigned low = 0; low < span; low++) begin
        row_t shifted;
        shifted = row_t'((block << group_bits) | upper | low);
        if (model_set({die, request.page_type, shifted}) == set) begin
          request.row = row_t'(shifted << cfg.group_shift) |
              row_t'($urandom & ((32'h1 << cfg.group_shift) - 1));
          return 1'b1;
        end
      end
    end
    return 1'b0;
  endfunction

  function automatic int unsigned block_of(trk_update_t request);
    return int'(32'(request.row) >> cfg.wl_bits);
  endfunction

  function automatic void count_tag(int unsigned tag, bit hit);
    if (!tag_hits.exists(tag)) begin
      tag_hits[tag]   = 0;
      tag_misses[tag] = 0;
    end
    if (hit) tag_hits[tag]++;
    else tag_misses[tag]++;
  endfunction

  function automatic int unsigned hits_of(int unsigned tag);
    return tag_hits.exists(tag) ? tag_hits[tag] : 0;
  endfunction

  function automatic int unsigned misses_of(int unsigned tag);
    return tag_misses.exists(tag) ? tag_misses[tag] : 0;
  endfunction

  function automatic void clear_tags();
    tag_hits.delete();
    tag_misses.delete();
  endfunction

  // Lookup, update and erase drivers. They keep offering through reset, so
  // that the tracker is seen to take nothing while its reset is asserted.
  trk_lookup_t lk_items[$];
  int unsigned lk_tags[$];
  int unsigned lk_tag;
  trk_update_t up_items[$];
  health_erase_t erase_items[$];
  bit flush;

  always @(posedge clk) begin
    if (flush) begin
      lk_valid <= 1'b0;
      up_valid <= 1'b0;
      erase_valid <= 1'b0;
      flush = 1'b0;
    end else begin
      if (!lk_valid || lk_ready) begin
        lk_valid <= 1'b0;
        if (lk_items.size() > 0 && $urandom_range(99) >= lk_gap) begin
          lk <= lk_items.pop_front();
          lk_tag <= lk_tags.pop_front();
          lk_valid <= 1'b1;
        end
      end
      if (!up_valid || up_ready) begin
        up_valid <= 1'b0;
        if (up_items.size() > 0 && $urandom_range(99) >= up_gap) begin
          up <= up_items.pop_front();
          up_valid <= 1'b1;
        end
      end
      if (!erase_valid || erase_ready) begin
        erase_valid <= 1'b0;
        if (erase_items.size() > 0 && $urandom_range(99) >= erase_gap) begin
          erase <= erase_items.pop_front();
          erase_valid <= 1'b1;
        end
      end
    end
  end

  // Answer sink with random backpressure
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) ans_ready <= 1'b0;
    else ans_ready <= $urandom_range(99) >= stall;
  end

  // Monitor: apply every transfer to the model in the order the ports take them
  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (tb_watchdog(cycle_limit)) finish_test();
    if (rst_n) begin
      bit drop;
      bit lookup_taken;
      bit update_taken;
      int unsigned waiting;
      int unsigned unfinished;

      if (busy !== (busy_left > 0)) begin
        tb_fail($sformatf("busy_o %b, expected %b", busy, busy_left > 0));
      end
      if (hit_pulse !== hit_pulse_due || miss_pulse !== miss_pulse_due) begin
        tb_fail($sformatf(
                "hit_o %b miss_o %b, expected %b %b",
                hit_pulse,
                miss_pulse,
                hit_pulse_due,
                miss_pulse_due
                ));
      end
      hit_pulse_due = 1'b0;
      miss_pulse_due = 1'b0;

      // Check the erase port and the walk flag against the notes
      waiting = 0;
      unfinished = 0;
      foreach (notes[id]) begin
        if (!notes[id].early_started && !notes[id].early_done) waiting++;
        if (!notes[id].early_done) unfinished++;
      end
      if (erase_ready === 1'b1 && waiting >= EraseDepth) begin
        tb_fail($sformatf("erase_ready_o high with %0d notifications waiting for a walk", waiting));
      end
      if (erase_ready !== 1'b1 && room_before && notes.num() < EraseDepth) begin
        tb_fail($sformatf("erase_ready_o low with at most %0d notifications held", notes.num()));
      end
      room_before = notes.num() < EraseDepth;
      if (walk_busy !== 1'b1 && unfinished > 0) begin
        tb_fail($sformatf("walk_busy_o low with %0d notifications not yet walked", unfinished));
      end
      if (walk_busy !== 1'b0 && notes.num() == 0) begin
        tb_fail("walk_busy_o high with every walk over");
      end

      // Retire every note when walk_busy_o is low, because every
      // notification taken before then has been walked
      if (walk_busy === 1'b0) begin
        int unsigned done[$];
        done.delete();
        foreach (notes[id]) done.push_back(id);
        foreach (done[i]) retire(done[i]);
      end
      if (walk_busy === 1'b1) begin
        walk_high++;
      end else if (walk_high > 0) begin
        last_walk_length = walk_high;
        walk_high = 0;
        if (trace) $display("[%0d] walk_busy_o fell after %0d cycles", cycle, last_walk_length);
      end

      drop = clear || busy || !cfg.enable;
      lookup_taken = lk_valid && lk_ready;
      update_taken = up_valid && up_ready;
      if (lookup_taken && update_taken) begin
        tb_fail("lookup and update taken in one cycle");
      end
      if (!lookup_taken && !update_taken) idle_cycles++;
      if (lookup_taken) begin
        outstanding_t want;
        lookups_taken++;
        want = '{
            ctx: lk.ctx,
            dropped: drop,
            set: 0,
            serial: lookup_serial,
            taken: cycle,
            tag: lk_tag
        };
        if (!drop) want.set = model_lookup(lk, lookup_serial);
        lookup_serial++;
        expected.push_back(want);
        if (trace) begin
          $display("[%0d] lookup ctx %0d die %0d row %h page %0d set %0d%s", cycle, lk.ctx, lk.die,
                   lk.row, lk.page_type, want.set, drop ? " (dropped)" : "");
        end
      end
      if (update_taken) begin
        updates_taken++;
        if (!drop) model_update(up);
        if (trace) begin
          $display("[%0d] update die %0d row %h page %0d offsets %h%s", cycle, up.die, up.row,
                   up.page_type, up.offsets, drop ? " (dropped)" : "");
        end
      end

      if (ans_valid && ans_ready) begin
        if (expected.size() == 0) begin
          tb_fail($sformatf("answer ctx %0d with no lookup outstanding", ans.ctx));
        end else begin
          outstanding_t want;
          int unsigned latency;
          string choices;
          want = expected.pop_front();
          latency = int'(cycle - want.taken);
          if (latency < fastest_answer) fastest_answer = latency;
          if (latency > slowest_answer) slowest_answer = latency;
          if (latency < AnswerLatency) begin
            tb_fail($sformatf("answer ctx %0d offered %0d cycles after its lookup", ans.ctx,
                              latency));
          end
          if ($isunknown(ans) || ans.ctx !== want.ctx) begin
            tb_fail($sformatf("answer ctx %0d hit %b, expected ctx %0d", ans.ctx, ans.hit,
                              want.ctx));
          end else if (want.dropped) begin
            tb_check(!ans.hit && ans.offsets == '0, $sformatf(
                     "dropped lookup ctx %0d answers miss, saw hit %b offsets %h",
                     ans.ctx,
                     ans.hit,
                     ans.offsets
                     ));
          end else if (model_answer(want.set, want.serial, ans, choices)) begin
            tb_pass("answer");
          end else begin
            tb_fail($sformatf(
                    "answer ctx %0d set %0d taken in cycle %0d: hit %b offsets %h, expected one of%s",
                    ans.ctx,
                    want.set,
                    want.taken,
                    ans.hit,
                    ans.offsets,
                    choices
                    ));
          end
          count_tag(want.tag, ans.hit);
        end
        hit_pulse_due  = ans.hit;
        miss_pulse_due = !ans.hit;
        if (ans.hit) hits_seen++;
        else misses_seen++;
      end

      if (busy_left > 0) busy_left--;
      if (clear && !busy) begin
        model_clear();
        busy_left = ClearCycles;
        if (trace) $display("[%0d] clear", cycle);
      end

      // A notification taken while the sweep runs is discarded
      if (erase_valid && erase_ready) begin
        erases_taken++;
        erase_taken_at = cycle;
        if (busy) begin
          erases_discarded++;
          if (trace) $display("[%0d] erase die %0d block %h discarded", cycle, erase.die, erase.block);
        end else begin
          if (clear) erases_in_pulse++;
          take_note(erase, clear);
        end
      end
      walk_step(!lookup_taken && !update_taken, busy_left > 0);
    end
  end

  // Nothing is taken or answered in reset or in the first cycle after it
  bit first_after_reset;

  always @(posedge clk) begin
    if (!rst_n || first_after_reset) begin
      if (lk_ready !== 1'b0 || up_ready !== 1'b0 || ans_valid !== 1'b0 || erase_ready !== 1'b0) begin
        tb_fail($sformatf(
                "ready or answer valid in %s", rst_n ? "the first cycle after reset" : "reset"));
      end
      if (!rst_n && walk_busy !== 1'b0) tb_fail("walk_busy_o high in reset");
    end else if ($isunknown(
            {busy, lk_ready, up_ready, ans_valid, hit_pulse, miss_pulse, erase_ready, walk_busy}
        )) begin
      tb_fail("control output unknown");
    end
    first_after_reset = 1'b0;
  end

  // Helpers
  task automatic wait_cycles(int unsigned cycles);
    repeat (cycles) @(posedge clk);
  endtask

  task automatic drain(int unsigned limit);
    int unsigned waited = 0;
    while (lk_items.size() > 0 || up_items.size() > 0 || lk_valid || up_valid ||
           expected.size() > 0) begin
      @(posedge clk);
      waited++;
      if (waited == limit) begin
        tb_fail($sformatf(
                "watchdog: %0d lookups, %0d updates and %0d answers left after %0d cycles",
                lk_items.size(),
                up_items.size(),
                expected.size(),
                limit
                ));
        finish_test();
      end
    end
    wait_cycles(2);
    $display("[%0d] drained: %0d checks passed, %0d hits, %0d misses, %0d entries", cycle, passed,
             hits_seen, misses_seen, model_entries());
  endtask

  task automatic wait_idle();
    while (busy_left > 0) @(posedge clk);
    @(posedge clk);
  endtask

  // Wait until every erase is taken and every walk has ended
  task automatic wait_walk(int unsigned limit);
    int unsigned waited = 0;
    while (erase_items.size() > 0 || erase_valid || notes.num() > 0 || walk_busy !== 1'b0) begin
      @(negedge clk);
      waited++;
      if (waited == limit) begin
        tb_fail($sformatf(
                "watchdog: %0d erases waiting, %0d notes held, walk_busy_o %b after %0d cycles",
                erase_items.size() + int'(erase_valid),
                notes.num(),
                walk_busy,
                limit
                ));
        finish_test();
      end
    end
    @(posedge clk);
    @(negedge clk);
    $display("[%0d] walks over: %0d erases taken, %0d discarded, walk_busy_o last high %0d cycles",
             cycle, erases_taken, erases_discarded, last_walk_length);
  endtask

  // Reset for some cycles; with offer set, both ports offer a transfer from
  // inside the reset into the first cycle after it, and with offer_erase the
  // erase port offers reset_erase likewise
  health_erase_t reset_erase;

  task automatic apply_reset(int unsigned cycles, bit offer, bit offer_erase = 1'b0);
    u_reset.enter();
    if (trace) $display("[%0d] reset", cycle);
    lk_items.delete();
    lk_tags.delete();
    up_items.delete();
    erase_items.delete();
    expected.delete();
    possible.delete();
    notes.delete();
    hit_pulse_due = 1'b0;
    miss_pulse_due = 1'b0;
    room_before = 1'b0;
    walk_high = 0;
    flush = 1'b1;
    @(negedge clk);
    if (offer) begin
      lk_items.push_back(lookup_of(random_update()));
      lk_tags.push_back(0);
      up_items.push_back(random_update());
      lk_gap = 0;
      up_gap = 0;
    end
    if (offer_erase) begin
      erase_items.push_back(reset_erase);
      erase_gap = 0;
    end
    repeat (cycles) @(negedge clk);
    busy_left = ResetBusyCycles;
    first_after_reset = 1'b1;
    u_reset.release_now();
  endtask

  task automatic pulse_clear();
    @(negedge clk);
    clear = 1'b1;
    @(negedge clk);
    clear = 1'b0;
  endtask

  task automatic set_split(int unsigned wl_bits, int unsigned group_shift);
    @(negedge clk);
    cfg.wl_bits = SplitW'(wl_bits);
    cfg.group_shift = SplitW'(group_shift);
  endtask

  task automatic set_enable(bit enable);
    @(negedge clk);
    cfg.enable = enable;
  endtask

  task automatic send_update(trk_update_t request);
    up_items.push_back(request);
  endtask

  task automatic send_lookup(trk_update_t request, int unsigned tag = 0);
    lk_items.push_back(lookup_of(request));
    lk_tags.push_back(tag);
  endtask

  task automatic send_erase(die_t die, int unsigned block);
    erase_items.push_back('{die: die, block: BlockW'(block)});
  endtask

  // Offer an erase and wait until the tracker takes it
  task automatic erase_and_wait(die_t die, int unsigned block);
    int unsigned taken_before = erases_taken;
    send_erase(die, block);
    while (erases_taken == taken_before) @(negedge clk);
  endtask

  function automatic void finish_test();
    $display("lookups %0d (%0d hit, %0d miss), updates %0d, erases %0d, model entries %0d",
             lookups_taken, hits_seen, misses_seen, updates_taken, erases_taken, model_entries());
    $display("model: at most %0d possible states of one set", widest);
    tb_finish(test_name);
  endfunction

  // Hits and misses on scattered keys
  task automatic test_basic();
    trk_update_t written[$];
    for (int i = 0; i < 64; i++) begin
      written.push_back(random_update());
      send_update(written[i]);
    end
    drain(2000);
    foreach (written[i]) send_lookup(written[i]);
    for (int i = 0; i < 64; i++) send_lookup(random_update());
    drain(2000);
    tb_check(hits_seen == 64, $sformatf("64 hits on written keys, saw %0d", hits_seen));
  endtask

  // Eviction order in one full set, with lookups changing the order
  task automatic test_lru();
    trk_update_t keys[8];
    int unsigned set = $urandom_range(Sets - 1);
    for (int i = 0; i < 8; i++) keys[i] = make_in_set(set, int'(cfg.group_shift));
    for (int i = 0; i < 4; i++) send_update(keys[i]);
    drain(200);
    send_lookup(keys[0]);
    send_lookup(keys[2]);
    drain(200);
    send_update(keys[4]);
    drain(200);
    tb_check(!model_holds(
             set, model_key(keys[1].die, keys[1].row, keys[1].page_type, int'(cfg.group_shift))
             ), "model evicted the least recently used key");
    for (int i = 0; i < 5; i++) send_lookup(keys[i]);
    drain(200);

    // Overwrite a key in place, then push out the rest one by one
    keys[3] = new_offsets(keys[3]);
    send_update(keys[3]);
    for (int i = 5; i < 8; i++) begin
      send_update(keys[i]);
      for (int j = 0; j < 8; j++) send_lookup(keys[j]);
    end
    drain(500);
    tb_check(hits_seen > 0 && misses_seen > 0, "both hits and misses in the full set");
  endtask

  // Back-to-back transfers on one set: both ports offer every cycle
  task automatic test_same_set();
    trk_update_t keys[6];
    int unsigned set = $urandom_range(Sets - 1);
    stall  = 0;
    lk_gap = 0;
    up_gap = 0;
    for (int i = 0; i < 6; i++) keys[i] = make_in_set(set, int'(cfg.group_shift));
    for (int round = 0; round < 200; round++) begin
      int unsigned pick = $urandom_range(5);
      if ($urandom_range(1) == 1) keys[pick] = new_offsets(keys[pick]);
      send_update(keys[pick]);
      send_lookup(keys[pick]);
      send_lookup(keys[$urandom_range(5)]);
    end
    drain(5000);
  endtask

  // One transfer a cycle with no hazards in the way
  task automatic test_pipeline();
    longint unsigned start;
    longint unsigned taken;
    stall  = 0;
    lk_gap = 0;
    up_gap = 0;
    for (int i = 0; i < 200; i++) send_update(random_update());
    @(posedge clk);
    start = cycle;
    drain(2000);
    taken = cycle - start;
    tb_check(taken <= 210, $sformatf("200 updates in %0d cycles", taken));
    for (int i = 0; i < 200; i++) send_lookup(random_update());
    @(posedge clk);
    start = cycle;
    fastest_answer = '1;
    slowest_answer = 0;
    drain(2000);
    taken = cycle - start;
    tb_check(taken <= 210, $sformatf("200 lookups answered in %0d cycles", taken));
    $display("[%0d] answers offered %0d to %0d cycles after their lookups", cycle, fastest_answer,
             slowest_answer);
    tb_check(fastest_answer == AnswerLatency && slowest_answer == AnswerLatency, $sformatf(
             "every answer offered %0d cycles after its lookup, saw %0d to %0d", AnswerLatency,
             fastest_answer, slowest_answer));
  endtask

  // Row split: bits below GROUP_SHIFT are ignored, WL_BITS moves nothing
  task automatic test_split();
    int unsigned splits[6] [2] = '{'{10, 3}, '{10, 0}, '{23, 23}, '{0, 0}, '{16, 7}, '{12, 12}};
    trk_update_t keys  [$];
    foreach (splits[s]) begin
      int unsigned shift = splits[s][1];
      set_split(splits[s][0], shift);
      keys.delete();
      for (int i = 0; i < 16; i++) begin
        keys.push_back(random_update());
        send_update(keys[i]);
      end
      drain(500);
      foreach (keys[i]) begin
        trk_update_t other = keys[i];

        // Same group, other wordline bits below the shift
        if (shift > 0) other.row = other.row ^ row_t'($urandom_range((1 << shift) - 1));
        send_lookup(other);

        // Neighbouring group and neighbouring block
        other = keys[i];
        if (shift < RowAddrW) other.row = other.row ^ row_t'(1 << shift);
        send_lookup(other);
        other = keys[i];
        other.row = other.row ^ row_t'(1 << splits[s][0]);
        send_lookup(other);
      end
      drain(500);

      // Another block boundary with the same shift finds the same entries
      if (splits[s][0] < RowAddrW - 1 && shift <= splits[s][0]) begin
        set_split(splits[s][0] + 1, shift);
        foreach (keys[i]) send_lookup(keys[i]);
        drain(500);
      end
    end

    // Entries written under one shift, looked up under another
    set_split(10, 3);
    keys.delete();
    for (int i = 0; i < 16; i++) begin
      keys.push_back(random_update());
      send_update(keys[i]);
    end
    drain(500);
    set_split(10, 5);
    foreach (keys[i]) send_lookup(keys[i]);
    drain(500);
    set_split(10, 3);
  endtask

  // TRACKER_CTRL.ENABLE clear: lookups miss, updates dropped, entries kept
  task automatic test_enable();
    trk_update_t keys[$];
    for (int i = 0; i < 32; i++) begin
      keys.push_back(random_update());
      send_update(keys[i]);
    end
    drain(500);
    set_enable(1'b0);
    foreach (keys[i]) begin
      send_lookup(keys[i]);
      send_update(new_offsets(keys[i]));
    end
    for (int i = 0; i < 16; i++) send_update(random_update());
    drain(1000);
    set_enable(1'b1);
    foreach (keys[i]) send_lookup(keys[i]);
    drain(1000);

    // Toggle it under traffic
    for (int i = 0; i < 400; i++) begin
      if ($urandom_range(3) == 0) send_update(keys[$urandom_range(keys.size()-1)]);
      else send_lookup(keys[$urandom_range(keys.size()-1)]);
    end
    for (int i = 0; i < 20; i++) begin
      wait_cycles($urandom_range(1, 30));
      set_enable(1'($urandom_range(1)));
    end
    set_enable(1'b1);
    drain(5000);
  endtask

  // Clear with traffic before, during and right after the sweep
  task automatic test_clear();
    trk_update_t keys[$];
    for (int i = 0; i < 200; i++) begin
      keys.push_back(random_update());
      send_update(keys[i]);
    end
    drain(1000);
    foreach (keys[i]) begin
      send_lookup(keys[i]);
      if (i % 5 == 0) send_update(new_offsets(keys[i]));
    end
    wait_cycles(40);
    pulse_clear();
    wait_cycles(300);

    // A second pulse while busy changes nothing
    pulse_clear();
    drain(5000);
    foreach (keys[i]) if (i < 64) send_update(keys[i]);
    for (int i = 0; i < 64; i++) send_lookup(keys[i]);
    wait_idle();
    drain(5000);
    foreach (keys[i]) send_lookup(keys[i]);
    drain(5000);
    tb_check(model_entries() == 0, "table empty after the clear");
    for (int i = 0; i < 8; i++) send_update(keys[i]);
    for (int i = 0; i < 8; i++) send_lookup(keys[i]);
    drain(500);
  endtask

  // Long stalls on the answer port
  task automatic test_backpressure();
    trk_update_t keys[$];
    int unsigned set = $urandom_range(Sets - 1);
    stall = 85;
    for (int i = 0; i < 12; i++) keys.push_back(make_in_set(set, int'(cfg.group_shift)));
    for (int i = 0; i < 24; i++) keys.push_back(random_update());
    for (int i = 0; i < 1500; i++) begin
      int unsigned pick = $urandom_range(keys.size() - 1);
      if ($urandom_range(3) == 0) send_update(new_offsets(keys[pick]));
      else send_lookup(keys[pick]);
    end
    drain(60000);
    stall = 100;
    for (int i = 0; i < 10; i++) send_lookup(keys[i]);
    wait_cycles(200);
    tb_check(expected.size() > 0 && expected.size() < 10, $sformatf(
             "lookups held back while answers wait, %0d of 10 taken", expected.size()));
    for (int i = 0; i < 10; i++) send_update(new_offsets(keys[i]));
    wait_cycles(100);
    tb_check(up_items.size() == 0 && !up_valid, "updates taken while answers wait");
    stall = 0;
    drain(500);
  endtask

  // Updates offered while lookups wait on a full answer queue. The grant is
  // then with the update port, so each update must be taken in the first
  // cycle that it is offered.
  task automatic test_credit_grant();
    trk_update_t keys[$];
    int unsigned ready_cycles = 0;
    int unsigned waits = 0;
    for (int i = 0; i < 12; i++) keys.push_back(random_update());
    stall  = 100;
    lk_gap = 0;
    up_gap = 0;
    for (int i = 0; i < 8; i++) send_lookup(keys[i]);
    wait_cycles(60);
    tb_check(expected.size() == 4 && lk_valid && !lk_ready, $sformatf(
             "four answers held and a lookup waiting, %0d held", expected.size()));

    // Sample the update port while no update is offered
    repeat (20) begin
      @(negedge clk);
      if (up_ready) ready_cycles++;
    end
    $display("[%0d] up_ready_o high in %0d of 20 cycles with lookups held back", cycle,
             ready_cycles);
    tb_check(ready_cycles == 20, $sformatf(
             "grant with the update port while lookups wait on answers, ready in %0d of 20 cycles",
             ready_cycles));

    // Offer updates one at a time and count the cycles each waits
    for (int i = 8; i < 12; i++) begin
      int unsigned wait_now = 0;
      @(negedge clk);
      send_update(keys[i]);
      @(negedge clk);
      while (up_valid) begin
        if (!up_ready) wait_now++;
        @(negedge clk);
      end
      $display("[%0d] update %0d taken after %0d wait cycles", cycle, i - 8, wait_now);
      waits += wait_now;
      repeat (3) @(negedge clk);
    end
    tb_check(waits == 0, $sformatf(
             "four updates taken in their first offered cycle, %0d wait cycles in all", waits));
    tb_check(lk_valid && !lk_ready, "lookups still held back");
    stall = 0;
    drain(500);
    foreach (keys[i]) send_lookup(keys[i]);
    drain(500);
  endtask

  // Reset in mid-traffic and a transfer in the first cycle after it
  task automatic test_reset();
    trk_update_t keys[$];
    for (int i = 0; i < 40; i++) keys.push_back(random_update());
    for (int round = 0; round < 6; round++) begin
      stall = $urandom_range(60);
      foreach (keys[i]) begin
        send_update(keys[i]);
        send_lookup(keys[i]);
      end
      wait_cycles($urandom_range(5, 60));
      apply_reset($urandom_range(1, 4), 1'b1);
      lk_gap = 20;
      up_gap = 20;
      wait_cycles($urandom_range(0, 1200));
      drain(3000);
      wait_idle();
      foreach (keys[i]) send_lookup(keys[i]);
      drain(3000);
    end
    tb_check(hits_seen > 0, "entries written after a reset hit");
  endtask

  // Entries written before a reset are gone after it, whatever the RAM held
  task automatic test_init();
    trk_update_t keys[$];
    for (int i = 0; i < 300; i++) begin
      keys.push_back(random_update());
      send_update(keys[i]);
    end
    drain(1000);
    foreach (keys[i]) send_lookup(keys[i]);
    drain(1000);
    tb_check(hits_seen == 300, $sformatf("300 hits before reset, saw %0d", hits_seen));
    apply_reset(3, 1'b0);
    wait_idle();
    hits_seen = 0;
    foreach (keys[i]) send_lookup(keys[i]);
    for (int i = 0; i < 300; i++) send_lookup(random_update());
    drain(2000);
    tb_check(hits_seen == 0, $sformatf("no hit after reset, saw %0d", hits_seen));
  endtask

  // Everything at once on a small key pool
  task automatic test_random();
    trk_update_t keys[$];
    int unsigned sets[4];
    foreach (sets[s]) sets[s] = $urandom_range(Sets - 1);
    for (int i = 0; i < 24; i++) keys.push_back(make_in_set(sets[i%4], int'(cfg.group_shift)));
    for (int i = 0; i < 24; i++) keys.push_back(random_update());
    for (int phase = 0; phase < 12; phase++) begin
      stall  = $urandom_range(3) == 0 ? $urandom_range(90) : $urandom_range(20);
      lk_gap = $urandom_range(50);
      up_gap = $urandom_range(50);
      for (int i = 0; i < 600; i++) begin
        int unsigned pick = $urandom_range(keys.size() - 1);
        if ($urandom_range(2) == 0) begin
          keys[pick] = new_offsets(keys[pick]);
          send_update(keys[pick]);
        end else begin
          send_lookup(keys[pick]);
        end
      end
      case ($urandom_range(
          5
      ))
        0: begin
          wait_cycles($urandom_range(200));
          pulse_clear();
        end
        1: begin
          wait_cycles($urandom_range(200));
          set_enable(1'b0);
          wait_cycles($urandom_range(100));
          set_enable(1'b1);
        end
        2: begin
          wait_cycles($urandom_range(300));
          apply_reset($urandom_range(1, 3), 1'($urandom_range(1)));
        end
        default: ;
      endcase
      drain(100000);
      $display("[%0d] phase %0d done: %0d answers checked, %0d hits, %0d misses", cycle, phase,
               passed, hits_seen, misses_seen);
    end
  endtask

  // Entries of one block on many wordline groups and page types, erased with
  // the ports idle, next to neighbouring blocks and dies that must survive
  task automatic test_erase_basic();
    die_t die;
    int unsigned block;
    int unsigned empty_block;
    trk_update_t erased[$];
    trk_update_t kept[$];
    die = die_t'($urandom);
    block = $urandom_range(1, (1 << (RowAddrW - 10)) - 2);
    for (int i = 0; i < 24; i++) begin
      erased.push_back(block_entry(die, block));
      erased[i].page_type = page_t'(i);
    end
    for (int i = 0; i < 6; i++) begin
      kept.push_back(block_entry(die, block + 1));
      kept.push_back(block_entry(die, block - 1));
      kept.push_back(block_entry(die_t'(die + die_t'(1)), block));
      kept.push_back(random_update());
    end

    // Write both groups and see them hit
    foreach (erased[i]) send_update(erased[i]);
    foreach (kept[i]) send_update(kept[i]);
    drain(2000);
    foreach (erased[i]) send_lookup(erased[i], 1);
    foreach (kept[i]) send_lookup(kept[i], 2);
    drain(2000);
    tb_check(misses_of(1) == 0 && misses_of(2) == 0, "every entry hits before the erase");

    // Erase with the ports idle and time the walk
    clear_tags();
    erase_and_wait(die, block);
    wait_walk(4 * Sets);
    $display("[%0d] walk with idle ports: walk_busy_o high for %0d cycles, allowed %0d to %0d",
             cycle, last_walk_length, WalkShortest, WalkLongest);
    tb_check(last_walk_length >= WalkShortest && last_walk_length <= WalkLongest, $sformatf(
             "walk of %0d cycles within %0d to %0d", last_walk_length, WalkShortest, WalkLongest));

    // Look everything up after the walk
    foreach (erased[i]) send_lookup(erased[i], 1);
    foreach (kept[i]) send_lookup(kept[i], 2);
    drain(2000);
    $display("[%0d] after the walk: erased block %0d hits %0d misses, others %0d hits %0d misses",
             cycle, hits_of(1), misses_of(1), hits_of(2), misses_of(2));
    tb_check(hits_of(1) == 0, "no entry of the erased block survives the walk");
    tb_check(misses_of(2) == 0, "entries of other blocks and dies survive the walk");

    // Write the erased block again and erase a block that holds nothing
    clear_tags();
    for (int i = 0; i < 8; i++) begin
      erased[i] = new_offsets(erased[i]);
      send_update(erased[i]);
    end
    drain(500);
    empty_block = block + 7;
    erase_and_wait(die, empty_block);
    wait_walk(4 * Sets);
    for (int i = 0; i < 8; i++) send_lookup(erased[i], 3);
    foreach (kept[i]) send_lookup(kept[i], 3);
    drain(2000);
    tb_check(misses_of(3) == 0, "an erase of an empty block leaves every entry");

    // Erase while TRACKER_CTRL.ENABLE is clear
    clear_tags();
    set_enable(1'b0);
    erase_and_wait(die_t'(die + die_t'(1)), block);
    wait_walk(4 * Sets);
    set_enable(1'b1);
    foreach (kept[i]) send_lookup(kept[i], 4);
    drain(2000);
    tb_check(hits_of(4) == 3 * kept.size() / 4, $sformatf(
             "the walk runs with the tracker disabled, %0d of %0d entries left", hits_of(4),
             3 * kept.size() / 4));
  endtask

  // Lookups and updates of the erased block and of others while the walk runs
  task automatic test_erase_during_walk();
    die_t die;
    int unsigned block;
    int unsigned rounds = 0;
    longint unsigned taken_at;
    trk_update_t erased[$];
    trk_update_t others[$];
    die = die_t'($urandom);
    block = $urandom_range(1, (1 << (RowAddrW - 10)) - 2);
    for (int i = 0; i < 32; i++) erased.push_back(block_entry(die, block));
    for (int i = 0; i < 8; i++) begin
      others.push_back(block_entry(die, block + 1));
      others.push_back(block_entry(die_t'(die ^ die_t'(1)), block));
      others.push_back(random_update());
      others.push_back(random_update());
    end
    foreach (erased[i]) send_update(erased[i]);
    foreach (others[i]) send_update(others[i]);
    drain(2000);

    // Start the walk, then keep both ports busy until it ends
    erase_and_wait(die, block);
    taken_at = erase_taken_at;
    wait_cycles(WalkStartSlack + 2);
    stall  = 30;
    lk_gap = 30;
    up_gap = 40;
    while (walk_busy) begin
      repeat (24) begin
        int unsigned pick;
        case ($urandom_range(3))
          0: send_lookup(erased[$urandom_range(erased.size() - 1)], 3);
          1: send_lookup(others[$urandom_range(others.size() - 1)], 4);

          // Updates of the erased block come only in the first half of the
          // walk, so that every one of them must be dropped
          2: begin
            if (cycle < taken_at + 64'(Sets / 2)) begin
              send_update(new_offsets(erased[$urandom_range(erased.size() - 1)]));
            end
          end
          default: begin
            pick = $urandom_range(others.size() - 1);
            others[pick] = new_offsets(others[pick]);
            send_update(others[pick]);
          end
        endcase
      end
      drain(5000);
      rounds++;
    end
    $display("[%0d] walk ran through %0d rounds: erased block %0d hits %0d misses, others %0d hits %0d misses",
             cycle, rounds, hits_of(3), misses_of(3), hits_of(4), misses_of(4));
    tb_check(hits_of(3) > 0 && misses_of(3) > 0,
             "lookups of the erased block both hit and missed during the walk");
    tb_check(misses_of(4) == 0, "lookups of other blocks hit during the walk");
    wait_walk(4 * Sets);

    // Look everything up after the walk
    stall  = 20;
    lk_gap = 20;
    up_gap = 20;
    foreach (erased[i]) send_lookup(erased[i], 5);
    foreach (others[i]) send_lookup(others[i], 6);
    drain(2000);
    $display("[%0d] after the walk: erased block %0d hits, others %0d misses", cycle, hits_of(5),
             misses_of(6));
    tb_check(hits_of(5) == 0, "updates of the erased block during the walk were dropped");
    tb_check(misses_of(6) == 0, "updates of other blocks during the walk were kept");

    // Write the erased block after the walk
    for (int i = 0; i < 8; i++) begin
      erased[i] = new_offsets(erased[i]);
      send_update(erased[i]);
    end
    drain(1000);
    for (int i = 0; i < 8; i++) send_lookup(erased[i], 7);
    drain(1000);
    tb_check(misses_of(7) == 0, "the erased block is written again after the walk");
  endtask

  // Notifications queued behind a running walk are served by one more walk
  task automatic test_erase_multi();
    die_t dies[5];
    int unsigned blocks[5];
    int unsigned last_sets[4] = '{Sets - 1, Sets - 2, Sets - 9, Sets - 24};
    longint unsigned start;
    trk_update_t late_keys[$];
    trk_update_t keys[$];
    set_split(14, 4);
    for (int b = 0; b < 5; b++) begin
      dies[b]   = die_t'($urandom);
      blocks[b] = ($urandom_range((1 << (RowAddrW - 14)) - 1) & ~32'h7) | b;
      for (int i = 0; i < 6; i++) keys.push_back(block_entry(dies[b], blocks[b]));
    end
    for (int b = 1; b < 5; b++) begin
      foreach (last_sets[s]) begin
        trk_update_t entry;
        if (block_entry_in_set(dies[b], blocks[b], last_sets[s], entry)) begin
          late_keys.push_back(entry);
          keys.push_back(entry);
        end
      end
    end
    tb_check(late_keys.size() == 16, $sformatf("16 keys in the last sets, built %0d",
                                               late_keys.size()));
    foreach (keys[i]) send_update(keys[i]);
    drain(2000);

    // Start one walk, then queue four more notifications behind it
    erase_and_wait(dies[0], blocks[0]);
    start = erase_taken_at;
    wait_cycles(WalkStartSlack + 4);
    for (int b = 1; b < 5; b++) erase_and_wait(dies[b], blocks[b]);
    $display("[%0d] four notifications taken %0d cycles into the first walk", cycle,
             erase_taken_at - start);

    // Once the first walk has surely ended, the second cannot have reached
    // the last sets yet
    while (cycle < start + 64'(WalkLongest + 40)) @(negedge clk);
    tb_check(walk_busy === 1'b1, "a second walk runs for the later notifications");
    foreach (late_keys[i]) send_lookup(late_keys[i], 1);
    drain(500);
    tb_check(misses_of(1) == 0, $sformatf(
             "keys of notifications taken during the first walk survive it, %0d of %0d hit",
             hits_of(1), late_keys.size()));

    // Wait for both walks and look every key up
    wait_walk(4 * Sets);
    $display("[%0d] five notifications kept walk_busy_o high for %0d cycles", cycle,
             last_walk_length);
    tb_check(last_walk_length >= 2 * WalkShortest && last_walk_length <= 2 * WalkLongest + 64,
             $sformatf("two walks serve five notifications, %0d cycles", last_walk_length));
    foreach (keys[i]) send_lookup(keys[i], 2);
    drain(2000);
    tb_check(hits_of(2) == 0, "no key of the five erased blocks survives");
    set_split(10, 3);
  endtask

  // Fill the erase queue while lookups and updates leave the walk no cycle
  task automatic test_erase_full();
    die_t dies[12];
    int unsigned blocks[12];
    int unsigned taken_before;
    int unsigned held;
    int unsigned ready_cycles = 0;
    longint unsigned idle_before;
    trk_update_t keys[$];
    trk_update_t erased[$];
    for (int i = 0; i < 32; i++) keys.push_back(random_update());
    for (int b = 0; b < 12; b++) begin
      dies[b]   = die_t'($urandom);
      blocks[b] = ($urandom_range((1 << (RowAddrW - 10)) - 1) & ~32'hF) | b;
      for (int i = 0; i < 3; i++) erased.push_back(block_entry(dies[b], blocks[b]));
    end
    foreach (keys[i]) send_update(keys[i]);
    foreach (erased[i]) send_update(erased[i]);
    drain(2000);

    // Offer a transfer on both ports in every cycle
    stall  = 0;
    lk_gap = 0;
    up_gap = 0;
    for (int i = 0; i < 3000; i++) begin
      int unsigned pick = $urandom_range(keys.size() - 1);
      if ($urandom_range(1) == 0) send_lookup(keys[pick], 1);
      else send_lookup(erased[$urandom_range(erased.size() - 1)], 1);

      // Updates of erased blocks are dropped while their walk runs, and
      // written and later walked while they wait
      if ($urandom_range(3) == 0) begin
        send_update(new_offsets(erased[$urandom_range(erased.size() - 1)]));
      end else begin
        keys[pick] = new_offsets(keys[pick]);
        send_update(keys[pick]);
      end
    end
    wait_cycles(20);

    // Offer twelve erases back to back
    taken_before = erases_taken;
    idle_before = idle_cycles;
    erase_gap = 0;
    for (int b = 0; b < 12; b++) send_erase(dies[b], blocks[b]);
    wait_cycles(400);
    held = erases_taken - taken_before;
    repeat (200) begin
      @(negedge clk);
      if (erase_ready) ready_cycles++;
    end
    $display("[%0d] queue took %0d notifications with %0d free cycles for the walk; erase_ready_o high in %0d of 200 cycles",
             cycle, held, idle_cycles - idle_before, ready_cycles);
    tb_check(held == EraseDepth || held == EraseDepth + 1, $sformatf(
             "eight notifications queued, with or without the one being walked, took %0d", held));
    tb_check(ready_cycles == 0 && erase_valid, "erase_ready_o low while the queue is full");
    tb_check(lk_items.size() > 0 && up_items.size() > 0, "both ports still busy");

    // Let the walks run
    drain(20000);
    wait_walk(8 * Sets);
    tb_check(erases_taken - taken_before == 12, $sformatf("all twelve erases taken, %0d",
                                                    erases_taken - taken_before));
    stall  = 20;
    lk_gap = 20;
    up_gap = 20;
    foreach (erased[i]) send_lookup(erased[i], 2);
    drain(2000);
    tb_check(hits_of(2) == 0, "no key of the twelve erased blocks survives");
  endtask

  // Write a block at three splits, erase it under one and check which rows go
  task automatic split_round(die_t die, int unsigned block, trk_update_t rows[3][8],
                             int unsigned write_wl, int unsigned erase_wl,
                             int unsigned erase_shift, int unsigned after_wl,
                             int unsigned after_shift, int unsigned gone);
    set_split(write_wl, 3);
    foreach (rows[g, i]) send_update(rows[g][i]);
    drain(500);
    set_split(erase_wl, erase_shift);
    erase_and_wait(die, block);
    set_split(after_wl, after_shift);
    wait_walk(4 * Sets);
    set_split(write_wl, 3);
    clear_tags();
    foreach (rows[g, i]) send_lookup(rows[g][i], g);
    drain(1000);
    $display("[%0d] erase under %0d/%0d with %0d/%0d during the walk: hits %0d %0d %0d of 8",
             cycle, erase_wl, erase_shift, after_wl, after_shift, hits_of(0), hits_of(1),
             hits_of(2));
    for (int g = 0; g < 3; g++) begin
      if (g == gone) tb_check(hits_of(g) == 0, $sformatf("rows of group %0d erased", g));
      else tb_check(misses_of(g) == 0, $sformatf("rows of group %0d kept", g));
    end
  endtask

  // Notifications keep the split of the cycle in which they were taken
  task automatic test_erase_split();
    die_t die;
    int unsigned block;
    trk_update_t rows[3][8];
    die   = die_t'($urandom);
    block = $urandom_range(1, (1 << (RowAddrW - 12)) - 1);

    // Build rows whose block is the erased one at WL_BITS 10, 12 and 8
    set_split(10, 3);
    for (int i = 0; i < 8; i++) begin
      rows[0][i] = random_update();
      rows[0][i].die = die;
      rows[0][i].row = row_t'(block << 10) | row_t'($urandom_range(1023));
      rows[1][i] = rows[0][i];
      rows[1][i].row = row_t'(block << 12) | row_t'($urandom_range(4095));
      rows[2][i] = rows[0][i];
      rows[2][i].row = row_t'(block << 8) | row_t'($urandom_range(255));
    end

    split_round(die, block, rows, 10, 10, 3, 12, 3, 0);
    split_round(die, block, rows, 12, 12, 3, 10, 3, 1);
    split_round(die, block, rows, 10, 10, 3, 10, 5, 0);

    // Keys written with a shift of 3 and matched with a shift of 5 lose the
    // rows whose bits 23 to 8 equal the block
    split_round(die, block, rows, 10, 10, 5, 10, 3, 2);
    set_split(10, 3);
  endtask

  // Clear pulses against walks and queued notifications
  task automatic test_erase_clear();
    die_t dies[4];
    int unsigned blocks[4];
    int unsigned discarded;
    string outcome;
    trk_update_t erased[4][6];
    trk_update_t others[$];
    for (int b = 0; b < 4; b++) begin
      dies[b]   = die_t'($urandom);
      blocks[b] = ($urandom_range((1 << (RowAddrW - 10)) - 1) & ~32'h3) | b;
      for (int i = 0; i < 6; i++) erased[b][i] = block_entry(dies[b], blocks[b]);
    end
    for (int i = 0; i < 16; i++) others.push_back(random_update());

    // Clear in the middle of a walk
    foreach (erased[b, i]) send_update(erased[b][i]);
    foreach (others[i]) send_update(others[i]);
    drain(1000);
    erase_and_wait(dies[0], blocks[0]);
    wait_cycles(300);
    tb_check(walk_busy === 1'b1, "walk runs before the clear");
    pulse_clear();
    @(negedge clk);
    tb_check(walk_busy === 1'b0, "walk_busy_o low after the clear");
    wait_idle();
    clear_tags();
    for (int i = 0; i < 6; i++) begin
      erased[0][i] = new_offsets(erased[0][i]);
      send_update(erased[0][i]);
    end
    drain(1000);
    for (int i = 0; i < 6; i++) send_lookup(erased[0][i], 1);
    drain(1000);
    wait_cycles(2 * Sets);
    for (int i = 0; i < 6; i++) send_lookup(erased[0][i], 1);
    drain(1000);
    tb_check(misses_of(1) == 0, "the clear ends the walk, so later entries of its block stay");

    // Clear with notifications queued behind a walk held by traffic
    foreach (erased[b, i]) send_update(erased[b][i]);
    drain(1000);
    stall  = 0;
    lk_gap = 0;
    up_gap = 0;
    for (int i = 0; i < 600; i++) begin
      send_lookup(others[$urandom_range(others.size() - 1)], 0);
      send_update(new_offsets(others[$urandom_range(others.size() - 1)]));
    end
    wait_cycles(20);
    for (int b = 1; b < 4; b++) send_erase(dies[b], blocks[b]);
    wait_cycles(40);
    tb_check(walk_busy === 1'b1 && erase_items.size() == 0, "three notifications held");
    pulse_clear();
    drain(5000);
    wait_idle();
    tb_check(walk_busy === 1'b0, "the clear empties the queue");
    clear_tags();
    for (int b = 1; b < 4; b++) begin
      for (int i = 0; i < 6; i++) send_update(erased[b][i]);
    end
    drain(1000);
    wait_cycles(3 * Sets);
    for (int b = 1; b < 4; b++) begin
      for (int i = 0; i < 6; i++) send_lookup(erased[b][i], 2);
    end
    stall  = 20;
    lk_gap = 20;
    up_gap = 20;
    drain(1000);
    tb_check(misses_of(2) == 0, "notifications queued before the clear are not walked after it");

    // Offer notifications while the sweep runs, then pulse again
    discarded = erases_discarded;
    pulse_clear();
    wait_cycles(5);
    erase_gap = 30;
    for (int b = 0; b < 4; b++) send_erase(dies[b], blocks[b]);
    wait_cycles(300);
    pulse_clear();
    wait_idle();
    tb_check(erases_discarded - discarded == 4, $sformatf(
             "four notifications taken during the sweep, %0d", erases_discarded - discarded));
    tb_check(walk_busy === 1'b0, "no walk for notifications taken during the sweep");
    clear_tags();
    foreach (erased[b, i]) send_update(erased[b][i]);
    drain(1000);
    wait_cycles(2 * Sets);
    foreach (erased[b, i]) send_lookup(erased[b][i], 3);
    drain(1000);
    tb_check(misses_of(3) == 0, "notifications taken during the sweep are discarded");

    // Take a notification in the cycle of the pulse
    @(negedge clk);
    erase_gap = 0;
    send_erase(dies[2], blocks[2]);
    @(posedge clk);
    @(negedge clk);
    clear = 1'b1;
    @(negedge clk);
    clear = 1'b0;
    tb_check(erases_in_pulse == 1, "an erase taken in the cycle of the clear pulse");
    wait_idle();
    @(negedge clk);
    outcome = walk_busy ? "kept for a walk after the sweep" : "discarded";
    $display("[%0d] a notification taken with the clear pulse was %s", cycle, outcome);
    for (int i = 0; i < 6; i++) send_update(erased[2][i]);
    drain(1000);
    for (int i = 0; i < 6; i++) send_lookup(erased[2][i], 4);
    drain(1000);
    wait_walk(4 * Sets);
    foreach (erased[b, i]) send_update(erased[b][i]);
    drain(1000);
    foreach (erased[b, i]) send_lookup(erased[b][i], 5);
    drain(1000);
    tb_check(misses_of(5) == 0, "entries written after every walk has ended stay");
  endtask

  // Reset in the middle of a walk, with an erase offered through it
  task automatic test_erase_reset();
    for (int round = 0; round < 5; round++) begin
      die_t die;
      int unsigned block;
      int unsigned discarded;
      trk_update_t erased[$];
      trk_update_t others[$];
      die   = die_t'($urandom);
      block = $urandom_range(1, (1 << (RowAddrW - 10)) - 2);
      for (int i = 0; i < 8; i++) begin
        erased.push_back(block_entry(die, block));
        others.push_back(random_update());
      end
      foreach (erased[i]) send_update(erased[i]);
      foreach (others[i]) send_update(others[i]);
      drain(1000);

      // Start a walk, sometimes queue another behind it, and add traffic
      erase_and_wait(die, block);
      if (round % 2 == 1) erase_and_wait(die_t'(die + die_t'(1)), block);
      stall = $urandom_range(40);
      for (int i = 0; i < 40; i++) begin
        send_lookup(erased[$urandom_range(7)], 0);
        send_lookup(others[$urandom_range(7)], 0);
        send_update(new_offsets(others[$urandom_range(7)]));
      end
      wait_cycles($urandom_range(20, 700));
      tb_check(walk_busy === 1'b1, $sformatf("round %0d: reset while the walk runs", round));

      // Offer an erase of the same block from inside the reset
      discarded = erases_discarded;
      reset_erase = '{die: die, block: BlockW'(block)};
      apply_reset($urandom_range(1, 4), 1'b1, 1'b1);
      lk_gap = 20;
      up_gap = 20;
      wait_idle();
      drain(3000);
      tb_check(erases_discarded - discarded == 1,
               "the erase offered through reset is taken during the sweep and discarded");
      tb_check(walk_busy === 1'b0 && notes.num() == 0, "no walk after reset");

      // Write the block again after reset
      clear_tags();
      foreach (erased[i]) send_update(erased[i]);
      drain(1000);
      wait_cycles(2 * Sets);
      foreach (erased[i]) send_lookup(erased[i], 1);
      drain(1000);
      tb_check(misses_of(1) == 0, $sformatf("round %0d: entries written after reset hit", round));

      // Erase it again after the sweep
      erase_and_wait(die, block);
      wait_walk(4 * Sets);
      foreach (erased[i]) send_lookup(erased[i], 2);
      drain(1000);
      tb_check(hits_of(2) == 0, $sformatf("round %0d: an erase after reset is walked", round));
    end
  endtask

  // Transfers on the sets that the walk is visiting
  task automatic test_erase_hazard();
    die_t die;
    int unsigned block;
    trk_update_t erased[Sets][2];
    trk_update_t others[Sets][2];
    set_split(13, 3);
    die   = die_t'($urandom);
    block = $urandom_range((1 << (RowAddrW - 13)) - 1);
    for (int unsigned set = 0; set < Sets; set++) begin
      for (int i = 0; i < 2; i++) begin
        void'(block_entry_in_set(die, block, set, erased[set][i]));
        others[set][i] = make_in_set(set, int'(cfg.group_shift));
      end
    end

    for (int walk = 0; walk < 3; walk++) begin
      longint unsigned idle_at_start;
      int unsigned near_misses = 0;

      // Fill every set with two keys of the block and two others
      stall  = 0;
      lk_gap = 0;
      up_gap = 0;
      foreach (erased[set, i]) send_update(erased[set][i]);
      foreach (others[set, i]) send_update(others[set][i]);
      drain(20000);

      // Aim each transfer at a set just behind or ahead of the walk
      stall  = 10 + 20 * walk;
      lk_gap = 40;
      up_gap = 40;
      clear_tags();
      erase_and_wait(die, block);
      idle_at_start = idle_cycles;
      while (walk_busy === 1'b1) begin
        int unsigned reach;
        int unsigned set;
        @(negedge clk);
        reach = int'(idle_cycles - idle_at_start);
        set = reach + $urandom_range(4) < 1 ? 0 : reach + $urandom_range(4) - 1;
        if (set >= Sets) set = Sets - 1;
        if (lk_items.size() == 0) begin
          if ($urandom_range(1) == 0) send_lookup(erased[set][$urandom_range(1)], 1);
          else send_lookup(others[set][$urandom_range(1)], 2);
        end
        if (up_items.size() == 0) begin
          case ($urandom_range(2))
            0: begin
              if (reach + 64 < Sets) send_update(new_offsets(erased[set][$urandom_range(1)]));
            end
            1: begin
              int unsigned pick = $urandom_range(1);
              others[set][pick] = new_offsets(others[set][pick]);
              send_update(others[set][pick]);
            end
            default: send_update(make_in_set(set, int'(cfg.group_shift)));
          endcase
        end
      end
      drain(5000);
      wait_walk(4 * Sets);
      $display("[%0d] walk %0d: lookups near it, erased block %0d hits %0d misses, others %0d hits %0d misses",
               cycle, walk, hits_of(1), misses_of(1), hits_of(2), misses_of(2));

      // Look every key of the block up
      clear_tags();
      foreach (erased[set, i]) send_lookup(erased[set][i], 3);
      drain(20000);
      tb_check(hits_of(3) == 0, $sformatf("walk %0d: no key of the block left, %0d hit", walk,
                                          hits_of(3)));
    end
    set_split(10, 3);
  endtask

  // Everything at once on a few sets, against the model
  task automatic test_erase_random();
    die_t dies[3];
    int unsigned blocks[3][2];
    int unsigned sets[4];
    trk_update_t keys[$];
    set_split(13, 3);
    foreach (sets[s]) sets[s] = $urandom_range(Sets - 1);
    foreach (dies[d]) begin
      dies[d] = die_t'($urandom);
      for (int b = 0; b < 2; b++) blocks[d][b] = $urandom_range((1 << (RowAddrW - 13)) - 1);
    end
    foreach (blocks[d, b]) begin
      for (int i = 0; i < 6; i++) begin
        trk_update_t entry;
        if (block_entry_in_set(dies[d], blocks[d][b], sets[$urandom_range(3)], entry)) begin
          keys.push_back(entry);
        end
      end
    end
    for (int i = 0; i < 12; i++) keys.push_back(make_in_set(sets[i%4], int'(cfg.group_shift)));
    tb_check(keys.size() == 48, $sformatf("48 keys on four sets, built %0d", keys.size()));

    for (int phase = 0; phase < 12; phase++) begin
      int unsigned erase_rate;
      stall = $urandom_range(3) == 0 ? $urandom_range(90) : $urandom_range(20);
      lk_gap = $urandom_range(50);
      up_gap = $urandom_range(50);
      erase_gap = $urandom_range(60);
      erase_rate = $urandom_range(2) * 15;
      for (int i = 0; i < 600; i++) begin
        int unsigned pick = $urandom_range(keys.size() - 1);
        int unsigned draw = $urandom_range(999);
        if (draw < erase_rate) begin
          send_erase(keys[pick].die, block_of(keys[pick]));
        end else if (draw < erase_rate + 3) begin
          send_erase(die_t'($urandom), $urandom_range((1 << (RowAddrW - 14)) - 1));
        end else if (draw < 450) begin
          keys[pick] = new_offsets(keys[pick]);
          send_update(keys[pick]);
        end else begin
          send_lookup(keys[pick]);
        end
      end
      case ($urandom_range(
          6
      ))
        0: begin
          wait_cycles($urandom_range(600));
          pulse_clear();
        end
        1: begin
          wait_cycles($urandom_range(300));
          set_split(12 + $urandom_range(2), 3);
        end
        2: begin
          wait_cycles($urandom_range(300));
          set_split(13, 4);
          wait_cycles($urandom_range(300));
          set_split(13, 3);
        end
        3: begin
          wait_cycles($urandom_range(200));
          set_enable(1'b0);
          wait_cycles($urandom_range(300));
          set_enable(1'b1);
        end
        default: ;
      endcase
      drain(200000);
      if ($urandom_range(1) == 0) wait_walk(40 * Sets);
      $display("[%0d] phase %0d done: %0d answers checked, %0d hits, %0d misses, %0d erases, %0d notes held, widest set %0d",
               cycle, phase, passed, hits_seen, misses_seen, erases_taken, notes.num(), widest);
    end

    // Wait for every walk and look every key up
    wait_walk(40 * Sets);
    set_split(13, 3);
    foreach (keys[i]) send_lookup(keys[i]);
    drain(5000);
  endtask

  initial begin
    int unsigned seed;
    flush = 1'b0;
    first_after_reset = 1'b0;
    passed = 0;
    failed = 0;
    cycle = 0;
    lk_gap = 20;
    up_gap = 20;
    erase_gap = 20;
    stall = 20;
    clear = 1'b0;
    cfg = '{enable: 1'b1, wl_bits: SplitW'(10), group_shift: SplitW'(3)};
    busy_left = 0;
    hit_pulse_due = 1'b0;
    miss_pulse_due = 1'b0;
    room_before = 1'b0;
    lookups_taken = 0;
    updates_taken = 0;
    erases_taken = 0;
    erases_discarded = 0;
    erases_in_pulse = 0;
    erase_taken_at = 0;
    idle_cycles = 0;
    walk_high = 0;
    last_walk_length = 0;
    hits_seen = 0;
    misses_seen = 0;
    note_serial = 0;
    lookup_serial = 0;
    widest = 0;
    lk_tag = 0;
    if (!$value$plusargs("test=%s", test_name)) test_name = "basic";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("cycles=%d", cycle_limit)) cycle_limit = 2000000;
    trace = $test$plusargs("trace");
    show_passes = trace;
    void'($urandom(seed));
    $display("test %s, seed %0d", test_name, seed);

    // Assert reset with an edge, so that every flop takes its reset value
    // before the first clock edge
    u_reset.power_on();

    apply_reset(4, 1'b0);
    wait_idle();
    $display("[%0d] out of reset, sweep done", cycle);

    case (test_name)
      "basic": test_basic();
      "lru": test_lru();
      "same_set": test_same_set();
      "pipeline": test_pipeline();
      "split": test_split();
      "enable": test_enable();
      "clear": test_clear();
      "backpressure": test_backpressure();
      "credit_grant": test_credit_grant();
      "reset": test_reset();
      "init": test_init();
      "random": test_random();
      "erase_basic": test_erase_basic();
      "erase_during_walk": test_erase_during_walk();
      "erase_multi": test_erase_multi();
      "erase_full": test_erase_full();
      "erase_split": test_erase_split();
      "erase_clear": test_erase_clear();
      "erase_reset": test_erase_reset();
      "erase_random": test_erase_random();
      "erase_hazard": test_erase_hazard();
      default: tb_fail($sformatf("unknown test %s", test_name));
    endcase
    drain(100000);
    tb_check(passed > 0, "answers were checked");
    finish_test();
  end

endmodule
