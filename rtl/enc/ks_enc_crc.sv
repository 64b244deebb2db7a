// Payload CRC and beat fork

`include "ks_assert.svh"

module ks_enc_crc
  import ks_pkg::*;
  import ks_enc_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input  logic         job_valid_i,
    output logic         job_ready_o,
    input  enc_crc_job_t job_i,

    input  logic           in_valid_i,
    output logic           in_ready_o,
    input  enc_read_beat_t in_i,

    output logic      core_valid_o,
    input  logic      core_ready_i,
    output enc_beat_t core_beat_o,

    output logic          buf_valid_o,
    input  logic          buf_ready_i,
    output enc_pay_meta_t buf_meta_o,
    output beat_t         buf_data_o
);

  localparam int unsigned CrcBytes = CrcW / 8;

  // The beats wait here for the CRC of their job, which ks_crc32 gives three
  // cycles after the last data beat. Six places keep the stream moving.
  localparam int unsigned HoldDepth = 6;
  localparam int unsigned HoldW = $clog2(HoldDepth + 1);
  localparam int unsigned CrcDepth = HoldDepth + 2;
  localparam int unsigned CrcCountW = $clog2(CrcDepth + 1);

  // Signed byte position of CRC byte 0 in a beat, from -3 to 31
  localparam int unsigned PosW = ByteOffW + 1;

  typedef struct packed {
    job_seq_t seq;
    logic first;
    logic last;
    logic write;
    logic fail;
    logic [1:0] rresp;
    logic crc_here;
    logic crc_zero;
    logic crc_pop;
    logic [PosW-1:0] crc_pos;
    beat_t data;
  } hold_t;

  // Feed
  beat_count_t index_q;
  logic data_beat;
  logic last_data;
  logic last_beat;
  logic empty_part;
  logic feed;
  logic crc_room;
  logic crc_in_ready;
  logic [CrcCountW-1:0] crc_owed_q;
  logic [ByteOffW:0] keep_bytes;
  beat_t keep_mask;
  hold_t hold_in;
  logic hold_in_ready;
  logic hold_valid;
  hold_t hold_head;
  logic [HoldW-1:0] hold_count;

  // CRC results
  logic crc_out_valid;
  logic [CrcW-1:0] crc_out;
  logic crc_residue_ok;
  logic crc_in_room;
  logic crc_valid;
  logic [CrcW-1:0] crc_head;
  logic [CrcCountW-1:0] crc_count;

  // Emit
  logic need_crc;
  logic emit;
  logic out_free;
  logic [CrcW-1:0] crc_value;
  logic [BeatW+8*(CrcBytes-1)+CrcW-1:0] crc_wide;
  beat_t crc_field;
  logic fail_q;
  logic [1:0] rresp_q;
  logic out_valid_q;
  logic core_done_q;
  logic buf_done_q;
  logic core_take;
  logic buf_take;
  enc_beat_t core_beat_q;
  enc_pay_meta_t meta_q;

  // Walk the payload beats of the job at the head, data beats first
  assign empty_part = job_i.data_beats == '0;
  assign data_beat = index_q < job_i.data_beats;
  assign last_data = index_q == job_i.data_beats - 1'b1;
  assign last_beat = job_i.made ? index_q == job_i.data_beats : last_data;

  // Hold back a last data beat while its CRC would find no place
  assign crc_room = !(data_beat && last_data) || 32'(crc_owed_q) < CrcDepth;
  assign feed = job_valid_i && hold_in_ready && crc_room &&
      (!data_beat || in_valid_i && crc_in_ready);
  assign in_ready_o = feed && data_beat;
  assign job_ready_o = feed && last_beat;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      index_q <= '0;
      crc_owed_q <= '0;
    end else begin
      if (feed) begin
        index_q <= last_beat ? '0 : index_q + 1'b1;
      end
      crc_owed_q <= crc_owed_q + CrcCountW'(feed && data_beat && last_data) -
          CrcCountW'(emit && hold_head.crc_pop);
    end
  end

  // Keep the bytes of the data part, and zero the rest of its last beat
  assign keep_bytes = last_data && job_i.tail_bytes != '0 ? {1'b0, job_i.tail_bytes} :
      (ByteOffW + 1)'(BeatBytes);

  always_comb begin
    for (int unsigned b = 0; b < BeatBytes; b++) begin
      keep_mask[8*b+:8] = b < 32'(keep_bytes) ? 8'hFF : 8'h00;
    end
  end

  // Place the CRC behind the data part, or at the start of a made beat. A
  // beat made after a straddling CRC takes its upper bytes.
  always_comb begin
    hold_in = '{
        seq: job_i.seq,
        first: index_q == '0,
        last: last_beat,
        write: !(last_beat && job_i.partial),
        fail: data_beat && in_i.rresp[1],
        rresp: in_i.rresp,
        crc_here: 1'b0,
        crc_zero: empty_part,
        crc_pop: last_beat && !empty_part,
        crc_pos: '0,
        data: data_beat ? in_i.data & keep_mask : '0
    };
    if (data_beat && last_data && job_i.tail_bytes != '0) begin
      hold_in.crc_here = 1'b1;
      hold_in.crc_pos  = PosW'(job_i.tail_bytes);
    end
    if (!data_beat) begin
      hold_in.crc_here = 1'b1;
      hold_in.crc_pos  = job_i.tail_bytes == '0 ? '0 : PosW'(job_i.tail_bytes) - PosW'(BeatBytes);
    end
  end

  ks_crc32 u_crc32 (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .in_valid_i      (feed && data_beat),
      .in_ready_o      (crc_in_ready),
      .in_first_i      (index_q == '0),
      .in_last_i       (last_data),
      .in_data_i       (in_i.data),
      .in_bytes_i      (keep_bytes),
      .out_valid_o     (crc_out_valid),
      .out_crc_o       (crc_out),
      .out_residue_ok_o(crc_residue_ok)
  );

  ks_fifo #(
      .WIDTH(CrcW),
      .DEPTH(CrcDepth)
  ) u_crc_queue (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (crc_out_valid),
      .in_ready_o (crc_in_room),
      .in_data_i  (crc_out),
      .out_valid_o(crc_valid),
      .out_ready_i(emit && hold_head.crc_pop),
      .out_data_o (crc_head),
      .count_o    (crc_count)
  );

  ks_fifo #(
      .WIDTH($bits(hold_t)),
      .DEPTH(HoldDepth)
  ) u_hold (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (feed),
      .in_ready_o (hold_in_ready),
      .in_data_i  (hold_in),
      .out_valid_o(hold_valid),
      .out_ready_i(emit),
      .out_data_o (hold_head),
      .count_o    (hold_count)
  );

  // Merge the CRC once it is known, and send the beat both ways
  assign need_crc = hold_head.crc_here && !hold_head.crc_zero;
  assign core_take = core_valid_o && core_ready_i;
  assign buf_take = buf_valid_o && buf_ready_i;
  assign out_free = !out_valid_q || (core_done_q || core_take) && (buf_done_q || buf_take);
  assign emit = hold_valid && out_free && (!need_crc || crc_valid);

  assign crc_value = hold_head.crc_zero ? '0 : crc_head;
  assign crc_wide = {(BeatW + 8 * (CrcBytes - 1))'(0), crc_value} << {hold_head.crc_pos + PosW'(CrcBytes - 1), 3'b000};
  assign crc_field = hold_head.crc_here ? crc_wide[8*(CrcBytes-1)+:BeatW] : '0;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_valid_q <= 1'b0;
      core_done_q <= 1'b0;
      buf_done_q  <= 1'b0;
      fail_q      <= 1'b0;
      rresp_q     <= '0;
    end else begin
      if (out_free) begin
        out_valid_q <= emit;
        core_done_q <= 1'b0;
        buf_done_q  <= 1'b0;
      end else begin
        core_done_q <= core_done_q || core_take;
        buf_done_q  <= buf_done_q || buf_take;
      end

      // Keep the response of the first failing beat of the job
      if (emit) begin
        fail_q <= !hold_head.last && (fail_q || hold_head.fail);
        if (!fail_q && hold_head.fail) begin
          rresp_q <= hold_head.rresp;
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (emit) begin
      core_beat_q <= '{last: hold_head.last, data: hold_head.data | crc_field};
      meta_q <= '{
          seq: hold_head.seq,
          first: hold_head.first,
          last: hold_head.last,
          write: hold_head.write,
          failed: fail_q || hold_head.fail,
          rresp: fail_q ? rresp_q : hold_head.rresp,
          crc: hold_head.last ? crc_value : '0
      };
    end
  end

  assign core_valid_o = out_valid_q && !core_done_q;
  assign core_beat_o  = core_beat_q;
  assign buf_valid_o  = out_valid_q && !buf_done_q;
  assign buf_meta_o   = meta_q;
  assign buf_data_o   = core_beat_q.data;

  // Check the queues
  `KS_ASSERT(hold_no_overflow_a, feed |-> hold_in_ready)
  `KS_ASSERT(hold_no_underflow_a, emit |-> hold_valid)
  `KS_ASSERT(crc_no_overflow_a, crc_out_valid |-> crc_in_room)
  `KS_ASSERT(crc_no_underflow_a, emit && hold_head.crc_pop |-> crc_valid)
  `KS_ASSERT(crc_owed_bound_a, 32'(crc_owed_q) <= CrcDepth)
  `KS_ASSERT(crc_queue_owed_a, crc_count <= crc_owed_q)
  `KS_ASSERT(input_no_underflow_a, in_ready_o |-> in_valid_i)

  // Check the job walk
  `KS_ASSERT(job_beats_a, job_valid_i |-> job_i.made || !empty_part)
  `KS_ASSERT(index_bound_a, job_valid_i |-> index_q <= job_i.data_beats)
  `KS_ASSERT(crc_pos_range_a, feed && hold_in.crc_here |-> $signed(hold_in.crc_pos) > -$signed
                              (PosW'(CrcBytes)))

  // Check the handshakes
  `KS_ASSERT(job_stable_a, job_valid_i && !job_ready_o |=> job_valid_i && $stable(job_i))
  `KS_ASSERT(in_stable_a, in_valid_i && !in_ready_o |=> in_valid_i && $stable(in_i))
  `KS_ASSERT(core_stable_a, core_valid_o && !core_ready_i |=> core_valid_o && $stable(core_beat_o))
  `KS_ASSERT(buf_stable_a, buf_valid_o && !buf_ready_i |=> buf_valid_o && $stable
                           ({buf_meta_o, buf_data_o}))
  `KS_ASSERT_KNOWN(core_valid_known_a, core_valid_o)
  `KS_ASSERT_KNOWN(buf_valid_known_a, buf_valid_o)

  // Cover a held CRC, a straddling CRC and a failed job
  `KS_COVER(crc_wait_c, hold_valid && need_crc && !crc_valid)
  `KS_COVER(straddle_c, emit && hold_head.crc_here && $signed(hold_head.crc_pos) < 0)
  `KS_COVER(failed_job_c, emit && hold_head.last && (fail_q || hold_head.fail))

  logic unused_crc;
  assign unused_crc = ^{crc_residue_ok, hold_count, crc_wide[$bits(
      crc_wide
  )-1:BeatW+8*(CrcBytes-1)], crc_wide[8*(CrcBytes-1)-1:0]};

endmodule
