// Encoder job queue and column map copies

`include "ks_assert.svh"

module ks_enc_map
  import ks_pkg::*;
  import ks_enc_core_pkg::*;
#(
    parameter int unsigned JOB_DEPTH = 4,
    parameter int unsigned BOUND_DEPTH = 2,
    localparam int unsigned MapDepth = MapCopies * MaxCols,
    localparam int unsigned MapAddrW = $clog2(MapDepth)
) (
    input logic clk_i,
    input logic rst_ni,

    // Jobs from the encoder front
    input  logic     job_valid_i,
    output logic     job_ready_o,
    input  enc_job_t job_i,

    // Jobs with their copy, to the gearbox
    output logic       bound_valid_o,
    input  logic       bound_ready_i,
    output enc_bound_t bound_o,

    // Profile unit fetch port and invalidate
    output logic         map_req_valid_o,
    input  logic         map_req_ready_i,
    output profile_t     map_req_profile_o,
    input  logic         map_valid_i,
    output logic         map_ready_o,
    input  colmap_beat_t map_i,
    input  logic         inval_valid_i,
    input  profile_t     inval_profile_i,

    // Column reads of the accumulator, where a job's last column frees its use
    input  logic       rd_valid_i,
    input  copy_t      rd_copy_i,
    input  block_col_t rd_col_i,
    input  logic       rd_last_i,
    input  profile_t   rd_profile_i,  // checks only
    input  gen_t       rd_gen_i,      // checks only
    output logic       rd_allowed_o,
    output colmap_t    rd_data_o
);

  localparam int unsigned UsersW = $clog2(JOB_DEPTH + BOUND_DEPTH + 4);

  typedef logic [UsersW-1:0] users_t;

  // Job queue
  logic                       head_valid;
  logic                       head_pop;
  enc_job_t                   head;
  logic                       bound_in_ready;
  enc_bound_t                 bound_in;

  // Copy tags and state
  logic       [MapCopies-1:0] tag_valid_q;
  profile_t   [MapCopies-1:0] tag_profile_q;
  gen_t       [MapCopies-1:0] tag_gen_q;
  users_t     [MapCopies-1:0] users_q;
  logic       [MapCopies-1:0] filling_q;
  block_col_t [MapCopies-1:0] loaded_q;
  copy_t                      recent_q;

  // Fetch in progress
  logic                       req_valid_q;
  logic                       fetch_active_q;
  copy_t                      fetch_copy_q;
  profile_t                   req_profile_q;

  // Copy choice for the head job
  logic       [MapCopies-1:0] match;
  logic       [MapCopies-1:0] free;
  logic                       hit;
  copy_t                      hit_copy;
  copy_t                      victim;
  logic                       can_fetch;
  logic                       take_job;
  copy_t                      take_copy;
  logic                       start_fetch;
  logic                       beat_fire;
  logic                       rd_release;

  ks_fifo #(
      .WIDTH($bits(enc_job_t)),
      .DEPTH(JOB_DEPTH)
  ) u_job_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (job_valid_i),
      .in_ready_o (job_ready_o),
      .in_data_i  (job_i),
      .out_valid_o(head_valid),
      .out_ready_i(head_pop),
      .out_data_o (head),
      /* verilator lint_off PINCONNECTEMPTY */
      // Fill level not needed
      .count_o    ()
      /* verilator lint_on PINCONNECTEMPTY */
  );

  // Look for a copy of the head job's map
  for (genvar k = 0; k < MapCopies; k++) begin : g_match
    assign match[k] = tag_valid_q[k] && tag_profile_q[k] == head.profile &&
        tag_gen_q[k] == head.gen;
    assign free[k] = users_q[k] == '0;
  end

  assign hit = |match;
  assign hit_copy = copy_t'(match[1]);

  // Refill a copy not in use, an empty one first, else the one bound
  // longer ago
  always_comb begin
    if (free[0] && free[1]) begin
      if (tag_valid_q[0] != tag_valid_q[1]) begin
        victim = copy_t'(tag_valid_q[0]);
      end else begin
        victim = ~recent_q;
      end
    end else begin
      victim = copy_t'(free[1]);
    end
  end

  assign can_fetch = !fetch_active_q && |free;
  assign take_job = head_valid && bound_in_ready && (hit || can_fetch);
  assign take_copy = hit ? hit_copy : victim;
  assign start_fetch = take_job && !hit;
  assign head_pop = take_job;
  assign bound_in = '{copy: take_copy, job: head};

  ks_fifo #(
      .WIDTH($bits(enc_bound_t)),
      .DEPTH(BOUND_DEPTH)
  ) u_bound_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (take_job),
      .in_ready_o (bound_in_ready),
      .in_data_i  (bound_in),
      .out_valid_o(bound_valid_o),
      .out_ready_i(bound_ready_i),
      .out_data_o (bound_o),
      /* verilator lint_off PINCONNECTEMPTY */
      // Fill level not needed
      .count_o    ()
      /* verilator lint_on PINCONNECTEMPTY */
  );

  assign beat_fire  = map_valid_i && map_ready_o;
  assign rd_release = rd_valid_i && rd_last_i;

  // Tags, uses and fill of each copy
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tag_valid_q <= '0;
      tag_profile_q <= '0;
      tag_gen_q <= '0;
      users_q <= '0;
      filling_q <= '0;
      loaded_q <= '0;
      recent_q <= '0;
    end else begin
      for (int k = 0; k < MapCopies; k++) begin
        users_q[k] <= users_q[k] + users_t'(take_job && take_copy == copy_t'(k)) -
            users_t'(rd_release && rd_copy_i == copy_t'(k));

        // Drop copies of a profile being reloaded, also one still filling
        if (inval_valid_i && tag_profile_q[k] == inval_profile_i) begin
          tag_valid_q[k] <= 1'b0;
        end

        if (start_fetch && victim == copy_t'(k)) begin
          tag_valid_q[k] <= !(inval_valid_i && inval_profile_i == head.profile);
          tag_profile_q[k] <= head.profile;
          tag_gen_q[k] <= head.gen;
          filling_q[k] <= 1'b1;
          loaded_q[k] <= '0;
        end else if (beat_fire && fetch_copy_q == copy_t'(k)) begin
          loaded_q[k] <= map_i.col + 1'b1;
          if (map_i.last) begin
            filling_q[k] <= 1'b0;
          end
        end
      end
      if (take_job) begin
        recent_q <= take_copy;
      end
    end
  end

  // Fetch request and beat intake
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      req_valid_q <= 1'b0;
      fetch_active_q <= 1'b0;
      fetch_copy_q <= '0;
      req_profile_q <= '0;
    end else begin
      if (start_fetch) begin
        req_valid_q <= 1'b1;
        fetch_active_q <= 1'b1;
        fetch_copy_q <= victim;
        req_profile_q <= head.profile;
      end else begin
        if (map_req_valid_o && map_req_ready_i) begin
          req_valid_q <= 1'b0;
        end
        if (beat_fire && map_i.last) begin
          fetch_active_q <= 1'b0;
        end
      end
    end
  end

  assign map_req_valid_o = req_valid_q;
  assign map_req_profile_o = req_profile_q;
  assign map_ready_o = fetch_active_q && !req_valid_q;

  // Copy RAM, one word per block column
  logic [MapAddrW-1:0] waddr;
  logic [MapAddrW-1:0] raddr;

  assign waddr = fetch_copy_q != '0 ? MapAddrW'(MaxCols) + MapAddrW'(map_i.col) :
      MapAddrW'(map_i.col);
  assign raddr = rd_copy_i != '0 ? MapAddrW'(MaxCols) + MapAddrW'(rd_col_i) : MapAddrW'(rd_col_i);

  ks_ram_1r1w #(
      .WIDTH($bits(colmap_t)),
      .DEPTH(MapDepth)
  ) u_ram (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .we_i   (beat_fire),
      .waddr_i(waddr),
      .wdata_i(map_i.map),
      .re_i   (rd_valid_i),
      .raddr_i(raddr),
      .rdata_o(rd_data_o)
  );

  // A column may be read once its word has been written
  assign rd_allowed_o = !filling_q[rd_copy_i] || rd_col_i < loaded_q[rd_copy_i];

  // Check parameters
  `KS_ASSERT_INIT(g_copies_check, MapCopies == 2)

  // Check the fetch handshakes and the beats of each fetch
  `KS_ASSERT(map_req_stable_a, map_req_valid_o && !map_req_ready_i |=> map_req_valid_o && $stable
                               (map_req_profile_o))
  `KS_ASSERT(map_beat_stable_a, map_valid_i && !map_ready_o |=> map_valid_i && $stable(map_i))
  `KS_ASSERT(map_beat_expected_a, map_valid_i |-> fetch_active_q && !req_valid_q)
  `KS_ASSERT(map_beat_profile_a, beat_fire |-> map_i.profile == req_profile_q)
  `KS_ASSERT(map_beat_order_a, beat_fire |-> map_i.col == loaded_q[fetch_copy_q])
  `KS_ASSERT(map_beat_last_a, beat_fire |-> map_i.last == (map_i.col == map_i.geom.nb - 1'b1))
  `KS_ASSERT(map_beat_gen_a,
             beat_fire && tag_valid_q[fetch_copy_q] |-> map_i.gen == tag_gen_q[fetch_copy_q])
  `KS_ASSERT(map_beat_degree_a, beat_fire |-> 32'(map_i.map.degree) <= MaxRows)
  `KS_ASSERT(fetch_fills_a, fetch_active_q |-> filling_q[fetch_copy_q])

  // Check that a copy is refilled only without users, that no tag is held
  // twice, and that a read names a copy tagged with its job
  `KS_ASSERT(refill_unused_a, start_fetch |-> users_q[victim] == '0)
  `KS_ASSERT(one_fetch_a, start_fetch |-> !fetch_active_q)
  `KS_ASSERT(match_onehot_a, head_valid |-> $onehot0(match))
  `KS_ASSERT(users_bound_a, 32'(users_q[0]) + 32'(users_q[1]) <= JOB_DEPTH + BOUND_DEPTH + 2)
  `KS_ASSERT(release_used_a, rd_release |-> users_q[rd_copy_i] != '0)
  `KS_ASSERT(read_used_a, rd_valid_i |-> users_q[rd_copy_i] != '0)
  `KS_ASSERT(read_loaded_a, rd_valid_i |-> rd_allowed_o)
  `KS_ASSERT(
      read_tag_a,
      rd_valid_i |-> tag_profile_q[rd_copy_i] == rd_profile_i && tag_gen_q[rd_copy_i] == rd_gen_i)
  `KS_ASSERT(read_not_written_a,
             rd_valid_i && beat_fire |-> rd_copy_i != fetch_copy_q || rd_col_i != map_i.col)

  // Check the job handshake
  `KS_ASSERT(job_stable_a, job_valid_i && !job_ready_o |=> job_valid_i && $stable(job_i))
  `KS_ASSERT_KNOWN(job_ready_known_a, job_ready_o)
  `KS_ASSERT_KNOWN(map_req_valid_known_a, map_req_valid_o)
  `KS_ASSERT_KNOWN(map_ready_known_a, map_ready_o)

  // Cover both copies valid with different profiles
  `KS_COVER(two_profiles_c, &tag_valid_q && tag_profile_q[0] != tag_profile_q[1])
  `KS_COVER(hit_other_c, take_job && hit && hit_copy != recent_q)
  `KS_COVER(refill_c, start_fetch && tag_valid_q[victim])

endmodule
