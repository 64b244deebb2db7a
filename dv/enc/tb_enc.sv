// Encoder testbench

// The models keep their own state with blocking assignments inside one clocked
// process, and drive the DUT inputs with nonblocking assignments on the same edge
/* verilator lint_off BLKSEQ */
/* verilator lint_off DECLFILENAME */
/* verilator lint_off UNUSEDSIGNAL */
/* verilator lint_off SYNCASYNCNET */

module tb_enc #(
    parameter int unsigned MAX_Z = 256,
    parameter int unsigned NUM_DIES = 128
);
  import ks_pkg::*;
  import ks_ref_code_pkg::*;
  import ks_unit_tb_pkg::*;

  typedef byte unsigned bytes_t[];

  localparam longint unsigned PageBytes = 4096;
  localparam int unsigned CyclesPerCodewordMax = 211;
  localparam int unsigned ThroughputWarmup = 4;

  // Where a planned R error falls in a codeword
  typedef enum int {
    ErrNowhere,
    ErrFirst,
    ErrMiddle,
    ErrLast
  } err_where_e;

  // One program descriptor and everything it must produce
  class enc_job;
    int unsigned id;
    prog_desc_t desc;
    int unsigned cause;
    bit decided;
    bit acquired;
    ref_profile prof;
    bytes_t data;
    ref_word_t plane[];
    ref_word_t got[];
    logic [31:0] crc;
    int unsigned fetch_beats;
    int unsigned beats_back;
    err_where_e err_where;
    logic [1:0] err_resp;
    int err_beat;
    int second_beat;
    logic [1:0] second_resp;
    bit read_error;
    logic [1:0] first_resp;
    int unsigned beats_sent;
    int unsigned beat_errors;
    bit logged;
    longint unsigned last_r_cycle;
    longint unsigned req_cycle;
    longint unsigned last_beat_cycle;

    function new(int unsigned number);
      id = number;
      err_where = ErrNowhere;
      err_resp = 2'b10;
      err_beat = -1;
      second_beat = -1;
      second_resp = 2'b11;
    endfunction
  endclass

  // One AR burst on its way back
  class enc_burst;
    enc_job job[$];
    longint unsigned addr[$];
    logic [1:0] resp[$];
    longint unsigned ready;
  endclass

  // Clock, reset and DUT ports

  logic clk;
  logic rst_n;
  logic enable;
  logic pdesc_valid;
  logic pdesc_ready;
  prog_desc_t pdesc;
  logic pcpl_valid;
  logic pcpl_ready;
  prog_cpl_t pcpl;
  logic [AxiIdW-1:0] arid;
  logic [AddrW-1:0] araddr;
  logic [7:0] arlen;
  logic [2:0] arsize;
  logic [1:0] arburst;
  logic [3:0] arcache;
  logic [2:0] arprot;
  logic arvalid;
  logic arready;
  logic [AxiIdW-1:0] rid;
  beat_t rdata;
  logic [1:0] rresp;
  logic rlast;
  logic rvalid;
  logic rready;
  logic preq_valid;
  logic preq_ready;
  prog_req_t preq;
  logic pd_tvalid;
  logic pd_tready;
  beat_t pd_tdata;
  logic pd_tlast;
  logic acq_valid;
  logic acq_ready;
  profile_t acq_profile;
  logic acq_rsp_valid;
  enc_acquire_rsp_t acq_rsp;
  logic rel_valid;
  logic rel_ready;
  profile_t rel_profile;
  logic map_req_valid;
  logic map_req_ready;
  profile_t map_req_profile;
  logic map_valid;
  logic map_ready;
  colmap_beat_t map;
  logic inval_valid;
  profile_t inval_profile;
  logic err_valid;
  err_t err;

  ks_enc #(
      .MAX_Z   (MAX_Z),
      .NUM_DIES(NUM_DIES)
  ) dut (
      .clk_i            (clk),
      .rst_ni           (rst_n),
      .enable_i         (enable),
      .pdesc_valid_i    (pdesc_valid),
      .pdesc_ready_o    (pdesc_ready),
      .pdesc_i          (pdesc),
      .pcpl_valid_o     (pcpl_valid),
      .pcpl_ready_i     (pcpl_ready),
      .pcpl_o           (pcpl),
      .arid_o           (arid),
      .araddr_o         (araddr),
      .arlen_o          (arlen),
      .arsize_o         (arsize),
      .arburst_o        (arburst),
      .arcache_o        (arcache),
      .arprot_o         (arprot),
      .arvalid_o        (arvalid),
      .arready_i        (arready),
      .rid_i            (rid),
      .rdata_i          (rdata),
      .rresp_i          (rresp),
      .rlast_i          (rlast),
      .rvalid_i         (rvalid),
      .rready_o         (rready),
      .preq_valid_o     (preq_valid),
      .preq_ready_i     (preq_ready),
      .preq_o           (preq),
      .pd_tvalid_o      (pd_tvalid),
      .pd_tready_i      (pd_tready),
      .pd_tdata_o       (pd_tdata),
      .pd_tlast_o       (pd_tlast),
      .acq_valid_o      (acq_valid),
      .acq_ready_i      (acq_ready),
      .acq_profile_o    (acq_profile),
      .acq_rsp_valid_i  (acq_rsp_valid),
      .acq_rsp_i        (acq_rsp),
      .rel_valid_o      (rel_valid),
      .rel_ready_i      (rel_ready),
      .rel_profile_o    (rel_profile),
      .map_req_valid_o  (map_req_valid),
      .map_req_ready_i  (map_req_ready),
      .map_req_profile_o(map_req_profile),
      .map_valid_i      (map_valid),
      .map_ready_o      (map_ready),
      .map_i            (map),
      .inval_valid_i    (inval_valid),
      .inval_profile_i  (inval_profile),
      .err_valid_o      (err_valid),
      .err_o            (err)
  );

  initial clk = 1'b0;
  always #5 clk = !clk;

  ks_tb_reset u_reset (
      .clk_i (clk),
      .rst_no(rst_n)
  );

  // Test state

  string test_name;
  string cases_dir;
  int unsigned seed;
  bit trace;
  longint unsigned cycle_limit;
  bit in_reset;
  bit offer_in_reset;
  int unsigned next_id;

  // Profile unit model
  ref_profile known[string];
  int unsigned number_of[string];
  ref_profile table_prof[NumProfiles];
  bit table_valid[NumProfiles];
  bit table_open[NumProfiles];
  gen_t table_gen[NumProfiles];
  int unsigned holds[NumProfiles];
  int unsigned usable[$];
  profile_t inval_queue[$];
  bit map_busy;
  ref_profile map_prof;
  profile_t map_number;
  gen_t map_gen;
  int unsigned map_col;
  longint unsigned map_start;

  // Jobs by the port at which they are expected next
  enc_job desc_jobs[$];
  enc_job by_tag[tag_t];
  enc_job acq_wait[$];
  enc_job cpl_order[$];
  enc_job send_order[$];
  enc_job plane_order[$];
  enc_job release_order[$];
  enc_job expect_job[$];
  int unsigned expect_index[$];
  enc_burst bursts[$];
  beat_t memory[longint unsigned];
  int last_logged;

  // Stimulus settings, in percent of cycles with valid or ready high
  int unsigned p_desc;
  int unsigned p_acq;
  int unsigned p_rel;
  int unsigned p_map_req;
  int unsigned p_map;
  int unsigned p_ar;
  int unsigned p_r;
  int unsigned p_preq;
  int unsigned p_pd;
  int unsigned p_cpl;
  int unsigned lat_min;
  int unsigned lat_max;
  int unsigned err_rate;
  int unsigned exokay_rate;
  int unsigned reload_rate;
  int unsigned reloads;
  bit hold_preq;
  bit hold_pd;
  bit hold_cpl;

  // Results and port-level cover counts
  int unsigned jobs_ok;
  int unsigned jobs_desc_error;
  int unsigned jobs_read_error;
  int unsigned accepted;
  int unsigned cov_straddle;
  int unsigned cov_multi_cycle;
  int unsigned cov_read_error;
  int unsigned cov_slots_full;
  int unsigned cov_request_held;
  longint unsigned ok_cpl_cycles[$];

  // Stability of held outputs
  bit enable_q;
  bit ar_wait;
  logic [AddrW+8+3+2+4+3+AxiIdW-1:0] ar_held;
  bit preq_wait;
  prog_req_t preq_held;
  bit pd_wait;
  logic [BeatW:0] pd_held;
  bit cpl_wait;
  prog_cpl_t cpl_held;
  bit acq_wait_q;
  profile_t acq_held;
  bit rel_wait;
  profile_t rel_held;
  bit map_req_wait;
  profile_t map_req_held;
  int unsigned reset_edges;
  int unsigned out_edges;
  bit said_rready;

  // Profile helpers

  function automatic bit structure_holds(ref_profile p);
    int unsigned shift_a, shift_b, row_r;
    if (p == null) return 0;
    return ref_parity_structure(p, shift_a, shift_b, row_r);
  endfunction

  function automatic bit straddles(ref_profile p);
    return (BeatW % p.z) != 0;
  endfunction

  function automatic bit multi_cycle(ref_profile p);
    for (int unsigned c = 0; c < p.kb; c++) if (p.col_degree[c] > 4) return 1;
    return 0;
  endfunction

  // Model an accepted OPEN, which drops every copy of the profile's map
  function automatic void open_profile(int unsigned number);
    tb_check(holds[number] == 0, $sformatf("profile %0d holds no use when it is opened", number));
    table_valid[number] = 0;
    table_open[number]  = 1;
    table_gen[number]   = table_gen[number] + 1;
    inval_queue.push_back(profile_t'(number));
  endfunction

  function automatic void commit_profile(int unsigned number, string name);
    table_prof[number]  = known[name];
    table_valid[number] = 1;
    table_open[number]  = 0;
  endfunction

  function automatic void load_profile(int unsigned number, string name);
    open_profile(number);
    commit_profile(number, name);
    number_of[name] = number;
  endfunction

  function automatic void read_library();
    string names[13] = '{
        "enc_z256",
        "enc_z256_b",
        "enc_z32",
        "enc_z48",
        "enc_z144",
        "enc_z128",
        "enc_min",
        "enc_z144_k130",
        "enc_z96_k11",
        "enc_empty",
        "enc_dense",
        "enc_bad",
        "z32"
    };
    foreach (names[i]) known[names[i]] = ref_load_profile({cases_dir, "/", names[i], ".prof"});
  endfunction

  // Load every encodable profile that fits the build, two valid profiles that
  // are not encodable, leave 14 empty and 15 open
  function automatic void setup_profiles();
    string names[11] = '{
        "enc_z256",
        "enc_z256_b",
        "enc_z32",
        "enc_z48",
        "enc_z144",
        "enc_z128",
        "enc_min",
        "enc_z144_k130",
        "enc_z96_k11",
        "enc_empty",
        "enc_dense"
    };
    usable.delete();
    foreach (names[i]) begin
      if (known[names[i]].z > MAX_Z) continue;
      load_profile(usable.size(), names[i]);
      usable.push_back(usable.size());
    end
    load_profile(12, "z32");
    load_profile(13, "enc_bad");
    open_profile(15);
    $display("%0d encodable profiles fit MAX_Z %0d", usable.size(), MAX_Z);
  endfunction

  function automatic bit loaded(string name);
    return number_of.exists(name) && table_valid[number_of[name]] &&
        table_prof[number_of[name]] == known[name];
  endfunction

  function automatic int unsigned any_usable();
    return usable[$urandom_range(usable.size()-1)];
  endfunction

  // Job helpers

  function automatic enc_job make_job(int unsigned number);
    enc_job j = new(next_id);
    longint unsigned offset;
    next_id++;
    j.desc.tag = tag_t'(j.id);
    j.desc.profile = profile_t'(number);
    if (chance(30)) offset = PageBytes - 32 * $urandom_range(1, 24);
    else offset = 32 * $urandom_range(0, 255);
    j.desc.src = (longint'(j.id) << 14) | offset;
    if (chance(25)) j.desc.src[AddrW-1:32] = {$urandom};
    j.desc.die = die_t'($urandom_range(NUM_DIES - 1));
    j.desc.row = RowAddrW'($urandom);
    j.desc.cw_index = CwIndexW'($urandom);
    j.desc.page_type = PageTypeW'($urandom);
    return j;
  endfunction

  function automatic void queue_job(enc_job j);
    desc_jobs.push_back(j);
    if (trace)
      $display(
          "[%0d] queue tag %0d: profile %0d, src %h, die %0d",
          cycle,
          j.desc.tag,
          j.desc.profile,
          j.desc.src,
          j.desc.die
      );
  endfunction

  function automatic void queue_on(int unsigned number, int unsigned count);
    repeat (count) queue_job(make_job(number));
  endfunction

  function automatic prog_status_e status_of(enc_job j);
    if (j.cause != 0) return ProgDescError;
    if (j.read_error) return ProgReadError;
    return ProgOk;
  endfunction

  function automatic string name_of(enc_job j);
    if (j.prof != null) return j.prof.name;
    return $sformatf("profile %0d", j.desc.profile);
  endfunction

  // Descriptor port

  function automatic void accept_job(enc_job j);
    by_tag[j.desc.tag] = j;
    cpl_order.push_back(j);
    accepted++;
    if (32'(j.desc.die) >= NUM_DIES) begin
      j.cause   = 2;
      j.decided = 1;
    end else if (j.desc.src[4:0] != 0) begin
      j.cause   = 3;
      j.decided = 1;
    end else begin
      acq_wait.push_back(j);
    end
  endfunction

  // Acquire port: answer from the table as it stands at the handshake

  function automatic enc_acquire_rsp_t acquire_answer(int unsigned number);
    enc_acquire_rsp_t rsp = '0;
    rsp.valid = table_valid[number] && !table_open[number];
    rsp.encodable = rsp.valid && structure_holds(table_prof[number]);
    rsp.ok = rsp.encodable;
    rsp.gen = table_gen[number];
    if (table_prof[number] != null) rsp.geom = table_prof[number].geom();
    if (rsp.encodable) rsp.parity = ref_parity_info(table_prof[number]);
    return rsp;
  endfunction

  function automatic int plan_beat(enc_job j, err_where_e where);
    case (where)
      ErrFirst:  return 0;
      ErrMiddle: return int'(j.fetch_beats / 2);
      ErrLast:   return int'(j.fetch_beats) - 1;
      default:   return -1;
    endcase
  endfunction

  function automatic void start_job(enc_job j, enc_acquire_rsp_t rsp);
    int unsigned number = 32'(j.desc.profile);
    bytes_t payload;
    beat_t word;
    j.decided = 1;
    if (!rsp.ok) begin
      j.cause = (!table_valid[number] || table_open[number]) ? 1 : 5;
      return;
    end
    j.acquired = 1;
    j.prof = table_prof[number];

    // Draw the data part and its codeword
    j.data = new[ref_data_bytes(j.prof)];
    case ($urandom_range(
        9
    ))
      0: foreach (j.data[i]) j.data[i] = 8'hFF;
      1: foreach (j.data[i]) j.data[i] = 8'h00;
      default: foreach (j.data[i]) j.data[i] = 8'($urandom);
    endcase
    ref_frame_payload(j.prof, j.data, payload);
    j.crc = ref_crc32(j.data);
    ref_encode(j.prof, payload, j.plane);
    j.got = new[j.plane.size()];

    // Place the data part in memory, junk after it in its last beat
    j.fetch_beats = ref_fetch_beats(j.prof);
    j.err_beat = plan_beat(j, j.err_where);
    for (int unsigned b = 0; b < j.fetch_beats; b++) begin
      for (int unsigned i = 0; i < BeatBytes; i++) begin
        word[8*i+:8] = (b * BeatBytes + i < j.data.size()) ? j.data[b*BeatBytes+i] : 8'($urandom);
      end
      memory[(j.desc.src>>5)+64'(b)] = word;
      expect_job.push_back(j);
      expect_index.push_back(b);
    end
    send_order.push_back(j);
    release_order.push_back(j);
  endfunction

  function automatic enc_acquire_rsp_t take_acquire();
    enc_acquire_rsp_t rsp = acquire_answer(32'(acq_profile));
    enc_job j;
    if (acq_wait.size() == 0) begin
      tb_fail($sformatf("acquire of profile %0d with no descriptor that needs one", acq_profile));
    end else begin
      j = acq_wait.pop_front();
      if (acq_profile != j.desc.profile)
        tb_fail($sformatf(
                "acquire of profile %0d for tag %0d of profile %0d",
                acq_profile,
                j.desc.tag,
                j.desc.profile
                ));
      start_job(j, rsp);
    end
    if (rsp.ok) holds[acq_profile]++;
    return rsp;
  endfunction

  // Release port

  function automatic void take_release();
    enc_job j;
    bit done;
    if (release_order.size() == 0) begin
      tb_fail($sformatf("release of profile %0d that no job holds", rel_profile));
      return;
    end
    j = release_order.pop_front();
    done = j.read_error ? j.beats_back == j.fetch_beats : j.beats_sent == j.plane.size();
    tb_check(rel_profile == j.desc.profile && holds[rel_profile] > 0 && done, $sformatf(
             "release of profile %0d by tag %0d after its last beat", rel_profile, j.desc.tag));
    if (holds[rel_profile] > 0) holds[rel_profile]--;
  endfunction

  // Column map port

  function automatic void take_map_request();
    profile_t number = map_req_profile;
    tb_check(holds[number] > 0 && table_prof[number] != null, $sformatf(
             "map fetch of profile %0d while a job holds it", number));
    if (table_prof[number] == null) return;
    map_busy = 1;
    map_prof = table_prof[number];
    map_number = number;
    map_gen = table_gen[number];
    map_col = 0;
    map_start = cycle + 64'($urandom_range(1, p_map == 100 ? 1 : 6));
  endfunction

  function automatic void take_map_beat();
    map_col++;
    if (map_col == map_prof.nb) map_busy = 0;
  endfunction

  // AXI read slave

  function automatic logic [1:0] beat_resp(enc_job j, int unsigned index);
    if (int'(index) == j.err_beat) return j.err_resp;
    if (int'(index) == j.second_beat) return j.second_resp;
    if (chance(err_rate)) return {1'b1, 1'($urandom)};
    if (chance(exokay_rate)) return 2'b01;
    return 2'b00;
  endfunction

  function automatic void take_ar();
    enc_burst b = new();
    int unsigned beats = int'(arlen) + 1;
    enc_job first;
    enc_job j;
    int unsigned index;
    bit fields_ok = arid == 0 && arsize == 3'd5 && arburst == 2'b01 && arcache == 4'b0011 &&
        arprot == 3'b000;
    tb_check(fields_ok && beats <= AxiBurstMax && (araddr % PageBytes) + beats * 32 <= PageBytes,
             $sformatf("AR %h len %0d: fields, length and 4 KiB", araddr, arlen));
    for (int unsigned i = 0; i < beats; i++) begin
      if (expect_job.size() == 0) begin
        tb_fail($sformatf("AR %h asks for beat %0d that no job needs", araddr, i));
        break;
      end
      j = expect_job.pop_front();
      index = expect_index.pop_front();
      if (i == 0) first = j;
      if (j != first || araddr + 32 * i != j.desc.src + 32 * index)
        tb_fail(
            $sformatf(
            "AR %h beat %0d, expected %h of tag %0d", araddr, i, j.desc.src + 32 * index, j.desc.tag
            ));
      b.job.push_back(j);
      b.addr.push_back(araddr + 32 * i);
      b.resp.push_back(beat_resp(j, index));
    end
    b.ready = cycle + 64'($urandom_range(lat_min, lat_max)) - 1;
    if (trace)
      $display(
          "[%0d] AR %h len %0d ready %0d, %0d bursts",
          cycle,
          araddr,
          arlen,
          b.ready,
          bursts.size() + 1
      );
    bursts.push_back(b);
  endfunction

  // Count both codeword slots owned: a codeword fully read while the one before still sends
  function automatic void note_slots(enc_job j);
    foreach (release_order[i]) begin
      if (release_order[i] != j && release_order[i].id < j.id && !release_order[i].read_error &&
          release_order[i].beats_sent < release_order[i].plane.size()) begin
        cov_slots_full++;
        return;
      end
    end
  endfunction

  function automatic void take_r();
    enc_burst b;
    enc_job j;
    logic [1:0] resp;
    if (bursts.size() == 0) begin
      tb_fail("R beat taken with no burst");
      return;
    end
    b = bursts[0];
    j = b.job.pop_front();
    void'(b.addr.pop_front());
    resp = b.resp.pop_front();
    if (b.job.size() == 0) void'(bursts.pop_front());
    j.beats_back++;
    j.last_r_cycle = cycle;
    if (resp[1] && !j.read_error) begin
      j.read_error = 1;
      j.first_resp = resp;
    end
    if (j.beats_back == j.fetch_beats) note_slots(j);
  endfunction

  // Program request, data and completion sinks

  function automatic void take_request();
    enc_job j;
    while (send_order.size() != 0 && send_order[0].read_error) void'(send_order.pop_front());
    if (send_order.size() == 0) begin
      tb_fail($sformatf("request of tag %0d with no codeword to send", preq.tag));
      return;
    end
    j = send_order.pop_front();
    tb_check(
        preq.tag == j.desc.tag && preq.die == j.desc.die && preq.row == j.desc.row &&
                 preq.cw_index == j.desc.cw_index && preq.page_type == j.desc.page_type &&
                 32'(preq.plane_beats) == j.prof.plane_beats(),
        $sformatf("request of tag %0d (expected %0d) and its fields", preq.tag, j.desc.tag));
    tb_check(j.beats_back == j.fetch_beats && (j.fetch_beats == 0 || j.last_r_cycle < cycle),
             $sformatf("request of tag %0d after all %0d R beats", j.desc.tag, j.fetch_beats));
    j.req_cycle = cycle;
    plane_order.push_back(j);
  endfunction

  function automatic void take_beat();
    enc_job j;
    int unsigned index;
    bit last_want;
    if (plane_order.size() == 0) begin
      tb_fail("plane beat accepted before its request");
      return;
    end
    j = plane_order[0];
    index = j.beats_sent;
    last_want = index == j.plane.size() - 1;
    j.got[index] = pd_tdata;
    if (pd_tdata !== j.plane[index] || pd_tlast !== last_want) begin
      j.beat_errors++;
      if (j.beat_errors <= 3)
        $display(
            "[%0d] tag %0d beat %0d%s: got %h, expected %h",
            cycle,
            j.desc.tag,
            index,
            pd_tlast ? " last" : "",
            pd_tdata,
            j.plane[index]
        );
    end
    j.beats_sent++;
    if (last_want) begin
      void'(plane_order.pop_front());
      j.last_beat_cycle = cycle;
      tb_check(j.beat_errors == 0, $sformatf(
               "tag %0d plane of %0d beats on %s bit-exact with tlast on its last beat only",
               j.desc.tag,
               j.plane.size(),
               name_of(
                   j
               )
               ));
      tb_check(ref_is_codeword(j.prof, j.got), $sformatf("tag %0d plane has H x = 0", j.desc.tag));
      if (straddles(j.prof)) cov_straddle++;
      if (multi_cycle(j.prof)) cov_multi_cycle++;
    end
  endfunction

  function automatic void take_err();
    tag_t   tag = err.info[TagW-1:0];
    enc_job j;
    err_t   want;
    if (!by_tag.exists(tag)) begin
      tb_fail($sformatf("error log entry %0h info %h of an unknown tag", err.code, err.info));
      return;
    end
    j = by_tag[tag];
    want = '0;
    if (j.cause != 0) begin
      want.code = ErrDescriptor;
      want.info = {4'b0, 1'b1, 3'(j.cause), tag};
    end else if (j.read_error) begin
      want.code = ErrProgRead;
      want.info = {6'b0, j.first_resp, tag};
      tb_check(j.beats_back == j.fetch_beats, $sformatf(
               "tag %0d logs its read error after all %0d beats", tag, j.fetch_beats));
    end else begin
      tb_fail($sformatf(
              "error log entry %0h info %h of tag %0d, which has no error", err.code, err.info, tag
              ));
      return;
    end
    tb_check(err == want && !j.logged && int'(j.id) > last_logged, $sformatf(
             "log entry %0h info %h of tag %0d (expected %0h %h), once and in order",
             err.code,
             err.info,
             tag,
             want.code,
             want.info
             ));
    j.logged = 1;
    last_logged = j.id;
  endfunction

  function automatic void take_cpl();
    enc_job j;
    prog_status_e want;
    bit in_turn;
    if (cpl_order.size() == 0) begin
      tb_fail($sformatf("completion of tag %0d with no job", pcpl.tag));
      return;
    end
    j = cpl_order.pop_front();
    want = status_of(j);
    tb_check(
        j.decided && pcpl.tag == j.desc.tag && pcpl.status == want &&
                 pcpl.crc == (want == ProgOk ? j.crc : 32'h0),
        $sformatf(
        "completion tag %0d status %0d crc %h (expected tag %0d status %0d crc %h)",
        pcpl.tag,
        pcpl.status,
        pcpl.crc,
        j.desc.tag,
        want,
        want == ProgOk ? j.crc : 0
        ));
    case (want)
      ProgOk: in_turn = j.beats_sent == j.plane.size() && j.last_beat_cycle < cycle;
      ProgReadError: in_turn = j.beats_back == j.fetch_beats && j.logged;
      default: in_turn = j.logged;
    endcase
    tb_check(in_turn, $sformatf("tag %0d completes after its plane, reads and log entry", j.desc.tag
             ));
    $display("[%0d] completion tag %0d: %s on %s", cycle, pcpl.tag, want.name(), name_of(j));
    case (want)
      ProgOk: begin
        jobs_ok++;
        ok_cpl_cycles.push_back(cycle);
      end
      ProgReadError: begin
        jobs_read_error++;
        cov_read_error++;
      end
      default: jobs_desc_error++;
    endcase
  endfunction

  // Held outputs: a valid stays up and its payload stays put until ready
  function automatic void check_held();
    if (ar_wait && !(arvalid && {araddr, arlen, arsize, arburst, arcache, arprot, arid} == ar_held))
      tb_fail("AR dropped or changed before arready");
    if (preq_wait && !(preq_valid && preq == preq_held))
      tb_fail("program request dropped or changed before ready");
    if (pd_wait && !(pd_tvalid && {pd_tlast, pd_tdata} == pd_held))
      tb_fail("plane beat dropped or changed before tready");
    if (cpl_wait && !(pcpl_valid && pcpl == cpl_held))
      tb_fail("program completion dropped or changed before ready");
    if (acq_wait_q && !(acq_valid && acq_profile == acq_held))
      tb_fail("acquire dropped or changed before ready");
    if (rel_wait && !(rel_valid && rel_profile == rel_held))
      tb_fail("release dropped or changed before ready");
    if (map_req_wait && !(map_req_valid && map_req_profile == map_req_held))
      tb_fail("map request dropped or changed before ready");
  endfunction

  function automatic void note_held();
    ar_wait = !in_reset && arvalid && !arready;
    ar_held = {araddr, arlen, arsize, arburst, arcache, arprot, arid};
    preq_wait = !in_reset && preq_valid && !preq_ready;
    preq_held = preq;
    pd_wait = !in_reset && pd_tvalid && !pd_tready;
    pd_held = {pd_tlast, pd_tdata};
    cpl_wait = !in_reset && pcpl_valid && !pcpl_ready;
    cpl_held = pcpl;
    acq_wait_q = !in_reset && acq_valid && !acq_ready;
    acq_held = acq_profile;
    rel_wait = !in_reset && rel_valid && !rel_ready;
    rel_held = rel_profile;
    map_req_wait = !in_reset && map_req_valid && !map_req_ready;
    map_req_held = map_req_profile;
  endfunction

  // Models of every neighbour, in a fixed order within each edge

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (tb_watchdog(cycle_limit)) finish_test();

    // Check the unit stays quiet while reset is applied
    reset_edges = rst_n ? 0 : reset_edges + 1;
    if (!rst_n && reset_edges > 1 &&
        (pdesc_ready || pcpl_valid || arvalid || rready || preq_valid || pd_tvalid || acq_valid ||
         rel_valid || map_req_valid || map_ready || err_valid)) begin
      tb_fail("outputs active in reset");
    end
    out_edges = rst_n ? out_edges + 1 : 0;
    if (out_edges > 1 && !rready && !said_rready) begin
      tb_fail("rready low out of reset");
      said_rready = 1;
    end

    if (in_reset) begin
      pdesc_valid <= offer_in_reset && desc_jobs.size() != 0;
      if (desc_jobs.size() != 0) pdesc <= desc_jobs[0].desc;
      acq_ready <= 1'b0;
      acq_rsp_valid <= 1'b0;
      rel_ready <= 1'b0;
      map_req_ready <= 1'b0;
      map_valid <= 1'b0;
      inval_valid <= 1'b0;
      arready <= 1'b0;
      rvalid <= 1'b0;
      preq_ready <= 1'b0;
      pd_tready <= 1'b0;
      pcpl_ready <= 1'b0;
    end else begin
      check_held();

      // Take what the unit handed over in the cycle that ends here
      if (pdesc_valid && pdesc_ready) begin
        if (!enable && !enable_q) tb_fail("descriptor accepted while ENABLE is clear");
        accept_job(desc_jobs.pop_front());
      end
      if (acq_valid && acq_ready) begin
        acq_rsp <= take_acquire();
        acq_rsp_valid <= 1'b1;
      end else begin
        acq_rsp_valid <= 1'b0;
        acq_rsp <= enc_acquire_rsp_t'($bits(enc_acquire_rsp_t)'({$urandom, $urandom}));
      end
      if (map_req_valid && map_req_ready) take_map_request();
      if (map_valid && map_ready) take_map_beat();
      if (arvalid && arready) take_ar();
      if (rvalid && rready) take_r();
      if (preq_valid && preq_ready) take_request();
      if (preq_valid && !preq_ready) cov_request_held++;
      if (pd_tvalid && pd_tready) take_beat();
      if (err_valid) take_err();
      if (rel_valid && rel_ready) take_release();
      if (pcpl_valid && pcpl_ready) take_cpl();

      // Offer the next descriptor
      if (!pdesc_valid || pdesc_ready) begin
        if (desc_jobs.size() != 0 && chance(p_desc)) begin
          pdesc_valid <= 1'b1;
          pdesc <= desc_jobs[0].desc;
        end else begin
          pdesc_valid <= 1'b0;
        end
      end

      // Offer the next map beat
      if (!map_valid || map_ready) begin
        if (map_busy && cycle >= map_start && chance(p_map)) begin
          map_valid <= 1'b1;
          map <= map_prof.colmap_beat(map_col, map_number, map_gen);
        end else begin
          map_valid <= 1'b0;
        end
      end
      map_req_ready <= !map_busy && chance(p_map_req);

      // Pulse the invalidates of opened profiles
      if (inval_queue.size() != 0) begin
        inval_valid   <= 1'b1;
        inval_profile <= inval_queue.pop_front();
      end else begin
        inval_valid <= 1'b0;
      end

      // Offer the next R beat
      if (!rvalid || rready) begin
        if (bursts.size() != 0 && bursts[0].ready <= cycle && chance(p_r)) begin
          automatic longint unsigned beat_addr = bursts[0].addr[0] >> 5;
          rvalid <= 1'b1;
          rdata <= memory.exists(beat_addr) ? memory[beat_addr] : beat_t'({8{$urandom}});
          rresp <= bursts[0].resp[0];
          rlast <= bursts[0].job.size() == 1;
          rid <= '0;
        end else begin
          rvalid <= 1'b0;
          rdata  <= beat_t'({8{$urandom}});
          rresp  <= 2'($urandom);
          rlast  <= 1'($urandom);
        end
      end

      acq_ready <= chance(p_acq);
      rel_ready <= chance(p_rel);
      arready <= chance(p_ar);
      preq_ready <= !hold_preq && chance(p_preq);
      pd_tready <= !hold_pd && chance(p_pd);
      pcpl_ready <= !hold_cpl && chance(p_cpl);
    end
    note_held();
    enable_q = enable;
  end

  // Test flow helpers

  function automatic void set_rates(int unsigned percent);
    p_desc = percent;
    p_acq = percent;
    p_rel = percent;
    p_map_req = percent;
    p_map = percent;
    p_ar = percent;
    p_r = percent;
    p_preq = percent;
    p_pd = percent;
    p_cpl = percent;
  endfunction

  function automatic bit busy();
    return desc_jobs.size() != 0 || cpl_order.size() != 0;
  endfunction

  task automatic wait_cycles(int unsigned count);
    repeat (count) @(posedge clk);
  endtask

  task automatic wait_done();
    while (busy()) @(posedge clk);
    repeat (20) @(posedge clk);
  endtask

  function automatic void finish_test();
    $display("jobs: %0d ok, %0d desc error, %0d read error", jobs_ok, jobs_desc_error,
             jobs_read_error);
    $display(
        "cover: straddle %0d, multi_cycle %0d, read_error %0d, slots_full %0d, request_held %0d",
        cov_straddle, cov_multi_cycle, cov_read_error, cov_slots_full, cov_request_held);
    tb_finish(test_name);
  endfunction

  // Close a test: every job done, nothing left over, every use returned
  task automatic settle();
    int unsigned left = 0;
    wait_done();
    repeat (200) @(posedge clk);
    foreach (holds[p]) left += holds[p];

    // Drop the codewords that failed their read, which no later request passed
    while (send_order.size() != 0 && send_order[0].read_error && send_order[0].beats_back ==
           send_order[0].fetch_beats)
      void'(send_order.pop_front());
    tb_check(
        !busy() && acq_wait.size() == 0 && send_order.size() == 0 &&
                 plane_order.size() == 0 && release_order.size() == 0 &&
                 expect_job.size() == 0 && bursts.size() == 0,
        $sformatf(
        "nothing left: %0d completions, %0d requests, %0d planes, %0d releases, %0d beats",
        cpl_order.size(),
        send_order.size(),
        plane_order.size(),
        release_order.size(),
        expect_job.size()
        ));
    tb_check(left == 0, $sformatf("profile use counts back to zero (%0d left)", left));
  endtask

  // Reset with jobs in flight, then offer a descriptor in the first cycle after it
  task automatic apply_reset(int unsigned cycles, bit offer_first);
    u_reset.enter();
    in_reset = 1;
    $display("[%0d] reset", cycle);
    repeat (cycles) @(negedge clk);
    desc_jobs.delete();
    acq_wait.delete();
    cpl_order.delete();
    send_order.delete();
    plane_order.delete();
    release_order.delete();
    expect_job.delete();
    expect_index.delete();
    bursts.delete();
    by_tag.delete();
    inval_queue.delete();
    foreach (holds[p]) holds[p] = 0;
    map_busy = 0;
    last_logged = -1;
    hold_preq = 0;
    hold_pd = 0;
    hold_cpl = 0;
    said_rready = 0;
    if (offer_first) begin
      offer_in_reset = 1;
      queue_job(make_job(any_usable()));
      @(negedge clk);
    end
    u_reset.leave();
    in_reset = 0;
    offer_in_reset = 0;
    $display("[%0d] reset released", cycle);
  endtask

  // Tests

  // Random descriptors over every encodable profile, a few of them refused
  task automatic test_random(int unsigned count);
    for (int unsigned i = 0; i < count; i++) begin
      automatic enc_job j = make_job(any_usable());
      automatic int unsigned roll = $urandom_range(99);
      if (roll < 4) j.desc.src[4:0] = 5'($urandom_range(1, 31));
      else if (roll < 7 && NUM_DIES < 128) j.desc.die = die_t'($urandom_range(NUM_DIES, 127));
      else if (roll < 11) j.desc.profile = profile_t'($urandom_range(12, 15));
      queue_job(j);
      if (chance(15)) wait_cycles($urandom_range(300));
      if (chance(reload_rate)) reload_idle();
    end
    wait_done();
  endtask

  // Reload an idle profile with its own matrix, as an OPEN and COMMIT under traffic
  function automatic void reload_idle();
    int unsigned idle[$];
    int unsigned number;
    for (int unsigned p = 0; p < NumProfiles; p++) begin
      automatic bit waiting = 0;
      foreach (acq_wait[i]) if (acq_wait[i].desc.profile == profile_t'(p)) waiting = 1;
      if (holds[p] == 0 && table_valid[p] && !waiting) idle.push_back(p);
    end
    if (idle.size() == 0) return;
    number = idle[$urandom_range(idle.size()-1)];
    open_profile(number);
    table_valid[number] = 1;
    table_open[number]  = 0;
    reloads++;
  endfunction

  // Every port at full rate and a short read latency, profiles in turn
  task automatic test_stream();
    set_rates(100);
    lat_min = 1;
    lat_max = 4;
    for (int i = 0; i < 120; i++) queue_on(usable[(i*7)%usable.size()], 1);
    wait_done();
  endtask

  // Slow profile unit and R channel against fast sinks
  task automatic test_slow_ports();
    set_rates(100);
    p_acq = 15;
    p_rel = 10;
    p_map_req = 20;
    p_map = 25;
    p_ar = 10;
    p_r = 30;
    test_random(60);
  endtask

  // R errors on the first, middle and last beat, then at random
  task automatic test_read_errors();
    err_where_e places[3] = '{ErrFirst, ErrMiddle, ErrLast};
    foreach (usable[u]) begin
      if (ref_fetch_beats(table_prof[usable[u]]) == 0) continue;
      foreach (places[k]) begin
        automatic enc_job j = make_job(usable[u]);
        j.err_where = places[k];
        j.err_resp  = chance(50) ? 2'b10 : 2'b11;
        queue_job(j);
        queue_on(any_usable(), 1);
      end
    end
    wait_done();

    // A later failing beat does not change the logged response
    for (int i = 0; i < 4; i++) begin
      automatic enc_job j = make_job(number_of["enc_z32"]);
      j.err_where   = ErrFirst;
      j.err_resp    = 2'b10;
      j.second_beat = 2;
      j.second_resp = 2'b11;
      queue_job(j);
      queue_on(any_usable(), 1);
    end
    err_rate = 2;
    exokay_rate = 20;
    test_random(40);
    err_rate = 0;
    tb_check(cov_read_error >= 3 * usable.size(), $sformatf(
             "%0d codewords dropped on read errors", cov_read_error));
  endtask

  // Backpressure on every output stream, with long holds that fill both slots
  task automatic test_backpressure();
    p_preq = 25;
    p_pd   = 40;
    p_cpl  = 30;
    test_random(24);
    for (int round = 0; round < 3; round++) begin
      automatic int unsigned number = round == 0 ? any_usable() : usable[0];
      queue_on(number, 6);
      case (round)
        0: hold_preq = 1;
        1: hold_pd = 1;
        default: hold_cpl = 1;
      endcase
      wait_cycles(1500);
      $display("[%0d] hold %0d released with %0d descriptors still waiting", cycle, round,
               desc_jobs.size());
      hold_preq = 0;
      hold_pd   = 0;
      hold_cpl  = 0;
      wait_done();
    end
    tb_check(cov_slots_full > 0 && cov_request_held > 0, $sformatf(
             "both slots owned %0d times, request held %0d cycles", cov_slots_full, cov_request_held
             ));
  endtask

  // Every refusal cause in order, behind jobs in flight
  task automatic test_desc_error();
    int unsigned big = number_of[MAX_Z>=256?"enc_z256" : "enc_z128"];
    for (int round = 0; round < 3; round++) begin
      automatic enc_job j;
      queue_on(big, 2);
      if (NUM_DIES < 128) begin
        j = make_job(14);
        j.desc.die = die_t'($urandom_range(NUM_DIES, 127));
        j.desc.src[4:0] = 5'd16;
        queue_job(j);
        j = make_job(usable[0]);
        j.desc.die = die_t'(NUM_DIES);
        queue_job(j);
      end
      j = make_job(14);
      j.desc.src[4:0] = 5'($urandom_range(1, 31));
      queue_job(j);
      j = make_job(usable[1]);
      j.desc.src[0] = 1'b1;
      queue_job(j);
      queue_job(make_job(14));
      queue_job(make_job(15));
      queue_on(any_usable(), 1);
      queue_job(make_job(13));
      queue_job(make_job(12));
      queue_on(big, 1);
      wait_done();
    end
  endtask

  // Reset while reading, while sending and with completions held
  task automatic test_reset();
    for (int i = 0; i < 12; i++) begin
      automatic longint unsigned start = cycle;
      queue_on(i < 3 ? usable[0] : any_usable(), 3);
      test_random(3);
      case (i % 3)
        0: while (bursts.size() == 0 && cycle < start + 5000) @(posedge clk);
        1: while (!pd_tvalid && cycle < start + 5000) @(posedge clk);
        default: begin
          hold_cpl = 1;
          while (!pcpl_valid && cycle < start + 5000) @(posedge clk);
        end
      endcase
      wait_cycles($urandom_range(40));
      apply_reset(1 + i, 1);
      queue_on(any_usable(), 2);
      wait_done();
    end
  endtask

  // Data parts that end on a beat boundary, are empty, or put the CRC across one
  task automatic test_boundary();
    string names[5] = '{"enc_z144_k130", "enc_z96_k11", "enc_empty", "enc_z48", "enc_z128"};
    foreach (names[i]) begin
      automatic int unsigned number;
      if (!loaded(names[i])) continue;
      number = number_of[names[i]];
      $display("[%0d] boundary case %s", cycle, names[i]);
      queue_on(number, 3);
      queue_on(number_of["enc_z32"], 2);
      wait_done();
      load_profile(number, names[i]);
      queue_on(number, 2);
      queue_on(any_usable(), 2);
      wait_done();
    end
  endtask

  // Reload a profile between jobs, once with its generation back at the old value
  task automatic test_reload();
    int unsigned number = number_of["enc_z32"];
    string matrices[4] = '{"enc_min", "enc_dense", "enc_z32", "enc_z48"};
    foreach (matrices[i]) begin
      automatic gen_t old = table_gen[number];
      queue_on(number, 2);
      queue_on(any_usable(), 2);
      wait_done();
      open_profile(number);
      if (i % 2 == 0) table_gen[number] = old;
      commit_profile(number, matrices[i]);
      $display("[%0d] profile %0d reloaded with %s, generation %0d", cycle, number, matrices[i],
               table_gen[number]);
      queue_on(number, 2);
      for (int k = 0; k < 6; k++) begin
        queue_on(any_usable(), 1);
        inval_queue.push_back(profile_t'(14));
      end
      queue_on(number, 1);
      wait_done();
    end
  endtask

  // Every job on another profile than the one before
  task automatic test_mixed();
    for (int i = 0; i < 40; i++) queue_on(usable[i%usable.size()], 1);
    wait_done();
  endtask

  // No descriptor is taken while ENABLE is clear, and jobs in flight still finish
  task automatic test_enable();
    int unsigned taken_before;
    enable = 1'b0;
    queue_on(any_usable(), 4);
    wait_cycles(300);
    tb_check(accepted == 0, $sformatf("%0d descriptors taken while disabled", accepted));
    @(negedge clk) enable = 1'b1;
    queue_on(usable[0], 6);
    while (accepted < 6) @(posedge clk);
    @(negedge clk) enable = 1'b0;

    // Allow the first disabled cycle, in which a ready registered from enable_i may still be high
    @(negedge clk) taken_before = accepted;
    wait_cycles(3000);
    tb_check(accepted == taken_before && cpl_order.size() == 0, $sformatf(
             "jobs in flight finish while disabled, %0d taken", accepted - taken_before));
    @(negedge clk) enable = 1'b1;
    wait_done();
  endtask

  // Cycles per codeword on the Z = 256 throughput profiles at a read latency of 200
  task automatic test_throughput(bit alternate);
    int unsigned count = 24;
    longint unsigned span;
    real per_codeword;
    string shape = alternate ? "two profiles" : "one profile";
    set_rates(100);
    lat_min = 200;
    lat_max = 200;
    if (!loaded("enc_z256")) begin
      tb_fail("throughput needs enc_z256, which this build does not load");
      return;
    end
    for (int i = 0; i < count; i++)
      queue_on(number_of[(alternate&&i%2==1)?"enc_z256_b" : "enc_z256"], 1);
    wait_done();
    if (ok_cpl_cycles.size() != count) begin
      tb_fail($sformatf("%0d of %0d codewords completed", ok_cpl_cycles.size(), count));
      return;
    end
    span = ok_cpl_cycles[count-1] - ok_cpl_cycles[ThroughputWarmup];
    per_codeword = real'(span) / real'(count - 1 - ThroughputWarmup);
    $display("THROUGHPUT %0s: %0.1f cycles per codeword over %0d codewords, limit %0d", shape,
             per_codeword, count - 1 - ThroughputWarmup, CyclesPerCodewordMax);
    tb_check(per_codeword <= real'(CyclesPerCodewordMax), $sformatf(
             "%0.1f cycles per codeword", per_codeword));
  endtask

  initial begin
    u_reset.power_on();
    in_reset = 1;
    offer_in_reset = 0;
    cycle = 0;
    passed = 0;
    failed = 0;
    next_id = 1;
    last_logged = -1;
    enable = 1'b1;
    enable_q = 1'b1;
    reset_edges = 0;
    out_edges = 0;
    said_rready = 0;
    map_busy = 0;
    hold_preq = 0;
    hold_pd = 0;
    hold_cpl = 0;
    err_rate = 0;
    exokay_rate = 0;
    reload_rate = 0;
    reloads = 0;
    foreach (holds[p]) begin
      holds[p] = 0;
      table_valid[p] = 0;
      table_open[p] = 0;
      table_gen[p] = gen_t'($urandom);
    end
    if (!$value$plusargs("cases=%s", cases_dir)) cases_dir = "dv/tests/cases";
    if (!$value$plusargs("test=%s", test_name)) test_name = "random";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    trace = $test$plusargs("trace");
    show_passes = trace;
    if (!$value$plusargs("cycles=%d", cycle_limit)) cycle_limit = 400000;
    void'($urandom(seed));
    set_rates(test_name == "backpressure" ? 60 : 80);
    lat_min = 1;
    lat_max = test_name == "read_errors" ? 200 : 60;
    $display("test %s, MAX_Z %0d, NUM_DIES %0d, seed %0d", test_name, MAX_Z, NUM_DIES, seed);
    read_library();
    setup_profiles();

    repeat (5) @(negedge clk);
    u_reset.release_now();
    in_reset = 0;
    repeat (3) @(negedge clk);

    case (test_name)
      "random": begin
        reload_rate = 5;
        test_random(200);
        tb_check(reloads > 0, $sformatf("%0d idle profiles reloaded under traffic", reloads));
        tb_check(cov_straddle > 0 && cov_multi_cycle > 0, $sformatf(
                 "straddling and multi-cycle columns sent (%0d, %0d)", cov_straddle, cov_multi_cycle
                 ));
      end
      "read_errors": test_read_errors();
      "backpressure": test_backpressure();
      "desc_error": test_desc_error();
      "reset": test_reset();
      "boundary": test_boundary();
      "reload": test_reload();
      "mixed": test_mixed();
      "stream": test_stream();
      "slow_ports": test_slow_ports();
      "enable": test_enable();
      "throughput": test_throughput(0);
      "throughput2": test_throughput(1);
      default: tb_fail({"unknown test ", test_name});
    endcase

    settle();
    tb_check(jobs_ok > 0, $sformatf("%0d codewords sent", jobs_ok));
    finish_test();
  end

endmodule

/* verilator lint_on SYNCASYNCNET */
/* verilator lint_on UNUSEDSIGNAL */
/* verilator lint_on DECLFILENAME */
/* verilator lint_on BLKSEQ */
