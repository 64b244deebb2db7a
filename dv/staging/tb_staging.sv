// Staging buffer testbench

// The models update their own state with blocking assignments inside clocked
// processes, and rst_n drives both the buffer's asynchronous reset and the
// models' clocked checks
/* verilator lint_off BLKSEQ */
/* verilator lint_off DECLFILENAME */
/* verilator lint_off UNUSEDSIGNAL */
/* verilator lint_off SYNCASYNCNET */

module tb_staging #(
    parameter int unsigned NUM_SLOTS = 272,
    parameter int unsigned NUM_CTX   = 264
);
  import ks_pkg::*;
  import ks_unit_tb_pkg::*;

  localparam int unsigned NumReaders = 4;
  localparam int unsigned RaceWindow = 64;
  localparam int unsigned RateStrobes[2] = '{7, 3};
  localparam int unsigned BankGroup = 5;
  localparam real BankRateBound = 0.5;

  // Beat as the channel sends it
  typedef struct {
    beat_t data;
    logic last;
    flash_user_t user;
  } tb_beat_t;

  typedef enum int {
    FaultNone,
    FaultShort,
    FaultLong,
    FaultErrorBeat
  } fault_e;

  // One read and what the buffer must make of it
  class tb_read;
    int unsigned id;
    ctx_t ctx;
    seq_t seq;
    slot_class_e slot_class;
    int unsigned strobes;
    int unsigned slots;
    int unsigned beats;
    int unsigned cw_bits;
    beat_t planes[][];
    tb_beat_t schedule[$];
    int unsigned sent;
    fault_e fault;
    int unsigned fault_plane;
    read_status_e status;
    int unsigned zeros;
    slot_t slot[3];
    bit granted;
    bit ended;
    bit release_planned;
    int unsigned release_after;
    bit released;
    longint unsigned t_release;
    longint unsigned t_last_beat;
    int unsigned rows_left;
    int unsigned frees_left;
    bit release_after_frees;
    bit fully_sent;
    bit hold;
    bit requested;
    longint unsigned t_request;
    tb_read prior;
    bit withdrawn;
    bit checked;
  endclass

  // Row read of a decoder and its expected data
  typedef struct {
    tb_read owner;
    slot_t slot;
    logic [1:0] plane;
    logic [BeatIndexW-1:0] beat;
    beat_t data;
    bit background;
    longint unsigned t_accept;
  } tb_row_t;

  // Expected error log entry
  typedef struct {
    err_code_e code;
    logic [ErrInfoW-1:0] info;
    bit optional;
  } tb_err_t;

  // Clock, reset and DUT
  logic clk;
  logic rst_n;

  logic [SlotW-1:0] recovery_reserve;
  logic [SlotW-1:0] member_reserve;

  logic fd_valid;
  logic fd_ready;
  beat_t fd_data;
  logic fd_last;
  flash_user_t fd_user;

  logic sreq_valid;
  logic sreq_ready;
  slot_req_t sreq;

  logic srel_valid;
  logic srel_ready;
  ctx_t srel_ctx;

  logic evt_valid;
  logic evt_ready;
  stg_event_t evt;

  logic [NumReaders-1:0] rd_req_valid;
  logic [NumReaders-1:0] rd_req_ready;
  stg_read_t [NumReaders-1:0] rd_req;
  logic [NumReaders-1:0] rd_data_valid;
  beat_t [NumReaders-1:0] rd_data;

  logic [NumReaders-1:0] free_valid;
  logic [NumReaders-1:0] free_ready;
  slot_t [NumReaders-1:0] free_slot;

  logic [SlotW:0] free_slots;
  logic err_valid;
  err_t err;

  ks_staging #(
      .NUM_SLOTS  (NUM_SLOTS),
      .NUM_CTX    (NUM_CTX),
      .NUM_READERS(NumReaders)
  ) u_dut (
      .clk_i             (clk),
      .rst_ni            (rst_n),
      .recovery_reserve_i(recovery_reserve),
      .member_reserve_i  (member_reserve),
      .fd_valid_i        (fd_valid),
      .fd_ready_o        (fd_ready),
      .fd_data_i         (fd_data),
      .fd_last_i         (fd_last),
      .fd_user_i         (fd_user),
      .sreq_valid_i      (sreq_valid),
      .sreq_ready_o      (sreq_ready),
      .sreq_i            (sreq),
      .srel_valid_i      (srel_valid),
      .srel_ready_o      (srel_ready),
      .srel_ctx_i        (srel_ctx),
      .evt_valid_o       (evt_valid),
      .evt_ready_i       (evt_ready),
      .evt_o             (evt),
      .rd_req_valid_i    (rd_req_valid),
      .rd_req_ready_o    (rd_req_ready),
      .rd_req_i          (rd_req),
      .rd_data_valid_o   (rd_data_valid),
      .rd_data_o         (rd_data),
      .free_valid_i      (free_valid),
      .free_ready_o      (free_ready),
      .free_slot_i       (free_slot),
      .free_slots_o      (free_slots),
      .err_valid_o       (err_valid),
      .err_o             (err)
  );

  initial clk = 1'b0;
  always #2 clk = ~clk;

  ks_tb_reset u_reset (
      .clk_i (clk),
      .rst_no(rst_n)
  );

  // Shared testbench state
  string test_name;
  bit trace;
  longint unsigned cycle_limit;
  int unsigned read_count;
  int unsigned reads_checked;
  int unsigned rows_checked;

  tb_read by_ctx[int unsigned];
  seq_t ctx_seq[NUM_CTX];
  tb_read active[$];
  tb_read waiting[3][$];
  tb_read slot_owner[NUM_SLOTS];
  int unsigned class_used[3];
  tb_err_t err_expect[$];
  tb_beat_t stray[$];
  slot_req_t req_queue[$];
  tb_read req_reads[$];
  ctx_t rel_queue[$];
  slot_t free_queue[$];
  tb_row_t row_jobs[NumReaders][$];
  tb_row_t row_wait[NumReaders][$];

  tb_read last_started;

  // Requests withdrawn by a release, and the handshake times of the directed tests
  tb_read withdrawn[$];
  longint unsigned t_last_release;
  longint unsigned t_last_free;
  int unsigned frees_at_last;
  longint unsigned events_seen;

  // Traffic settings in percent
  int unsigned p_fd;
  int unsigned p_stick;
  int unsigned p_evt;
  int unsigned p_rd;
  int unsigned p_free;
  int unsigned p_req;
  int unsigned p_rel;

  // Stalls of the assembler, counted to show that the tests reach them
  longint unsigned bank_stalls;
  longint unsigned row_stalls;

  always @(posedge clk) begin
    if (rst_n && u_dut.u_input.u_softbit.head_valid) begin
      if (u_dut.u_input.u_softbit.bank_conflict) bank_stalls++;
      else if (u_dut.u_input.u_softbit.row_match) row_stalls++;
    end
  end

  // Flash input counters for the rate measurements
  longint unsigned fd_accepts;
  longint unsigned fd_first;
  longint unsigned fd_last_accept;
  longint unsigned fd_offered;
  longint unsigned fd_first_offer;
  longint unsigned rd_accepts;

  // Beats sent in a fixed order of reads instead of a random pick
  bit fd_ordered;
  bit read_back_all;

  // Length of the next long plane in beats, or 0 for up to three beats past its end
  int unsigned long_length;

  function automatic beat_t random_beat();
    return {$urandom, $urandom, $urandom, $urandom, $urandom, $urandom, $urandom, $urandom};
  endfunction

  function automatic string read_text(tb_read r);
    return $sformatf(
        "read %0d (ctx %0d seq %0d, S %0d, %0d beats, fault %0d in plane %0d)",
        r.id,
        r.ctx,
        r.seq,
        r.strobes,
        r.beats,
        r.fault,
        r.fault_plane
    );
  endfunction

  function automatic void finish_test();
    $display("%0d reads, %0d checked in full, %0d rows read back", read_count, reads_checked,
             rows_checked);
    tb_finish(test_name);
  endfunction

  // Count cycles and stop a test that hangs
  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (tb_watchdog(cycle_limit)) finish_test();
  end

  // Reference model of a read: soft index planes, zero count and status
  function automatic beat_t soft_plane(tb_read r, int unsigned plane, int unsigned row);
    beat_t bits;
    for (int unsigned lane = 0; lane < BeatW; lane++) begin
      int unsigned ones = 0;
      for (int unsigned p = 0; p < r.strobes; p++) ones += r.planes[p][row][lane];
      bits[lane] = ones[plane];
    end
    return bits;
  endfunction

  function automatic int unsigned plane0_zeros(tb_read r);
    int unsigned zeros = 0;
    for (int unsigned row = 0; row < r.beats; row++)
    for (int unsigned lane = 0; lane < BeatW; lane++)
    if (row * BeatW + lane < r.cw_bits && !r.planes[0][row][lane]) zeros++;
    return zeros;
  endfunction

  function automatic tb_beat_t make_beat(tb_read r, int unsigned plane, beat_t data, bit last,
                                         bit error);
    tb_beat_t b;
    b.data = data;
    b.last = last;
    b.user.error = error;
    b.user.plane = PlaneIndexW'(plane);
    b.user.read_tag.ctx = r.ctx;
    b.user.read_tag.seq = r.seq;
    return b;
  endfunction

  // Build a read with its planes, its channel schedule and its outcome
  function automatic tb_read new_read(ctx_t ctx, int unsigned strobes, int unsigned beats,
                                      slot_class_e slot_class, fault_e fault);
    tb_read r = new();
    r.id = read_count++;
    r.ctx = ctx;
    ctx_seq[ctx] = ctx_seq[ctx] + 1'b1;
    r.seq = ctx_seq[ctx];
    r.slot_class = slot_class;
    r.strobes = strobes;
    r.slots = strobes == 1 ? 1 : strobes == 3 ? 2 : 3;
    r.beats = beats;
    r.cw_bits = beats * BeatW - $urandom_range(BeatW - 1);
    r.fault = fault == FaultShort && beats == 1 ? FaultLong : fault;
    r.fault_plane = $urandom_range(strobes - 1);
    r.planes = new[strobes];
    foreach (r.planes[p]) begin
      r.planes[p] = new[beats];
      foreach (r.planes[p][b]) r.planes[p][b] = random_beat();
    end
    fault = r.fault;
    r.status = fault == FaultNone ? ReadOk : fault == FaultErrorBeat ? ReadFlashError :
        ReadLengthError;
    r.zeros = plane0_zeros(r);

    // Lay out the beats the channel sends
    for (int unsigned p = 0; p < strobes; p++) begin
      int unsigned length = beats;
      if (fault == FaultErrorBeat && p == r.fault_plane) begin
        int unsigned lead = $urandom_range(beats - 1);
        for (int unsigned b = 0; b < lead; b++)
        r.schedule.push_back(make_beat(r, p, r.planes[p][b], 1'b0, 1'b0));
        r.schedule.push_back(make_beat(r, $urandom_range(7), random_beat(), 1'b1, 1'b1));
        break;
      end
      if (p == r.fault_plane && fault == FaultShort) length = $urandom_range(1, beats - 1);
      if (p == r.fault_plane && fault == FaultLong)
        length = long_length != 0 ? long_length : beats + $urandom_range(1, 3);
      for (int unsigned b = 0; b < length; b++) begin
        beat_t data = b < beats ? r.planes[p][b] : random_beat();
        r.schedule.push_back(make_beat(r, p, data, b == length - 1, 1'b0));
      end
    end

    // Expect the log entry of the fault, unless a release may hide it
    if (fault == FaultErrorBeat)
      err_expect.push_back('{ErrFlashResponse, ErrInfoW'({r.ctx, r.seq}), 0});
    if (fault == FaultShort || fault == FaultLong)
      err_expect.push_back('{ErrPlaneLength, ErrInfoW'({PlaneIndexW'(r.fault_plane), r.ctx, r.seq}),
                           0});
    return r;
  endfunction

  // Ask for the slots of a read
  function automatic void request(tb_read r);
    slot_req_t q;
    q.ctx = r.ctx;
    q.seq = r.seq;
    q.slot_class = r.slot_class;
    q.slots = 2'(r.slots);
    q.strobes = StrobeW'(r.strobes);
    q.plane_beats = BeatIndexW'(r.beats);
    q.cw_bits = CwBitsW'(r.cw_bits);
    r.prior = by_ctx.exists(int'(r.ctx)) ? by_ctx[int'(r.ctx)] : null;
    by_ctx[int'(r.ctx)] = r;
    req_queue.push_back(q);
    req_reads.push_back(r);
    if (trace) $display("[%0d] request %s", cycle, read_text(r));
  endfunction

  // Slot request driver
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sreq_valid <= 1'b0;
    end else begin
      if (sreq_valid && sreq_ready) begin
        automatic tb_read r = req_reads.pop_front();
        void'(req_queue.pop_front());
        r.requested = 1;
        r.t_request = cycle;
        waiting[int'(r.slot_class)].push_back(r);
      end
      if (req_queue.size() > 0 && (sreq_valid && !sreq_ready || chance(p_req))) begin
        sreq_valid <= 1'b1;
        sreq <= req_queue[0];
      end else begin
        sreq_valid <= 1'b0;
      end
    end
  end

  // Release driver. The slots count as free from the handshake on.
  function automatic void free_model_slot(slot_t s, tb_read r);
    if (slot_owner[int'(s)] == r) begin
      slot_owner[int'(s)] = null;
      class_used[int'(r.slot_class)]--;
    end
  endfunction

  // Drop a waiting request from its class queue and from the context
  function automatic void withdraw(tb_read r);
    int found[$] = waiting[int'(r.slot_class)].find_first_index(x) with (x == r);
    if (found.size() > 0) waiting[int'(r.slot_class)].delete(found[0]);
    r.withdrawn = 1;
    r.t_release = cycle;
    withdrawn.push_back(r);
    if (by_ctx.exists(int'(r.ctx)) && by_ctx[int'(r.ctx)] == r) by_ctx.delete(int'(r.ctx));
    if (trace) $display("[%0d] withdraw %s", cycle, read_text(r));
  endfunction

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      srel_valid <= 1'b0;
    end else begin
      if (srel_valid && srel_ready) begin
        automatic ctx_t   c = rel_queue.pop_front();
        automatic tb_read r = by_ctx.exists(int'(c)) ? by_ctx[int'(c)] : null;
        if (trace) $display("[%0d] release ctx %0d", cycle, c);
        t_last_release = cycle;

        // The release is applied before a request taken in the same cycle,
        // so it acts on the context's read ahead of that request
        if (r != null && (!r.requested || r.t_request == cycle)) begin
          automatic tb_read newer = r;
          r = newer.prior;
          newer.prior = null;
        end

        if (r != null && !r.granted) begin
          withdraw(r);
        end else if (r != null) begin
          r.released  = 1;
          r.t_release = cycle;
          for (int unsigned k = 0; k < r.slots; k++) free_model_slot(r.slot[k], r);
          if (r.ended && by_ctx.exists(int'(c)) && by_ctx[int'(c)] == r) by_ctx.delete(int'(c));
        end
      end
      if (rel_queue.size() > 0 && (srel_valid && !srel_ready || chance(p_rel))) begin
        srel_valid <= 1'b1;
        srel_ctx   <= rel_queue[0];
      end else begin
        srel_valid <= 1'b0;
      end
    end
  end

  // Decoder slot frees, spread over the ports
  slot_t free_owner_slot[NumReaders];
  tb_read free_owner[NumReaders];
  tb_read free_wait[$];
  slot_t free_wait_slot[$];

  for (genvar i = 0; i < NumReaders; i++) begin : g_free
    always @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        free_valid[i] <= 1'b0;
      end else begin
        if (free_valid[i] && free_ready[i]) begin
          if (t_last_free == cycle) begin
            frees_at_last++;
          end else begin
            t_last_free   = cycle;
            frees_at_last = 1;
          end
          free_model_slot(free_slot[i], free_owner[i]);
          if (trace) $display("[%0d] free slot %0d on port %0d", cycle, free_slot[i], i);
          free_owner[i].frees_left--;
          // Release the rest only once the decoder's frees are in
          if (free_owner[i].frees_left == 0 && free_owner[i].release_after_frees)
            rel_queue.push_back(free_owner[i].ctx);
        end
        if (free_valid[i] && !free_ready[i]) begin
          free_valid[i] <= 1'b1;
        end else if (free_wait.size() > 0 && chance(p_free)) begin
          free_owner[i] = free_wait.pop_front();
          free_slot[i]  <= free_wait_slot.pop_front();
          free_valid[i] <= 1'b1;
        end else begin
          free_valid[i] <= 1'b0;
        end
      end
    end
  end

  // Hand a finished read to the decoders, or release it
  function automatic void consume(tb_read r);
    int unsigned way = $urandom_range(9);
    if (r.status != ReadOk || way == 0 && !read_back_all) begin
      rel_queue.push_back(r.ctx);
      return;
    end
    r.rows_left = r.slots * r.beats;
    for (int unsigned b = 0; b < r.slots; b++) begin
      for (int unsigned row = 0; row < r.beats; row++) begin
        tb_row_t job;
        int unsigned port = $urandom_range(NumReaders - 1);
        job.owner = r;
        job.slot = r.slot[b];
        job.plane = 2'(b);
        job.beat = BeatIndexW'(row);
        job.data = r.strobes == 1 ? r.planes[0][row] : soft_plane(r, b, row);
        job.background = 0;
        // Insert behind the head, which may be on the port, so that rows and
        // planes come in any order
        row_jobs[port].insert(row_jobs[port].size() == 0 ? 0 : $urandom_range(
                              1, row_jobs[port].size()), job);
      end
    end
  endfunction

  // A loaded read frees its slots, or frees some and releases the rest
  function automatic void loaded(tb_read r);
    int unsigned keep = $urandom_range(3) == 0 ? $urandom_range(1, r.slots) : r.slots;
    reads_checked++;
    r.checked = 1;
    r.frees_left = keep;
    for (int unsigned k = 0; k < keep; k++) begin
      free_wait.push_back(r);
      free_wait_slot.push_back(r.slot[k]);
    end
    if (keep < r.slots) r.release_after_frees = 1;
    else by_ctx.delete(int'(r.ctx));
  endfunction

  // Decoder read ports: requests from flops, data checked in order
  for (genvar i = 0; i < NumReaders; i++) begin : g_reader
    always @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        rd_req_valid[i] <= 1'b0;
      end else begin
        if (rd_req_valid[i] && rd_req_ready[i]) begin
          automatic tb_row_t job = row_jobs[i].pop_front();
          job.t_accept = cycle;
          row_wait[i].push_back(job);
          rd_accepts++;
        end
        if (rd_data_valid[i]) begin
          if (row_wait[i].size() == 0) begin
            tb_fail($sformatf("read data on port %0d with no request", i));
          end else begin
            automatic tb_row_t job = row_wait[i].pop_front();
            if (cycle - job.t_accept < longint'(StgReadLatency))
              tb_fail($sformatf(
                      "port %0d data %0d cycles after its request", i, cycle - job.t_accept));
            if (rd_data[i] != job.data) begin
              tb_fail($sformatf(
                      "%s slot %0d plane %0d row %0d on port %0d: %0d bits differ",
                      read_text(
                          job.owner
                      ),
                      job.slot,
                      job.plane,
                      job.beat,
                      i,
                      $countones(
                          rd_data[i] ^ job.data
                      )
                      ));
            end
            rows_checked++;
            if (!job.background) begin
              job.owner.rows_left--;
              if (job.owner.rows_left == 0) loaded(job.owner);
            end
          end
        end
        if (rd_req_valid[i] && !rd_req_ready[i]) begin
          rd_req_valid[i] <= 1'b1;
        end else if (row_jobs[i].size() > 0 && chance(p_rd)) begin
          rd_req_valid[i] <= 1'b1;
          rd_req[i] <= '{
              slot: row_jobs[i][0].slot,
              plane: row_jobs[i][0].plane,
              beat: row_jobs[i][0].beat
          };
        end else begin
          rd_req_valid[i] <= 1'b0;
        end
      end
    end
  end

  // Flash data driver: pick a beat of an open read or a stray beat
  bit fd_busy;
  tb_beat_t fd_beat;
  tb_read fd_read;
  tb_read fd_prev;
  tb_read fd_order[$];

  function automatic bit pick_beat();
    tb_read ready[$];
    if (fd_ordered) begin
      if (fd_order.size() == 0 || !fd_order[0].granted) return 0;
      fd_read = fd_order.pop_front();
      fd_beat = fd_read.schedule[fd_read.sent];
      return 1;
    end
    if (stray.size() > 0) begin
      fd_beat = stray.pop_front();
      fd_read = null;
      return 1;
    end
    foreach (active[k]) if (active[k].sent < active[k].schedule.size()) ready.push_back(active[k]);
    if (ready.size() == 0) return 0;
    fd_read = ready[$urandom_range(ready.size()-1)];
    if (fd_prev != null && fd_prev.sent < fd_prev.schedule.size() && chance(
            p_stick
        ) && fd_prev.granted)
      fd_read = fd_prev;
    fd_beat = fd_read.schedule[fd_read.sent];
    return 1;
  endfunction

  // Slip in a beat of an old read or of an idle context
  function automatic void add_stray(tb_read r);
    tb_beat_t b;
    b.data = random_beat();
    b.last = 1'($urandom_range(1));
    b.user.error = 1'b0;
    b.user.plane = PlaneIndexW'($urandom_range(7));
    b.user.read_tag.ctx = r.ctx;
    b.user.read_tag.seq = r.seq - 1'b1;
    stray.push_back(b);
    err_expect.push_back('{ErrStaleBeat, ErrInfoW'(b.user.read_tag), 0});
  endfunction

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fd_valid <= 1'b0;
      fd_busy = 0;
    end else begin
      if (fd_valid) begin
        if (fd_offered == 0) fd_first_offer = cycle;
        fd_offered++;
      end
      if (fd_valid && fd_ready) begin
        if (fd_accepts == 0) fd_first = cycle;
        fd_accepts++;
        fd_last_accept = cycle;
        fd_busy = 0;
        if (fd_read != null) begin
          fd_read.sent++;
          fd_prev = fd_read;
          if (fd_read.release_planned && fd_read.sent == fd_read.release_after)
            rel_queue.push_back(fd_read.ctx);
          if (fd_read.sent == fd_read.schedule.size()) begin
            fd_read.fully_sent  = 1;
            fd_read.t_last_beat = cycle;
          end else if (!fd_ordered && fd_read.sent == 1 && fd_read.schedule.size() > 2 &&
                       !fd_read.release_planned && $urandom_range(
                  7
              ) == 0) begin
            // The next beat is stale, while the read is still open
            add_stray(fd_read);
          end
        end
      end
      if (!fd_busy && chance(p_fd)) fd_busy = pick_beat();
      fd_valid <= fd_busy;
      fd_data  <= fd_beat.data;
      fd_last  <= fd_beat.last;
      fd_user  <= fd_beat.user;
    end
  end

  // Event sink: grants, read ends and drains against the model
  function automatic bit grant_fits(tb_read r);
    int unsigned reserve_r = int'(recovery_reserve);
    int unsigned reserve_m = int'(member_reserve);
    int unsigned over_r = class_used[1] > reserve_r ? class_used[1] - reserve_r : 0;
    int unsigned over_m = class_used[2] > reserve_m ? class_used[2] - reserve_m : 0;
    int unsigned unreserved = NUM_SLOTS > reserve_r + reserve_m ? NUM_SLOTS - reserve_r -
        reserve_m : 0;
    return class_used[0] + over_r + over_m <= unreserved;
  endfunction

  function automatic void take_grant();
    tb_read r;
    int c;
    c = -1;
    for (int k = 0; k < 3; k++)
    if (waiting[k].size() > 0 && waiting[k][0].ctx == evt.ctx && waiting[k][0].seq == evt.seq)
      c = k;
    if (c < 0) begin
      tb_fail($sformatf("grant of ctx %0d seq %0d that is not first in its class", evt.ctx, evt.seq
              ));
      return;
    end
    r = waiting[c].pop_front();
    r.granted = 1;
    for (int unsigned k = 0; k < r.slots; k++) begin
      int unsigned s = int'(evt.slot[k]);
      r.slot[k] = evt.slot[k];
      if (s >= NUM_SLOTS) begin
        tb_fail($sformatf("%s granted slot %0d out of range", read_text(r), s));
      end else if (slot_owner[s] != null) begin
        tb_fail($sformatf(
                "%s granted slot %0d owned by %s", read_text(r), s, read_text(slot_owner[s])));
      end else begin
        slot_owner[s] = r;
        class_used[c]++;
      end
      for (int unsigned j = 0; j < k; j++)
      if (evt.slot[j] == evt.slot[k])
        tb_fail($sformatf("%s granted slot %0d twice", read_text(r), s));
    end
    if (!grant_fits(r)) tb_fail($sformatf("%s granted into another class's reserve", read_text(r)));
    active.push_back(r);
    if (trace)
      $display(
          "[%0d] grant %s slots %0d %0d %0d", cycle, read_text(r), r.slot[0], r.slot[1], r.slot[2]
      );
  endfunction

  function automatic void take_end();
    tb_read r;
    bit drained = evt.kind == StgDrained;
    if (!by_ctx.exists(
            int'(evt.ctx)
        ) || by_ctx[int'(evt.ctx)].seq != evt.seq || !by_ctx[int'(evt.ctx)].granted ||
            by_ctx[int'(evt.ctx)].ended) begin
      tb_fail($sformatf(
              "end event kind %0d for ctx %0d seq %0d with no open read", evt.kind, evt.ctx, evt.seq
              ));
      return;
    end
    r = by_ctx[int'(evt.ctx)];
    r.ended = 1;
    begin
      int found[$] = active.find_first_index(x) with (x == r);
      if (found.size() > 0) active.delete(found[0]);
    end
    if (!r.fully_sent) tb_fail({read_text(r), " ended before its last beat"});
    if (trace)
      $display(
          "[%0d] end kind %0d status %0d zeros %0d of %s",
          cycle,
          evt.kind,
          evt.status,
          evt.zeros,
          read_text(
              r
          )
      );

    // A release far ahead of the last beat must drain, one far behind must not
    if (r.released && r.t_release + longint'(RaceWindow) < r.t_last_beat && !drained)
      tb_fail({read_text(r), " released well before its end but not drained"});
    if (drained && !r.released) tb_fail({read_text(r), " drained without a release"});
    if (drained && r.released && r.t_last_beat + longint'(RaceWindow) < r.t_release)
      tb_fail({read_text(r), " drained although it ended well before the release"});

    if (!drained) begin
      if (evt.status != r.status)
        tb_fail($sformatf(
                "%s ended with status %0d, expected %0d", read_text(r), evt.status, r.status));
      else if (r.status == ReadOk && 32'(evt.zeros) != r.zeros)
        tb_fail($sformatf("%s zero count %0d, expected %0d", read_text(r), evt.zeros, r.zeros));
      else passed++;
    end else begin
      passed++;
    end

    if (r.release_planned || r.hold) begin
      if (r.released) by_ctx.delete(int'(r.ctx));
    end else begin
      consume(r);
    end
  endfunction

  function automatic tb_read withdrawn_event();
    foreach (withdrawn[k])
    if (withdrawn[k].ctx == evt.ctx && withdrawn[k].seq == evt.seq) return withdrawn[k];
    return null;
  endfunction

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      evt_ready <= 1'b0;
    end else begin
      if (evt_valid && evt_ready) begin
        events_seen++;
        if (withdrawn_event() != null)
          tb_fail($sformatf(
                  "event kind %0d for the withdrawn %s", evt.kind, read_text(withdrawn_event())));
        else if (evt.kind == StgGrant) take_grant();
        else take_end();
      end
      evt_ready <= chance(p_evt);
    end
  end

  // Error log against the expected entries
  always @(posedge clk) begin
    if (rst_n && err_valid) begin
      automatic int found = -1;
      foreach (err_expect[k])
      if (found < 0 && err_expect[k].code == err.code && err_expect[k].info == err.info) found = k;
      if (found < 0) begin
        tb_fail($sformatf("unexpected error log entry code %0h info %0h", err.code, err.info));
      end else begin
        err_expect.delete(found);
      end
    end
  end

  // Outputs stay quiet in reset
  always @(posedge clk) begin
    if (!rst_n) begin
      if (fd_ready || sreq_ready || srel_ready || rd_req_ready != '0 || free_ready != '0)
        tb_fail("ready output high in reset");
      if (evt_valid || err_valid || rd_data_valid != '0) tb_fail("valid output high in reset");
    end
  end

  // Check the DUT's input handshakes from the driver side too
  a_fd_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      fd_valid && !fd_ready |=> fd_valid && $stable(
      fd_data
  ) && $stable(
      fd_user
  ))
  else tb_fail("flash beat changed while stalled");

  // Traffic helpers
  function automatic int unsigned free_ctx_count();
    return NUM_CTX - by_ctx.size();
  endfunction

  function automatic ctx_t pick_ctx();
    ctx_t c;
    do c = ctx_t'($urandom_range(NUM_CTX - 1)); while (by_ctx.exists(int'(c)));
    return c;
  endfunction

  function automatic bit idle();
    return by_ctx.size() == 0 && req_queue.size() == 0 && rel_queue.size() == 0 &&
        free_wait.size() == 0 && stray.size() == 0 && !fd_busy && free_valid == '0 &&
        srel_valid == 1'b0;
  endfunction

  // Start one read with the given shape and fault
  task automatic start_read(int unsigned strobes, int unsigned beats, fault_e fault, bit race = 0);
    tb_read r;
    slot_class_e slot_class;
    while (free_ctx_count() == 0) @(posedge clk);
    if (strobes == 1) slot_class = slot_class_e'($urandom_range(2));
    else slot_class = $urandom_range(1) == 1 ? ClassRecovery : ClassMember;
    r = new_read(pick_ctx(), strobes, beats, slot_class, fault);
    if (race) begin
      r.release_planned = 1;
      r.release_after   = $urandom_range(1, r.schedule.size());
      // A racing release may hide the fault's log entry
      foreach (err_expect[k])
      if (err_expect[k].info[CtxW+SeqW-1:0] == {r.ctx, r.seq}) err_expect[k].optional = 1;
    end
    request(r);
    last_started = r;
  endtask

  function automatic int unsigned random_strobes();
    int unsigned pick = $urandom_range(2);
    return pick == 0 ? 1 : pick == 1 ? 3 : 7;
  endfunction

  function automatic fault_e random_fault(int unsigned percent);
    if (!chance(percent)) return FaultNone;
    return fault_e'($urandom_range(1, 3));
  endfunction

  // Wait until every read has ended and been consumed
  task automatic drain(string what);
    longint unsigned start = cycle;
    while (!idle() && cycle < start + 400000) @(posedge clk);
    repeat (40) @(posedge clk);
    tb_check(idle(), $sformatf(
             "%s: every read ended and was consumed (%0d open)", what, by_ctx.size()));
    tb_check(int'(free_slots) == NUM_SLOTS, $sformatf(
             "%s: %0d of %0d slots free at the end", what, free_slots, NUM_SLOTS));
    foreach (err_expect[k])
      if (!err_expect[k].optional)
        tb_fail($sformatf(
                "%s: error log entry code %0h info %0h missing",
                what,
                err_expect[k].code,
                err_expect[k].info
                ));
    err_expect.delete();
  endtask

  function automatic void set_traffic(int unsigned percent);
    p_fd = percent;
    p_stick = 0;
    p_evt = percent;
    p_rd = percent;
    p_free = percent;
    p_req = percent;
    p_rel = percent;
  endfunction

  // Drop every model of traffic, as a reset does
  function automatic void flush_models();
    by_ctx.delete();
    active.delete();
    foreach (waiting[c]) waiting[c].delete();
    foreach (slot_owner[s]) slot_owner[s] = null;
    foreach (class_used[c]) class_used[c] = 0;
    err_expect.delete();
    stray.delete();
    req_queue.delete();
    req_reads.delete();
    rel_queue.delete();
    free_wait.delete();
    free_wait_slot.delete();
    foreach (row_jobs[i]) row_jobs[i].delete();
    foreach (row_wait[i]) row_wait[i].delete();
    fd_order.delete();
    fd_prev = null;
    withdrawn.delete();
  endfunction

  task automatic apply_reset(int unsigned cycles);
    u_reset.enter();
    flush_models();
    repeat (cycles) @(negedge clk);
    u_reset.release_now();
  endtask

  // Random traffic of a mix of reads
  task automatic traffic(int unsigned reads, int unsigned max_beats, int unsigned fault_percent,
                         int unsigned race_percent, int unsigned hard_percent);
    for (int unsigned n = 0; n < reads; n++) begin
      int unsigned strobes = chance(hard_percent) ? 1 : random_strobes();
      int unsigned beats = $urandom_range(1, max_beats);
      while (by_ctx.size() >= 24) @(posedge clk);
      start_read(strobes, beats, random_fault(fault_percent), chance(race_percent));
      repeat ($urandom_range(4)) @(posedge clk);
    end
  endtask

  // Tests
  task automatic test_hard();
    set_traffic(80);
    for (int unsigned n = 0; n < 40; n++) start_read(1, $urandom_range(1, 152), FaultNone);
    drain("hard reads");
  endtask

  task automatic test_soft();
    set_traffic(90);
    // Planes of one to three beats, interleaved beat by beat
    for (int unsigned n = 0; n < 120; n++) begin
      while (by_ctx.size() >= 16) @(posedge clk);
      start_read(n % 2 == 1 ? 7 : 3, $urandom_range(1, 3), FaultNone);
    end
    drain("short soft planes");
    // Long planes with hard reads mixed in
    for (int unsigned n = 0; n < 24; n++) begin
      while (by_ctx.size() >= 8) @(posedge clk);
      start_read(random_strobes(), $urandom_range(100, 152), FaultNone);
    end
    drain("long soft and hard planes");
  endtask

  // Each short plane writes its rows back while the next plane reads them
  task automatic test_conflict();
    set_traffic(100);
    p_stick = 100;
    bank_stalls = 0;
    row_stalls = 0;
    for (int unsigned beats = 1; beats <= 4; beats++) begin
      for (int unsigned n = 0; n < 6; n++) start_read(n % 2 == 1 ? 7 : 3, beats, FaultNone);
      drain($sformatf("one read at a time, %0d-beat planes", beats));
    end
    p_stick = 0;
    for (int unsigned n = 0; n < 200; n++) begin
      while (by_ctx.size() >= 6) @(posedge clk);
      start_read($urandom_range(3) == 0 ? 1 : random_strobes(), $urandom_range(1, 9), FaultNone);
    end
    drain("interleaved planes of one to nine beats with hard beats");
    $display("assembler stalls: %0d on a shared bank, %0d on a pending row", bank_stalls,
             row_stalls);
    tb_check(bank_stalls > 0 && row_stalls > 0, "both kinds of assembler stall were reached");
  endtask

  task automatic test_errors();
    set_traffic(85);
    for (int unsigned n = 0; n < 150; n++) begin
      while (by_ctx.size() >= 12) @(posedge clk);
      start_read(random_strobes(), $urandom_range(1, 20), random_fault(60));
    end
    drain("wrong-length planes and error beats in any strobe");
    // Beats for idle contexts
    for (int unsigned n = 0; n < 8; n++) begin
      tb_beat_t b;
      b.data = random_beat();
      b.last = 1'b1;
      b.user.error = 1'b0;
      b.user.plane = PlaneIndexW'($urandom_range(7));
      b.user.read_tag.ctx = pick_ctx();
      b.user.read_tag.seq = seq_t'($urandom);
      stray.push_back(b);
      err_expect.push_back('{ErrUnexpectedBeat, ErrInfoW'({b.user.plane, b.user.read_tag}), 0});
    end
    drain("beats of idle contexts");
  endtask

  task automatic test_release();
    set_traffic(85);
    for (int unsigned n = 0; n < 200; n++) begin
      while (by_ctx.size() >= 12) @(posedge clk);
      start_read(random_strobes(), $urandom_range(1, 12), random_fault(20), chance(50));
    end
    drain("releases racing read ends");
  endtask

  task automatic test_pressure();
    set_traffic(60);
    recovery_reserve = SlotW'(NUM_SLOTS / 8);
    member_reserve = SlotW'(NUM_SLOTS / 10);
    p_rd = 20;
    for (int unsigned n = 0; n < 300; n++) begin
      while (by_ctx.size() >= NUM_CTX - 1) @(posedge clk);
      start_read(random_strobes(), $urandom_range(1, 40), random_fault(10), chance(10));
    end
    drain("more reads than slots, with reserves");
    recovery_reserve = '0;
    member_reserve   = '0;
  endtask

  task automatic test_reset();
    set_traffic(80);
    for (int unsigned round = 0; round < 4; round++) begin
      fork
        traffic(1000, 60, 20, 20, 40);
        repeat (300 + $urandom_range(1500)) @(posedge clk);
      join_any
      disable fork;
      apply_reset(1 + $urandom_range(4));
      // Traffic from the first cycle after reset
      traffic(30, 30, 10, 10, 40);
      drain($sformatf("traffic after reset %0d", round));
    end
  endtask

  task automatic test_random();
    for (int unsigned round = 0; round < 6; round++) begin
      set_traffic(30 + 14 * round);
      traffic(150, 152, 15, 15, 40);
      drain($sformatf("random traffic at %0d%%", 30 + 14 * round));
    end
  endtask

  // Rates: the input of one long plane, then soft input under decoder loads and hard beats
  bit feeding;

  function automatic real input_rate();
    return real'(fd_accepts) / real'(fd_last_accept - fd_first + 1);
  endfunction

  function automatic int unsigned background_rows();
    int unsigned rows = 0;
    for (int unsigned i = 0; i < NumReaders; i++) begin
      foreach (row_jobs[i][k]) rows += row_jobs[i][k].background;
      foreach (row_wait[i][k]) rows += row_wait[i][k].background;
    end
    return rows;
  endfunction

  task automatic wait_ended(tb_read r);
    while (!r.ended) @(posedge clk);
  endtask

  // Keep every port asking for rows of a held read
  task automatic feed_readers(tb_read r);
    while (feeding) begin
      for (int unsigned i = 0; i < NumReaders; i++) begin
        while (row_jobs[i].size() < 8) begin
          tb_row_t job;
          int unsigned row = $urandom_range(r.beats - 1);
          job.owner = r;
          job.slot = r.slot[0];
          job.plane = 2'd0;
          job.beat = BeatIndexW'(row);
          job.data = r.planes[0][row];
          job.background = 1;
          row_jobs[i].push_back(job);
        end
      end
      @(posedge clk);
    end
  endtask

  task automatic test_rate();
    real rate;
    tb_read filler;
    tb_read long_read;
    longint unsigned rows_before;
    set_traffic(100);
    p_stick = 100;

    // One long read of seven strobes, then of three, alone
    for (int unsigned k = 0; k < 2; k++) begin
      fd_accepts = 0;
      start_read(RateStrobes[k], 152, FaultNone);
      wait_ended(last_started);
      rate = input_rate();
      $display("RATE one %0d-strobe read of 152-beat planes: %0.3f beats a cycle", RateStrobes[k],
               rate);
      tb_check(rate >= 1.0, $sformatf(
               "one long %0d-strobe read sustains a beat a cycle", RateStrobes[k]));
      drain("long soft read");
    end

    // The same with every decoder port loading another slot at full rate
    filler = new_read(pick_ctx(), 1, 152, ClassNormal, FaultNone);
    filler.hold = 1;
    request(filler);
    wait_ended(filler);
    feeding = 1;
    fork
      feed_readers(filler);
    join_none
    repeat (20) @(posedge clk);
    fd_accepts  = 0;
    rows_before = rd_accepts;
    start_read(7, 152, FaultNone);
    long_read = last_started;
    wait_ended(long_read);
    rate = input_rate();
    $display(
        "RATE 7-strobe read under four decoder loads: %0.3f beats a cycle, decoders %0.2f rows a cycle",
        rate, real'(rd_accepts - rows_before) / real'(fd_last_accept - fd_first + 1));
    tb_check(rate >= 1.0, "long soft read keeps a beat a cycle under decoder loads");
    feeding = 0;
    while (background_rows() != 0) @(posedge clk);
    rel_queue.push_back(filler.ctx);
    drain("decoder loads stopped");

    // A long soft read with hard planes interleaved beat by beat
    p_stick = 0;
    fd_accepts = 0;
    start_read(7, 152, FaultNone);
    long_read = last_started;
    for (int unsigned n = 0; n < 6; n++) start_read(1, 152, FaultNone);
    drain("soft read interleaved with hard planes");
    rate = input_rate();
    $display("RATE 7-strobe read interleaved with six hard planes: %0.3f beats a cycle", rate);
    tb_check(rate >= 0.72, $sformatf(
             "input with hard beats interleaved within the 72%% flash budget (%0.3f)", rate));
  endtask

  // Groups of soft reads sent in lockstep, one beat of each read in turn, so
  // that every strobe beat reads the banks of the write-backs ahead of it. A
  // group of five keeps each read's next beat five issues behind, after its
  // own write-back has landed, so no beat waits on a pending row. Every read
  // is granted before the first beat, so the channel never waits for a grant.
  task automatic bank_pattern(int unsigned strobes, int unsigned beats, int unsigned groups);
    tb_read reads[$];
    longint unsigned window;
    longint unsigned next_report;
    real rate;
    string shape = $sformatf("%0d-strobe reads of %0d-beat planes", strobes, beats);
    set_traffic(100);
    fd_ordered = 1;

    // Ask for every read and wait for the grants, with the channel quiet
    for (int unsigned n = 0; n < groups * BankGroup; n++) begin
      start_read(strobes, beats, FaultNone);
      reads.push_back(last_started);
    end
    foreach (reads[n]) while (!reads[n].granted) @(posedge clk);

    // Queue group by group, plane by plane and row by row, each read in turn
    bank_stalls = 0;
    row_stalls  = 0;
    fd_accepts  = 0;
    fd_offered  = 0;
    for (int unsigned g = 0; g < groups; g++)
      for (int unsigned p = 0; p < strobes; p++)
        for (int unsigned row = 0; row < beats; row++)
          for (int unsigned k = 0; k < BankGroup; k++) fd_order.push_back(reads[g*BankGroup+k]);

    // Send, with the rate so far every 500 cycles
    next_report = cycle + 500;
    while (fd_order.size() > 0 || fd_busy) begin
      @(posedge clk);
      if (cycle >= next_report) begin
        $display("[%0d] %s: %0d beats in %0d offered cycles so far", cycle, shape, fd_accepts,
                 fd_offered);
        next_report += 500;
      end
    end
    @(posedge clk);

    // Rate over the offered cycles of the pattern
    window = fd_last_accept - fd_first_offer + 1;
    rate   = real'(fd_accepts) / real'(fd_offered);
    $display(
        "RATE %s, %0d in lockstep: %0d beats in %0d offered cycles, %0.3f a cycle (stalls: %0d on a held bank, %0d on a pending row)",
        shape, BankGroup, fd_accepts, fd_offered, rate, bank_stalls, row_stalls);
    tb_check(window == fd_offered, $sformatf(
             "%s: the channel offered a beat in each of %0d cycles", shape, window));
    tb_check(rate >= BankRateBound, $sformatf(
             "%s: %0.3f beats a cycle, at least %0.2f", shape, rate, BankRateBound));
    fd_ordered = 0;
    drain(shape);
  endtask

  task automatic test_bank_rate();
    read_back_all = 1;
    bank_pattern(7, 1, 16);
    bank_pattern(7, 2, 8);
    bank_pattern(7, 3, 6);
    bank_pattern(3, 1, 24);
    tb_check(reads_checked == read_count, $sformatf(
             "every read compared in full (%0d of %0d)", reads_checked, read_count));
  endtask

  // Run the 8-bit beat counter to its end with long planes, each beside a read
  // that is read back in full
  task automatic test_long_plane();
    int unsigned lengths[5] = '{256, 257, 258, 400, 700};
    set_traffic(85);
    read_back_all = 1;
    foreach (lengths[k]) begin
      for (int unsigned n = 0; n < 6; n++) begin
        int unsigned strobes = n % 3 == 0 ? 1 : n % 3 == 1 ? 3 : 7;
        int unsigned beats = n < 2 ? 152 : n < 4 ? 1 : $urandom_range(2, 151);
        while (by_ctx.size() >= 6) @(posedge clk);
        long_length = lengths[k];
        start_read(strobes, beats, FaultLong);
        long_length = 0;
        start_read(random_strobes(), $urandom_range(1, 40), FaultNone);
      end
      drain($sformatf("planes of %0d beats beside clean reads", lengths[k]));
    end
    tb_check(reads_checked == $size(lengths) * 6, $sformatf(
             "every clean read compared in full (%0d)", reads_checked));
    read_back_all = 0;
  endtask

  // Releases of contexts whose slot requests wait. Each step fills the pool
  // with held reads, so that the requests wait until the test frees a slot.
  tb_read fillers[$];
  tb_read later[$];
  int unsigned unread;

  function automatic tb_read directed_read(ctx_t ctx, int unsigned strobes, slot_class_e slot_class,
                                           bit hold = 0);
    tb_read r = new_read(
        ctx, strobes, $urandom_range(1, strobes == 1 ? 8 : 3), slot_class, FaultNone
    );
    r.hold = hold;
    request(r);
    return r;
  endfunction

  task automatic wait_requested(tb_read r);
    while (!r.requested) @(posedge clk);
  endtask

  task automatic wait_granted(tb_read r, string what);
    longint unsigned start = cycle;
    while (!r.granted && cycle < start + 2000) @(posedge clk);
    tb_check(r.granted, $sformatf("%s: %s granted", what, read_text(r)));
  endtask

  task automatic wait_quiet_ports();
    while (req_queue.size() != 0 || rel_queue.size() != 0 || free_wait.size() != 0 ||
           sreq_valid || srel_valid || free_valid != '0)
      @(posedge clk);
    @(negedge clk);
  endtask

  // Fill every slot with held reads, the last five or six of them hard
  task automatic fill_pool(string what);
    int unsigned hard = 4 + (NUM_SLOTS - 4) % 3;
    longint unsigned start = cycle;
    bit all_ended = 1;
    fillers.delete();
    for (int unsigned n = 0; n < NUM_SLOTS - hard; n += 3)
      fillers.push_back(directed_read(
                        pick_ctx(), 7, $urandom_range(1) == 1 ? ClassRecovery : ClassMember, 1));
    for (int unsigned n = 0; n < hard; n++)
      fillers.push_back(directed_read(pick_ctx(), 1, ClassNormal, 1));
    foreach (fillers[k]) while (!fillers[k].ended && cycle < start + 50000) @(posedge clk);
    foreach (fillers[k]) all_ended &= fillers[k].ended;
    $display("[%0d] %s", cycle, what);
    tb_check(all_ended && free_slots == 0, $sformatf(
             "%s: pool full with %0d held reads", what, fillers.size()));
  endtask

  // Free the slot of one held hard read through a decoder port, then release its context
  function automatic void free_filler();
    tb_read r = fillers.pop_back();
    r.frees_left = 1;
    r.release_after_frees = 1;
    free_wait.push_back(r);
    free_wait_slot.push_back(r.slot[0]);
    unread++;
  endfunction

  // Read back every held read, drain, and check the later reads of withdrawn contexts
  task automatic empty_pool(string what);
    foreach (fillers[k]) begin
      fillers[k].hold = 0;
      if (fillers[k].ended) consume(fillers[k]);
    end
    fillers.delete();
    drain(what);
    foreach (later[k])
      tb_check(later[k].checked, $sformatf(
               "%s: later %s read back in full", what, read_text(later[k])));
    later.delete();
  endtask

  // Release two waiting heads, then see the requests behind them granted
  task automatic release_heads();
    tb_read head;
    tb_read next;
    tb_read soft_head;
    tb_read soft_next;
    fill_pool("release of waiting class heads");

    // Queue two requests in each of two classes
    head = directed_read(pick_ctx(), 1, ClassNormal);
    next = directed_read(pick_ctx(), 1, ClassNormal);
    soft_head = directed_read(pick_ctx(), 7, ClassRecovery);
    soft_next = directed_read(pick_ctx(), 1, ClassRecovery);
    wait_requested(soft_next);
    repeat (50) @(posedge clk);

    // Withdraw both heads
    rel_queue.push_back(head.ctx);
    rel_queue.push_back(soft_head.ctx);
    while (!head.withdrawn || !soft_head.withdrawn) @(posedge clk);
    repeat (100) @(posedge clk);
    tb_check(!next.granted && !soft_next.granted && free_slots == 0,
             "requests behind the withdrawn heads still wait on a full pool");

    // Free one slot for each class
    free_filler();
    while (!next.granted && !soft_next.granted) @(posedge clk);
    free_filler();
    wait_granted(next, "normal request behind a withdrawn head");
    wait_granted(soft_next, "recovery request behind a withdrawn soft head");

    // Ask again on the released contexts
    later.push_back(directed_read(head.ctx, 1, ClassNormal));
    later.push_back(directed_read(soft_head.ctx, 7, ClassRecovery));
    empty_pool("later reads of the released heads");
    tb_check(!head.granted && !soft_head.granted, "no grant for the withdrawn heads");
  endtask

  // Release a request between two others of its class
  task automatic release_middle();
    tb_read head;
    tb_read middle;
    tb_read tail;
    fill_pool("release of a request inside its class queue");

    // Withdraw the middle of three member requests
    head   = directed_read(pick_ctx(), 3, ClassMember, 1);
    middle = directed_read(pick_ctx(), 1, ClassMember);
    tail   = directed_read(pick_ctx(), 1, ClassMember, 1);
    wait_requested(tail);
    repeat (20) @(posedge clk);
    rel_queue.push_back(middle.ctx);
    while (!middle.withdrawn) @(posedge clk);

    // Free two slots for the head, then one for the tail
    free_filler();
    repeat (50) @(posedge clk);
    tb_check(!head.granted && !tail.granted && free_slots == 1,
             "one free slot holds the two-slot head and the requests behind it");
    free_filler();
    wait_granted(head, "two-slot head");
    free_filler();
    wait_granted(tail, "request behind the withdrawn one");
    fillers.push_back(head);
    fillers.push_back(tail);

    // Ask again on the released context
    later.push_back(directed_read(middle.ctx, 1, ClassMember));
    empty_pool("later read of the released middle request");
    tb_check(!middle.granted, "no grant for the withdrawn middle request");
  endtask

  // Release a context in the cycle of its own request
  task automatic release_with_request();
    tb_read owner;
    tb_read next;
    tb_read idle_read;
    fill_pool("release in the cycle of the request");

    // The context holds the one slot that its release frees
    owner = fillers.pop_back();
    unread++;
    wait_quiet_ports();
    next = directed_read(owner.ctx, 1, ClassNormal, 1);
    rel_queue.push_back(owner.ctx);
    wait_requested(next);
    @(posedge clk);
    tb_check(next.t_request == t_last_release && owner.released, $sformatf(
             "request and release of ctx %0d in one cycle", owner.ctx));
    wait_granted(next, "request beside a release of its context's last grant");
    fillers.push_back(next);

    // An idle context's request must wait for a slot as usual
    wait_quiet_ports();
    idle_read = directed_read(pick_ctx(), 1, ClassNormal);
    rel_queue.push_back(idle_read.ctx);
    wait_requested(idle_read);
    @(posedge clk);
    tb_check(idle_read.t_request == t_last_release, $sformatf(
             "request and release of idle ctx %0d in one cycle", idle_read.ctx));
    repeat (50) @(posedge clk);
    tb_check(!idle_read.granted && free_slots == 0, "the request stands and waits on a full pool");
    free_filler();
    wait_granted(idle_read, "request that stood beside its release");
    empty_pool("requests beside releases");
  endtask

  // Release a waiting head in the cycle that frees the slots it waits for
  task automatic release_with_free();
    tb_read head;
    tb_read next;
    fill_pool("release in the cycle of a slot free");

    // One free for a waiting hard head
    head = directed_read(pick_ctx(), 1, ClassNormal);
    next = directed_read(pick_ctx(), 1, ClassNormal, 1);
    wait_requested(next);
    repeat (20) @(posedge clk);
    wait_quiet_ports();
    free_filler();
    rel_queue.push_back(head.ctx);
    while (!head.withdrawn) @(posedge clk);
    @(posedge clk);
    tb_check(head.t_release == t_last_free && frees_at_last == 1,
             "release of the hard head in the cycle of one free");
    wait_granted(next, "hard request behind a head released as its slot came free");
    fillers.push_back(next);

    // Two frees for a waiting two-slot head
    head = directed_read(pick_ctx(), 3, ClassMember);
    next = directed_read(pick_ctx(), 1, ClassMember);
    wait_requested(next);
    repeat (20) @(posedge clk);
    wait_quiet_ports();
    free_filler();
    free_filler();
    rel_queue.push_back(head.ctx);
    while (!head.withdrawn) @(posedge clk);
    @(posedge clk);
    tb_check(head.t_release == t_last_free && frees_at_last == 2,
             "release of the two-slot head in the cycle of two frees");
    wait_granted(next, "request behind a two-slot head released as its slots came free");

    // Ask again on the released context
    later.push_back(directed_read(head.ctx, 3, ClassMember));
    empty_pool("later read of the head released with a free");
  endtask

  task automatic test_release_wait();
    longint unsigned seen;
    set_traffic(100);
    read_back_all = 1;
    unread = 0;

    // Run the four steps, each from a full pool
    release_heads();
    release_middle();
    release_with_request();
    release_with_free();

    // Nothing may follow for the withdrawn requests
    seen = events_seen;
    repeat (2000) @(posedge clk);
    tb_check(events_seen == seen && int'(free_slots) == NUM_SLOTS, $sformatf(
             "no event in 2000 idle cycles after %0d withdrawn requests, every slot free",
             withdrawn.size()
             ));
    tb_check(reads_checked + unread + withdrawn.size() == read_count, $sformatf(
             "every read granted and read back in full, apart from %0d withdrawn and %0d freed unread",
             withdrawn.size(),
             unread
             ));
    read_back_all = 0;
  endtask

  initial begin
    int unsigned seed;
    passed = 0;
    failed = 0;
    cycle = 0;
    read_count = 0;
    reads_checked = 0;
    rows_checked = 0;
    fd_accepts = 0;
    fd_offered = 0;
    fd_ordered = 0;
    read_back_all = 0;
    long_length = 0;
    rd_accepts = 0;
    events_seen = 0;
    t_last_release = 0;
    t_last_free = 0;
    frees_at_last = 0;
    bank_stalls = 0;
    row_stalls = 0;
    recovery_reserve = '0;
    member_reserve = '0;
    foreach (ctx_seq[c]) ctx_seq[c] = '0;
    foreach (slot_owner[s]) slot_owner[s] = null;
    foreach (class_used[c]) class_used[c] = 0;
    set_traffic(80);

    // Start reset on an edge before the first clock. The valids drop at that
    // edge and the payloads keep their random initial values.
    u_reset.power_on();
    if (!$value$plusargs("test=%s", test_name)) test_name = "soft";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("cycles=%d", cycle_limit)) cycle_limit = 2000000;
    trace = $test$plusargs("trace");
    void'($urandom(seed));
    $display("test %s, %0d slots, %0d contexts, seed %0d", test_name, NUM_SLOTS, NUM_CTX, seed);

    repeat (3) @(negedge clk);
    u_reset.release_now();

    case (test_name)
      "hard": test_hard();
      "soft": test_soft();
      "conflict": test_conflict();
      "errors": test_errors();
      "release": test_release();
      "pressure": test_pressure();
      "reset": test_reset();
      "random": test_random();
      "rate": test_rate();
      "bank_rate": test_bank_rate();
      "long_plane": test_long_plane();
      "release_wait": test_release_wait();
      default: tb_fail({"unknown test ", test_name});
    endcase

    tb_check(reads_checked > 0, $sformatf("%0d reads read back in full", reads_checked));
    finish_test();
  end

endmodule

/* verilator lint_on SYNCASYNCNET */
/* verilator lint_on UNUSEDSIGNAL */
/* verilator lint_on DECLFILENAME */
/* verilator lint_on BLKSEQ */
