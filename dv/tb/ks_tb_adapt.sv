// LLR adaptation model at the ports

module ks_tb_adapt
  import ks_pkg::*;
  import ks_ref_adapt_pkg::*;
#(
    parameter int unsigned HOST_CTX = 256
) (
    input logic clk_i,
    input logic rst_ni,

    // Register accesses
    input logic [ApbAddrW-1:0] paddr_i,
    input logic                psel_i,
    input logic                penable_i,
    input logic                pwrite_i,
    input logic [        31:0] pwdata_i,
    input logic                pready_i,
    input logic [        31:0] prdata_i,
    input logic                pslverr_i,

    // Flash requests and data
    input logic              freq_valid_i,
    input logic              freq_ready_i,
    input flash_req_t        freq_i,
    input logic              fd_tvalid_i,
    input logic              fd_tready_i,
    input logic [BeatW-1:0]  fd_tdata_i,
    input logic              fd_tlast_i,
    input flash_user_t       fd_tuser_i,

    // Payload writes and their responses
    input logic             awvalid_i,
    input logic             awready_i,
    input logic [AddrW-1:0] awaddr_i,
    input logic [      7:0] awlen_i,
    input logic             wvalid_i,
    input logic             wready_i,
    input logic             bvalid_i,
    input logic             bready_i,
    input logic [      1:0] bresp_i,

    // Completions
    input logic cpl_valid_i,
    input logic cpl_ready_i,
    input cpl_t cpl_i
);

  localparam logic [ApbAddrW-1:0] AddrCtrl = 12'h180;
  localparam logic [ApbAddrW-1:0] AddrStatus = 12'h184;
  localparam logic [ApbAddrW-1:0] AddrMask = 12'h188;
  localparam logic [ApbAddrW-1:0] AddrGroups = 12'h18C;
  localparam logic [ApbAddrW-1:0] AddrWindow = 12'h190;
  localparam logic [ApbAddrW-1:0] AddrMin = 12'h194;
  localparam logic [ApbAddrW-1:0] AddrGain = 12'h198;
  localparam logic [ApbAddrW-1:0] AddrBinAddr = 12'h1A0;
  localparam logic [ApbAddrW-1:0] AddrBinData = 12'h1A4;
  localparam logic [ApbAddrW-1:0] AddrStatFrames = 12'h390;
  localparam logic [ApbAddrW-1:0] AddrStatDropped = 12'h394;
  localparam logic [ApbAddrW-1:0] AddrStatUpdates = 12'h398;

  localparam longint unsigned Never = 64'hFFFF_FFFF_FFFF_FFFF;
  localparam int unsigned LlrEntries = 4096;

  // Cycles from the read's last beat to the dispatch of a frame that finds the decoder free
  localparam longint unsigned DispatchSlack = 300;

  // Cycles after a job's completion by which the update its frame started has written every set
  localparam longint unsigned UpdateSettle = 800;

  // Cycles after the completion by which the add and the update start of its frame are done.
  // With the bins free they come in v + 3 and v + 6 for the verdict in v, before the completion.
  localparam longint unsigned AddSettle = 10;

  // Cycles the sweep of a clear may wait for an update in progress
  localparam longint unsigned SweepWait = 200;

  // Leave reset two cycles after rst_ni rises, then sweep 128 lines
  localparam longint unsigned ResetLeave = 2;

  // Cycles from a register read's decode to its pready, and the tolerance of a sweep's end
  localparam longint unsigned StatusLag = 3;
  localparam longint unsigned SweepSlack = 2;

  typedef enum int {
    FrameLoading,
    FrameWaiting,
    FramePayload,
    FrameVerdict,
    FrameDone
  } frame_state_e;

  // A host soft read and the frame the soft decoder makes of it, as the ports show them
  class port_frame;
    int unsigned tag;
    ks_ref_pkg::ref_job job;
    int unsigned ctx;
    int unsigned seq;
    profile_t profile;
    logic [PageTypeW-1:0] page_type;
    logic [BucketW-1:0] bucket;
    bit seven;
    int unsigned strobes;
    int unsigned beats;
    int unsigned row;
    beat_t planes[][];
    int unsigned got[];
    bit plane_done[];
    frame_state_e state;
    bit errored;
    longint unsigned read_end;
    bit counted;
    bit unsure;
    bit settled;
    bit flushed;
    longint unsigned sweep_end;
    media_group_t group;
    int unsigned payload_beats;
    int unsigned beats_issued;
    int unsigned beats_answered;
    bit resp_error;
    longint unsigned aw_first;
    longint unsigned w_done;
    longint unsigned b_cycle;
    longint unsigned c_cycle;
    bit passed;
    bit added;
    longint unsigned last_w_end;
    bit started_update;
    int update_entry;
    adapt_line_t counts;
  endclass

  typedef struct {
    port_frame frame;
    int unsigned beats;
    longint unsigned w_end;
  } burst_t;

  // An update whose set writes may still land
  typedef struct {
    port_frame frame;
    adapt_key_t key;
    longint unsigned first;
    longint unsigned last;
    int history_index;
    logic [NumProfiles-1:0] written;
  } open_update_t;

  ks_ref_adapt model;

  // Settings as the register file holds them
  adapt_cfg_t cfg;

  // Sweep of the bins: SWEEP reads 1 before sweep_min and 0 from sweep_max
  longint unsigned pulse_at;
  longint unsigned sweep_min;
  longint unsigned sweep_max;

  // Frames by context and by job tag, and every frame of the test
  port_frame by_ctx[int unsigned];
  port_frame by_tag[int unsigned];
  port_frame frames[$];

  // Payload bursts in address order, and W beats taken
  burst_t bursts[$];
  int unsigned burst_head;
  longint unsigned w_taken;
  longint unsigned w_assigned;

  // Member reads by row
  longint unsigned member_read_at[int unsigned];

  // LLR table mirror, with the value before an update that may or may not have written it
  int llr_now[LlrEntries];
  int llr_alt[LlrEntries];
  bit llr_has_alt[LlrEntries];
  int unsigned llr_addr;

  // Updates, including those whose writes may still land
  open_update_t updates[$];
  longint unsigned update_count;
  int update_keys[$];

  // Statistics counter copies that STAT_CLEAR clears
  longint unsigned stat_frames;
  longint unsigned stat_dropped;
  longint unsigned stat_updates;
  longint unsigned frames_base;
  longint unsigned dropped_base;
  longint unsigned updates_base;

  // Bin read window
  logic [10:0] bin_addr;

  // Counts of what was seen and checked
  longint unsigned unsure;
  longint unsigned frames_seen;
  longint unsigned frames_counted;
  longint unsigned frames_passed;
  longint unsigned frames_not_converged;
  longint unsigned bin_reads_checked;
  longint unsigned bin_reads_skipped;
  longint unsigned llr_reads_checked;
  longint unsigned llr_reads_skipped;
  longint unsigned status_reads_checked;
  longint unsigned flushes;
  longint unsigned mask_either;
  longint unsigned member_soft_reads;
  longint unsigned window_frames;
  bit in_reset;
  longint unsigned release_cycle;
  bit trace = 0;

  function automatic void reset_model();
    if (model == null) model = new(HOST_CTX);
    model.reset();
    cfg = '0;
    cfg.window = 5'd16;
    cfg.min_count = 20'h100;
    cfg.gain = 8'h20;
    by_ctx.delete();
    by_tag.delete();
    bursts.delete();
    burst_head = 0;
    w_taken = 0;
    w_assigned = 0;
    member_read_at.delete();
    foreach (llr_now[i]) begin
      llr_now[i] = 0;
      llr_alt[i] = 0;
      llr_has_alt[i] = 0;
    end
    llr_addr = 0;
    updates.delete();
    frames_base = 0;
    dropped_base = 0;
    updates_base = 0;
    bin_addr = '0;
    pulse_at = 0;
    sweep_min = Never;
    sweep_max = Never;
  endfunction

  initial begin
    reset_model();
    unsure = 0;
    frames_seen = 0;
    frames_counted = 0;
    frames_passed = 0;
    frames_not_converged = 0;
    bin_reads_checked = 0;
    bin_reads_skipped = 0;
    llr_reads_checked = 0;
    llr_reads_skipped = 0;
    status_reads_checked = 0;
    flushes = 0;
    mask_either = 0;
    member_soft_reads = 0;
    window_frames = 0;
    update_count = 0;
    in_reset = 1;
    release_cycle = 0;
  end

  function automatic void doubt(string what);
    unsure++;
    ks_tb_pkg::fail($sformatf("adapt model: %s", what));
  endfunction

  // Statistics as the block should show them
  function automatic longint unsigned frames_stat();
    return model.frames_added - frames_base;
  endfunction

  function automatic longint unsigned dropped_stat();
    return model.frames_dropped - dropped_base;
  endfunction

  function automatic longint unsigned updates_stat();
    return model.updates - updates_base;
  endfunction

  // SWEEP at a cycle: 1, 0, or 2 when it may be either
  function automatic int sweep_at(longint unsigned at);
    if (sweep_min == Never) return 0;
    if (at <= pulse_at) return 0;
    if (at < sweep_min) return 1;
    if (at >= sweep_max) return 0;
    return 2;
  endfunction

  function automatic int unsigned llr_index(profile_t profile, logic [PageTypeW-1:0] page_type,
                                            logic [BucketW-1:0] bucket, bit seven, int i);
    return (int'(profile) << 8) | (int'(page_type) << 6) | (int'(bucket) << 4) |
        (int'(seven) << 3) | i;
  endfunction

  function automatic string frame_text(port_frame f);
    return $sformatf("tag 0x%04x ctx %0d profile %0d page %0d bucket %0d S %0d", f.tag, f.ctx,
                     f.profile, f.page_type, f.bucket, f.strobes);
  endfunction

  // When a frame has surely left the soft decoder, Never when that is not known yet
  function automatic longint unsigned out_of_decoder(port_frame f);
    if (f.errored) return f.read_end;
    if (f.w_done != 0) return f.w_done;
    if (f.state == FrameDone && f.beats_issued == 0) return f.c_cycle;
    return Never;
  endfunction

  // Whether a frame whose read ended has surely been dispatched by a cycle. Frames are taken
  // by the soft decoder in the order their reads ended.
  function automatic bit dispatched_by(port_frame f, longint unsigned at);
    longint unsigned free_at;
    free_at = f.read_end;
    foreach (frames[i]) begin
      port_frame g;
      g = frames[i];
      if (g == f || g.state == FrameLoading || g.read_end > f.read_end) continue;
      if (out_of_decoder(g) == Never) return 0;
      if (out_of_decoder(g) > free_at) free_at = out_of_decoder(g);
    end
    return at >= free_at + DispatchSlack;
  endfunction

  // A frame whose read ended in a sweep is counted when its dispatch comes after the sweep, which
  // the ports show only when the frame was surely dispatched before the sweep could end
  function automatic void sweep_end_check(port_frame f);
    if (f.sweep_end == 0 || f.unsure) return;
    if (!dispatched_by(f, f.sweep_end)) begin
      f.unsure = 1;
      doubt($sformatf("%s ended its read in a sweep and may be dispatched after it", frame_text(f)));
    end
    f.sweep_end = 0;
  endfunction

  // A change of a setting that decides whether a waiting frame is counted
  function automatic void counted_change(string what, longint unsigned at, int profile = -1);
    foreach (frames[i]) begin
      port_frame f;
      f = frames[i];
      if (f.state != FrameWaiting || f.settled || f.errored) continue;
      if (profile >= 0 && int'(f.profile) != profile) continue;
      if (dispatched_by(f, at)) f.settled = 1;
      else if (!f.unsure) begin
        f.unsure = 1;
        doubt($sformatf("%s while %s may wait for its dispatch", what, frame_text(f)));
      end
    end
  endfunction

  // Read of a host frame ended: the dispatch takes its settings from here on
  function automatic void read_ended(port_frame f, longint unsigned at);
    int sweep;
    f.read_end = at;
    f.state = FrameWaiting;
    sweep = sweep_at(at);
    f.group = cfg.group[f.profile];
    f.counted = cfg.enable && cfg.mask[f.profile] && sweep == 0;
    f.sweep_end = sweep == 1 && cfg.enable && cfg.mask[f.profile] ? sweep_min : 0;
    if (sweep == 2 && cfg.enable && cfg.mask[f.profile]) begin
      f.unsure = 1;
      doubt($sformatf("%s ends its read at the end of a sweep", frame_text(f)));
    end
    if (trace) ks_tb_pkg::note($sformatf("adapt model: %s read ended, %scounted", frame_text(f),
                                         f.counted ? "" : "not "));
  endfunction

  function automatic adapt_disp_t disp_of(port_frame f);
    adapt_disp_t d;
    d.tag.ctx = ctx_t'(f.ctx);
    d.profile = f.profile;
    d.page_type = f.page_type;
    d.bucket = f.bucket;
    d.seven = f.seven;
    return d;
  endfunction

  function automatic adapt_cfg_t cfg_of(port_frame f);
    adapt_cfg_t c;
    c = cfg;
    c.enable = f.counted;
    c.mask[f.profile] = f.counted;
    c.group[f.profile] = f.group;
    return c;
  endfunction

  // First payload burst: the frame converged and takes a queue entry
  function automatic void payload_started(port_frame f, longint unsigned at);
    sweep_end_check(f);
    f.state = FramePayload;
    f.settled = 1;
    f.aw_first = at;
    void'(model.dispatch(disp_of(f), cfg_of(f), 1'b0));
    if (f.counted) frames_counted++;
    model.payload_first();
    model.payload_last(empty_line());
    f.update_entry = -1;
    foreach (model.entries[i]) begin
      if (model.entries[i].valid && int'(model.entries[i].ctx) == int'(f.ctx) &&
          !model.entries[i].passed)
        f.update_entry = i;
    end
  endfunction

  // Counts of a converged frame from its soft indices and the payload in buffer memory
  function automatic adapt_line_t count_frame(port_frame f, output bit crc_ok);
    byte unsigned index[];
    bit decoded[];
    byte unsigned data[];
    byte unsigned body[];
    logic [31:0] stored;
    int unsigned k;
    int unsigned bytes;
    k = f.job.profile.k_bits();
    bytes = k / 8;
    index = new[k];
    decoded = new[k];
    data = new[bytes];
    foreach (data[j]) begin
      logic [7:0] value;
      void'(ks_tb_pkg::mem_byte(f.job.desc.dest + j, value));
      data[j] = value;
    end
    for (int unsigned n = 0; n < k; n++) begin
      index[n] = 0;
      for (int unsigned s = 0; s < f.strobes; s++) index[n] += f.planes[s][n/BeatW][n%BeatW];
      decoded[n] = data[n/8][n%8];
    end
    body = new[bytes - 4];
    foreach (body[j]) body[j] = data[j];
    for (int i = 0; i < 4; i++) stored[8*i+:8] = data[bytes-4+i];
    crc_ok = ks_ref_code_pkg::ref_crc32(body) == stored;
    return frame_counts(index, decoded, k);
  endfunction

  // Push an adapted set write into the read model's LLR table, so that its decodes may use it
  function automatic void write_set(llr_write_t wr, ref open_update_t u);
    for (int i = 0; i < NumSoftIndex; i++) begin
      int unsigned index;
      if (!wr.mask[i]) continue;
      index = llr_index(wr.key.profile, wr.key.page_type, wr.key.bucket, wr.key.seven, i);
      llr_now[index] = int'(wr.set[i]);
      ks_ref_pkg::llr_log_index.push_back(index);
      ks_ref_pkg::llr_log_value.push_back(int'(wr.set[i]));
    end
    u.written[wr.key.profile] = 1;
  endfunction

  // Add a passed frame and run the update it may start
  function automatic void add_frame(port_frame f, longint unsigned at);
    int order;
    longint unsigned total;
    adapt_key_t key;
    open_update_t u;
    order = -1;
    foreach (model.add_order[i]) if (model.add_order[i] == f.update_entry) order = i;
    if (order < 0) begin
      ks_tb_pkg::fail($sformatf("adapt model: passed %s has no queued entry", frame_text(f)));
      return;
    end
    model.add_order.delete(order);
    model.add_offered.delete(order);
    key = model.entries[f.update_entry].key;
    model.entries[f.update_entry].valid = 0;
    total = model.add(key, f.counts);
    if (trace) begin
      ks_tb_pkg::note($sformatf("adapt model: %s added to key 0x%02x, total %0d%s", frame_text(f),
                                key, total, line_text(model.key_lines[key])));
    end
    if (!cfg.enable || sweep_at(at) != 0 || total < (64'd1 << cfg.window)) return;

    // Update: every profile of the group whose mask bit is set now is written
    model.start_update(key, cfg);
    update_count++;
    update_keys.push_back(int'(key));
    f.started_update = 1;
    u.frame = f;
    u.key = key;
    u.first = at;
    u.last = Never;
    u.written = '0;
    foreach (model.owed[i]) begin
      llr_write_t wr;
      wr = model.owed[i].wr;
      if (model.apply_write(wr, cfg.mask)) write_set(wr, u);
      if (trace) ks_tb_pkg::note($sformatf("adapt model: set write %s", model.write_text(wr)));
    end
    model.owed.delete();
    ks_ref_pkg::save_settings();
    ks_ref_pkg::history[$].settle = Never;
    u.history_index = ks_ref_pkg::history.size() - 1;
    updates.push_back(u);
    model.key_lines[key] = decay_line(model.key_lines[key], cfg.decay_clear);
    ks_tb_pkg::note($sformatf(
                    "adapt model: update %0d of key 0x%02x after %s, %0d profiles written",
                    update_count,
                    key,
                    frame_text(
                        f
                    ),
                    $countones(
                        u.written
                    )
                    ));
  endfunction

  // The last write response of a frame's payload: the verdict follows before its completion
  function automatic void verdict_due(port_frame f, longint unsigned at);
    bit crc_ok;
    adapt_verdict_t v;
    adapt_verdict_e outcome;
    f.b_cycle = at;
    f.state = FrameVerdict;
    f.counts = count_frame(f, crc_ok);
    f.passed = crc_ok && !f.resp_error;
    if (f.update_entry >= 0) begin
      model.entries[f.update_entry].counts = f.counts;
      model.entries[f.update_entry].counts_done = 1;
    end
    v.tag.ctx = ctx_t'(f.ctx);
    v.pass = f.passed;
    outcome = model.verdict(v);
    if (f.passed) frames_passed++;
    if (outcome == VerdictQueued) begin
      f.added = 1;
      add_frame(f, at);
    end
  endfunction

  // A clear pulse or a disable
  function automatic void flush(string what, longint unsigned at);
    flushes++;
    model.flush();

    // A frame dispatched and still counted, without an entry, is dropped too
    foreach (frames[i]) begin
      port_frame f;
      f = frames[i];
      if (f.state == FrameWaiting) sweep_end_check(f);
      if (f.state != FrameWaiting || f.errored || !f.counted || f.flushed) continue;
      if (dispatched_by(f, at)) begin
        f.flushed = 1;
        f.counted = 0;
        model.drop(1);
      end else if (!f.unsure) begin
        f.unsure = 1;
        doubt($sformatf("%s while %s may wait for its dispatch", what, frame_text(f)));
      end
    end

    // A verdict that may meet the flush
    foreach (frames[i]) begin
      port_frame f;
      f = frames[i];
      if (f.added && (f.c_cycle == 0 || at <= f.c_cycle + AddSettle)) begin
        doubt($sformatf("%s near the verdict of %s", what, frame_text(f)));
      end
    end
  endfunction

  // A setting an update takes when it starts, changed while one may start
  function automatic void start_setting(string what, longint unsigned at);
    foreach (frames[i]) begin
      port_frame f;
      f = frames[i];
      if (f.added && (f.c_cycle == 0 || at <= f.c_cycle + AddSettle)) begin
        doubt($sformatf("%s written near the verdict of %s", what, frame_text(f)));
      end
    end
  endfunction

  // A mask bit cleared while an update may still write that profile
  function automatic void mask_change(logic [NumProfiles-1:0] old_mask,
                                      logic [NumProfiles-1:0] new_mask, longint unsigned at);
    foreach (updates[i]) begin
      if (updates[i].last != Never && at > updates[i].last) continue;
      for (int p = 0; p < NumProfiles; p++) begin
        if (!old_mask[p] && new_mask[p] && cfg.group[p] == updates[i].key.group) begin
          doubt($sformatf("mask bit %0d set while update %0d may reach it", p, i));
        end
        if (!(old_mask[p] && !new_mask[p] && updates[i].written[p])) continue;
        mask_either++;
        for (int k = 0; k < NumSoftIndex; k++) begin
          int unsigned index;
          index = llr_index(profile_t'(p), updates[i].key.page_type, updates[i].key.bucket,
                            updates[i].key.seven, k);
          if (!llr_has_alt[index]) begin
            llr_has_alt[index] = 1;
            llr_alt[index] = ks_ref_pkg::llr_value(
                ks_ref_pkg::history[updates[i].history_index-1].llr_version, index);
          end
        end
        ks_tb_pkg::note($sformatf(
                        "adapt model: mask bit %0d cleared while update %0d may write it", p, i));
      end
    end
  endfunction

  // Whether an update may still be writing its sets or its decay, of one group or of any
  function automatic bit update_open(longint unsigned at, int group = -1);
    foreach (updates[i]) begin
      if (updates[i].last != Never && at > updates[i].last) continue;
      if (group < 0 || int'(updates[i].key.group) == group) return 1;
    end
    return 0;
  endfunction

  // Whether every frame whose read has ended is known to be dispatched or not, so that a
  // write of ENABLE, CLEAR or a mask bit of the profile has one outcome
  function automatic bit dispatch_decided(longint unsigned at, int profile = -1);
    foreach (frames[i]) begin
      port_frame f;
      f = frames[i];
      if (f.state != FrameWaiting || f.settled || f.errored) continue;
      if (profile >= 0 && int'(f.profile) != profile) continue;
      if (!dispatched_by(f, at)) return 0;
    end
    return 1;
  endfunction

  // Whether no verdict may meet a write in the cycles around it
  function automatic bit verdicts_decided(longint unsigned at);
    foreach (frames[i]) begin
      if (frames[i].added && (frames[i].c_cycle == 0 || at <= frames[i].c_cycle + AddSettle))
        return 0;
    end
    return 1;
  endfunction

  // Whether a host soft read has been requested and has not ended
  function automatic bit read_open();
    foreach (frames[i]) if (frames[i].state == FrameLoading) return 1;
    return 0;
  endfunction

  function automatic void on_write(logic [ApbAddrW-1:0] addr, logic [31:0] data,
                                   longint unsigned at);
    case (addr)
      AddrCtrl: begin
        bit pulse;
        bit fell;
        int sweep;
        sweep = sweep_at(at);
        pulse = data[1] && sweep == 0;
        if (data[1] && sweep == 2) doubt("CLEAR written at the end of a sweep");
        fell = cfg.enable && !data[0];
        if (cfg.enable != data[0]) counted_change("ENABLE written", at);
        if (pulse) counted_change("CLEAR written", at);
        if (cfg.decay_clear != data[2]) begin
          start_setting("DECAY", at);
          if (update_open(at)) doubt("DECAY written while an update may still decay its key");
        end
        if (cfg.enable != data[0]) start_setting("ENABLE", at);
        cfg.enable = data[0];
        cfg.decay_clear = data[2];
        if (pulse || fell) flush(pulse ? "CLEAR" : "disable", at);
        if (pulse) begin
          pulse_at = at;
          sweep_min = at + 1 + SweepLines;
          sweep_max = sweep_min + SweepWait;
          foreach (model.key_lines[k]) model.key_lines[k] = empty_line();
          ks_tb_pkg::note("adapt model: clear pulse, bins swept");
        end
      end
      AddrMask: begin
        for (int p = 0; p < NumProfiles; p++) begin
          if (cfg.mask[p] != data[p]) counted_change($sformatf("mask bit %0d written", p), at, p);
        end
        mask_change(cfg.mask, data[15:0], at);
        cfg.mask = data[15:0];
      end
      AddrGroups: begin
        for (int p = 0; p < NumProfiles; p++) begin
          if (cfg.group[p] != data[2*p+:2]) counted_change($sformatf("group %0d written", p), at, p);
        end
        if (cfg.group != data) start_setting("ADAPT_GROUPS", at);
        for (int p = 0; p < NumProfiles; p++) cfg.group[p] = data[2*p+:2];
      end
      AddrWindow: begin
        if (cfg.window != data[4:0]) start_setting("ADAPT_WINDOW", at);
        cfg.window = data[4:0];
      end
      AddrMin: begin
        if (cfg.min_count != data[19:0]) start_setting("ADAPT_MIN", at);
        cfg.min_count = data[19:0];
      end
      AddrGain: begin
        if (cfg.gain != data[7:0]) start_setting("ADAPT_GAIN", at);
        cfg.gain = data[7:0];
      end
      AddrBinAddr: bin_addr = data[10:0];
      AddrLlrAddr: llr_addr = data[11:0];
      AddrLlrData: begin
        llr_now[llr_addr] = int'(signed'(data[4:0]));
        llr_has_alt[llr_addr] = 0;
        llr_addr = (llr_addr + 1) % LlrEntries;
      end
      AddrStatClear: begin
        if (data[0]) begin
          frames_base  = model.frames_added;
          dropped_base = model.frames_dropped;
          updates_base = model.updates;
        end
      end
      default: ;
    endcase
  endfunction

  // Whether every add and update the model made has surely reached the bins
  function automatic bit bins_settled(longint unsigned at);
    foreach (frames[i]) begin
      port_frame f;
      f = frames[i];
      if (f.added && (f.c_cycle == 0 || at <= f.c_cycle + AddSettle)) return 0;
      if (f.started_update && at <= f.c_cycle + UpdateSettle) return 0;
    end
    return 1;
  endfunction

  function automatic bit llr_settled(int unsigned index, longint unsigned at);
    foreach (updates[i]) begin
      if (updates[i].last == Never || at <= updates[i].last) begin
        if (index[7:0] >> 3 == {updates[i].key.page_type, updates[i].key.bucket, updates[i].key.seven})
          return 0;
      end
    end
    return 1;
  endfunction

  function automatic void on_read(logic [ApbAddrW-1:0] addr, logic [31:0] data,
                                  longint unsigned at);
    case (addr)
      AddrBinData: begin
        if (bins_settled(at)) begin
          longint unsigned want;
          want = model.bin_value(bin_addr);
          bin_reads_checked++;
          if (longint'(data) != want) begin
            ks_tb_pkg::fail($sformatf(
                            "adapt: ADAPT_BIN_DATA at 0x%03x (key 0x%02x index %0d %s) reads %0d, model %0d",
                            bin_addr,
                            bin_addr[10:4],
                            bin_addr[3:1],
                            bin_addr[0] ? "ones" : "bits",
                            data,
                            want
                            ));
          end
        end else begin
          bin_reads_skipped++;
        end
        bin_addr = bin_addr + 1'b1;
      end
      AddrBinAddr: begin
        if (data != 32'(bin_addr)) begin
          ks_tb_pkg::fail($sformatf("adapt: ADAPT_BIN_ADDR reads 0x%08x, model 0x%03x", data,
                                    bin_addr));
        end
      end
      AddrLlrData: begin
        if (llr_settled(llr_addr, at)) begin
          logic [4:0] want;
          logic [4:0] alt;
          want = 5'(llr_now[llr_addr]);
          alt  = 5'(llr_alt[llr_addr]);
          llr_reads_checked++;
          if (data[4:0] != want && !(llr_has_alt[llr_addr] && data[4:0] == alt)) begin
            ks_tb_pkg::fail($sformatf(
                            "adapt: LLR_DATA at 0x%03x reads %0d, model %0d%s",
                            llr_addr,
                            signed'(data[4:0]),
                            signed'(want),
                            llr_has_alt[llr_addr] ? $sformatf(" or %0d", signed'(alt)) : ""
                            ));
          end
        end else begin
          llr_reads_skipped++;
        end
      end
      AddrStatus: begin
        int sweep;

        // The status is sampled when the read is decoded, a few cycles before pready
        sweep = sweep_at(at - StatusLag);
        if (sweep_at(at) != sweep) sweep = 2;
        status_reads_checked++;
        if (sweep != 2 && data[0] != sweep[0]) begin
          ks_tb_pkg::fail($sformatf("adapt: ADAPT_STATUS.SWEEP reads %0d, model %0d", data[0],
                                    sweep));
        end
        if (sweep == 2 && !data[0]) sweep_max = at;
        if (data[10:8] > AdaptQueueDepth) begin
          ks_tb_pkg::fail($sformatf("adapt: ADAPT_STATUS.QUEUE reads %0d", data[10:8]));
        end
      end
      default: ;
    endcase
  endfunction

  // Flash side
  function automatic void on_freq(flash_req_t r, longint unsigned at);
    port_frame f;
    int unsigned ctx;
    ctx = int'(r.read_tag.ctx);
    if (ctx >= HOST_CTX) begin
      member_read_at[int'(r.row)] = at;
      if (r.strobes > 1) member_soft_reads++;
      return;
    end
    if (by_ctx.exists(ctx)) by_ctx.delete(ctx);
    if (r.strobes <= 1) return;
    if (!ks_ref_pkg::job_of_row.exists(int'(r.row))) return;
    f = new;
    f.job = ks_ref_pkg::job_of_row[int'(r.row)];
    f.tag = int'(f.job.desc.tag);
    f.ctx = ctx;
    f.seq = int'(r.read_tag.seq);
    f.profile = f.job.desc.profile;
    f.page_type = f.job.desc.page_type;
    f.bucket = f.job.desc.bucket;
    f.strobes = r.strobes;
    f.seven = r.strobes == 7;
    f.beats = r.plane_beats;
    f.row = int'(r.row);
    f.planes = new[f.strobes];
    f.got = new[f.strobes];
    f.plane_done = new[f.strobes];
    foreach (f.planes[s]) begin
      f.planes[s] = new[f.beats];
      f.got[s] = 0;
      f.plane_done[s] = 0;
    end
    f.state = FrameLoading;
    f.payload_beats = f.job.profile.payload_beats();

    // Count a soft read of a key whose update may still be writing its sets
    foreach (updates[i]) begin
      if ((updates[i].last == Never || at <= updates[i].last) &&
          updates[i].key.page_type == f.page_type && updates[i].key.bucket == f.bucket &&
          updates[i].key.seven == f.seven && updates[i].written[f.profile]) begin
        window_frames++;
        break;
      end
    end
    f.update_entry = -1;
    by_ctx[ctx] = f;
    by_tag[f.tag] = f;
    frames.push_back(f);
    frames_seen++;
  endfunction

  function automatic void on_fd(beat_t data, bit last, flash_user_t user, longint unsigned at);
    port_frame f;
    int unsigned ctx;
    int plane;
    bit all_done;
    ctx = int'(user.read_tag.ctx);
    if (!by_ctx.exists(ctx)) return;
    f = by_ctx[ctx];
    if (f.state != FrameLoading || int'(user.read_tag.seq) != int'(f.seq)) return;
    if (user.error) begin
      f.errored = 1;
      f.read_end = at;
      f.state = FrameDone;
      return;
    end
    plane = int'(user.plane);
    if (plane >= int'(f.strobes) || f.plane_done[plane]) return;
    if (f.got[plane] < f.beats) f.planes[plane][f.got[plane]] = data;
    f.got[plane]++;
    if (last) begin
      f.plane_done[plane] = 1;
      if (f.got[plane] != f.beats) f.errored = 1;
    end
    all_done = 1;
    foreach (f.plane_done[s]) all_done &= f.plane_done[s];
    if (!all_done) return;
    if (f.errored) begin
      f.read_end = at;
      f.state = FrameDone;
      return;
    end
    read_ended(f, at);
  endfunction

  // Write side
  function automatic void on_aw(longint unsigned addr, int unsigned len, longint unsigned at);
    burst_t b;
    port_frame f;
    b.frame = null;
    b.beats = len + 1;
    w_assigned += b.beats;
    b.w_end = w_assigned;
    if (ks_ref_pkg::job_of_line.exists(addr >> 5)) begin
      ks_ref_pkg::ref_job j;
      j = ks_ref_pkg::job_of_line[addr>>5];
      if (by_tag.exists(int'(j.desc.tag)) && by_tag[int'(j.desc.tag)].job == j) begin
        f = by_tag[int'(j.desc.tag)];
        if ((f.state == FrameWaiting || f.state == FramePayload) &&
            f.beats_issued < f.payload_beats &&
            !(member_read_at.exists(f.row) && member_read_at[f.row] > f.read_end)) begin
          b.frame = f;
          if (f.state == FrameWaiting) payload_started(f, at);
          f.beats_issued += b.beats;
          if (f.beats_issued >= f.payload_beats) f.last_w_end = b.w_end;
        end
      end
    end
    bursts.push_back(b);
    w_done_check(at);
  endfunction

  function automatic void w_done_check(longint unsigned at);
    foreach (frames[i]) begin
      if (frames[i].last_w_end != 0 && frames[i].w_done == 0 && frames[i].last_w_end <= w_taken)
        frames[i].w_done = at;
    end
  endfunction

  function automatic void on_b(logic [1:0] resp, longint unsigned at);
    burst_t b;
    if (bursts.size() == 0) begin
      ks_tb_pkg::fail("adapt model: write response with no burst");
      return;
    end
    b = bursts.pop_front();
    if (b.frame == null) return;
    b.frame.beats_answered += b.beats;
    if (resp != 2'b00) b.frame.resp_error = 1;
    if (b.frame.beats_answered >= b.frame.payload_beats) verdict_due(b.frame, at);
  endfunction

  function automatic void on_cpl(cpl_t c, longint unsigned at);
    port_frame f;
    if (!by_tag.exists(int'(c.tag))) return;
    f = by_tag[int'(c.tag)];
    by_tag.delete(int'(c.tag));
    if (by_ctx.exists(f.ctx) && by_ctx[f.ctx] == f) by_ctx.delete(f.ctx);
    f.c_cycle = at;
    case (f.state)
      FrameLoading, FrameDone: f.state = FrameDone;
      FrameWaiting: begin
        // No payload: the frame did not converge
        sweep_end_check(f);
        f.state = FrameDone;
        frames_not_converged++;
        if (!f.flushed) begin
          void'(model.dispatch(disp_of(f), cfg_of(f), 1'b0));
          if (f.counted) frames_counted++;
          model.result(1'b0);
        end
      end
      FramePayload: begin
        ks_tb_pkg::fail($sformatf("adapt model: %s completed before its payload's last response",
                                  frame_text(f)));
        f.state = FrameDone;
      end
      default: begin
        f.state = FrameDone;
        if (f.passed && !(c.status == StatusOk && c.step == StepSoftDecode)) begin
          ks_tb_pkg::fail($sformatf("adapt model: %s passed its verdict but completed status %0d step %0d",
                                    frame_text(f), c.status, c.step));
        end
        if (!f.passed && c.status == StatusOk && c.step == StepSoftDecode) begin
          ks_tb_pkg::fail($sformatf("adapt model: %s failed its verdict but completed OK",
                                    frame_text(f)));
        end
      end
    endcase

    // Close the window of the update this frame started
    foreach (updates[i]) begin
      if (updates[i].frame == f) begin
        updates[i].last = at + UpdateSettle;
        ks_ref_pkg::history[updates[i].history_index].settle = at + UpdateSettle;
      end
    end
  endfunction

  // Forget frames and updates that can matter no more
  function automatic void retire(longint unsigned at);
    for (int i = frames.size() - 1; i >= 0; i--) begin
      if (frames[i].state == FrameDone && at > frames[i].c_cycle + UpdateSettle &&
          at > frames[i].read_end + UpdateSettle) begin
        frames.delete(i);
      end
    end
    for (int i = updates.size() - 1; i >= 0; i--) begin
      if (updates[i].last != Never && at > updates[i].last) updates.delete(i);
    end
  endfunction

  // Whether nothing is on its way through the unit
  function automatic bit quiet();
    foreach (frames[i]) if (frames[i].state != FrameDone) return 0;
    return updates.size() == 0;
  endfunction

  function automatic int frames_open();
    int n = 0;
    foreach (frames[i]) if (frames[i].state != FrameDone) n++;
    return n;
  endfunction

  // State of a job's soft frame: -1 without one, else the frame_state_e value
  function automatic int state_of(int unsigned tag);
    if (!by_tag.exists(tag)) return -1;
    return int'(by_tag[tag].state);
  endfunction

  function automatic bit payload_held(int unsigned tag);
    return state_of(tag) == int'(FrameWaiting);
  endfunction

  function automatic bit read_done(int unsigned tag);
    return state_of(tag) > int'(FrameLoading);
  endfunction

  function automatic bit payload_written(int unsigned tag);
    return by_tag.exists(tag) && by_tag[tag].w_done != 0;
  endfunction

  // LLR entry as the model expects it, and whether another value is allowed
  function automatic int llr_expected(int unsigned index, output bit either, output int other);
    either = llr_has_alt[index];
    other  = llr_alt[index];
    return llr_now[index];
  endfunction

  function automatic void summary();
    $display(
        "adapt model: %0d soft frames, %0d counted, %0d passed, %0d not converged, %0d updates, %0d flushes",
        frames_seen, frames_counted, frames_passed, frames_not_converged, update_count, flushes);
    $display(
        "adapt model: %0d bin reads and %0d LLR reads checked at the ports (%0d and %0d skipped in an update window), %0d status reads",
        bin_reads_checked, llr_reads_checked, bin_reads_skipped, llr_reads_skipped,
        status_reads_checked);
  endfunction

  // Step the model one cycle
  longint unsigned now;

  always @(posedge clk_i) begin
    now = ks_tb_pkg::cycle;
    if (!rst_ni) begin
      if (!in_reset) ks_tb_pkg::note("adapt model: reset");
      in_reset = 1;
      reset_model();
      frames.delete();
    end else begin
      if (in_reset) begin
        in_reset = 0;
        release_cycle = now;
        pulse_at = now - StatusLag - 1;
        sweep_min = now + ResetLeave + SweepLines - SweepSlack;
        sweep_max = now + ResetLeave + SweepLines + SweepSlack;
      end

      // Register accesses completing in this cycle
      if (psel_i && penable_i && pready_i && pwrite_i && !pslverr_i) on_write(paddr_i, pwdata_i, now);
      if (psel_i && penable_i && pready_i && !pwrite_i && !pslverr_i) on_read(paddr_i, prdata_i, now);

      // Ports
      if (freq_valid_i && freq_ready_i) on_freq(freq_i, now);
      if (fd_tvalid_i && fd_tready_i) on_fd(fd_tdata_i, fd_tlast_i, fd_tuser_i, now);
      if (wvalid_i && wready_i) w_taken++;
      if (awvalid_i && awready_i) on_aw(awaddr_i, awlen_i, now);
      else if (wvalid_i && wready_i) w_done_check(now);
      if (bvalid_i && bready_i) on_b(bresp_i, now);
      if (cpl_valid_i && cpl_ready_i) on_cpl(cpl_i, now);
      if (now % 1024 == 0) retire(now);
    end
  end

endmodule
