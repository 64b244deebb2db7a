// Media health model and refresh sink

module ks_tb_health
  import ks_pkg::*;
#(
    parameter int unsigned SETS = 1024,
    parameter int unsigned NUM_DIES = 128
) (
    input logic clk_i,
    input logic rst_ni,

    // Flash requests and completions
    input logic       freq_valid_i,
    input logic       freq_ready_i,
    input flash_req_t freq_i,
    input logic       cpl_valid_i,
    input logic       cpl_ready_i,
    input cpl_t       cpl_i,

    // Member finishes, from inside the block
    input logic           mdec_valid_i,
    input logic           mdec_ready_i,
    input health_decode_t mdec_i,

    // Register accesses
    input logic [ApbAddrW-1:0] paddr_i,
    input logic                psel_i,
    input logic                penable_i,
    input logic                pwrite_i,
    input logic [        31:0] pwdata_i,
    input logic                pready_i,
    input logic                pslverr_i,

    // Refresh requests
    input  logic         refresh_valid_i,
    output logic         refresh_ready_o,
    input  refresh_req_t refresh_i
);

  localparam int unsigned Ways = 4;
  localparam int unsigned QueueDepth = 16;
  localparam int unsigned TableLatency = 8;
  localparam int unsigned SweepCycles = SETS + 8;
  localparam int unsigned SetBits = $clog2(SETS);
  localparam int unsigned CountMax = 20'hFFFFF;
  localparam int unsigned ResetLeave = 2;

  localparam logic [ApbAddrW-1:0] AddrCtrl = 12'h0D0;
  localparam logic [ApbAddrW-1:0] AddrRdThresh = 12'h0D8;
  localparam logic [ApbAddrW-1:0] AddrRetThresh = 12'h0DC;
  localparam logic [ApbAddrW-1:0] AddrStepW0 = 12'h0E0;
  localparam logic [ApbAddrW-1:0] AddrStepW1 = 12'h0E4;
  localparam logic [ApbAddrW-1:0] AddrTermW = 12'h0E8;
  localparam logic [ApbAddrW-1:0] AddrErase = 12'h0EC;
  localparam logic [ApbAddrW-1:0] AddrSplit = 12'h0C4;
  localparam logic [ApbAddrW-1:0] AddrStatClear = 12'h3F0;

  typedef enum int {
    EvSense,
    EvDecode,
    EvErase,
    EvClear
  } event_kind_e;

  typedef struct {
    event_kind_e kind;
    bit member;
    logic [DieW-1:0] die;
    logic [RowAddrW-1:0] row;
    logic [23:0] block;
    logic [PageTypeW-1:0] page_type;
    int unsigned strobes;
    status_e status;
    step_e step;
    int unsigned iterations;
    int unsigned corrected;
    offsets_t offsets;
    longint unsigned entered;
  } event_t;

  // An event taken by the arbiter, with what it saw when taken
  typedef struct {
    event_t ev;
    logic [30:0] key;
    int unsigned score;
    int unsigned rd_thresh;
    int unsigned ret_thresh;
    longint unsigned taken;
  } op_t;

  typedef struct {
    bit valid;
    logic [30:0] key;
    int unsigned count;
    bit requested;
    bit pending;
    bit either;
    bit maybe_queued;
    refresh_reason_e reason;
    logic [PageTypeW-1:0] page_type;
    int unsigned raise_count;
    int unsigned raise_score;
  } entry_t;

  typedef struct {
    refresh_req_t req;
    longint unsigned queued;
  } queued_t;

  // Settings as they stand
  bit enable;
  int unsigned rd_thresh;
  int unsigned ret_thresh;
  logic [63:0] step_weight;
  logic [31:0] term_weight;
  int unsigned split_wl_bits;
  int unsigned wl_copy;

  // Event sources and arbiter
  event_t sense_fifo[$];
  event_t hdec_fifo[$];
  event_t mdec_fifo[$];
  event_t erase_fifo[$];
  bit last_was_decode;
  op_t ops[$];

  // Table
  entry_t table_q[SETS*Ways];
  int unsigned floor_q[SETS];
  int unsigned floor_max;
  longint unsigned true_senses[longint unsigned];
  bit raised_since[longint unsigned];

  // Refresh queue and requests kept pending that may leave after a clear
  queued_t expected[$];
  entry_t stragglers[$];
  longint unsigned sweep_end;
  longint unsigned release_cycle;
  bit in_reset;

  // Counts
  longint unsigned raised_total;
  longint unsigned arrived_total;
  longint unsigned arrived_walk;
  longint unsigned lost_sure;
  longint unsigned stat_rd;
  longint unsigned stat_ret;
  longint unsigned stat_lost;
  longint unsigned stat_erases;
  longint unsigned unsure;
  longint unsigned events_taken[event_kind_e];
  longint unsigned events_dropped;
  longint unsigned member_events;
  longint unsigned pending_raised;
  longint unsigned evictions;
  longint unsigned lost_evicted;
  longint unsigned erase_hits;
  longint unsigned offset_terms;
  longint unsigned last_op_cycle;
  longint unsigned requests_seen;
  longint unsigned stalls;
  longint unsigned erase_contended;
  int unsigned erase_waits;
  int unsigned access_waits;
  longint unsigned ret_blocks[$];
  longint unsigned member_cycles[$];
  int member_dies[$];

  // Refresh sink controls
  int unsigned ready_percent = 100;
  bit hold = 0;
  ks_tb_pkg::draw_stream sink_stream;

  function automatic void reset_model();
    enable = 0;
    rd_thresh = 100000;
    ret_thresh = 512;
    step_weight = 64'hFFC0_8060_3020_1000;
    term_weight = 32'hFF04_0810;
    split_wl_bits = 10;
    wl_copy = 10;
    sense_fifo.delete();
    hdec_fifo.delete();
    mdec_fifo.delete();
    erase_fifo.delete();
    last_was_decode = 1;
    ops.delete();
    foreach (table_q[i]) table_q[i] = blank_entry();
    foreach (floor_q[i]) floor_q[i] = 0;
    floor_max = 0;
    true_senses.delete();
    raised_since.delete();
    expected.delete();
    stragglers.delete();
    raised_total = 0;
    arrived_total = 0;
    arrived_walk = 0;
    lost_sure = 0;
    stat_rd = 0;
    stat_ret = 0;
    stat_lost = 0;
    stat_erases = 0;
  endfunction

  initial begin
    reset_model();
    unsure = 0;
    events_dropped = 0;
    member_events = 0;
    pending_raised = 0;
    evictions = 0;
    lost_evicted = 0;
    erase_hits = 0;
    offset_terms = 0;
    requests_seen = 0;
    stalls = 0;
    erase_contended = 0;
    erase_waits = 0;
    access_waits = 0;
    last_op_cycle = 0;
    sweep_end = 0;
    release_cycle = 0;
    in_reset = 1;
    sink_stream = new(ks_tb_pkg::seed_of(ks_tb_pkg::StreamInject, 64'h4845_414C_5448));
  end

  // Empty entries and events
  function automatic entry_t blank_entry();
    entry_t e;
    e.valid = 0;
    e.key = '0;
    e.count = 0;
    e.requested = 0;
    e.pending = 0;
    e.either = 0;
    e.maybe_queued = 0;
    e.reason = ReasonReadDisturb;
    e.page_type = '0;
    e.raise_count = 0;
    e.raise_score = 0;
    return e;
  endfunction

  function automatic event_t blank_event(event_kind_e kind);
    event_t ev;
    ev.kind = kind;
    ev.member = 0;
    ev.die = '0;
    ev.row = '0;
    ev.block = '0;
    ev.page_type = '0;
    ev.strobes = 0;
    ev.status = StatusOk;
    ev.step = StepFirstRead;
    ev.iterations = 0;
    ev.corrected = 0;
    ev.offsets = '0;
    ev.entered = 0;
    return ev;
  endfunction

  // Keys and sets

  function automatic logic [30:0] key_of(logic [DieW-1:0] die, logic [23:0] block);
    return {die, block};
  endfunction

  function automatic logic [23:0] block_of(logic [RowAddrW-1:0] row, int unsigned wl_bits);
    return 24'(row >> wl_bits);
  endfunction

  function automatic int unsigned set_of(logic [30:0] key);
    logic [31:0] rest;
    int unsigned set;
    rest = {1'b0, key};
    set  = 0;
    while (rest != 0) begin
      set  = set ^ int'(rest & ((32'd1 << SetBits) - 1));
      rest = rest >> SetBits;
    end
    return set;
  endfunction

  function automatic string key_text(logic [30:0] key);
    return $sformatf("die %0d block 0x%06x", key[30:24], key[23:0]);
  endfunction

  // Score of a decode event
  function automatic int unsigned score_of(event_t ev, logic [63:0] steps, logic [31:0] terms);
    longint unsigned sum;
    int unsigned worst;
    worst = 0;
    foreach (ev.offsets[i]) begin
      int value;
      value = int'(signed'(ev.offsets[i]));
      if (value < 0 && -value > int'(worst)) worst = -value;
    end
    sum = longint'(steps[8*int'(ev.step)+:8]);
    sum += (longint'(ev.corrected) * longint'(terms[7:0])) >> 6;
    sum += (longint'(ev.iterations) * longint'(terms[15:8])) >> 4;
    sum += longint'(terms[23:16]) * longint'(worst);
    if (ev.status == StatusUncorrectable) sum += longint'(terms[31:24]);
    return sum > 64'hFFFF ? 32'hFFFF : int'(sum);
  endfunction

  // Queue bounds: directly queued requests not yet sent, and that plus pending ones the walk
  // may already have queued
  function automatic int unsigned queue_low();
    return expected.size();
  endfunction

  function automatic int unsigned walk_maybe();
    int unsigned n;
    n = stragglers.size();
    foreach (table_q[i]) if (table_q[i].valid && table_q[i].pending && table_q[i].maybe_queued) n++;
    return n;
  endfunction

  function automatic int unsigned pending_count();
    int unsigned n;
    n = 0;
    foreach (table_q[i]) if (table_q[i].valid && table_q[i].pending) n++;
    return n + stragglers.size();
  endfunction

  function automatic bit quiet();
    return expected.size() == 0 && pending_count() == 0 && ops.size() == 0 &&
        sense_fifo.size() == 0 && hdec_fifo.size() == 0 && mdec_fifo.size() == 0 &&
        erase_fifo.size() == 0;
  endfunction

  function automatic bit sweeping(longint unsigned at);
    return at <= sweep_end;
  endfunction

  // Pick the victim way of a miss
  function automatic int victim_of(int unsigned set, bit walk_view);
    int best;
    bit all_pending;
    for (int w = 0; w < Ways; w++) if (!table_q[set*Ways+w].valid) return w;
    best = -1;
    all_pending = 1;
    for (int w = 0; w < Ways; w++) begin
      entry_t e;
      bit pending;
      e = table_q[set*Ways+w];
      pending = e.pending && !(walk_view && e.maybe_queued);
      if (!pending) begin
        all_pending = 0;
        if (best < 0 || e.count < table_q[set*Ways+best].count) best = w;
      end
    end
    if (!all_pending) return best;
    best = 0;
    for (int w = 1; w < Ways; w++) begin
      if (table_q[set*Ways+w].count < table_q[set*Ways+best].count) best = w;
    end
    return best;
  endfunction

  // Raise a request of an entry, queued or kept pending by the queue bounds
  function automatic void raise(int unsigned index, refresh_reason_e reason,
                                logic [PageTypeW-1:0] page_type, int unsigned score,
                                longint unsigned at);
    entry_t e;
    int unsigned low, high;
    e = table_q[index];
    e.requested = 1;
    raised_total++;
    raised_since[longint'(e.key)] = 1;
    low = queue_low();
    high = low + walk_maybe();
    if (high < QueueDepth) begin
      queued_t q;
      q.req.die = e.key[30:24];
      q.req.block = e.key[23:0];
      q.req.page_type = page_type;
      q.req.reason = reason;
      q.req.count = 20'(e.count);
      q.req.score = 16'(score);
      q.queued = at;
      expected.push_back(q);
      ks_tb_pkg::debug($sformatf(
                       "health model: %s request of %s queued, count %0d score %0d",
                       reason.name(),
                       key_text(
                           e.key
                       ),
                       e.count,
                       score
                       ));
    end else begin
      e.pending = 1;
      e.either = low < QueueDepth;
      e.maybe_queued = e.either;
      e.reason = reason;
      e.page_type = page_type;
      e.raise_count = e.count;
      e.raise_score = score;
      pending_raised++;
      ks_tb_pkg::debug($sformatf(
                       "health model: %s request of %s kept pending%s",
                       reason.name(),
                       key_text(
                           e.key
                       ),
                       e.either ? " or queued" : ""
                       ));
    end
    table_q[index] = e;
  endfunction

  // Apply one taken event to the table
  function automatic void apply(op_t op, longint unsigned at);
    int unsigned set;
    int hit;
    set = set_of(op.key);
    hit = -1;
    last_op_cycle = at;
    if (op.ev.kind == EvClear) begin
      foreach (table_q[i]) begin
        if (table_q[i].valid && table_q[i].pending) begin
          if (table_q[i].maybe_queued) stragglers.push_back(table_q[i]);
          else begin
            lost_sure++;
            stat_lost++;
          end
        end
        table_q[i] = blank_entry();
      end
      foreach (floor_q[i]) floor_q[i] = 0;
      floor_max = 0;
      true_senses.delete();
      raised_since.delete();
      return;
    end
    for (int w = 0; w < Ways; w++) begin
      if (table_q[set*Ways+w].valid && table_q[set*Ways+w].key == op.key) hit = w;
    end

    // Erase
    if (op.ev.kind == EvErase) begin
      true_senses.delete(longint'(op.key));
      raised_since.delete(longint'(op.key));
      if (hit >= 0) begin
        erase_hits++;
        table_q[set*Ways+hit] = blank_entry();
      end
      return;
    end

    // Allocate on a miss
    if (hit < 0) begin
      int victim;
      entry_t e;
      victim = victim_of(set, 0);
      if (victim_of(set, 1) != victim) begin
        unsure++;
        ks_tb_pkg::fail(
            $sformatf(
            "health model: victim in set %0d depends on when the walk took a pending request", set
            ));
      end
      e = table_q[set*Ways+victim];
      if (e.valid) begin
        evictions++;
        if (e.count > floor_q[set]) floor_q[set] = e.count;
        if (floor_q[set] > floor_max) floor_max = floor_q[set];
        if (e.pending) begin
          lost_sure++;
          stat_lost++;
          lost_evicted++;
        end
      end
      e = blank_entry();
      e.valid = 1;
      e.key = op.key;
      e.count = floor_q[set];
      table_q[set*Ways+victim] = e;
      hit = victim;
    end

    if (op.ev.kind == EvSense) begin
      longint unsigned key;
      entry_t e;
      key = longint'(op.key);
      e = table_q[set*Ways+hit];
      e.count = e.count + op.ev.strobes > CountMax ? CountMax : e.count + op.ev.strobes;
      table_q[set*Ways+hit] = e;
      true_senses[key] = (true_senses.exists(key) ? true_senses[key] : 0) + op.ev.strobes;
      if (e.count < true_senses[key]) begin
        ks_tb_pkg::fail($sformatf(
                        "health model: count %0d of %s below its %0d senses",
                        e.count,
                        key_text(
                            op.key
                        ),
                        true_senses[key]
                        ));
      end
      if (!e.requested && e.count >= op.rd_thresh) begin
        raise(set * Ways + hit, ReasonReadDisturb, op.ev.page_type, 0, at);
      end
      if (true_senses[key] >= op.rd_thresh && !raised_since.exists(key)) begin
        ks_tb_pkg::fail($sformatf(
                        "health model: %s reached %0d senses with no request",
                        key_text(
                            op.key
                        ),
                        true_senses[key]
                        ));
      end
    end else begin
      if (!table_q[set*Ways+hit].requested && op.score >= op.ret_thresh) begin
        raise(set * Ways + hit, ReasonRetention, op.ev.page_type, op.score, at);
      end
    end
  endfunction

  // Arbiter: an erase first, then sense and decode in turn
  function automatic bit pick(longint unsigned at, output event_t ev);
    bit sense_ok, dec_ok;
    sense_ok = sense_fifo.size() > 0 && sense_fifo[0].entered < at;
    dec_ok = (hdec_fifo.size() > 0 && hdec_fifo[0].entered < at) ||
        (mdec_fifo.size() > 0 && mdec_fifo[0].entered < at);
    if (erase_fifo.size() > 0 && erase_fifo[0].entered < at) begin
      if (sense_ok || dec_ok) erase_contended++;
      ev = erase_fifo.pop_front();
      return 1;
    end
    if (!sense_ok && !dec_ok) return 0;
    if (sense_ok && (!dec_ok || last_was_decode)) begin
      ev = sense_fifo.pop_front();
      last_was_decode = 0;
      return 1;
    end
    if (hdec_fifo.size() > 0 && hdec_fifo[0].entered < at) ev = hdec_fifo.pop_front();
    else ev = mdec_fifo.pop_front();
    last_was_decode = 1;
    return 1;
  endfunction

  function automatic void take(longint unsigned at, bit clear_pulse);
    event_t ev;
    op_t op;
    bit dropped;
    if (!pick(at, ev)) return;
    events_taken[ev.kind]++;
    dropped = clear_pulse || sweeping(at) || (ev.kind != EvErase && !enable);
    if (ev.kind != EvErase && enable && !clear_pulse && at + 4 >= sweep_end &&
        at <= sweep_end + 4 && sweep_end == release_cycle + ResetLeave + SweepCycles) begin
      unsure++;
      ks_tb_pkg::fail("health model: event taken at the edge of the sweep after reset");
    end
    if (dropped) begin
      events_dropped++;
      return;
    end
    op.ev = ev;
    op.key = ev.kind == EvErase ? key_of(ev.die, ev.block) :
        key_of(ev.die, block_of(ev.row, wl_copy));
    op.score = ev.kind == EvDecode ? score_of(ev, step_weight, term_weight) : 0;
    op.rd_thresh = rd_thresh;
    op.ret_thresh = ret_thresh;
    op.taken = at;
    if (ev.kind == EvDecode && op.score != score_of(
            ev, step_weight, {term_weight[31:24], 8'd0, term_weight[15:0]}
        )) begin
      offset_terms++;
    end
    ops.push_back(op);
  endfunction

  // Match a request at the refresh port
  function automatic void on_refresh(refresh_req_t r, longint unsigned at);
    logic [30:0] key;
    int unsigned set;
    requests_seen++;
    arrived_total++;
    key = key_of(r.die, r.block);
    if (r.reason == ReasonReadDisturb) stat_rd++;
    else begin
      stat_ret++;
      ret_blocks.push_back(longint'(key));
    end

    // Queued directly, in order
    if (expected.size() > 0 && expected[0].req == r) begin
      if (at <= expected[0].queued) begin
        ks_tb_pkg::fail($sformatf(
                        "refresh: request of %s sent in cycle %0d, queued in %0d",
                        key_text(
                            key
                        ),
                        at,
                        expected[0].queued
                        ));
      end
      void'(expected.pop_front());
      return;
    end

    // Sent by the walk
    set = set_of(key);
    for (int w = 0; w < Ways; w++) begin
      entry_t e;
      e = table_q[set*Ways+w];
      if (e.valid && e.pending && e.key == key && e.reason == r.reason &&
          e.page_type == r.page_type) begin
        bit direct;
        direct = e.either && r.count == 20'(e.raise_count) && r.score == 16'(e.raise_score);
        if (!direct && (r.score != 0 || r.count < e.raise_count || r.count > e.count)) begin
          ks_tb_pkg::fail($sformatf(
                          "refresh: walk request of %s has count %0d score %0d, expected count %0d to %0d and score 0",
                          key_text(
                              key
                          ),
                          r.count,
                          r.score,
                          e.raise_count,
                          e.count
                          ));
        end
        e.pending = 0;
        e.either = 0;
        table_q[set*Ways+w] = e;
        arrived_walk++;
        return;
      end
    end
    foreach (stragglers[i]) begin
      if (stragglers[i].key == key && stragglers[i].reason == r.reason &&
          stragglers[i].page_type == r.page_type && r.score == 0) begin
        stragglers.delete(i);
        arrived_walk++;
        return;
      end
    end
    ks_tb_pkg::fail($sformatf(
                    "refresh: unpredicted request %s reason %s page type %0d count %0d score %0d%s",
                    key_text(
                        key
                    ),
                    r.reason.name(),
                    r.page_type,
                    r.count,
                    r.score,
                    expected.size() > 0 ? $sformatf(
                        ", expected %s %s page type %0d count %0d score %0d",
                        key_text(
                            key_of(expected[0].req.die, expected[0].req.block)
                        ),
                        expected[0].req.reason.name(),
                        expected[0].req.page_type,
                        expected[0].req.count,
                        expected[0].req.score
                    ) : ""
                    ));
  endfunction

  // Take register writes as they complete
  function automatic bit on_write(logic [ApbAddrW-1:0] addr, logic [31:0] data,
                                  longint unsigned at);
    bit clear_pulse;
    clear_pulse = 0;
    case (addr)
      AddrCtrl: begin
        enable = data[0];
        if (data[1] && !sweeping(at)) begin
          op_t op;
          clear_pulse = 1;
          sweep_end = at + SweepCycles;
          wl_copy = split_wl_bits;
          op.ev = blank_event(EvClear);
          op.key = '0;
          op.score = 0;
          op.rd_thresh = 0;
          op.ret_thresh = 0;
          op.taken = at;
          ops.push_back(op);
        end
      end
      AddrRdThresh: rd_thresh = data[19:0];
      AddrRetThresh: ret_thresh = data[15:0];
      AddrStepW0: step_weight[31:0] = data;
      AddrStepW1: step_weight[63:32] = data;
      AddrTermW: term_weight = data;
      AddrSplit: split_wl_bits = data[4:0];
      AddrErase: begin
        event_t ev;
        ev = blank_event(EvErase);
        ev.die = data[6:0];
        ev.block = data[31:8];
        ev.entered = at - 1;
        erase_fifo.push_back(ev);
        stat_erases++;
      end
      AddrStatClear: begin
        if (data[0]) begin
          stat_rd = 0;
          stat_ret = 0;
          stat_lost = 0;
          stat_erases = 0;
        end
      end
      default: ;
    endcase
    return clear_pulse;
  endfunction

  // Decode event of a completion, from its job's descriptor
  function automatic void on_cpl(cpl_t c, longint unsigned at);
    event_t ev;
    desc_t  d;
    if (!(c.status inside {StatusOk, StatusUncorrectable, StatusWriteError})) return;
    if (!ks_ref_pkg::jobs.exists(int'(c.tag))) begin
      ks_tb_pkg::fail($sformatf("health model: completion of unknown tag 0x%04x", c.tag));
      return;
    end
    d = ks_ref_pkg::jobs[int'(c.tag)].desc;
    ev = blank_event(EvDecode);
    ev.die = d.die;
    ev.row = d.row;
    ev.page_type = d.page_type;
    ev.status = status_e'(c.status);
    ev.step = step_e'(c.step);
    ev.iterations = c.iterations;
    ev.corrected = c.corrected;
    ev.offsets = c.offsets;
    ev.entered = at;
    hdec_fifo.push_back(ev);
  endfunction

  function automatic void on_member(health_decode_t m, longint unsigned at);
    event_t ev;
    ev = blank_event(EvDecode);
    ev.member = 1;
    ev.die = m.die;
    ev.row = m.row;
    ev.page_type = m.page_type;
    ev.status = status_e'(m.status);
    ev.step = step_e'(m.step);
    ev.iterations = m.iterations;
    ev.corrected = m.corrected;
    ev.offsets = m.offsets;
    ev.entered = at;
    mdec_fifo.push_back(ev);
    member_events++;
    member_cycles.push_back(at);
    member_dies.push_back(int'(m.die));
  endfunction

  function automatic void on_sense(flash_req_t f, longint unsigned at);
    event_t ev;
    ev = blank_event(EvSense);
    ev.die = f.die;
    ev.row = f.row;
    ev.page_type = f.page_type;
    ev.strobes = f.strobes;
    ev.entered = at;
    sense_fifo.push_back(ev);
  endfunction

  // Step the model one cycle
  longint unsigned now;
  logic stalled;
  refresh_req_t held;

  always @(posedge clk_i) begin
    bit clear_pulse;
    now = ks_tb_pkg::cycle;
    if (!rst_ni) begin
      if (!in_reset) ks_tb_pkg::note("health model: reset");
      in_reset = 1;
      reset_model();
      stalled <= 0;
      if (refresh_valid_i !== 1'b0 && now > 2) ks_tb_pkg::fail("refresh: valid in reset");
    end else begin
      if (in_reset) begin
        in_reset = 0;
        release_cycle = now;
        sweep_end = now + ResetLeave + SweepCycles;
      end
      clear_pulse = 0;

      // Register write completing in this cycle
      if (psel_i && penable_i && !pready_i) access_waits++;
      if (psel_i && penable_i && pready_i) begin
        if (pwrite_i && paddr_i == AddrErase) erase_waits = access_waits;
        access_waits = 0;
      end
      if (psel_i && penable_i && pready_i && pwrite_i && !pslverr_i) begin
        clear_pulse = on_write(paddr_i, pwdata_i, now);
      end

      // Arbiter and table
      take(now, clear_pulse);
      if (freq_valid_i && freq_ready_i) on_sense(freq_i, now);
      if (cpl_valid_i && cpl_ready_i) on_cpl(cpl_i, now);
      if (mdec_valid_i === 1'b1 && mdec_ready_i === 1'b1) on_member(mdec_i, now);
      while (ops.size() > 0 && ops[0].taken + TableLatency <= now) begin
        op_t op;
        op = ops.pop_front();
        apply(op, now);
      end

      // Requests kept pending may leave once the queue has room
      if (queue_low() < QueueDepth) begin
        foreach (table_q[i]) if (table_q[i].pending) table_q[i].maybe_queued = 1;
      end

      // Refresh port
      if ($isunknown(refresh_valid_i)) ks_tb_pkg::fail("refresh: valid unknown");
      if (refresh_valid_i === 1'b1 && $isunknown(refresh_i))
        ks_tb_pkg::fail("refresh: unknown bits");
      if (stalled && (refresh_valid_i !== 1'b1 || refresh_i !== held)) begin
        ks_tb_pkg::fail("refresh: request changed or dropped while stalled");
      end
      if (refresh_valid_i === 1'b1 && refresh_ready_o) on_refresh(refresh_i, now);
      if (refresh_valid_i === 1'b1 && !refresh_ready_o) stalls++;
      stalled <= refresh_valid_i === 1'b1 && !refresh_ready_o;
      held <= refresh_i;
    end
  end

  // Drive the sink from its own stream, so that other timing draws stay where they were
  initial refresh_ready_o = 0;
  always @(posedge clk_i) begin
    if (hold) refresh_ready_o <= 0;
    else if (ready_percent >= 100) refresh_ready_o <= 1;
    else refresh_ready_o <= sink_stream.range(99) < ready_percent;
  end

endmodule
