// Codeword buffer of two slots

`include "ks_assert.svh"

module ks_enc_buf
  import ks_pkg::*;
  import ks_enc_pkg::*;
#(
    parameter int unsigned MAX_Z = 256,
    parameter int unsigned WIDTH = BeatW,
    parameter int unsigned SLOT_BEATS = (MaxCols * MAX_Z + BeatW - 1) / BeatW,
    localparam int unsigned AddrWidth = $clog2(EncSlots * SLOT_BEATS)
) (
    input logic clk_i,
    input logic rst_ni,

    input  logic                      pay_valid_i,
    output logic                      pay_ready_o,
    input  enc_pay_meta_t             pay_meta_i,
    input  logic          [WIDTH-1:0] pay_data_i,

    input  logic             par_valid_i,
    output logic             par_ready_o,
    input  logic             par_last_i,
    input  logic [WIDTH-1:0] par_data_i,

    output logic           [EncSlots-1:0] complete_o,
    output enc_slot_info_t [EncSlots-1:0] info_o,

    input  logic                    rd_valid_i,
    input  slot_idx_t               rd_slot_i,
    input  beat_count_t             rd_beat_i,
    output logic        [WIDTH-1:0] rd_data_o,

    input logic [EncSlots-1:0] release_i
);

  typedef enum logic [1:0] {
    SlotFree,
    SlotPayload,
    SlotParity,
    SlotComplete
  } slot_state_e;

  slot_state_e [EncSlots-1:0] state_q;
  enc_slot_info_t [EncSlots-1:0] info_q;
  beat_count_t [EncSlots-1:0] fill_q;
  slot_idx_t pay_slot_q;
  slot_idx_t par_slot_q;
  logic pay_slot_ok;
  logic pay_fire;
  logic par_fire;
  logic pay_write;
  logic we;
  slot_idx_t write_slot;
  logic [AddrWidth-1:0] waddr;
  logic [AddrWidth-1:0] raddr;

  // Give the parity writes the port. A payload beat starts a slot only when
  // it is free, and continues the slot it started.
  assign par_ready_o = state_q[par_slot_q] == SlotParity;
  assign par_fire = par_valid_i && par_ready_o;

  assign pay_slot_ok = pay_meta_i.first ? state_q[pay_slot_q] == SlotFree :
      state_q[pay_slot_q] == SlotPayload;
  assign pay_ready_o = pay_slot_ok && !(pay_meta_i.write && par_fire);
  assign pay_fire = pay_valid_i && pay_ready_o;
  assign pay_write = pay_fire && pay_meta_i.write;

  assign we = par_fire || pay_write;
  assign write_slot = par_fire ? par_slot_q : pay_slot_q;
  assign waddr = AddrWidth'(32'(write_slot) * SLOT_BEATS) + AddrWidth'(fill_q[write_slot]);
  assign raddr = AddrWidth'(32'(rd_slot_i) * SLOT_BEATS) + AddrWidth'(rd_beat_i);

  ks_ram_1r1w #(
      .WIDTH(WIDTH),
      .DEPTH(EncSlots * SLOT_BEATS)
  ) u_ram (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .we_i   (we),
      .waddr_i(waddr),
      .wdata_i(par_fire ? par_data_i : pay_data_i),
      .re_i   (rd_valid_i),
      .raddr_i(raddr),
      .rdata_o(rd_data_o)
  );

  // Move each slot from its first payload beat to its release
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= {EncSlots{SlotFree}};
      fill_q <= '0;
      pay_slot_q <= '0;
      par_slot_q <= '0;
    end else begin
      for (int unsigned s = 0; s < EncSlots; s++) begin
        if (release_i[s]) begin
          state_q[s] <= SlotFree;
          fill_q[s]  <= '0;
        end
      end
      if (pay_fire) begin
        if (pay_meta_i.last) begin
          state_q[pay_slot_q] <= SlotParity;
          pay_slot_q <= pay_slot_q + 1'b1;
        end else if (pay_meta_i.first) begin
          state_q[pay_slot_q] <= SlotPayload;
        end
      end
      if (pay_write) begin
        fill_q[pay_slot_q] <= fill_q[pay_slot_q] + 1'b1;
      end
      if (par_fire) begin
        fill_q[par_slot_q] <= fill_q[par_slot_q] + 1'b1;
        if (par_last_i) begin
          state_q[par_slot_q] <= SlotComplete;
          par_slot_q <= par_slot_q + 1'b1;
        end
      end
    end
  end

  // Keep the job, its read outcome and its CRC, and the plane length
  always_ff @(posedge clk_i) begin
    if (pay_fire && pay_meta_i.first) begin
      info_q[pay_slot_q].seq <= pay_meta_i.seq;
    end
    if (pay_fire && pay_meta_i.last) begin
      info_q[pay_slot_q].failed <= pay_meta_i.failed;
      info_q[pay_slot_q].rresp <= pay_meta_i.rresp;
      info_q[pay_slot_q].crc <= pay_meta_i.crc;
    end
    if (par_fire && par_last_i) begin
      info_q[par_slot_q].beats <= fill_q[par_slot_q] + 1'b1;
    end
  end

  for (genvar s = 0; s < EncSlots; s++) begin : g_slot_out
    assign complete_o[s] = state_q[s] == SlotComplete;
  end
  assign info_o = info_q;

  // Check parameters
  `KS_ASSERT_INIT(g_slots_check, EncSlots == 2)
  `KS_ASSERT_INIT(g_beats_check, SLOT_BEATS >= 2 && SLOT_BEATS < 256)

  // Check the handshakes
  `KS_ASSERT(pay_stable_a, pay_valid_i && !pay_ready_o |=> pay_valid_i && $stable
                           ({pay_meta_i, pay_data_i}))
  `KS_ASSERT(par_stable_a, par_valid_i && !par_ready_o |=> par_valid_i && $stable
                           ({par_last_i, par_data_i}))
  `KS_ASSERT_KNOWN(pay_ready_known_a, pay_ready_o)
  `KS_ASSERT_KNOWN(par_ready_known_a, par_ready_o)

  // Check that a slot is written within its codeword and read only whole
  `KS_PROVE(fill_bound_a, !we || 32'(fill_q[write_slot]) < SLOT_BEATS)
  `KS_PROVE(read_complete_a, !rd_valid_i || state_q[rd_slot_i] == SlotComplete)
  `KS_PROVE(read_in_plane_a, !rd_valid_i || rd_beat_i < info_q[rd_slot_i].beats)
  `KS_PROVE(release_complete_a, !release_i[0] || state_q[0] == SlotComplete)
  `KS_PROVE(release_complete_1_a, !release_i[1] || state_q[1] == SlotComplete)
  `KS_PROVE(slot_order_a, pay_slot_q == par_slot_q || state_q[par_slot_q] != SlotFree)
  `KS_PROVE(free_empty_a, state_q[0] != SlotFree || fill_q[0] == '0)
  `KS_PROVE(free_empty_1_a, state_q[1] != SlotFree || fill_q[1] == '0)

`ifndef KS_ASSERT_OFF
  // Follow the owner of each slot apart from the slot pointers, from the
  // order of the payload jobs and of their parity
  localparam int unsigned Owners = EncSlots + 1;

  logic [EncSlots-1:0] owned_q;
  job_seq_t [EncSlots-1:0] owner_q;
  job_seq_t [Owners-1:0] parity_seq_q;
  logic [$clog2(Owners+1)-1:0] parity_count_q;
  logic pay_started;

  assign pay_started = pay_fire && pay_meta_i.first;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      owned_q <= '0;
      owner_q <= '0;
      parity_seq_q <= '0;
      parity_count_q <= '0;
    end else begin
      for (int unsigned s = 0; s < EncSlots; s++) begin
        if (release_i[s]) begin
          owned_q[s] <= 1'b0;
        end
      end
      if (pay_started) begin
        owned_q[pay_slot_q] <= 1'b1;
        owner_q[pay_slot_q] <= pay_meta_i.seq;
      end

      // Queue each job whose payload is whole for its parity
      if (par_fire && par_last_i) begin
        for (int unsigned i = 0; i + 1 < Owners; i++) begin
          parity_seq_q[i] <= parity_seq_q[i+1];
        end
      end
      if (pay_fire && pay_meta_i.last) begin
        parity_seq_q[32'(parity_count_q)-32'(par_fire&&par_last_i)] <= pay_meta_i.seq;
      end
      parity_count_q <= parity_count_q + $bits(
          parity_count_q
      )'(pay_fire && pay_meta_i.last) - $bits(
          parity_count_q
      )'(par_fire && par_last_i);
    end
  end

  // Check that a slot has one owner and is written only by the job that owns it
  `KS_PROVE(owned_state_a, owned_q[0] == (state_q[0] != SlotFree))
  `KS_PROVE(owned_state_1_a, owned_q[1] == (state_q[1] != SlotFree))
  `KS_PROVE(one_owner_a, !(owned_q[0] && owned_q[1]) || owner_q[0] != owner_q[1])
  `KS_PROVE(start_free_slot_a, !pay_started || !owned_q[pay_slot_q])
  `KS_PROVE(
      pay_owner_a,
      !(pay_fire && !pay_meta_i.first) || owned_q[pay_slot_q] && owner_q[pay_slot_q] == pay_meta_i.seq)
  `KS_PROVE(par_expected_a, !par_fire || parity_count_q != '0)
  `KS_PROVE(par_owner_a, !par_fire || owned_q[par_slot_q] && owner_q[par_slot_q] == parity_seq_q[0])
  `KS_PROVE(parity_count_bound_a, 32'(parity_count_q) <= EncSlots)
  `KS_PROVE(read_owned_a, !rd_valid_i || owned_q[rd_slot_i])

  // Cover both slots holding a codeword
  `KS_COVER(both_full_c, owned_q == '1)
  `KS_COVER(both_complete_c, state_q[0] == SlotComplete && state_q[1] == SlotComplete)
  `KS_COVER(parity_blocks_payload_c, pay_valid_i && pay_meta_i.write && pay_slot_ok && par_fire)
`endif

endmodule
