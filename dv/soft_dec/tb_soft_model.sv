// Behavioural soft decoder for the testbench self-check

// Built in place of the RTL with +define+KS_SOFT_MODEL, so that the bus
// models and checks of tb_soft_dec can be run against the reference alone.
// With +model_fault it corrupts one payload bit of every fourth converged
// frame, and the testbench must then fail.
/* verilator lint_off BLKSEQ */
/* verilator lint_off UNUSEDSIGNAL */
/* verilator lint_off UNUSEDPARAM */

module tb_soft_model
  import ks_pkg::*;
  import ks_ref_code_pkg::*;
  import ks_ref_soft_pkg::*;
#(
    parameter int unsigned LANES = 128,
    parameter int unsigned MAX_Z = 256
) (
    input  logic          clk_i,
    input  logic          rst_ni,
    input  soft_cfg_t     cfg_i,
    input  logic          disp_valid_i,
    output logic          disp_ready_o,
    input  soft_disp_t    disp_i,
    output logic          list_req_valid_o,
    input  logic          list_req_ready_i,
    output profile_t      list_req_profile_o,
    input  logic          list_valid_i,
    output logic          list_ready_o,
    input  circ_beat_t    list_i,
    input  logic          inval_valid_i,
    input  profile_t      inval_profile_i,
    output logic          llr_req_valid_o,
    input  logic          llr_req_ready_i,
    output llr_key_t      llr_req_o,
    input  logic          llr_rsp_valid_i,
    input  llr_set_t      llr_rsp_i,
    output logic          rd_req_valid_o,
    input  logic          rd_req_ready_i,
    output stg_read_t     rd_req_o,
    input  logic          rd_data_valid_i,
    input  beat_t         rd_data_i,
    output logic          free_valid_o,
    input  logic          free_ready_i,
    output slot_t         free_slot_o,
    output logic          res_valid_o,
    input  logic          res_ready_i,
    output soft_result_t  res_o,
    output logic          pay_valid_o,
    input  logic          pay_ready_i,
    output payload_beat_t pay_o,
    input  logic          pay_credit_i
);

  ref_profile copy;
  profile_t copy_profile;
  gen_t copy_gen;
  bit copy_valid;
  bit fault;
  int unsigned frames;

  initial fault = $test$plusargs("model_fault");

  // Drop the copy on an invalidate of its profile
  always @(posedge clk_i) begin
    if (rst_ni && inval_valid_i && inval_profile_i == copy_profile) copy_valid = 0;
  end

  task automatic idle_outputs();
    disp_ready_o <= 1'b0;
    list_req_valid_o <= 1'b0;
    list_ready_o <= 1'b0;
    llr_req_valid_o <= 1'b0;
    rd_req_valid_o <= 1'b0;
    free_valid_o <= 1'b0;
    res_valid_o <= 1'b0;
    pay_valid_o <= 1'b0;
  endtask

  task automatic fetch_list(profile_t number);
    circ_beat_t beat;
    list_req_valid_o   <= 1'b1;
    list_req_profile_o <= number;
    do @(posedge clk_i); while (!list_req_ready_i);
    list_req_valid_o <= 1'b0;
    list_ready_o <= 1'b1;
    copy = null;
    forever begin
      @(posedge clk_i);
      if (!list_valid_i) continue;
      beat = list_i;
      if (copy == null)
        copy = new("list", int'(beat.geom.mb), int'(beat.geom.nb), int'(beat.geom.z));
      copy.add_entry(int'(beat.row), int'(beat.col), int'(beat.shift));
      copy_gen = beat.gen;
      if (beat.last) break;
    end
    list_ready_o <= 1'b0;
    copy_profile = number;
    copy_valid   = 1;
  endtask

  task automatic fetch_llr(llr_key_t key, output llr_set_t set);
    llr_req_valid_o <= 1'b1;
    llr_req_o <= key;
    do @(posedge clk_i); while (!llr_req_ready_i);
    llr_req_valid_o <= 1'b0;
    do @(posedge clk_i); while (!llr_rsp_valid_i);
    set = llr_rsp_i;
  endtask

  // Read every row of the planes and free each slot after its last request
  task automatic load_planes(soft_disp_t d, int unsigned planes, int unsigned beats,
                             output ref_word_t plane[MaxReadSlots][]);
    int unsigned total = planes * beats;
    int unsigned taken = 0;
    foreach (plane[b]) begin
      plane[b] = new[beats];
      foreach (plane[b][r]) plane[b][r] = '0;
    end
    fork
      begin
        for (int unsigned b = 0; b < planes; b++) begin
          for (int unsigned r = 0; r < beats; r++) begin
            rd_req_valid_o <= 1'b1;
            rd_req_o.slot  <= d.slot[b];
            rd_req_o.plane <= 2'(b);
            rd_req_o.beat  <= BeatIndexW'(r);
            do @(posedge clk_i); while (!rd_req_ready_i);
          end
          rd_req_valid_o <= 1'b0;
          free_valid_o   <= 1'b1;
          free_slot_o    <= d.slot[b];
          do @(posedge clk_i); while (!free_ready_i);
          free_valid_o <= 1'b0;
        end
      end
      begin
        while (taken < total) begin
          @(posedge clk_i);
          if (rd_data_valid_i) begin
            plane[taken/beats][taken%beats] = rd_data_i;
            taken++;
          end
        end
      end
    join
  endtask

  task automatic run();
    soft_disp_t d;
    soft_cfg_t cfg;
    llr_set_t llr;
    ref_word_t plane[MaxReadSlots][];
    ref_word_t empty[];
    byte unsigned index[];
    ref_soft_result_t r;
    ref_word_t beats[];
    soft_result_t result;
    int unsigned planes;
    forever begin
      disp_ready_o <= 1'b1;
      do @(posedge clk_i); while (!disp_valid_i);
      disp_ready_o <= 1'b0;
      d = disp_i;
      cfg = cfg_i;
      planes = (d.strobes == 3) ? 2 : 3;
      if (!copy_valid || copy_profile != d.profile || copy_gen != d.gen) fetch_list(d.profile);
      fetch_llr(ref_llr_key(d.profile, int'(d.page_type), int'(d.bucket), int'(d.strobes)), llr);
      load_planes(d, planes, copy.plane_beats(), plane);
      if (planes == 2) plane[2] = empty;
      ref_soft_index(copy, plane[0], plane[1], plane[2], index);
      r = ref_soft_decode(copy, index, int'(d.strobes), llr, int'(cfg.max_iter), int'(cfg.norm));
      frames++;

      // Report, then send the payload of a converged frame
      result = ref_to_soft_result(d.ctx, r);
      res_valid_o <= 1'b1;
      res_o <= result;
      do @(posedge clk_i); while (!res_ready_i);
      res_valid_o <= 1'b0;
      if (!r.converged) continue;
      ref_payload_beats(copy, r.bits, beats);
      if (fault && frames % 4 == 0) beats[0][5] = !beats[0][5];
      while (!pay_credit_i) @(posedge clk_i);
      foreach (beats[b]) begin
        pay_valid_o <= 1'b1;
        pay_o.ctx   <= d.ctx;
        pay_o.bytes <= PayloadBytesW'(copy.payload_bytes());
        pay_o.last  <= (b == beats.size() - 1);
        pay_o.data  <= beats[b];
        do @(posedge clk_i); while (!pay_ready_i);
      end
      pay_valid_o <= 1'b0;
    end
  endtask

  initial begin
    copy_valid = 0;
    copy_profile = '0;
    frames = 0;
    idle_outputs();
    forever begin
      wait (rst_ni === 1'b1);
      fork
        run();
        @(negedge rst_ni);
      join_any
      disable fork;
      idle_outputs();
      copy_valid = 0;
    end
  end

endmodule

/* verilator lint_on UNUSEDPARAM */
/* verilator lint_on UNUSEDSIGNAL */
/* verilator lint_on BLKSEQ */
