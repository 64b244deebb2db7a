// Hard decoder testbench

// The models update their own state with blocking assignments inside clocked
// processes, frame fields are read only in messages, and rst_n drives both the
// decoder's asynchronous reset and the models' clocked checks
/* verilator lint_off BLKSEQ */
/* verilator lint_off DECLFILENAME */
/* verilator lint_off UNUSEDSIGNAL */
/* verilator lint_off SYNCASYNCNET */

module tb_hard_dec #(
    parameter int unsigned LANES = 256
);
  import ks_pkg::*;
  import ks_unit_tb_pkg::*;
  import ks_ref_code_pkg::*;

  localparam int unsigned PoolSlots = 12;
  localparam int unsigned NumCtx = MaxCtx;
  localparam int unsigned ThroughputLimit = 634;

  // Frame and its expected outcome
  class tb_frame;
    int unsigned id;
    string prof_name;
    ref_profile prof;
    int unsigned prof_num;
    gen_t gen;
    int unsigned cw_index;
    int unsigned errors;
    ctx_t ctx;
    slot_t slot;
    ref_word_t plane[];
    int unsigned max_iter;
    ref_thresh_t thresh;
    ref_hard_result_t exp;
    ref_word_t exp_pay[];
    bit result_seen;
    int unsigned beats_seen;
    longint unsigned t_dispatch;
    longint unsigned t_done;
    int corrupt_bit;
    int unsigned mismatches;
  endclass

  typedef enum int {
    SlotFree,
    SlotQueued,
    SlotDecoder
  } slot_state_e;

  // Clock, reset and DUT
  logic clk;
  logic rst_n;

  logic [IterW-1:0] max_iter;
  ref_thresh_t thresh;

  logic disp_valid;
  logic disp_ready;
  hard_disp_t disp;

  logic map_req_valid;
  logic map_req_ready;
  logic inval_valid;
  profile_t inval_profile;
  profile_t map_req_profile;
  logic map_valid;
  logic map_ready;
  colmap_beat_t map_beat;

  logic rd_req_valid;
  logic rd_req_ready;
  stg_read_t rd_req;
  logic rd_data_valid;
  beat_t rd_data;

  logic free_valid;
  logic free_ready;
  slot_t free_slot;

  logic res_valid;
  logic res_ready;
  hard_result_t res;

  logic pay_valid;
  logic pay_ready;
  payload_beat_t pay;

  ks_hard_dec #(
      .LANES(LANES)
  ) u_dut (
      .clk_i            (clk),
      .rst_ni           (rst_n),
      .max_iter_i       (max_iter),
      .thresh_i         (thresh),
      .disp_valid_i     (disp_valid),
      .disp_ready_o     (disp_ready),
      .disp_i           (disp),
      .map_req_valid_o  (map_req_valid),
      .map_req_ready_i  (map_req_ready),
      .map_req_profile_o(map_req_profile),
      .inval_valid_i    (inval_valid),
      .inval_profile_i  (inval_profile),
      .map_valid_i      (map_valid),
      .map_ready_o      (map_ready),
      .map_i            (map_beat),
      .rd_req_valid_o   (rd_req_valid),
      .rd_req_ready_i   (rd_req_ready),
      .rd_req_o         (rd_req),
      .rd_data_valid_i  (rd_data_valid),
      .rd_data_i        (rd_data),
      .free_valid_o     (free_valid),
      .free_ready_i     (free_ready),
      .free_slot_o      (free_slot),
      .res_valid_o      (res_valid),
      .res_ready_i      (res_ready),
      .res_o            (res),
      .pay_valid_o      (pay_valid),
      .pay_ready_i      (pay_ready),
      .pay_o            (pay)
  );

  initial clk = 1'b0;
  always #2 clk = ~clk;

  ks_tb_reset u_reset (
      .clk_i (clk),
      .rst_no(rst_n)
  );

  // Shared testbench state
  string cases_dir;
  string dump_dir;
  string test_name;
  bit trace;
  ref_profile profiles[string];
  ref_cw_set codewords[string];
  ref_profile table_prof[NumProfiles];
  string table_name[NumProfiles];
  gen_t table_gen[NumProfiles];
  tb_frame pending[$];
  tb_frame inflight[int unsigned];
  tb_frame finished[$];
  slot_state_e slot_state[PoolSlots];
  ref_word_t slot_data[PoolSlots][];
  bit slot_row_read[PoolSlots][];
  int slot_corrupt[PoolSlots];
  int unsigned frame_count;
  int unsigned fetch_count;
  int unsigned free_count;
  int unsigned dispatch_count;
  int unsigned result_count;
  int unsigned beat_count;
  int unsigned payload_ctx;
  bit payload_open;
  bit flush;

  // Backpressure in percent of cycles with ready or valid high
  int unsigned p_disp;
  int unsigned p_map_req;
  int unsigned p_map;
  int unsigned p_rd;
  int unsigned p_free;
  int unsigned p_res;
  int unsigned p_pay;
  int unsigned map_delay_max;
  int unsigned rd_delay_max;

  function automatic string frame_text(tb_frame f);
    return $sformatf(
        "frame %0d (%s cw %0d, %0d errors, profile %0d gen %0d, ctx %0d slot %0d, limit %0d, thresh %h)",
        f.id,
        f.prof_name,
        f.cw_index,
        f.errors,
        f.prof_num,
        f.gen,
        f.ctx,
        f.slot,
        f.max_iter,
        f.thresh
    );
  endfunction

  // Write a failing channel plane for replay
  function automatic void dump_frame(tb_frame f);
    int fd;
    string path;
    if (dump_dir == "") return;
    path = $sformatf("%s/%s_frame%0d.cw", dump_dir, test_name, f.id);
    fd   = $fopen(path, "w");
    if (fd == 0) return;
    $fdisplay(fd, "# channel plane of %s, %s", test_name, frame_text(f));
    $fdisplay(fd, "count 1 beats %0d", f.plane.size());
    foreach (f.plane[b]) $fdisplay(fd, "%064h", f.plane[b]);
    $fclose(fd);
  endfunction

  // Count cycles and stop a test that hangs outside a drain
  longint unsigned cycle_limit;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (tb_watchdog(cycle_limit)) finish_test();
  end

  // Dispatch driver
  bit presenting;

  always @(posedge clk) begin
    if (disp_valid && disp_ready && pending.size() == 0) begin
      tb_fail("dispatch accepted with nothing presented");
    end else if (disp_valid && disp_ready) begin
      automatic tb_frame f = pending.pop_front();
      if (!rst_n) tb_fail("dispatch accepted in reset");
      f.t_dispatch = cycle;
      if (trace) $display("[%0d] dispatch %s", cycle, frame_text(f));
      inflight[int'(f.ctx)] = f;
      dispatch_count++;
      slot_state[int'(f.slot)] = SlotDecoder;
      foreach (slot_row_read[int'(f.slot)][r]) slot_row_read[int'(f.slot)][r] = 0;
      presenting = 0;
    end
    if (flush) begin
      presenting = 0;
      flush = 0;
    end
    if (!presenting && pending.size() > 0 && chance(p_disp)) begin
      disp.ctx <= pending[0].ctx;
      disp.slot <= pending[0].slot;
      disp.profile <= profile_t'(pending[0].prof_num);
      disp.gen <= pending[0].gen;
      presenting = 1;
    end
    disp_valid <= presenting;
  end

  // Column map source
  bit fetch_active;
  int unsigned fetch_num;
  int unsigned fetch_col;
  int unsigned fetch_wait;

  function automatic bit profile_in_flight(int unsigned num);
    foreach (inflight[c]) if (inflight[c].prof_num == num) return 1;
    return 0;
  endfunction

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      map_req_ready <= 1'b0;
      map_valid <= 1'b0;
      fetch_active = 0;
    end else begin
      automatic bit valid_now = map_valid;
      if (map_req_valid && map_req_ready) begin
        fetch_num = int'(map_req_profile);
        fetch_active = 1;
        fetch_col = 0;
        fetch_wait = $urandom_range(map_delay_max);
        fetch_count++;
        if (trace) $display("[%0d] map fetch of profile %0d", cycle, fetch_num);
        if (!profile_in_flight(fetch_num))
          tb_fail($sformatf("column map fetch of profile %0d with no frame of it", fetch_num));
        if (table_prof[fetch_num] == null) begin
          tb_fail($sformatf("column map fetch of unloaded profile %0d", fetch_num));
          fetch_active = 0;
        end
      end
      if (map_valid && map_ready) begin
        valid_now = 0;
        fetch_col++;
        if (fetch_col == table_prof[fetch_num].nb) fetch_active = 0;
      end
      if (fetch_wait > 0) fetch_wait--;
      else if (fetch_active && !valid_now && chance(p_map)) begin
        map_beat <= table_prof[fetch_num].colmap_beat(
            fetch_col, profile_t'(fetch_num), table_gen[fetch_num]
        );
        valid_now = 1;
      end
      map_valid <= valid_now;
      map_req_ready <= !fetch_active && chance(p_map_req);
    end
  end

  // Staging read port: data in request order, StgReadLatency or more cycles
  // after the request, at most one row a cycle
  typedef struct {
    longint unsigned due;
    beat_t data;
  } tb_row_t;

  tb_row_t rows_due[$];
  longint unsigned last_due;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_req_ready  <= 1'b0;
      rd_data_valid <= 1'b0;
      rows_due.delete();
      last_due = 0;
    end else begin
      automatic logic accept = rd_req_valid && rd_req_ready;
      automatic
      beat_t
      data = {
        $urandom, $urandom, $urandom, $urandom, $urandom, $urandom, $urandom, $urandom
      };
      if (accept) begin
        automatic int unsigned s = int'(rd_req.slot);
        automatic int unsigned b = int'(rd_req.beat);
        // Draw no number at a fixed latency, which keeps the frames of the throughput test
        automatic int unsigned extra = rd_delay_max == 0 ? 0 : $urandom_range(rd_delay_max);
        automatic longint unsigned due = cycle + StgReadLatency + extra;
        if (rd_req.plane != '0)
          tb_fail($sformatf("hard read of slot %0d names plane %0d", s, rd_req.plane));
        if (s >= PoolSlots || slot_state[s] != SlotDecoder) begin
          tb_fail($sformatf("read of slot %0d row %0d that the decoder does not own", s, b));
        end else if (b >= slot_data[s].size()) begin
          tb_fail($sformatf(
                  "read of slot %0d row %0d past the plane of %0d rows", s, b, slot_data[s].size()
                  ));
        end else begin
          data = slot_data[s][b];
          if (slot_corrupt[s] >= 0 && slot_corrupt[s] / BeatW == b)
            data[slot_corrupt[s]%BeatW] = !data[slot_corrupt[s]%BeatW];
          slot_row_read[s][b] = 1;
          if (trace) $display("[%0d] read slot %0d row %0d", cycle, s, b);
        end
        if (due <= last_due) due = last_due + 1;
        last_due = due;
        rows_due.push_back('{due: due, data: data});
      end
      if (rows_due.size() > 0 && rows_due[0].due <= cycle + 1) begin
        rd_data_valid <= 1'b1;
        rd_data <= rows_due.pop_front().data;
      end else begin
        rd_data_valid <= 1'b0;
      end
      rd_req_ready <= chance(p_rd);
    end
  end

  // Slot free checker
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      free_ready <= 1'b0;
    end else begin
      if (free_valid && free_ready) begin
        automatic int unsigned s = int'(free_slot);
        if (s >= PoolSlots || slot_state[s] != SlotDecoder) begin
          tb_fail($sformatf("free of slot %0d that the decoder does not own", s));
        end else begin
          automatic int unsigned unread = 0;
          foreach (slot_row_read[s][r]) if (!slot_row_read[s][r]) unread++;
          if (unread != 0) tb_fail($sformatf("slot %0d freed with %0d rows unread", s, unread));
          slot_state[s] = SlotFree;
          free_count++;
          if (trace) $display("[%0d] free slot %0d", cycle, s);
          foreach (slot_data[s][b])
          slot_data[s][b] = {
            $urandom, $urandom, $urandom, $urandom, $urandom, $urandom, $urandom, $urandom
          };
        end
      end
      free_ready <= chance(p_free);
    end
  end

  // Result and payload sinks, in one block so that a result and the first
  // beat of its payload may be taken in the same cycle
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      res_ready <= 1'b0;
      pay_ready <= 1'b0;
      payload_open = 0;
    end else begin
      if (res_valid && res_ready) begin
        result_count++;
        take_result();
      end
      if (pay_valid && pay_ready) begin
        beat_count++;
        take_payload();
      end
      res_ready <= chance(p_res);
      pay_ready <= chance(p_pay);
    end
  end

  function automatic void frame_done(tb_frame f);
    if (f.corrupt_bit >= 0)
      tb_check(f.mismatches > 0, $sformatf(
               "%s with channel bit %0d flipped in staging is caught", frame_text(f), f.corrupt_bit
               ));
    f.t_done = cycle;
    finished.push_back(f);
    inflight.delete(int'(f.ctx));
  endfunction

  function automatic void take_result();
    tb_frame f;
    hard_result_t want;
    if (!inflight.exists(int'(res.ctx)) || inflight[int'(res.ctx)].result_seen) begin
      tb_fail($sformatf("result for ctx %0d with no frame waiting for it", res.ctx));
      return;
    end
    f = inflight[int'(res.ctx)];
    want = ref_to_hard_result(f.ctx, f.exp);
    if (trace) $display("[%0d] result ctx %0d", cycle, res.ctx);
    f.result_seen = 1;
    if (res == want) begin
      passed++;
    end else if (f.corrupt_bit >= 0) begin
      f.mismatches++;
    end else begin
      tb_fail($sformatf(
              "%s result: expected conv %0d iter %0d corr %0d iw %0d fw %0d, seen conv %0d iter %0d corr %0d iw %0d fw %0d",
              frame_text(
                  f
              ),
              want.converged,
              want.iterations,
              want.corrected,
              want.initial_weight,
              want.final_weight,
              res.converged,
              res.iterations,
              res.corrected,
              res.initial_weight,
              res.final_weight
              ));
      dump_frame(f);
    end
    if (!f.exp.converged) frame_done(f);
  endfunction

  function automatic void take_payload();
    tb_frame f;
    int unsigned b;
    ref_word_t mask;
    bit last_want;
    if (payload_open && int'(pay.ctx) != payload_ctx)
      tb_fail($sformatf("payload of ctx %0d interleaved into ctx %0d", pay.ctx, payload_ctx));
    payload_open = !pay.last;
    payload_ctx  = int'(pay.ctx);
    if (!inflight.exists(int'(pay.ctx)) || !inflight[int'(pay.ctx)].result_seen) begin
      tb_fail($sformatf("payload beat for ctx %0d before its result or with no frame", pay.ctx));
      return;
    end
    f = inflight[int'(pay.ctx)];
    b = f.beats_seen;
    mask = ref_payload_mask(f.prof, b);
    last_want = (b == f.exp_pay.size() - 1);
    if (!f.exp.converged) begin
      tb_fail({frame_text(f), " failed frame sends a payload"});
    end else if ((pay.data & mask) != f.exp_pay[b] || pay.last != last_want ||
                 pay.bytes != PayloadBytesW'(f.prof.payload_bytes())) begin
      if (f.corrupt_bit >= 0) f.mismatches++;
      else
        tb_fail($sformatf(
                "%s payload beat %0d: bytes %0d last %0d, expected bytes %0d last %0d, %0d data bits differ",
                frame_text(
                    f
                ),
                b,
                pay.bytes,
                pay.last,
                f.prof.payload_bytes(),
                last_want,
                $countones(
                    (pay.data & mask) ^ f.exp_pay[b]
                )
                ));
      if (f.corrupt_bit < 0) dump_frame(f);
    end else begin
      passed++;
    end
    f.beats_seen++;
    if (pay.last || f.beats_seen >= f.exp_pay.size()) begin
      frame_done(f);
      payload_open = 0;
    end
  endfunction

  // Readies and valids of the decoder stay low in reset
  always @(posedge clk) begin
    if (!rst_n) begin
      if (disp_ready || map_ready) tb_fail("ready output high in reset");
      if (map_req_valid || rd_req_valid || free_valid || res_valid || pay_valid)
        tb_fail("valid output high in reset");
    end
  end

  a_map_req_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      map_req_valid && !map_req_ready |=> map_req_valid && $stable(
      map_req_profile
  ))
  else tb_fail("map request dropped or changed while stalled");

  a_rd_req_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      rd_req_valid && !rd_req_ready |=> rd_req_valid && $stable(
      rd_req
  ))
  else tb_fail("read request dropped or changed while stalled");

  a_free_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      free_valid && !free_ready |=> free_valid && $stable(
      free_slot
  ))
  else tb_fail("slot free dropped or changed while stalled");

  a_res_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      res_valid && !res_ready |=> res_valid && $stable(
      res
  ))
  else tb_fail("result dropped or changed while stalled");

  a_pay_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      pay_valid && !pay_ready |=> pay_valid && $stable(
      pay
  ))
  else tb_fail("payload beat dropped or changed while stalled");

  // Test helpers
  function automatic bit fits(string name);
    return profiles[name].z <= LANES;
  endfunction

  function automatic void set_backpressure(int unsigned percent);
    p_disp = percent;
    p_map_req = percent;
    p_map = percent;
    p_rd = percent;
    p_free = percent;
    p_res = percent;
    p_pay = percent;
    map_delay_max = (percent == 100) ? 0 : 6;
    rd_delay_max = (percent == 100) ? 0 : 8;
  endfunction

  function automatic bit profile_busy(int unsigned num);
    foreach (pending[i]) if (pending[i].prof_num == num) return 1;
    return profile_in_flight(num) || (fetch_active && fetch_num == num);
  endfunction

  // Load a profile under a number, as the profile unit would after a commit
  task automatic load_profile(int unsigned num, string name, gen_t gen);
    while (profile_busy(num)) @(negedge clk);
    table_prof[num] = profiles[name];
    table_name[num] = name;
    table_gen[num] = gen;

    // Pulse the invalidate that the profile unit sends on an accepted open
    inval_profile = profile_t'(num);
    inval_valid = 1'b1;
    @(negedge clk);
    inval_valid = 1'b0;
  endtask

  task automatic set_settings(int unsigned limit, ref_thresh_t t);
    while (pending.size() != 0 || inflight.size() != 0) @(negedge clk);
    max_iter = IterW'(limit);
    thresh   = t;
  endtask

  // Build a frame from a codeword with random errors, or from a given plane
  task automatic make_frame(int unsigned num, int unsigned cw_index, int unsigned errors,
                            ref_word_t given[], output tb_frame f);
    f = new();
    f.id = frame_count++;
    f.prof_num = num;
    f.prof_name = table_name[num];
    f.prof = table_prof[num];
    f.gen = table_gen[num];
    f.cw_index = cw_index;
    f.errors = errors;
    f.corrupt_bit = -1;
    f.max_iter = int'(max_iter);
    f.thresh = thresh;
    if (given.size() != 0) begin
      f.plane = new[given.size()] (given);
    end else begin
      codewords[f.prof_name].get(cw_index % codewords[f.prof_name].count, f.plane);
      ref_add_errors(f.prof, f.plane, errors);
    end
    f.exp = ref_hard_decode(f.prof, f.plane, f.max_iter, f.thresh);
    ref_payload_beats(f.prof, f.exp.bits, f.exp_pay);

    // Fill the padding past N with noise that the decoder must ignore
    for (int unsigned i = f.prof.n_bits(); i < f.plane.size() * BeatW; i++)
      f.plane[i/BeatW][i%BeatW] = 1'($urandom);
  endtask

  function automatic bit ctx_pending(int unsigned c);
    foreach (pending[i]) if (int'(pending[i].ctx) == c) return 1;
    return 0;
  endfunction

  // Reserve a slot and a context, load the slot and queue the dispatch
  task automatic queue_frame(tb_frame f);
    int unsigned s;
    int unsigned c;
    bit found = 0;
    while (!found) begin
      int unsigned start = $urandom_range(PoolSlots - 1);
      for (int unsigned i = 0; i < PoolSlots && !found; i++) begin
        s = (start + i) % PoolSlots;
        found = (slot_state[s] == SlotFree);
      end
      if (!found) @(negedge clk);
    end
    do c = $urandom_range(NumCtx - 1); while (inflight.exists(c) || ctx_pending(c));
    f.slot = slot_t'(s);
    f.ctx = ctx_t'(c);
    slot_state[s] = SlotQueued;
    slot_data[s] = new[f.plane.size()] (f.plane);
    slot_row_read[s] = new[f.plane.size()];
    slot_corrupt[s] = f.corrupt_bit;
    pending.push_back(f);
  endtask

  task automatic send(int unsigned num, int unsigned cw_index, int unsigned errors);
    tb_frame   f;
    ref_word_t none[];
    make_frame(num, cw_index, errors, none, f);
    queue_frame(f);
  endtask

  task automatic send_plane(int unsigned num, ref_word_t plane[], int unsigned cw_index);
    tb_frame f;
    make_frame(num, cw_index, 0, plane, f);
    queue_frame(f);
  endtask

  // Wait until every queued frame has finished
  task automatic drain(int unsigned limit_cycles);
    longint unsigned start = cycle;
    while (pending.size() != 0 || inflight.size() != 0) begin
      @(negedge clk);
      if (cycle - start > longint'(limit_cycles)) begin
        tb_fail($sformatf(
                "watchdog: %0d frames queued and %0d in flight after %0d cycles",
                pending.size(),
                inflight.size(),
                limit_cycles
                ));
        foreach (inflight[c])
        $display(
            "  in flight: %s result %0d beats %0d",
            frame_text(
                inflight[c]
            ),
            inflight[c].result_seen,
            inflight[c].beats_seen
        );
        finish_test();
      end
    end
  endtask

  // Check that nothing is left over once every frame has finished
  task automatic check_quiet(int unsigned cycles);
    int unsigned owned = 0;
    repeat (cycles) begin
      @(negedge clk);
      if (res_valid || pay_valid || free_valid || map_req_valid || rd_req_valid)
        tb_fail("decoder output active with no frame in flight");
    end
    foreach (slot_state[s]) if (slot_state[s] != SlotFree) owned++;
    tb_check(owned == 0, $sformatf("every dispatched slot freed once (%0d frees)", free_count));
  endtask

  function automatic void finish_test();
    int unsigned conv = 0;
    int unsigned most = 0;
    int unsigned iter_sum = 0;
    foreach (finished[i]) begin
      conv += finished[i].exp.converged;
      iter_sum += finished[i].exp.iterations;
      if (finished[i].exp.iterations > most) most = finished[i].exp.iterations;
    end
    $display("frames: %0d finished, %0d converged, %0d failed, %0d iterations at most, %0d in all",
             finished.size(), conv, finished.size() - conv, most, iter_sum);
    tb_finish(test_name);
  endfunction

  // Drop all frames and put the decoder in reset
  task automatic apply_reset(int unsigned cycles);
    u_reset.enter();
    if (trace) $display("[%0d] reset", cycle);
    repeat (cycles) @(negedge clk);
    pending.delete();
    inflight.delete();
    foreach (slot_state[s]) slot_state[s] = SlotFree;
    payload_open = 0;
    flush = 1;
  endtask

  task automatic release_reset();
    u_reset.leave();
    if (trace) $display("[%0d] reset released", cycle);
  endtask

  // Names of the large and small profiles for this lane count
  function automatic string big_name();
    return (LANES >= 256) ? "ent_z256" : "cli_z128";
  endfunction

  function automatic string big_other();
    return (LANES >= 256) ? "ent_z256_b" : "mixed_z64";
  endfunction

  // Test cases
  task automatic test_clean();
    string names[$] = '{big_name(), "z32", "z48", "dense_z32", "mixed_z64", "cli_z128"};
    foreach (names[i]) load_profile(i, names[i], gen_t'(i + 1));
    for (int unsigned n = 0; n < 24; n++) send(n % names.size(), n, 0);
    drain(400000);
    check_quiet(100);
    foreach (finished[i])
      if (finished[i].exp.iterations != 0) tb_fail("clean frame expected with iterations");
  endtask

  task automatic test_correct();
    string names[$] = '{big_name(), "z32", "z48", "dense_z32", "mixed_z64", "cli_z128", "z32_b"};
    foreach (names[i]) load_profile(i, names[i], gen_t'(3 * i));
    for (int unsigned n = 0; n < 40; n++) begin
      int unsigned num = $urandom_range(names.size() - 1);
      int unsigned bits = table_prof[num].n_bits();
      send(num, n, 1 + $urandom_range(bits / 1300 + 2));
    end
    drain(800000);
    check_quiet(100);
  endtask

  task automatic test_mixed();
    load_profile(0, big_name(), 8'd17);
    load_profile(1, "z32", 8'd18);
    load_profile(2, "z48", 8'd19);
    for (int unsigned n = 0; n < 30; n++) begin
      int unsigned num = (n % 3 == 2) ? 2 : n % 2;
      send(num, n, $urandom_range(table_prof[num].n_bits() / 1500 + 1));
    end
    drain(800000);

    // Pairs of each size back to back
    for (int unsigned n = 0; n < 12; n++) send((n / 2) % 2, n, 2);
    drain(400000);
    check_quiet(100);
  endtask

  task automatic test_fail();
    ref_word_t plane[];
    load_profile(0, "z32", 8'd1);
    load_profile(1, big_name(), 8'd2);
    load_profile(2, "mixed_z64", 8'd3);
    load_profile(3, "dense_z32", 8'd4);
    for (int unsigned n = 0; n < 16; n++) begin
      int unsigned num = n % 4;
      send(num, n, table_prof[num].n_bits() / (n < 8 ? 60 : 4));
    end
    drain(800000);

    // Short limits and the all-zero and all-one planes
    set_settings(2, ref_default_thresh());
    for (int unsigned n = 0; n < 8; n++) send(n % 4, n, table_prof[n%4].n_bits() / 300 + 2);
    drain(400000);
    set_settings(16, ref_default_thresh());
    for (int unsigned num = 0; num < 4; num++) begin
      plane = new[table_prof[num].plane_beats()];
      foreach (plane[b]) plane[b] = '0;
      send_plane(num, plane, 0);
      foreach (plane[b]) plane[b] = '1;
      send_plane(num, plane, 0);
    end
    drain(800000);
    check_quiet(100);
  endtask

  task automatic test_wrong();
    ref_cw_set wrong;
    ref_word_t plane[];
    int unsigned index[$];
    string names[$] = '{"z32"};
    if (LANES >= 256) names.push_back("ent_z256");
    foreach (names[i]) begin
      load_profile(i, names[i], gen_t'(40 + i));
      wrong = ref_load_cw({cases_dir, "/", names[i], "_wrong.cw"});
      ref_load_index({cases_dir, "/", names[i], "_wrong.idx"}, index);
      for (int unsigned w = 0; w < wrong.count; w++) begin
        tb_frame f;
        wrong.get(w, plane);
        make_frame(i, index[w], 0, plane, f);
        if (!f.exp.converged || ref_payload_crc_ok(f.prof, f.exp.bits))
          tb_fail($sformatf("%s_wrong plane %0d is no miscorrection in the model", names[i], w));
        queue_frame(f);
      end
    end
    drain(800000);
    check_quiet(100);
  endtask

  task automatic test_reload();
    gen_t gen_a = 8'd254;
    load_profile(3, "z32", gen_a);
    load_profile(4, "z48", 8'd9);
    load_profile(5, big_name(), 8'd100);
    for (int unsigned round = 0; round < 4; round++) begin
      for (int unsigned n = 0; n < 6; n++) begin
        send(3, n + round, 2);
        send((n % 2 == 1) ? 4 : 5, n, 1);
      end

      // Reload profile 3 as soon as its own frames have finished
      load_profile(3, (round % 2 == 0) ? "z32_b" : "z32", gen_a + gen_t'(round + 1));
      for (int unsigned n = 0; n < 4; n++) send(3, n, 2);
      load_profile(5, (round % 2 == 0) ? big_other() : big_name(), 8'd101 + gen_t'(round));
      for (int unsigned n = 0; n < 3; n++) send(5, n, 2);
      drain(800000);
    end

    // Reload another matrix under the same number and generation, as after a
    // generation wrap, so only the invalidate can force the refetch
    load_profile(3, "z32", 8'd50);
    for (int unsigned n = 0; n < 4; n++) send(3, n, 2);
    drain(400000);
    load_profile(3, "z32_b", 8'd50);
    for (int unsigned n = 0; n < 4; n++) send(3, n, 2);
    drain(400000);

    // Sweep the invalidate against the start of another profile's frame, so a
    // drop that meets a frame start in the same cycle is caught when lost
    for (int unsigned k = 0; k < 12; k++) begin
      load_profile(3, (k % 2 == 0) ? "z32" : "z32_b", 8'd60);
      send(3, k, 2);
      send(3, k + 1, 2);
      drain(400000);
      send(4, k, 1);
      while (inflight.size() == 0) @(negedge clk);
      repeat (k) @(negedge clk);
      load_profile(3, (k % 2 == 0) ? "z32_b" : "z32", 8'd60);
      drain(400000);
      send(3, k, 2);
      send(3, k + 1, 2);
      drain(400000);
    end

    // Reload with another geometry under the same number
    load_profile(3, "mixed_z64", 8'd7);
    for (int unsigned n = 0; n < 4; n++) send(3, n, 3);
    drain(400000);
    check_quiet(100);
  endtask

  task automatic test_settings();
    int unsigned limits[7] = '{16, 5, 30, 0, 12, 255, 3};
    ref_thresh_t sets[7] = '{
        48'hCBA987654322,
        48'hCBA987654322,
        48'hBA9876543332,
        48'hCBA987654322,
        48'h766554433211,
        48'hFFFFFFFFFFFF,
        48'h000000000000
    };
    load_profile(0, "z32", 8'd1);
    load_profile(1, "mixed_z64", 8'd2);
    load_profile(2, "dense_z32", 8'd3);
    load_profile(3, "z48", 8'd4);
    foreach (limits[i]) begin
      set_settings(limits[i], sets[i]);
      for (int unsigned n = 0; n < 8; n++) begin
        int unsigned num = n % 4;
        send(num, n + i, (n / 4) * (table_prof[num].n_bits() / 200) + n % 3);
      end
      drain(800000);
    end
    set_settings(16, ref_default_thresh());
    check_quiet(100);
  endtask

  task automatic test_reset();
    for (int unsigned round = 0; round < 6; round++) begin
      gen_t gen_small = gen_t'(10 + 2 * round);
      gen_t gen_big = gen_t'(40 + 2 * round);
      load_profile(0, (round % 2 == 1) ? "z32_b" : "z32", gen_small);
      load_profile(1, big_name(), gen_big);
      for (int unsigned n = 0; n < 4; n++) send(n % 2, n + round, 3);

      // Reset at a different point of the frames each round
      repeat (20 + round * 97 + $urandom_range(40)) @(negedge clk);
      apply_reset(1 + round % 3);

      // Reuse the numbers and generations for other matrices, as a reset
      // clears the profile unit too
      load_profile(0, (round % 2 == 1) ? "z32" : "z32_b", gen_small);
      load_profile(1, big_other(), gen_big);
      send(round % 2, round, 2);
      send(1 - round % 2, round + 1, 2);
      repeat (2) @(negedge clk);
      release_reset();
      drain(400000);
    end
    check_quiet(100);
  endtask

  task automatic test_random();
    string names[$] = '{"z32", "z32_b", "z48", "dense_z32", "mixed_z64", "cli_z128"};
    if (LANES >= 256) begin
      names.push_back("ent_z256");
      names.push_back("ent_z256_b");
    end
    for (int unsigned num = 0; num < NumProfiles; num++)
      load_profile(num, names[$urandom_range(names.size()-1)], gen_t'($urandom));
    for (int unsigned batch = 0; batch < 8; batch++) begin
      if (batch < 6) begin
        set_backpressure(30 + 14 * batch);
      end else begin
        // Starve one side at a time
        p_disp = 5 + $urandom_range(95);
        p_map_req = 5 + $urandom_range(95);
        p_map = 5 + $urandom_range(95);
        p_rd = 5 + $urandom_range(95);
        p_free = 5 + $urandom_range(95);
        p_res = 5 + $urandom_range(95);
        p_pay = 5 + $urandom_range(95);
        map_delay_max = $urandom_range(60);
        rd_delay_max = $urandom_range(24);
      end
      for (int unsigned n = 0; n < 12; n++) begin
        int unsigned num = $urandom_range(NumProfiles - 1);
        send(num, $urandom, $urandom_range(table_prof[num].n_bits() / 700 + 1));
      end
      if (batch % 2 == 1) begin
        int unsigned num = $urandom_range(NumProfiles - 1);
        load_profile(num, names[$urandom_range(names.size()-1)], table_gen[num] + 1);
      end
    end
    drain(2000000);
    check_quiet(100);
  endtask

  // Flip one channel bit behind the model's back to show that the checks
  // see a wrong result or payload
  task automatic test_sense();
    load_profile(0, "z32", 8'd1);
    load_profile(1, big_name(), 8'd2);
    load_profile(2, "mixed_z64", 8'd3);
    for (int unsigned n = 0; n < 12; n++) begin
      tb_frame   f;
      ref_word_t none[];
      make_frame(n % 3, n, n % 4, none, f);
      if (n % 2 == 0) f.corrupt_bit = $urandom_range(f.prof.kb * f.prof.z - 1);
      queue_frame(f);
    end
    drain(400000);
    check_quiet(100);
  endtask

  task automatic test_throughput();
    localparam int unsigned Frames = 40;
    localparam int unsigned Warmup = 4;
    int unsigned errors = (LANES >= 256) ? 24 : 14;
    int unsigned iter_sum = 0;
    int unsigned conv = 0;
    real per_frame;
    real per_frame_all;
    longint unsigned first_dispatch;
    set_backpressure(100);
    load_profile(0, big_name(), 8'd77);
    fetch_count = 0;
    for (int unsigned n = 0; n < Frames; n++) begin
      tb_frame   f;
      ref_word_t none[];
      make_frame(0, n, errors, none, f);
      queue_frame(f);
    end
    drain(400000);
    foreach (finished[i]) begin
      iter_sum += finished[i].exp.iterations;
      conv += finished[i].exp.converged;
    end
    per_frame = real'(finished[Frames-1].t_done - finished[Warmup-1].t_done) / (Frames - Warmup);
    first_dispatch = finished[0].t_dispatch;
    foreach (finished[i])
      if (finished[i].t_dispatch < first_dispatch) first_dispatch = finished[i].t_dispatch;
    per_frame_all = real'(finished[Frames-1].t_done - first_dispatch) / Frames;
    $display(
        "THROUGHPUT %s LANES %0d: %0.1f cycles per frame (steady), %0.1f from first dispatch, %0.2f iterations on average, %0d of %0d converged, %0d map fetches",
        big_name(), LANES, per_frame, per_frame_all, real'(iter_sum) / Frames, conv, Frames,
        fetch_count);
    if (LANES >= 256)
      tb_check(per_frame <= ThroughputLimit, $sformatf(
               "throughput %0.1f cycles per frame within %0d", per_frame, ThroughputLimit));
    tb_check(fetch_count <= 2, $sformatf("%0d column map fetches for one profile", fetch_count));
    check_quiet(100);
  endtask

  // Hold the result or payload sink until no further frame is dispatched, so
  // the frames behind the held one finish decoding and wait behind the port
  task automatic hold_sink(bit payload_side, int unsigned num, int unsigned round,
                           int unsigned errors = 0);
    localparam int unsigned Frames = 10;
    string port = payload_side ? "payload" : "result";
    int unsigned results_before;
    int unsigned beats_before;
    int unsigned dispatched;
    longint unsigned start;

    // Close the port, then queue the frames
    if (payload_side) p_pay = 0;
    else p_res = 0;
    repeat (2) @(negedge clk);
    results_before = result_count;
    beats_before = beat_count;
    start = cycle;
    for (int unsigned n = 0; n < Frames; n++)
      send(num, Frames * round + n, (errors > 0) ? errors : 1 + n % 3);

    // Wait for the held port, then for the dispatches to stop
    while (!(payload_side ? pay_valid : res_valid)) begin
      @(negedge clk);
      if (cycle - start > 400000) begin
        tb_fail($sformatf("round %0d: no %s offered", round, port));
        set_backpressure(100);
        return;
      end
    end
    do begin
      dispatched = dispatch_count;
      repeat (3000) @(negedge clk);
    end while (dispatch_count != dispatched);
    $display("[%0d] round %0d: %s port held on %s, %0d frames dispatched, %0d queued", cycle,
             round, port, table_name[num], Frames - pending.size(), pending.size());
    tb_check(payload_side ? beat_count == beats_before : result_count == results_before, $sformatf(
             "round %0d: nothing taken at the held %s port", round, port));
    tb_check(payload_side ? pay_valid : res_valid, $sformatf(
             "round %0d: %s still offered after the hold", round, port));

    // Open the port and let every frame finish
    set_backpressure(100);
    drain(400000);
    tb_check(result_count == results_before + Frames, $sformatf(
             "round %0d: %0d results after the release", round, Frames));
  endtask

  task automatic test_held();
    string names[$] = '{"z32", big_name(), "z32_n8"};
    foreach (names[i]) load_profile(i, names[i], gen_t'(30 + i));
    set_backpressure(100);
    for (int unsigned round = 0; round < 6; round++) hold_sink(1'(round % 2), round / 2, round);

    // Frames that never converge free their set at once, so a third frame
    // can finish while two results wait at the held result port
    set_settings(2, ref_default_thresh());
    for (int unsigned round = 6; round < 8; round++)
      hold_sink(1'b0, round - 6, round, table_prof[round-6].n_bits() / 4);
    set_settings(16, ref_default_thresh());
    check_quiet(100);
  endtask

  // Smallest geometries, down to two block columns, some of them empty
  task automatic test_tiny();
    int unsigned shapes[5][3] = '{
        '{1, 2, 32},
        '{1, 4, 32},
        '{1, 8, 32},
        '{2, 3, 48},
        '{1, 2, LANES}
    };
    int unsigned most = 0;
    for (int unsigned k = 0; k < 5; k++) begin
      string name = $sformatf("tiny_%0dx%0d_z%0d", shapes[k][0], shapes[k][1], shapes[k][2]);
      ref_profile p = new(name, shapes[k][0], shapes[k][1], shapes[k][2]);

      // Fill only the first and last column of each row
      for (int unsigned r = 0; r < shapes[k][0]; r++) begin
        p.add_entry(r, 0, 3 + r);
        p.add_entry(r, shapes[k][1] - 1, 7 + 2 * r);
      end
      profiles[name] = p;
      load_profile(k, name, gen_t'(70 + k));
    end
    load_profile(5, "z32_n8", 8'd75);
    load_profile(6, "z32_n16", 8'd76);

    // Decode errors on the zero codeword, back to back and under stalls
    for (int unsigned pass = 0; pass < 2; pass++) begin
      set_backpressure(pass == 0 ? 100 : 70);
      $display("[%0d] pass %0d", cycle, pass);
      for (int unsigned n = 0; n < 42; n++) begin
        int unsigned num = n % 7;
        if (num < 5) begin
          ref_word_t plane[] = new[table_prof[num].plane_beats()];
          foreach (plane[b]) plane[b] = '0;
          ref_add_errors(table_prof[num], plane, 1 + n % 3);
          send_plane(num, plane, n);
        end else begin
          send(num, n, 1 + n % 6);
        end
      end
      drain(400000);
    end
    foreach (finished[i]) if (finished[i].exp.iterations > most) most = finished[i].exp.iterations;
    tb_check(most >= 3, $sformatf("small frames took up to %0d iterations", most));
    check_quiet(100);
  endtask

  initial begin
    int unsigned seed;
    automatic
    string
    names[$] = '{
        "ent_z256",
        "ent_z256_b",
        "z32",
        "z32_b",
        "cli_z128",
        "z48",
        "dense_z32",
        "mixed_z64",
        "z32_n8",
        "z32_n16"
    };
    passed = 0;
    inval_valid = 1'b0;
    inval_profile = '0;
    failed = 0;
    cycle = 0;
    frame_count = 0;
    fetch_count = 0;
    free_count = 0;
    dispatch_count = 0;
    result_count = 0;
    beat_count = 0;
    flush = 0;
    presenting = 0;
    payload_open = 0;
    disp_valid = 1'b0;

    // Give the reset a falling edge before the first clock edge
    u_reset.power_on();
    max_iter = IterW'(16);
    thresh   = ref_default_thresh();
    foreach (slot_state[s]) slot_state[s] = SlotFree;
    set_backpressure(70);
    if (!$value$plusargs("cases=%s", cases_dir)) cases_dir = "dv/tests/cases";
    if (!$value$plusargs("dump=%s", dump_dir)) dump_dir = "";
    if (!$value$plusargs("test=%s", test_name)) test_name = "clean";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    trace = $test$plusargs("trace");
    if (!$value$plusargs("cycles=%d", cycle_limit)) cycle_limit = 3000000;
    void'($urandom(seed));

    // Load every profile that fits the lanes
    foreach (names[i]) begin
      automatic ref_profile p = ref_load_profile({cases_dir, "/", names[i], ".prof"});
      if (p.z <= LANES) begin
        profiles[names[i]]  = p;
        codewords[names[i]] = ref_load_cw({cases_dir, "/", names[i], ".cw"});
      end
    end
    $display("test %s, LANES %0d, seed %0d", test_name, LANES, seed);

    repeat (5) @(negedge clk);
    u_reset.release_now();
    repeat (3) @(negedge clk);

    case (test_name)
      "clean": test_clean();
      "correct": test_correct();
      "mixed": test_mixed();
      "fail": test_fail();
      "wrong": test_wrong();
      "reload": test_reload();
      "settings": test_settings();
      "reset": test_reset();
      "random": test_random();
      "throughput": test_throughput();
      "sense": test_sense();
      "held": test_held();
      "tiny": test_tiny();
      default: tb_fail({"unknown test ", test_name});
    endcase

    tb_check(finished.size() > 0, $sformatf("%0d frames finished", finished.size()));
    finish_test();
  end

endmodule

/* verilator lint_on SYNCASYNCNET */
/* verilator lint_on UNUSEDSIGNAL */
/* verilator lint_on DECLFILENAME */
/* verilator lint_on BLKSEQ */
