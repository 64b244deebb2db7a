// Media health monitor reference model

package ks_ref_health_pkg;
  import ks_pkg::*;
  import ks_health_pkg::*;

  localparam int unsigned KeyW = DieW + BlockW;
  localparam int unsigned CountTop = (1 << SenseCountW) - 1;
  localparam int unsigned ScoreTop = (1 << HealthScoreW) - 1;
  localparam int unsigned LossWindow = RaiseLatency + OpLatency + 4;

  typedef logic [KeyW-1:0] health_key_t;
  typedef logic [BlockW-1:0] block_t;
  typedef logic [PageTypeW-1:0] page_t;

  typedef enum int {
    SourceSense  = 0,
    SourceHost   = 1,
    SourceMember = 2,
    SourceErase  = 3
  } health_source_e;

  typedef struct {
    health_source_e source;
    health_sense_t  sense;
    health_decode_t decode;
    health_erase_t  erase;
  } health_event_t;

  // A taken event with the settings and key of its cycle, applied whole in
  // the cycle of its queue decision
  typedef struct {
    health_event_t   occurred;
    health_cfg_t     cfg;
    health_key_t     key;
    longint unsigned due;
  } health_taken_t;

  typedef struct {
    refresh_req_t req;
    longint unsigned queued;
  } health_queued_t;

  // A request that the walk may have queued before its entry left
  typedef struct {
    refresh_req_t req;
    sense_count_t low;
    sense_count_t high;
    bit lost_if_unseen;
    longint unsigned since;
  } health_maybe_t;

  // Losses that a reset may cut short before lost_o reports them
  typedef struct {
    longint unsigned due;
    int unsigned count;
  } health_loss_t;

  typedef struct {
    bit valid;
    health_key_t key;
    sense_count_t count;
    bit requested;
    bit pending;
    bit free;
    refresh_reason_e reason;
    page_t page_type;
    sense_count_t low;
    int unsigned id;
  } health_way_t;

  typedef struct {
    health_way_t  way[HealthWays];
    sense_count_t floor;
  } health_set_t;

  class ks_ref_health;
    int unsigned sets;
    int unsigned set_bits;

    // Inputs of the cycle
    health_cfg_t cfg;
    logic [SplitW-1:0] wl_bits;
    bit clear_now;
    bit pop_now;
    bit in_reset;
    health_event_t pushed[$];

    // Intake
    health_event_t fifo[4][$];
    bit last_sense;
    logic [SplitW-1:0] w_copy;
    int unsigned sweep_left;

    // Table
    health_set_t store[int unsigned];
    int unsigned pending_ways[int unsigned];
    sense_count_t floor_top;
    int unsigned next_id;
    longint unsigned senses[health_key_t];

    // Requests
    health_taken_t applying[$];
    bit clear_waits;
    longint unsigned clear_due;
    health_queued_t queue[$];
    bit head_matched;
    bit walk_matched;
    health_maybe_t maybe[$];
    longint unsigned lost_total;
    longint unsigned lost_slack;
    longint unsigned lost_extra;
    bit flushing;
    health_loss_t recent_losses[$];
    int unsigned guess_total;
    string guesses_seen[$];
    string problems[$];
    bit trace;

    // Time
    longint unsigned now;
    longint unsigned last_take;

    // Counts of what the traffic reached
    longint unsigned taken_count[4];
    longint unsigned dropped_count;
    longint unsigned raised_count[2];
    longint unsigned pended_count;
    longint unsigned walked_count;
    longint unsigned evicted_count;
    longint unsigned evicted_pending_count;
    longint unsigned floor_rise_count;
    longint unsigned saturated_count;
    longint unsigned score_saturated;
    longint unsigned erase_hit_count;
    longint unsigned erase_miss_count;

    function new(int unsigned sets);
      this.sets = sets;
      set_bits  = $clog2(sets);
      if (sets < 2 || (1 << set_bits) != sets) begin
        $fatal(1, "ks_ref_health: %0d sets is not a power of two of at least 2", sets);
      end
      cfg = '0;
      wl_bits = WlBitsReset;
      lost_total = 0;
      lost_slack = 0;
      lost_extra = 0;
      flushing = 1'b0;
      guess_total = 0;
      trace = 1'b0;
      now = 0;
      foreach (taken_count[i]) taken_count[i] = 0;
      dropped_count = 0;
      raised_count = '{0, 0};
      pended_count = 0;
      walked_count = 0;
      evicted_count = 0;
      evicted_pending_count = 0;
      floor_rise_count = 0;
      saturated_count = 0;
      score_saturated = 0;
      erase_hit_count = 0;
      erase_miss_count = 0;
      reset();
      in_reset = 1'b0;
    endfunction

    // Inputs of one cycle

    function void set_cfg(health_cfg_t cfg);
      this.cfg = cfg;
    endfunction

    function void set_wl_bits(logic [SplitW-1:0] wl_bits);
      this.wl_bits = wl_bits;
    endfunction

    function void push_sense(health_sense_t ev);
      health_event_t item;
      item.source = SourceSense;
      item.sense  = ev;
      pushed.push_back(item);
    endfunction

    function void push_hdec(health_decode_t ev);
      health_event_t item;
      item.source = SourceHost;
      item.decode = ev;
      pushed.push_back(item);
    endfunction

    function void push_mdec(health_decode_t ev);
      health_event_t item;
      item.source = SourceMember;
      item.decode = ev;
      pushed.push_back(item);
    endfunction

    function void push_erase(health_erase_t ev);
      health_event_t item;
      item.source = SourceErase;
      item.erase  = ev;
      pushed.push_back(item);
    endfunction

    function void clear_pulse();
      clear_now = 1'b1;
    endfunction

    function void refresh_pop();
      pop_now = 1'b1;
    endfunction

    // Reset state, held in every cycle of the reset. Events still on their way
    // may have evicted a pending entry inside the monitor before the reset, so
    // their losses are allowed but not required.
    function void reset();
      flushing = 1'b1;
      while (applying.size() > 0) apply(applying.pop_front());
      flushing = 1'b0;
      foreach (recent_losses[i])
      if (recent_losses[i].due >= now) lost_slack += recent_losses[i].count;
      recent_losses.delete();
      foreach (fifo[i]) fifo[i].delete();
      pushed.delete();
      store.delete();
      pending_ways.delete();
      senses.delete();
      applying.delete();
      clear_waits = 1'b0;
      queue.delete();
      maybe.delete();
      last_sense = 1'b0;
      w_copy = WlBitsReset;
      sweep_left = sets + SweepLag;
      floor_top = '0;
      next_id = 1;
      head_matched = 1'b0;
      walk_matched = 1'b0;
      clear_now = 1'b0;
      pop_now = 1'b0;
      last_take = now;
      in_reset = 1'b1;
    endfunction

    // Helpers on keys and sets

    function block_t block_of(logic [RowAddrW-1:0] row);
      return block_t'(row >> w_copy);
    endfunction

    function int unsigned set_of_key(health_key_t key);
      int unsigned folded = 0;
      int unsigned mask = (1 << set_bits) - 1;
      for (int unsigned low = 0; low < KeyW; low += set_bits) begin
        folded ^= int'(key >> low) & mask;
      end
      return folded;
    endfunction

    function int unsigned set_of(die_t die, block_t block);
      return set_of_key({die, block});
    endfunction

    function logic [SplitW-1:0] w_copy_now();
      return w_copy;
    endfunction

    function health_set_t read_set(int unsigned set);
      health_set_t empty;
      if (store.exists(set)) return store[set];
      foreach (empty.way[w]) empty.way[w] = empty_way();
      empty.floor = '0;
      return empty;
    endfunction

    // Keep the count of pending ways of a set after it changes
    function void note_pending(int unsigned set);
      int unsigned total = 0;
      if (store.exists(set)) begin
        foreach (store[set].way[w]) if (store[set].way[w].pending) total++;
      end
      if (total > 0) pending_ways[set] = total;
      else pending_ways.delete(set);
    endfunction

    function health_way_t empty_way();
      health_way_t way;
      way.valid = 1'b0;
      way.key = '0;
      way.count = '0;
      way.requested = 1'b0;
      way.pending = 1'b0;
      way.free = 1'b0;
      way.reason = ReasonReadDisturb;
      way.page_type = '0;
      way.low = '0;
      way.id = 0;
      return way;
    endfunction

    function int find_way(health_set_t entry, health_key_t key);
      foreach (entry.way[w]) begin
        if (entry.way[w].valid && entry.way[w].key == key) return w;
      end
      return -1;
    endfunction

    // Score of a decode event under the given settings
    function health_score_t score_of(health_decode_t ev, health_cfg_t weights);
      longint unsigned sum = score_sum(ev, weights);
      return sum > ScoreTop ? health_score_t'(ScoreTop) : health_score_t'(sum);
    endfunction

    // The score's sum before it saturates
    function longint unsigned score_sum(health_decode_t ev, health_cfg_t weights);
      longint unsigned sum;
      int unsigned magnitude = 0;
      sum = longint'(weights.step_weight[int'(ev.step)]);
      sum += (longint'(ev.corrected) * longint'(weights.corr_weight)) >> 6;
      sum += (longint'(ev.iterations) * longint'(weights.iter_weight)) >> 4;
      foreach (ev.offsets[i]) begin
        int value = int'(ev.offsets[i]);
        if (value < 0 && -value > int'(magnitude)) magnitude = -value;
      end
      sum += longint'(weights.neg_weight) * magnitude;
      if (ev.status == StatusUncorrectable) sum += longint'(weights.unc_weight);
      return sum;
    endfunction

    // Count losses, and remember them for as long as lost_o may still be due
    function void count_lost(int unsigned count, int unsigned window);
      if (flushing) begin
        lost_extra += count;
        return;
      end
      lost_total += count;
      while (recent_losses.size() > 0 && recent_losses[0].due < now)
      void'(recent_losses.pop_front());
      recent_losses.push_back('{due: now + window, count: count});
    endfunction

    function void problem(string what);
      problems.push_back($sformatf("model cycle %0d: %s", now, what));
    endfunction

    // Victim of a miss in a full set, with the given ways counted as pending
    function int unsigned pick_victim(health_set_t entry, logic [HealthWays-1:0] pending);
      int best = -1;
      foreach (entry.way[w]) begin
        if (!pending[w] && (best < 0 || entry.way[w].count < entry.way[best].count)) best = w;
      end
      if (best >= 0) return best;
      foreach (entry.way[w]) begin
        if (best < 0 || entry.way[w].count < entry.way[best].count) best = w;
      end
      return best;
    endfunction

    // Take a pending request out of an entry that leaves the table. A request
    // that the walk may already have queued can still arrive at the port.
    function void drop_pending(health_way_t way, bit counted, int unsigned lost_window);
      if (!way.pending) return;
      if (way.free) begin
        maybe.push_back('{req: pending_request(way), low: way.low, high: way.count,
                        lost_if_unseen: counted, since: now});
      end else if (counted) begin
        count_lost(1, lost_window);
        if (trace) $display("[model %0d] lost pending %s", now, request_text(pending_request(way)));
      end
    endfunction

    function refresh_req_t pending_request(health_way_t way);
      refresh_req_t req;
      req.die = way.key[KeyW-1-:DieW];
      req.block = way.key[BlockW-1:0];
      req.page_type = way.page_type;
      req.reason = way.reason;
      req.count = way.count;
      req.score = '0;
      return req;
    endfunction

    // Find or allocate the entry of a sense or decode event
    function int unsigned entry_of(int unsigned set, health_key_t key);
      health_set_t entry = read_set(set);
      int way = find_way(entry, key);
      if (way >= 0) return way;

      // Take the lowest invalid way
      foreach (entry.way[w]) begin
        if (!entry.way[w].valid) begin
          way = w;
          break;
        end
      end

      // Else evict, and see whether the walk could have changed the choice
      if (way < 0) begin
        logic [HealthWays-1:0] sure = '0;
        logic [HealthWays-1:0] free = '0;
        bit unsure = 1'b0;
        foreach (entry.way[w]) begin
          sure[w] = entry.way[w].pending && !entry.way[w].free;
          free[w] = entry.way[w].pending && entry.way[w].free;
        end
        way = pick_victim(entry, sure | free);
        for (int unsigned walked = 0; walked < (1 << HealthWays); walked++) begin
          if ((walked & ~free) != 0) continue;
          if (pick_victim(entry, sure | (free & ~HealthWays'(walked))) != way) unsure = 1'b1;
        end
        if (unsure) begin
          guess_total++;
          problem_note($sformatf("victim in set %0d depends on the walk", set));
        end
        if (trace) begin
          $display("[model %0d] set %0d evict way %0d key 0x%08x count %0d%s, floor %0d", now, set,
                   way, entry.way[way].key, entry.way[way].count,
                   entry.way[way].pending ? " pending" : "", entry.floor);
          foreach (entry.way[w]) begin
            $display("[model %0d]   way %0d key 0x%08x count %0d requested %b pending %b id %0d",
                     now, w, entry.way[w].key, entry.way[w].count, entry.way[w].requested,
                     entry.way[w].pending, entry.way[w].id);
          end
        end
        evicted_count++;
        if (entry.way[way].pending) evicted_pending_count++;
        if (entry.way[way].count > entry.floor) begin
          entry.floor = entry.way[way].count;
          floor_rise_count++;
        end
        drop_pending(entry.way[way], 1'b1, LossWindow);
      end

      entry.way[way] = empty_way();
      entry.way[way].valid = 1'b1;
      entry.way[way].key = key;
      entry.way[way].count = entry.floor;
      entry.way[way].id = next_id;
      next_id++;
      if (entry.floor > floor_top) floor_top = entry.floor;
      store[set] = entry;
      note_pending(set);
      return way;
    endfunction

    function void problem_note(string what);
      if (guesses_seen.size() < 16) guesses_seen.push_back($sformatf("cycle %0d: %s", now, what));
    endfunction

    // Raise a request and decide at once whether it is queued or kept pending
    function void raise(int unsigned set, int unsigned way, refresh_reason_e reason,
                        page_t page_type, health_score_t score);
      refresh_req_t req;
      int unsigned  held = queue.size();
      int unsigned  walked = free_pending() + maybe.size();
      store[set].way[way].requested = 1'b1;
      req.die = store[set].way[way].key[KeyW-1-:DieW];
      req.block = store[set].way[way].key[BlockW-1:0];
      req.page_type = page_type;
      req.reason = reason;
      req.count = store[set].way[way].count;
      req.score = score;
      raised_count[int'(reason)]++;
      if (held < RefreshDepth && held + walked >= RefreshDepth) begin
        guess_total++;
        problem_note("queue room depends on the walk");
      end
      if (trace) begin
        $display("[model %0d] %s %s", now, held < RefreshDepth ? "queue" : "keep", request_text(req
                 ));
      end
      if (held < RefreshDepth) begin
        queue.push_back('{req: req, queued: now});
        return;
      end
      store[set].way[way].pending = 1'b1;
      store[set].way[way].free = 1'b0;
      store[set].way[way].reason = reason;
      store[set].way[way].page_type = page_type;
      store[set].way[way].low = store[set].way[way].count;
      pending_ways[set] = pending_ways.exists(set) ? pending_ways[set] + 1 : 1;
      pended_count++;
    endfunction

    function void apply_sense(health_sense_t ev, health_key_t key, health_cfg_t settings);
      int unsigned set = set_of_key(key);
      int unsigned way = entry_of(set, key);
      longint unsigned sum = longint'(store[set].way[way].count) + longint'(ev.strobes);
      if (sum >= CountTop) begin
        if (store[set].way[way].count != CountTop) saturated_count++;
        sum = CountTop;
      end
      store[set].way[way].count = sense_count_t'(sum);
      if (senses.exists(key)) senses[key] += ev.strobes;
      else senses[key] = ev.strobes;
      if (trace) begin
        $display("[model %0d] sense key 0x%08x set %0d way %0d count %0d", now, key, set, way,
                 store[set].way[way].count);
      end
      if (store[set].way[way].count >= settings.rd_thresh && !store[set].way[way].requested) begin
        raise(set, way, ReasonReadDisturb, ev.page_type, '0);
      end
    endfunction

    function void apply_decode(health_decode_t ev, health_key_t key, health_cfg_t settings);
      int unsigned   set = set_of_key(key);
      int unsigned   way = entry_of(set, key);
      health_score_t score = score_of(ev, settings);
      if (score_sum(ev, settings) > ScoreTop) score_saturated++;
      if (trace) begin
        $display("[model %0d] decode key 0x%08x set %0d way %0d count %0d score %0d", now, key,
                 set, way, store[set].way[way].count, score);
      end
      if (score >= settings.ret_thresh && !store[set].way[way].requested) begin
        raise(set, way, ReasonRetention, ev.page_type, score);
      end
    endfunction

    function void apply_erase(health_key_t key);
      int unsigned set = set_of_key(key);
      health_set_t entry = read_set(set);
      int way = find_way(entry, key);
      senses.delete(key);
      if (way < 0) begin
        erase_miss_count++;
        return;
      end
      erase_hit_count++;
      drop_pending(entry.way[way], 1'b0, LossWindow);
      entry.way[way] = empty_way();
      store[set] = entry;
      note_pending(set);
    endfunction

    function int unsigned free_pending();
      int unsigned total = 0;
      foreach (pending_ways[s]) begin
        foreach (store[s].way[w]) if (store[s].way[w].pending && store[s].way[w].free) total++;
      end
      return total;
    endfunction

    // Apply a taken event whole, its queue decision included
    function void apply(health_taken_t item);
      case (item.occurred.source)
        SourceSense: apply_sense(item.occurred.sense, item.key, item.cfg);
        SourceErase: apply_erase(item.key);
        default: apply_decode(item.occurred.decode, item.key, item.cfg);
      endcase
    endfunction

    function health_key_t key_of(health_event_t ev);
      case (ev.source)
        SourceSense: return {ev.sense.die, block_of(ev.sense.row)};
        SourceErase: return {ev.erase.die, ev.erase.block};
        default: return {ev.decode.die, block_of(ev.decode.row)};
      endcase
    endfunction

    // Pick the next event as the arbiter does
    function bit arbitrate(output health_event_t taken);
      bit sense_waits = fifo[SourceSense].size() > 0;
      bit decode_waits = fifo[SourceHost].size() > 0 || fifo[SourceMember].size() > 0;
      if (fifo[SourceErase].size() > 0) begin
        taken = fifo[SourceErase].pop_front();
        return 1'b1;
      end
      if (sense_waits && (!decode_waits || !last_sense)) begin
        taken = fifo[SourceSense].pop_front();
        last_sense = 1'b1;
        return 1'b1;
      end
      if (decode_waits) begin
        if (fifo[SourceHost].size() > 0) taken = fifo[SourceHost].pop_front();
        else taken = fifo[SourceMember].pop_front();
        last_sense = 1'b0;
        return 1'b1;
      end
      return 1'b0;
    endfunction

    // Sweep the table once every event taken before the clear is applied
    function void sweep_table();
      foreach (store[s]) begin
        foreach (store[s].way[w]) begin
          if (store[s].way[w].valid) begin
            drop_pending(store[s].way[w], 1'b1, sets + SweepLag + LossWindow);
          end
        end
      end
      store.delete();
      pending_ways.delete();
      senses.delete();
      floor_top = '0;
    endfunction

    // End of the cycle
    function void step();
      health_event_t taken;
      bit sweep_now;

      if (in_reset) begin
        in_reset = 1'b0;
        if (pushed.size() > 0) problem("push taken while the monitor is in reset");
        pushed.delete();
        clear_now = 1'b0;
        pop_now   = 1'b0;
        now++;
        last_take = now;
        return;
      end
      sweep_now = sweep_left > 0;

      // Apply the event taken eight cycles ago, then a clear behind it
      if (applying.size() > 0 && applying[0].due <= now) apply(applying.pop_front());
      if (clear_waits && clear_due <= now) begin
        clear_waits = 1'b0;
        sweep_table();
      end

      // Take one event
      if (arbitrate(taken)) begin
        bit drop;
        taken_count[int'(taken.source)]++;
        last_take = now;
        if (taken.source == SourceErase) drop = clear_now || sweep_now;
        else drop = !cfg.enable || clear_now || sweep_now;
        if (trace) begin
          $display("[model %0d] take %s%s", now, source_name(taken.source),
                   drop ? " (dropped)" : "");
        end
        if (drop) begin
          dropped_count++;
        end else begin
          applying.push_back('{occurred: taken, cfg: cfg, key: key_of(taken),
                             due: now + RaiseLatency});
        end
      end

      // Pushes of this cycle become visible next cycle
      foreach (pushed[i]) begin
        int source = int'(pushed[i].source);
        if (fifo[source].size() >= EventDepth) begin
          problem($sformatf("push into the full %s FIFO", source_name(pushed[i].source)));
        end else begin
          fifo[source].push_back(pushed[i]);
        end
      end
      pushed.delete();

      // Handshake on the refresh port. A request of the walk leaves the queue
      // as it stands, and a mismatch drops the head to stay in step.
      if (pop_now && !walk_matched && queue.size() > 0) void'(queue.pop_front());
      pop_now = 1'b0;
      head_matched = 1'b0;
      walk_matched = 1'b0;

      // Free pending requests once the queue has room
      if (queue.size() < RefreshDepth) begin
        foreach (pending_ways[s]) begin
          foreach (store[s].way[w]) begin
            if (store[s].way[w].pending && !store[s].way[w].free) begin
              store[s].way[w].free = 1'b1;
              store[s].way[w].low  = store[s].way[w].count;
            end
          end
        end
      end

      // Clear and sweep
      if (sweep_left > 0) sweep_left--;
      if (clear_now && !sweep_now) begin
        w_copy = wl_bits;
        sweep_left = sets + SweepLag;
        clear_waits = 1'b1;
        clear_due = now + RaiseLatency;
      end
      clear_now = 1'b0;
      now++;
    endfunction

    function string source_name(health_source_e source);
      case (source)
        SourceSense: return "sense";
        SourceHost: return "host decode";
        SourceMember: return "member decode";
        default: return "erase";
      endcase
    endfunction

    function string request_text(refresh_req_t req);
      return $sformatf(
          "die %0d block 0x%06x page %0d %s count %0d score %0d",
          req.die,
          req.block,
          req.page_type,
          req.reason == ReasonRetention ? "RETENTION" : "READ_DISTURB",
          req.count,
          req.score
      );
    endfunction

    function bit same_block(refresh_req_t a, refresh_req_t b);
      return a.die == b.die && a.block == b.block && a.page_type == b.page_type &&
          a.reason == b.reason;
    endfunction

    // The walk queues a request only while its entry holds it, and the queue
    // keeps its order, so a request that has not come before one queued
    // directly after its entry left never will. The margin covers the cycles
    // between the model's step and the table's own.
    function void resolve_maybe(longint unsigned queued);
      for (int i = maybe.size() - 1; i >= 0; i--) begin
        if (maybe[i].since + RaiseLatency <= queued) begin
          if (maybe[i].lost_if_unseen) count_lost(1, 0);
          if (trace) $display("[model %0d] walk did not send %s", now, request_text(maybe[i].req));
          maybe.delete(i);
        end
      end
    endfunction

    // Match a refresh handshake against the queue, then the pending requests
    function bit check_refresh(refresh_req_t got, output string why);
      why = "";
      if (queue.size() > 0 && got === queue[0].req) begin
        head_matched = 1'b1;
        if (now <= queue[0].queued) begin
          why = $sformatf("request sent in cycle %0d, queued in cycle %0d", now, queue[0].queued);
          return 1'b0;
        end
        resolve_maybe(queue[0].queued);
        return 1'b1;
      end
      if (got.score == '0) begin
        foreach (pending_ways[s]) begin
          foreach (store[s].way[w]) begin
            health_way_t way = store[s].way[w];
            if (way.pending && way.free && same_block(
                    got, pending_request(way)
                ) && got.count >= way.low && got.count <= way.count) begin
              store[s].way[w].pending = 1'b0;
              store[s].way[w].free = 1'b0;
              note_pending(s);
              walked_count++;
              walk_matched = 1'b1;
              return 1'b1;
            end
          end
        end
        foreach (maybe[i]) begin
          if (same_block(
                  got, maybe[i].req
              ) && got.count >= maybe[i].low && got.count <= maybe[i].high) begin
            maybe.delete(i);
            walked_count++;
            walk_matched = 1'b1;
            return 1'b1;
          end
        end
      end
      if (queue.size() > 0) begin
        why = $sformatf("got %s, expected %s", request_text(got), request_text(queue[0].req));
      end else begin
        why = $sformatf("got %s with no request queued", request_text(got));
      end
      if (free_pending() + maybe.size() > 0) begin
        why = {why, $sformatf(" or one of %0d pending", free_pending() + maybe.size())};
      end
      return 1'b0;
    endfunction

    // Checks and views

    function int unsigned outstanding();
      return applying.size() + queue.size() + maybe.size() + pending_total();
    endfunction

    function int unsigned pending_total();
      int unsigned total = 0;
      foreach (pending_ways[s]) total += pending_ways[s];
      return total;
    endfunction

    function bit set_pending(int unsigned set);
      if (!store.exists(set)) return 1'b0;
      foreach (store[set].way[w]) if (store[set].way[w].pending) return 1'b1;
      return 1'b0;
    endfunction

    function int unsigned maybe_count();
      return maybe.size();
    endfunction

    function int unsigned queue_held();
      return queue.size();
    endfunction

    // Events taken and not yet applied, each of which can raise a request
    function int unsigned raises_in_flight();
      return applying.size();
    endfunction

    function int unsigned fifo_level(health_source_e source);
      return fifo[int'(source)].size();
    endfunction

    function bit idle();
      foreach (fifo[i]) if (fifo[i].size() > 0) return 1'b0;
      return pushed.size() == 0 && applying.size() == 0 && !clear_waits;
    endfunction

    // No event taken for the given cycles, no sweep, nothing on its way to the queue
    function bit quiet(int unsigned cycles);
      return idle() && sweep_left == 0 && now >= last_take + cycles;
    endfunction

    function longint unsigned lost();
      return lost_total;
    endfunction

    // Losses of events that a reset cut short, which lost_o may have reported
    function longint unsigned lost_allowed();
      return lost_extra;
    endfunction

    // Losses counted just before a reset that lost_o may never have reported
    function longint unsigned lost_cut();
      return lost_slack;
    endfunction

    // Requests that are lost unless they still arrive at the port
    function int unsigned lost_unsure();
      int unsigned total = 0;
      foreach (maybe[i]) if (maybe[i].lost_if_unseen) total++;
      return total;
    endfunction

    // Count as lost what the walk did not send after all
    function void settle();
      foreach (maybe[i]) if (maybe[i].lost_if_unseen) count_lost(1, 0);
      maybe.delete();
    endfunction

    function int unsigned guesses();
      return guess_total;
    endfunction

    function bit next_problem(output string what);
      if (problems.size() == 0) return 1'b0;
      what = problems.pop_front();
      return 1'b1;
    endfunction

    function sense_count_t floor_max();
      return floor_top;
    endfunction

    function sense_count_t floor_of(int unsigned set);
      return read_set(set).floor;
    endfunction

    function bit sweep_busy();
      return sweep_left > 0;
    endfunction

    function bit lookup(die_t die, logic [BlockW-1:0] block, output sense_count_t count,
                        output bit requested, output bit pending);
      health_key_t key = {die, block};
      health_set_t entry = read_set(set_of_key(key));
      int way = find_way(entry, key);
      count = '0;
      requested = 1'b0;
      pending = 1'b0;
      if (way < 0) return 1'b0;
      count = entry.way[way].count;
      requested = entry.way[way].requested;
      pending = entry.way[way].pending;
      return 1'b1;
    endfunction

    function longint unsigned true_senses(die_t die, logic [BlockW-1:0] block);
      health_key_t key = {die, block};
      return senses.exists(key) ? senses[key] : 0;
    endfunction

    // Every stored count, and every floor for a block outside the table, bounds its senses
    function bit check_bound(output string why);
      foreach (senses[key]) begin
        health_set_t entry = read_set(set_of_key(key));
        int way = find_way(entry, key);
        longint unsigned bound = way >= 0 ? entry.way[way].count : entry.floor;
        longint unsigned want = senses[key] > CountTop ? CountTop : senses[key];
        if (bound < want) begin
          why = $sformatf("key 0x%08x has %0d senses above its bound %0d", key, want, bound);
          return 1'b0;
        end
      end
      why = "";
      return 1'b1;
    endfunction
  endclass

endpackage
