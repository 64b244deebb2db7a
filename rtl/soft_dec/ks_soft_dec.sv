// Soft decoder

`include "ks_assert.svh"

module ks_soft_dec
  import ks_pkg::*;
  import ks_soft_dec_pkg::*;
#(
    parameter int unsigned LANES = 128,
    parameter int unsigned MAX_Z = 256
) (
    input logic clk_i,
    input logic rst_ni,

    input soft_cfg_t cfg_i,

    input  logic       disp_valid_i,
    output logic       disp_ready_o,
    input  soft_disp_t disp_i,

    output logic       list_req_valid_o,
    input  logic       list_req_ready_i,
    output profile_t   list_req_profile_o,
    input  logic       list_valid_i,
    output logic       list_ready_o,
    input  circ_beat_t list_i,
    input  logic       inval_valid_i,
    input  profile_t   inval_profile_i,

    output logic     llr_req_valid_o,
    input  logic     llr_req_ready_i,
    output llr_key_t llr_req_o,
    input  logic     llr_rsp_valid_i,
    input  llr_set_t llr_rsp_i,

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
    output soft_result_t res_o,

    output logic          pay_valid_o,
    input  logic          pay_ready_i,
    output payload_beat_t pay_o,

    // Payload credit, looked at only before a converged frame's first beat
    input logic pay_credit_i
);

  localparam int unsigned MaxSplit = max_split(MAX_Z, LANES);
  localparam int unsigned WordW = MaxSplit > 1 ? $clog2(MaxSplit) : 1;
  localparam int unsigned AppDepth = MaxCols << WordW;
  localparam int unsigned AppAddrW = $clog2(AppDepth);
  localparam int unsigned FifoDepth = 160;
  localparam int unsigned EntryW = $bits(update_t) + LANES * (AppW + 1);
  localparam int unsigned FifoCountW = $clog2(FifoDepth + 1);
  localparam int unsigned LaneZW = $clog2(LANES + 1);
  localparam int unsigned CountW = $clog2(LANES + 1);

  typedef enum logic [2:0] {
    StIdle,
    StFetch,
    StLoad,
    StDecode,
    StDrain,
    StSyndrome,
    StResult,
    StUnload
  } state_e;

  state_e state_q;
  soft_disp_t disp_q;
  soft_cfg_t cfg_q;
  logic disp_ready_q;
  logic accept;
  logic fetch_start_q;

  // Frame geometry from the list copy
  logic list_ready;
  geom_t geom;
  logic [2:0] split;
  logic [WidthW-1:0] width;
  logic [MaxRows-1:0][CircAddrW-1:0] row_start;
  logic [MaxRows-1:0][DegW-1:0] row_degree;
  logic [ZUnitsW-1:0] zu;
  logic [BlockColW-1:0] kb_q;
  logic [PayloadBytesW-1:0] bytes_q;
  logic [LANES-1:0] lane_mask_q;
  logic [LaneZW-1:0] width_q;

  // Unit handshakes
  logic load_start;
  logic load_busy;
  logic load_done;
  logic load_count_valid;
  logic [CountW-1:0] load_count;
  logic core_start;
  logic seq_syndrome;
  logic seq_busy;
  logic flush_q;
  logic read_busy;
  logic write_busy;
  logic write_settled;
  logic synd_done;
  logic [SyndW-1:0] synd_weight;
  logic verdict_valid;
  logic verdict_clean;
  logic [IterW-1:0] verdict_iter;
  logic delta_valid;
  logic [CountW-1:0] delta_away;
  logic [CountW-1:0] delta_back;
  logic pay_start;
  logic pay_done;
  logic unload_busy;
  logic [FifoCountW-1:0] fifo_count;
  logic idle_core;

  // Frame outcome
  logic loaded_q;
  logic converged_q;
  logic stop_clean_q;
  logic synd_seen_q;
  logic [IterW-1:0] iterations_q;
  logic [SyndW-1:0] final_weight_q;
  logic [CorrW-1:0] corrected_q;
  logic res_valid_q;
  logic res_take;
  logic pay_wait_q;
  logic llr_req_valid_q;
  logic llr_wait_q;
  logic llr_got_q;
  llr_set_t llr_q;

  assign accept = disp_valid_i && disp_ready_q;
  assign zu = ZUnitsW'(geom.z >> 4);
  assign idle_core = !seq_busy && !read_busy && !write_busy && fifo_count == '0;

  // Decoding starts once the frame is loaded and the previous frame's
  // discarded work has drained. With an iteration limit of 0 only the
  // syndrome pass runs.
  assign load_start = state_q == StFetch && list_ready && llr_got_q;
  assign core_start = state_q == StLoad && loaded_q && idle_core && !flush_q;
  assign seq_syndrome = cfg_q.max_iter == '0;
  assign res_take = state_q == StResult && res_ready_i;
  assign pay_start = pay_credit_i && ((res_take && converged_q) || pay_wait_q);

  // Frame sequence
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= StIdle;
      disp_ready_q <= 1'b0;
      fetch_start_q <= 1'b0;
      flush_q <= 1'b0;
      loaded_q <= 1'b0;
      converged_q <= 1'b0;
      stop_clean_q <= 1'b0;
      synd_seen_q <= 1'b0;
      iterations_q <= '0;
      final_weight_q <= '0;
      corrected_q <= '0;
      res_valid_q <= 1'b0;
      pay_wait_q <= 1'b0;
      llr_req_valid_q <= 1'b0;
      llr_wait_q <= 1'b0;
      llr_got_q <= 1'b0;
      width_q <= '0;
    end else begin
      disp_ready_q  <= state_q == StIdle && !accept && !load_busy && !unload_busy;
      fetch_start_q <= accept;
      if (load_start) begin
        width_q <= LaneZW'(width);
      end
      if (llr_req_valid_q && llr_req_ready_i) begin
        llr_req_valid_q <= 1'b0;
        llr_wait_q <= 1'b1;
      end
      if (llr_wait_q && llr_rsp_valid_i) begin
        llr_wait_q <= 1'b0;
        llr_got_q  <= 1'b1;
      end

      // Discarded work drains in the background after an early stop
      if (flush_q && idle_core) begin
        flush_q <= 1'b0;
      end

      // Corrected count: channel decisions at load, then every flip
      if (load_start) begin
        corrected_q <= '0;
      end else if (load_count_valid) begin
        corrected_q <= corrected_q + CorrW'(load_count);
      end else if (delta_valid) begin
        corrected_q <= corrected_q + CorrW'(delta_away) - CorrW'(delta_back);
      end

      if (core_start) begin
        synd_seen_q <= 1'b0;
      end else if (synd_done) begin
        synd_seen_q <= 1'b1;
      end

      unique case (state_q)
        StIdle: begin
          if (accept) begin
            state_q <= StFetch;
            llr_req_valid_q <= 1'b1;
            llr_got_q <= 1'b0;
            loaded_q <= 1'b0;
            converged_q <= 1'b0;
            stop_clean_q <= 1'b0;
            iterations_q <= '0;
            final_weight_q <= '0;
          end
        end
        StFetch: begin
          if (load_start) begin
            state_q <= StLoad;
          end
        end
        StLoad: begin
          if (load_done) begin
            loaded_q <= 1'b1;
          end
          if (core_start) begin
            state_q <= seq_syndrome ? StSyndrome : StDecode;
          end
        end
        StDecode: begin
          if (verdict_valid && verdict_clean) begin
            state_q <= StDrain;
            iterations_q <= verdict_iter;
            converged_q <= 1'b1;
            stop_clean_q <= 1'b1;
            flush_q <= 1'b1;
          end else if (verdict_valid && verdict_iter == cfg_q.max_iter) begin
            state_q <= StSyndrome;
            iterations_q <= verdict_iter;
          end
        end
        StDrain: begin
          if (write_settled) begin
            state_q <= StResult;
            res_valid_q <= 1'b1;
          end
        end
        StSyndrome: begin
          if (synd_seen_q && write_settled) begin
            state_q <= StResult;
            res_valid_q <= 1'b1;
            converged_q <= synd_weight == '0;
            final_weight_q <= synd_weight;
          end
        end
        StResult: begin
          if (res_ready_i) begin
            res_valid_q <= 1'b0;
            state_q <= converged_q ? StUnload : StIdle;
            pay_wait_q <= converged_q && !pay_credit_i;
          end
        end
        StUnload: begin
          if (pay_start) begin
            pay_wait_q <= 1'b0;
          end
          if (pay_done) begin
            state_q <= StIdle;
          end
        end
        default: state_q <= StIdle;
      endcase
    end
  end

  always_ff @(posedge clk_i) begin
    if (accept) begin
      disp_q <= disp_i;
      cfg_q  <= cfg_i;
    end
    if (llr_wait_q && llr_rsp_valid_i) begin
      llr_q <= llr_rsp_i;
    end
    if (load_start) begin
      kb_q <= geom.nb - BlockColW'(geom.mb);
      bytes_q <= PayloadBytesW'(geom.nb - BlockColW'(geom.mb)) * PayloadBytesW'(zu) *
          PayloadBytesW'(2);
      for (int j = 0; j < LANES; j++) begin
        lane_mask_q[j] <= 32'(j) < 32'(width);
      end
    end
  end

  assign disp_ready_o = disp_ready_q;
  assign llr_req_valid_o = llr_req_valid_q;
  assign llr_req_o = '{
          profile: disp_q.profile,
          page_type: disp_q.page_type,
          bucket: disp_q.bucket,
          seven: disp_q.strobes == StrobeW'(7)
      };

  // Circulant list copy

  logic list_re;
  logic [CircAddrW-1:0] list_raddr;
  circ_entry_t list_rdata;

  ks_soft_dec_list #(
      .LANES(LANES)
  ) u_list (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .start_i           (fetch_start_q),
      .profile_i         (disp_q.profile),
      .gen_i             (disp_q.gen),
      .ready_o           (list_ready),
      .geom_o            (geom),
      .split_o           (split),
      .width_o           (width),
      .row_start_o       (row_start),
      .row_degree_o      (row_degree),
      .list_req_valid_o  (list_req_valid_o),
      .list_req_ready_i  (list_req_ready_i),
      .list_req_profile_o(list_req_profile_o),
      .list_valid_i      (list_valid_i),
      .list_ready_o      (list_ready_o),
      .list_i            (list_i),
      .inval_valid_i     (inval_valid_i),
      .inval_profile_i   (inval_profile_i),
      .re_i              (list_re),
      .raddr_i           (list_raddr),
      .rdata_o           (list_rdata)
  );

  // Frame load

  logic load_app_we;
  logic [AppAddrW-1:0] load_app_waddr;
  logic [AppAddrW-1:0] load_app_next_waddr;
  logic [LANES-1:0][AppW-1:0] load_app_wdata;
  logic [LANES-1:0] load_hard_wdata;

  ks_soft_dec_load #(
      .LANES(LANES),
      .MAX_Z(MAX_Z)
  ) u_load (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .start_i         (load_start),
      .slots_i         (disp_q.slot),
      .seven_i         (disp_q.strobes == StrobeW'(7)),
      .llr_i           (llr_q),
      .nb_i            (geom.nb),
      .zu_i            (zu),
      .split_i         (split),
      .lane_mask_i     (lane_mask_q),
      .busy_o          (load_busy),
      .done_o          (load_done),
      .count_valid_o   (load_count_valid),
      .count_o         (load_count),
      .rd_req_valid_o  (rd_req_valid_o),
      .rd_req_ready_i  (rd_req_ready_i),
      .rd_req_o        (rd_req_o),
      .rd_data_valid_i (rd_data_valid_i),
      .rd_data_i       (rd_data_i),
      .free_valid_o    (free_valid_o),
      .free_ready_i    (free_ready_i),
      .free_slot_o     (free_slot_o),
      .app_we_o        (load_app_we),
      .app_waddr_o     (load_app_waddr),
      .app_next_waddr_o(load_app_next_waddr),
      .app_wdata_o     (load_app_wdata),
      .hard_wdata_o    (load_hard_wdata)
  );

  // Edge sequencer

  logic  edge_valid;
  logic  edge_ready;
  edge_t edge_head;
  // Only the word address of the next head is used
  /* verilator lint_off UNUSEDSIGNAL */
  edge_t edge_next;
  /* verilator lint_on UNUSEDSIGNAL */

  ks_soft_dec_seq u_seq (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .start_i     (core_start),
      .syndrome_i  (seq_syndrome),
      .max_iter_i  (cfg_q.max_iter),
      .stop_i      (flush_q),
      .busy_o      (seq_busy),
      .mb_i        (geom.mb),
      .split_i     (split),
      .width_i     (width),
      .row_start_i (row_start),
      .row_degree_i(row_degree),
      .re_o        (list_re),
      .raddr_o     (list_raddr),
      .rdata_i     (list_rdata),
      .edge_valid_o(edge_valid),
      .edge_ready_i(edge_ready),
      .edge_o      (edge_head),
      .edge_next_o (edge_next)
  );

  // Phase one, edge FIFO and phase two

  logic read_app_re;
  logic [AppAddrW-1:0] read_app_raddr;
  logic read_hard_re;
  logic [AppAddrW-1:0] read_hard_raddr;
  logic [LANES-1:0] decision_rdata;
  logic [LANES-1:0][AppW-1:0] app_rdata;
  logic fifo_push;
  logic fifo_room;
  logic [EntryW-1:0] fifo_in;
  logic fifo_valid;
  logic fifo_pop;
  logic [EntryW-1:0] fifo_head;
  logic done_valid;
  logic done_ready;
  layer_t done_layer;
  row_minima_t [LANES-1:0] done_minima;
  logic check_we;
  logic [BlockRowW+WordW-1:0] check_waddr;
  check_t [LANES-1:0] check_wdata;
  logic write_app_we;
  logic [AppAddrW-1:0] write_app_waddr;
  logic [LANES-1:0][AppW-1:0] write_app_wdata;
  logic sign_we;
  logic [CircAddrW+WordW-1:0] sign_waddr;
  logic [LANES-1:0] sign_wdata;
  logic write_hard_re;
  logic [AppAddrW-1:0] write_hard_raddr;
  logic [LANES-1:0] hard_rdata;

  ks_soft_dec_read #(
      .LANES     (LANES),
      .MAX_Z     (MAX_Z),
      .FIFO_DEPTH(FifoDepth)
  ) u_read (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .start_i      (core_start),
      .flush_i      (flush_q),
      .width_i      (width_q),
      .lane_mask_i  (lane_mask_q),
      .edge_valid_i (edge_valid),
      .edge_ready_o (edge_ready),
      .edge_i       (edge_head),
      .app_re_o     (read_app_re),
      .app_raddr_o  (read_app_raddr),
      .app_rdata_i  (app_rdata),
      .hard_re_o    (read_hard_re),
      .hard_raddr_o (read_hard_raddr),
      .hard_rdata_i (decision_rdata),
      .fifo_push_o  (fifo_push),
      .fifo_data_o  (fifo_in),
      .fifo_pop_i   (fifo_pop),
      .done_valid_o (done_valid),
      .done_ready_i (done_ready),
      .done_layer_o (done_layer),
      .done_minima_o(done_minima),
      .check_we_i   (check_we),
      .check_waddr_i(check_waddr),
      .check_wdata_i(check_wdata),
      .clear_i      (write_app_we),
      .clear_addr_i (write_app_waddr),
      .clear_data_i (write_app_wdata),
      .sign_we_i    (sign_we),
      .sign_waddr_i (sign_waddr),
      .sign_wdata_i (sign_wdata),
      .synd_done_o  (synd_done),
      .synd_weight_o(synd_weight),
      .busy_o       (read_busy)
  );

  ks_fifo #(
      .WIDTH  (EntryW),
      .DEPTH  (FifoDepth),
      .USE_RAM(1'b1)
  ) u_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (fifo_push),
      .in_ready_o (fifo_room),
      .in_data_i  (fifo_in),
      .out_valid_o(fifo_valid),
      .out_ready_i(fifo_pop),
      .out_data_o (fifo_head),
      .count_o    (fifo_count)
  );

  ks_soft_dec_write #(
      .LANES(LANES),
      .MAX_Z(MAX_Z)
  ) u_write (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .start_i        (core_start),
      .discard_i      (flush_q),
      .norm_i         (cfg_q.norm),
      .width_i        (width_q),
      .lane_mask_i    (lane_mask_q),
      .fifo_valid_i   (fifo_valid),
      .fifo_pop_o     (fifo_pop),
      .fifo_data_i    (fifo_head),
      .done_valid_i   (done_valid),
      .done_ready_o   (done_ready),
      .done_layer_i   (done_layer),
      .done_minima_i  (done_minima),
      .check_we_o     (check_we),
      .check_waddr_o  (check_waddr),
      .check_wdata_o  (check_wdata),
      .app_we_o       (write_app_we),
      .app_waddr_o    (write_app_waddr),
      .app_wdata_o    (write_app_wdata),
      .sign_we_o      (sign_we),
      .sign_waddr_o   (sign_waddr),
      .sign_wdata_o   (sign_wdata),
      .hard_re_o      (write_hard_re),
      .hard_raddr_o   (write_hard_raddr),
      .hard_rdata_i   (hard_rdata),
      .delta_valid_o  (delta_valid),
      .delta_away_o   (delta_away),
      .delta_back_o   (delta_back),
      .verdict_valid_o(verdict_valid),
      .verdict_clean_o(verdict_clean),
      .verdict_iter_o (verdict_iter),
      .busy_o         (write_busy),
      .settled_o      (write_settled)
  );

  // Payload

  logic unload_re;
  logic [AppAddrW-1:0] unload_raddr;
  logic [AppAddrW-1:0] unload_next_raddr;
  logic [AppAddrW-1:0] unload_hard_raddr;

  ks_soft_dec_unload #(
      .LANES(LANES),
      .MAX_Z(MAX_Z)
  ) u_unload (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .pay_start_i (pay_start),
      .ctx_i       (disp_q.ctx),
      .kb_i        (kb_q),
      .zu_i        (zu),
      .split_i     (split),
      .lane_mask_i (lane_mask_q),
      .bytes_i     (bytes_q),
      .pay_done_o  (pay_done),
      .re_o        (unload_re),
      .app_raddr_o (unload_raddr),
      .next_raddr_o(unload_next_raddr),
      .app_rdata_i (app_rdata),
      .hard_raddr_o(unload_hard_raddr),
      .hard_rdata_i(decision_rdata),
      .pay_valid_o (pay_valid_o),
      .pay_ready_i (pay_ready_i),
      .pay_o       (pay_o),
      .busy_o      (unload_busy)
  );

  // APP, hard decisions and hard-read bits; load and unload never overlap
  // decoding. The decision copy gives the syndrome pass and the unload a
  // second word a cycle.
  //
  // The load and write-back ports are ORed, not selected, because a select
  // by the load write enable fans out to every data bit and misses timing.
  // This relies on each writer driving zero while it does not write and on
  // the two never writing in the same cycle. The hard-read port takes the
  // same OR of the load address and the write-back read address.
  //
  // The write address reaches every APP and decision macro, so it is
  // registered here from the addresses a cycle ahead and drives the macros
  // with no gate after the flop. The write-back reads the hard-read bits a
  // cycle ahead of its APP write at the same address. The APP read address
  // is registered in the same way, from the unload address or the edge
  // queue head of the next cycle.

  logic unload_phase;
  logic unload_next_phase;
  logic app_we;
  logic [AppAddrW-1:0] app_waddr_q;
  logic [LANES-1:0][AppW-1:0] app_wdata;
  logic app_re;
  logic [AppAddrW-1:0] read_next_raddr;
  logic [AppAddrW-1:0] app_raddr_q;

  assign unload_phase = state_q == StUnload;
  assign unload_next_phase = (res_take && converged_q) || (unload_phase && !pay_done);
  assign app_we = load_app_we || write_app_we;
  assign app_wdata = load_app_wdata | write_app_wdata;
  assign app_re = unload_phase ? unload_re : read_app_re;
  assign read_next_raddr = {edge_next.col[ColAddrW-1:0], edge_next.word[WordW-1:0]};

  always_ff @(posedge clk_i) begin
    app_waddr_q <= load_app_next_waddr | write_hard_raddr;
    app_raddr_q <= unload_next_phase ? unload_next_raddr : read_next_raddr;
  end

  ks_ram_1r1w #(
      .WIDTH(LANES * AppW),
      .DEPTH(AppDepth)
  ) u_app (
      .clk_i  (clk_i),
      .rst_ni(rst_ni),
      .we_i   (app_we),
      .waddr_i(app_waddr_q),
      .wdata_i(app_wdata),
      .re_i   (app_re),
      .raddr_i(app_raddr_q),
      .rdata_o(app_rdata)
  );

  logic [LANES-1:0] decision_wdata;

  for (genvar p = 0; p < LANES; p++) begin : g_decision
    assign decision_wdata[p] = app_wdata[p][AppW-1];
  end

  ks_ram_1r1w #(
      .WIDTH(LANES),
      .DEPTH(AppDepth)
  ) u_decisions (
      .clk_i  (clk_i),
      .rst_ni(rst_ni),
      .we_i   (app_we),
      .waddr_i(app_waddr_q),
      .wdata_i(decision_wdata),
      .re_i   (unload_phase ? unload_re : read_hard_re),
      .raddr_i(unload_phase ? unload_hard_raddr : read_hard_raddr),
      .rdata_o(decision_rdata)
  );

  ks_ram_sp #(
      .WIDTH(LANES),
      .DEPTH(AppDepth)
  ) u_hard (
      .clk_i  (clk_i),
      .rst_ni(rst_ni),
      .req_i  (load_app_we || write_hard_re),
      .we_i   (load_app_we),
      .addr_i (load_app_waddr | write_hard_raddr),
      .wdata_i(load_hard_wdata),
      .rdata_o(hard_rdata)
  );

  // Result

  assign res_valid_o = res_valid_q;
  assign res_o = '{
          ctx: disp_q.ctx,
          converged: converged_q,
          iterations: iterations_q,
          corrected: corrected_q,
          final_weight: converged_q ? '0 : final_weight_q
      };

  // Port handshakes
  `KS_ASSERT(disp_stable_a, disp_valid_i && !disp_ready_o |=> disp_valid_i && $stable(disp_i))
  `KS_ASSERT(llr_req_stable_a, llr_req_valid_o && !llr_req_ready_i |=> llr_req_valid_o && $stable
                               (llr_req_o))
  `KS_ASSERT(res_stable_a, res_valid_o && !res_ready_i |=> res_valid_o && $stable(res_o))
  `KS_ASSERT(llr_rsp_expected_a, llr_rsp_valid_i |-> llr_wait_q)
  `KS_ASSERT_KNOWN(disp_ready_known_a, disp_ready_o)
  `KS_ASSERT_KNOWN(res_valid_known_a, res_valid_o)
  `KS_ASSERT_KNOWN(pay_valid_known_a, pay_valid_o)
  `KS_ASSERT_KNOWN(list_req_valid_known_a, list_req_valid_o)
  `KS_ASSERT_KNOWN(llr_req_valid_known_a, llr_req_valid_o)
  `KS_ASSERT_KNOWN(rd_req_valid_known_a, rd_req_valid_o)
  `KS_ASSERT_KNOWN(free_valid_known_a, free_valid_o)
  `KS_ASSERT_KNOWN(list_ready_known_a, list_ready_o)

  // Memory ports and the edge FIFO
  `KS_ASSERT(app_write_one_a, !(load_app_we && write_app_we))
  `KS_ASSERT(load_write_phase_a, load_app_we |-> state_q == StLoad)
  `KS_ASSERT(decode_write_phase_a, write_app_we |-> state_q == StDecode)
  `KS_ASSERT(fifo_room_a, fifo_push |-> fifo_room)
  `KS_ASSERT(fifo_bound_a, 32'(fifo_count) <= FifoDepth)
  `KS_ASSERT(payload_after_result_a, pay_valid_o |-> state_q == StUnload)

  // The credit holds only the start of a payload, never a payload mid-frame
  `KS_ASSERT(credit_wait_start_a, !$past(pay_wait_q) && pay_wait_q |-> $past
                                  (res_take && converged_q))
  `KS_ASSERT(credit_wait_idle_a, pay_wait_q |-> state_q == StUnload && !unload_busy && !pay_valid_o)
  `KS_ASSERT(credit_start_once_a, pay_start |=> !pay_wait_q)
  `KS_ASSERT(frees_before_idle_a, disp_ready_o |-> !load_busy)

  // A frame is reported decoded only after a clean iteration or a zero syndrome
  `KS_ASSERT(
      decoded_clean_a,
      res_valid_o && res_o.converged |-> stop_clean_q || (synd_seen_q && final_weight_q == '0))
  `KS_ASSERT(failed_weight_a,
             res_valid_o && !res_o.converged |-> synd_seen_q && final_weight_q != '0)
  `KS_ASSERT(clean_limit_a, res_valid_o |-> res_o.iterations <= cfg_q.max_iter)

  `KS_ASSERT(hard_port_one_a, !(load_app_we && write_hard_re))
  `KS_ASSERT(corrected_bound_a, 32'(corrected_q) <= MaxCols * MaxZ)

  // Both writers idle at zero, which the ORed write ports rely on
  `KS_ASSERT(load_idle_zero_a, !load_app_we |-> load_app_waddr == '0 && load_app_wdata == '0)
  `KS_ASSERT(write_idle_zero_a, !write_app_we |-> write_app_waddr == '0 && write_app_wdata == '0)
  `KS_ASSERT(hard_read_idle_zero_a, !write_hard_re |-> write_hard_raddr == '0)
  `KS_ASSERT(load_waddr_match_a, load_app_we |-> app_waddr_q == load_app_waddr)
  `KS_ASSERT(write_waddr_match_a, write_app_we |-> app_waddr_q == write_app_waddr)

  // Every APP write of the frame's lanes stays within its bound
  logic [LANES-1:0][AppW-1:0] app_magnitude;
  logic [LANES-1:0] app_within;

  for (genvar p = 0; p < LANES; p++) begin : g_app_within
    assign app_magnitude[p] = app_wdata[p][AppW-1] ? ~app_wdata[p] + 1'b1 : app_wdata[p];
    assign app_within[p] = !lane_mask_q[p] || 32'(app_magnitude[p]) <= AppBound;
  end

  `KS_ASSERT(app_bound_a, app_we |-> &app_within)

  // The registered read address is the one each reader asks for
  `KS_ASSERT(unload_read_phase_a, unload_re |-> unload_phase)
  `KS_ASSERT(unload_raddr_match_a, unload_re |-> app_raddr_q == unload_raddr)
  `KS_ASSERT(read_raddr_match_a, read_app_re && !unload_phase |-> app_raddr_q == read_app_raddr)
  `KS_ASSERT(unload_phase_ahead_a, unload_next_phase |=> unload_phase)
  `KS_ASSERT(decode_phase_ahead_a, !unload_next_phase |=> !unload_phase)

  `KS_COVER(syndrome_pass_c, state_q == StSyndrome && synd_done)
  `KS_COVER(early_stop_c, state_q == StDrain && flush_q && fifo_count != '0)
  `KS_COVER(flush_behind_load_c, state_q == StLoad && loaded_q && flush_q)
  `KS_COVER(split_pass_c, state_q == StDecode && split != 3'd1)
  `KS_COVER(payload_stall_c, pay_valid_o && !pay_ready_i)

endmodule
