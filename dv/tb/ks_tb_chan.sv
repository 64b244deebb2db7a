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
    output flash_user_t fd_tuser_o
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

  // Reads waiting for their latency and reads sending beats
  flash_read waiting[$];
  flash_read active[$];
  flash_read all_reads[int];
  beat_rec_t injected[$];
  int next_id = 0;
  int current = -1;
  bit current_injected = 0;
  longint unsigned reads_issued = 0;
  longint unsigned beats_sent = 0;

  initial begin
    freq_ready_o = 0;
    fd_tvalid_o  = 0;
    fd_tdata_o   = '0;
    fd_tlast_o   = 0;
    fd_tuser_o   = '0;
  end

  function automatic void set_fault(int row, fault_e kind, int param = 0);
    fault_t f;
    f.kind = kind;
    f.param = param;
    faults[row] = f;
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
    foreach (waiting[i]) begin
      if (waiting[i].held) begin
        waiting[i].held = 0;
        if (waiting[i].ready_cycle < cycle + 20) waiting[i].ready_cycle = cycle + 20;
      end
    end
  endfunction

  // Queue a beat outside any read (stale or unexpected)
  function automatic void inject(read_tag_t tag, int plane, bit last, bit error = 0);
    beat_rec_t b;
    b.data = {8{$urandom()}};
    b.last = last;
    b.user.error = error;
    b.user.plane = PlaneIndexW'(plane);
    b.user.read_tag = tag;
    injected.push_back(b);
  endfunction

  function automatic int unsigned in_flight();
    return waiting.size() + active.size();
  endfunction

  function automatic int unsigned held_count();
    int unsigned n = 0;
    foreach (waiting[i]) if (waiting[i].held) n++;
    return n;
  endfunction

  // Accept a read and prepare its planes
  function automatic void start_read(flash_req_t req);
    flash_read r;
    int media;
    int beats_per_plane;
    r = new;
    r.id = next_id++;
    r.req = req;
    r.issue_cycle = cycle;
    media = ks_nand_pkg::die_media[req.die] == ks_nand_pkg::MediaQlc ? 1 : 0;
    r.ready_cycle = cycle +
        longint'($urandom_range(int'(latency_max[media]), int'(latency_min[media])));
    r.held = hold_all || hold_rows.exists(int'(req.row));
    r.fault.kind = FaultNone;
    r.fault.param = 0;
    if (faults.exists(int'(req.row))) r.fault = faults[int'(req.row)];
    r.sent = 0;
    r.outcome = ReadPending;
    beats_per_plane = req.plane_beats;
    for (int p = 0; p < int'(req.strobes); p++) begin
      beat_t plane[$];
      offsets_t offsets;
      for (int k = 0; k < NumOffsets; k++) begin
        offsets[k] = req.offsets[k] + OffsetW'((p - int'(req.strobes) / 2) * int'(req.spacing));
      end
      ks_nand_pkg::read_plane(req.die, req.row, req.cw_index, req.page_type, offsets,
                              beats_per_plane, plane);
      foreach (plane[b]) r.planes.push_back(plane[b]);
    end
    case (r.fault.kind)
      FaultErrorBeat: r.total = r.fault.param + 1;
      FaultShortPlane: r.total = r.fault.param + 1;
      FaultLongPlane: r.total = int'(req.strobes) * beats_per_plane + r.fault.param;
      default: r.total = int'(req.strobes) * beats_per_plane;
    endcase
    all_reads[r.id] = r;
    waiting.push_back(r);
    reads_issued++;
    ks_ref_pkg::on_read_issue(r);
  endfunction

  // Build the next beat of a read
  function automatic beat_rec_t next_beat(flash_read r);
    beat_rec_t b;
    int plane_beats;
    int k;
    plane_beats = r.req.plane_beats;
    k = r.sent;
    b.user.read_tag = r.req.read_tag;
    b.user.error = 0;
    b.last = 0;
    // An error beat ends the read whatever its last flag and plane index say
    if (r.fault.kind == FaultErrorBeat && k == r.fault.param) begin
      b.data = {8{$urandom()}};
      b.user.error = 1;
      b.user.plane = PlaneIndexW'($urandom());
      b.last = 1'($urandom());
      return b;
    end
    if (r.fault.kind == FaultLongPlane) begin
      b.user.plane = 0;
      b.data = k < r.planes.size() ? r.planes[k] : {8{$urandom()}};
      b.last = k == r.total - 1;
      return b;
    end
    if (r.fault.kind == FaultShortPlane) begin
      b.user.plane = 0;
      b.data = r.planes[k];
      b.last = k == r.total - 1;
      return b;
    end
    b.user.plane = PlaneIndexW'(k / plane_beats);
    b.data = r.planes[k];
    b.last = (k % plane_beats) == plane_beats - 1;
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
      // Drop every read of the block
      drop_all();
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
              inject(tag, 0, $urandom_range(1), $urandom_range(1));
            end else begin
              inject(tag, 1, $urandom_range(1));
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
      if (freq_valid_i && freq_ready_o) start_read(freq_i);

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

endmodule
