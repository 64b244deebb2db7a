// Hard decoder

`include "ks_assert.svh"

module ks_hard_dec
  import ks_pkg::*;
#(
    parameter int unsigned LANES = 256
) (
    input logic clk_i,
    input logic rst_ni,

    input logic [  IterW-1:0]              max_iter_i,
    input logic [MaxRows-1:0][ThreshW-1:0] thresh_i,

    input  logic       disp_valid_i,
    output logic       disp_ready_o,
    input  hard_disp_t disp_i,

    output logic         map_req_valid_o,
    input  logic         map_req_ready_i,
    output profile_t     map_req_profile_o,
    input  logic         inval_valid_i,
    input  profile_t     inval_profile_i,
    input  logic         map_valid_i,
    output logic         map_ready_o,
    input  colmap_beat_t map_i,

    output logic      rd_req_valid_o,
    input  logic      rd_req_ready_i,
    output stg_read_t rd_req_o,
    input  logic      rd_data_valid_i,
    input  beat_t     rd_data_i,

    output logic  free_valid_o,
    input  logic  free_ready_i,
    output slot_t free_slot_o,

    output logic         res_valid_o,
    input  logic         res_ready_i,
    output hard_result_t res_o,

    output logic          pay_valid_o,
    input  logic          pay_ready_i,
    output payload_beat_t pay_o
);

  localparam int unsigned ColAddrW = $clog2(MaxCols);
  localparam int unsigned ColCountW = $clog2(MaxCols + 1);
  localparam int unsigned ZUnitsW = $clog2(BeatW / 16 + 1);
  localparam int unsigned Sets = 2;
  localparam int unsigned Circ = MaxCircPerCol;

  typedef enum logic [1:0] {
    SetIdle,
    SetLoading,
    SetReady,
    SetDecoding
  } set_state_e;

  // Frame held by a set between load and decode
  typedef struct packed {
    ctx_t                     ctx;
    geom_t                    geom;
    logic [1:0]               groups;
    logic [BlockColW-1:0]     kb;
    logic [ZUnitsW-1:0]       zu;
    logic [PayloadBytesW-1:0] bytes;
    logic                     init_zero;
    logic [SyndW-1:0]         init_weight;
  } frame_t;

  // Result waiting for the result port, with what its payload needs
  typedef struct packed {
    hard_result_t             res;
    logic                     set;
    logic [BlockColW-1:0]     kb;
    logic [ZUnitsW-1:0]       zu;
    logic [PayloadBytesW-1:0] bytes;
    logic                     from_channel;
  } result_t;

  typedef struct packed {
    logic                     set;
    ctx_t                     ctx;
    logic [BlockColW-1:0]     kb;
    logic [ZUnitsW-1:0]       zu;
    logic [PayloadBytesW-1:0] bytes;
    logic                     from_channel;
  } unload_t;

  set_state_e [Sets-1:0] set_state_q;
  logic [Sets-1:0] x_busy_q;
  logic [Sets-1:0] y_busy_q;
  frame_t [Sets-1:0] frame_q;

  logic load_ptr_q;
  logic dec_ptr_q;
  logic load_set_q;
  logic dec_set_q;
  logic unl_set_q;
  logic unl_from_channel_q;

  // Dispatch and loading

  logic disp_ready_q;
  logic accept;
  logic load_start_q;
  slot_t disp_slot_q;
  profile_t disp_profile_q;
  gen_t disp_gen_q;
  logic load_busy;
  logic load_done;
  logic [SyndW-1:0] load_weight;

  logic geom_valid;
  geom_t geom;
  logic [ColCountW-1:0] map_cols;
  logic map_done;
  logic [1:0] map_groups;
  logic map_we;
  logic map_wset;
  logic [ColAddrW-1:0] map_waddr;
  colmap_t map_wdata;

  assign accept = disp_valid_i && disp_ready_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      disp_ready_q <= 1'b0;
      load_start_q <= 1'b0;
      load_ptr_q   <= 1'b0;
      load_set_q   <= 1'b0;
    end else begin
      disp_ready_q <= !accept && !load_start_q && !load_busy &&
          set_state_q[load_ptr_q] == SetIdle && !y_busy_q[load_ptr_q];
      load_start_q <= accept;
      if (accept) begin
        load_ptr_q <= !load_ptr_q;
        load_set_q <= load_ptr_q;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (accept) begin
      disp_slot_q <= disp_i.slot;
      disp_profile_q <= disp_i.profile;
      disp_gen_q <= disp_i.gen;
    end
  end

  assign disp_ready_o = disp_ready_q;

  ks_hard_dec_map u_map (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .start_i          (load_start_q),
      .set_i            (load_set_q),
      .profile_i        (disp_profile_q),
      .gen_i            (disp_gen_q),
      .geom_valid_o     (geom_valid),
      .geom_o           (geom),
      .cols_o           (map_cols),
      .done_o           (map_done),
      .groups_o         (map_groups),
      .map_req_valid_o  (map_req_valid_o),
      .map_req_ready_i  (map_req_ready_i),
      .map_req_profile_o(map_req_profile_o),
      .inval_valid_i    (inval_valid_i),
      .inval_profile_i  (inval_profile_i),
      .map_valid_i      (map_valid_i),
      .map_ready_o      (map_ready_o),
      .map_i            (map_i),
      .we_o             (map_we),
      .wset_o           (map_wset),
      .waddr_o          (map_waddr),
      .wdata_o          (map_wdata)
  );

  // Loader side of the set ports
  logic ld_y_we;
  logic [ColAddrW-1:0] ld_y_waddr;
  logic [LANES-1:0] ld_y_wdata;
  logic ld_y_re;
  logic [ColAddrW-1:0] ld_y_raddr;
  logic ld_map_re;
  logic [ColAddrW-1:0] ld_map_raddr;
  logic ld_clear;
  logic [Circ-1:0] ld_xor_en;
  block_row_t [Circ-1:0] ld_xor_row;
  logic [Circ-1:0][LANES-1:0] ld_xor_data;

  logic [Sets-1:0][LANES-1:0] y_rdata;
  logic [Sets-1:0][LANES-1:0] x_rdata;
  colmap_t [Sets-1:0] map_rdata;
  logic [Sets-1:0][MaxRows-1:0][LANES-1:0] synd;

  ks_hard_dec_load #(
      .LANES(LANES)
  ) u_load (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .start_i        (load_start_q),
      .slot_i         (disp_slot_q),
      .busy_o         (load_busy),
      .done_o         (load_done),
      .weight_o       (load_weight),
      .geom_valid_i   (geom_valid),
      .geom_i         (geom),
      .map_cols_i     (map_cols),
      .rd_req_valid_o (rd_req_valid_o),
      .rd_req_ready_i (rd_req_ready_i),
      .rd_req_o       (rd_req_o),
      .rd_data_valid_i(rd_data_valid_i),
      .rd_data_i      (rd_data_i),
      .free_valid_o   (free_valid_o),
      .free_ready_i   (free_ready_i),
      .free_slot_o    (free_slot_o),
      .y_we_o         (ld_y_we),
      .y_waddr_o      (ld_y_waddr),
      .y_wdata_o      (ld_y_wdata),
      .y_re_o         (ld_y_re),
      .y_raddr_o      (ld_y_raddr),
      .y_rdata_i      (y_rdata[load_set_q]),
      .map_re_o       (ld_map_re),
      .map_raddr_o    (ld_map_raddr),
      .map_rdata_i    (map_rdata[load_set_q]),
      .synd_clear_o   (ld_clear),
      .synd_xor_en_o  (ld_xor_en),
      .synd_xor_row_o (ld_xor_row),
      .synd_xor_data_o(ld_xor_data),
      .synd_i         (synd[load_set_q])
  );

  // Decoding

  logic core_start_q;
  logic core_busy;
  logic core_map_re;
  logic [ColAddrW-1:0] core_map_raddr;
  logic core_bits_re;
  logic [ColAddrW-1:0] core_bits_raddr;
  logic core_x_we;
  logic [ColAddrW-1:0] core_x_waddr;
  logic [LANES-1:0] core_x_wdata;
  logic core_fold;
  logic [MaxRows-1:0][LANES-1:0] core_delta;
  logic core_done_valid;
  logic core_done_ready;
  logic core_converged;
  logic [IterW-1:0] core_iterations;
  logic [CorrW-1:0] core_corrected;
  logic [SyndW-1:0] core_final_weight;
  logic core_done;
  frame_t dec_frame;

  assign dec_frame = frame_q[dec_set_q];
  assign core_done = core_done_valid && core_done_ready;

  // Start the next set in order once it is loaded and its previous payload is out
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      core_start_q <= 1'b0;
      dec_ptr_q <= 1'b0;
      dec_set_q <= 1'b0;
    end else begin
      core_start_q <= 1'b0;
      if (!core_busy && !core_start_q && set_state_q[dec_ptr_q] == SetReady &&
          !x_busy_q[dec_ptr_q]) begin
        core_start_q <= 1'b1;
        dec_ptr_q <= !dec_ptr_q;
        dec_set_q <= dec_ptr_q;
      end
    end
  end

  ks_hard_dec_core #(
      .LANES(LANES)
  ) u_core (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .start_i       (core_start_q),
      .busy_o        (core_busy),
      .z_i           (dec_frame.geom.z),
      .nb_i          (dec_frame.geom.nb),
      .groups_i      (dec_frame.groups),
      .init_zero_i   (dec_frame.init_zero),
      .init_weight_i (dec_frame.init_weight),
      .max_iter_i    (max_iter_i),
      .thresh_i      (thresh_i),
      .map_re_o      (core_map_re),
      .map_raddr_o   (core_map_raddr),
      .map_rdata_i   (map_rdata[dec_set_q]),
      .bits_re_o     (core_bits_re),
      .bits_raddr_o  (core_bits_raddr),
      .x_rdata_i     (x_rdata[dec_set_q]),
      .y_rdata_i     (y_rdata[dec_set_q]),
      .x_we_o        (core_x_we),
      .x_waddr_o     (core_x_waddr),
      .x_wdata_o     (core_x_wdata),
      .synd_i        (synd[dec_set_q]),
      .fold_o        (core_fold),
      .delta_o       (core_delta),
      .done_valid_o  (core_done_valid),
      .done_ready_i  (core_done_ready),
      .converged_o   (core_converged),
      .iterations_o  (core_iterations),
      .corrected_o   (core_corrected),
      .final_weight_o(core_final_weight)
  );

  // Results and payloads

  result_t res_in;
  result_t res_head;
  logic res_in_ready;
  logic res_pop;
  logic [1:0] res_count;
  logic [1:0] job_count;
  unload_t job_in;
  unload_t job_head;
  logic job_in_ready;
  logic job_valid;
  logic job_take;
  logic unl_busy;
  logic unl_done;
  logic unl_re;
  logic [ColAddrW-1:0] unl_raddr;
  logic unl_from_channel;

  assign core_done_ready  = res_in_ready;

  // A frame that converged without an iteration never wrote its current bits
  assign unl_from_channel = core_iterations == '0;

  always_comb begin
    res_in = '0;
    res_in.res.ctx = dec_frame.ctx;
    res_in.res.converged = core_converged;
    res_in.res.iterations = core_iterations;
    res_in.res.corrected = core_corrected;
    res_in.res.initial_weight = dec_frame.init_weight;
    res_in.res.final_weight = core_final_weight;
    res_in.set = dec_set_q;
    res_in.kb = dec_frame.kb;
    res_in.zu = dec_frame.zu;
    res_in.bytes = dec_frame.bytes;
    res_in.from_channel = unl_from_channel;
  end

  ks_fifo #(
      .WIDTH($bits(result_t)),
      .DEPTH(2)
  ) u_results (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (core_done_valid),
      .in_ready_o (res_in_ready),
      .in_data_i  (res_in),
      .out_valid_o(res_valid_o),
      .out_ready_i(res_ready_i),
      .out_data_o (res_head),
      .count_o    (res_count)
  );

  assign res_o = res_head.res;
  assign res_pop = res_valid_o && res_ready_i;

  // Queue the payload only after its result has left
  assign job_in = '{
          set: res_head.set,
          ctx: res_head.res.ctx,
          kb: res_head.kb,
          zu: res_head.zu,
          bytes: res_head.bytes,
          from_channel: res_head.from_channel
      };

  ks_fifo #(
      .WIDTH($bits(unload_t)),
      .DEPTH(2)
  ) u_jobs (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (res_pop && res_head.res.converged),
      .in_ready_o (job_in_ready),
      .in_data_i  (job_in),
      .out_valid_o(job_valid),
      .out_ready_i(job_take),
      .out_data_o (job_head),
      .count_o    (job_count)
  );

  ks_hard_dec_unload #(
      .LANES(LANES)
  ) u_unload (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .job_valid_i(job_valid),
      .job_ready_o(job_take),
      .job_ctx_i  (job_head.ctx),
      .job_kb_i   (job_head.kb),
      .job_zu_i   (job_head.zu),
      .job_bytes_i(job_head.bytes),
      .busy_o     (unl_busy),
      .done_o     (unl_done),
      .re_o       (unl_re),
      .raddr_o    (unl_raddr),
      .rdata_i    (unl_from_channel_q ? y_rdata[unl_set_q] : x_rdata[unl_set_q]),
      .pay_valid_o(pay_valid_o),
      .pay_ready_i(pay_ready_i),
      .pay_o      (pay_o)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      unl_set_q <= 1'b0;
      unl_from_channel_q <= 1'b0;
    end else if (job_valid && job_take) begin
      unl_set_q <= job_head.set;
      unl_from_channel_q <= job_head.from_channel;
    end
  end

  // Set ownership

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      set_state_q <= {Sets{SetIdle}};
      x_busy_q <= '0;
      y_busy_q <= '0;
    end else begin
      if (accept) begin
        set_state_q[load_ptr_q] <= SetLoading;
      end
      if (load_done) begin
        set_state_q[load_set_q] <= SetReady;
      end
      if (core_start_q) begin
        set_state_q[dec_set_q] <= SetDecoding;
      end
      if (core_done) begin
        set_state_q[dec_set_q] <= SetIdle;
        if (core_converged) begin
          x_busy_q[dec_set_q] <= !unl_from_channel;
          y_busy_q[dec_set_q] <= unl_from_channel;
        end
      end
      if (unl_done) begin
        x_busy_q[unl_set_q] <= 1'b0;
        y_busy_q[unl_set_q] <= 1'b0;
      end
    end
  end

  // Record the frame as the dispatch arrives and as the load ends
  always_ff @(posedge clk_i) begin
    if (accept) begin
      frame_q[load_ptr_q].ctx <= disp_i.ctx;
    end
    if (load_done) begin
      frame_q[load_set_q].geom <= geom;
      frame_q[load_set_q].groups <= map_groups;
      frame_q[load_set_q].kb <= geom.nb - BlockColW'(geom.mb);
      frame_q[load_set_q].zu <= ZUnitsW'(geom.z >> 4);
      frame_q[load_set_q].bytes <=
          PayloadBytesW'(geom.nb - BlockColW'(geom.mb)) * PayloadBytesW'(geom.z >> 3);
      frame_q[load_set_q].init_zero <= load_weight == '0;
      frame_q[load_set_q].init_weight <= load_weight;
    end
  end

  // Set ports

  for (genvar s = 0; s < Sets; s++) begin : g_set
    logic is_load;
    logic is_dec;
    logic is_unl;
    logic load_y_read;
    logic load_map_read;
    logic dec_bits_read;
    logic dec_map_read;
    logic unl_y_read;
    logic unl_x_read;
    logic y_re;
    logic [ColAddrW-1:0] y_raddr;
    logic x_re;
    logic [ColAddrW-1:0] x_raddr;
    logic map_re;
    logic [ColAddrW-1:0] map_raddr;

    assign is_load = load_set_q == 1'(s);
    assign is_dec = dec_set_q == 1'(s);
    assign is_unl = unl_set_q == 1'(s);
    assign load_y_read = is_load && ld_y_re;
    assign load_map_read = is_load && ld_map_re;
    assign dec_bits_read = is_dec && core_bits_re;
    assign dec_map_read = is_dec && core_map_re;
    assign unl_y_read = is_unl && unl_from_channel_q && unl_re;
    assign unl_x_read = is_unl && !unl_from_channel_q && unl_re;

    // Route each read port to its one user
    always_comb begin
      y_re = load_y_read || dec_bits_read || unl_y_read;
      y_raddr = ld_y_raddr;
      if (dec_bits_read) begin
        y_raddr = core_bits_raddr;
      end else if (unl_y_read) begin
        y_raddr = unl_raddr;
      end

      x_re = dec_bits_read || unl_x_read;
      x_raddr = unl_x_read ? unl_raddr : core_bits_raddr;

      map_re = load_map_read || dec_map_read;
      map_raddr = dec_map_read ? core_map_raddr : ld_map_raddr;
    end

    ks_hard_dec_set #(
        .LANES    (LANES),
        .XOR_PORTS(Circ)
    ) u_set (
        .clk_i           (clk_i),
        .rst_ni          (rst_ni),
        .y_we_i          (is_load && ld_y_we),
        .y_waddr_i       (ld_y_waddr),
        .y_wdata_i       (ld_y_wdata),
        .y_re_i          (y_re),
        .y_raddr_i       (y_raddr),
        .y_rdata_o       (y_rdata[s]),
        .x_we_i          (is_dec && core_x_we),
        .x_waddr_i       (core_x_waddr),
        .x_wdata_i       (core_x_wdata),
        .x_re_i          (x_re),
        .x_raddr_i       (x_raddr),
        .x_rdata_o       (x_rdata[s]),
        .map_we_i        (map_we && map_wset == 1'(s)),
        .map_waddr_i     (map_waddr),
        .map_wdata_i     (map_wdata),
        .map_re_i        (map_re),
        .map_raddr_i     (map_raddr),
        .map_rdata_o     (map_rdata[s]),
        .synd_clear_i    (is_load && ld_clear),
        .synd_xor_en_i   (is_load ? ld_xor_en : '0),
        .synd_xor_row_i  (ld_xor_row),
        .synd_xor_data_i (ld_xor_data),
        .synd_fold_i     (is_dec && core_fold),
        .synd_fold_data_i(core_delta),
        .synd_o          (synd[s])
    );

    // Each port of the set has one user at a time
    `KS_ASSERT(y_read_one_user_a, $onehot0({load_y_read, dec_bits_read, unl_y_read}))
    `KS_ASSERT(x_read_one_user_a, $onehot0({dec_bits_read, unl_x_read}))
    `KS_ASSERT(map_read_one_user_a, $onehot0({load_map_read, dec_map_read}))
  end

  // Checks

  // Handshakes
  `KS_ASSERT(disp_stable_a, disp_valid_i && !disp_ready_o |=> disp_valid_i && $stable(disp_i))
  `KS_ASSERT(res_stable_a, res_valid_o && !res_ready_i |=> res_valid_o && $stable(res_o))
  `KS_ASSERT(job_space_a, res_pop && res_head.res.converged |-> job_in_ready)
  `KS_ASSERT(job_bound_a, 32'(job_count) + 32'(unl_busy) <= Sets)
  `KS_ASSERT(result_bound_a, 32'(res_count) <= Sets)
  `KS_ASSERT(map_ready_for_core_a, load_done |-> map_done)

  // Each set belongs to the loader, the core or nobody, and the unloader reads
  // only bits that nobody writes
  `KS_ASSERT(load_owns_set_a, load_busy |-> set_state_q[load_set_q] == SetLoading)
  `KS_ASSERT(core_owns_set_a, core_busy |-> set_state_q[dec_set_q] == SetDecoding)
  `KS_ASSERT(one_loading_a, !(set_state_q[0] == SetLoading && set_state_q[1] == SetLoading))
  `KS_ASSERT(one_decoding_a, !(set_state_q[0] == SetDecoding && set_state_q[1] == SetDecoding))
  `KS_ASSERT(unload_not_decoding_a, unl_busy |-> set_state_q[unl_set_q] != SetDecoding)
  `KS_ASSERT(unload_channel_kept_a,
             unl_busy && unl_from_channel_q |-> set_state_q[unl_set_q] == SetIdle)
  `KS_ASSERT(unload_flag_held_a, unl_busy |-> x_busy_q[unl_set_q] || y_busy_q[unl_set_q])
  `KS_ASSERT(load_channel_free_a, accept |-> !y_busy_q[load_ptr_q])
  `KS_ASSERT(decode_current_free_a, core_start_q |-> !x_busy_q[dec_set_q])

  // A result carries a zero final weight exactly when it converged
  `KS_ASSERT(converged_weight_a, res_valid_o |-> res_o.converged == (res_o.final_weight == '0))

  // The lanes hold the frame
  `KS_ASSERT(z_fits_a, load_done |-> geom.z <= z_t'(LANES))

  `KS_ASSERT_INIT(g_lanes_check, LANES % 16 == 0 && LANES >= 32 && LANES <= MaxZ)

endmodule
