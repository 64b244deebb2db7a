// Health table proof harness

module ks_health_table_formal
  import ks_pkg::*;
  import ks_health_pkg::*;
#(
    parameter int unsigned SETS = 2
) (
    input logic clk_i,
    input logic rst_ni,

    input health_cfg_t cfg_i,
    input logic        clear_i,

    input logic       take_i,
    input health_op_t op_i,

    input logic refresh_ready_i
);

  logic started_q = 1'b0;

  // Start in reset
  always_ff @(posedge clk_i) begin
    started_q <= 1'b1;
  end

  always_comb begin
    if (!started_q) begin
      assume (!rst_ni);
    end
  end

  // Take events as the monitor does: none in a clear pulse cycle or while
  // the table sweeps, each handed on OpLatency cycles later
  logic sweep_busy;
  logic take;
  logic [OpLatency-1:0] taken_q;
  health_op_t [OpLatency-1:0] op_q;

  assign take = take_i && !clear_i && !sweep_busy;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      taken_q <= '0;
    end else begin
      taken_q <= {taken_q[OpLatency-2:0], take};
    end
  end

  always_ff @(posedge clk_i) begin
    op_q <= {op_q[OpLatency-2:0], op_i};
  end

  always_comb begin
    if (take_i) begin
      assume (op_i.kind inside {OpSense, OpDecode, OpErase});
    end
  end

  // Check that an event in flight was taken before the sweep, and after the
  // sweep that follows reset
  for (genvar i = 0; i < OpLatency; i++) begin : g_taken
    taken_before_sweep_a :
    assert property (@(posedge clk_i) disable iff (!rst_ni) (!taken_q[i] ||
        u_table.shadow_ready_q && (!u_table.sweep_q || 32'(u_table.sweep_count_q) < i)));
  end

  // Bound the sweep counter and the pending count
  localparam int unsigned SweepLast = SETS + SweepLag - 1;

  sweep_bound_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (!u_table.sweep_q ||
      32'(u_table.sweep_count_q) <= SweepLast));

  pending_bound_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (
      32'(u_table.pending_count_q) <= HealthWays * SETS));

  // Check that every op in flight works on its own block's set
  localparam int unsigned KeyW = DieW + BlockW;
  localparam int unsigned SetW = $clog2(SETS);

  function automatic logic [SetW-1:0] set_of(logic [KeyW-1:0] key);
    logic [SetW-1:0] folded;
    folded = '0;
    for (int unsigned i = 0; i < KeyW; i++) begin
      folded[i%SetW] ^= key[i];
    end
    return folded;
  endfunction

  logic read_set_ok;
  logic line_set_ok;
  logic merge_set_ok;
  logic update_set_ok;
  logic commit_set_ok;

  assign read_set_ok   = u_table.r_slot_q.set == set_of(u_table.r_slot_q.key);
  assign line_set_ok   = u_table.l_slot_q.set == set_of(u_table.l_slot_q.key);
  assign merge_set_ok  = u_table.m_slot_q.set == set_of(u_table.m_slot_q.key);
  assign update_set_ok = u_table.u_slot_q.set == set_of(u_table.u_slot_q.key);
  assign commit_set_ok = u_table.c_set_q == set_of(u_table.c_key_q);

  set_read_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (!u_table.r_valid_q ||
      u_table.r_slot_q.kind == SlotWalk || read_set_ok));

  set_line_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (!u_table.l_valid_q ||
      u_table.l_slot_q.kind == SlotWalk || line_set_ok));

  set_merge_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (!u_table.m_valid_q ||
      u_table.m_slot_q.kind == SlotWalk || merge_set_ok));

  set_update_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (!u_table.u_valid_q ||
      u_table.u_slot_q.kind == SlotWalk || update_set_ok));

  set_commit_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (!u_table.c_valid_q ||
      u_table.c_kind_q == SlotWalk || commit_set_ok));

  // Check that the write in flight carries the committed line of its set
  write_committed_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (!u_table.write_valid ||
      u_table.write_line == u_table.shadow_q[u_table.write_set]));

  // Check that the lines read and merged hold every commit but the one
  // landing now. The update stage has the same check in the table.
  line_read_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (
      !(u_table.l_valid_q && u_table.shadow_ready_q) || u_table.l_line == (
      u_table.c_valid_q && u_table.c_set_q == u_table.l_slot_q.set ? u_table.commit_line :
      u_table.shadow_q[u_table.l_slot_q.set])));

  line_merged_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (
      !(u_table.m_valid_q && u_table.shadow_ready_q) || u_table.m_line == (
      u_table.c_valid_q && u_table.c_set_q == u_table.m_slot_q.set ? u_table.commit_line :
      u_table.shadow_q[u_table.m_slot_q.set])));

  // Check that no sense is counted before the followed block is picked
  senses_after_pick_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (u_table.track_set_q ||
      u_table.senses_q == '0));

  // Cover the requests queued, kept pending, sent by the walk and lost
  queued_c :
  cover property (@(posedge clk_i) disable iff (!rst_ni) (u_table.queue_push &&
      u_table.queue_ready));

  pending_c :
  cover property (@(posedge clk_i) disable iff (!rst_ni) (u_table.pend_raised));

  walk_sent_c :
  cover property (@(posedge clk_i) disable iff (!rst_ni) (u_table.walk_sent));

  lost_c :
  cover property (@(posedge clk_i) disable iff (!rst_ni) (u_table.c_valid_q && u_table.c_lost_q));

  erase_pending_c :
  cover property (@(posedge clk_i) disable iff (!rst_ni) (u_table.c_valid_q &&
      u_table.c_erase_drop_q));

  clear_pending_c :
  cover property (@(posedge clk_i) disable iff (!rst_ni) (u_table.sweep_start &&
      u_table.pending_count_q != '0));

  // Cover a floor rise and the followed block outside the table
  floor_rise_c :
  cover property (@(posedge clk_i) disable iff (!rst_ni) (u_table.c_valid_q &&
      u_table.c_floor_rise_q));

  track_out_c :
  cover property (@(posedge clk_i) disable iff (!rst_ni) (u_table.shadow_ready_q &&
      u_table.track_set_q && !u_table.track_found && u_table.senses_q != '0));

  // Cover an op on each forwarded line
  forward_commit_read_c :
  cover property (@(posedge clk_i) disable iff (!rst_ni) (u_table.l_valid_q &&
      u_table.l_slot_q.kind != SlotWalk && u_table.l_from_commit_q));

  forward_write_read_c :
  cover property (@(posedge clk_i) disable iff (!rst_ni) (u_table.l_valid_q &&
      u_table.l_slot_q.kind != SlotWalk && u_table.l_from_write_q));

  forward_held_read_c :
  cover property (@(posedge clk_i) disable iff (!rst_ni) (u_table.l_valid_q &&
      u_table.l_slot_q.kind != SlotWalk && u_table.l_from_held_q));

  forward_commit_merge_c :
  cover property (@(posedge clk_i) disable iff (!rst_ni) (u_table.m_valid_q &&
      u_table.m_slot_q.kind != SlotWalk && u_table.m_from_commit_q));

  forward_commit_update_c :
  cover property (@(posedge clk_i) disable iff (!rst_ni) (u_table.u_valid_q &&
      u_table.u_slot_q.kind != SlotWalk && u_table.u_from_commit_q));

  /* verilator lint_off PINCONNECTEMPTY */
  ks_health_table #(
      .SETS(SETS)
  ) u_table (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .cfg_i          (cfg_i),
      .clear_i        (clear_i),
      .sweep_busy_o   (sweep_busy),
      .floor_max_o    (),
      .op_valid_i     (taken_q[OpLatency-1]),
      .op_i           (op_q[OpLatency-1]),
      .refresh_valid_o(),
      .refresh_ready_i(refresh_ready_i),
      .refresh_o      (),
      .lost_o         ()
  );
  /* verilator lint_on PINCONNECTEMPTY */

endmodule
