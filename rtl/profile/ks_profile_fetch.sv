// Column map fetch

`include "ks_assert.svh"

module ks_profile_fetch
  import ks_pkg::*;
#(
    parameter int unsigned NUM_MAP_PORTS = 3,
    localparam int unsigned MapAddrW = $clog2(NumProfiles * MaxCols)
) (
    input logic clk_i,
    input logic rst_ni,

    input  logic         [NUM_MAP_PORTS-1:0] map_req_valid_i,
    output logic         [NUM_MAP_PORTS-1:0] map_req_ready_o,
    input  profile_t     [NUM_MAP_PORTS-1:0] map_req_profile_i,
    output logic         [NUM_MAP_PORTS-1:0] map_valid_o,
    input  logic         [NUM_MAP_PORTS-1:0] map_ready_i,
    output colmap_beat_t [NUM_MAP_PORTS-1:0] map_o,

    // Profile state
    input logic  [NumProfiles-1:0] valid_i,
    input gen_t  [NumProfiles-1:0] gen_i,
    input geom_t [NumProfiles-1:0] geom_i,

    // Column map RAM read, granted when the load does not use the port
    output logic                   ram_req_o,
    output logic    [MapAddrW-1:0] ram_addr_o,
    input  logic                   ram_gnt_i,
    input  colmap_t                ram_rdata_i
);

  localparam int unsigned PortW = NUM_MAP_PORTS > 1 ? $clog2(NUM_MAP_PORTS) : 1;

  // Arbitration
  logic arb_enable;
  logic [NUM_MAP_PORTS-1:0] arb_gnt;
  logic [PortW-1:0] arb_idx;
  logic arb_valid;
  logic [NUM_MAP_PORTS-1:0] req_ready_q;
  logic [PortW-1:0] req_idx_q;
  logic start;

  // Fetch in progress
  logic active_q;
  logic issue_done_q;
  logic [NUM_MAP_PORTS-1:0] port_q;
  profile_t profile_q;
  logic profile_valid_q;
  gen_t gen_q;
  geom_t geom_q;
  block_col_t issue_col_q;
  block_col_t last_col_q;
  block_col_t start_last_col;

  // Read pipeline and output buffer
  logic issue;
  logic in_flight_q;
  block_col_t in_flight_col_q;
  logic in_flight_last_q;
  logic [1:0] pending;
  logic [NUM_MAP_PORTS-1:0] out_valid_q;
  logic out_any;
  logic pop;
  logic head_free;
  logic skid_valid_q;
  colmap_beat_t out_q;
  colmap_beat_t skid_q;
  colmap_beat_t arrive_beat;

  // Offer the port to one requester while no fetch runs
  assign arb_enable = !active_q && req_ready_q == '0;

  ks_rr_arb #(
      .N(NUM_MAP_PORTS)
  ) u_arb (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .req_i    (map_req_valid_i & {NUM_MAP_PORTS{arb_enable}}),
      .advance_i(arb_enable),
      .gnt_o    (arb_gnt),
      .gnt_idx_o(arb_idx),
      .valid_o  (arb_valid)
  );

  assign start = |(map_req_valid_i & req_ready_q);
  assign start_last_col = geom_i[map_req_profile_i[req_idx_q]].nb == '0 ? '0 :
      geom_i[map_req_profile_i[req_idx_q]].nb - 1'b1;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      req_ready_q <= '0;
      req_idx_q <= '0;
      active_q <= 1'b0;
      port_q <= '0;
    end else begin
      req_ready_q <= arb_valid ? arb_gnt : '0;
      if (arb_valid) begin
        req_idx_q <= arb_idx;
      end
      if (start) begin
        active_q <= 1'b1;
        port_q   <= req_ready_q;
      end else if (pop && out_q.last) begin
        active_q <= 1'b0;
      end
    end
  end

  // Latch the profile state for the whole fetch
  always_ff @(posedge clk_i) begin
    if (start) begin
      profile_q <= map_req_profile_i[req_idx_q];
      profile_valid_q <= valid_i[map_req_profile_i[req_idx_q]];
      gen_q <= gen_i[map_req_profile_i[req_idx_q]];
      geom_q <= geom_i[map_req_profile_i[req_idx_q]];
      last_col_q <= start_last_col;
    end
  end

  // Read one column a cycle while the buffer has room for it
  assign pending = 2'(out_any) + 2'(skid_valid_q) + 2'(in_flight_q);
  assign ram_req_o = active_q && !issue_done_q && pending <= 2'd1 + 2'(pop);
  assign ram_addr_o = MapAddrW'(profile_q) * MapAddrW'(MaxCols) + MapAddrW'(issue_col_q);
  assign issue = ram_req_o && ram_gnt_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      issue_done_q <= 1'b0;
      in_flight_q  <= 1'b0;
    end else begin
      in_flight_q <= issue;
      if (start) begin
        issue_done_q <= 1'b0;
      end else if (issue && issue_col_q == last_col_q) begin
        issue_done_q <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (start) begin
      issue_col_q <= '0;
    end else if (issue) begin
      issue_col_q <= issue_col_q + 1'b1;
    end
    if (issue) begin
      in_flight_col_q  <= issue_col_q;
      in_flight_last_q <= issue_col_q == last_col_q;
    end
  end

  // Build the beat, with empty columns for a profile that is not valid
  always_comb begin
    arrive_beat.profile = profile_q;
    arrive_beat.gen = gen_q;
    arrive_beat.geom = geom_q;
    arrive_beat.col = in_flight_col_q;
    arrive_beat.last = in_flight_last_q;
    arrive_beat.map = profile_valid_q ? ram_rdata_i : '0;
  end

  // Hold two beats, the output register and a skid
  assign out_any = |out_valid_q;
  assign pop = |(out_valid_q & map_ready_i);
  assign head_free = !out_any || pop;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_valid_q  <= '0;
      skid_valid_q <= 1'b0;
    end else begin
      if (head_free) begin
        out_valid_q  <= (skid_valid_q || in_flight_q) ? port_q : '0;
        skid_valid_q <= skid_valid_q && in_flight_q;
      end else if (in_flight_q) begin
        skid_valid_q <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (head_free) begin
      out_q  <= skid_valid_q ? skid_q : arrive_beat;
      skid_q <= arrive_beat;
    end else if (in_flight_q) begin
      skid_q <= arrive_beat;
    end
  end

  assign map_req_ready_o = req_ready_q;
  assign map_valid_o = out_valid_q;
  for (genvar p = 0; p < NUM_MAP_PORTS; p++) begin : g_port
    assign map_o[p] = out_q;
  end

  // Check the arbitration and the buffer
  `KS_ASSERT(req_ready_onehot_a, $onehot0(req_ready_q))
  `KS_ASSERT(req_held_a, |req_ready_q |-> start)
  `KS_ASSERT(out_valid_onehot_a, $onehot0(out_valid_q))
  `KS_ASSERT(out_on_port_a, out_any |-> (out_valid_q & ~port_q) == '0)
  `KS_ASSERT(skid_no_overflow_a, in_flight_q && !head_free |-> !skid_valid_q)
  `KS_ASSERT(skid_implies_out_a, skid_valid_q |-> out_any)
  `KS_ASSERT(one_fetch_a, start |-> !active_q)
  for (genvar p = 0; p < NUM_MAP_PORTS; p++) begin : g_port_check
    `KS_ASSERT(map_stable_a,
               map_valid_o[p] && !map_ready_i[p] |=> map_valid_o[p] && $stable(map_o[p]))
    `KS_ASSERT(map_req_stable_a,
               map_req_valid_i[p] && !map_req_ready_o[p] |=> map_req_valid_i[p] && $stable(
                   map_req_profile_i[p]
               ))
  end
  `KS_ASSERT_KNOWN(map_valid_known_a, map_valid_o)
  `KS_ASSERT_KNOWN(map_req_ready_known_a, map_req_ready_o)

endmodule
