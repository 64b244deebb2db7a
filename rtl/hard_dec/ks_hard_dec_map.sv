// Hard decoder column map copies

`include "ks_assert.svh"

module ks_hard_dec_map
  import ks_pkg::*;
#(
    localparam int unsigned ColAddrW  = $clog2(MaxCols),
    localparam int unsigned ColCountW = $clog2(MaxCols + 1)
) (
    input logic clk_i,
    input logic rst_ni,

    // Frame set being loaded
    input logic     start_i,
    input logic     set_i,
    input profile_t profile_i,
    input gen_t     gen_i,

    output logic                  geom_valid_o,
    output geom_t                 geom_o,
    output logic  [ColCountW-1:0] cols_o,
    output logic                  done_o,
    output logic  [          1:0] groups_o,

    // Profile unit fetch port
    output logic         map_req_valid_o,
    input  logic         map_req_ready_i,
    output profile_t     map_req_profile_o,
    input  logic         inval_valid_i,
    input  profile_t     inval_profile_i,
    input  logic         map_valid_i,
    output logic         map_ready_o,
    input  colmap_beat_t map_i,

    // Column map RAM of the set
    output logic                   we_o,
    output logic                   wset_o,
    output logic    [ColAddrW-1:0] waddr_o,
    output colmap_t                wdata_o
);

  // Cycles one block column takes: a quarter of its degree, at least one
  function automatic logic [1:0] col_groups(logic [DegreeW-1:0] degree);
    if (degree > DegreeW'(2 * MaxCircPerCol)) begin
      return 2'd3;
    end else if (degree > DegreeW'(MaxCircPerCol)) begin
      return 2'd2;
    end
    return 2'd1;
  endfunction

  typedef struct packed {
    logic       valid;
    profile_t   profile;
    gen_t       gen;
    geom_t      geom;
    logic [1:0] groups;
  } tag_t;

  tag_t     [          1:0] tag_q;
  tag_t                     start_tag;
  logic                     hit;

  logic                     set_q;
  profile_t                 profile_q;
  gen_t                     gen_q;
  logic                     req_valid_q;
  logic                     ready_q;
  logic                     geom_valid_q;
  geom_t                    geom_q;
  logic     [ColCountW-1:0] cols_q;
  logic                     done_q;
  logic     [          1:0] groups_q;
  logic                     beat_fire;
  logic                     beat_first;
  logic                     we_q;
  logic     [ ColAddrW-1:0] waddr_q;
  colmap_t                  wdata_q;
  logic                     write_last_q;

  assign start_tag = tag_q[set_i];
  assign hit = start_tag.valid && start_tag.profile == profile_i && start_tag.gen == gen_i;
  assign beat_fire = map_valid_i && ready_q;
  assign beat_first = !geom_valid_q;

  // Tag compare, fetch request and beat intake
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tag_q <= '0;
      set_q <= 1'b0;
      profile_q <= '0;
      gen_q <= '0;
      req_valid_q <= 1'b0;
      ready_q <= 1'b0;
      geom_valid_q <= 1'b0;
      geom_q <= '0;
      cols_q <= '0;
      done_q <= 1'b0;
      groups_q <= 2'd1;
      we_q <= 1'b0;
      waddr_q <= '0;
      write_last_q <= 1'b0;
    end else begin
      we_q <= beat_fire;
      write_last_q <= beat_fire && map_i.last;

      // Drop copies of a profile that is being reloaded, also in a cycle that
      // starts a frame of another profile
      for (int s = 0; s < 2; s++) begin
        if (inval_valid_i && tag_q[s].profile == inval_profile_i) begin
          tag_q[s].valid <= 1'b0;
        end
      end

      if (start_i) begin
        set_q <= set_i;
        profile_q <= profile_i;
        gen_q <= gen_i;
        if (hit) begin
          geom_valid_q <= 1'b1;
          geom_q <= start_tag.geom;
          cols_q <= ColCountW'(start_tag.geom.nb);
          done_q <= 1'b1;
          groups_q <= start_tag.groups;
        end else begin
          tag_q[set_i].valid <= 1'b0;
          req_valid_q <= 1'b1;
          ready_q <= 1'b1;
          geom_valid_q <= 1'b0;
          cols_q <= '0;
          done_q <= 1'b0;
          groups_q <= 2'd1;
        end
      end else begin
        if (map_req_valid_o && map_req_ready_i) begin
          req_valid_q <= 1'b0;
        end

        // Take the geometry from the first beat and track the widest column
        if (beat_fire) begin
          waddr_q <= ColAddrW'(map_i.col);
          if (beat_first) begin
            geom_valid_q <= 1'b1;
            geom_q <= map_i.geom;
          end
          if (col_groups(map_i.map.degree) > groups_q) begin
            groups_q <= col_groups(map_i.map.degree);
          end
          if (map_i.last) begin
            ready_q <= 1'b0;
          end
        end

        // Count a column once its write has landed
        if (we_q) begin
          cols_q <= cols_q + 1'b1;
        end
        if (write_last_q) begin
          done_q <= 1'b1;
          tag_q[set_q] <= '{
              valid: 1'b1,
              profile: profile_q,
              gen: gen_q,
              geom: geom_q,
              groups: groups_q
          };
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (beat_fire) begin
      wdata_q <= map_i.map;
    end
  end

  assign map_req_valid_o = req_valid_q;
  assign map_req_profile_o = profile_q;
  assign map_ready_o = ready_q;

  assign geom_valid_o = geom_valid_q;
  assign geom_o = geom_q;
  assign cols_o = cols_q;
  assign done_o = done_q;
  assign groups_o = groups_q;

  assign we_o = we_q;
  assign wset_o = set_q;
  assign waddr_o = waddr_q;
  assign wdata_o = wdata_q;

  // Fetch handshakes
  logic req_held;
  logic beat_held;

  assign req_held  = map_req_valid_o && !map_req_ready_i;
  assign beat_held = map_valid_i && !map_ready_o;

  `KS_ASSERT(req_stable_a, req_held |=> map_req_valid_o && $stable(map_req_profile_o))
  `KS_ASSERT(beat_stable_a, beat_held |=> map_valid_i && $stable(map_i))
  `KS_ASSERT(start_not_fetching_a, start_i |-> !ready_q && !req_valid_q)

  // Beats arrive in column order for the requested profile
  `KS_ASSERT(beat_order_a, beat_fire |-> map_i.col == BlockColW'(cols_q + ColCountW'(we_q)))
  `KS_ASSERT(beat_profile_a, beat_fire |-> map_i.profile == profile_q && map_i.gen == gen_q)
  `KS_ASSERT(beat_last_a,
             beat_fire && !beat_first |-> map_i.last == (map_i.col == geom_q.nb - 1'b1))
  `KS_ASSERT(beat_geom_a, beat_fire && !beat_first |-> map_i.geom == geom_q)
  `KS_ASSERT(beat_degree_a, beat_fire |-> map_i.map.degree <= DegreeW'(MaxRows))

endmodule
