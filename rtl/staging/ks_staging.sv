// Staging buffer

`include "ks_assert.svh"

module ks_staging
  import ks_pkg::*;
#(
    parameter int unsigned NUM_SLOTS = 272,
    parameter int unsigned NUM_CTX = 264,
    parameter int unsigned NUM_READERS = 4
) (
    input logic clk_i,
    input logic rst_ni,

    input logic [SlotW-1:0] recovery_reserve_i,
    input logic [SlotW-1:0] member_reserve_i,

    // Flash data
    input  logic        fd_valid_i,
    output logic        fd_ready_o,
    input  beat_t       fd_data_i,
    input  logic        fd_last_i,
    input  flash_user_t fd_user_i,

    input  logic      sreq_valid_i,
    output logic      sreq_ready_o,
    input  slot_req_t sreq_i,

    input  logic srel_valid_i,
    output logic srel_ready_o,
    input  ctx_t srel_ctx_i,

    output logic       evt_valid_o,
    input  logic       evt_ready_i,
    output stg_event_t evt_o,

    // Decoder read ports
    input  logic      [NUM_READERS-1:0] rd_req_valid_i,
    output logic      [NUM_READERS-1:0] rd_req_ready_o,
    input  stg_read_t [NUM_READERS-1:0] rd_req_i,
    output logic      [NUM_READERS-1:0] rd_data_valid_o,
    output beat_t     [NUM_READERS-1:0] rd_data_o,

    // Slots freed by decoders after loading
    input  logic  [NUM_READERS-1:0] free_valid_i,
    output logic  [NUM_READERS-1:0] free_ready_o,
    input  slot_t [NUM_READERS-1:0] free_slot_i,

    output logic [SlotW:0] free_slots_o,
    output logic           err_valid_o,
    output err_t           err_o
);

  localparam int unsigned NumClasses = 3;
  localparam int unsigned NumBanks = 8;
  localparam int unsigned BankAddrW = $clog2(NUM_SLOTS * (MaxCols / NumBanks));
  localparam int unsigned WriteDataW = $clog2(2 * MaxReadSlots);

  // Context state
  ctx_t beat_ctx;
  logic beat_open;
  logic beat_abandoned;
  seq_t beat_seq;
  logic beat_fresh;
  logic beat_touch;
  logic beat_end;
  logic req_we;
  ctx_t req_ctx;
  seq_t req_seq;
  logic rel_we;
  ctx_t rel_ctx;
  logic rel_holds;
  logic commit_we;
  ctx_t commit_ctx;
  logic open_we;
  ctx_t open_ctx;
  ctx_t [NumClasses-1:0] head_ctx;
  seq_t [NumClasses-1:0] head_seq;
  logic [NumClasses-1:0] head_waiting;

  // Read record
  logic rt_we;
  ctx_t rt_ctx;
  slot_t [2:0] rt_slot;
  logic [1:0] rt_count;
  logic [StrobeW-1:0] rt_strobes;
  logic [BeatIndexW-1:0] rt_plane_beats;
  logic [CwBitsW-1:0] rt_cw_bits;

  // Bank accesses of the flash input
  logic [NumBanks-1:0] fl_busy;
  logic [NumBanks-1:0] fl_req;
  logic [NumBanks-1:0] fl_we;
  logic [NumBanks-1:0][BankAddrW-1:0] fl_addr;
  logic [NumBanks-1:0][WriteDataW-1:0] fl_plane;
  beat_t [2*MaxReadSlots-1:0] fl_wdata;
  beat_t [NumBanks-1:0] fl_rdata;

  // Events
  logic grant_valid;
  logic grant_ready;
  stg_event_t grant_event;
  logic done_valid;
  logic done_ready;
  stg_event_t done_event;
  logic [1:0] evt_gnt;
  logic evt_gnt_idx;
  logic evt_any;
  logic evt_load;
  logic evt_valid_q;
  stg_event_t evt_q;

  ks_staging_ctx #(
      .NUM_CTX    (NUM_CTX),
      .NUM_CLASSES(NumClasses)
  ) u_ctx (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .beat_ctx_i      (beat_ctx),
      .beat_open_o     (beat_open),
      .beat_abandoned_o(beat_abandoned),
      .beat_seq_o      (beat_seq),
      .beat_fresh_o    (beat_fresh),
      .beat_touch_i    (beat_touch),
      .beat_end_i      (beat_end),
      .req_we_i        (req_we),
      .req_ctx_i       (req_ctx),
      .req_seq_i       (req_seq),
      .rel_we_i        (rel_we),
      .rel_ctx_i       (rel_ctx),
      .rel_holds_o     (rel_holds),
      .commit_we_i     (commit_we),
      .commit_ctx_i    (commit_ctx),
      .open_we_i       (open_we),
      .open_ctx_i      (open_ctx),
      .head_ctx_i      (head_ctx),
      .head_seq_i      (head_seq),
      .head_waiting_o  (head_waiting)
  );

  ks_staging_pool #(
      .NUM_SLOTS  (NUM_SLOTS),
      .NUM_CTX    (NUM_CTX),
      .NUM_READERS(NUM_READERS)
  ) u_pool (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .recovery_reserve_i(recovery_reserve_i),
      .member_reserve_i  (member_reserve_i),
      .sreq_valid_i      (sreq_valid_i),
      .sreq_ready_o      (sreq_ready_o),
      .sreq_i            (sreq_i),
      .srel_valid_i      (srel_valid_i),
      .srel_ready_o      (srel_ready_o),
      .srel_ctx_i        (srel_ctx_i),
      .free_valid_i      (free_valid_i),
      .free_ready_o      (free_ready_o),
      .free_slot_i       (free_slot_i),
      .req_we_o          (req_we),
      .req_ctx_o         (req_ctx),
      .req_seq_o         (req_seq),
      .rel_we_o          (rel_we),
      .rel_ctx_o         (rel_ctx),
      .rel_holds_i       (rel_holds),
      .commit_we_o       (commit_we),
      .commit_ctx_o      (commit_ctx),
      .open_we_o         (open_we),
      .open_ctx_o        (open_ctx),
      .head_ctx_o        (head_ctx),
      .head_seq_o        (head_seq),
      .head_waiting_i    (head_waiting),
      .rt_we_o           (rt_we),
      .rt_ctx_o          (rt_ctx),
      .rt_slot_o         (rt_slot),
      .rt_count_o        (rt_count),
      .rt_strobes_o      (rt_strobes),
      .rt_plane_beats_o  (rt_plane_beats),
      .rt_cw_bits_o      (rt_cw_bits),
      .grant_valid_o     (grant_valid),
      .grant_ready_i     (grant_ready),
      .grant_o           (grant_event),
      .free_slots_o      (free_slots_o)
  );

  ks_staging_input #(
      .NUM_SLOTS(NUM_SLOTS),
      .NUM_CTX  (NUM_CTX)
  ) u_input (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .fd_valid_i      (fd_valid_i),
      .fd_ready_o      (fd_ready_o),
      .fd_data_i       (fd_data_i),
      .fd_last_i       (fd_last_i),
      .fd_user_i       (fd_user_i),
      .rt_we_i         (rt_we),
      .rt_ctx_i        (rt_ctx),
      .rt_slot_i       (rt_slot),
      .rt_count_i      (rt_count),
      .rt_strobes_i    (rt_strobes),
      .rt_plane_beats_i(rt_plane_beats),
      .rt_cw_bits_i    (rt_cw_bits),
      .ctx_o           (beat_ctx),
      .ctx_open_i      (beat_open),
      .ctx_abandoned_i (beat_abandoned),
      .ctx_seq_i       (beat_seq),
      .ctx_fresh_i     (beat_fresh),
      .ctx_touch_o     (beat_touch),
      .ctx_end_o       (beat_end),
      .bank_busy_o     (fl_busy),
      .bank_req_o      (fl_req),
      .bank_we_o       (fl_we),
      .bank_addr_o     (fl_addr),
      .bank_plane_o    (fl_plane),
      .bank_wdata_o    (fl_wdata),
      .bank_rdata_i    (fl_rdata),
      .done_valid_o    (done_valid),
      .done_ready_i    (done_ready),
      .done_o          (done_event),
      .err_valid_o     (err_valid_o),
      .err_o           (err_o)
  );

  ks_staging_banks #(
      .NUM_SLOTS  (NUM_SLOTS),
      .NUM_READERS(NUM_READERS)
  ) u_banks (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .fl_busy_i      (fl_busy),
      .fl_req_i       (fl_req),
      .fl_we_i        (fl_we),
      .fl_addr_i      (fl_addr),
      .fl_plane_i     (fl_plane),
      .fl_wdata_i     (fl_wdata),
      .fl_rdata_o     (fl_rdata),
      .rd_req_valid_i (rd_req_valid_i),
      .rd_req_ready_o (rd_req_ready_o),
      .rd_req_i       (rd_req_i),
      .rd_data_valid_o(rd_data_valid_o),
      .rd_data_o      (rd_data_o)
  );

  // Merge grants and read ends onto the event port
  assign evt_load = !evt_valid_q || evt_ready_i;

  ks_rr_arb #(
      .N(2)
  ) u_evt_arb (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .req_i    (evt_load ? {done_valid, grant_valid} : 2'b00),
      .advance_i(1'b1),
      .gnt_o    (evt_gnt),
      .gnt_idx_o(evt_gnt_idx),
      .valid_o  (evt_any)
  );

  assign grant_ready = evt_gnt[0];
  assign done_ready  = evt_gnt[1];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      evt_valid_q <= 1'b0;
    end else if (evt_load) begin
      evt_valid_q <= evt_any;
    end
  end

  always_ff @(posedge clk_i) begin
    if (evt_any) begin
      evt_q <= evt_gnt_idx ? done_event : grant_event;
    end
  end

  assign evt_valid_o = evt_valid_q;
  assign evt_o = evt_q;

  // Check the sources hold their payloads
  `KS_ASSERT(fd_stable_a, fd_valid_i && !fd_ready_o |=> fd_valid_i && $stable(fd_data_i))
  `KS_ASSERT(fd_user_stable_a, fd_valid_i && !fd_ready_o |=> $stable({fd_last_i, fd_user_i}))
  `KS_ASSERT(sreq_stable_a, sreq_valid_i && !sreq_ready_o |=> sreq_valid_i && $stable(sreq_i))
  `KS_ASSERT(srel_stable_a, srel_valid_i && !srel_ready_o |=> srel_valid_i && $stable(srel_ctx_i))
  for (genvar i = 0; i < NUM_READERS; i++) begin : g_port_check
    `KS_ASSERT(
        rd_stable_a,
        rd_req_valid_i[i] && !rd_req_ready_o[i] |=> rd_req_valid_i[i] && $stable(rd_req_i[i]))
    `KS_ASSERT(free_stable_a,
               free_valid_i[i] && !free_ready_o[i] |=> free_valid_i[i] && $stable(free_slot_i[i]))
  end

  // Check the event port
  `KS_ASSERT(evt_stable_a, evt_valid_o && !evt_ready_i |=> evt_valid_o && $stable(evt_o))
  `KS_ASSERT_KNOWN(evt_valid_known_a, evt_valid_o)
  `KS_ASSERT_KNOWN(fd_ready_known_a, fd_ready_o)
  `KS_ASSERT_KNOWN(sreq_ready_known_a, sreq_ready_o)
  `KS_ASSERT_KNOWN(srel_ready_known_a, srel_ready_o)
  `KS_ASSERT_KNOWN(free_ready_known_a, free_ready_o)
  `KS_ASSERT_KNOWN(err_valid_known_a, err_valid_o)

`ifndef KS_ASSERT_OFF
  // Check that no decoder read names a slot and row whose write-back is pending.
  // The assembler's write-backs in flight are internal to it, so they are read by name.
  // A read end reaches evt_o five cycles after its beat's S3, and the write lands by S3 + 1.
  for (genvar i = 0; i < NUM_READERS; i++) begin : g_landed_check
    logic pending_hit;

    always_comb begin
      pending_hit = 1'b0;
      for (int unsigned p = 0; p < $bits(u_input.u_softbit.wb_pending); p++) begin
        for (int unsigned b = 0; b < MaxReadSlots; b++) begin
          if (u_input.u_softbit.wb_pending[p] && b < 32'(u_input.u_softbit.wb_count[p]) &&
              u_input.u_softbit.wb_slot[p][b] == rd_req_i[i].slot &&
              u_input.u_softbit.wb_row[p] == rd_req_i[i].beat) begin
            pending_hit = 1'b1;
          end
        end
      end
    end

    `KS_ASSERT(rd_write_landed_a, rd_req_valid_i[i] |-> !pending_hit)
  end
`endif

endmodule
