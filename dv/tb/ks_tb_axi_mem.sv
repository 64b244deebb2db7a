// AXI4 write slave memory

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
    input  logic                 bready_i
);

  localparam logic [1:0] RespOkay = 2'b00;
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

  // Settings
  int unsigned aw_ready_percent = 80;
  int unsigned w_ready_percent = 80;
  int unsigned b_delay_min = 1;
  int unsigned b_delay_max = 12;
  err_range_t err_ranges[$];
  longint err_burst_number = -1;

  // Counters
  int unsigned max_outstanding = 0;
  int unsigned open_bursts = 0;
  longint unsigned bursts = 0;
  longint unsigned beats = 0;
  longint unsigned error_responses = 0;

  burst_t aw_q[$];
  wbeat_t w_q[$];
  bresp_t b_q[$];
  bresp_t b_cur;
  longint unsigned last_due = 0;
  logic aw_stalled, w_stalled, b_stalled;
  logic [AddrW+7+AxiIdW+3+2+4+3-1:0] aw_held;
  logic [BeatW+BeatBytes:0] w_held;

  initial begin
    awready_o = 0;
    wready_o = 0;
    bvalid_o = 0;
    bid_o = '0;
    bresp_o = '0;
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
      if ((!bvalid_o || bready_i) && b_q.size() > 0 && b_q[0].due <= ks_tb_pkg::cycle) begin
        b_cur = b_q.pop_front();
        bvalid_o <= 1;
        bid_o <= '0;
        bresp_o <= b_cur.resp;
      end

      awready_o <= $urandom_range(99) < aw_ready_percent;
      wready_o  <= $urandom_range(99) < w_ready_percent;
    end
  end

endmodule
