// Program path reference model

package ks_ref_prog_pkg;
  import ks_pkg::*;
  import ks_tb_pkg::*;
  import ks_ref_code_pkg::*;

  class prog_job;
    prog_desc_t desc;
    desc_cause_e cause;
    ref_profile profile;
    bit accepted;
    bit completed;
    bit dropped;
    bit requested;
    bit sent;
    longint unsigned accept_cycle;
    longint unsigned req_cycle;
    longint unsigned plane_cycle;
    longint unsigned cpl_cycle;
    int unsigned fetch_beats;
    int unsigned beats_asked;
    int unsigned beats_back;
    bit read_failed;
    logic [1:0] fail_resp;
    logic [31:0] crc;
    ref_word_t plane[];
    prog_cpl_t cpl;
  endclass

  // Jobs by tag, and the queues that follow each stream in descriptor order
  prog_job prog_jobs[int];
  prog_job cpl_order[$];
  prog_job fetch_order[$];
  prog_job unsent[$];
  prog_job plane_order[$];

  // Read bursts in flight, oldest first
  prog_job burst_job[$];
  longint unsigned burst_addr[$];
  int unsigned burst_beats[$];
  int unsigned burst_back[$];

  // Plane being received
  ref_word_t plane_beats[$];

  // Counts
  longint unsigned prog_accepted = 0;
  longint unsigned prog_completions = 0;
  longint unsigned prog_status_count[4];
  longint unsigned prog_requests = 0;
  longint unsigned prog_planes = 0;
  longint unsigned prog_r_beats = 0;
  longint unsigned plane_end_cycles[$];

  function automatic string prog_cpl_text(prog_cpl_t c);
    return $sformatf("tag 0x%04x status %0d crc 0x%08x", c.tag, c.status, c.crc);
  endfunction

  function automatic string prog_req_text(prog_req_t r);
    return $sformatf(
        "tag 0x%04x die %0d row %0d cw %0d page %0d plane_beats %0d",
        r.tag,
        r.die,
        r.row,
        r.cw_index,
        r.page_type,
        r.plane_beats
    );
  endfunction

  // Encodable bit of every profile as PROF_ENCODABLE shows it
  function automatic logic [NumProfiles-1:0] encodable_mask();
    logic [NumProfiles-1:0] mask;
    int unsigned shift_a, shift_b, row_r;
    mask = '0;
    for (int p = 0; p < int'(NumProfiles); p++) begin
      if (ks_ref_pkg::prof_valid[p] && !ks_ref_pkg::prof_open[p] && ks_ref_pkg::prof[p] != null)
      begin
        mask[p] = ref_parity_structure(ks_ref_pkg::prof[p], shift_a, shift_b, row_r);
      end
    end
    return mask;
  endfunction

  // Register a program job the test is about to submit
  function automatic prog_job prog_add(prog_desc_t d);
    prog_job j;
    if (prog_jobs.exists(
            int'(d.tag)
        ) && !prog_jobs[int'(d.tag)].completed && !prog_jobs[int'(d.tag)].dropped) begin
      fail($sformatf("test: program tag 0x%04x reused while its job is live", d.tag));
    end
    j = new;
    j.desc = d;
    prog_jobs[int'(d.tag)] = j;
    return j;
  endfunction

  function automatic desc_cause_e prog_cause(prog_desc_t d);
    int unsigned shift_a, shift_b, row_r;
    if (int'(d.die) >= int'(ks_ref_pkg::num_dies)) return DescBadDie;
    if (d.src[4:0] != 0) return DescBadAlign;
    if (!ks_ref_pkg::prof_valid[d.profile] || ks_ref_pkg::prof_open[d.profile]) begin
      return DescBadProfile;
    end
    if (!ref_parity_structure(ks_ref_pkg::prof[d.profile], shift_a, shift_b, row_r)) begin
      return DescNotEncodable;
    end
    return DescOk;
  endfunction

  // Frame and encode the data part that the test placed at src
  function automatic void expect_codeword(prog_job j);
    byte unsigned data[];
    byte unsigned payload[];
    int unsigned missing;
    data = new[ref_data_bytes(j.profile)];
    missing = 0;
    foreach (data[i]) begin
      logic [7:0] value;
      if (!mem_byte(j.desc.src + longint'(i), value)) missing++;
      data[i] = value;
    end
    if (missing > 0) begin
      fail($sformatf(
           "test: program tag 0x%04x has %0d data bytes never written", j.desc.tag, missing));
    end
    ref_frame_payload(j.profile, data, payload);
    for (int i = 0; i < 4; i++) j.crc[8*i+:8] = payload[payload.size()-4+i];
    ref_encode(j.profile, payload, j.plane);
  endfunction

  function automatic void on_pdesc(prog_desc_t d);
    prog_job j;
    if (!prog_jobs.exists(int'(d.tag))) begin
      fail($sformatf("pdesc: program tag 0x%04x taken but never submitted", d.tag));
      return;
    end
    j = prog_jobs[int'(d.tag)];
    if (j.accepted) begin
      fail($sformatf("pdesc: program tag 0x%04x taken twice", d.tag));
      return;
    end
    if (j.desc !== d) begin
      fail($sformatf("pdesc: program tag 0x%04x taken with other fields than submitted", d.tag));
    end
    j.accepted = 1;
    j.accept_cycle = cycle;
    j.cause = prog_cause(d);
    prog_accepted++;
    cpl_order.push_back(j);
    if (j.cause != DescOk) return;
    j.profile = ks_ref_pkg::prof[d.profile];
    j.fetch_beats = ref_fetch_beats(j.profile);
    expect_codeword(j);
    if (j.fetch_beats > 0) fetch_order.push_back(j);
    unsent.push_back(j);
  endfunction

  // A read burst must continue the data part of the oldest job still to be read
  function automatic void on_ar(longint unsigned addr, int unsigned len);
    prog_job j;
    longint unsigned want;
    if (fetch_order.size() == 0) begin
      fail($sformatf(
           "axi: read burst at 0x%0x of %0d beats with no program data left to read", addr, len + 1
           ));
      return;
    end
    j = fetch_order[0];
    want = j.desc.src + longint'(j.beats_asked) * BeatBytes;
    if (addr != want) begin
      fail($sformatf(
           "axi: read burst at 0x%0x, expected 0x%0x for program tag 0x%04x (beat %0d of %0d)",
           addr,
           want,
           j.desc.tag,
           j.beats_asked,
           j.fetch_beats
           ));
    end
    if (j.beats_asked + len + 1 > j.fetch_beats) begin
      fail($sformatf(
           "axi: read burst of %0d beats at 0x%0x runs past the %0d-beat data part of tag 0x%04x",
           len + 1,
           addr,
           j.fetch_beats,
           j.desc.tag
           ));
    end
    burst_job.push_back(j);
    burst_addr.push_back(addr);
    burst_beats.push_back(len + 1);
    burst_back.push_back(0);
    j.beats_asked += len + 1;
    if (j.beats_asked >= j.fetch_beats) void'(fetch_order.pop_front());
  endfunction

  function automatic void on_r_beat(longint unsigned addr, logic [1:0] resp);
    prog_job j;
    prog_r_beats++;
    if (burst_job.size() == 0) begin
      fail($sformatf("axi: R beat at 0x%0x with no read burst open", addr));
      return;
    end
    j = burst_job[0];
    if (addr != burst_addr[0] + longint'(burst_back[0]) * BeatBytes) begin
      fail($sformatf("axi: R beat for 0x%0x out of order", addr));
    end
    j.beats_back++;
    if (resp[1] && !j.read_failed) begin
      j.read_failed = 1;
      j.fail_resp   = resp;
    end
    burst_back[0]++;
    if (burst_back[0] == burst_beats[0]) begin
      void'(burst_job.pop_front());
      void'(burst_addr.pop_front());
      void'(burst_beats.pop_front());
      void'(burst_back.pop_front());
    end
  endfunction

  // A request must be the next job in descriptor order that has all its data back and OKAY
  function automatic void on_preq(prog_req_t r);
    prog_job j;
    prog_requests++;
    while (unsent.size() > 0 && unsent[0].read_failed) begin
      if (unsent[0].desc.tag == r.tag) begin
        fail($sformatf("preq: request for program tag 0x%04x, whose read failed", r.tag));
      end
      void'(unsent.pop_front());
    end
    if (unsent.size() == 0) begin
      fail($sformatf("preq: request %s with no program job to send", prog_req_text(r)));
      return;
    end
    j = unsent.pop_front();
    if (j.beats_back < j.fetch_beats) begin
      fail($sformatf(
           "preq: request for tag 0x%04x after %0d of its %0d R beats",
           j.desc.tag,
           j.beats_back,
           j.fetch_beats
           ));
    end
    if (r.tag != j.desc.tag || r.die != j.desc.die || r.row != j.desc.row ||
        r.cw_index != j.desc.cw_index || r.page_type != j.desc.page_type ||
        int'(r.plane_beats) != int'(j.profile.plane_beats())) begin
      fail($sformatf(
           "preq: request %s, expected tag 0x%04x die %0d row %0d cw %0d page %0d plane_beats %0d",
           prog_req_text(
               r
           ),
           j.desc.tag,
           j.desc.die,
           j.desc.row,
           j.desc.cw_index,
           j.desc.page_type,
           j.profile.plane_beats()
           ));
    end
    j.requested = 1;
    j.req_cycle = cycle;
    plane_order.push_back(j);
  endfunction

  // Compare a whole plane with the codeword of its request
  function automatic void finish_plane();
    prog_job j;
    int bad;
    prog_planes++;
    if (plane_order.size() == 0) begin
      plane_beats.delete();
      return;
    end
    j = plane_order.pop_front();
    if (plane_beats.size() != j.plane.size()) begin
      fail($sformatf(
           "pd: program tag 0x%04x plane of %0d beats, expected %0d",
           j.desc.tag,
           plane_beats.size(),
           j.plane.size()
           ));
    end
    bad = 0;
    foreach (plane_beats[b]) begin
      if (b < j.plane.size() && plane_beats[b] !== j.plane[b]) begin
        if (bad == 0) begin
          fail($sformatf(
               "pd: program tag 0x%04x beat %0d differs in %0d bits from the reference codeword",
               j.desc.tag,
               b,
               $countones(
                   plane_beats[b] ^ j.plane[b]
               )
               ));
        end
        bad++;
      end
    end
    if (bad > 1) fail($sformatf("pd: program tag 0x%04x has %0d wrong beats", j.desc.tag, bad));
    j.sent = 1;
    j.plane_cycle = cycle;
    plane_end_cycles.push_back(cycle);
    plane_beats.delete();
  endfunction

  function automatic void on_pd_beat(beat_t data, bit last);
    if (plane_beats.size() == 0 && plane_order.size() == 0) begin
      fail("pd: program data beat with no request waiting for its plane");
    end
    plane_beats.push_back(data);
    if (last) finish_plane();
  endfunction

  // Completions leave in descriptor order, whatever their status
  function automatic void on_pcpl(prog_cpl_t c);
    prog_job   j;
    prog_cpl_t want;
    prog_completions++;
    ks_ref_pkg::stat_prog_cpl[c.status]++;
    if (cpl_order.size() == 0) begin
      fail($sformatf("pcpl: completion %s with no program job live", prog_cpl_text(c)));
      return;
    end
    j = cpl_order.pop_front();
    if (c.tag != j.desc.tag) begin
      fail($sformatf(
           "pcpl: completion %s, next in descriptor order is tag 0x%04x",
           prog_cpl_text(
               c
           ),
           j.desc.tag
           ));
    end
    want = '0;
    want.tag = j.desc.tag;
    if (j.cause != DescOk) begin
      want.status = ProgDescError;
      ks_ref_pkg::expect_log(ErrDescriptor, {4'b0, 1'b1, 3'(j.cause), j.desc.tag});
    end else if (j.read_failed) begin
      want.status = ProgReadError;
      ks_ref_pkg::expect_log(ErrProgRead, {6'b0, j.fail_resp, j.desc.tag});
      if (j.beats_back < j.fetch_beats) begin
        fail($sformatf(
             "pcpl: READ_ERROR for tag 0x%04x after %0d of its %0d R beats",
             j.desc.tag,
             j.beats_back,
             j.fetch_beats
             ));
      end
    end else begin
      want.status = ProgOk;
      want.crc = j.crc;
      if (!j.sent) begin
        fail($sformatf("pcpl: tag 0x%04x completed before the last beat of its plane", j.desc.tag));
      end
    end
    if (c !== want) begin
      fail($sformatf(
           "pcpl: mismatch\n  seen     %s\n  expected %s", prog_cpl_text(c), prog_cpl_text(want)));
    end
    j.completed = 1;
    j.cpl = c;
    j.cpl_cycle = cycle;
    prog_status_count[want.status]++;
  endfunction

  // Count the jobs taken and not yet completed
  function automatic int unsigned prog_live();
    return cpl_order.size();
  endfunction

  // Drop every program job at a reset
  function automatic void prog_reset();
    foreach (cpl_order[i]) cpl_order[i].dropped = 1;
    cpl_order.delete();
    fetch_order.delete();
    unsent.delete();
    plane_order.delete();
    burst_job.delete();
    burst_addr.delete();
    burst_beats.delete();
    burst_back.delete();
    plane_beats.delete();
  endfunction

  function automatic void prog_check_done();
    foreach (prog_jobs[t]) begin
      if (prog_jobs[t].dropped) continue;
      if (!prog_jobs[t].accepted) fail($sformatf("end: program tag 0x%04x was never taken", t));
      else if (!prog_jobs[t].completed) begin
        fail($sformatf("end: program tag 0x%04x never completed", t));
      end
    end
    if (plane_beats.size() != 0)
      fail($sformatf("end: %0d program beats of an unfinished plane", plane_beats.size()));
    if (burst_job.size() != 0) fail($sformatf("end: %0d read bursts still open", burst_job.size()));
  endfunction

endpackage
