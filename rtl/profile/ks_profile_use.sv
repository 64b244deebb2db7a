// Profile acquire, release and use counts

`include "ks_assert.svh"

module ks_profile_use
  import ks_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // A PROF_CMD write arriving, served alone in the next cycle
    input logic cmd_write_i,

    // Read acquire and release
    input  logic         acq_valid_i,
    output logic         acq_ready_o,
    input  profile_t     acq_profile_i,
    output logic         acq_rsp_valid_o,
    output acquire_rsp_t acq_rsp_o,

    input  logic     rel_valid_i,
    output logic     rel_ready_o,
    input  profile_t rel_profile_i,

    // Program acquire and release
    input  logic             enc_acq_valid_i,
    output logic             enc_acq_ready_o,
    input  profile_t         enc_acq_profile_i,
    output logic             enc_acq_rsp_valid_o,
    output enc_acquire_rsp_t enc_acq_rsp_o,

    input  logic     enc_rel_valid_i,
    output logic     enc_rel_ready_o,
    input  profile_t enc_rel_profile_i,

    // Profile state
    input logic         [NumProfiles-1:0] valid_i,
    input logic         [NumProfiles-1:0] encodable_i,
    input gen_t         [NumProfiles-1:0] gen_i,
    input geom_t        [NumProfiles-1:0] geom_i,
    input parity_info_t [NumProfiles-1:0] parity_i,

    output logic [NumProfiles-1:0] in_use_o
);

  // Leave room for 64 program uses beside every context, well above the
  // encoder's EncUses
  localparam int unsigned EncUseMax = 64;
  localparam int unsigned UseMax = MaxCtx + EncUseMax;
  localparam int unsigned UseW = $clog2(UseMax + 1);

  logic acq_ready_q;
  logic acq_fire;
  logic acq_ok;
  logic acq_rsp_valid_q;
  acquire_rsp_t acq_rsp_q;
  logic rel_ready_q;
  logic rel_fire;
  logic enc_acq_ready_q;
  logic enc_acq_fire;
  logic enc_acq_ok;
  logic enc_acq_rsp_valid_q;
  enc_acquire_rsp_t enc_acq_rsp_q;
  logic enc_rel_ready_q;
  logic enc_rel_fire;
  logic [NumProfiles-1:0][UseW-1:0] use_d, use_q;
  logic [NumProfiles-1:0] in_use;

  // Hold off both acquire ports in the cycle that serves a profile command
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      acq_ready_q <= 1'b0;
      rel_ready_q <= 1'b0;
      enc_acq_ready_q <= 1'b0;
      enc_rel_ready_q <= 1'b0;
    end else begin
      acq_ready_q <= !cmd_write_i;
      rel_ready_q <= 1'b1;
      enc_acq_ready_q <= !cmd_write_i;
      enc_rel_ready_q <= 1'b1;
    end
  end

  assign acq_fire = acq_valid_i && acq_ready_q;
  assign rel_fire = rel_valid_i && rel_ready_q;
  assign acq_ok = valid_i[acq_profile_i];
  assign enc_acq_fire = enc_acq_valid_i && enc_acq_ready_q;
  assign enc_rel_fire = enc_rel_valid_i && enc_rel_ready_q;
  assign enc_acq_ok = valid_i[enc_acq_profile_i] && encodable_i[enc_acq_profile_i];

  // Answer each acquire one cycle after its handshake
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      acq_rsp_valid_q <= 1'b0;
      enc_acq_rsp_valid_q <= 1'b0;
    end else begin
      acq_rsp_valid_q <= acq_fire;
      enc_acq_rsp_valid_q <= enc_acq_fire;
    end
  end

  always_ff @(posedge clk_i) begin
    if (acq_fire) begin
      acq_rsp_q <= '{ok: acq_ok, gen: gen_i[acq_profile_i], geom: geom_i[acq_profile_i]};
    end
    if (enc_acq_fire) begin
      enc_acq_rsp_q <= '{
          ok: enc_acq_ok,
          valid: valid_i[enc_acq_profile_i],
          encodable: encodable_i[enc_acq_profile_i],
          gen: gen_i[enc_acq_profile_i],
          geom: geom_i[enc_acq_profile_i],
          parity: parity_i[enc_acq_profile_i]
      };
    end
  end

  // Count uses, up to two acquires and two releases a cycle
  logic [NumProfiles-1:0][1:0] use_up;
  logic [NumProfiles-1:0][1:0] use_down;

  always_comb begin
    for (int unsigned p = 0; p < NumProfiles; p++) begin
      use_up[p] = 2'(acq_fire && acq_ok && acq_profile_i == ProfileW'(p)) +
          2'(enc_acq_fire && enc_acq_ok && enc_acq_profile_i == ProfileW'(p));
      use_down[p] = 2'(rel_fire && rel_profile_i == ProfileW'(p)) +
          2'(enc_rel_fire && enc_rel_profile_i == ProfileW'(p));
      use_d[p] = use_q[p] + UseW'(use_up[p]) - UseW'(use_down[p]);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      use_q <= '0;
    end else begin
      use_q <= use_d;
    end
  end

  for (genvar p = 0; p < NumProfiles; p++) begin : g_in_use
    assign in_use[p] = use_q[p] != '0;
  end

  assign acq_ready_o = acq_ready_q;
  assign acq_rsp_valid_o = acq_rsp_valid_q;
  assign acq_rsp_o = acq_rsp_q;
  assign rel_ready_o = rel_ready_q;
  assign enc_acq_ready_o = enc_acq_ready_q;
  assign enc_acq_rsp_valid_o = enc_acq_rsp_valid_q;
  assign enc_acq_rsp_o = enc_acq_rsp_q;
  assign enc_rel_ready_o = enc_rel_ready_q;
  assign in_use_o = in_use;

  // Check the handshakes of both clients
  `KS_ASSERT(acq_ready_reset_a, $rose(rst_ni) |-> !acq_ready_o)
  `KS_ASSERT(enc_acq_ready_reset_a, $rose(rst_ni) |-> !enc_acq_ready_o)
  `KS_ASSERT(acq_stable_a, acq_valid_i && !acq_ready_o |=> acq_valid_i && $stable(acq_profile_i))
  `KS_ASSERT(rel_stable_a, rel_valid_i && !rel_ready_o |=> rel_valid_i && $stable(rel_profile_i))
  `KS_ASSERT(enc_acq_stable_a, enc_acq_valid_i && !enc_acq_ready_o |=> enc_acq_valid_i && $stable
                               (enc_acq_profile_i))
  `KS_ASSERT(enc_rel_stable_a, enc_rel_valid_i && !enc_rel_ready_o |=> enc_rel_valid_i && $stable
                               (enc_rel_profile_i))
  `KS_ASSERT(acq_rsp_after_fire_a, acq_rsp_valid_o == $past(acq_fire))
  `KS_ASSERT(enc_rsp_after_fire_a, enc_acq_rsp_valid_o == $past(enc_acq_fire))
  `KS_ASSERT(
      enc_rsp_ok_encodable_a,
      enc_acq_rsp_valid_o |-> enc_acq_rsp_o.ok == (enc_acq_rsp_o.valid && enc_acq_rsp_o.encodable))

  // Check the use counts
  `KS_ASSERT(use_no_underflow_a, rel_fire |-> in_use[rel_profile_i])
  `KS_ASSERT(enc_use_no_underflow_a, enc_rel_fire |-> in_use[enc_rel_profile_i])
  for (genvar p = 0; p < NumProfiles; p++) begin : g_use_check
    `KS_ASSERT(use_bound_a, 32'(use_q[p]) <= UseMax)
    `KS_ASSERT(use_only_valid_a, in_use[p] |-> valid_i[p])
    `KS_ASSERT(use_down_held_a, 32'(use_down[p]) <= 32'(use_q[p]))
  end

  `KS_ASSERT_KNOWN(acq_ready_known_a, acq_ready_o)
  `KS_ASSERT_KNOWN(enc_acq_ready_known_a, enc_acq_ready_o)
  `KS_ASSERT_KNOWN(enc_rsp_valid_known_a, enc_acq_rsp_valid_o)

  // Check the room for program uses. The reference vanishes with the checks,
  // so synthesis of the unit alone needs no encoder package.
  `KS_ASSERT_INIT(g_enc_uses_check, ks_enc_pkg::EncUses <= EncUseMax)

endmodule
