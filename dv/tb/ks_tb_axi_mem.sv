// AXI4 slave memory

module ks_tb_axi_mem
  import ks_pkg::*;
(
    input  logic                 clk_i,
    input  logic                 rst_ni,
    input  logic [   AxiIdW-1:0] awid_i,
    input  logic [    AddrW-1:0] awaddr_i,
    input  logic [          7:0] awlen_i,
    input  logic [          2:0] awsize_i,
    input  logic [          1:0] awburst_i,
    input  logic [          3:0] awcache_i,
    input  logic [          2:0] awprot_i,
    input  logic                 awvalid_i,
    output logic                 awready_o,
    input  logic [    BeatW-1:0] wdata_i,
    input  logic [BeatBytes-1:0] wstrb_i,
    input  logic                 wlast_i,
    input  logic                 wvalid_i,
    output logic                 wready_o,
    output logic [   AxiIdW-1:0] bid_o,
    output logic [          1:0] bresp_o,
    output logic                 bvalid_o,
    input  logic                 bready_i,
    input  logic [   AxiIdW-1:0] arid_i,
    input  logic [    AddrW-1:0] araddr_i,
    input  logic [          7:0] arlen_i,
    input  logic [          2:0] arsize_i,
    input  logic [          1:0] arburst_i,
    input  logic [          3:0] arcache_i,
    input  logic [          2:0] arprot_i,
    input  logic                 arvalid_i,
    output logic                 arready_o,
    output logic [   AxiIdW-1:0] rid_o,
    output logic [    BeatW-1:0] rdata_o,
    output logic [          1:0] rresp_o,
    output logic                 rlast_o,
    output logic                 rvalid_o,
    input  logic                 rready_i
);

  localparam logic [1:0] RespOkay = 2'b00;
  localparam logic [1:0] RespExOkay = 2'b01;
  localparam logic [1:0] RespSlvErr = 2'b10;
  localparam int unsigned MaxBurstBeats = 16;
  localparam int unsigned MaxOutstanding = 16;

  typedef struct {
    longint unsigned addr;
    int unsigned len;
    logic [1:0] resp;
    int unsigned beat;
  } burst_t;

  typedef struct {
    logic [BeatW-1:0] data;
    logic [BeatBytes-1:0] strb;
    logic last;
  } wbeat_t;

  typedef struct {
    longint unsigned addr;
    int unsigned len;
    logic [1:0] resp;
    longint unsigned due;
  } bresp_t;

  typedef struct {
    longint unsigned lo;
    longint unsigned hi;
    logic [1:0] resp;
  } err_range_t;

  typedef struct {
    longint unsigned addr;
    int unsigned len;
    int unsigned beat;
    longint unsigned due;
  } rburst_t;

  // Settings
  int unsigned aw_ready_percent = 80;
  int unsigned w_ready_percent = 80;
  int unsigned b_delay_min = 1;
  int unsigned b_delay_max = 12;
  err_range_t err_ranges[$];
  longint err_burst_number = -1;

  // Hold every write response while set
  bit hold_b = 0;

  // Read settings. A negative r_gap_fixed draws each gap at r_gap_percent, else every beat is
  // followed by exactly that many idle cycles.
  int unsigned ar_ready_percent = 80;
  int unsigned r_latency_min = 10;
  int unsigned r_latency_max = 60;
  int unsigned r_gap_percent = 20;
  int r_gap_fixed = -1;
  int unsigned r_exokay_percent = 0;
  logic [1:0] r_errors[longint unsigned];

  // Counters
  int unsigned max_outstanding = 0;
  int unsigned open_bursts = 0;
  longint unsigned bursts = 0;
  longint unsigned beats = 0;
  longint unsigned error_responses = 0;
  longint unsigned read_bursts = 0;
  longint unsigned read_beats = 0;
  longint unsigned read_error_beats = 0;
  longint unsigned shortest_r_latency = 64'hFFFF_FFFF_FFFF_FFFF;

  burst_t aw_q[$];
  wbeat_t w_q[$];
  bresp_t b_q[$];
  bresp_t b_cur;
  longint unsigned last_due = 0;
  logic aw_stalled, w_stalled, b_stalled;
  logic [AddrW+7+AxiIdW+3+2+4+3-1:0] aw_held;
  logic [BeatW+BeatBytes:0] w_held;
  rburst_t ar_q[$];
  int unsigned r_gap_left = 0;
  logic ar_stalled;
  logic [AddrW+7+AxiIdW+3+2+4+3-1:0] ar_held;
  longint unsigned ar_cycle[$];

  initial begin
    awready_o = 0;
    wready_o = 0;
    bvalid_o = 0;
    bid_o = '0;
    bresp_o = '0;
    arready_o = 0;
    rvalid_o = 0;
    rid_o = '0;
    rdata_o = '0;
    rresp_o = '0;
    rlast_o = 0;
  end

  function automatic void add_error_range(longint unsigned lo, longint unsigned hi,
                                          logic [1:0] resp = RespSlvErr);
    err_range_t r;
    r.lo   = lo;
    r.hi   = hi;
    r.resp = resp;
    err_ranges.push_back(r);
  endfunction

  function automatic void clear_errors();
    err_ranges.delete();
    err_burst_number = -1;
  endfunction

  // Answer the beat at one line address with an error response
  function automatic void set_read_error(longint unsigned addr, logic [1:0] resp);
    r_errors[addr>>5] = resp;
  endfunction

  function automatic void clear_read_errors();
    r_errors.delete();
  endfunction

  function automatic int unsigned read_outstanding();
    return ar_q.size();
  endfunction

  function automatic int unsigned outstanding();
    return aw_q.size() + b_q.size() + int'(bvalid_o);
  endfunction

  // Check the write address channel rules
  function automatic void check_aw();
    longint unsigned addr;
    addr = awaddr_i;
    if (awid_i != 0) ks_tb_pkg::fail($sformatf("axi: awid %0d is not 0", awid_i));
    if (awsize_i != 3'd5) ks_tb_pkg::fail($sformatf("axi: awsize %0d is not 5", awsize_i));
    if (awburst_i != 2'b01) ks_tb_pkg::fail($sformatf("axi: awburst %0d is not INCR", awburst_i));
    if (awcache_i != 4'b0011) ks_tb_pkg::fail($sformatf("axi: awcache %b is not 0011", awcache_i));
    if (awprot_i != 3'b000) ks_tb_pkg::fail($sformatf("axi: awprot %b is not 000", awprot_i));
    if (addr[4:0] != 0) ks_tb_pkg::fail($sformatf("axi: awaddr 0x%0x not 32-byte aligned", addr));
    if (awlen_i >= MaxBurstBeats) begin
      ks_tb_pkg::fail($sformatf("axi: awlen %0d longer than 16 beats", awlen_i));
    end
    if ((addr & 64'hFFF) + (longint'(awlen_i) + 1) * BeatBytes > 4096) begin
      ks_tb_pkg::fail($sformatf("axi: burst at 0x%0x of %0d beats crosses 4 KiB", addr, awlen_i + 1
                      ));
    end
  endfunction

  // Check the read address channel rules
  function automatic void check_ar();
    longint unsigned addr;
    addr = araddr_i;
    if (arid_i != 0) ks_tb_pkg::fail($sformatf("axi: arid %0d is not 0", arid_i));
    if (arsize_i != 3'd5) ks_tb_pkg::fail($sformatf("axi: arsize %0d is not 5", arsize_i));
    if (arburst_i != 2'b01) ks_tb_pkg::fail($sformatf("axi: arburst %0d is not INCR", arburst_i));
    if (arcache_i != 4'b0011) ks_tb_pkg::fail($sformatf("axi: arcache %b is not 0011", arcache_i));
    if (arprot_i != 3'b000) ks_tb_pkg::fail($sformatf("axi: arprot %b is not 000", arprot_i));
    if (addr[4:0] != 0) ks_tb_pkg::fail($sformatf("axi: araddr 0x%0x not 32-byte aligned", addr));
    if (arlen_i >= MaxBurstBeats) begin
      ks_tb_pkg::fail($sformatf("axi: arlen %0d longer than 16 beats", arlen_i));
    end
    if ((addr & 64'hFFF) + (longint'(arlen_i) + 1) * BeatBytes > 4096) begin
      ks_tb_pkg::fail($sformatf(
                      "axi: read burst at 0x%0x of %0d beats crosses 4 KiB", addr, arlen_i + 1));
    end
  endfunction

  // Read one line, with a hash of the address in bytes never written
  function automatic logic [BeatW-1:0] read_line(longint unsigned addr);
    logic [BeatW-1:0] data;
    longint unsigned filler;
    filler = ks_nand_vt_pkg::mix64(addr ^ 64'h5EED_0F_F111);
    for (int b = 0; b < BeatBytes; b++) begin
      logic [7:0] value;
      if (b % 8 == 0) filler = ks_nand_vt_pkg::mix64(filler);
      if (!ks_tb_pkg::mem_byte(addr + longint'(b), value)) value = filler[8*(b%8)+:8];
      data[8*b+:8] = value;
    end
    return data;
  endfunction

  function automatic logic [1:0] beat_response(longint unsigned addr);
    if (r_errors.exists(addr >> 5)) return r_errors[addr>>5];
    if ($urandom_range(99) < r_exokay_percent) return RespExOkay;
    return RespOkay;
  endfunction

  function automatic logic [1:0] burst_response(longint unsigned addr, int unsigned len);
    longint unsigned hi;
    hi = addr + longint'(len + 1) * BeatBytes;
    if (err_burst_number >= 0 && bursts == longint'(err_burst_number)) return RespSlvErr;
    foreach (err_ranges[i]) begin
      if (addr < err_ranges[i].hi && err_ranges[i].lo < hi) return err_ranges[i].resp;
    end
    return RespOkay;
  endfunction

  // Take beats of the oldest burst once its address is known
  function automatic void drain_beats();
    while (aw_q.size() > 0 && w_q.size() > 0) begin
      wbeat_t w;
      longint unsigned addr;
      bit last_beat;
      bresp_t b;
      w = w_q.pop_front();
      addr = aw_q[0].addr + longint'(aw_q[0].beat) * BeatBytes;
      last_beat = aw_q[0].beat == aw_q[0].len;
      if (w.last != last_beat) begin
        ks_tb_pkg::fail($sformatf(
                        "axi: wlast %0d on beat %0d of a %0d-beat burst at 0x%0x",
                        w.last,
                        aw_q[0].beat,
                        aw_q[0].len + 1,
                        aw_q[0].addr
                        ));
      end
      if (!last_beat && w.strb != '1) begin
        ks_tb_pkg::fail($sformatf(
                        "axi: partial strobes 0x%08x inside a burst at 0x%0x", w.strb, addr));
      end
      if (last_beat && (w.strb == '0 || ((w.strb & (w.strb + 1)) != 0))) begin
        ks_tb_pkg::fail($sformatf(
                        "axi: last strobes 0x%08x are not a low-byte run at 0x%0x", w.strb, addr));
      end
      if (aw_q[0].resp == RespOkay) ks_tb_pkg::mem_write(addr, w.data, w.strb);
      ks_ref_pkg::on_axi_beat(addr, w.strb, aw_q[0].resp);
      beats++;
      aw_q[0].beat++;
      if (last_beat) begin
        b.addr = aw_q[0].addr;
        b.len  = aw_q[0].len;
        b.resp = aw_q[0].resp;
        b.due  = ks_tb_pkg::cycle + $urandom_range(b_delay_max, b_delay_min);
        if (b.due < last_due) b.due = last_due;
        last_due = b.due;
        b_q.push_back(b);
        void'(aw_q.pop_front());
      end
    end
  endfunction

  always @(posedge clk_i) begin
    if (!rst_ni) begin
      // Drop every burst in flight
      open_bursts = 0;
      aw_q.delete();
      w_q.delete();
      b_q.delete();
      awready_o  <= 0;
      wready_o   <= 0;
      bvalid_o   <= 0;
      aw_stalled <= 0;
      w_stalled  <= 0;
      b_stalled  <= 0;
    end else begin
      // Check stalled channels hold their payload
      if (aw_stalled && (!awvalid_i ||
                         {awaddr_i, awlen_i, awid_i, awsize_i, awburst_i, awcache_i, awprot_i}
                         !== aw_held)) begin
        ks_tb_pkg::fail("axi: write address changed or dropped while stalled");
      end
      if (w_stalled && (!wvalid_i || {wdata_i, wstrb_i, wlast_i} !== w_held)) begin
        ks_tb_pkg::fail("axi: write data changed or dropped while stalled");
      end
      if (b_stalled && !bvalid_o) ks_tb_pkg::fail("axi: internal b channel error");
      aw_stalled <= awvalid_i && !awready_o;
      w_stalled <= wvalid_i && !wready_o;
      aw_held <= {awaddr_i, awlen_i, awid_i, awsize_i, awburst_i, awcache_i, awprot_i};
      w_held <= {wdata_i, wstrb_i, wlast_i};

      // Accept addresses and data
      if (awvalid_i && awready_o) begin
        burst_t a;
        check_aw();
        a.addr = awaddr_i;
        a.len  = awlen_i;
        a.resp = burst_response(awaddr_i, awlen_i);
        a.beat = 0;
        if (a.resp != RespOkay) error_responses++;
        ks_ref_pkg::on_axi_burst(a.addr, a.len, a.resp);
        bursts++;

        // Count bursts from address to response against the master's limit
        open_bursts++;
        if (open_bursts > max_outstanding) max_outstanding = open_bursts;
        if (open_bursts > MaxOutstanding) begin
          ks_tb_pkg::fail($sformatf(
                          "axi: %0d bursts outstanding, limit %0d", open_bursts, MaxOutstanding));
        end
        aw_q.push_back(a);
      end
      if (wvalid_i && wready_o) begin
        wbeat_t w;
        w.data = wdata_i;
        w.strb = wstrb_i;
        w.last = wlast_i;
        w_q.push_back(w);
      end
      drain_beats();

      // Return responses in order
      if (bvalid_o && bready_i) begin
        open_bursts--;
        ks_ref_pkg::on_axi_resp(b_cur.addr, b_cur.len, b_cur.resp);
        bvalid_o <= 0;
      end
      if ((!bvalid_o || bready_i) && b_q.size() > 0 && b_q[0].due <= ks_tb_pkg::cycle && !hold_b)
          begin
        b_cur = b_q.pop_front();
        bvalid_o <= 1;
        bid_o <= '0;
        bresp_o <= b_cur.resp;
      end

      awready_o <= $urandom_range(99) < aw_ready_percent;
      wready_o  <= $urandom_range(99) < w_ready_percent;
    end
  end

  // Read channels
  always @(posedge clk_i) begin
    if (!rst_ni) begin
      // Drop every read burst in flight
      ar_q.delete();
      ar_cycle.delete();
      r_gap_left = 0;
      arready_o  <= 0;
      rvalid_o   <= 0;
      ar_stalled <= 0;
    end else begin
      // Check a stalled read address holds its payload
      if (ar_stalled && (!arvalid_i ||
                         {araddr_i, arlen_i, arid_i, arsize_i, arburst_i, arcache_i, arprot_i}
                         !== ar_held)) begin
        ks_tb_pkg::fail("axi: read address changed or dropped while stalled");
      end
      ar_stalled <= arvalid_i && !arready_o;
      ar_held <= {araddr_i, arlen_i, arid_i, arsize_i, arburst_i, arcache_i, arprot_i};

      // Retire the beat taken this cycle
      if (rvalid_o && rready_i) begin
        longint unsigned addr;
        addr = ar_q[0].addr + longint'(ar_q[0].beat) * BeatBytes;
        if (ar_q[0].beat == 0 && ks_tb_pkg::cycle - ar_cycle[0] < shortest_r_latency) begin
          shortest_r_latency = ks_tb_pkg::cycle - ar_cycle[0];
        end
        read_beats++;
        if (rresp_o[1]) read_error_beats++;
        ks_ref_prog_pkg::on_r_beat(addr, rresp_o);
        ar_q[0].beat++;
        if (ar_q[0].beat > ar_q[0].len) begin
          void'(ar_q.pop_front());
          void'(ar_cycle.pop_front());
        end
        rvalid_o <= 0;
        r_gap_left = r_gap_fixed > 0 ? r_gap_fixed : 0;
      end else if (!rvalid_o && r_gap_left > 0) begin
        r_gap_left--;
      end

      // Accept a burst, due after the latency
      if (arvalid_i && arready_o) begin
        rburst_t a;
        check_ar();
        a.addr = araddr_i;
        a.len  = arlen_i;
        a.beat = 0;
        a.due  = ks_tb_pkg::cycle + longint'($urandom_range(r_latency_max, r_latency_min)) - 1;
        ar_q.push_back(a);
        ar_cycle.push_back(ks_tb_pkg::cycle);
        read_bursts++;
        ks_ref_prog_pkg::on_ar(a.addr, a.len);
      end

      // Offer the next beat of the oldest burst
      if ((!rvalid_o || rready_i) && ar_q.size() > 0 && ar_q[0].due <= ks_tb_pkg::cycle &&
          r_gap_left == 0 && (r_gap_fixed >= 0 || $urandom_range(
              99
          ) >= r_gap_percent)) begin
        longint unsigned addr;
        addr = ar_q[0].addr + longint'(ar_q[0].beat) * BeatBytes;
        rvalid_o <= 1;
        rdata_o  <= read_line(addr);
        rresp_o  <= beat_response(addr);
        rlast_o  <= ar_q[0].beat == ar_q[0].len;
        rid_o    <= '0;
      end

      arready_o <= $urandom_range(99) < ar_ready_percent;
    end
  end

endmodule
