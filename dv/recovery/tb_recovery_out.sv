// Recovery finish queue testbench

// The model is updated with blocking assignments in the clocked monitor
/* verilator lint_off BLKSEQ */

module tb_recovery_out #(
    parameter int unsigned NUM_CTX = 264,
    parameter int unsigned HOST_CTX = 256,
    parameter int unsigned NUM_HARD_DEC = 3
);
  import ks_pkg::*;
  import ks_recovery_pkg::*;
  import ks_unit_tb_pkg::*;

  localparam int unsigned AcceptDepth = 2;

  // One finish entry as pushed, and what has been seen of it
  typedef struct {
    fin_entry_t entry;
    bit update_offered;
    longint unsigned pushed_at;
  } sent_t;

  typedef struct {
    ctx_t ctx;
    longint unsigned taken_at;
  } taken_t;

  logic clk = 1'b0;
  logic rst_n;

  always #2 clk = !clk;

  ks_tb_reset u_reset (
      .clk_i (clk),
      .rst_no(rst_n)
  );

  logic fin_push;
  fin_entry_t fin_in;
  logic accepted_valid;
  logic accepted_ready;
  ctx_t accepted_ctx;
  logic fin_valid;
  logic fin_ready;
  finish_t fin;
  logic mfin_valid;
  logic mfin_ready;
  finish_t mfin;
  logic mfin_health;
  logic trk_up_valid;
  logic trk_up_ready;
  trk_update_t trk_up;

  // Queues of the other ports, idle here
  logic sreq_valid;
  slot_req_t sreq;
  logic srel_valid;
  ctx_t srel_ctx;
  logic crel_valid;
  ctx_release_t crel;
  logic [NUM_HARD_DEC-1:0] disp_valid;
  hard_disp_t [NUM_HARD_DEC-1:0] disp;
  logic sdisp_valid;
  soft_disp_t sdisp;
  logic trk_lk_valid;
  trk_lookup_t trk_lk;
  logic rb_valid;
  job_t rb;

  ks_recovery_out #(
      .NUM_CTX     (NUM_CTX),
      .HOST_CTX    (HOST_CTX),
      .NUM_HARD_DEC(NUM_HARD_DEC)
  ) u_dut (
      .clk_i           (clk),
      .rst_ni          (rst_n),
      .sreq_push_i     (1'b0),
      .sreq_i          ('0),
      .rel_push_i      (1'b0),
      .rel_staging_i   (1'b0),
      .rel_ctx_i       ('0),
      .disp_push_i     (1'b0),
      .disp_i          ('0),
      .sdisp_push_i    (1'b0),
      .sdisp_i         ('0),
      .fin_push_i      (fin_push),
      .fin_i           (fin_in),
      .lookup_push_i   (1'b0),
      .lookup_i        ('0),
      .rb_push_i       (1'b0),
      .rb_i            ('0),
      .accepted_valid_o(accepted_valid),
      .accepted_ready_i(accepted_ready),
      .accepted_ctx_o  (accepted_ctx),
      .sreq_valid_o    (sreq_valid),
      .sreq_ready_i    (1'b1),
      .sreq_o          (sreq),
      .srel_valid_o    (srel_valid),
      .srel_ready_i    (1'b1),
      .srel_ctx_o      (srel_ctx),
      .crel_valid_o    (crel_valid),
      .crel_ready_i    (1'b1),
      .crel_o          (crel),
      .disp_valid_o    (disp_valid),
      .disp_ready_i    ('1),
      .disp_o          (disp),
      .sdisp_valid_o   (sdisp_valid),
      .sdisp_ready_i   (1'b1),
      .sdisp_o         (sdisp),
      .fin_valid_o     (fin_valid),
      .fin_ready_i     (fin_ready),
      .fin_o           (fin),
      .mfin_valid_o    (mfin_valid),
      .mfin_ready_i    (mfin_ready),
      .mfin_o          (mfin),
      .mfin_health_o   (mfin_health),
      .trk_lk_valid_o  (trk_lk_valid),
      .trk_lk_ready_i  (1'b1),
      .trk_lk_o        (trk_lk),
      .trk_up_valid_o  (trk_up_valid),
      .trk_up_ready_i  (trk_up_ready),
      .trk_up_o        (trk_up),
      .rb_valid_o      (rb_valid),
      .rb_ready_i      (1'b1),
      .rb_o            (rb)
  );

  string test_name;
  longint unsigned cycle_limit;

  // Model: finishes per port in push order, updates in push order, and the
  // handshakes whose accept report is still due
  sent_t sent[$];
  int unsigned host_due[$];
  int unsigned member_due[$];
  int unsigned update_due[$];
  taken_t host_taken[$];
  taken_t member_taken[$];
  fin_entry_t push_queue[$];
  bit ctx_busy[NUM_CTX];
  int unsigned host_done;
  int unsigned member_done;
  int unsigned both_cycles;
  int unsigned health_marks;
  int unsigned reports;
  bit fin_offer_open;
  bit mfin_offer_open;
  bit up_offer_open;

  // Drive readies from the test: percent high, or forced
  int unsigned p_fin;
  int unsigned p_mfin;
  int unsigned p_up;
  int unsigned p_acc;
  int unsigned p_push;
  bit hold_fin;
  bit hold_mfin;
  bit fin_on_member;

  function automatic bit is_member(ctx_t ctx);
    return 32'(ctx) >= HOST_CTX;
  endfunction

  function automatic fin_entry_t random_entry(bit member, bit update);
    fin_entry_t e;
    e = {$urandom, $urandom, $urandom, $urandom, $urandom, $urandom, $urandom, $urandom};
    e.update = update;
    e.fin.ctx = member ? ctx_t'(HOST_CTX + $urandom_range(NUM_CTX - HOST_CTX - 1)) :
        ctx_t'($urandom_range(HOST_CTX - 1));
    // Mark only member finishes that carry a decode outcome, as the block does
    e.health = member && e.fin.status inside {StatusOk, StatusUncorrectable} && e.health;
    return e;
  endfunction

  function automatic void clear_model();
    sent.delete();
    host_due.delete();
    member_due.delete();
    update_due.delete();
    host_taken.delete();
    member_taken.delete();
    push_queue.delete();
    foreach (ctx_busy[c]) ctx_busy[c] = 0;
    fin_offer_open  = 0;
    mfin_offer_open = 0;
    up_offer_open   = 0;
  endfunction

  // Check a finish that leaves against the oldest of its port
  function automatic void take_finish(bit member, finish_t got);
    int unsigned index;
    if (member ? member_due.size() == 0 : host_due.size() == 0) begin
      tb_fail($sformatf("%s finish of ctx %0d with none pushed", member ? "member" : "host", got.ctx
              ));
      return;
    end
    index = member ? member_due.pop_front() : host_due.pop_front();
    if (got != sent[index].entry.fin)
      tb_fail($sformatf("%s finish of ctx %0d differs from the one pushed (ctx %0d)",
                        member ? "member" : "host", got.ctx, sent[index].entry.fin.ctx));
    if (member) begin
      member_taken.push_back('{ctx: got.ctx, taken_at: cycle});
      member_done++;
    end else begin
      host_taken.push_back('{ctx: got.ctx, taken_at: cycle});
      host_done++;
    end
  endfunction

  // A finish is offered only after its tracker update
  function automatic void offer_finish(bit member);
    int unsigned index;
    if (member ? member_due.size() == 0 : host_due.size() == 0) return;
    index = member ? member_due[0] : host_due[0];
    if (sent[index].entry.update && !sent[index].update_offered)
      tb_fail($sformatf("finish of ctx %0d offered ahead of its tracker update",
                        sent[index].entry.fin.ctx));
  endfunction

  // Reports of taken finishes: host ones first, each list in order
  function automatic void take_report(ctx_t ctx);
    bit host_ready = host_taken.size() > 0 && host_taken[0].taken_at < cycle;
    bit member_ready = member_taken.size() > 0 && member_taken[0].taken_at < cycle;
    reports++;
    if (32'(ctx) < NUM_CTX) ctx_busy[ctx] = 0;
    if (host_ready) begin
      if (ctx != host_taken[0].ctx)
        tb_fail($sformatf("accept report of ctx %0d, host ctx %0d was taken first", ctx,
                          host_taken[0].ctx));
      void'(host_taken.pop_front());
    end else if (member_ready) begin
      if (ctx != member_taken[0].ctx)
        tb_fail($sformatf("accept report of ctx %0d, member ctx %0d was due", ctx,
                          member_taken[0].ctx));
      void'(member_taken.pop_front());
    end else begin
      tb_fail($sformatf("accept report of ctx %0d with no finish taken", ctx));
    end
  endfunction

  // Monitor
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      clear_model();
    end else begin
      cycle++;
      if (cycle == cycle_limit) begin
        tb_fail($sformatf("watchdog: test still running after %0d cycles", cycle_limit));
        finish_test();
      end

      // Offers
      if (trk_up_valid && !up_offer_open) begin
        if (update_due.size() == 0) begin
          tb_fail("tracker update with no finish entry that carries one");
        end else begin
          automatic int unsigned index = update_due.pop_front();
          sent[index].update_offered = 1;
          if (trk_up != sent[index].entry.trk)
            tb_fail($sformatf("tracker update of ctx %0d differs from the one pushed",
                              sent[index].entry.fin.ctx));
        end
      end
      if (fin_valid && !fin_offer_open) offer_finish(0);
      if (mfin_valid && !mfin_offer_open) offer_finish(1);
      up_offer_open   = trk_up_valid && !trk_up_ready;
      fin_offer_open  = fin_valid && !fin_ready;
      mfin_offer_open = mfin_valid && !mfin_ready;

      // Handshakes
      if (accepted_valid && accepted_ready) take_report(accepted_ctx);
      if (fin_valid && fin_ready) take_finish(0, fin);
      if (mfin_valid && mfin_ready && member_due.size() != 0) begin
        if (mfin_health != sent[member_due[0]].entry.health)
          tb_fail($sformatf("member finish of ctx %0d has health mark %0b, %0b pushed", mfin.ctx,
                            mfin_health, sent[member_due[0]].entry.health));
        if (mfin_health) health_marks++;
      end
      if (mfin_valid && mfin_ready) take_finish(1, mfin);
      if (fin_valid && fin_ready && mfin_valid && mfin_ready) begin
        both_cycles++;
        if (host_taken.size() == 0 || member_taken.size() == 0 ||
            host_taken[$].taken_at != cycle || member_taken[$].taken_at != cycle)
          tb_fail("host and member finish of one cycle not both recorded");
      end

      // No more finishes leave than the accept buffers hold
      if (host_taken.size() > AcceptDepth || member_taken.size() > AcceptDepth)
        tb_fail($sformatf("%0d host and %0d member finishes taken and not reported",
                          host_taken.size(), member_taken.size()));
      if (fin_valid && is_member(fin.ctx)) tb_fail("member context on the host finish port");
      if (mfin_valid && !is_member(mfin.ctx)) tb_fail("host context on the member finish port");

      // Pushes
      if (fin_push) begin
        automatic sent_t s = '{entry: fin_in, update_offered: 0, pushed_at: cycle};
        sent.push_back(s);
        if (is_member(fin_in.fin.ctx)) member_due.push_back(sent.size() - 1);
        else host_due.push_back(sent.size() - 1);
        if (fin_in.update) update_due.push_back(sent.size() - 1);
      end
    end
  end

  // Pick a free context of the kind of an entry. A context has one finish
  // at most until its accept report, as in the block.
  function automatic bit free_ctx(bit member, output ctx_t ctx);
    int unsigned first = member ? HOST_CTX : 0;
    int unsigned count = member ? NUM_CTX - HOST_CTX : HOST_CTX;
    int unsigned start = $urandom_range(count - 1);
    for (int unsigned i = 0; i < count; i++) begin
      int unsigned c = first + (start + i) % count;
      if (!ctx_busy[c]) begin
        ctx = ctx_t'(c);
        return 1;
      end
    end
    return 0;
  endfunction

  // Drivers, at the falling edge
  always @(negedge clk) begin
    ctx_t ctx;
    fin_push = 1'b0;
    fin_in   = {$urandom, $urandom, $urandom, $urandom, $urandom, $urandom, $urandom, $urandom};
    if (rst_n && push_queue.size() > 0 && chance(p_push) &&
        free_ctx(is_member(push_queue[0].fin.ctx), ctx)) begin
      fin_push = 1'b1;
      fin_in = push_queue.pop_front();
      fin_in.fin.ctx = ctx;
      ctx_busy[ctx] = 1;
    end
    fin_ready = !hold_fin && (chance(p_fin) || (fin_on_member && mfin_valid));
    mfin_ready = !hold_mfin && chance(p_mfin);
    trk_up_ready = chance(p_up);
    accepted_ready = chance(p_acc);
  end

  function automatic void finish_test();
    $display("[%0d] %0d host and %0d member finishes, %0d cycles with both taken, %0d reports",
             cycle, host_done, member_done, both_cycles, reports);
    tb_finish(test_name);
  endfunction

  task automatic wait_drained(int unsigned limit);
    int unsigned waited = 0;
    while (push_queue.size() > 0 || host_due.size() > 0 || member_due.size() > 0 ||
           host_taken.size() > 0 || member_taken.size() > 0) begin
      @(negedge clk);
      waited++;
      if (waited == limit) begin
        tb_fail($sformatf("%0d pushes, %0d host and %0d member finishes still due after %0d cycles",
                          push_queue.size(), host_due.size(), member_due.size(), limit));
        return;
      end
    end
  endtask

  task automatic open_all();
    p_fin = 100;
    p_mfin = 100;
    p_up = 100;
    p_acc = 100;
    p_push = 100;
    hold_fin = 0;
    hold_mfin = 0;
    fin_on_member = 0;
  endtask

  // As in the block: the member port always ready, the host port low while
  // the completion queue looks up the tag, and a member finish loaded one
  // cycle behind the host one. The host port opens as the member finish
  // leaves, so both leave in one cycle.
  task automatic test_both();
    int unsigned earlier;
    open_all();
    p_fin = 0;
    fin_on_member = 1;
    for (int unsigned round = 0; round < 24; round++) begin
      bit update = round % 3 == 1;
      earlier = both_cycles;
      push_queue.push_back(random_entry(0, update));
      push_queue.push_back(random_entry(1, round % 4 == 2));
      wait_drained(200);
      repeat (3) @(negedge clk);
      tb_check(both_cycles == earlier + 1, $sformatf(
               "round %0d: host and member finish taken in one cycle, both reported", round));
    end

    // Both ports held, then opened together with the accept reports held
    fin_on_member = 0;
    for (int unsigned round = 0; round < 8; round++) begin
      earlier = both_cycles;
      hold_fin = 1;
      hold_mfin = 1;
      p_acc = (round % 2 == 0) ? 0 : 100;
      push_queue.push_back(random_entry(round % 2 == 1, 1));
      push_queue.push_back(random_entry(round % 2 == 0, 0));
      repeat (6 + round) @(negedge clk);
      tb_check(fin_valid && mfin_valid, $sformatf("round %0d: both finishes offered", round));
      hold_fin  = 0;
      hold_mfin = 0;
      p_fin = 100;
      @(negedge clk);
      repeat (4) @(negedge clk);
      p_acc = 100;
      wait_drained(200);
      tb_check(both_cycles == earlier + 1, $sformatf(
               "round %0d: held finishes taken together and reported host first", round));
    end
  endtask

  // Random finishes and readies
  task automatic test_random();
    open_all();
    for (int unsigned batch = 0; batch < 8; batch++) begin
      p_fin = 20 + 10 * batch;
      p_mfin = (batch % 2 == 0) ? 100 : 30 + 10 * batch;
      p_up = 30 + 8 * batch;
      p_acc = (batch == 3) ? 5 : 40 + 7 * batch;
      p_push = 20 + 10 * batch;
      fin_on_member = batch % 3 == 0;
      for (int unsigned n = 0; n < 300; n++)
        push_queue.push_back(random_entry($urandom_range(2) == 0, $urandom_range(1)));
      wait_drained(20000);
      $display("[%0d] batch %0d: %0d host and %0d member finishes, %0d both", cycle, batch,
               host_done, member_done, both_cycles);
    end
    tb_check(both_cycles > 0, $sformatf("%0d cycles with a host and a member finish taken",
                                        both_cycles));
    tb_check(health_marks > 0, $sformatf("%0d member finishes marked for a health event",
                                         health_marks));
  endtask

  // Reset with finishes queued and held: nothing is offered afterwards
  // until a new push, and new finishes leave whole
  task automatic test_reset();
    open_all();
    for (int unsigned round = 0; round < 4; round++) begin
      p_fin = 30;
      p_acc = 20;
      p_up = 40;
      for (int unsigned n = 0; n < 40; n++)
        push_queue.push_back(random_entry($urandom_range(1) == 0, $urandom_range(1)));
      repeat (10 + 15 * round) @(negedge clk);
      u_reset.enter();
      repeat (1 + round % 2) @(negedge clk);
      push_queue.delete();
      u_reset.leave();
      @(negedge clk);
      tb_check(!fin_valid && !mfin_valid && !trk_up_valid && !accepted_valid, $sformatf(
               "round %0d: no finish, update or report offered after reset", round));
      repeat (8) begin
        @(negedge clk);
        if (fin_valid || mfin_valid || trk_up_valid || accepted_valid)
          tb_fail("finish queue offers an entry from before the reset");
      end
      open_all();
      for (int unsigned n = 0; n < 20; n++)
        push_queue.push_back(random_entry($urandom_range(1) == 0, $urandom_range(1)));
      wait_drained(2000);
      tb_check(sent.size() == 20, $sformatf("round %0d: 20 finishes after reset", round));
    end
  endtask

  initial begin
    int unsigned seed;
    fin_push = 1'b0;
    fin_ready = 1'b0;
    mfin_ready = 1'b0;
    trk_up_ready = 1'b0;
    accepted_ready = 1'b0;
    host_done = 0;
    member_done = 0;
    both_cycles = 0;
    health_marks = 0;
    reports = 0;
    open_all();
    if (!$value$plusargs("test=%s", test_name)) test_name = "both";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("cycles=%d", cycle_limit)) cycle_limit = 400000;
    void'($urandom(seed));
    $display("test %s, NUM_CTX %0d, HOST_CTX %0d, seed %0d", test_name, NUM_CTX, HOST_CTX, seed);

    u_reset.power_on();
    repeat (4) @(negedge clk);
    u_reset.release_now();
    repeat (2) @(negedge clk);

    case (test_name)
      "both": test_both();
      "random": test_random();
      "reset": test_reset();
      default: tb_fail({"unknown test ", test_name});
    endcase

    tb_check(host_done > 0 && member_done > 0, $sformatf(
             "%0d host and %0d member finishes taken", host_done, member_done));
    finish_test();
  end

endmodule
