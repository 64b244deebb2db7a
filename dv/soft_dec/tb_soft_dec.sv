// Soft decoder testbench

// The models update their own state with blocking assignments inside clocked
// processes, frame fields are read only in messages, and rst_n drives both the
// decoder's asynchronous reset and the models' clocked checks
/* verilator lint_off BLKSEQ */
/* verilator lint_off DECLFILENAME */
/* verilator lint_off UNUSEDSIGNAL */
/* verilator lint_off SYNCASYNCNET */

module tb_soft_dec #(
    parameter int unsigned LANES = 128,
    parameter int unsigned MAX_Z = 256
);
  import ks_pkg::*;
  import ks_unit_tb_pkg::*;
  import ks_ref_code_pkg::*;
  import ks_ref_soft_pkg::*;

  localparam int unsigned PoolSlots = 24;
  localparam int unsigned NumCtx = MaxCtx;
  localparam int unsigned SpeedLimit = 1300;
  localparam int unsigned DefaultLimit = 20;
  localparam int unsigned DefaultNorm = 12;

  // Frame and its expected outcome
  class tb_frame;
    int unsigned id;
    string prof_name;
    ref_profile prof;
    int unsigned prof_num;
    gen_t gen;
    int unsigned cw_index;
    int unsigned strobes;
    int unsigned error_permille;
    int unsigned page_type;
    int unsigned bucket;
    ctx_t ctx;
    slot_t slot[MaxReadSlots];
    byte unsigned index[];
    ref_word_t codeword[];
    int unsigned max_iter;
    int unsigned norm;
    llr_set_t llr;
    bit llr_taken;
    bit check_ref;
    ref_soft_result_t exp;
    ref_word_t exp_pay[];
    bit result_seen;
    soft_result_t got;
    int unsigned beats_seen;
    int unsigned pay_diff;
    bit early_payload;
    int unsigned frees;
    longint unsigned t_dispatch;
    longint unsigned t_loaded;
    longint unsigned t_result;
    longint unsigned t_done;
  endclass

  typedef enum int {
    SlotFree,
    SlotQueued,
    SlotDecoder
  } slot_state_e;

  // Clock, reset and DUT
  logic clk;
  logic rst_n;

  soft_cfg_t cfg;

  logic disp_valid;
  logic disp_ready;
  soft_disp_t disp;

  logic list_req_valid;
  logic list_req_ready;
  profile_t list_req_profile;
  logic list_valid;
  logic list_ready;
  circ_beat_t list_beat;

  logic inval_valid;
  profile_t inval_profile;

  logic llr_req_valid;
  logic llr_req_ready;
  llr_key_t llr_req;
  logic llr_rsp_valid;
  llr_set_t llr_rsp;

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
  soft_result_t res;

  logic pay_valid;
  logic pay_ready;
  logic pay_credit;
  payload_beat_t pay;

  // The behavioural model stands in for the RTL in the testbench self-check
`ifdef KS_SOFT_MODEL
  `define KS_SOFT_DUT tb_soft_model
`else
  `define KS_SOFT_DUT ks_soft_dec
