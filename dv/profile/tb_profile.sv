// Profile unit testbench

// Model state is updated with blocking assignments in clocked processes
/* verilator lint_off BLKSEQ */

module tb_profile;
  import ks_pkg::*;
  import ks_unit_tb_pkg::*;

  parameter int unsigned MAX_Z = 256;
  parameter int unsigned NUM_MAP_PORTS = 4;

  localparam longint unsigned WatchdogCycles = 3_000_000;
  localparam int unsigned LlrEntries = 4096;
  localparam int unsigned LlrDataW = 5;
  localparam int unsigned ClearLimit = 520;
  localparam int unsigned ListLatency = 3;
  localparam int unsigned SetLatency = 2;
  localparam int unsigned MinZ = 32;
  localparam int unsigned ZStep = 16;
  localparam int unsigned NumClients = 2;
  localparam int unsigned ReadClient = 0;
  localparam int unsigned ProgClient = 1;

  typedef struct {
    int unsigned row;
    int unsigned col;
    int unsigned shift;
  } entry_t;

  typedef enum logic [1:0] {
    CmdNone   = 2'd0,
    CmdOpen   = 2'd1,
    CmdCommit = 2'd2,
    CmdAbort  = 2'd3
  } cmd_e;

  // Answer that the model expects for one register window access
  typedef struct {
    bit error;
    bit check_rdata;
    logic [31:0] rdata;
  } win_expect_t;

  // Read acquire answer and the edge of its handshake
  typedef struct {
    longint unsigned edge_cycle;
    acquire_rsp_t rsp;
  } read_answer_t;

  string test_name;

  // Clock, reset, cycle count and watchdog
  logic  clk = 1'b0;
  logic  rst_n;
  always #5 clk = !clk;

  ks_tb_reset u_reset (
      .clk_i (clk),
      .rst_no(rst_n)
  );

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (tb_watchdog(WatchdogCycles)) tb_finish(test_name);
  end

  // Unit ports
  logic reg_req_valid = 1'b0;
  reg_req_t reg_req = '0;
  logic reg_rsp_valid;
  reg_rsp_t reg_rsp;

  logic [NumClients-1:0] acq_valid = '0;
  logic [NumClients-1:0] acq_ready;
  profile_t [NumClients-1:0] acq_profile = '0;
  logic read_rsp_valid;
  acquire_rsp_t read_rsp;
  logic prog_rsp_valid;
  enc_acquire_rsp_t prog_rsp;
  logic [NumClients-1:0] rel_valid = '0;
  logic [NumClients-1:0] rel_ready;
  profile_t [NumClients-1:0] rel_profile = '0;

  logic list_req_valid = 1'b0;
  logic list_req_ready;
  profile_t list_req_profile = '0;
  logic list_valid;
  logic list_ready = 1'b0;
  circ_beat_t list_beat;

  logic [NUM_MAP_PORTS-1:0] map_req_valid = '0;
  logic [NUM_MAP_PORTS-1:0] map_req_ready;
  profile_t [NUM_MAP_PORTS-1:0] map_req_profile = '0;
  logic [NUM_MAP_PORTS-1:0] map_valid;
  logic [NUM_MAP_PORTS-1:0] map_ready = '0;
  colmap_beat_t [NUM_MAP_PORTS-1:0] map_beat;

  logic llr_req_valid = 1'b0;
  logic llr_req_ready;
  llr_key_t llr_req = '0;
  logic llr_rsp_valid;
  llr_set_t llr_rsp;
  logic llr_wr_valid = 1'b0;
  logic llr_wr_ready;
  llr_write_t llr_wr = '0;
  logic [NumProfiles-1:0] llr_wr_allow = '0;

  logic inval_valid;
  profile_t inval_profile;
  logic err_valid;
  err_t err;

  ks_profile #(
      .MAX_Z        (MAX_Z),
      .NUM_MAP_PORTS(NUM_MAP_PORTS)
  ) u_dut (
      .clk_i              (clk),
      .rst_ni             (rst_n),
      .reg_req_valid_i    (reg_req_valid),
      .reg_req_i          (reg_req),
      .reg_rsp_valid_o    (reg_rsp_valid),
      .reg_rsp_o          (reg_rsp),
      .acq_valid_i        (acq_valid[ReadClient]),
      .acq_ready_o        (acq_ready[ReadClient]),
      .acq_profile_i      (acq_profile[ReadClient]),
      .acq_rsp_valid_o    (read_rsp_valid),
      .acq_rsp_o          (read_rsp),
      .rel_valid_i        (rel_valid[ReadClient]),
      .rel_ready_o        (rel_ready[ReadClient]),
      .rel_profile_i      (rel_profile[ReadClient]),
      .enc_acq_valid_i    (acq_valid[ProgClient]),
      .enc_acq_ready_o    (acq_ready[ProgClient]),
      .enc_acq_profile_i  (acq_profile[ProgClient]),
      .enc_acq_rsp_valid_o(prog_rsp_valid),
      .enc_acq_rsp_o      (prog_rsp),
      .enc_rel_valid_i    (rel_valid[ProgClient]),
      .enc_rel_ready_o    (rel_ready[ProgClient]),
      .enc_rel_profile_i  (rel_profile[ProgClient]),
      .map_req_valid_i    (map_req_valid),
      .map_req_ready_o    (map_req_ready),
      .map_req_profile_i  (map_req_profile),
      .map_valid_o        (map_valid),
      .map_ready_i        (map_ready),
      .map_o              (map_beat),
      .list_req_valid_i   (list_req_valid),
      .list_req_ready_o   (list_req_ready),
      .list_req_profile_i (list_req_profile),
      .list_valid_o       (list_valid),
      .list_ready_i       (list_ready),
      .list_o             (list_beat),
      .llr_req_valid_i    (llr_req_valid),
      .llr_req_ready_o    (llr_req_ready),
      .llr_req_i          (llr_req),
      .llr_rsp_valid_o    (llr_rsp_valid),
      .llr_rsp_o          (llr_rsp),
      .llr_wr_valid_i     (llr_wr_valid),
      .llr_wr_ready_o     (llr_wr_ready),
      .llr_wr_i           (llr_wr),
      .llr_wr_allow_i     (llr_wr_allow),
      .inval_valid_o      (inval_valid),
      .inval_profile_o    (inval_profile),
      .err_valid_o        (err_valid),
      .err_o              (err)
  );

  // Reference state of the profiles, changed by the model process at the
  // clock edge at which the unit changes its own
  entry_t prof_entries[NumProfiles][$];
  bit prof_valid[NumProfiles];
  geom_t prof_geom[NumProfiles];
  gen_t prof_gen[NumProfiles];
  bit prof_enc[NumProfiles];
  parity_info_t prof_parity[NumProfiles];
  int unsigned prof_use[NumProfiles];

  // Reference state of the load window
  geom_t win_geom;
  bit load_open;
  int unsigned load_num;
  bit load_failed;
  entry_t load_entries[$];
  bit cmd_pending;
  reg_req_t cmd_req;
  win_expect_t win_expect[$];
  err_t err_expected[$];
  int unsigned inval_expected[$];

  // LLR table
  logic [LlrDataW-1:0] llr_model[LlrEntries];
  int unsigned llr_index;

  // Uses held by each client, and the answers seen
  profile_t held[NumClients][$];
  read_answer_t read_due[$];
  bit prog_due;
  enc_acquire_rsp_t prog_want;
  int read_latency = -1;
  acquire_rsp_t read_answers[$];
  enc_acquire_rsp_t prog_answers[$];

  // Events that the acquire tests must reach
  int unsigned both_acquired = 0;
  int unsigned both_acquired_same = 0;
  int unsigned both_released = 0;
  int unsigned both_released_same = 0;
  int unsigned commands_served = 0;

  function automatic bit geom_ok(input geom_t g);
    return g.mb != '0 && int'(g.mb) <= MaxRows && int'(g.nb) > int'(g.mb) &&
        int'(g.nb) <= MaxCols && int'(g.z) % ZStep == 0 && int'(g.z) >= MinZ &&
        int'(g.z) <= MAX_Z;
  endfunction

  function automatic logic [31:0] geom_word(input geom_t g);
    return {7'b0, g.z, g.nb, 4'b0, g.mb};
  endfunction

  `include "tb_profile_enc.svh"

  function automatic void model_reset();
    for (int unsigned p = 0; p < NumProfiles; p++) begin
      prof_entries[p].delete();
      prof_valid[p] = 1'b0;
      prof_geom[p] = '0;
      prof_gen[p] = '0;
      prof_enc[p] = 1'b0;
      prof_parity[p] = '0;
      prof_use[p] = 0;
    end
    for (int unsigned c = 0; c < NumClients; c++) begin
      held[c].delete();
    end
    win_geom = '0;
    load_open = 1'b0;
    load_num = 0;
    load_failed = 1'b0;
    load_entries.delete();
    cmd_pending = 1'b0;
    read_due.delete();
    prog_due = 1'b0;
  endfunction

  // Expected answer of one program acquire
  function automatic enc_acquire_rsp_t prog_answer(input int unsigned p);
    return '{
        ok: prof_valid[p] && prof_enc[p],
        valid: prof_valid[p],
        encodable: prof_enc[p],
        gen: prof_gen[p],
        geom: prof_geom[p],
        parity: prof_parity[p]
    };
  endfunction

  // Run a PROF_CMD write at the edge where the unit serves it
  function automatic void run_command(input reg_req_t req);
    cmd_e cmd;
    int unsigned p;
    err_t refusal;
    cmd = cmd_e'(req.wdata[9:8]);
    p = req.wdata[ProfileW-1:0];
    refusal = '{code: ErrProfileState, info: req.wdata[ErrInfoW-1:0]};
    commands_served++;
    tb_check(!acq_ready[ReadClient] && !acq_ready[ProgClient],
             "both acquire ports held off while a profile command is served");
    unique case (cmd)
      CmdOpen: begin
        if (prof_use[p] != 0) begin
          refusal = '{code: ErrProfileBusy, info: ErrInfoW'(p)};
        end else if (load_open) begin
          refusal.code = ErrProfileState;
        end else if (!geom_ok(win_geom)) begin
          refusal = '{code: ErrProfileGeometry, info: ErrInfoW'(geom_word(win_geom))};
        end else begin
          refusal.code = ErrNone;
          prof_valid[p] = 1'b0;
          prof_enc[p] = 1'b0;
          prof_parity[p] = '0;
          prof_gen[p] = prof_gen[p] + 1'b1;
          prof_geom[p] = win_geom;
          prof_entries[p].delete();
          load_open = 1'b1;
          load_num = p;
          load_failed = 1'b0;
          load_entries.delete();
          inval_expected.push_back(p);
        end
      end
      CmdCommit: begin
        if (!load_open || load_failed) begin
          refusal.code = ErrProfileState;
        end else if (load_entries.size() == 0) begin
          refusal = '{code: ErrProfileEmptyRow, info: '0};
        end else if (load_entries[$].row != prof_geom[load_num].mb - 1) begin
          refusal = '{code: ErrProfileEmptyRow, info: ErrInfoW'(load_entries[$].row)};
        end else begin
          refusal.code = ErrNone;
          prof_valid[load_num] = 1'b1;
          prof_entries[load_num] = load_entries;
          prof_enc[load_num] = spec_encodable(
              prof_geom[load_num], load_entries, prof_parity[load_num]
          );
          if (!prof_enc[load_num]) begin
            prof_parity[load_num] = '0;
          end
          load_open = 1'b0;
        end
      end
      CmdAbort: begin
        if (load_open) begin
          refusal.code = ErrNone;
          load_open = 1'b0;
          load_failed = 1'b0;
        end
      end
      default: ;
    endcase
    if (refusal.code != ErrNone) begin
      err_expected.push_back(refusal);
    end
    win_expect.push_back('{error: refusal.code != ErrNone, check_rdata: 1'b0, rdata: '0});
  endfunction

  // Run a PROF_ENTRY write with the checks of the load window
  function automatic void run_entry(input reg_req_t req);
    entry_t e;
    geom_t g;
    err_t refusal;
    bit have;
    int unsigned last;
    e = '{row: req.wdata[3:0], col: req.wdata[15:8], shift: req.wdata[23:16]};
    g = prof_geom[load_num];
    have = load_entries.size() != 0;
    last = have ? load_entries[$].row : 0;
    refusal = '{code: ErrNone, info: req.wdata[ErrInfoW-1:0]};
    if (!load_open) begin
      refusal.code = ErrProfileState;
    end else if (e.row >= g.mb || e.col >= g.nb || e.shift >= g.z) begin
      refusal.code = ErrProfileEntry;
    end else if (have && e.row < last) begin
      refusal.code = ErrProfileOrder;
    end else if (have ? e.row > last + 1 : e.row != 0) begin
      refusal.code = ErrProfileEmptyRow;
    end else begin
      foreach (load_entries[i]) begin
        if (load_entries[i].row == e.row && load_entries[i].col == e.col) begin
          refusal.code = ErrProfileDuplicate;
        end
      end
    end
    if (refusal.code == ErrNone) begin
      load_entries.push_back(e);
    end else begin
      err_expected.push_back(refusal);
      if (load_open) begin
        load_failed = 1'b1;
      end
    end
    win_expect.push_back('{error: refusal.code != ErrNone, check_rdata: 1'b0, rdata: '0});
  endfunction

  // Expect the answer of an access taken at this edge, other than a command
  function automatic void take_access(input reg_req_t req);
    win_expect_t want;
    logic [NumProfiles-1:0] in_use;
    logic [NumProfiles-1:0] valid_bits;
    logic [NumProfiles-1:0] enc_bits;
    want = '{error: 1'b0, check_rdata: !req.write, rdata: '0};
    for (int unsigned p = 0; p < NumProfiles; p++) begin
      in_use[p] = prof_use[p] != 0;
      valid_bits[p] = prof_valid[p];
      enc_bits[p] = prof_enc[p];
    end
    unique case (req.addr)
      AddrProfGeom: begin
        if (req.write) begin
          win_geom = '{mb: req.wdata[3:0], nb: req.wdata[15:8], z: req.wdata[24:16]};
        end else begin
          want.rdata = geom_word(win_geom);
        end
      end
      AddrProfCmd, AddrProfEntry: ;
      AddrProfStatus: begin
        want.error = req.write;
        want.rdata = {5'b0, 11'(load_entries.size()), 10'b0, load_failed, load_open, 4'(load_num)};
      end
      AddrProfValid: begin
        want.error = req.write;
        want.rdata = {in_use, valid_bits};
      end
      AddrProfEncodable: begin
        want.error = req.write;
        want.rdata = {16'b0, enc_bits};
      end
      default: begin
        want.error = 1'b1;
        want.check_rdata = 1'b0;
      end
    endcase
    win_expect.push_back(want);
  endfunction

  function automatic bit is_llr(input logic [ApbAddrW-1:0] addr);
    return addr == AddrLlrAddr || addr == AddrLlrData;
  endfunction

  // Follow the unit at every clock edge. Acquire answers and register reads
  // take the state before the edge, a command served at this edge follows,
  // and the use counts change last.
  always @(posedge clk) begin
    if (!rst_n) begin
      model_reset();
    end else begin
      bit [NumClients-1:0] acq_fire;
      bit [NumClients-1:0] rel_fire;
      bit [NumClients-1:0] acq_ok;
      acq_ok = '0;

      // Check the answers due at this edge
      if (prog_due) begin
        tb_check(prog_rsp_valid && prog_rsp.ok == prog_want.ok &&
                     prog_rsp.valid == prog_want.valid &&
                     prog_rsp.encodable == prog_want.encodable && prog_rsp.gen == prog_want.gen &&
                     prog_rsp.geom == prog_want.geom &&
                     (!prog_want.encodable || prog_rsp.parity == prog_want.parity),
                 $sformatf("program acquire answer %s, want %s", prog_text(prog_rsp),
                           prog_text(prog_want)));
        prog_answers.push_back(prog_rsp);
      end else if (prog_rsp_valid) begin
        tb_fail("program acquire answer without a handshake");
      end
      prog_due = 1'b0;
      if (read_rsp_valid) begin
        if (read_due.size() == 0) begin
          tb_fail("read acquire answer without a handshake");
        end else begin
          read_answer_t want;
          want = read_due.pop_front();
          if (read_latency < 0) begin
            read_latency = int'(cycle - want.edge_cycle);
          end
          tb_check(read_rsp == want.rsp && int'(cycle - want.edge_cycle) == read_latency,
                   $sformatf("read acquire answer ok %0b gen %0d after %0d cycles, want ok %0b gen %0d",
                             read_rsp.ok, read_rsp.gen, cycle - want.edge_cycle, want.rsp.ok,
                             want.rsp.gen));
          read_answers.push_back(read_rsp);
        end
      end

      // Take this edge's acquires against the state before it
      acq_fire = acq_valid & acq_ready;
      rel_fire = rel_valid & rel_ready;
      if (acq_fire[ReadClient]) begin
        int unsigned p;
        p = acq_profile[ReadClient];
        acq_ok[ReadClient] = prof_valid[p];
        read_due.push_back('{
            edge_cycle: cycle,
            rsp: '{ok: prof_valid[p], gen: prof_gen[p], geom: prof_geom[p]}
        });
      end
      if (acq_fire[ProgClient]) begin
        prog_want = prog_answer(acq_profile[ProgClient]);
        acq_ok[ProgClient] = prog_want.ok;
        prog_due = 1'b1;
      end

      // Serve the command taken at the previous edge, then take this edge's access
      if (cmd_pending) begin
        cmd_pending = 1'b0;
        if (cmd_req.addr == AddrProfCmd) begin
          run_command(cmd_req);
        end else begin
          run_entry(cmd_req);
        end
      end
      if (reg_req_valid && !is_llr(reg_req.addr)) begin
        if (reg_req.write && (reg_req.addr == AddrProfCmd || reg_req.addr == AddrProfEntry)) begin
          cmd_pending = 1'b1;
          cmd_req = reg_req;
        end else begin
          take_access(reg_req);
        end
      end

      // Change the use counts
      for (int unsigned c = 0; c < NumClients; c++) begin
        if (acq_fire[c] && acq_ok[c]) begin
          prof_use[acq_profile[c]]++;
          held[c].push_back(acq_profile[c]);
        end
      end
      for (int unsigned c = 0; c < NumClients; c++) begin
        if (rel_fire[c]) begin
          if (prof_use[rel_profile[c]] == 0) begin
            tb_fail($sformatf("release of profile %0d, which has no use", rel_profile[c]));
          end else begin
            prof_use[rel_profile[c]]--;
          end
        end
      end
      if (&acq_fire) begin
        both_acquired++;
        if (acq_profile[0] == acq_profile[1] && &acq_ok) both_acquired_same++;
      end
      if (&rel_fire) begin
        both_released++;
        if (rel_profile[0] == rel_profile[1]) both_released_same++;
      end
    end
  end

  // Run one register window access, driven and sampled on the falling edge,
  // and compare the answer with the model's
  task automatic reg_access(input bit write, input logic [ApbAddrW-1:0] addr,
                            input logic [31:0] wdata, output logic [31:0] rdata, output bit error,
                            input bit now = 1'b0);
    if (!now) begin
      @(negedge clk);
    end
    reg_req_valid = 1'b1;
    reg_req = '{write: write, addr: addr, wdata: wdata};
    @(negedge clk);
    reg_req_valid = 1'b0;
    while (!reg_rsp_valid) begin
      @(negedge clk);
    end
    rdata = reg_rsp.rdata;
    error = reg_rsp.error;

    // Follow the LLR table, else check the window against the model
    if (is_llr(addr)) begin
      if (!error && write && addr == AddrLlrAddr) begin
        llr_index = wdata[11:0];
      end
      if (!error && write && addr == AddrLlrData) begin
        llr_model[llr_index] = wdata[LlrDataW-1:0];
        llr_index = (llr_index + 1) % LlrEntries;
      end
    end else if (win_expect.size() == 0) begin
      tb_fail($sformatf("answer to 0x%03h without an expectation", addr));
    end else begin
      win_expect_t want;
      want = win_expect.pop_front();
      tb_check(error == want.error && (!want.check_rdata || rdata == want.rdata), $sformatf(
               "%s 0x%03h: error %0b data 0x%08h, want error %0b data 0x%08h",
               write ? "write" : "read",
               addr,
               error,
               rdata,
               want.error,
               want.rdata
               ));
    end
  endtask

  task automatic reg_write(input logic [ApbAddrW-1:0] addr, input logic [31:0] wdata,
                           input string what);
    logic [31:0] rdata;
    bit error;
    reg_access(1'b1, addr, wdata, rdata, error);
    tb_check(!error, $sformatf("%s: write 0x%08h to 0x%03h accepted", what, wdata, addr));
  endtask

  task automatic reg_read(input logic [ApbAddrW-1:0] addr, output logic [31:0] rdata);
    bit error;
    reg_access(1'b0, addr, '0, rdata, error);
  endtask

  // Write a profile command whose refusal the test intends or not
  task automatic prof_cmd(input cmd_e cmd, input int unsigned p, input bit refused,
                          input string what);
    logic [31:0] rdata;
    bit error;
    reg_access(1'b1, AddrProfCmd, {22'b0, cmd, 4'b0, 4'(p)}, rdata, error);
    tb_check(error == refused, $sformatf("%s: %s", what, refused ? "refused" : "accepted"));
  endtask

  task automatic write_entry(input entry_t e, input string what);
    reg_write(AddrProfEntry, {8'b0, 8'(e.shift), 8'(e.col), 4'b0, 4'(e.row)}, what);
  endtask

  // Open, fill and commit one profile, or leave it open when commit is clear
  task automatic load_profile(input int unsigned p, input geom_t geom, input entry_t entries[$],
                              input bit commit);
    reg_write(AddrProfGeom, geom_word(geom), "PROF_GEOM");
    prof_cmd(CmdOpen, p, 1'b0, "OPEN");
    foreach (entries[i]) begin
      write_entry(entries[i], "PROF_ENTRY");
    end
    if (commit) begin
      prof_cmd(CmdCommit, p, 1'b0, "COMMIT");
    end
  endtask

  // Make a random code, or a fully dense one
  task automatic random_code(input bit dense, output geom_t geom, output entry_t entries[$]);
    int unsigned mb;
    int unsigned nb;
    entries.delete();
    if (dense) begin
      mb = MaxRows;
      nb = MaxCols;
    end else begin
      mb = $urandom_range(1, MaxRows);
      nb = $urandom_range(mb + 1, mb + 30);
    end
    geom = '{mb: 4'(mb), nb: 8'(nb), z: 9'(16 * $urandom_range(2, MAX_Z / 16))};
    for (int unsigned r = 0; r < mb; r++) begin
      int unsigned cols[$];
      for (int unsigned c = 0; c < nb; c++) begin
        cols.push_back(c);
      end
      cols.shuffle();
      if (!dense) begin
        cols = cols[0:$urandom_range(0, nb>8?7 : nb-1)];
      end
      foreach (cols[i]) begin
        entries.push_back('{row: r, col: cols[i], shift: $urandom_range(0, geom.z - 1)});
      end
    end
  endtask

  // Expected list of a profile as it stands
  task automatic expected_list(input int unsigned p, output circ_beat_t beats[$]);
    int unsigned n;
    beats.delete();
    n = prof_entries[p].size();
    if (!prof_valid[p] || n == 0) begin
      beats.push_back('{profile: 4'(p), gen: prof_gen[p], geom: prof_geom[p], row: '0, col: '0,
                      shift: '0, row_last: 1'b1, last: 1'b1});
      return;
    end
    for (int unsigned i = 0; i < n; i++) begin
      entry_t e;
      e = prof_entries[p][i];
      beats.push_back('{profile: 4'(p), gen: prof_gen[p], geom: prof_geom[p], row: 4'(e.row),
                      col: 8'(e.col), shift: 8'(e.shift),
                      row_last: i == n - 1 || prof_entries[p][i+1].row != e.row, last: i == n - 1
                      });
    end
  endtask

  function automatic string beat_text(input circ_beat_t b);
    return $sformatf(
        "p%0d g%0d (%0d,%0d,%0d) r%0d c%0d s%0d row_last %0b last %0b",
        b.profile,
        b.gen,
        b.geom.mb,
        b.geom.nb,
        b.geom.z,
        b.row,
        b.col,
        b.shift,
        b.row_last,
        b.last
    );
  endfunction

  // List port driver and checker
  int unsigned list_queue[$];
  circ_beat_t list_expect[$];
  int unsigned list_ready_pct = 100;
  int unsigned list_req_gap = 4;
  bit list_timing = 1'b0;
  bit list_hs_last = 1'b0;
  longint unsigned list_start;
  longint unsigned list_next_cycle;
  int unsigned fetches_done = 0;
  int unsigned beats_done = 0;

  always @(negedge clk) begin
    if (!rst_n) begin
      list_req_valid = 1'b0;
      list_ready = 1'b0;
      list_hs_last = 1'b0;
    end else begin
      // Present the next request, right after the previous handshake at times
      if (list_hs_last) begin
        list_req_valid = 1'b0;
        list_hs_last   = 1'b0;
      end
      if (!list_req_valid && list_queue.size() != 0 && $urandom_range(0, list_req_gap) == 0) begin
        list_req_valid   = 1'b1;
        list_req_profile = 4'(list_queue.pop_front());
      end
      if (list_req_valid && list_req_ready) begin
        circ_beat_t beats[$];
        tb_check(list_expect.size() == 0, "list request accepted while a fetch runs");
        expected_list(list_req_profile, beats);
        list_expect = beats;
        list_start = cycle;
        list_next_cycle = cycle + ListLatency;
        list_hs_last = 1'b1;
      end

      // Take beats with random backpressure
      list_ready = $urandom_range(0, 99) < list_ready_pct;
      if (list_valid && list_ready) begin
        if (list_expect.size() == 0) begin
          tb_fail("list beat without a fetch");
        end else begin
          circ_beat_t want;
          want = list_expect.pop_front();
          tb_check(list_beat == want, $sformatf(
                   "beat %0d: got %s, want %s", beats_done, beat_text(list_beat), beat_text(want)));
          if (list_timing) begin
            tb_check(cycle == list_next_cycle, $sformatf(
                     "profile %0d beat at cycle %0d, want %0d",
                     want.profile,
                     cycle - list_start,
                     list_next_cycle - list_start
                     ));
            list_next_cycle = cycle + 1;
          end
          beats_done++;
          if (want.last) begin
            fetches_done++;
          end
        end
      end
    end
  end

  // Expected column map of a valid profile as it stands
  task automatic expected_map(input int unsigned p, output colmap_beat_t beats[$]);
    beats.delete();
    tb_check(prof_valid[p], $sformatf("map fetch of profile %0d, which is valid", p));
    for (int unsigned c = 0; c < prof_geom[p].nb; c++) begin
      colmap_beat_t beat;
      int unsigned  degree;
      beat = '0;
      beat.profile = 4'(p);
      beat.gen = prof_gen[p];
      beat.geom = prof_geom[p];
      beat.col = 8'(c);
      beat.last = c == prof_geom[p].nb - 1;
      degree = 0;
      foreach (prof_entries[p][i]) begin
        if (prof_entries[p][i].col == c) begin
          beat.map.row[degree]   = 4'(prof_entries[p][i].row);
          beat.map.shift[degree] = 8'(prof_entries[p][i].shift);
          degree++;
        end
      end
      beat.map.degree = 4'(degree);
      beats.push_back(beat);
    end
  endtask

  function automatic string map_text(input colmap_beat_t b);
    string text;
    text = $sformatf(
        "p%0d g%0d (%0d,%0d,%0d) c%0d last %0b degree %0d",
        b.profile,
        b.gen,
        b.geom.mb,
        b.geom.nb,
        b.geom.z,
        b.col,
        b.last,
        b.map.degree
    );
    for (int unsigned k = 0; k < MaxRows; k++) begin
      text = {text, $sformatf(" %0d:%0d", b.map.row[k], b.map.shift[k])};
    end
    return text;
  endfunction

  // Column map port drivers and checkers, one per port. A fetch starts only
  // when no other is running, and a waiting request sees at most one grant
  // of each other port before its own.
  int unsigned map_queue[NUM_MAP_PORTS][$];
  colmap_beat_t map_expect[NUM_MAP_PORTS][$];
  int unsigned map_ready_pct = 100;
  int unsigned map_hold = 0;
  int unsigned map_hold_left[NUM_MAP_PORTS];
  bit map_hs_last[NUM_MAP_PORTS];
  bit map_held_last[NUM_MAP_PORTS];
  colmap_beat_t map_held_beat[NUM_MAP_PORTS];
  int unsigned map_grants_seen[NUM_MAP_PORTS];
  int unsigned map_port_fetches[NUM_MAP_PORTS];
  int unsigned map_wait_max = 0;
  int unsigned map_fetches_done = 0;
  int unsigned map_beats_done = 0;
  int unsigned map_waits = 0;

  function automatic int unsigned map_outstanding();
    int unsigned n;
    n = 0;
    for (int unsigned q = 0; q < NUM_MAP_PORTS; q++) begin
      n += map_expect[q].size();
    end
    return n;
  endfunction

  always @(negedge clk) begin
    logic [NUM_MAP_PORTS-1:0] waiting;
    if (!rst_n) begin
      map_req_valid = '0;
      map_ready = '0;
      for (int unsigned p = 0; p < NUM_MAP_PORTS; p++) begin
        map_hs_last[p] = 1'b0;
        map_held_last[p] = 1'b0;
        map_hold_left[p] = 0;
        map_grants_seen[p] = 0;
      end
    end else begin
      waiting = map_req_valid;
      for (int unsigned p = 0; p < NUM_MAP_PORTS; p++) begin
        // Check that a beat held by the port stays put
        if (map_held_last[p]) begin
          tb_check(map_valid[p] && map_beat[p] == map_held_beat[p], $sformatf(
                   "port %0d held map beat kept: %0b %s", p, map_valid[p], map_text(map_beat[p])));
        end

        // Present the next request once the previous one is taken
        if (map_hs_last[p]) begin
          map_req_valid[p] = 1'b0;
          map_hs_last[p]   = 1'b0;
        end
        if (!map_req_valid[p] && map_queue[p].size() != 0) begin
          map_req_valid[p]   = 1'b1;
          map_req_profile[p] = 4'(map_queue[p].pop_front());
        end
        if (map_req_valid[p] && map_req_ready[p]) begin
          colmap_beat_t beats[$];
          tb_check(map_outstanding() == 0, $sformatf(
                   "port %0d fetch starts with no other fetch running", p));
          tb_check(map_grants_seen[p] < NUM_MAP_PORTS, $sformatf(
                   "port %0d granted after %0d grants to other ports", p, map_grants_seen[p]));
          if (map_grants_seen[p] > map_wait_max) begin
            map_wait_max = map_grants_seen[p];
          end
          map_grants_seen[p] = 0;
          for (int unsigned q = 0; q < NUM_MAP_PORTS; q++) begin
            if (q != p && waiting[q]) begin
              map_grants_seen[q]++;
            end
          end
          expected_map(map_req_profile[p], beats);
          map_expect[p] = {map_expect[p], beats};
          map_hold_left[p] = map_hold;
          map_hs_last[p] = 1'b1;
          map_port_fetches[p]++;
        end

        // Take beats with random backpressure, or none during a hold
        if (map_hold_left[p] != 0) begin
          map_ready[p] = 1'b0;
          map_hold_left[p]--;
        end else begin
          map_ready[p] = $urandom_range(0, 99) < map_ready_pct;
        end
        map_held_last[p] = map_valid[p] && !map_ready[p];
        map_held_beat[p] = map_beat[p];
        if (map_held_last[p]) begin
          map_waits++;
        end
        if (map_valid[p] && map_ready[p]) begin
          if (map_expect[p].size() == 0) begin
            tb_fail($sformatf("map beat on port %0d without a fetch", p));
          end else begin
            colmap_beat_t want;
            want = map_expect[p].pop_front();
            tb_check(map_beat[p] == want, $sformatf(
                     "port %0d map beat %0d: got %s, want %s",
                     p,
                     map_beats_done,
                     map_text(
                         map_beat[p]
                     ),
                     map_text(
                         want
                     )
                     ));
            map_beats_done++;
            if (want.last) begin
              map_fetches_done++;
            end
          end
        end
      end
    end
  end

  // LLR set driver and checker
  int unsigned llr_req_pct = 0;
  llr_key_t llr_keys[$];
  llr_key_t llr_pending[$];
  longint unsigned llr_due[$];
  int unsigned sets_done = 0;
  bit llr_hs_last = 1'b0;
  bit llr_ready_seen = 1'b0;
  longint unsigned reset_end = 0;

  always @(negedge clk) begin
    if (!rst_n) begin
      llr_req_valid = 1'b0;
      llr_hs_last = 1'b0;
      llr_ready_seen = 1'b0;
      llr_pending.delete();
      llr_due.delete();
      reset_end = cycle + 1;
    end else begin
      // Accept set reads only once the clear after reset is done
      if (llr_req_ready && !llr_ready_seen) begin
        llr_ready_seen = 1'b1;
        tb_check(cycle - reset_end <= ClearLimit, $sformatf(
                 "set reads accepted %0d cycles after reset", cycle - reset_end));
      end

      // Check the answer due in this cycle against the table as written so far
      if (llr_due.size() != 0 && llr_due[0] == cycle) begin
        llr_key_t key;
        llr_set_t want;
        void'(llr_due.pop_front());
        key = llr_pending.pop_front();
        for (int unsigned i = 0; i < 8; i++) begin
          want[i] = llr_model[{key, 3'(i)}];
        end
        tb_check(llr_rsp_valid && llr_rsp == want, $sformatf(
                 "LLR set %03h: valid %0b, got %h, want %h", key, llr_rsp_valid, llr_rsp, want));
        sets_done++;
      end else if (llr_rsp_valid) begin
        tb_fail("LLR answer without a request");
      end

      // Hold a request until it is taken, directed keys first
      if (llr_hs_last) begin
        llr_req_valid = 1'b0;
        llr_hs_last   = 1'b0;
      end
      if (!llr_req_valid && llr_keys.size() != 0) begin
        llr_req_valid = 1'b1;
        llr_req = llr_keys.pop_front();
      end else if (!llr_req_valid && $urandom_range(0, 99) < llr_req_pct) begin
        llr_req_valid = 1'b1;
        llr_req = llr_key_t'($urandom());
      end
      if (llr_req_valid && llr_req_ready) begin
        llr_pending.push_back(llr_req);
        llr_due.push_back(cycle + SetLatency);
        llr_hs_last = 1'b1;
      end
    end
  end

  // Acquire and release drivers of both clients. A release names a use that
  // the client holds, and a request waits for its start cycle.
  profile_t acq_queue[NumClients][$];
  profile_t rel_queue[NumClients][$];
  longint unsigned acq_start[NumClients];
  int unsigned acq_gap = 0;
  int unsigned acq_pct[NumClients];
  int unsigned rel_pct[NumClients];
  int unsigned traffic_profiles[$];
  bit acq_hs_last[NumClients];
  bit rel_hs_last[NumClients];

  always @(negedge clk) begin
    if (!rst_n) begin
      acq_valid = '0;
      rel_valid = '0;
      for (int unsigned c = 0; c < NumClients; c++) begin
        acq_hs_last[c] = 1'b0;
        rel_hs_last[c] = 1'b0;
        acq_queue[c].delete();
        rel_queue[c].delete();
      end
    end else begin
      for (int unsigned c = 0; c < NumClients; c++) begin
        if (acq_hs_last[c]) begin
          acq_valid[c]   = 1'b0;
          acq_hs_last[c] = 1'b0;
        end
        if (acq_pct[c] != 0 && acq_queue[c].size() == 0 && traffic_profiles.size() != 0 &&
            chance(acq_pct[c])) begin
          acq_queue[c].push_back(4'(traffic_profiles[$urandom_range(0, traffic_profiles.size()-1)]));
        end
        if (!acq_valid[c] && acq_queue[c].size() != 0 && cycle >= acq_start[c] &&
            $urandom_range(0, acq_gap) == 0) begin
          acq_valid[c]   = 1'b1;
          acq_profile[c] = acq_queue[c].pop_front();
        end
        if (acq_valid[c] && acq_ready[c]) begin
          acq_hs_last[c] = 1'b1;
        end

        if (rel_hs_last[c]) begin
          rel_valid[c]   = 1'b0;
          rel_hs_last[c] = 1'b0;
        end
        if (rel_pct[c] != 0 && rel_queue[c].size() == 0 && held[c].size() != 0 &&
            chance(rel_pct[c])) begin
          int unsigned index;
          index = $urandom_range(0, held[c].size() - 1);
          rel_queue[c].push_back(held[c][index]);
          held[c].delete(index);
        end
        if (!rel_valid[c] && rel_queue[c].size() != 0 && $urandom_range(0, acq_gap) == 0) begin
          rel_valid[c]   = 1'b1;
          rel_profile[c] = rel_queue[c].pop_front();
        end
        if (rel_valid[c] && rel_ready[c]) begin
          rel_hs_last[c] = 1'b1;
        end
      end
    end
  end

  // Release every use that a client holds
  task automatic release_all(input int unsigned c);
    while (held[c].size() != 0) begin
      rel_queue[c].push_back(held[c].pop_front());
    end
  endtask

  // Invalidate pulses, one per accepted OPEN
  always @(negedge clk) begin
    if (rst_n && inval_valid) begin
      tb_check(inval_expected.size() != 0 && inval_expected[0] == int'(inval_profile), $sformatf(
               "invalidate of profile %0d", inval_profile));
      if (inval_expected.size() != 0) begin
        void'(inval_expected.pop_front());
      end
    end
  end

  // Error log entries, each one the model expects
  always @(negedge clk) begin
    if (rst_n && err_valid) begin
      if (err_expected.size() == 0) begin
        tb_fail($sformatf("unexpected error log entry %p", err));
      end else begin
        err_t want;
        want = err_expected.pop_front();
        tb_check(err == want, $sformatf(
                 "error log entry %s info 0x%06h, want %s info 0x%06h",
                 err.code.name(),
                 err.info,
                 want.code.name(),
                 want.info
                 ));
      end
    end
  end

  // Wait until every queued fetch, set read, acquire and release is answered
  task automatic drain(input string what);
    longint unsigned limit;
    bit busy;
    limit = cycle + 200000;
    do begin
      @(negedge clk);
      busy = list_queue.size() != 0 || list_expect.size() != 0 || list_req_valid ||
          map_outstanding() != 0 || map_req_valid != '0 || llr_pending.size() != 0 ||
          llr_keys.size() != 0 || llr_req_valid || acq_valid != '0 || rel_valid != '0 ||
          read_due.size() != 0 || prog_due;
      for (int unsigned p = 0; p < NUM_MAP_PORTS; p++) begin
        busy |= map_queue[p].size() != 0;
      end
      for (int unsigned c = 0; c < NumClients; c++) begin
        busy |= acq_queue[c].size() != 0 || rel_queue[c].size() != 0;
      end
    end while (busy && cycle < limit);
    tb_check(cycle < limit, $sformatf("%s: traffic drained", what));
  endtask

  task automatic apply_reset();
    u_reset.enter();
    for (int unsigned i = 0; i < LlrEntries; i++) begin
      llr_model[i] = '0;
    end
    llr_index = 0;
    inval_expected.delete();
    err_expected.delete();
    win_expect.delete();
    list_queue.delete();
    list_expect.delete();
    for (int unsigned p = 0; p < NUM_MAP_PORTS; p++) begin
      map_queue[p].delete();
      map_expect[p].delete();
    end
    repeat (3) begin
      @(negedge clk);
      tb_check(
          !list_valid && !list_req_ready && map_valid == '0 && map_req_ready == '0 &&
                !llr_req_ready && !llr_rsp_valid && !reg_rsp_valid && !inval_valid &&
                acq_ready == '0 && rel_ready == '0 && !read_rsp_valid && !prog_rsp_valid,
          "outputs idle in reset");
    end
    u_reset.release_now();
  endtask

  // Load the largest profile in the last slot and random ones from slot 0
  task automatic load_random_set(int unsigned count, output int unsigned loaded[$]);
    geom_t geom;
    entry_t entries[$];
    loaded.delete();
    random_code(1'b1, geom, entries);
    load_profile(NumProfiles - 1, geom, entries, 1'b1);
    loaded.push_back(NumProfiles - 1);
    for (int unsigned p = 0; p < count; p++) begin
      random_code(1'b0, geom, entries);
      load_profile(p, geom, entries, 1'b1);
      loaded.push_back(p);
    end
  endtask

  // Fetch every loaded profile and a few empty ones with backpressure
  task automatic test_list();
    int unsigned loaded[$];

    $display("[%0d] list: loading profiles", cycle);
    load_random_set(6, loaded);

    // Fetch at full rate and check the beat timing
    $display("[%0d] list: full-rate fetches", cycle);
    list_ready_pct = 100;
    list_timing = 1'b1;
    foreach (loaded[i]) begin
      list_queue.push_back(loaded[i]);
    end
    list_queue.push_back(9);
    drain("full-rate fetches");
    list_timing = 1'b0;

    // Fetch in random order with random backpressure and back-to-back requests
    $display("[%0d] list: fetches under backpressure", cycle);
    list_req_gap = 0;
    for (int unsigned pct = 20; pct <= 80; pct += 30) begin
      list_ready_pct = pct;
      for (int unsigned k = 0; k < 12; k++) begin
        list_queue.push_back(k % 2 == 0 ? loaded[$urandom_range(0, loaded.size()-1
                             )] : $urandom_range(0, NumProfiles - 1));
      end
      drain("fetches under backpressure");
    end
    list_req_gap   = 4;
    list_ready_pct = 100;
  endtask

  // Load and reload while fetches of other profiles run
  task automatic test_share();
    geom_t  geom;
    entry_t entries[$];

    $display("[%0d] share: loading base profiles", cycle);
    for (int unsigned p = 0; p < 4; p++) begin
      random_code(1'b0, geom, entries);
      load_profile(p, geom, entries, 1'b1);
    end

    for (int unsigned round = 0; round < 6; round++) begin
      int unsigned target;
      target = 4 + round % 3;
      $display("[%0d] share: round %0d loads profile %0d under fetches", cycle, round, target);
      list_ready_pct = 30 + 10 * round;
      list_req_gap   = round % 2;
      for (int unsigned k = 0; k < 40; k++) begin
        list_queue.push_back($urandom_range(0, 3));
      end
      random_code(round == 5, geom, entries);
      load_profile(target, geom, entries, 1'b0);

      // Fetch the open profile, which is not valid yet
      drain("fetches during the load");
      list_queue.push_back(target);
      drain("fetch of an open profile");
      prof_cmd(CmdCommit, target, 1'b0, "COMMIT");
      list_queue.push_back(target);
      drain("fetch after the commit");
    end

    // Reload a profile and abort a load, then fetch both
    $display("[%0d] share: reload and abort", cycle);
    random_code(1'b0, geom, entries);
    load_profile(1, geom, entries, 1'b1);
    random_code(1'b0, geom, entries);
    load_profile(2, geom, entries, 1'b0);
    prof_cmd(CmdAbort, 2, 1'b0, "ABORT");
    list_queue.push_back(1);
    list_queue.push_back(2);
    drain("fetch after reload and abort");
    list_req_gap   = 4;
    list_ready_pct = 100;
  endtask

  // Fetch column maps with the port held, under backpressure and during a load
  task automatic test_map();
    geom_t geom;
    entry_t entries[$];
    int unsigned loaded[$];

    $display("[%0d] map: loading profiles", cycle);
    load_random_set(5, loaded);

    // Hold the port after each request so that beats arrive while it is full
    $display("[%0d] map: fetches with the port held after the request", cycle);
    foreach (loaded[i]) begin
      for (int unsigned hold = 1; hold <= 12; hold += 11) begin
        map_hold = hold;
        map_queue[i%NUM_MAP_PORTS].push_back(loaded[i]);
        drain("held map fetch");
      end
    end
    map_hold = 0;
    tb_check(map_waits > 0, $sformatf("map port held %0d times", map_waits));

    // Fetch maps and lists together with random backpressure
    $display("[%0d] map: fetches under backpressure with list fetches", cycle);
    list_req_gap = 0;
    for (int unsigned pct = 20; pct <= 80; pct += 30) begin
      map_ready_pct  = pct;
      list_ready_pct = 100 - pct;
      for (int unsigned k = 0; k < 10; k++) begin
        map_queue[$urandom_range(0, NUM_MAP_PORTS-1)].push_back(
            loaded[$urandom_range(0, loaded.size()-1)]);
        list_queue.push_back(loaded[$urandom_range(0, loaded.size()-1)]);
      end
      drain("map fetches under backpressure");
    end

    // Fetch other profiles while one is loaded, then fetch the new load
    $display("[%0d] map: fetches during a load and after a reload", cycle);
    map_ready_pct = 50;
    for (int unsigned k = 0; k < 20; k++) begin
      map_queue[k%NUM_MAP_PORTS].push_back(k % 5 == 0 ? NumProfiles - 1 : k % 5);
    end
    random_code(1'b0, geom, entries);
    load_profile(0, geom, entries, 1'b1);
    drain("map fetches during a load");
    map_queue[0].push_back(0);
    map_queue[NUM_MAP_PORTS-1].push_back(NumProfiles - 1);
    map_queue[NUM_MAP_PORTS-1].push_back(0);
    drain("map fetch after the reload");
    map_ready_pct  = 100;
    list_req_gap   = 4;
    list_ready_pct = 100;
    $display("[%0d] map: %0d map fetches, %0d map beats, %0d held beats", cycle, map_fetches_done,
             map_beats_done, map_waits);
  endtask

  // Keep every map port requesting, so that each waits its round-robin turn
  task automatic test_map_ports();
    int unsigned loaded[$];
    int unsigned rounds;

    $display("[%0d] map_ports: loading profiles for %0d ports", cycle, NUM_MAP_PORTS);
    load_random_set(3, loaded);
    rounds = 12;
    for (int unsigned pct = 40; pct <= 100; pct += 60) begin
      $display("[%0d] map_ports: every port requesting, beats taken at %0d%%", cycle, pct);
      map_ready_pct = pct;
      for (int unsigned k = 0; k < rounds; k++) begin
        for (int unsigned p = 0; p < NUM_MAP_PORTS; p++) begin
          map_queue[p].push_back(loaded[(k+p)%loaded.size()]);
        end
      end
      drain("map fetches of every port");
    end
    for (int unsigned p = 0; p < NUM_MAP_PORTS; p++) begin
      tb_check(map_port_fetches[p] == 2 * rounds, $sformatf(
               "port %0d served %0d fetches, want %0d", p, map_port_fetches[p], 2 * rounds));
    end
    tb_check(map_wait_max == NUM_MAP_PORTS - 1, $sformatf(
             "longest wait %0d grants to other ports, want %0d", map_wait_max, NUM_MAP_PORTS - 1));

    // Then requests of random ports at random times
    $display("[%0d] map_ports: random ports under backpressure", cycle);
    map_ready_pct = 60;
    for (int unsigned k = 0; k < 40; k++) begin
      map_queue[$urandom_range(0, NUM_MAP_PORTS-1)].push_back(
          loaded[$urandom_range(0, loaded.size()-1)]);
      repeat ($urandom_range(0, 30)) @(negedge clk);
    end
    drain("map fetches of random ports");
    map_ready_pct = 100;
    $display("[%0d] map_ports: %0d map fetches, %0d map beats", cycle, map_fetches_done,
             map_beats_done);
  endtask

  // Write and read the LLR table through the window while set reads run
  task automatic test_llr();
    logic [31:0] rdata;
    bit error;

    $display("[%0d] llr: set reads while the table clears", cycle);
    llr_req_pct = 100;
    repeat (ClearLimit + 10) @(negedge clk);
    tb_check(sets_done > 0, "set reads answered after the clear");

    for (int unsigned round = 0; round < 4; round++) begin
      int unsigned base;
      llr_req_pct = 100 - 30 * round;
      $display("[%0d] llr: round %0d of writes with set reads at %0d%%", cycle, round, llr_req_pct);
      base = $urandom_range(0, LlrEntries / 8 - 1) * 8;
      reg_write(AddrLlrAddr, 32'(base), "LLR_ADDR");
      for (int unsigned i = 0; i < 24; i++) begin
        reg_write(AddrLlrData, $urandom(), "LLR_DATA");
      end
      for (int unsigned i = 0; i < 40; i++) begin
        int unsigned index;
        index = $urandom_range(0, LlrEntries - 1);
        reg_write(AddrLlrAddr, 32'(index), "LLR_ADDR");
        if (i % 2 == 0) begin
          reg_write(AddrLlrData, $urandom(), "LLR_DATA");
        end else begin
          reg_access(1'b0, AddrLlrData, '0, rdata, error);
          tb_check(!error && rdata == 32'(llr_model[index]), $sformatf(
                   "LLR_DATA %03h: read %h, want %h", index, rdata, llr_model[index]));
        end
      end

      // Read back the sets of the burst through the set port
      for (int unsigned i = 0; i < 3; i++) begin
        llr_keys.push_back(llr_key_t'((base >> 3) + i));
      end
    end
    llr_req_pct = 0;
    drain("set reads");
  endtask

  // Drive one set write from a falling edge and return the handshake cycle
  task automatic set_write(input llr_write_t write, input bit allowed, output longint unsigned taken);
    llr_wr = write;
    llr_wr_allow = $urandom();
    llr_wr_allow[write.key.profile] = allowed;
    llr_wr_valid = 1'b1;
    @(posedge clk);
    while (!llr_wr_ready) @(posedge clk);
    taken = cycle;
    @(negedge clk);
    llr_wr_valid = 1'b0;
    llr_wr = llr_write_t'({$urandom(), $urandom()});
  endtask

  // Apply a set write that the unit has written to the model
  function automatic void model_set_write(input llr_write_t write);
    for (int unsigned i = 0; i < 8; i++) begin
      if (write.mask[i]) llr_model[{write.key, 3'(i)}] = write.set[i];
    end
  endfunction

  function automatic llr_write_t random_set_write(input llr_key_t key);
    llr_write_t write;
    write.key  = key;
    write.mask = 8'($urandom());
    for (int unsigned i = 0; i < 8; i++) begin
      write.set[i] = llr_t'($urandom_range(0, 30) - 15);
    end
    return write;
  endfunction

  // Set writes: the merge under the entry mask, the allow bit, the cycle
  // from which a set read sees them, and writes among register accesses
  // and set reads of other words
  task automatic test_llr_write();
    logic [31:0] rdata;
    bit error;
    llr_write_t write;
    longint unsigned taken;
    llr_key_t keys[3][$];
    bit stop;
    logic [11:0] index;

    repeat (ClearLimit + 10) @(negedge clk);
    $display("[%0d] llr_write: set writes on a quiet table", cycle);
    for (int unsigned n = 0; n < 40; n++) begin
      bit allowed;
      write = random_set_write(llr_key_t'($urandom()));
      allowed = $urandom_range(0, 3) != 0;
      set_write(write, allowed, taken);
      tb_check(cycle - taken <= 1, "set write taken at once on a quiet table");

      // Ask for the set so that its handshake comes four cycles after the write's
      repeat (3) @(negedge clk);
      if (allowed) model_set_write(write);
      llr_keys.push_back(write.key);
      drain("set read after a set write");
      index = {write.key, 3'($urandom())};
      reg_write(AddrLlrAddr, 32'(index), "LLR_ADDR");
      reg_access(1'b0, AddrLlrData, '0, rdata, error);
      tb_check(!error && rdata == 32'(llr_model[index]), $sformatf(
               "LLR_DATA %03h after a set write: read %h, want %h", index, rdata,
               llr_model[index]));
    end

    $display("[%0d] llr_write: set writes among register writes and set reads", cycle);
    for (int unsigned k = 0; k < 3; k++) begin
      for (int unsigned n = 0; n < 6; n++) keys[k].push_back(llr_key_t'(k * 160 + n * 7));
    end
    stop = 1'b0;
    fork
      begin
        for (int unsigned n = 0; n < 60; n++) begin
          write = random_set_write(keys[0][$urandom_range(0, 5)]);
          set_write(write, 1'b1, taken);
          repeat (8) @(negedge clk);
          model_set_write(write);
          repeat ($urandom_range(0, 3)) @(negedge clk);
        end
        stop = 1'b1;
      end
      begin
        while (!stop) begin
          reg_write(AddrLlrAddr, 32'({keys[1][$urandom_range(0, 5)], 3'($urandom())}),
                    "LLR_ADDR");
          reg_write(AddrLlrData, $urandom(), "LLR_DATA");
        end
      end
      begin
        while (!stop) begin
          if ($urandom_range(0, 1) == 1) llr_keys.push_back(keys[2][$urandom_range(0, 5)]);
          @(negedge clk);
        end
      end
    join
    drain("mixed traffic");

    $display("[%0d] llr_write: read back every written set", cycle);
    for (int unsigned k = 0; k < 3; k++) begin
      foreach (keys[k][n]) begin
        llr_keys.push_back(keys[k][n]);
        for (int unsigned i = 0; i < 8; i++) begin
          reg_write(AddrLlrAddr, 32'({keys[k][n], 3'(i)}), "LLR_ADDR");
          reg_access(1'b0, AddrLlrData, '0, rdata, error);
          tb_check(!error && rdata == 32'(llr_model[{keys[k][n], 3'(i)}]), $sformatf(
                   "LLR_DATA %03h: read %h, want %h", {keys[k][n], 3'(i)}, rdata,
                   llr_model[{keys[k][n], 3'(i)}]));
        end
      end
    end
    drain("read back");
  endtask

  // Reset in the middle of fetches, loads and set reads
  task automatic test_reset();
    geom_t  geom;
    entry_t entries[$];

    for (int unsigned round = 0; round < 3; round++) begin
      $display("[%0d] reset: round %0d", cycle, round);
      repeat (ClearLimit) @(negedge clk);
      random_code(1'b0, geom, entries);
      load_profile(0, geom, entries, 1'b1);
      random_code(round == 2, geom, entries);
      load_profile(1, geom, entries, 1'b1);
      reg_write(AddrLlrAddr, 32'h10, "LLR_ADDR");
      reg_write(AddrLlrData, 32'h0B, "LLR_DATA");
      list_ready_pct = 50;
      llr_req_pct = 30;
      for (int unsigned k = 0; k < 8; k++) begin
        list_queue.push_back(k % 2);
      end
      repeat ($urandom_range(20, 400)) @(negedge clk);
      llr_req_pct = 0;
      apply_reset();

      // A request in the first cycle after reset waits and finds nothing loaded
      list_req_gap = 0;
      list_queue.push_back(1);
      drain("fetch after reset");
      list_req_gap   = 4;
      list_ready_pct = 100;
    end
  endtask

  function automatic logic [31:0] status_word(input int unsigned p, input int unsigned count,
                                              input bit failed, input bit open);
    return {5'b0, 11'(count), 10'b0, failed, open, 4'(p)};
  endfunction

  task automatic expect_status(input logic [31:0] want, input string what);
    logic [31:0] rdata;
    reg_read(AddrProfStatus, rdata);
    tb_check(rdata == want, $sformatf("PROF_STATUS %s: 0x%08h, want 0x%08h", what, rdata, want));
  endtask

  // Write entries with no load open, the first one a valid first entry of row 0
  task automatic stray_entries(input int unsigned count, input logic [31:0] status,
                               input string what, inout int unsigned refused);
    for (int unsigned i = 0; i < count; i++) begin
      logic [31:0] word;
      logic [31:0] rdata;
      bit error;
      word = i == 0 ? 32'h0 : $urandom();
      reg_access(1'b1, AddrProfEntry, word, rdata, error);
      tb_check(error, $sformatf("entry 0x%08h %s refused", word, what));
      refused += int'(error);
    end
    expect_status(status, what);
  endtask

  // PROF_ENTRY with no load open is refused and logged, and leaves PROF_STATUS
  // as it was, whatever came before it
  task automatic test_stray_entry();
    geom_t geom;
    entry_t entries[$];
    entry_t bad;
    logic [31:0] rdata;
    logic [31:0] status;
    bit error;
    int unsigned refused = 0;

    $display("[%0d] stray_entry: entries before any load", cycle);
    stray_entries(6, status_word(0, 0, 1'b0, 1'b0), "before any load", refused);

    $display("[%0d] stray_entry: entries after a commit", cycle);
    random_code(1'b0, geom, entries);
    load_profile(7, geom, entries, 1'b1);
    status = status_word(7, entries.size(), 1'b0, 1'b0);
    expect_status(status, "after the commit");
    stray_entries(8, status, "after a commit", refused);
    prof_cmd(CmdCommit, 7, 1'b1, "COMMIT with no load open");
    prof_cmd(CmdAbort, 7, 1'b1, "ABORT with no load open");
    expect_status(status, "after the refused COMMIT and ABORT");
    list_queue.push_back(7);
    map_queue[0].push_back(7);
    drain("fetches of the committed profile");

    $display("[%0d] stray_entry: entries after an aborted failed load", cycle);
    random_code(1'b0, geom, entries);
    load_profile(9, geom, entries, 1'b0);
    bad = '{row: int'(geom.mb), col: 0, shift: 0};
    reg_access(1'b1, AddrProfEntry, {8'b0, 8'(bad.shift), 8'(bad.col), 4'b0, 4'(bad.row)}, rdata,
               error);
    tb_check(error, "entry past the last block row refused");
    expect_status(status_word(9, entries.size(), 1'b1, 1'b1), "with the failed load open");
    prof_cmd(CmdAbort, 9, 1'b0, "ABORT of the failed load");
    status = status_word(9, entries.size(), 1'b0, 1'b0);
    expect_status(status, "after the ABORT");
    stray_entries(8, status, "after an abort", refused);

    $display("[%0d] stray_entry: entries after a refused OPEN", cycle);
    acq_queue[ReadClient].push_back(7);
    drain("read use of profile 7");
    reg_write(AddrProfGeom, geom_word(geom), "PROF_GEOM");
    prof_cmd(CmdOpen, 7, 1'b1, "OPEN of a profile in use");
    stray_entries(4, status, "after a refused OPEN", refused);
    release_all(ReadClient);
    drain("read use released");

    // The next load counts its own entries and takes row 0 first
    $display("[%0d] stray_entry: a load after the refused entries", cycle);
    random_code(1'b0, geom, entries);
    load_profile(7, geom, entries, 1'b1);
    expect_status(status_word(7, entries.size(), 1'b0, 1'b0), "after the next load");
    list_queue.push_back(7);
    drain("fetch of the next load");

    // Reset with a failed load open, then write an entry in the first cycle after it
    $display("[%0d] stray_entry: an entry in the first cycle after reset", cycle);
    random_code(1'b0, geom, entries);
    load_profile(10, geom, entries, 1'b0);
    reg_access(1'b1, AddrProfEntry, {8'b0, 8'd0, 8'(geom.nb), 4'b0, 4'd0}, rdata, error);
    tb_check(error, "entry in column nb refused");
    expect_status(status_word(10, entries.size(), 1'b1, 1'b1), "with the failed load open");
    apply_reset();
    reg_access(1'b1, AddrProfEntry, 32'h0, rdata, error, 1'b1);
    tb_check(error, "entry in the first cycle after reset refused");
    refused += int'(error);
    expect_status(status_word(0, 0, 1'b0, 1'b0), "after the entry that followed reset");

    tb_check(refused == 27, $sformatf("%0d entries with no load open refused, want 27", refused));
  endtask

  initial begin
    int unsigned seed;
    if (!$value$plusargs("test=%s", test_name)) begin
      test_name = "list";
    end
    if ($value$plusargs("seed=%d", seed)) begin
      void'($urandom(seed));
    end
    show_passes = $test$plusargs("trace");
    for (int unsigned c = 0; c < NumClients; c++) begin
      acq_start[c] = 0;
      acq_pct[c] = 0;
      rel_pct[c] = 0;
    end
    for (int unsigned p = 0; p < NUM_MAP_PORTS; p++) begin
      map_port_fetches[p] = 0;
    end
    for (int unsigned i = 0; i < LlrEntries; i++) begin
      llr_model[i] = '0;
    end
    llr_index = 0;
    u_reset.power_on();
    $display("[%0d] %s: start with %0d map ports", cycle, test_name, NUM_MAP_PORTS);

    // Present traffic from the first cycle after reset
    repeat (4) @(negedge clk);
    u_reset.release_now();

    case (test_name)
      "list": test_list();
      "map": test_map();
      "map_ports": test_map_ports();
      "share": test_share();
      "llr": test_llr();
      "llr_write": test_llr_write();
      "llr_race": test_llr_race();
      "reset": test_reset();
      "stray_entry": test_stray_entry();
      "enc_rules": test_enc_rules();
      "enc_shapes": test_enc_shapes();
      "enc_life": test_enc_life();
      "enc_acquire": test_enc_acquire();
      "enc_race": test_enc_race();
      default: tb_fail($sformatf("unknown test %s", test_name));
    endcase
    drain("end of test");
    repeat (4) @(negedge clk);
    tb_check(inval_expected.size() == 0, "every OPEN pulsed the invalidate");
    tb_check(err_expected.size() == 0, "every expected error log entry was reported");
    tb_check(win_expect.size() == 0, "every window access was answered");
    $display("[%0d] %s: %0d fetches, %0d beats, %0d set reads, %0d program answers", cycle,
             test_name, fetches_done, beats_done, sets_done, prog_answers.size());
    tb_finish(test_name);
  end

  // Same-entry races of a set write and an LLR_DATA write

  longint unsigned race_reg_at;
  longint unsigned race_set_at;

  // Note the cycle in which an LLR_DATA write reaches the table, and the
  // cycle in which a set write is taken
  always @(posedge clk) begin
    if (u_dut.u_llr.req_valid_i && u_dut.u_llr.req_data_i && u_dut.u_llr.req_write_i) begin
      race_reg_at = cycle;
    end
    if (llr_wr_valid && llr_wr_ready) race_set_at = cycle;
  end

  // Write one entry through LLR_DATA and the same entry's set with a set write
  // taken offset cycles after the register write reaches the table, then read
  // the whole set back through LLR_DATA
  task automatic llr_race_once(input string name, input logic [11:0] index, input int offset,
                               input logic [LlrDataW-1:0] reg_value, input llr_write_t write,
                               input bit allowed);
    logic [31:0] rdata;
    bit error;
    longint unsigned taken;
    logic [LlrDataW-1:0] want[8];
    int unsigned select = int'(index[2:0]);

    foreach (want[i]) want[i] = llr_model[{write.key, 3'(i)}];
    reg_write(AddrLlrAddr, 32'(index), "LLR_ADDR");
    @(negedge clk);
    fork
      begin
        repeat (offset > 0 ? offset : 0) @(negedge clk);
        set_write(write, allowed, taken);
      end
      begin
        repeat (offset < 0 ? -offset : 0) @(negedge clk);
        reg_access(1'b1, AddrLlrData, 32'(reg_value), rdata, error, 1'b1);
        tb_check(!error, $sformatf("%s: LLR_DATA write accepted", name));
      end
    join
    tb_check(64'(longint'(race_set_at) - longint'(race_reg_at)) == 64'(longint'(offset)),
             $sformatf("%s: set write taken %0d cycles after the register write, expected %0d",
                       name, longint'(race_set_at) - longint'(race_reg_at), offset));

    // The later of the two stands; in the same cycle the register write goes first
    want[select] = reg_value;
    for (int unsigned i = 0; i < 8; i++) begin
      if (allowed && write.mask[i] && (i != select || offset >= 0)) want[i] = write.set[i];
    end
    repeat (12) @(negedge clk);
    for (int unsigned i = 0; i < 8; i++) begin
      logic [11:0] entry = {write.key, 3'(i)};
      reg_write(AddrLlrAddr, 32'(entry), "LLR_ADDR");
      reg_access(1'b0, AddrLlrData, '0, rdata, error);
      tb_check(!error && rdata == 32'(want[i]), $sformatf(
               "%s: LLR_DATA %03h reads %0h, expected %0h", name, entry, rdata, want[i]));
      llr_model[entry] = want[i];
    end
  endtask

  // An LLR_DATA write and a set write of the same entry reaching the table
  // two cycles apart to three cycles apart, with the entry's mask bit or the
  // profile's allow bit clear in the same cycle
  task automatic test_llr_race();
    llr_write_t write;
    logic [11:0] index;

    repeat (ClearLimit + 10) @(negedge clk);
    for (int offset = -2; offset <= 3; offset++) begin
      for (int unsigned round = 0; round < 3; round++) begin
        string name = $sformatf("llr_race offset %0d round %0d", offset, round);
        write = random_set_write(llr_key_t'($urandom()));
        index = {write.key, 3'($urandom())};
        write.mask[index[2:0]] = 1'b1;
        write.set[index[2:0]] = llr_t'(round == 0 ? 7 : -7 - int'(round));
        $display("[%0d] %s", cycle, name);
        llr_race_once(name, index, offset, LlrDataW'(round == 0 ? 3 : 12 + round), write, 1'b1);
      end
    end

    $display("[%0d] llr_race: entry masked off, then profile not allowed", cycle);
    write = random_set_write(llr_key_t'($urandom()));
    index = {write.key, 3'($urandom())};
    write.mask[index[2:0]] = 1'b0;
    llr_race_once("llr_race masked entry", index, 0, LlrDataW'(9), write, 1'b1);
    write = random_set_write(llr_key_t'($urandom()));
    index = {write.key, 3'($urandom())};
    write.mask[index[2:0]] = 1'b1;
    llr_race_once("llr_race not allowed", index, 1, LlrDataW'(10), write, 1'b0);
  endtask

endmodule
