// Channel sequencer model

module ks_tb_chan
  import ks_pkg::*;
  import ks_tb_pkg::*;
(
    input  logic        clk_i,
    input  logic        rst_ni,
    input  logic        freq_valid_i,
    output logic        freq_ready_o,
    input  flash_req_t  freq_i,
    output logic        fd_tvalid_o,
    input  logic        fd_tready_i,
    output beat_t       fd_tdata_o,
    output logic        fd_tlast_o,
    output flash_user_t fd_tuser_o,
    input  logic        preq_valid_i,
    output logic        preq_ready_o,
    input  prog_req_t   preq_i,
    input  logic        pd_tvalid_i,
    output logic        pd_tready_o,
    input  beat_t       pd_tdata_i,
    input  logic        pd_tlast_i
);

  typedef struct {
    beat_t data;
    logic last;
    flash_user_t user;
  } beat_rec_t;

  // Settings
  int unsigned req_ready_percent = 80;
  int unsigned beat_valid_percent = 85;
  longint unsigned latency_min[2] = '{200, 400};
  longint unsigned latency_max[2] = '{600, 900};
  bit stall_requests = 0;
  bit hold_all = 0;
  fault_t faults[int];
  bit hold_rows[int];
  int hold_reads[int];
  bit hold_dies[int];
  int row_reads[int];
  int row_soft_reads[int];

  // Reads waiting for their latency and reads sending beats
  flash_read waiting[$];
  flash_read active[$];
  flash_read all_reads[int];
  beat_rec_t injected[$];
  int member_reads[longint unsigned];
  int unsigned test_injects = 0;
  int digest_file = 0;
  int next_id = 0;
  int current = -1;
  bit current_injected = 0;
  longint unsigned reads_issued = 0;
  longint unsigned beats_sent = 0;

  // Sequence number of the last request of each context since reset
  int last_seq[int];

  // Program side: settings, requests waiting for their plane, the plane being taken
  int unsigned preq_ready_percent = 80;
  int unsigned pd_ready_percent = 85;
  bit stall_programs = 0;
  int prog_bucket = 0;
  prog_req_t prog_waiting[$];
  beat_t prog_plane[$];
  bit prog_plane_bad = 0;
  longint unsigned programs_stored = 0;
  logic preq_stalled;
  prog_req_t preq_held;
  logic pd_stalled;
  logic [BeatW:0] pd_held;

  initial begin
    string digest_name;
    freq_ready_o = 0;
    preq_ready_o = 0;
    pd_tready_o  = 0;
    fd_tvalid_o  = 0;
    fd_tdata_o   = '0;
    fd_tlast_o   = 0;
    fd_tuser_o   = '0;
    if ($value$plusargs("read_digest=%s", digest_name)) begin
      digest_file = $fopen(digest_name, "w");
      if (digest_file == 0) $fatal(1, "cannot open read digest file %s", digest_name);
    end
  end

  function automatic void set_fault(int row, fault_e kind, int param = 0, int on_read = AnyRead,
                                    int plane = 0);
    fault_t f;
    f.kind = kind;
    f.param = param;
    f.plane = plane;
    f.on_read = on_read;
    faults[row] = f;
  endfunction

  function automatic void clear_fault(int row);
    faults.delete(row);
  endfunction

  // Hold every read of a die until release_die
  function automatic void hold_die(int die);
    hold_dies[die] = 1;
  endfunction

  function automatic void release_die(int die);
    hold_dies.delete(die);
    foreach (waiting[i]) begin
      if (int'(waiting[i].req.die) == die && waiting[i].held) begin
        waiting[i].held = 0;
        if (waiting[i].ready_cycle < cycle + 20) waiting[i].ready_cycle = cycle + 20;
      end
    end
  endfunction

  // Hold only read number on_read of a row (SoftRead for its first soft read)
  function automatic void hold_read(int row, int on_read);
    hold_reads[row] = on_read;
  endfunction

  function automatic void hold_row(int row);
    hold_rows[row] = 1;
  endfunction

  // Let a held read go after a short delay
  function automatic void release_row(int row);
    hold_rows.delete(row);
    foreach (waiting[i]) begin
      if (waiting[i].req.row == row && waiting[i].held) begin
        waiting[i].held = 0;
        if (waiting[i].ready_cycle < cycle + 20) waiting[i].ready_cycle = cycle + 20;
      end
    end
  endfunction

  function automatic void release_all();
    hold_all = 0;
    hold_rows.delete();
    hold_reads.delete();
    hold_dies.delete();
    foreach (waiting[i]) begin
      if (waiting[i].held) begin
        waiting[i].held = 0;
        if (waiting[i].ready_cycle < cycle + 20) waiting[i].ready_cycle = cycle + 20;
      end
    end
  endfunction

  // Queue a beat outside any read (stale or unexpected). A beat that a test injects takes its
  // data from its own number among the test's injections, so that it does not hang on time.
  function automatic void inject(read_tag_t tag, int plane, bit last, bit error = 0,
                                 bit given = 0, beat_t data = '0);
    beat_rec_t b;
    if (given) begin
      b.data = data;
    end else begin
      draw_stream stream;
      stream = new(seed_of(StreamInject, test_injects, tag, plane));
      test_injects++;
      b.data = stream.beat();
    end
    b.last = last;
    b.user.error = error;
    b.user.plane = PlaneIndexW'(plane);
    b.user.read_tag = tag;
    injected.push_back(b);
  endfunction

  function automatic int unsigned in_flight();
    return waiting.size() + active.size();
  endfunction

  // Count the soft reads waiting or sending, and the hard reads sending
  function automatic int unsigned soft_in_flight();
    int unsigned n = 0;
    foreach (waiting[i]) if (waiting[i].req.strobes > 1) n++;
    foreach (active[i]) if (active[i].req.strobes > 1) n++;
    return n;
  endfunction

  function automatic int unsigned hard_active();
    int unsigned n = 0;
    foreach (active[i]) if (active[i].req.strobes <= 1) n++;
    return n;
  endfunction

  function automatic int unsigned held_count();
    int unsigned n = 0;
    foreach (waiting[i]) if (waiting[i].held) n++;
    return n;
  endfunction

  // Decide whether a per-read selector names this read
  function automatic bit read_selected(int on_read, int index, int soft_index, int strobes);
    if (on_read == AnyRead) return 1;
    if (on_read == SoftRead) return strobes > 1 && soft_index == 0;
    return on_read == index;
  endfunction

  // Name the job and read number of a read. A host read takes its job's tag and the job's own
  // read count from the model; a stripe member read takes the stripe's tag and the count of
  // reads of its own wordline page.
  function automatic void identify(flash_read r);
    longint unsigned key;
    int row;
    row = int'(r.req.row);
    r.job_tag = 32'hFFFF_FFFF;
    if (ks_ref_pkg::job_of_row.exists(row)) r.job_tag = ks_ref_pkg::job_of_row[row].desc.tag;
    if (int'(r.req.read_tag.ctx) < int'(ks_ref_pkg::host_ctx) && ks_ref_pkg::job_of_row.exists(
            row
        )) begin
      r.job_read = ks_ref_pkg::job_of_row[row].reads.size();
      return;
    end
    key = ks_nand_pkg::page_key(r.req.die, r.req.row, r.req.cw_index, r.req.page_type);
    r.job_read = member_reads.exists(key) ? member_reads[key] : 0;
    member_reads[key] = r.job_read + 1;
  endfunction

  // Fold a read's request and every beat it will send into one digest
  function automatic longint unsigned read_digest(flash_read r);
    longint unsigned h;
    h = ks_nand_vt_pkg::mix64({r.req.offsets, 8'(r.req.strobes), 8'(r.req.spacing), 16'(r.total)});
    foreach (r.beat_data[b]) begin
      for (int k = 0; k < BeatW / 64; k++) h = ks_nand_vt_pkg::mix64(h ^ r.beat_data[b][64*k+:64]);
      h = ks_nand_vt_pkg::mix64(h ^ {r.beat_last[b], 8'(r.beat_plane[b])});
    end
    if (r.fault.kind != FaultNone) begin
      for (int k = 0; k < BeatW / 64; k++) h = ks_nand_vt_pkg::mix64(h ^ r.fault_data[64*k+:64]);
      h = ks_nand_vt_pkg::mix64(h ^ {32'(r.fault.kind), 8'(r.fault_plane), r.fault_last, r.fault_error});
    end
    return h;
  endfunction

  // Check that a context's requests number its reads 1, 2, 3 and on, modulo 16, from reset.
  // Only the handshake counts, so a read that the block later abandons keeps its number.
  function automatic void check_seq(read_tag_t tag);
    int ctx;
    int expected;
    ctx = int'(tag.ctx);
    expected = ((last_seq.exists(ctx) ? last_seq[ctx] : 0) + 1) % (1 << SeqW);
    if (int'(tag.seq) != expected) begin
      ks_tb_pkg::fail($sformatf(
                      "chan: context %0d read sequence %0d, expected %0d", ctx, tag.seq, expected));
    end
    last_seq[ctx] = int'(tag.seq);
  endfunction

  // Accept a read and prepare its planes and beats
  function automatic void start_read(flash_req_t req);
    flash_read r;
    int media;
    int beats;
    int strobes;
    int row;
    int soft_index;
    r = new;
    r.id = next_id++;
    r.req = req;
    r.issue_cycle = cycle;
    row = int'(req.row);
    strobes = req.strobes == 0 ? 1 : int'(req.strobes);
    beats = req.plane_beats;
    r.row_read = row_reads.exists(row) ? row_reads[row] : 0;
    row_reads[row] = r.row_read + 1;
    soft_index = row_soft_reads.exists(row) ? row_soft_reads[row] : 0;
    if (strobes > 1) row_soft_reads[row] = soft_index + 1;
    media = ks_nand_vt_pkg::die_media[req.die] == ks_nand_vt_pkg::MediaQlc ? 1 : 0;
    r.ready_cycle = cycle +
        longint'($urandom_range(int'(latency_max[media]), int'(latency_min[media])));
    r.held = hold_all || hold_rows.exists(row) || hold_dies.exists(int'(req.die));
    if (hold_reads.exists(
            row
        ) && read_selected(
            hold_reads[row], r.row_read, soft_index, strobes
        )) begin
      r.held = 1;
      hold_reads.delete(row);
    end
    r.fault.kind = FaultNone;
    r.fault.param = 0;
    r.fault.plane = 0;
    r.fault.on_read = AnyRead;
    if (faults.exists(
            row
        ) && read_selected(
            faults[row].on_read, r.row_read, soft_index, strobes
        )) begin
      r.fault = faults[row];
    end
    r.sent = 0;
    r.outcome = ReadPending;
    ks_nand_pkg::read_planes(req.die, req.row, req.cw_index, req.page_type, req.offsets, strobes,
                             int'(req.spacing), beats, r.planes);

    // Seed the read's own stream from its job, wordline and read number
    identify(r);
    r.stream = new(seed_of(StreamRead, r.job_tag, req.die, req.row, req.cw_index, req.page_type,
                           {int'(req.read_tag.ctx >= ks_ref_pkg::host_ctx), r.job_read}));

    // Draw the error or stray beat of a fault before any filler
    r.fault_data  = r.stream.beat();
    r.fault_plane = int'(r.stream.range((1 << PlaneIndexW) - 1));
    r.fault_last  = 1'(r.stream.range(1));
    r.fault_error = 1'(r.stream.range(1));

    // Lay out the beats, with a wrong-length plane where the fault says
    for (int p = 0; p < strobes; p++) begin
      int length;
      length = beats;
      if (p == r.fault.plane && r.fault.kind == FaultShortPlane) length = r.fault.param + 1;
      if (p == r.fault.plane && r.fault.kind == FaultLongPlane) length = beats + r.fault.param;
      for (int b = 0; b < length; b++) begin
        r.beat_data.push_back(b < beats ? r.planes[p*beats+b] : r.stream.beat());
        r.beat_last.push_back(b == length - 1);
        r.beat_plane.push_back(p);
      end
    end
    r.total = r.beat_data.size();
    if (r.fault.kind == FaultErrorBeat && r.fault.param + 1 < r.total) r.total = r.fault.param + 1;
    r.digest = read_digest(r);
    if (digest_file != 0) begin
      $fdisplay(digest_file, "%0d %0d %0d %0d %0d %0d %0d %h %0d %0d %016h", r.job_tag,
                int'(req.read_tag.ctx >= ks_ref_pkg::host_ctx), req.die, req.row, req.cw_index,
                req.page_type, r.job_read, req.offsets, req.strobes, req.spacing, r.digest);
    end
    all_reads[r.id] = r;
    waiting.push_back(r);
    reads_issued++;
    ks_ref_pkg::on_read_issue(r);
  endfunction

  // Build the next beat of a read
  function automatic beat_rec_t next_beat(flash_read r);
    beat_rec_t b;
    int k;
    k = r.sent;
    b.user.read_tag = r.req.read_tag;
    b.user.error = 0;

    // An error beat ends the read whatever its last flag and plane index say
    if (r.fault.kind == FaultErrorBeat && k == r.total - 1) begin
      b.data = r.fault_data;
      b.user.error = 1;
      b.user.plane = PlaneIndexW'(r.fault_plane);
      b.last = r.fault_last;
      return b;
    end
    b.user.plane = PlaneIndexW'(r.beat_plane[k]);
    b.data = r.beat_data[k];
    b.last = r.beat_last[k];
    return b;
  endfunction

  // Close a read after its final beat
  function automatic void end_read(flash_read r);
    r.end_cycle = cycle;
    case (r.fault.kind)
      FaultErrorBeat: r.outcome = ReadErrorBeat;
      FaultShortPlane, FaultLongPlane: r.outcome = ReadWrongLength;
      default: r.outcome = ReadComplete;
    endcase
    ks_ref_pkg::on_read_end(r);
  endfunction

  function automatic void drop_all();
    foreach (waiting[i]) begin
      waiting[i].outcome = ReadDropped;
      ks_ref_pkg::on_read_drop(waiting[i]);
    end
    foreach (active[i]) begin
      active[i].outcome = ReadDropped;
      ks_ref_pkg::on_read_drop(active[i]);
    end
    waiting.delete();
    active.delete();
    injected.delete();
    current = -1;
  endfunction

  always @(posedge clk_i) begin
    if (!rst_ni) begin
      // Drop every read of the block and restart the numbering
      drop_all();
      last_seq.delete();
      freq_ready_o <= 0;
      fd_tvalid_o  <= 0;
    end else begin
      bit take_next;

      // Finish the beat taken this cycle
      take_next = !fd_tvalid_o;
      if (fd_tvalid_o && fd_tready_i) begin
        beats_sent++;
        take_next = 1;
        if (current_injected) begin
          ks_ref_pkg::on_injected_beat(fd_tuser_o.read_tag, int'(fd_tuser_o.plane));
        end else begin
          flash_read r;
          int idx;
          idx = -1;
          foreach (active[i]) if (active[i].id == current) idx = i;
          r = active[idx];
          r.sent++;
          if ((r.fault.kind == FaultStaleBeat || r.fault.kind == FaultWrongPlane) &&
              r.sent == r.fault.param + 1) begin
            read_tag_t tag;
            tag = r.req.read_tag;
            if (r.fault.kind == FaultStaleBeat) begin
              tag.seq = tag.seq ^ 4'h8;
              inject(tag, 0, r.fault_last, r.fault_error, 1, r.fault_data);
            end else begin
              inject(tag, 1, r.fault_last, 0, 1, r.fault_data);
            end
          end
          if (r.sent == r.total) begin
            end_read(r);
            active.delete(idx);
          end
        end
        fd_tvalid_o <= 0;
      end

      // Accept a request
      if (freq_valid_i && freq_ready_o) begin
        check_seq(freq_i.read_tag);
        start_read(freq_i);
      end

      // Move reads whose latency has passed
      for (int i = 0; i < waiting.size(); i++) begin
        if (!waiting[i].held && waiting[i].ready_cycle <= cycle) begin
          active.push_back(waiting[i]);
          waiting.delete(i);
          i--;
        end
      end

      // Present the next beat, picking a random ready read
      if (take_next && $urandom_range(99) < beat_valid_percent) begin
        beat_rec_t b;
        if (injected.size() > 0) begin
          b = injected.pop_front();
          current_injected = 1;
          fd_tvalid_o <= 1;
          fd_tdata_o  <= b.data;
          fd_tlast_o  <= b.last;
          fd_tuser_o  <= b.user;
        end else if (active.size() > 0) begin
          int pick;
          pick = $urandom_range(active.size() - 1);
          b = next_beat(active[pick]);
          current = active[pick].id;
          current_injected = 0;
          fd_tvalid_o <= 1;
          fd_tdata_o  <= b.data;
          fd_tlast_o  <= b.last;
          fd_tuser_o  <= b.user;
        end
      end

      freq_ready_o <= !stall_requests && ($urandom_range(99) < req_ready_percent);
    end
  end

  // Store a whole plane in the die model at the address of its request
  function automatic void store_plane();
    prog_req_t req;
    req = prog_waiting.pop_front();
    if (prog_plane.size() != int'(req.plane_beats)) begin
      ks_tb_pkg::fail($sformatf("chan: program tag 0x%04x plane of %0d beats, plane_beats %0d",
                                req.tag, prog_plane.size(), req.plane_beats));
    end else if (!prog_plane_bad) begin
      ks_nand_pkg::unforce_plane(req.die, req.row, req.cw_index, req.page_type);
      ks_nand_pkg::program_page(req.die, req.row, req.cw_index, req.page_type, prog_plane,
                                prog_bucket);
      programs_stored++;
    end
    prog_plane.delete();
    prog_plane_bad = 0;
  endfunction

  // Program requests and planes
  always @(posedge clk_i) begin
    if (!rst_ni) begin
      // Drop requests and planes not taken whole
      prog_waiting.delete();
      prog_plane.delete();
      prog_plane_bad = 0;
      preq_ready_o <= 0;
      pd_tready_o  <= 0;
      preq_stalled <= 0;
      pd_stalled   <= 0;
    end else begin
      // Check stalled transfers hold
      if (preq_stalled && (!preq_valid_i || preq_i !== preq_held)) begin
        ks_tb_pkg::fail("chan: program request changed or dropped while stalled");
      end
      if (pd_stalled && (!pd_tvalid_i || {pd_tlast_i, pd_tdata_i} !== pd_held)) begin
        ks_tb_pkg::fail("chan: program data changed or dropped while stalled");
      end
      preq_stalled <= preq_valid_i && !preq_ready_o;
      pd_stalled <= pd_tvalid_i && !pd_tready_o;
      preq_held <= preq_i;
      pd_held <= {pd_tlast_i, pd_tdata_i};

      // Take a request before a beat of the same cycle, which may be its plane's first
      if (preq_valid_i && preq_ready_o) prog_waiting.push_back(preq_i);
      if (pd_tvalid_i && pd_tready_o) begin
        if (prog_plane.size() == 0 && prog_waiting.size() == 0) begin
          ks_tb_pkg::fail("chan: program plane beat taken before its request");
          prog_plane_bad = 1;
        end
        prog_plane.push_back(pd_tdata_i);
        if (prog_waiting.size() > 0 && !pd_tlast_i &&
            prog_plane.size() == int'(prog_waiting[0].plane_beats)) begin
          ks_tb_pkg::fail($sformatf(
                          "chan: program tag 0x%04x plane has no tlast on beat %0d of %0d",
                          prog_waiting[0].tag, prog_plane.size() - 1, prog_waiting[0].plane_beats));
          prog_plane_bad = 1;
        end
        if (pd_tlast_i) begin
          if (prog_waiting.size() > 0) store_plane();
          else prog_plane.delete();
        end
      end

      preq_ready_o <= !stall_programs && ($urandom_range(99) < preq_ready_percent);
      pd_tready_o  <= !stall_programs && ($urandom_range(99) < pd_ready_percent);
    end
  end

endmodule