`endif

  `KS_SOFT_DUT #(
      .LANES(LANES),
      .MAX_Z(MAX_Z)
  ) u_dut (
      .clk_i             (clk),
      .rst_ni            (rst_n),
      .cfg_i             (cfg),
      .disp_valid_i      (disp_valid),
      .disp_ready_o      (disp_ready),
      .disp_i            (disp),
      .list_req_valid_o  (list_req_valid),
      .list_req_ready_i  (list_req_ready),
      .list_req_profile_o(list_req_profile),
      .list_valid_i      (list_valid),
      .list_ready_o      (list_ready),
      .list_i            (list_beat),
      .inval_valid_i     (inval_valid),
      .inval_profile_i   (inval_profile),
      .llr_req_valid_o   (llr_req_valid),
      .llr_req_ready_i   (llr_req_ready),
      .llr_req_o         (llr_req),
      .llr_rsp_valid_i   (llr_rsp_valid),
      .llr_rsp_i         (llr_rsp),
      .rd_req_valid_o    (rd_req_valid),
      .rd_req_ready_i    (rd_req_ready),
      .rd_req_o          (rd_req),
      .rd_data_valid_i   (rd_data_valid),
      .rd_data_i         (rd_data),
      .free_valid_o      (free_valid),
      .free_ready_i      (free_ready),
      .free_slot_o       (free_slot),
      .res_valid_o       (res_valid),
      .res_ready_i       (res_ready),
      .res_o             (res),
      .pay_valid_o       (pay_valid),
      .pay_ready_i       (pay_ready),
      .pay_o             (pay),
      .pay_credit_i      (pay_credit)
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
  llr_set_t llr_table[int unsigned];
  tb_frame pending[$];
  tb_frame inflight[int unsigned];
  tb_frame llr_wait[$];
  tb_frame finished[$];
  slot_state_e slot_state[PoolSlots];
  tb_frame slot_frame[PoolSlots];
  int unsigned slot_plane[PoolSlots];
  ref_word_t slot_data[PoolSlots][];
  bit slot_row_read[PoolSlots][];
  int unsigned frame_count;
  int unsigned fetch_count;
  int unsigned llr_count;
  int unsigned free_count;
  int unsigned payload_ctx;
  bit payload_open;
  bit flush;
  bit check_ref_default;

  // Backpressure in percent of cycles with ready or valid high
  int unsigned p_disp;
  int unsigned p_list_req;
  int unsigned p_list;
  int unsigned p_llr_req;
  int unsigned p_rd;
  int unsigned p_free;
  int unsigned p_res;
  int unsigned p_pay;
  int unsigned p_credit;
  int unsigned list_delay_max;
  int unsigned rd_extra_max;
  int unsigned llr_latency;

  function automatic string frame_text(tb_frame f);
    return $sformatf(
        "frame %0d (%s cw %0d, S %0d, %0d per mille, profile %0d gen %0d, ctx %0d slots %0d %0d %0d, limit %0d N %0d)",
        f.id,
        f.prof_name,
        f.cw_index,
        f.strobes,
        f.error_permille,
        f.prof_num,
        f.gen,
        f.ctx,
        f.slot[0],
        f.slot[1],
        f.slot[2],
        f.max_iter,
        f.norm
    );
  endfunction

  function automatic int unsigned key_int(llr_key_t key);
    return int'(key);
  endfunction

  function automatic llr_set_t default_llr(bit seven);
    llr_set_t set;
    if (seven) set = '{-5'sd16, -5'sd11, -5'sd7, -5'sd2, 5'sd2, 5'sd7, 5'sd11, 5'sd15};
    else set = '{5'sd9, -5'sd3, 5'sd14, -5'sd8, -5'sd12, -5'sd4, 5'sd4, 5'sd12};
    return set;
  endfunction

  function automatic llr_set_t table_llr(llr_key_t key);
    if (llr_table.exists(key_int(key))) return llr_table[key_int(key)];
    return default_llr(key.seven);
  endfunction

  // Write a failing frame's soft planes for replay
  function automatic void dump_frame(tb_frame f);
    int fd;
    string path;
    ref_word_t beats[];
    if (dump_dir == "") return;
    path = $sformatf("%s/%s_frame%0d.sfr", dump_dir, test_name, f.id);
    fd   = $fopen(path, "w");
    if (fd == 0) return;
    $fdisplay(fd, "# soft planes of %s, %s", test_name, frame_text(f));
    $fdisplay(fd, "frames 1 beats %0d", f.prof.plane_beats());
    $fwrite(fd, "read %0d %0d %0d %0d", f.cw_index, f.strobes, f.max_iter, f.norm);
    for (int i = 0; i < 8; i++) $fwrite(fd, " %0d", int'(f.llr[i]));
    $fwrite(fd, "\n");
    for (int unsigned b = 0; b < MaxReadSlots; b++) begin
      ref_soft_planes(f.prof, f.index, b, beats);
      foreach (beats[i]) $fdisplay(fd, "%064h", beats[i]);
    end
    $fclose(fd);
  endfunction

  // Count cycles and stop a test that hangs outside a drain
  longint unsigned cycle_limit;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (tb_watchdog(cycle_limit)) finish_test();
  end

  // Dispatch source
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
      llr_wait.push_back(f);
      for (int unsigned b = 0; b < f.strobes / 3 + 1; b++) begin
        automatic int unsigned s = int'(f.slot[b]);
        slot_state[s] = SlotDecoder;
        foreach (slot_row_read[s][r]) slot_row_read[s][r] = 0;
      end
      presenting = 0;
    end
    if (flush) begin
      presenting = 0;
      flush = 0;
    end
    if (!presenting && pending.size() > 0 && chance(p_disp)) begin
      disp.ctx <= pending[0].ctx;
      disp.slot <= {pending[0].slot[2], pending[0].slot[1], pending[0].slot[0]};
      disp.strobes <= StrobeW'(pending[0].strobes);
      disp.profile <= profile_t'(pending[0].prof_num);
      disp.gen <= pending[0].gen;
      disp.page_type <= PageTypeW'(pending[0].page_type);
      disp.bucket <= BucketW'(pending[0].bucket);
      presenting = 1;
    end
    disp_valid <= presenting;
  end

  // Circulant list server
  bit fetch_active;
  int unsigned fetch_num;
  int unsigned fetch_entry;
  int unsigned fetch_wait;

  function automatic bit profile_in_flight(int unsigned num);
    foreach (inflight[c]) if (inflight[c].prof_num == num) return 1;
    return 0;
  endfunction

  function automatic circ_beat_t circ_beat(int unsigned num, int unsigned e);
    circ_beat_t b;
    ref_profile p = table_prof[num];
    b.profile = profile_t'(num);
    b.gen = table_gen[num];
    b.geom = p.geom();
    b.row = BlockRowW'(p.entry_row[e]);
    b.col = BlockColW'(p.entry_col[e]);
    b.shift = ShiftW'(p.entry_shift[e]);
    b.last = (e == p.entry_row.size() - 1);
    b.row_last = b.last || (p.entry_row[e+1] != p.entry_row[e]);
    return b;
  endfunction

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      list_req_ready <= 1'b0;
      list_valid <= 1'b0;
      fetch_active = 0;
    end else begin
      automatic bit valid_now = list_valid;
      if (list_req_valid && list_req_ready) begin
        fetch_num = int'(list_req_profile);
        fetch_active = 1;
        fetch_entry = 0;
        fetch_wait = 2 + $urandom_range(list_delay_max);
        fetch_count++;
        if (trace) $display("[%0d] list fetch of profile %0d", cycle, fetch_num);
        if (!profile_in_flight(fetch_num))
          tb_fail($sformatf("circulant list fetch of profile %0d with no frame of it", fetch_num));
        if (table_prof[fetch_num] == null) begin
          tb_fail($sformatf("circulant list fetch of unloaded profile %0d", fetch_num));
          fetch_active = 0;
        end
      end
      if (list_valid && list_ready) begin
        valid_now = 0;
        fetch_entry++;
        if (fetch_entry == table_prof[fetch_num].entry_row.size()) begin
          fetch_active = 0;
        end
      end
      if (fetch_wait > 0) fetch_wait--;
      else if (fetch_active && !valid_now && chance(p_list)) begin
        list_beat <= circ_beat(fetch_num, fetch_entry);
        valid_now = 1;
      end
      list_valid <= valid_now;
      list_req_ready <= !fetch_active && chance(p_list_req);
    end
  end

  // LLR set server, in order and a fixed two cycles after the request
  typedef struct {
    longint unsigned due;
    llr_set_t set;
  } llr_pend_t;
  llr_pend_t llr_pipe[$];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      llr_req_ready <= 1'b0;
      llr_rsp_valid <= 1'b0;
      llr_pipe.delete();
    end else begin
      if (llr_req_valid && llr_req_ready) take_llr_request();
      if (llr_pipe.size() > 0 && llr_pipe[0].due <= cycle + 1) begin
        llr_rsp_valid <= 1'b1;
        llr_rsp <= llr_pipe[0].set;
        void'(llr_pipe.pop_front());
      end else begin
        llr_rsp_valid <= 1'b0;
        llr_rsp <= {$urandom, $urandom};
      end
      llr_req_ready <= chance(p_llr_req);
    end
  end

  function automatic void take_llr_request();
    tb_frame   f;
    llr_key_t  want;
    llr_pend_t entry;
    llr_count++;
    entry.due = cycle + llr_latency;
    entry.set = table_llr(llr_req);
    llr_pipe.push_back(entry);
    if (llr_wait.size() == 0) begin
      tb_fail($sformatf("LLR request %h with no dispatched frame waiting for one", llr_req));
      return;
    end
    f = llr_wait.pop_front();
    want = ref_llr_key(profile_t'(f.prof_num), f.page_type, f.bucket, f.strobes);
    if (llr_req != want) begin
      tb_fail($sformatf("%s LLR key %h, expected %h", frame_text(f), llr_req, want));
      return;
    end
    f.llr = entry.set;
    f.llr_taken = 1;
    if (trace) $display("[%0d] LLR request for frame %0d", cycle, f.id);
    if (f.check_ref) begin
      f.exp = ref_soft_decode(f.prof, f.index, f.strobes, f.llr, f.max_iter, f.norm);
      ref_payload_beats(f.prof, f.exp.bits, f.exp_pay);
    end
  endfunction

  // Staging read port: ready from a flop, data in order after at least
  // StgReadLatency cycles
  typedef struct {
    longint unsigned due;
    beat_t data;
    int frame_id;
  } stage_t;
  stage_t stage_queue[$];
  longint unsigned stage_last_due;
  tb_frame frame_by_id[int unsigned];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_req_ready  <= 1'b0;
      rd_data_valid <= 1'b0;
      stage_queue.delete();
      stage_last_due = 0;
    end else begin
      if (rd_req_valid && rd_req_ready) take_read();
      if (stage_queue.size() > 0 && stage_queue[0].due <= cycle + 1) begin
        automatic stage_t head = stage_queue.pop_front();
        rd_data_valid <= 1'b1;
        rd_data <= head.data;
        if (head.frame_id >= 0 && frame_by_id.exists(head.frame_id))
          frame_by_id[head.frame_id].t_loaded = cycle + 1;
      end else begin
        rd_data_valid <= 1'b0;
        rd_data <= {$urandom, $urandom, $urandom, $urandom, $urandom, $urandom, $urandom, $urandom};
      end
      rd_req_ready <= chance(p_rd);
    end
  end

  function automatic void take_read();
    stage_t entry;
    int unsigned s = int'(rd_req.slot);
    int unsigned b = int'(rd_req.beat);
    entry.data = {$urandom, $urandom, $urandom, $urandom, $urandom, $urandom, $urandom, $urandom};
    entry.frame_id = -1;
    entry.due = cycle + StgReadLatency + $urandom_range(rd_extra_max);
    if (entry.due <= stage_last_due) entry.due = stage_last_due + 1;
    stage_last_due = entry.due;
    if (s >= PoolSlots || slot_state[s] != SlotDecoder) begin
      tb_fail($sformatf("read of slot %0d row %0d that the decoder does not own", s, b));
    end else if (int'(rd_req.plane) != slot_plane[s]) begin
      tb_fail($sformatf(
              "read of slot %0d with plane %0d, the slot holds plane %0d",
              s,
              rd_req.plane,
              slot_plane[s]
              ));
    end else if (b >= slot_data[s].size()) begin
      tb_fail($sformatf(
              "read of slot %0d row %0d past the plane of %0d rows", s, b, slot_data[s].size()));
    end else begin
      entry.data = slot_data[s][b];
      entry.frame_id = int'(slot_frame[s].id);
      slot_row_read[s][b] = 1;
      if (trace) $display("[%0d] read slot %0d plane %0d row %0d", cycle, s, rd_req.plane, b);
    end
    stage_queue.push_back(entry);
  endfunction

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
          slot_frame[s].frees++;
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
      pay_credit <= 1'b0;
      payload_open = 0;
    end else begin
      if (pay_valid && !payload_open) check_offer();
      if (res_valid && res_ready) take_result();
      if (pay_valid && pay_ready) take_payload();
      res_ready <= chance(p_res);
      pay_ready <= chance(p_pay);
      pay_credit <= chance(p_credit);
    end
  end

  // Note the first cycle of each result for the speed figures
  always @(posedge clk) begin
    if (rst_n && res_valid && inflight.exists(
            int'(res.ctx)
        ) && inflight[int'(res.ctx)].t_result == 0)
      inflight[int'(res.ctx)].t_result = cycle;
  end

  // A payload may be offered only after the handshake of its result
  function automatic void check_offer();
    tb_frame f;
    if (!inflight.exists(int'(pay.ctx))) return;
    f = inflight[int'(pay.ctx)];
    if (!f.result_seen && !f.early_payload) begin
      f.early_payload = 1;
      tb_fail({frame_text(f), " payload offered before the result handshake"});
    end
  endfunction

  function automatic void frame_done(tb_frame f);
    f.t_done = cycle;
    finished.push_back(f);
    inflight.delete(int'(f.ctx));
    frame_by_id.delete(f.id);
  endfunction

  function automatic void take_result();
    tb_frame f;
    soft_result_t want;
    if (!inflight.exists(int'(res.ctx)) || inflight[int'(res.ctx)].result_seen) begin
      tb_fail($sformatf("result for ctx %0d with no frame waiting for it", res.ctx));
      return;
    end
    f = inflight[int'(res.ctx)];
    f.result_seen = 1;
    f.got = res;
    if (f.t_result == 0) f.t_result = cycle;
    if (trace) $display("[%0d] result ctx %0d", cycle, res.ctx);
    if (!f.llr_taken) begin
      tb_fail({frame_text(f), " result before its LLR set was fetched"});
      frame_done(f);
      return;
    end
    if (f.check_ref) begin
      want = ref_to_soft_result(f.ctx, f.exp);
      if (res == want) begin
        passed++;
      end else begin
        tb_fail($sformatf(
                "%s result: expected conv %0d iter %0d corr %0d weight %0d, seen conv %0d iter %0d corr %0d weight %0d",
                frame_text(
                    f
                ),
                want.converged,
                want.iterations,
                want.corrected,
                want.final_weight,
                res.converged,
                res.iterations,
                res.corrected,
                res.final_weight
                ));
        dump_frame(f);
      end
    end
    if (res.converged && res.final_weight != 0)
      tb_fail({frame_text(f), " reported converged with a nonzero final weight"});
    if (!res.converged) frame_done(f);
  endfunction

  function automatic void take_payload();
    tb_frame f;
    int unsigned b;
    ref_word_t mask;
    ref_word_t want;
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
    last_want = (b == f.prof.payload_beats() - 1);
    want = f.check_ref ? f.exp_pay[b] : f.codeword[b] & mask;
    if ((pay.data & mask) != (f.codeword[b] & mask)) f.pay_diff++;
    if (!f.got.converged) begin
      tb_fail({frame_text(f), " failed frame sends a payload"});
    end else if ((pay.data & mask) != want || pay.last != last_want ||
                 pay.bytes != PayloadBytesW'(f.prof.payload_bytes())) begin
      if (f.check_ref || pay.last != last_want ||
          pay.bytes != PayloadBytesW'(f.prof.payload_bytes())) begin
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
                    (pay.data & mask) ^ want
                )
                ));
        dump_frame(f);
      end
    end else begin
      passed++;
    end
    f.beats_seen++;
    if (pay.last || f.beats_seen >= f.prof.payload_beats()) begin
      frame_done(f);
      payload_open = 0;
    end
  endfunction

  // Readies and valids of the decoder stay low in reset
  always @(posedge clk) begin
    if (!rst_n && cycle > 2) begin
      if (disp_ready || list_ready) tb_fail("ready output high in reset");
      if (list_req_valid || llr_req_valid || rd_req_valid || free_valid || res_valid || pay_valid)
        tb_fail("valid output high in reset");
    end
  end

  a_list_req_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      list_req_valid && !list_req_ready |=> list_req_valid && $stable(
      list_req_profile
  ))
  else tb_fail("list request dropped or changed while stalled");

  a_llr_req_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      llr_req_valid && !llr_req_ready |=> llr_req_valid && $stable(
      llr_req
  ))
  else tb_fail("LLR request dropped or changed while stalled");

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

  // Phase-one stalls, watched inside the decoder. The watch keeps its own
  // count of edges in the FIFO and of sub-layer results not yet taken, and
  // checks that no edge passes either limit. The behavioural model has no
  // such insides, so its self-check skips the watch.
  localparam int unsigned EdgeFifoDepth = 160;

  int unsigned credit_stalls;
  int unsigned held_stalls;
  int unsigned held_only;
  int unsigned behind_load;
  int unsigned max_edges;

`ifndef KS_SOFT_MODEL
  int unsigned edges_in_fifo;
  int unsigned results_open;
  bit next_loaded;
  int unsigned last_fifo_count;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      edges_in_fifo = 0;
      results_open  = 0;
      next_loaded   = 0;
    end else begin
      automatic bit offered = u_dut.edge_valid && !u_dut.flush_q && !u_dut.edge_head.syndrome;
      automatic bit issued = offered && u_dut.edge_ready;
      automatic bit last_offered = offered && u_dut.edge_head.last;

      // Edge FIFO full: a decode edge must wait
      if (offered && edges_in_fifo == EdgeFifoDepth) begin
        credit_stalls++;
        if (u_dut.edge_ready)
          tb_fail($sformatf("decode edge issued with %0d edges in the FIFO", edges_in_fifo));
      end

      // Result register taken: the last edge of the next sub-layer must wait
      if (last_offered && results_open != 0) begin
        held_stalls++;
        if (!u_dut.u_read.hazard && edges_in_fifo < EdgeFifoDepth) held_only++;
        if (u_dut.edge_ready)
          tb_fail("last edge of a sub-layer issued while the previous result waits");
      end

      // Next frame loaded while the discarded work of the last one drains
      if (u_dut.load_done && u_dut.flush_q) next_loaded = 1;
      if (next_loaded && !u_dut.flush_q) next_loaded = 0;
      if (next_loaded) begin
        behind_load++;
        if (u_dut.write_app_we) tb_fail("APP written by discarded work after the next frame loaded");
        if (u_dut.edge_valid && !u_dut.flush_q)
          tb_fail("next frame started before the discarded work drained");
        if (u_dut.fifo_count > last_fifo_count)
          tb_fail("edge FIFO grew while discarded work drained");
      end
      last_fifo_count = u_dut.fifo_count;

      edges_in_fifo = edges_in_fifo + issued - u_dut.fifo_pop;
      if (edges_in_fifo > max_edges) max_edges = edges_in_fifo;
      results_open = results_open + (issued && u_dut.edge_head.last) -
          (u_dut.done_valid && u_dut.done_ready);
      if (u_dut.core_start && (edges_in_fifo != 0 || results_open != 0))
        tb_fail($sformatf("frame started with %0d edges and %0d results left", edges_in_fifo,
                          results_open));
    end
  end
`endif

  // List copy, watched inside the decoder. Every copy must place each block
  // row at its load-order start, in the processing order of the
  // specification, with each shift split by m. The behavioural model keeps
  // no copy, so its self-check skips the watch.
  int unsigned copies_checked;
  int unsigned copy_inval_tail;
  longint unsigned copy_request_cycle;
  longint unsigned copy_end_cycle;

`ifndef KS_SOFT_MODEL
  int unsigned copy_row[$];
  int unsigned copy_col[$];
  int unsigned copy_shift[$];
  int unsigned copy_z;
  int unsigned copy_mb;
  ks_soft_dec_pkg::circ_entry_t copy_written[int unsigned];

  // Sub-layer count m, the smallest divisor of z that leaves at most LANES rows
  function automatic int unsigned sub_layers(int unsigned z);
    for (int unsigned m = 1; m <= z; m++) if (z % m == 0 && z / m <= LANES) return m;
    return z;
  endfunction

  function automatic void check_copy();
    int unsigned start[MaxRows];
    int unsigned degree[MaxRows];
    bit member[MaxRows][MaxCols];
    int unsigned shift_of[MaxRows][MaxCols];
    int unsigned m = sub_layers(copy_z);
    int unsigned wrong = 0;
    string first_wrong = "";

    // Gather the rows in load order
    foreach (degree[r]) degree[r] = 0;
    foreach (member[r, c]) member[r][c] = 0;
    foreach (copy_row[i]) begin
      automatic int unsigned r = copy_row[i];
      if (degree[r] == 0) start[r] = i;
      degree[r]++;
      member[r][copy_col[i]] = 1;
      shift_of[r][copy_col[i]] = copy_shift[i];
    end
    tb_check(copy_written.size() == copy_row.size(), $sformatf(
             "list copy writes %0d entries for %0d beats", copy_written.size(), copy_row.size()));

    // Walk each row in its processing order
    for (int unsigned r = 0; r < copy_mb; r++) begin
      automatic int unsigned p = (r + copy_mb - 1) % copy_mb;
      automatic int unsigned q = (r + 2 * copy_mb - 2) % copy_mb;
      automatic int unsigned addr = start[r];
      if (int'(u_dut.u_list.row_start_q[r]) != start[r] ||
          int'(u_dut.u_list.row_degree_q[r]) != degree[r]) begin
        wrong++;
        if (first_wrong == "")
          first_wrong = $sformatf("row %0d starts at %0d with degree %0d, expected %0d and %0d", r,
                                  u_dut.u_list.row_start_q[r], u_dut.u_list.row_degree_q[r],
                                  start[r], degree[r]);
      end
      for (int unsigned group = 0; group < 3; group++) begin
        for (int unsigned c = 0; c < MaxCols; c++) begin
          automatic bit in_p = member[p][c];
          automatic bit in_q = (r != 1) && member[q][c];
          automatic ks_soft_dec_pkg::circ_entry_t want;
          if (!member[r][c] || group != (!in_p ? 0 : !in_q ? 1 : 2)) continue;
          want.col = BlockColW'(c);
          want.shift_div = 8'(shift_of[r][c] / m);
          want.shift_mod = 2'(shift_of[r][c] % m);
          if (!copy_written.exists(addr) || copy_written[addr] != want) begin
            wrong++;
            if (first_wrong == "")
              first_wrong = $sformatf(
                  "row %0d entry %0d at address %0d: column %0d shift %0d / %0d expected, %s", r,
                  addr - start[r], addr, c, want.shift_div, want.shift_mod,
                  copy_written.exists(addr) ? $sformatf(
                      "column %0d shift %0d / %0d written", copy_written[addr].col,
                      copy_written[addr].shift_div, copy_written[addr].shift_mod) : "not written");
          end
          addr++;
        end
      end
    end
    if (wrong != 0)
      tb_fail($sformatf("list copy of %0d rows: %0d entries out of order, first %s", copy_mb,
                        wrong, first_wrong));
    copies_checked++;
  endfunction

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      copy_row.delete();
      copy_col.delete();
      copy_shift.delete();
      copy_written.delete();
    end else begin
      // Start a copy at the list request
      if (list_req_valid && list_req_ready) begin
        copy_row.delete();
        copy_col.delete();
        copy_shift.delete();
        copy_written.delete();
        copy_request_cycle = cycle;
      end

      // Note the beats, the writes and invalidates after the last beat
      if (list_valid && list_ready) begin
        copy_row.push_back(int'(list_beat.row));
        copy_col.push_back(int'(list_beat.col));
        copy_shift.push_back(int'(list_beat.shift));
        copy_z  = int'(list_beat.geom.z);
        copy_mb = int'(list_beat.geom.mb);
      end
      if (inval_valid && inval_profile == u_dut.u_list.profile_q && !u_dut.u_list.fetching_q &&
          u_dut.u_list.copying)
        copy_inval_tail++;
      if (u_dut.u_list.write_q) begin
        automatic int unsigned addr = int'(u_dut.u_list.waddr_q);
        if (copy_written.exists(addr)) tb_fail($sformatf("list copy address %0d written twice", addr));
        copy_written[addr] = u_dut.u_list.wdata_q;
      end
      if (u_dut.u_list.write_last_q) begin
        copy_end_cycle = cycle;
        check_copy();
      end
    end
  end
`endif

  // Test helpers
  function automatic bit fits(string name);
    return profiles.exists(name) && profiles[name].z <= MAX_Z;
  endfunction

  function automatic void set_backpressure(int unsigned percent);
    p_disp = percent;
    p_list_req = percent;
    p_list = percent;
    p_llr_req = percent;
    p_rd = percent;
    p_free = percent;
    p_res = percent;
    p_pay = percent;
    p_credit = percent;
    list_delay_max = (percent == 100) ? 0 : 6;
    rd_extra_max = (percent == 100) ? 0 : 5;
  endfunction

  function automatic bit profile_busy(int unsigned num);
    foreach (pending[i]) if (pending[i].prof_num == num) return 1;
    return profile_in_flight(num) || (fetch_active && fetch_num == num);
  endfunction

  // Load a profile under a number, as the profile unit would after a commit
  task automatic load_profile(int unsigned num, string name, gen_t gen);
    if (!fits(name)) $fatal(1, "profile %s does not fit MAX_Z %0d", name, MAX_Z);
    while (profile_busy(num)) @(negedge clk);
    table_prof[num] = profiles[name];
    table_name[num] = name;
    table_gen[num]  = gen;
    pulse_invalidate(num);
  endtask

  // Pulse the invalidate that the profile unit sends on an accepted open
  task automatic pulse_invalidate(int unsigned num);
    inval_profile = profile_t'(num);
    inval_valid   = 1'b1;
    @(negedge clk);
    inval_valid = 1'b0;
  endtask

  task automatic wait_idle();
    while (pending.size() != 0 || inflight.size() != 0) @(negedge clk);
  endtask

  task automatic set_settings(int unsigned limit, int unsigned norm);
    wait_idle();
    cfg.max_iter = IterW'(limit);
    cfg.norm = NormW'(norm);
  endtask

  // Build a frame from a codeword read with random noise
  task automatic make_frame(int unsigned num, int unsigned cw_index, int unsigned strobes,
                            int unsigned error_permille, output tb_frame f);
    f = new();
    f.id = frame_count++;
    f.prof_num = num;
    f.prof_name = table_name[num];
    f.prof = table_prof[num];
    f.gen = table_gen[num];
    f.cw_index = cw_index % codewords[f.prof_name].count;
    f.strobes = strobes;
    f.error_permille = error_permille;
    f.page_type = $urandom_range(NumPageTypes - 1);
    f.bucket = $urandom_range(3);
    f.max_iter = int'(cfg.max_iter);
    f.norm = int'(cfg.norm);
    f.check_ref = check_ref_default;
    codewords[f.prof_name].get(f.cw_index, f.codeword);
    ref_soft_read(f.prof, f.codeword, strobes, error_permille, f.index);
  endtask

  // Make a frame of a stored read and give its LLR set to the table
  task automatic make_file_frame(int unsigned num, ref_soft_frame sf, output tb_frame f);
    make_frame(num, sf.cw_index, sf.strobes, 0, f);
    ref_soft_index(f.prof, sf.plane0, sf.plane1, sf.plane2, f.index);
    llr_table[key_int(ref_llr_key(profile_t'(num), f.page_type, f.bucket, f.strobes))] = sf.llr;
  endtask

  function automatic bit ctx_pending(int unsigned c);
    foreach (pending[i]) if (int'(pending[i].ctx) == c) return 1;
    return 0;
  endfunction

  // Reserve slots and a context, fill the slots and queue the dispatch
  task automatic queue_frame(tb_frame f);
    int unsigned planes = f.strobes / 3 + 1;
    int unsigned found;
    int unsigned c;
    int unsigned chosen[MaxReadSlots];
    forever begin
      int unsigned start = $urandom_range(PoolSlots - 1);
      found = 0;
      for (int unsigned i = 0; i < PoolSlots && found < planes; i++) begin
        int unsigned s = (start + i) % PoolSlots;
        if (slot_state[s] == SlotFree) chosen[found++] = s;
      end
      if (found == planes) break;
      @(negedge clk);
    end
    do c = $urandom_range(NumCtx - 1); while (inflight.exists(c) || ctx_pending(c));
    f.ctx = ctx_t'(c);

    // Point an unused third slot outside the pool, so that a read of it fails
    f.slot[2] = slot_t'($urandom_range(2 ** SlotW - 1, PoolSlots));
    for (int unsigned b = 0; b < planes; b++) begin
      int unsigned s = chosen[b];
      ref_word_t beats[];
      f.slot[b] = slot_t'(s);
      slot_state[s] = SlotQueued;
      slot_frame[s] = f;
      slot_plane[s] = b;
      ref_soft_planes(f.prof, f.index, b, beats);

      // Fill the padding past N with noise that the decoder must ignore
      for (int unsigned i = f.prof.n_bits(); i < beats.size() * BeatW; i++)
      beats[i/BeatW][i%BeatW] = 1'($urandom);
      slot_data[s] = beats;
      slot_row_read[s] = new[beats.size()];
    end
    frame_by_id[f.id] = f;
    pending.push_back(f);
  endtask

  task automatic send(int unsigned num, int unsigned cw_index, int unsigned strobes,
                      int unsigned error_permille);
    tb_frame f;
    make_frame(num, cw_index, strobes, error_permille, f);
    queue_frame(f);
  endtask

  // Wait until every queued frame has finished
  task automatic drain(longint unsigned limit_cycles);
    longint unsigned start = cycle;
    while (pending.size() != 0 || inflight.size() != 0) begin
      @(negedge clk);
      if (cycle - start > limit_cycles) begin
        tb_fail($sformatf(
                "watchdog: %0d frames queued and %0d in flight after %0d cycles",
                pending.size(),
                inflight.size(),
                limit_cycles
                ));
        foreach (inflight[c])
        $display(
            "  in flight: %s LLR %0d result %0d beats %0d frees %0d",
            frame_text(
                inflight[c]
            ),
            inflight[c].llr_taken,
            inflight[c].result_seen,
            inflight[c].beats_seen,
            inflight[c].frees
        );
        finish_test();
      end
    end
  endtask

  // Check that nothing is left over once every frame has finished
  task automatic check_quiet(int unsigned cycles);
    int unsigned owned = 0;
    bit active = 0;
    repeat (cycles) begin
      @(negedge clk);
      if (res_valid || pay_valid || free_valid || list_req_valid || llr_req_valid || rd_req_valid)
        active = 1;
    end
    tb_check(!active, "decoder outputs quiet with no frame in flight");
    foreach (slot_state[s]) if (slot_state[s] != SlotFree) owned++;
    tb_check(owned == 0, $sformatf("every dispatched slot freed once (%0d frees)", free_count));
    tb_check(llr_wait.size() == 0, $sformatf("one LLR request per frame (%0d)", llr_count));
  endtask

  function automatic void finish_test();
    int unsigned conv = 0;
    int unsigned most = 0;
    int unsigned iter_sum = 0;
    foreach (finished[i]) begin
      conv += finished[i].got.converged;
      iter_sum += finished[i].got.iterations;
      if (finished[i].got.iterations > most) most = finished[i].got.iterations;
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
    llr_wait.delete();
    frame_by_id.delete();
    foreach (slot_state[s]) slot_state[s] = SlotFree;
    payload_open = 0;
    flush = 1;
  endtask

  task automatic release_reset();
    u_reset.leave();
    if (trace) $display("[%0d] reset released", cycle);
  endtask

  // Profiles for this build
  function automatic string big_name();
    return (MAX_Z >= 256) ? "ent_z256" : "cli_z128";
  endfunction

  function automatic void usable(output string names[$]);
    string all[$] = '{
        "z32",
        "z48",
        "soft_dense_z32",
        "soft_hazard_z64",
        "soft_cli_z80",
        "soft_cli_z96",
        "soft_cli_z112",
        "cli_z128",
        "soft_hazard_z256",
        "ent_z256"
    };
    names = {};
    foreach (all[i]) if (fits(all[i])) names.push_back(all[i]);
  endfunction

  // Test cases
  task automatic test_profiles();
    string names[$];
    usable(names);
    foreach (names[i]) begin
      load_profile(i, names[i], gen_t'(i + 1));
      $display("[%0d] profile %s", cycle, names[i]);
      for (int unsigned n = 0; n < 3; n++)
      send(i, n, (n == 1) ? 3 : 7, (names[i] == "soft_dense_z32") ? n : 4 + 6 * n);
      drain(2000000);
    end
    check_quiet(100);
  endtask

  task automatic test_mixed();
    string names[$];
    usable(names);
    foreach (names[i]) load_profile(i, names[i], gen_t'(3 * i + 5));
    for (int unsigned n = 0; n < 30; n++) begin
      int unsigned num = (n % 2 == 0) ? names.size() - 1 : $urandom_range(names.size() - 2);
      send(num, n, (n % 3 == 0) ? 3 : 7, 2 + $urandom_range(14));
    end
    drain(6000000);
    check_quiet(100);
  endtask

  // Cross-check frames with the settings that the generator chose
  task automatic test_xchk();
    string names[$];
    usable(names);
    foreach (names[i]) begin
      string file = names[i].substr(0, 4) == "soft_" ? names[i] : {"soft_", names[i]};
      ref_soft_set set = ref_load_soft({cases_dir, "/", file, ".xchk.sfr"});
      load_profile(0, names[i], gen_t'(20 + i));
      $display("[%0d] cross-check frames of %s", cycle, names[i]);
      foreach (set.frames[k]) begin
        ref_soft_frame sf = set.frames[k];
        tb_frame f;
        set_settings(sf.max_iter, sf.norm);
        make_file_frame(0, sf, f);
        queue_frame(f);
        drain(4000000);
        if (f.exp.converged != sf.exp_converged || f.exp.iterations != sf.exp_iterations)
          tb_fail($sformatf("%s frame %0d: model and file disagree", names[i], k));
      end
    end
    set_settings(DefaultLimit, DefaultNorm);
    check_quiet(100);
  endtask

  // A profile whose rows 0, 3 and 5 hold a single circulant, each frame
  // checked against the generator's results and the reference. Frames of
  // z32 in between make the decoder fetch the list again.
  task automatic test_single();
    ref_soft_set set = ref_load_soft({cases_dir, "/soft_single_z64.xchk.sfr"});
    load_profile(0, "soft_single_z64", 8'd90);
    load_profile(1, "z32", 8'd91);
    for (int unsigned pct = 100; pct >= 70; pct -= 30) begin
      set_backpressure(pct);
      $display("[%0d] single: cross-check frames at %0d%% ready", cycle, pct);
      foreach (set.frames[k]) begin
        ref_soft_frame sf = set.frames[k];
        tb_frame f;
        set_settings(sf.max_iter, sf.norm);
        make_file_frame(0, sf, f);
        queue_frame(f);
        if (pct < 100) send(1, k, (k % 2 == 0) ? 7 : 3, 8);
        drain(4000000);
        if (f.exp.converged != sf.exp_converged || f.exp.iterations != sf.exp_iterations)
          tb_fail($sformatf("single frame %0d: model and file disagree", k));
      end
    end

    // Then noisy reads of both profiles back to back
    set_settings(DefaultLimit, DefaultNorm);
    $display("[%0d] single: random reads at 70%% ready", cycle);
    for (int unsigned n = 0; n < 24; n++)
    send((n % 3 == 2) ? 1 : 0, n, (n % 4 < 2) ? 7 : 3, 4 + 2 * (n % 8));
    drain(4000000);
    check_quiet(100);
  endtask

  task automatic test_limits();
    int unsigned limits[4] = '{0, 1, 255, 2};
    load_profile(0, "z32", 8'd1);
    load_profile(1, "soft_hazard_z64", 8'd2);
    load_profile(2, "z48", 8'd3);
    foreach (limits[i]) begin
      set_settings(limits[i], DefaultNorm);
      $display("[%0d] iteration limit %0d", cycle, limits[i]);
      for (int unsigned n = 0; n < 9; n++) send(n % 3, n + i, 7, (n / 3) * 12);
      drain(8000000);
    end
    set_settings(DefaultLimit, DefaultNorm);
    check_quiet(100);
  endtask

  task automatic test_fail();
    load_profile(0, "z32", 8'd1);
    load_profile(1, big_name(), 8'd2);
    load_profile(2, "soft_cli_z96", 8'd3);
    for (int unsigned n = 0; n < 9; n++) send(n % 3, n, (n % 2 == 1) ? 3 : 7, 250);
    drain(8000000);
    check_quiet(100);
    foreach (finished[i])
      if (finished[i].exp.converged)
        tb_fail($sformatf("frame %0d converged where a failing frame was meant", finished[i].id));
  endtask

  task automatic test_wrong();
    string names[$] = '{"z32"};
    if (MAX_Z >= 256) names.push_back("ent_z256");
    foreach (names[i]) begin
      ref_soft_set set = ref_load_soft({cases_dir, "/soft_", names[i], "_wrong.sfr"});
      load_profile(i, names[i], gen_t'(40 + i));
      foreach (set.frames[k]) begin
        ref_soft_frame sf = set.frames[k];
        tb_frame f;
        set_settings(sf.max_iter, sf.norm);
        make_file_frame(i, sf, f);
        queue_frame(f);
        drain(4000000);
        tb_check(f.exp.converged && f.got.converged && f.pay_diff > 0 && !ref_payload_crc_ok(
                 f.prof, f.exp.bits), $sformatf(
                 "%s wrong frame %0d: reference and decoder call it decoded, payload %0d beats off the encoded one",
                 names[i],
                 k,
                 f.pay_diff
                 ));
      end
    end
    set_settings(DefaultLimit, DefaultNorm);
    check_quiet(100);
  endtask

  task automatic test_strobes();
    load_profile(0, "z48", 8'd9);
    load_profile(1, "soft_cli_z80", 8'd10);
    for (int unsigned n = 0; n < 16; n++) send(n % 2, n, (n % 4 < 2) ? 3 : 7, 4 + n);
    drain(6000000);

    // Rewrite the LLR sets while frames are in flight; each frame keeps
    // the set it fetched
    for (int unsigned n = 0; n < 16; n++) begin
      send(n % 2, n, (n % 3 == 0) ? 3 : 7, 12);
      repeat ($urandom_range(400)) @(negedge clk);
      for (int unsigned k = 0; k < 4; k++) begin
        llr_key_t key = ref_llr_key(
            profile_t'(n % 2), $urandom_range(3), $urandom_range(3), (k % 2 == 1) ? 7 : 3
        );
        llr_set_t set;
        foreach (set[i]) set[i] = llr_t'($urandom);
        llr_table[key_int(key)] = set;
      end
    end
    drain(6000000);
    check_quiet(100);
  endtask

  task automatic test_norm();
    int unsigned factors[6] = '{16, 0, 8, 11, 15, 12};
    load_profile(0, "z32", 8'd1);
    load_profile(1, "soft_cli_z112", 8'd2);
    foreach (factors[i]) begin
      set_settings(DefaultLimit, factors[i]);
      $display("[%0d] normalization %0d / 16", cycle, factors[i]);
      for (int unsigned n = 0; n < 6; n++) send(n % 2, n + i, (n % 3 == 0) ? 3 : 7, 6 + 3 * n);
      drain(6000000);
    end
    set_settings(DefaultLimit, DefaultNorm);
    check_quiet(100);
  endtask

  // Factors below 8 / 16, the only ones at which the clip of |Q| at 63 changes a message
  task automatic test_norm_low();
    int unsigned factors[6] = '{7, 6, 5, 4, 3, 2};
    load_profile(0, "z32", 8'd1);
    load_profile(1, "z48", 8'd2);
    foreach (factors[i]) begin
      set_settings(DefaultLimit, factors[i]);
      $display("[%0d] normalization %0d / 16", cycle, factors[i]);
      for (int unsigned n = 0; n < 16; n++) send(n % 2, n + 16 * i, (n % 4 == 3) ? 3 : 7, 2 + 2 * n);
      drain(6000000);
    end
    set_settings(DefaultLimit, DefaultNorm);
    check_quiet(100);
  endtask

  // Frames whose result changes if |Q| is clipped at 127 instead of 63
  task automatic test_clip();
    ref_soft_set set = ref_load_soft({cases_dir, "/soft_z32_clip.sfr"});
    load_profile(0, "z32", 8'd60);
    foreach (set.frames[k]) begin
      ref_soft_frame sf = set.frames[k];
      tb_frame f;
      set_settings(sf.max_iter, sf.norm);
      $display("[%0d] clip frame %0d at normalization %0d / 16", cycle, k, sf.norm);
      make_file_frame(0, sf, f);
      queue_frame(f);
      drain(4000000);
      tb_check(f.exp.converged == sf.exp_converged && f.exp.iterations == sf.exp_iterations &&
                   f.exp.corrected == sf.exp_corrected && f.exp.final_weight == sf.exp_weight,
               $sformatf("clip frame %0d: model and file agree", k));
    end
    set_settings(DefaultLimit, DefaultNorm);
    check_quiet(100);
  endtask

  task automatic test_reload();
    gen_t gen_a = 8'd254;
    load_profile(3, "z32", gen_a);
    load_profile(4, "soft_hazard_z64", 8'd9);
    load_profile(5, big_name(), 8'd100);
    for (int unsigned round = 0; round < 4; round++) begin
      for (int unsigned n = 0; n < 4; n++) begin
        send(3, n + round, 7, 12);
        send((n % 2 == 1) ? 4 : 5, n, 7, 8);
      end

      // Reload profile 3 with another matrix once its frames have finished
      load_profile(3, (round % 2 == 0) ? "z48" : "z32", gen_a + gen_t'(round + 1));
      for (int unsigned n = 0; n < 3; n++) send(3, n, 3, 12);
      load_profile(5, (round % 2 == 0) ? "soft_cli_z96" : big_name(), 8'd101 + gen_t'(round));
      for (int unsigned n = 0; n < 2; n++) send(5, n, 7, 10);
      drain(8000000);
    end

    // Same number and generation, another matrix: only the invalidate can
    // force the refetch
    load_profile(3, "z32", 8'd50);
    for (int unsigned n = 0; n < 3; n++) send(3, n, 7, 12);
    drain(2000000);
    load_profile(3, "soft_dense_z32", 8'd50);
    for (int unsigned n = 0; n < 3; n++) send(3, n, 7, 12);
    drain(4000000);

    // Invalidate another profile while a frame starts
    for (int unsigned k = 0; k < 8; k++) begin
      load_profile(3, (k % 2 == 0) ? "z32" : "z48", 8'd60);
      send(3, k, 7, 8);
      drain(2000000);
      send(4, k, 7, 8);
      while (inflight.size() == 0) @(negedge clk);
      repeat (k) @(negedge clk);
      load_profile(3, (k % 2 == 0) ? "z48" : "z32", 8'd60);
      drain(2000000);
      send(3, k, 7, 8);
      drain(2000000);
    end
    check_quiet(100);
  endtask

  // Run one frame with an invalidate of its profile near the list fetch, k
  // cycles after the request is raised or, with after_last set, in the
  // cycle after the last beat. The frame must decode with the list it
  // fetched. The next frame then carries the same number and generation
  // with another matrix and no invalidate of its own, so only a dropped
  // copy makes it decode right.
  task automatic reopen_round(int unsigned round, int unsigned k, bit after_last,
                              output int unsigned phase);
    int unsigned length;
    reopen_pair((round % 2 == 0) ? "z32" : "z48", (round % 2 == 0) ? "z48" : "z32", round, k,
                after_last, phase, length);
  endtask

  // The same round on two named profiles, giving the cycles from the list
  // request to the last write of the first frame's copy
  task automatic reopen_pair(string first, string second, int unsigned round, int unsigned k,
                             bit after_last, output int unsigned phase, output int unsigned length);
    int unsigned fetches_at_start = fetch_count;
    tb_frame f;

    // Start a frame that misses the copy
    load_profile(0, first, 8'd80);
    make_frame(0, round, (k % 2 == 0) ? 7 : 3, 10, f);
    queue_frame(f);
    while (f.t_dispatch == 0 || !list_req_valid) @(negedge clk);

    // Place the invalidate
    if (after_last) begin
      while (fetch_count == fetches_at_start || fetch_active) @(negedge clk);
    end else begin
      repeat (k) @(negedge clk);
    end
    phase = (fetch_count == fetches_at_start) ? 0 : fetch_active ? 1 : 2;
    pulse_invalidate(0);
    drain(2000000);
    length = int'(copy_end_cycle - copy_request_cycle);
    tb_check(fetch_count == fetches_at_start + 1, $sformatf(
             "reopen k %0d: %0d list fetches for the first frame", k,
             fetch_count - fetches_at_start));

    // Swap the matrix behind the same number and generation
    table_prof[0] = profiles[second];
    table_name[0] = second;
    send(0, round + 1, 7, 10);
    drain(2000000);
    tb_check(fetch_count == fetches_at_start + 2, $sformatf(
             "reopen k %0d phase %0d: list fetched again after the invalidate", k, phase));
  endtask

  // Sweep the invalidate from the first cycle of the list request to past
  // the last beat. The specification does not say whether the two cycles
  // before the request belong to the fetch, so the sweep leaves them out.
  task automatic test_reopen();
    int unsigned rounds = 0;
    int unsigned count[3] = '{0, 0, 0};
    int unsigned span = profiles["z32"].entry_row.size() + 12;
    for (int unsigned pct = 100; pct >= 70; pct -= 30) begin
      set_backpressure(pct);
      $display("[%0d] reopen: invalidates swept over the fetch at %0d%% ready", cycle, pct);

      // Step one cycle at a time near the start and the end of the fetch
      for (int unsigned k = 0; k <= span; k += (pct < 100) ? 7 : (k < 6 || k + 18 > span) ? 1 : 8)
      begin
        int unsigned phase;
        reopen_round(rounds, k, 1'b0, phase);
        count[phase]++;
        rounds++;
      end
    end
    $display("[%0d] reopen: %0d rounds, invalidates %0d with the request waiting, %0d during the beats, %0d after",
             cycle, rounds, count[0], count[1], count[2]);
    tb_check(count[1] > 0, "invalidates met a running fetch");
    check_quiet(100);
  endtask

  // Invalidate in the cycle after the last beat of the fetch
  task automatic test_reopen_end();
    for (int unsigned round = 0; round < 6; round++) begin
      int unsigned phase;
      set_backpressure((round < 3) ? 100 : 70);
      $display("[%0d] reopen_end: round %0d", cycle, round);
      reopen_round(round, 0, 1'b1, phase);
    end
    check_quiet(100);
  endtask

  // Move column 0 of soft_light_z128 from row 0 to the end of row 11, so that
  // row 0 holds one circulant and row 11 arrives out of column order. The
  // codewords of the original code serve as reads.
  function automatic void add_light_row0();
    ref_profile base = profiles["soft_light_z128"];
    ref_profile p = new("light_row0", base.mb, base.nb, base.z);
    int moved = -1;
    foreach (base.entry_row[e]) begin
      if (base.entry_row[e] == 0 && moved < 0) moved = e;
      else p.add_entry(base.entry_row[e], base.entry_col[e], base.entry_shift[e]);
    end
    p.add_entry(base.mb - 1, base.entry_col[moved], base.entry_shift[moved]);
    profiles["light_row0"]  = p;
    codewords["light_row0"] = codewords["soft_light_z128"];
  endfunction

  // Back-to-back copies of one, two and twelve block rows, of dense rows and
  // of a row 0 with one circulant, each with the invalidate of its profile
  // swept over the copy and its reordered tail
  task automatic test_order_copy();
    string names[$] = '{"z32_n8", "soft_wide_z64", "light_row0", "soft_single_z64", "soft_dense_z32"};
    int unsigned rounds = 0;
    add_light_row0();
    for (int unsigned pct = 100; pct >= 70; pct -= 30) begin
      set_backpressure(pct);
      foreach (names[i]) begin
        string second = names[(i+1)%names.size()];
        int unsigned phase;
        int unsigned length;
        int unsigned step;

        // Time the copy, then place the invalidate after the request
        reopen_pair(names[i], second, rounds++, 0, 1'b0, phase, length);
        $display("[%0d] order_copy: %s at %0d%% ready, copy of %0d cycles", cycle, names[i], pct,
                 length);
        for (int unsigned k = 1; k <= length + 2; k += step) begin
          reopen_pair(names[i], second, rounds++, k, 1'b0, phase, length);
          step = (pct < 100) ? length / 5 + 1 : (length <= 80 || k < 4 || k + 12 > length) ? 1 :
              length / 6;
        end
      end
    end
    $display("[%0d] order_copy: %0d rounds, %0d copies checked, %0d invalidates after the last beat",
             cycle, rounds, copies_checked, copy_inval_tail);
`ifndef KS_SOFT_MODEL
    tb_check(copies_checked >= 2 * rounds, $sformatf("%0d list copies checked in %0d rounds",
                                                     copies_checked, rounds));
    tb_check(copy_inval_tail > 0, $sformatf("%0d invalidates met a copy after its last beat",
                                            copy_inval_tail));
`endif
    check_quiet(100);
  endtask

  task automatic test_reset();
    for (int unsigned round = 0; round < 6; round++) begin
      gen_t gen_small = gen_t'(10 + 2 * round);
      gen_t gen_big = gen_t'(40 + 2 * round);
      load_profile(0, (round % 2 == 1) ? "z48" : "z32", gen_small);
      load_profile(1, big_name(), gen_big);
      for (int unsigned n = 0; n < 4; n++) send(n % 2, n + round, 7, 10);

      // Reset at a different point of the frames each round
      repeat (20 + round * 700 + $urandom_range(400)) @(negedge clk);
      apply_reset(1 + round % 3);

      // Reuse the numbers and generations for other matrices, as a reset
      // clears the profile unit too, and present a dispatch, an invalidate
      // and free LLR and list ports in the first cycle after reset
      load_profile(0, (round % 2 == 1) ? "z32" : "z48", gen_small);
      load_profile(1, (round % 2 == 1) ? "soft_hazard_z64" : big_name(), gen_big);
      p_disp = 100;
      send(round % 2, round, 3, 8);
      send(1 - round % 2, round + 1, 7, 8);
      repeat (2) @(negedge clk);
      fork
        release_reset();
        begin
          @(negedge clk);
          inval_profile = 2;
          inval_valid   = 1'b1;
          @(negedge clk);
          inval_valid = 1'b0;
        end
      join
      drain(4000000);
      set_backpressure(70);
    end
    check_quiet(100);
  endtask

  task automatic test_random();
    string names[$];
    usable(names);
    for (int unsigned num = 0; num < NumProfiles; num++)
      load_profile(num, names[$urandom_range(names.size()-1)], gen_t'($urandom));
    for (int unsigned batch = 0; batch < 8; batch++) begin
      if (batch < 6) begin
        set_backpressure(30 + 14 * batch);
      end else begin
        // Starve one side at a time
        p_disp = 5 + $urandom_range(95);
        p_list_req = 5 + $urandom_range(95);
        p_list = 5 + $urandom_range(95);
        p_llr_req = 5 + $urandom_range(95);
        p_rd = 5 + $urandom_range(95);
        p_free = 5 + $urandom_range(95);
        p_res = 5 + $urandom_range(95);
        p_pay = 5 + $urandom_range(95);
        p_credit = 5 + $urandom_range(95);
        list_delay_max = $urandom_range(60);
        rd_extra_max = $urandom_range(30);
      end
      for (int unsigned n = 0; n < 6; n++) begin
        int unsigned num = $urandom_range(NumProfiles - 1);
        send(num, $urandom, ($urandom_range(1) == 1) ? 7 : 3, $urandom_range(20));
      end
      if (batch % 2 == 1) begin
        int unsigned num = $urandom_range(NumProfiles - 1);
        load_profile(num, names[$urandom_range(names.size()-1)], table_gen[num] + 1);
      end
    end
    drain(20000000);
    check_quiet(100);
  endtask

  // Phase one runs a whole FIFO ahead of phase two on one wide block row of
  // two or more sub-layers, and then waits for credits. The enterprise build
  // needs Z above 128 for two sub-layers.
  function automatic string wide_name();
    return (MAX_Z >= 256) ? "soft_wide_z144" : "soft_wide_z64";
  endfunction

  task automatic report_stalls();
    $display("[%0d] credit stalls %0d, held stalls %0d (%0d without a hazard), %0d cycles loaded behind a flush, at most %0d edges in the FIFO",
             cycle, credit_stalls, held_stalls, held_only, behind_load, max_edges);
  endtask

  task automatic test_credit();
    load_profile(0, wide_name(), 8'd5);
    set_backpressure(100);
    for (int unsigned limit = 2; limit <= 8; limit += 6) begin
      set_settings(limit, DefaultNorm);
      $display("[%0d] iteration limit %0d", cycle, limit);
      for (int unsigned n = 0; n < 4; n++) send(0, n, (n % 2 == 0) ? 7 : 3, 10 + 15 * n);
      drain(4000000);
    end
    // Add clean and nearly clean reads, so that payloads of the wide row are checked
    set_backpressure(70);
    for (int unsigned n = 0; n < 6; n++) send(0, n + 4, (n % 2 == 0) ? 7 : 3, (n < 4) ? n / 2 : 20);
    drain(4000000);
    set_settings(DefaultLimit, DefaultNorm);
    check_quiet(100);
    report_stalls();
    begin
      int unsigned converged = 0;
      foreach (finished[i]) converged += finished[i].got.converged;
      tb_check(converged > 0, $sformatf("%0d frames of the wide row converged", converged));
    end
`ifndef KS_SOFT_MODEL
    tb_check(credit_stalls > 0, $sformatf("decode edges held for FIFO credits in %0d cycles",
                                          credit_stalls));
    tb_check(max_edges == EdgeFifoDepth, $sformatf("FIFO filled to %0d of %0d edges", max_edges,
                                                   EdgeFifoDepth));
`endif
  endtask

  // Rows of two or three circulants whose neighbours share no column: the
  // last edge of a sub-layer arrives before phase two has taken the result
  // of the one before
  task automatic test_held();
    load_profile(0, "soft_light_z128", 8'd6);
    set_settings(30, DefaultNorm);
    set_backpressure(100);
    for (int unsigned n = 0; n < 6; n++) send(0, n, (n % 2 == 0) ? 7 : 3, 20 + 20 * n);
    drain(2000000);
    set_backpressure(70);
    for (int unsigned n = 0; n < 6; n++) send(0, n + 6, 7, 30);
    drain(2000000);
    set_settings(DefaultLimit, DefaultNorm);
    check_quiet(100);
    report_stalls();
`ifndef KS_SOFT_MODEL
    tb_check(held_only > 0, $sformatf(
             "last edges held for the previous result in %0d cycles, %0d with no hazard",
             held_stalls, held_only));
`endif
  endtask

  // A frame whose rows alternate between two column halves lets phase one
  // run further ahead of phase two with every iteration. When a slow frame
  // turns clean, the discarded work outlasts its short payload, and the next
  // frame, on a small profile, is loaded before the drain ends. The slow
  // reads come from the generator, which picked them by the exact rule.
  task automatic test_flush();
    ref_soft_set set = ref_load_soft({cases_dir, "/soft_halves_z32.slow.sfr"});
    load_profile(0, "soft_halves_z32", 8'd7);
    load_profile(1, "z32_n8", 8'd8);
    set_backpressure(100);
    foreach (set.frames[k]) begin
      ref_soft_frame sf = set.frames[k];
      tb_frame f;
      set_settings(sf.max_iter, sf.norm);
      make_file_frame(0, sf, f);
      queue_frame(f);
      send(1, k, (k % 2 == 0) ? 7 : 3, 10 * k);
      drain(2000000);
      if (f.exp.converged != sf.exp_converged || f.exp.iterations != sf.exp_iterations)
        tb_fail($sformatf("slow frame %0d: model and file disagree", k));
      $display("[%0d] slow frame %0d decoded in %0d iterations, %0d cycles loaded behind the drain so far",
               cycle, k, f.got.iterations, behind_load);
    end

    // Then the same pairs under backpressure
    set_backpressure(70);
    foreach (set.frames[k]) begin
      ref_soft_frame sf = set.frames[k];
      tb_frame f;
      make_file_frame(0, sf, f);
      queue_frame(f);
      send(1, k + 6, 7, 5);
    end
    drain(4000000);
    set_settings(DefaultLimit, DefaultNorm);
    check_quiet(100);
    report_stalls();
`ifndef KS_SOFT_MODEL
    tb_check(behind_load > 0, $sformatf(
             "next frame loaded behind the drain of a stopped frame for %0d cycles", behind_load));
`endif
  endtask

  // Time each finished frame from its load, or from the result before it,
  // to its result, and fail above the requirement's cycles per iteration
  task automatic report_speed(string name);
    longint unsigned previous = 0;
    longint unsigned busy = 0;
    int unsigned iterations = 0;
    int unsigned passes;
    real per_iter;
    foreach (finished[i]) begin
      tb_frame f = finished[i];
      longint unsigned start = (f.t_loaded > previous) ? f.t_loaded : previous;
      int unsigned frame_iterations = f.exp.iterations;
      if (f.t_result < start) begin
        tb_fail($sformatf("frame %0d result at %0d before its start at %0d", f.id, f.t_result, start
                ));
        continue;
      end
      $display(
          "SPEED frame %0d: %0d iterations, loaded at %0d, result at %0d, %0.1f cycles per iteration",
          f.id, frame_iterations, f.t_loaded, f.t_result,
          real'(f.t_result - start) / ((frame_iterations > 0) ? frame_iterations : 1));
      if (frame_iterations > 0) begin
        busy += f.t_result - start;
        iterations += frame_iterations;
      end
      previous = f.t_result;
    end
    passes   = table_prof[0].entry_row.size() * ((table_prof[0].z + LANES - 1) / LANES);
    per_iter = real'(busy) / ((iterations > 0) ? iterations : 1);
    $display(
        "SPEED %s LANES %0d: %0.1f cycles per layered iteration over %0d iterations, %0d word passes, %0.1f stall and overhead cycles per iteration, %0d list fetches",
        name, LANES, per_iter, iterations, passes, per_iter - passes, fetch_count);
    tb_check(iterations > 0 && per_iter <= SpeedLimit, $sformatf(
             "%0.1f cycles per iteration within %0d", per_iter, SpeedLimit));
    tb_check(fetch_count == 1, $sformatf("%0d circulant list fetches for one profile", fetch_count
             ));
  endtask

  function automatic bit speed_build();
    if (LANES == 128 && MAX_Z == 256) return 1;
    tb_fail({test_name, " runs on the enterprise build only"});
    return 0;
  endfunction

  // Cycles per layered iteration on the enterprise profile, no backpressure
  task automatic test_speed();
    localparam int unsigned Frames = 8;
    if (!speed_build()) return;
    set_backpressure(100);
    load_profile(0, "ent_z256", 8'd77);
    fetch_count = 0;
    for (int unsigned n = 0; n < Frames; n++) send(0, n, 7, 8 + n);
    drain(8000000);
    report_speed("ent_z256");
    check_quiet(100);
  endtask

  // The same figure on a Z = 256 profile of 580 circulants whose rows are
  // loaded in another order, with the generator's frames back to back
  task automatic test_speed_order(string name);
    ref_soft_set set;
    tb_frame frames[$];
    if (!speed_build()) return;

    // Load the profile and its frames
    profiles[name] = ref_load_profile({cases_dir, "/", name, ".prof"});
    codewords[name] = ref_load_cw({cases_dir, "/", name, ".cw"});
    set = ref_load_soft({cases_dir, "/", name, ".speed.sfr"});
    tb_check(profiles[name].z == 256 && profiles[name].entry_row.size() == 580, $sformatf(
             "%s has Z %0d and %0d circulants", name, profiles[name].z,
             profiles[name].entry_row.size()));
    set_backpressure(100);
    set_settings(set.frames[0].max_iter, set.frames[0].norm);
    load_profile(0, name, 8'd78);
    fetch_count = 0;

    // Queue every frame at once
    foreach (set.frames[k]) begin
      tb_frame f;
      if (set.frames[k].max_iter != set.frames[0].max_iter ||
          set.frames[k].norm != set.frames[0].norm)
        tb_fail($sformatf("%s frame %0d has other settings than frame 0", name, k));
      make_file_frame(0, set.frames[k], f);
      queue_frame(f);
      frames.push_back(f);
    end
    drain(8000000);

    // Check the model against the file, and every converged payload
    foreach (frames[k]) begin
      ref_soft_frame sf = set.frames[k];
      tb_frame f = frames[k];
      ref_word_t bits[] = f.exp.bits;
      logic [31:0] crc = ref_plane_crc(f.prof, bits);
      tb_check(f.exp.converged == sf.exp_converged && f.exp.iterations == sf.exp_iterations &&
                   f.exp.corrected == sf.exp_corrected && f.exp.final_weight == sf.exp_weight &&
                   crc == sf.exp_crc, $sformatf(
               "%s frame %0d: model and file agree (conv %0d, %0d iterations)", name, k,
               sf.exp_converged, sf.exp_iterations));
      if (sf.exp_converged)
        tb_check(f.beats_seen == f.prof.payload_beats() && f.pay_diff == 0, $sformatf(
                 "%s frame %0d: payload of %0d beats equal to codeword %0d", name, k,
                 f.beats_seen, sf.cw_index));
    end
    set_settings(DefaultLimit, DefaultNorm);
    report_speed(name);
    check_quiet(100);
  endtask

  // Decode a frame file and write one result line per frame
  task automatic test_file();
    string prof_name;
    string frames_path;
    string results_path;
    int unsigned first;
    int unsigned count;
    ref_soft_set set;
    int fd;
    if (!$value$plusargs("profile=%s", prof_name)) prof_name = big_name();
    if (!$value$plusargs("frames=%s", frames_path)) $fatal(1, "file mode needs +frames=");
    if (!$value$plusargs("results=%s", results_path)) $fatal(1, "file mode needs +results=");
    if (!$value$plusargs("first=%d", first)) first = 0;
    if (!$value$plusargs("count=%d", count)) count = 1 << 30;
    if (!profiles.exists(prof_name)) begin
      profiles[prof_name]  = ref_load_profile({cases_dir, "/", prof_name, ".prof"});
      codewords[prof_name] = ref_load_cw({cases_dir, "/", prof_name, ".cw"});
    end
    set = ref_load_soft(frames_path, first, count);
    $display("[%0d] %0d frames from frame %0d of %s", cycle, set.frames.size(), first, frames_path);
    $fflush();
    fd = $fopen(results_path, "w");
    if (fd == 0) $fatal(1, "cannot write %s", results_path);
    $fdisplay(fd, "# frame cw converged iterations corrected weight payload_ok");
    load_profile(0, prof_name, 8'd1);
    foreach (set.frames[k]) begin
      ref_soft_frame sf = set.frames[k];
      tb_frame f;
      if (cfg.max_iter != IterW'(sf.max_iter) || cfg.norm != NormW'(sf.norm))
        set_settings(sf.max_iter, sf.norm);
      make_frame(0, sf.cw_index, sf.strobes, 0, f);
      f.page_type = 0;
      f.bucket = 0;
      ref_soft_index(f.prof, sf.plane0, sf.plane1, sf.plane2, f.index);
      if (table_llr(ref_llr_key(0, 0, 0, sf.strobes)) != sf.llr) begin
        wait_idle();
        llr_table[key_int(ref_llr_key(0, 0, 0, sf.strobes))] = sf.llr;
      end
      queue_frame(f);
      while (pending.size() + inflight.size() > 2) @(negedge clk);
      if (k % 50 == 0) begin
        $display("[%0d] frame %0d, %0d finished", cycle, first + k, finished.size());
        $fflush();
      end
    end
    drain(20000000);
    foreach (finished[i]) begin
      tb_frame f = finished[i];
      $fdisplay(fd, "%0d %0d %0d %0d %0d %0d %0d", first + f.id, f.cw_index, f.got.converged,
                f.got.iterations, f.got.corrected, f.got.final_weight,
                f.got.converged && f.beats_seen == f.prof.payload_beats() && f.pay_diff == 0);
    end
    $fclose(fd);
    tb_check(finished.size() > 0, $sformatf(
             "%0d frames written to %s", finished.size(), results_path));
  endtask

  // Check the design's widths against the specification's figures, which the
  // model holds apart, so that a wrong design parameter fails here
  function automatic bit check_widths();
    int unsigned bad = failed;
    tb_check(AppW == SpecAppW, $sformatf("APP width %0d, specification %0d", AppW, SpecAppW));
    tb_check(MsgW == SpecMsgW, $sformatf("message width %0d, specification %0d", MsgW, SpecMsgW));
    tb_check(LlrW == SpecChanW, $sformatf(
             "channel value width %0d, specification %0d", LlrW, SpecChanW));
    tb_check(SoftIndexW == SpecSoftIndexW, $sformatf(
             "soft index width %0d, specification %0d", SoftIndexW, SpecSoftIndexW));
    tb_check(NormW == SpecNormW, $sformatf(
             "normalization factor width %0d, specification %0d", NormW, SpecNormW));
    tb_check(MaxRows == SpecMaxRows && MaxCols == SpecMaxCols, $sformatf(
             "profile limit %0d x %0d, specification %0d x %0d", MaxRows, MaxCols, SpecMaxRows,
             SpecMaxCols));
`ifndef KS_SOFT_MODEL
    tb_check((1 << ks_soft_dec_pkg::ChanShift) == SpecChanScale, $sformatf(
             "channel scale %0d, specification %0d", 1 << ks_soft_dec_pkg::ChanShift,
             SpecChanScale));
    tb_check((1 << ks_soft_dec_pkg::AbsW) - 1 == SpecMagMax, $sformatf(
             "largest |Q| %0d, specification %0d", (1 << ks_soft_dec_pkg::AbsW) - 1, SpecMagMax));
`endif
    return failed == bad;
  endfunction

  initial begin
    int unsigned seed;
    automatic
    string
    names[$] = '{
        "ent_z256",
        "z32",
        "z48",
        "cli_z128",
        "soft_dense_z32",
        "soft_hazard_z64",
        "soft_hazard_z256",
        "soft_cli_z80",
        "soft_cli_z96",
        "soft_cli_z112",
        "soft_wide_z144",
        "soft_wide_z64",
        "soft_light_z128",
        "soft_halves_z32",
        "soft_single_z64",
        "z32_n8"
    };
    passed = 0;
    failed = 0;
    cycle = 0;
    frame_count = 0;
    fetch_count = 0;
    llr_count = 0;
    free_count = 0;
    flush = 0;
    presenting = 0;
    credit_stalls = 0;
    copies_checked = 0;
    copy_inval_tail = 0;
    copy_request_cycle = 0;
    copy_end_cycle = 0;
    held_stalls = 0;
    held_only = 0;
    behind_load = 0;
    max_edges = 0;
    payload_open = 0;
    disp_valid = 1'b0;
    inval_valid = 1'b0;
    inval_profile = '0;

    cfg.max_iter = IterW'(DefaultLimit);
    cfg.norm = NormW'(DefaultNorm);
    foreach (slot_state[s]) slot_state[s] = SlotFree;
    set_backpressure(70);
    if (!$value$plusargs("cases=%s", cases_dir)) cases_dir = "dv/tests/cases";
    if (!$value$plusargs("dump=%s", dump_dir)) dump_dir = "";
    if (!$value$plusargs("test=%s", test_name)) test_name = "profiles";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("llr_latency=%d", llr_latency)) llr_latency = 2;
    trace = $test$plusargs("trace");
    check_ref_default = !$test$plusargs("nocheck");
    if (!$value$plusargs("cycles=%d", cycle_limit)) cycle_limit = 40000000;
    void'($urandom(seed));

    // Stop at once on a width that differs from the specification
    if (!check_widths()) finish_test();

    // Give the reset a falling edge before the first clock edge
    u_reset.power_on();

    // Load every profile that fits the build
    if (test_name != "file") begin
      foreach (names[i]) begin
        automatic ref_profile p = ref_load_profile({cases_dir, "/", names[i], ".prof"});
        if (p.z <= MAX_Z) begin
          profiles[names[i]]  = p;
          codewords[names[i]] = ref_load_cw({cases_dir, "/", names[i], ".cw"});
        end
      end
    end
    $display("test %s, LANES %0d, MAX_Z %0d, seed %0d, LLR latency %0d", test_name, LANES, MAX_Z,
             seed, llr_latency);

    repeat (5) @(negedge clk);
    u_reset.release_now();
    repeat (3) @(negedge clk);

    case (test_name)
      "profiles": test_profiles();
      "mixed": test_mixed();
      "xchk": test_xchk();
      "single": test_single();
      "limits": test_limits();
      "fail": test_fail();
      "wrong": test_wrong();
      "strobes": test_strobes();
      "norm": test_norm();
      "norm_low": test_norm_low();
      "clip": test_clip();
      "reload": test_reload();
      "reopen": test_reopen();
      "reopen_end": test_reopen_end();
      "order_copy": test_order_copy();
      "reset": test_reset();
      "random": test_random();
      "credit": test_credit();
      "held": test_held();
      "flush": test_flush();
      "speed": test_speed();
      "speed_random": test_speed_order("soft_random_z256");
      "speed_ascending": test_speed_order("soft_ascending_z256");
      "speed_adverse": test_speed_order("soft_adverse_z256");
      "file": test_file();
      default: tb_fail({"unknown test ", test_name});
    endcase

    tb_check(finished.size() > 0, $sformatf("%0d frames finished", finished.size()));
    finish_test();
  end

endmodule

`undef KS_SOFT_DUT

/* verilator lint_on SYNCASYNCNET */
/* verilator lint_on UNUSEDSIGNAL */
/* verilator lint_on DECLFILENAME */
/* verilator lint_on BLKSEQ */
