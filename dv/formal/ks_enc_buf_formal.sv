// Encoder codeword buffer proof harness

module ks_enc_buf_formal
  import ks_pkg::*;
  import ks_enc_pkg::*;
#(
    parameter int unsigned SLOT_BEATS = 4,
    parameter int unsigned MAX_JOBS   = 3
) (
    input logic clk_i,
    input logic rst_ni,

    // New job: payload beats less one, a partial last beat, parity beats
    // less one
    input logic new_valid_i,
    input logic new_payload_i,
    input logic new_partial_i,
    input logic new_parity_i,

    input logic pay_go_i,
    input logic par_go_i,
    input logic read_go_i,
    input logic release_go_i
);

  localparam int unsigned CountW = $clog2(MAX_JOBS + 1);

  typedef struct packed {
    job_seq_t seq;
    logic [1:0] payload;
    logic partial;
    logic [1:0] parity;
  } job_t;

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

  logic pay_valid, pay_ready;
  enc_pay_meta_t pay_meta;
  logic par_valid, par_ready, par_last;
  logic [EncSlots-1:0] complete;
  enc_slot_info_t [EncSlots-1:0] info;
  logic rd_valid;
  slot_idx_t rd_slot;
  beat_count_t rd_beat;
  logic rd_data;
  logic [EncSlots-1:0] release_slot;

  // Jobs whose payload waits, and jobs whose parity waits
  job_t [MAX_JOBS-1:0] pay_q, par_q;
  logic [CountW-1:0] pay_count_q, par_count_q;
  logic [CountW-1:0] open_q;
  job_seq_t seq_q;
  job_t new_job;
  logic create;
  logic pay_valid_q;
  logic [1:0] pay_beat_q;
  logic pay_last;
  logic pay_pop;
  logic par_sent_q;
  logic par_push;
  logic par_valid_q;
  logic [1:0] par_beat_q;
  logic par_pop;
  logic done;

  assign new_job = '{
          seq: seq_q,
          payload: {1'b0, new_payload_i} + 2'd1,
          partial: new_partial_i,
          parity: {1'b0, new_parity_i} + 2'd1
      };
  assign create = new_valid_i && 32'(open_q) < MAX_JOBS;

  // Offer the payload beats of the oldest job, each held until taken
  assign pay_last = pay_beat_q == pay_q[0].payload - 1'b1;
  assign pay_valid = pay_valid_q;
  assign pay_meta = '{
          seq: pay_q[0].seq,
          first: pay_beat_q == '0,
          last: pay_last,
          write: !(pay_last && pay_q[0].partial),
          failed: 1'b0,
          rresp: '0,
          crc: '0
      };
  assign pay_pop = pay_valid && pay_ready && pay_last;

  // Queue the parity once the last payload beat is offered, as the core can
  // take that beat before the buffer does
  assign par_push = pay_valid_q && pay_last && !par_sent_q;
  assign par_valid = par_valid_q;
  assign par_last = par_beat_q == par_q[0].parity - 1'b1;
  assign par_pop = par_valid && par_ready && par_last;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pay_q <= '0;
      par_q <= '0;
      pay_count_q <= '0;
      par_count_q <= '0;
      open_q <= '0;
      seq_q <= '0;
      pay_valid_q <= 1'b0;
      pay_beat_q <= '0;
      par_sent_q <= 1'b0;
      par_valid_q <= 1'b0;
      par_beat_q <= '0;
    end else begin
      open_q <= open_q + CountW'(create) - CountW'(done);
      if (create) begin
        seq_q <= seq_q + 1'b1;
      end

      if (pay_pop) begin
        for (int unsigned i = 0; i + 1 < MAX_JOBS; i++) begin
          pay_q[i] <= pay_q[i+1];
        end
      end
      if (create) begin
        pay_q[32'(pay_count_q)-32'(pay_pop)] <= new_job;
      end
      pay_count_q <= pay_count_q + CountW'(create) - CountW'(pay_pop);

      if (pay_valid && pay_ready) begin
        pay_beat_q  <= pay_last ? '0 : pay_beat_q + 1'b1;
        pay_valid_q <= 1'b0;
      end else if (!pay_valid_q && pay_count_q != '0 && pay_go_i) begin
        pay_valid_q <= 1'b1;
      end
      if (pay_pop) begin
        par_sent_q <= 1'b0;
      end else if (par_push) begin
        par_sent_q <= 1'b1;
      end

      if (par_pop) begin
        for (int unsigned i = 0; i + 1 < MAX_JOBS; i++) begin
          par_q[i] <= par_q[i+1];
        end
      end
      if (par_push) begin
        par_q[32'(par_count_q)-32'(par_pop)] <= pay_q[0];
      end
      par_count_q <= par_count_q + CountW'(par_push) - CountW'(par_pop);
      if (par_valid && par_ready) begin
        par_beat_q  <= par_last ? '0 : par_beat_q + 1'b1;
        par_valid_q <= 1'b0;
      end else if (!par_valid_q && par_count_q != '0 && par_go_i) begin
        par_valid_q <= 1'b1;
      end
    end
  end

  // Read each complete codeword in slot order, whole or not at all, then
  // release it
  slot_idx_t out_slot_q;
  beat_count_t out_beat_q;
  logic out_read_done_q;

  assign rd_valid = complete[out_slot_q] && !out_read_done_q && read_go_i;
  assign rd_slot = out_slot_q;
  assign rd_beat = out_beat_q;
  assign done = complete[out_slot_q] && release_go_i && !rd_valid;

  always_comb begin
    release_slot = '0;
    release_slot[out_slot_q] = done;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_slot_q <= '0;
      out_beat_q <= '0;
      out_read_done_q <= 1'b0;
    end else begin
      if (rd_valid) begin
        if (out_beat_q + 1'b1 == info[out_slot_q].beats) begin
          out_beat_q <= '0;
          out_read_done_q <= 1'b1;
        end else begin
          out_beat_q <= out_beat_q + 1'b1;
        end
      end
      if (done) begin
        out_slot_q <= out_slot_q + 1'b1;
        out_beat_q <= '0;
        out_read_done_q <= 1'b0;
      end
    end
  end

  ks_enc_buf #(
      .WIDTH     (1),
      .SLOT_BEATS(SLOT_BEATS)
  ) u_buf (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .pay_valid_i(pay_valid),
      .pay_ready_o(pay_ready),
      .pay_meta_i (pay_meta),
      .pay_data_i (1'b0),
      .par_valid_i(par_valid),
      .par_ready_o(par_ready),
      .par_last_i (par_last),
      .par_data_i (1'b1),
      .complete_o (complete),
      .info_o     (info),
      .rd_valid_i (rd_valid),
      .rd_slot_i  (rd_slot),
      .rd_beat_i  (rd_beat),
      .rd_data_o  (rd_data),
      .release_i  (release_slot)
  );

  // Check that each codeword holds its own job and length
  logic [  CountW-1:0] out_count_q;
  job_t [MAX_JOBS-1:0] out_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_q <= '0;
      out_count_q <= '0;
    end else begin
      if (done) begin
        for (int unsigned i = 0; i + 1 < MAX_JOBS; i++) begin
          out_q[i] <= out_q[i+1];
        end
      end
      if (create) begin
        out_q[32'(out_count_q)-32'(done)] <= new_job;
      end
      out_count_q <= out_count_q + CountW'(create) - CountW'(done);
    end
  end

  codeword_job_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (!complete[out_slot_q] ||
      out_count_q != '0 && info[out_slot_q].seq == out_q[0].seq));
  codeword_length_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (!complete[out_slot_q] ||
      32'(info[out_slot_q].beats) == 32'(out_q[0].payload) - 32'(out_q[0].partial) +
      32'(out_q[0].parity)));

  logic unused;
  assign unused = rd_data;

endmodule
