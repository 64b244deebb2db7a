// Code profiles and LLR table

`include "ks_assert.svh"

module ks_profile
  import ks_pkg::*;
#(
    parameter int unsigned MAX_Z = 256,
    parameter int unsigned NUM_MAP_PORTS = 3
) (
    input logic clk_i,
    input logic rst_ni,

    // Profile window and LLR registers
    input  logic     reg_req_valid_i,
    input  reg_req_t reg_req_i,
    output logic     reg_rsp_valid_o,
    output reg_rsp_t reg_rsp_o,

    input  logic         acq_valid_i,
    output logic         acq_ready_o,
    input  profile_t     acq_profile_i,
    output logic         acq_rsp_valid_o,
    output acquire_rsp_t acq_rsp_o,

    input  logic     rel_valid_i,
    output logic     rel_ready_o,
    input  profile_t rel_profile_i,

    // Program acquire and release (second client)
    input  logic             enc_acq_valid_i,
    output logic             enc_acq_ready_o,
    input  profile_t         enc_acq_profile_i,
    output logic             enc_acq_rsp_valid_o,
    output enc_acquire_rsp_t enc_acq_rsp_o,
    input  logic             enc_rel_valid_i,
    output logic             enc_rel_ready_o,
    input  profile_t         enc_rel_profile_i,

    input  logic         [NUM_MAP_PORTS-1:0] map_req_valid_i,
    output logic         [NUM_MAP_PORTS-1:0] map_req_ready_o,
    input  profile_t     [NUM_MAP_PORTS-1:0] map_req_profile_i,
    output logic         [NUM_MAP_PORTS-1:0] map_valid_o,
    input  logic         [NUM_MAP_PORTS-1:0] map_ready_i,
    output colmap_beat_t [NUM_MAP_PORTS-1:0] map_o,

    // Circulant list and LLR sets for the soft decoder
    input  logic       list_req_valid_i,
    output logic       list_req_ready_o,
    input  profile_t   list_req_profile_i,
    output logic       list_valid_o,
    input  logic       list_ready_i,
    output circ_beat_t list_o,

    input  logic     llr_req_valid_i,
    output logic     llr_req_ready_o,
    input  llr_key_t llr_req_i,
    output logic     llr_rsp_valid_o,
    output llr_set_t llr_rsp_o,

    // Adapted LLR sets, written only for profiles allowed in the cycle taken
    input  logic                         llr_wr_valid_i,
    output logic                         llr_wr_ready_o,
    input  llr_write_t                   llr_wr_i,
    input  logic       [NumProfiles-1:0] llr_wr_allow_i,

    // Pulse on an accepted OPEN, so decoders drop their copies of the profile
    output logic     inval_valid_o,
    output profile_t inval_profile_o,

    output logic err_valid_o,
    output err_t err_o
);

  // Table sizes
  localparam int unsigned EntryCountW = $clog2(MaxEntries + 1);
  localparam int unsigned MapAddrW = $clog2(NumProfiles * MaxCols);
  localparam int unsigned ListAddrW = $clog2(NumProfiles * MaxEntries);
  localparam int unsigned ListW = BlockRowW + BlockColW + ShiftW + 1;
  localparam int unsigned ZStep = 16;
  localparam int unsigned MinZ = 32;

  typedef enum logic [1:0] {
    CmdNone   = 2'd0,
    CmdOpen   = 2'd1,
    CmdCommit = 2'd2,
    CmdAbort  = 2'd3
  } prof_cmd_e;

  typedef enum logic [2:0] {
    WinIdle,
    WinCmd,
    WinEntry,
    WinEntryMerge,
    WinEntryWrite,
    WinLlr
  } win_state_e;

  // Profile table
  logic [NumProfiles-1:0] valid_d, valid_q;
  logic [NumProfiles-1:0] encodable_d, encodable_q;
  parity_info_t [NumProfiles-1:0] parity_d, parity_q;
  gen_t [NumProfiles-1:0] gen_d, gen_q;
  geom_t [NumProfiles-1:0] geom_d, geom_q;
  logic [NumProfiles-1:0] in_use;
  logic [NumProfiles-1:0][EntryCountW-1:0] count_d, count_q;

  // Load state
  geom_t prof_geom_d, prof_geom_q;
  logic open_d, open_q;
  logic inval_valid_q;
  profile_t inval_profile_q;
  logic failed_d, failed_q;
  profile_t open_profile_d, open_profile_q;
  logic [EntryCountW-1:0] entries_d, entries_q;
  logic have_entry_d, have_entry_q;
  block_row_t last_row_d, last_row_q;
  logic [MaxCols-1:0] seen_d, seen_q;
  block_col_t tail_col_d, tail_col_q;
  shift_t tail_shift_d, tail_shift_q;
  logic fix_tail_d, fix_tail_q;
  geom_t open_geom;

  // Parity structure of the load
  logic parity_open;
  logic parity_entry;
  logic load_encodable;
  parity_info_t load_parity;

  // Column map clear after an open
  logic sweep_d, sweep_q;
  profile_t sweep_profile_d, sweep_profile_q;
  block_col_t sweep_col_d, sweep_col_q;
  block_col_t sweep_last_d, sweep_last_q;

  // Register window
  win_state_e win_d, win_q;
  reg_req_t req_d, req_q;
  logic rsp_valid_d, rsp_valid_q;
  reg_rsp_t rsp_d, rsp_q;
  logic err_valid_d, err_valid_q;
  err_t err_d, err_q;
  colmap_t merge_d, merge_q;
  logic [MapAddrW-1:0] map_addr_d, map_addr_q;

  // RAM ports
  logic map_req;
  logic map_we;
  logic [MapAddrW-1:0] map_addr;
  colmap_t map_wdata;
  colmap_t map_rdata;
  logic fetch_req;
  logic [MapAddrW-1:0] fetch_addr;
  logic fetch_gnt;
  logic list_we;
  logic [ListAddrW-1:0] list_addr;
  logic [ListW-1:0] list_wdata;
  logic list_fetch_req;
  logic [ListAddrW-1:0] list_fetch_addr;
  logic [ListW-1:0] list_rdata;

  // LLR table
  logic llr_req_valid;
  logic llr_rsp_valid;
  logic [31:0] llr_rsp_rdata;

  // Fields of the held access
  prof_cmd_e cmd;
  profile_t cmd_profile;
  block_row_t entry_row;
  block_col_t entry_col;
  shift_t entry_shift;
  logic [ErrInfoW-1:0] req_info;
  logic geom_ok;
  logic is_cmd_write;

  assign cmd = prof_cmd_e'(req_q.wdata[9:8]);
  assign cmd_profile = req_q.wdata[ProfileW-1:0];
  assign entry_row = req_q.wdata[BlockRowW-1:0];
  assign entry_col = req_q.wdata[8+:BlockColW];
  assign entry_shift = req_q.wdata[16+:ShiftW];
  assign req_info = req_q.wdata[ErrInfoW-1:0];
  assign open_geom = geom_q[open_profile_q];

  // Check the geometry of an open
  assign geom_ok = prof_geom_q.mb != '0 && 32'(prof_geom_q.mb) <= MaxRows &&
      prof_geom_q.nb > BlockColW'(prof_geom_q.mb) && 32'(prof_geom_q.nb) <= MaxCols &&
      32'(prof_geom_q.z) % ZStep == 0 && 32'(prof_geom_q.z) >= MinZ &&
      32'(prof_geom_q.z) <= MAX_Z;

  // Hold off acquires in the cycle that serves a profile command
  assign is_cmd_write = reg_req_valid_i && reg_req_i.write && reg_req_i.addr == AddrProfCmd;

  // Serve both acquire clients and count the uses
  ks_profile_use u_use (
      .clk_i              (clk_i),
      .rst_ni             (rst_ni),
      .cmd_write_i        (is_cmd_write),
      .acq_valid_i        (acq_valid_i),
      .acq_ready_o        (acq_ready_o),
      .acq_profile_i      (acq_profile_i),
      .acq_rsp_valid_o    (acq_rsp_valid_o),
      .acq_rsp_o          (acq_rsp_o),
      .rel_valid_i        (rel_valid_i),
      .rel_ready_o        (rel_ready_o),
      .rel_profile_i      (rel_profile_i),
      .enc_acq_valid_i    (enc_acq_valid_i),
      .enc_acq_ready_o    (enc_acq_ready_o),
      .enc_acq_profile_i  (enc_acq_profile_i),
      .enc_acq_rsp_valid_o(enc_acq_rsp_valid_o),
      .enc_acq_rsp_o      (enc_acq_rsp_o),
      .enc_rel_valid_i    (enc_rel_valid_i),
      .enc_rel_ready_o    (enc_rel_ready_o),
      .enc_rel_profile_i  (enc_rel_profile_i),
      .valid_i            (valid_q),
      .encodable_i        (encodable_q),
      .gen_i              (gen_q),
      .geom_i             (geom_q),
      .parity_i           (parity_q),
      .in_use_o           (in_use)
  );

  // Serve the register window
  always_comb begin
    win_d = win_q;
    req_d = req_q;
    rsp_valid_d = 1'b0;
    rsp_d = '0;
    err_valid_d = 1'b0;
    err_d = '{code: ErrNone, info: '0};
    merge_d = merge_q;
    map_addr_d = map_addr_q;
    llr_req_valid = 1'b0;

    valid_d = valid_q;
    encodable_d = encodable_q;
    parity_d = parity_q;
    parity_open = 1'b0;
    parity_entry = 1'b0;
    count_d = count_q;
    gen_d = gen_q;
    geom_d = geom_q;
    prof_geom_d = prof_geom_q;
    open_d = open_q;
    failed_d = failed_q;
    open_profile_d = open_profile_q;
    entries_d = entries_q;
    have_entry_d = have_entry_q;
    last_row_d = last_row_q;
    seen_d = seen_q;
    tail_col_d = tail_col_q;
    tail_shift_d = tail_shift_q;
    fix_tail_d = fix_tail_q;
    sweep_d = sweep_q;
    sweep_profile_d = sweep_profile_q;
    sweep_col_d = sweep_col_q;
    sweep_last_d = sweep_last_q;

    map_req = 1'b0;
    map_we = 1'b0;
    map_addr = map_addr_q;
    map_wdata = merge_q;
    list_we = 1'b0;
    list_addr = ListAddrW'(open_profile_q) * ListAddrW'(MaxEntries) + ListAddrW'(entries_q);
    list_wdata = {entry_row, entry_col, entry_shift, 1'b1};

    // Clear the column words of a newly opened profile, because the entries
    // are appended at the degree read back from the RAM
    if (sweep_q) begin
      map_req = 1'b1;
      map_we = 1'b1;
      map_addr = MapAddrW'(sweep_profile_q) * MapAddrW'(MaxCols) + MapAddrW'(sweep_col_q);
      map_wdata = '0;
      sweep_col_d = sweep_col_q + 1'b1;
      sweep_d = sweep_col_q != sweep_last_q;
    end

    unique case (win_q)
      WinIdle: begin
        if (reg_req_valid_i) begin
          req_d = reg_req_i;
          rsp_valid_d = 1'b1;
          unique case (reg_req_i.addr)
            AddrProfCmd: begin
              if (reg_req_i.write) begin
                rsp_valid_d = 1'b0;
                win_d = WinCmd;
              end
            end
            AddrProfGeom: begin
              if (reg_req_i.write) begin
                prof_geom_d = '{
                    mb: reg_req_i.wdata[BlockRowW-1:0],
                    nb: reg_req_i.wdata[8+:BlockColW],
                    z: reg_req_i.wdata[16+:ZW]
                };
              end else begin
                rsp_d.rdata = {7'b0, prof_geom_q.z, prof_geom_q.nb, 4'b0, prof_geom_q.mb};
              end
            end
            AddrProfEntry: begin
              if (reg_req_i.write) begin
                rsp_valid_d = 1'b0;
                win_d = WinEntry;
              end
            end
            AddrProfStatus: begin
              rsp_d.error = reg_req_i.write;
              rsp_d.rdata[ProfileW-1:0] = open_profile_q;
              rsp_d.rdata[4] = open_q;
              rsp_d.rdata[5] = failed_q;
              rsp_d.rdata[16+:EntryCountW] = entries_q;
            end
            AddrProfValid: begin
              rsp_d.error = reg_req_i.write;
              rsp_d.rdata = {in_use, valid_q};
            end
            AddrProfEncodable: begin
              rsp_d.error = reg_req_i.write;
              rsp_d.rdata[NumProfiles-1:0] = encodable_q;
            end
            AddrLlrAddr, AddrLlrData: begin
              rsp_valid_d = 1'b0;
              llr_req_valid = 1'b1;
              win_d = WinLlr;
            end
            default: rsp_d.error = 1'b1;
          endcase
        end
      end

      WinCmd: begin
        win_d = WinIdle;
        rsp_valid_d = 1'b1;
        err_valid_d = 1'b1;
        err_d = '{code: ErrProfileState, info: req_info};
        rsp_d.error = 1'b1;
        unique case (cmd)
          CmdOpen: begin
            if (in_use[cmd_profile]) begin
              err_d = '{code: ErrProfileBusy, info: ErrInfoW'(cmd_profile)};
            end else if (open_q) begin
              err_d.code = ErrProfileState;
            end else if (!geom_ok) begin
              err_d = '{
                  code: ErrProfileGeometry,
                  info: {prof_geom_q.z[7:0], prof_geom_q.nb, 4'b0, prof_geom_q.mb}
              };
            end else begin
              // Open the load and start clearing the column map
              err_valid_d = 1'b0;
              rsp_d.error = 1'b0;
              valid_d[cmd_profile] = 1'b0;
              encodable_d[cmd_profile] = 1'b0;
              parity_d[cmd_profile] = '0;
              parity_open = 1'b1;
              count_d[cmd_profile] = '0;
              gen_d[cmd_profile] = gen_q[cmd_profile] + 1'b1;
              geom_d[cmd_profile] = prof_geom_q;
              open_d = 1'b1;
              failed_d = 1'b0;
              open_profile_d = cmd_profile;
              entries_d = '0;
              have_entry_d = 1'b0;
              last_row_d = '0;
              sweep_d = 1'b1;
              sweep_profile_d = cmd_profile;
              sweep_col_d = '0;
              sweep_last_d = prof_geom_q.nb - 1'b1;
            end
          end
          CmdCommit: begin
            if (!open_q || failed_q) begin
              err_d.code = ErrProfileState;
            end else if (!have_entry_q || last_row_q != open_geom.mb - 1'b1) begin
              err_d = '{code: ErrProfileEmptyRow, info: ErrInfoW'(last_row_q)};
            end else begin
              err_valid_d = 1'b0;
              rsp_d.error = 1'b0;
              valid_d[open_profile_q] = 1'b1;
              encodable_d[open_profile_q] = load_encodable;
              parity_d[open_profile_q] = load_encodable ? load_parity : '0;
              count_d[open_profile_q] = entries_q;
              open_d = 1'b0;
            end
          end
          CmdAbort: begin
            if (open_q) begin
              err_valid_d = 1'b0;
              rsp_d.error = 1'b0;
              open_d = 1'b0;
              failed_d = 1'b0;
            end
          end
          default: ;
        endcase
      end

      WinEntry: begin
        rsp_valid_d = 1'b1;
        err_valid_d = 1'b1;
        err_d = '{code: ErrProfileState, info: req_info};
        rsp_d.error = 1'b1;
        win_d = WinIdle;
        if (!open_q) begin
          err_d.code = ErrProfileState;
        end else if (entry_row >= open_geom.mb || entry_col >= open_geom.nb ||
                     ZW'(entry_shift) >= open_geom.z) begin
          err_d.code = ErrProfileEntry;
        end else if (have_entry_q && entry_row < last_row_q) begin
          err_d.code = ErrProfileOrder;
        end else if (have_entry_q ? entry_row > last_row_q + 1'b1 : entry_row != '0) begin
          err_d.code = ErrProfileEmptyRow;
        end else if (have_entry_q && entry_row == last_row_q && seen_q[entry_col]) begin
          err_d.code = ErrProfileDuplicate;
        end else begin
          // Wait for the clear, then read the column word and store the entry
          rsp_valid_d = 1'b0;
          err_valid_d = 1'b0;
          rsp_d.error = 1'b0;
          win_d = WinEntry;
          if (!sweep_q) begin
            win_d = WinEntryMerge;
            map_req = 1'b1;
            map_addr = MapAddrW'(open_profile_q) * MapAddrW'(MaxCols) + MapAddrW'(entry_col);
            map_addr_d = map_addr;
            list_we = 1'b1;
            fix_tail_d = have_entry_q && entry_row == last_row_q;
            entries_d = entries_q + 1'b1;
            have_entry_d = 1'b1;
            last_row_d = entry_row;
            if (have_entry_q && entry_row == last_row_q) begin
              seen_d[entry_col] = 1'b1;
            end else begin
              seen_d = '0;
              seen_d[entry_col] = 1'b1;
            end
          end
        end
        if (err_valid_d && open_q) begin
          failed_d = 1'b1;
        end
      end

      WinEntryMerge: begin
        // Pass the stored entry to the parity check
        parity_entry = 1'b1;

        // Clear the row end of the previous entry when this one continues its row
        if (fix_tail_q) begin
          list_we = 1'b1;
          list_addr = ListAddrW'(open_profile_q) * ListAddrW'(MaxEntries) +
              ListAddrW'(entries_q) - ListAddrW'(2);
          list_wdata = {entry_row, tail_col_q, tail_shift_q, 1'b0};
        end
        tail_col_d = entry_col;
        tail_shift_d = entry_shift;

        // Append the circulant at the column's degree
        merge_d = map_rdata;
        merge_d.row[map_rdata.degree] = entry_row;
        merge_d.shift[map_rdata.degree] = entry_shift;
        merge_d.degree = map_rdata.degree + 1'b1;
        win_d = WinEntryWrite;
      end

      WinEntryWrite: begin
        map_req = 1'b1;
        map_we = 1'b1;
        rsp_valid_d = 1'b1;
        win_d = WinIdle;
      end

      WinLlr: begin
        if (llr_rsp_valid) begin
          rsp_valid_d = 1'b1;
          rsp_d.rdata = llr_rsp_rdata;
          win_d = WinIdle;
        end
      end

      default: win_d = WinIdle;
    endcase
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= '0;
      encodable_q <= '0;
      parity_q <= '0;
      count_q <= '0;
      gen_q <= '0;
      geom_q <= '0;
      prof_geom_q <= '0;
      open_q <= 1'b0;
      failed_q <= 1'b0;
      open_profile_q <= '0;
      entries_q <= '0;
      have_entry_q <= 1'b0;
      last_row_q <= '0;
      sweep_q <= 1'b0;
      win_q <= WinIdle;
      rsp_valid_q <= 1'b0;
      rsp_q <= '0;
      err_valid_q <= 1'b0;
      err_q <= '{code: ErrNone, info: '0};
      inval_valid_q <= 1'b0;
      inval_profile_q <= '0;
    end else begin
      valid_q <= valid_d;
      encodable_q <= encodable_d;
      parity_q <= parity_d;
      count_q <= count_d;
      gen_q <= gen_d;
      geom_q <= geom_d;
      prof_geom_q <= prof_geom_d;
      open_q <= open_d;
      failed_q <= failed_d;
      open_profile_q <= open_profile_d;
      entries_q <= entries_d;
      have_entry_q <= have_entry_d;
      last_row_q <= last_row_d;
      sweep_q <= sweep_d;
      win_q <= win_d;
      rsp_valid_q <= rsp_valid_d;
      rsp_q <= rsp_d;
      err_valid_q <= err_valid_d;
      err_q <= err_d;
      inval_valid_q <= open_d && !open_q;
      inval_profile_q <= open_profile_d;
    end
  end

  assign inval_valid_o   = inval_valid_q;
  assign inval_profile_o = inval_profile_q;

  always_ff @(posedge clk_i) begin
    req_q <= req_d;
    seen_q <= seen_d;
    tail_col_q <= tail_col_d;
    tail_shift_q <= tail_shift_d;
    fix_tail_q <= fix_tail_d;
    sweep_profile_q <= sweep_profile_d;
    sweep_col_q <= sweep_col_d;
    sweep_last_q <= sweep_last_d;
    merge_q <= merge_d;
    map_addr_q <= map_addr_d;
  end

  assign reg_rsp_valid_o = rsp_valid_q;
  assign reg_rsp_o = rsp_q;
  assign err_valid_o = err_valid_q;
  assign err_o = err_q;

  // Check the parity structure as the entries are stored
  ks_profile_parity u_parity (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .open_i     (parity_open),
      .mb_i       (prof_geom_q.mb),
      .nb_i       (prof_geom_q.nb),
      .entry_i    (parity_entry),
      .row_i      (entry_row),
      .col_i      (entry_col),
      .shift_i    (entry_shift),
      .encodable_o(load_encodable),
      .parity_o   (load_parity)
  );

  // Share the column map port with the load first. A fetch can wait for the
  // clear after an open, at most 152 cycles.
  assign fetch_gnt = !map_req;

  ks_profile_fetch #(
      .NUM_MAP_PORTS(NUM_MAP_PORTS)
  ) u_fetch (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .map_req_valid_i  (map_req_valid_i),
      .map_req_ready_o  (map_req_ready_o),
      .map_req_profile_i(map_req_profile_i),
      .map_valid_o      (map_valid_o),
      .map_ready_i      (map_ready_i),
      .map_o            (map_o),
      .valid_i          (valid_q),
      .gen_i            (gen_q),
      .geom_i           (geom_q),
      .ram_req_o        (fetch_req),
      .ram_addr_o       (fetch_addr),
      .ram_gnt_i        (fetch_gnt),
      .ram_rdata_i      (map_rdata)
  );

  ks_ram_sp #(
      .WIDTH($bits(colmap_t)),
      .DEPTH(NumProfiles * MaxCols)
  ) u_colmap (
      .clk_i  (clk_i),
      .rst_ni(rst_ni),
      .req_i  (map_req || fetch_req),
      .we_i   (map_we),
      .addr_i (map_req ? map_addr : fetch_addr),
      .wdata_i(map_wdata),
      .rdata_o(map_rdata)
  );

  // Share the list port with the load first. A PROF_ENTRY write takes the
  // port for at most two cycles, so a fetch only slows down during a load.
  ks_profile_list u_list_fetch (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .list_req_valid_i  (list_req_valid_i),
      .list_req_ready_o  (list_req_ready_o),
      .list_req_profile_i(list_req_profile_i),
      .list_valid_o      (list_valid_o),
      .list_ready_i      (list_ready_i),
      .list_o            (list_o),
      .valid_i           (valid_q),
      .gen_i             (gen_q),
      .geom_i            (geom_q),
      .count_i           (count_q),
      .ram_req_o         (list_fetch_req),
      .ram_addr_o        (list_fetch_addr),
      .ram_gnt_i         (!list_we),
      .ram_rdata_i       (list_rdata)
  );

  ks_ram_sp #(
      .WIDTH(ListW),
      .DEPTH(NumProfiles * MaxEntries)
  ) u_list (
      .clk_i  (clk_i),
      .rst_ni(rst_ni),
      .req_i  (list_we || list_fetch_req),
      .we_i   (list_we),
      .addr_i (list_we ? list_addr : list_fetch_addr),
      .wdata_i(list_wdata),
      .rdata_o(list_rdata)
  );

  ks_profile_llr u_llr (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .req_valid_i    (llr_req_valid),
      .req_write_i    (reg_req_i.write),
      .req_data_i     (reg_req_i.addr == AddrLlrData),
      .req_wdata_i    (reg_req_i.wdata[11:0]),
      .rsp_valid_o    (llr_rsp_valid),
      .rsp_rdata_o    (llr_rsp_rdata),
      .set_req_valid_i(llr_req_valid_i),
      .set_req_ready_o(llr_req_ready_o),
      .set_req_i      (llr_req_i),
      .set_rsp_valid_o(llr_rsp_valid_o),
      .set_rsp_o      (llr_rsp_o),
      .wr_valid_i     (llr_wr_valid_i),
      .wr_ready_o     (llr_wr_ready_o),
      .wr_i           (llr_wr_i),
      .wr_allow_i     (llr_wr_allow_i)
  );

  // Check the window protocol
  `KS_ASSERT(one_access_a, reg_req_valid_i |-> win_q == WinIdle)
  `KS_ASSERT(rsp_pulse_a, reg_rsp_valid_o |=> !reg_rsp_valid_o)
  `KS_ASSERT(err_with_rsp_a, err_valid_o |-> reg_rsp_valid_o && reg_rsp_o.error)

  // Check the arbiter and the use counts
  `KS_ASSERT(cmd_alone_a, win_q == WinCmd |-> !(acq_valid_i && acq_ready_o))
  `KS_ASSERT(enc_cmd_alone_a, win_q == WinCmd |-> !(enc_acq_valid_i && enc_acq_ready_o))

  // Check the encodable bits
  for (genvar p = 0; p < NumProfiles; p++) begin : g_encodable_check
    `KS_ASSERT(encodable_only_valid_a, encodable_q[p] |-> valid_q[p])
    `KS_ASSERT(parity_only_encodable_a, !encodable_q[p] |-> parity_q[p] == '0)
  end
  `KS_ASSERT(open_clears_encodable_a,
             inval_valid_o |-> !valid_q[inval_profile_o] && !encodable_q[inval_profile_o])
  `KS_ASSERT(open_not_encodable_a, open_q |-> !encodable_q[open_profile_q])

  // Check the load
  `KS_ASSERT(open_not_valid_a, open_q |-> !valid_q[open_profile_q])
  `KS_ASSERT(failed_only_open_a, failed_q |-> open_q)
  `KS_ASSERT(entries_bound_a, 32'(entries_q) <= MaxEntries)
  `KS_ASSERT(entry_after_clear_a, list_we |-> !sweep_q)
  `KS_ASSERT(tail_same_row_a, win_q == WinEntryMerge && fix_tail_q |-> entries_q >= EntryCountW'(2))
  for (genvar p = 0; p < NumProfiles; p++) begin : g_count_check
    `KS_ASSERT(count_only_valid_a, count_q[p] != '0 |-> valid_q[p])
  end
  `KS_ASSERT(degree_bound_a, win_q == WinEntryMerge |-> 32'(map_rdata.degree) < MaxRows)
  `KS_ASSERT_KNOWN(rsp_valid_known_a, reg_rsp_valid_o)

endmodule
