// Staging flash data input

`include "ks_assert.svh"

module ks_staging_input
  import ks_pkg::*;
#(
    parameter int unsigned NUM_SLOTS = 272,
    parameter int unsigned NUM_CTX = 264,
    localparam int unsigned NumBanks = 8,
    localparam int unsigned BankAddrW = $clog2(NUM_SLOTS * (MaxCols / NumBanks)),
    localparam int unsigned WriteDataW = $clog2(2 * MaxReadSlots)
) (
    input logic clk_i,
    input logic rst_ni,

    // Flash data
    input  logic        fd_valid_i,
    output logic        fd_ready_o,
    input  beat_t       fd_data_i,
    input  logic        fd_last_i,
    input  flash_user_t fd_user_i,

    // Read record written at grant
    input logic                   rt_we_i,
    input ctx_t                   rt_ctx_i,
    input slot_t [           2:0] rt_slot_i,
    input logic  [           1:0] rt_count_i,
    input logic  [   StrobeW-1:0] rt_strobes_i,
    input logic  [BeatIndexW-1:0] rt_plane_beats_i,
    input logic  [   CwBitsW-1:0] rt_cw_bits_i,

    // Context state of the beat
    output ctx_t ctx_o,
    input  logic ctx_open_i,
    input  logic ctx_abandoned_i,
    input  seq_t ctx_seq_i,
    input  logic ctx_fresh_i,
    output logic ctx_touch_o,
    output logic ctx_end_o,

    // Bank accesses of the soft-bit assembler
    output logic  [      NumBanks-1:0]                 bank_busy_o,
    output logic  [      NumBanks-1:0]                 bank_req_o,
    output logic  [      NumBanks-1:0]                 bank_we_o,
    output logic  [      NumBanks-1:0][ BankAddrW-1:0] bank_addr_o,
    output logic  [      NumBanks-1:0][WriteDataW-1:0] bank_plane_o,
    output beat_t [2*MaxReadSlots-1:0]                 bank_wdata_o,
    input  beat_t [      NumBanks-1:0]                 bank_rdata_i,

    // Read ends
    output logic       done_valid_o,
    input  logic       done_ready_i,
    output stg_event_t done_o,

    output logic err_valid_o,
    output err_t err_o
);

  localparam int unsigned CtxAddrW = $clog2(NUM_CTX);
  localparam int unsigned PopPipe = 2;
  localparam int unsigned PopCountW = $clog2(BeatW + 1);
  localparam int unsigned DoneDepth = 16;
  localparam int unsigned QueueDepth = 8;
  localparam int unsigned QueueCountW = $clog2(QueueDepth + 1);

  // Beats past the ready decision that are not yet in the assembler queue:
  // two accepts, the input stage and the lookup.
  localparam int unsigned InFlight = 4;
  localparam logic [QueueCountW-1:0] QueueLimit = QueueCountW'(QueueDepth - InFlight);

  // Beats that may end a read once the assembler issues one: its three
  // stages, the mask stage, the count stages, the issue itself and the
  // registered room.
  localparam int unsigned IssueFlight = PopPipe + 6;
  localparam int unsigned DoneCountW = $clog2(DoneDepth + 1);
  localparam logic [DoneCountW-1:0] DoneLimit = DoneCountW'(DoneDepth - IssueFlight);

  typedef logic [CtxAddrW-1:0] ctx_addr_t;

  typedef struct packed {
    slot_t [2:0] slot;
    logic [1:0] count;
    logic [StrobeW-1:0] strobes;
    logic [BeatIndexW-1:0] plane_beats;
    logic [CwBitsW-1:0] cw_bits;
  } read_entry_t;

  typedef struct packed {
    logic [PlaneIndexW-1:0] plane;
    logic [BeatIndexW-1:0] beat;
    logic length_error;
  } progress_t;

  typedef struct packed {
    ctx_t ctx;
    seq_t seq;
    slot_t [2:0] slot;
    logic fresh;
    logic read_end;
    logic drain;
    read_status_e status;
  } side_t;

  // Carried through the assembler with each beat
  typedef struct packed {
    side_t side;
    logic count;
    logic full;
    logic partial;
    logic [7:0] length;
  } beat_side_t;

  logic in_ready_q;
  logic f_valid_q;
  beat_t f_data_q;
  logic f_last_q;
  flash_user_t f_user_q;
  logic f_ctx_ok;

  logic u_valid_q;
  beat_t u_data_q;
  logic u_last_q;
  flash_user_t u_user_q;
  read_entry_t entry;
  read_entry_t rt_wdata;
  progress_t progress_rdata;
  progress_t progress;
  progress_t progress_next;
  logic wb_valid_q;
  ctx_t wb_ctx_q;
  progress_t wb_progress_q;

  ctx_t u_ctx;
  logic live;
  logic tag_match;
  logic error_beat;
  logic expected;
  logic in_length;
  logic short_plane;
  logic length_fault;
  logic last_plane;
  logic read_end;
  logic write_bank;
  logic count_zeros;
  read_status_e status;
  logic err_valid_d;
  err_t err_d;

  logic asm_ready;
  logic [QueueCountW-1:0] queue_count;
  logic done_room_q;
  beat_side_t asm_side;
  logic asm_out_valid;
  beat_t asm_out_data;
  beat_side_t asm_out_side;

  logic m_valid_q;
  logic m_count_q;
  logic m_full_q;
  logic m_partial_q;
  logic [7:0] m_length_q;
  beat_t m_data_q;
  side_t m_side_q;
  beat_t zero_mask;
  beat_t zero_bits;
  logic [PopCountW-1:0] zero_count;

  logic [PopPipe:0] side_valid_q;
  side_t side_q[PopPipe+1];
  logic z_valid;
  side_t z;
  logic [ZeroCountW-1:0] zeros_rdata;
  logic [ZeroCountW-1:0] zeros_old;
  logic [ZeroCountW-1:0] zeros_new;
  logic wbz_valid_q;
  ctx_t wbz_ctx_q;
  logic [ZeroCountW-1:0] wbz_zeros_q;
  stg_event_t done_event;
  logic done_push;
  logic done_push_ready;
  logic [DoneCountW-1:0] done_count;

  logic err_valid_q;
  err_t err_q;

  // Accept a beat while the assembler queue has room for every beat in flight
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      in_ready_q  <= 1'b0;
      f_valid_q   <= 1'b0;
      done_room_q <= 1'b0;
    end else begin
      in_ready_q  <= queue_count <= QueueLimit;
      f_valid_q   <= fd_valid_i && in_ready_q;
      done_room_q <= done_count <= DoneLimit;
    end
  end

  assign fd_ready_o = in_ready_q;

  always_ff @(posedge clk_i) begin
    if (fd_valid_i && in_ready_q) begin
      f_data_q <= fd_data_i;
      f_last_q <= fd_last_i;
      f_user_q <= fd_user_i;
    end
  end

  // Read the context's record and progress
  assign f_ctx_ok = 32'(f_user_q.read_tag.ctx) < NUM_CTX;
  assign rt_wdata = '{
          slot: rt_slot_i,
          count: rt_count_i,
          strobes: rt_strobes_i,
          plane_beats: rt_plane_beats_i,
          cw_bits: rt_cw_bits_i
      };

  ks_ram_1r1w #(
      .WIDTH($bits(read_entry_t)),
      .DEPTH(NUM_CTX)
  ) u_read_table (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .we_i   (rt_we_i),
      .waddr_i(ctx_addr_t'(rt_ctx_i)),
      .wdata_i(rt_wdata),
      .re_i   (f_valid_q && f_ctx_ok),
      .raddr_i(ctx_addr_t'(f_user_q.read_tag.ctx)),
      .rdata_o(entry)
  );

  ks_ram_1r1w #(
      .WIDTH($bits(progress_t)),
      .DEPTH(NUM_CTX)
  ) u_progress (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .we_i   (ctx_touch_o),
      .waddr_i(ctx_addr_t'(u_ctx)),
      .wdata_i(progress_next),
      .re_i   (f_valid_q && f_ctx_ok),
      .raddr_i(ctx_addr_t'(f_user_q.read_tag.ctx)),
      .rdata_o(progress_rdata)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      u_valid_q <= 1'b0;
    end else begin
      u_valid_q <= f_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (f_valid_q) begin
      u_data_q <= f_data_q;
      u_last_q <= f_last_q;
      u_user_q <= f_user_q;
    end
  end

  // Take the progress of the previous beat when it wrote the same context,
  // because its write and this beat's read met in one cycle.
  assign u_ctx = u_user_q.read_tag.ctx;
  assign ctx_o = u_ctx;

  always_comb begin
    if (ctx_fresh_i) begin
      progress = '0;
    end else if (wb_valid_q && wb_ctx_q == u_ctx) begin
      progress = wb_progress_q;
    end else begin
      progress = progress_rdata;
    end
  end

  // Check the tag and the plane
  assign live = ctx_open_i || ctx_abandoned_i;
  assign tag_match = live && ctx_seq_i == u_user_q.read_tag.seq;
  assign error_beat = u_user_q.error;
  assign expected = !error_beat && u_user_q.plane == progress.plane &&
      u_user_q.plane < entry.strobes;

  // Check the plane length
  assign in_length = progress.beat < entry.plane_beats;
  assign short_plane = u_last_q && 9'(progress.beat) + 9'd1 < 9'(entry.plane_beats);
  assign length_fault = expected && (short_plane || !in_length);
  assign last_plane = 4'(progress.plane) + 4'd1 == 4'(entry.strobes);
  assign read_end = tag_match && (error_beat || expected && u_last_q && last_plane);

  // Move the write pointer
  always_comb begin
    progress_next = progress;
    if (expected) begin
      if (u_last_q) begin
        progress_next.plane = progress.plane + 1'b1;
        progress_next.beat  = '0;
      end else if (progress.beat != '1) begin
        progress_next.beat = progress.beat + 1'b1;
      end
    end
    progress_next.length_error = progress.length_error || length_fault;
  end

  assign ctx_touch_o = u_valid_q && tag_match;
  assign ctx_end_o   = u_valid_q && read_end;

  always_comb begin
    if (error_beat) begin
      status = ReadFlashError;
    end else if (progress_next.length_error) begin
      status = ReadLengthError;
    end else begin
      status = ReadOk;
    end
  end

  // Store every plane of an open read and count the zeros of plane 0
  assign write_bank  = ctx_open_i && expected && in_length && entry.count != '0;
  assign count_zeros = ctx_open_i && expected && in_length && u_user_q.plane == '0;

  // Log a dropped beat, nothing for an abandoned read
  always_comb begin
    err_valid_d = 1'b0;
    err_d = '{code: ErrNone, info: '0};
    if (u_valid_q) begin
      if (!live) begin
        err_valid_d = 1'b1;
        err_d = '{code: ErrUnexpectedBeat, info: ErrInfoW'({u_user_q.plane, u_user_q.read_tag})};
      end else if (!tag_match) begin
        err_valid_d = 1'b1;
        err_d = '{code: ErrStaleBeat, info: ErrInfoW'(u_user_q.read_tag)};
      end else if (ctx_open_i) begin
        if (error_beat) begin
          err_valid_d = 1'b1;
          err_d = '{code: ErrFlashResponse, info: ErrInfoW'(u_user_q.read_tag)};
        end else if (!expected) begin
          err_valid_d = 1'b1;
          err_d = '{
              code: ErrUnexpectedBeat,
              info: ErrInfoW'({u_user_q.plane, u_user_q.read_tag})
          };
        end else if (length_fault && !progress.length_error) begin
          err_valid_d = 1'b1;
          err_d = '{code: ErrPlaneLength, info: ErrInfoW'({u_user_q.plane, u_user_q.read_tag})};
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      err_valid_q <= 1'b0;
      wb_valid_q  <= 1'b0;
    end else begin
      err_valid_q <= err_valid_d;
      wb_valid_q  <= ctx_touch_o;
    end
  end

  always_ff @(posedge clk_i) begin
    err_q <= err_d;
    if (ctx_touch_o) begin
      wb_ctx_q <= u_ctx;
      wb_progress_q <= progress_next;
    end
  end

  assign err_valid_o = err_valid_q;
  assign err_o = err_q;

  // Hand every beat of a live read to the assembler, which writes it and
  // passes it on to the zero count and the read end in order
  assign asm_side = '{
          side: '{
              ctx: u_ctx,
              seq: u_user_q.read_tag.seq,
              slot: entry.slot,
              fresh: ctx_fresh_i,
              read_end: read_end,
              drain: ctx_abandoned_i,
              status: status
          },
          count: count_zeros,
          full: progress.beat < entry.cw_bits[CwBitsW-1:8],
          partial: progress.beat == entry.cw_bits[CwBitsW-1:8],
          length: entry.cw_bits[7:0]
      };

  ks_softbit #(
      .NUM_SLOTS(NUM_SLOTS),
      .SIDE_W   ($bits(beat_side_t)),
      .DEPTH    (QueueDepth)
  ) u_softbit (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .in_valid_i   (ctx_touch_o),
      .in_ready_o   (asm_ready),
      .in_write_i   (write_bank),
      .in_first_i   (u_user_q.plane == '0),
      .in_count_i   (entry.count),
      .in_slot_i    (entry.slot),
      .in_row_i     (progress.beat),
      .in_data_i    (u_data_q),
      .in_side_i    (asm_side),
      .queue_count_o(queue_count),
      .out_room_i   (done_room_q),
      .out_valid_o  (asm_out_valid),
      .out_data_o   (asm_out_data),
      .out_side_o   (asm_out_side),
      .bank_busy_o  (bank_busy_o),
      .bank_req_o   (bank_req_o),
      .bank_we_o    (bank_we_o),
      .bank_addr_o  (bank_addr_o),
      .bank_plane_o (bank_plane_o),
      .bank_wdata_o (bank_wdata_o),
      .bank_rdata_i (bank_rdata_i)
  );

  // Register the zero mask
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      m_valid_q <= 1'b0;
    end else begin
      m_valid_q <= asm_out_valid;
    end
  end

  always_ff @(posedge clk_i) begin
    if (asm_out_valid) begin
      m_count_q <= asm_out_side.count;
      m_full_q <= asm_out_side.full;
      m_partial_q <= asm_out_side.partial;
      m_length_q <= asm_out_side.length;
      m_data_q <= asm_out_data;
      m_side_q <= asm_out_side.side;
    end
  end

  // Count the zeros below cw_bits
  always_comb begin
    if (m_full_q) begin
      zero_mask = '1;
    end else if (m_partial_q) begin
      zero_mask = ~('1 << m_length_q);
    end else begin
      zero_mask = '0;
    end
  end

  assign zero_bits = m_count_q ? ~m_data_q & zero_mask : '0;

  ks_popcount #(
      .WIDTH(BeatW),
      .PIPE (PopPipe)
  ) u_popcount (
      .clk_i  (clk_i),
      .data_i (zero_bits),
      .count_o(zero_count)
  );

  // Carry the beat alongside the count
  assign side_valid_q[0] = m_valid_q;
  assign side_q[0] = m_side_q;

  for (genvar s = 1; s <= PopPipe; s++) begin : g_side
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        side_valid_q[s] <= 1'b0;
      end else begin
        side_valid_q[s] <= side_valid_q[s-1];
      end
    end

    always_ff @(posedge clk_i) begin
      side_q[s] <= side_q[s-1];
    end
  end

  assign z_valid = side_valid_q[PopPipe];
  assign z = side_q[PopPipe];

  // Accumulate the zero count, reading one stage ahead
  ks_ram_1r1w #(
      .WIDTH(ZeroCountW),
      .DEPTH(NUM_CTX)
  ) u_zeros (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .we_i   (z_valid),
      .waddr_i(ctx_addr_t'(z.ctx)),
      .wdata_i(zeros_new),
      .re_i   (side_valid_q[PopPipe-1]),
      .raddr_i(ctx_addr_t'(side_q[PopPipe-1].ctx)),
      .rdata_o(zeros_rdata)
  );

  always_comb begin
    if (z.fresh) begin
      zeros_old = '0;
    end else if (wbz_valid_q && wbz_ctx_q == z.ctx) begin
      zeros_old = wbz_zeros_q;
    end else begin
      zeros_old = zeros_rdata;
    end
  end

  assign zeros_new = zeros_old + ZeroCountW'(zero_count);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wbz_valid_q <= 1'b0;
    end else begin
      wbz_valid_q <= z_valid;
    end
  end

  always_ff @(posedge clk_i) begin
    if (z_valid) begin
      wbz_ctx_q   <= z.ctx;
      wbz_zeros_q <= zeros_new;
    end
  end

  // Queue the read end
  assign done_push = z_valid && z.read_end;

  always_comb begin
    done_event = '{
        kind: StgReadDone,
        ctx: z.ctx,
        seq: z.seq,
        slot: z.slot,
        status: z.status,
        zeros: zeros_new
    };
    if (z.drain) begin
      done_event.kind   = StgDrained;
      done_event.status = ReadOk;
      done_event.zeros  = '0;
    end
  end

  ks_fifo #(
      .WIDTH  ($bits(stg_event_t)),
      .DEPTH  (DoneDepth),
      .USE_RAM(1'b0)
  ) u_done_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (done_push),
      .in_ready_o (done_push_ready),
      .in_data_i  (done_event),
      .out_valid_o(done_valid_o),
      .out_ready_i(done_ready_i),
      .out_data_o (done_o),
      .count_o    (done_count)
  );

  // Check parameters
  `KS_ASSERT_INIT(g_pipe_check, PopPipe >= 1)
  `KS_ASSERT_INIT(g_done_depth_check, DoneDepth > IssueFlight)
  `KS_ASSERT_INIT(g_queue_depth_check, QueueDepth > InFlight)

  // Check the flash data handshake and the pipeline
  `KS_ASSERT(rt_ctx_range_a, rt_we_i |-> 32'(rt_ctx_i) < NUM_CTX)
  `KS_ASSERT(done_never_lost_a, done_push |-> done_push_ready)
  `KS_ASSERT(end_has_tag_a, ctx_end_o |-> ctx_touch_o)
  `KS_ASSERT(queue_room_a, ctx_touch_o |-> asm_ready)
  `KS_ASSERT(zeros_bound_a, z_valid |-> 32'(zero_count) <= BeatW)
  `KS_ASSERT_KNOWN(fd_ready_known_a, fd_ready_o)
  `KS_ASSERT_KNOWN(err_valid_known_a, err_valid_o)
  `KS_ASSERT_KNOWN(done_valid_known_a, done_valid_o)

endmodule
