// Circulant list fetch

`include "ks_assert.svh"

module ks_profile_list
  import ks_pkg::*;
#(
    localparam int unsigned ListAddrW = $clog2(NumProfiles * MaxEntries),
    localparam int unsigned EntryCountW = $clog2(MaxEntries + 1),
    localparam int unsigned ListW = BlockRowW + BlockColW + ShiftW + 1
) (
    input logic clk_i,
    input logic rst_ni,

    input  logic     list_req_valid_i,
    output logic     list_req_ready_o,
    input  profile_t list_req_profile_i,

    output logic       list_valid_o,
    input  logic       list_ready_i,
    output circ_beat_t list_o,

    // Profile state
    input logic  [NumProfiles-1:0]                  valid_i,
    input gen_t  [NumProfiles-1:0]                  gen_i,
    input geom_t [NumProfiles-1:0]                  geom_i,
    input logic  [NumProfiles-1:0][EntryCountW-1:0] count_i,

    // List RAM read, granted when the load does not use the port
    output logic                 ram_req_o,
    output logic [ListAddrW-1:0] ram_addr_o,
    input  logic                 ram_gnt_i,
    input  logic [    ListW-1:0] ram_rdata_i
);

  // Fetch in progress
  logic start;
  logic ready_q;
  logic active_q;
  logic issue_done_q;
  profile_t profile_q;
  logic listed_q;
  gen_t gen_q;
  geom_t geom_q;
  logic [EntryCountW-1:0] issue_index_q;
  logic [EntryCountW-1:0] last_index_q;
  logic [ListAddrW-1:0] addr_q;
  logic start_listed;

  // Read pipeline and output buffer
  logic issue;
  logic in_flight_q;
  logic in_flight_last_q;
  logic [1:0] pending;
  logic out_valid_q;
  logic skid_valid_q;
  logic pop;
  logic head_free;
  circ_beat_t out_q;
  circ_beat_t skid_q;
  circ_beat_t arrive_beat;

  // Entry fields as stored by the load
  block_row_t entry_row;
  block_col_t entry_col;
  shift_t entry_shift;
  logic entry_row_last;

  assign {entry_row, entry_col, entry_shift, entry_row_last} = ram_rdata_i;

  // Take one request at a time
  assign start = list_req_valid_i && ready_q;
  assign start_listed = valid_i[list_req_profile_i] && count_i[list_req_profile_i] != '0;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ready_q  <= 1'b0;
      active_q <= 1'b0;
    end else begin
      if (start) begin
        active_q <= 1'b1;
      end else if (pop && out_q.last) begin
        active_q <= 1'b0;
      end
      ready_q <= !start && !(active_q && !(pop && out_q.last));
    end
  end

  // Latch the profile state for the whole fetch
  always_ff @(posedge clk_i) begin
    if (start) begin
      profile_q <= list_req_profile_i;
      listed_q <= start_listed;
      gen_q <= gen_i[list_req_profile_i];
      geom_q <= geom_i[list_req_profile_i];
      last_index_q <= start_listed ? count_i[list_req_profile_i] - 1'b1 : '0;
    end
  end

  // Read one entry a cycle while the buffer has room for it
  assign pending = 2'(out_valid_q) + 2'(skid_valid_q) + 2'(in_flight_q);
  assign ram_req_o = active_q && !issue_done_q && pending <= 2'd1 + 2'(pop);
  assign ram_addr_o = addr_q;
  assign issue = ram_req_o && ram_gnt_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      issue_done_q <= 1'b0;
      in_flight_q  <= 1'b0;
    end else begin
      in_flight_q <= issue;
      if (start) begin
        issue_done_q <= 1'b0;
      end else if (issue && issue_index_q == last_index_q) begin
        issue_done_q <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (start) begin
      issue_index_q <= '0;
      addr_q <= ListAddrW'(list_req_profile_i) * ListAddrW'(MaxEntries);
    end else if (issue) begin
      issue_index_q <= issue_index_q + 1'b1;
      addr_q <= addr_q + 1'b1;
    end
    if (issue) begin
      in_flight_last_q <= issue_index_q == last_index_q;
    end
  end

  // Build the beat, a single empty one for a profile without a list
  always_comb begin
    arrive_beat.profile = profile_q;
    arrive_beat.gen = gen_q;
    arrive_beat.geom = geom_q;
    arrive_beat.row = listed_q ? entry_row : '0;
    arrive_beat.col = listed_q ? entry_col : '0;
    arrive_beat.shift = listed_q ? entry_shift : '0;
    arrive_beat.row_last = listed_q ? entry_row_last : 1'b1;
    arrive_beat.last = in_flight_last_q;
  end

  // Hold two beats, the output register and a skid
  assign pop = out_valid_q && list_ready_i;
  assign head_free = !out_valid_q || pop;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_valid_q  <= 1'b0;
      skid_valid_q <= 1'b0;
    end else begin
      if (head_free) begin
        out_valid_q  <= skid_valid_q || in_flight_q;
        skid_valid_q <= skid_valid_q && in_flight_q;
      end else if (in_flight_q) begin
        skid_valid_q <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (head_free) begin
      out_q  <= skid_valid_q ? skid_q : arrive_beat;
      skid_q <= arrive_beat;
    end else if (in_flight_q) begin
      skid_q <= arrive_beat;
    end
  end

  assign list_req_ready_o = ready_q;
  assign list_valid_o = out_valid_q;
  assign list_o = out_q;

  // Check the fetch and the buffer
  `KS_ASSERT(one_fetch_a, start |-> !active_q)
  `KS_ASSERT(skid_no_overflow_a, in_flight_q && !head_free |-> !skid_valid_q)
  `KS_ASSERT(skid_implies_out_a, skid_valid_q |-> out_valid_q)
  `KS_ASSERT(beats_in_fetch_a, out_valid_q |-> active_q)
  `KS_ASSERT(last_ends_row_a, list_valid_o && list_o.last |-> list_o.row_last)
  `KS_ASSERT(list_stable_a, list_valid_o && !list_ready_i |=> list_valid_o && $stable(list_o))
  `KS_ASSERT(list_req_stable_a,
             list_req_valid_i && !list_req_ready_o |=> list_req_valid_i && $stable
             (list_req_profile_i))
  `KS_ASSERT(ready_reset_a, $rose(rst_ni) |-> !list_req_ready_o)
  `KS_ASSERT_KNOWN(list_valid_known_a, list_valid_o)
  `KS_ASSERT_KNOWN(list_req_ready_known_a, list_req_ready_o)

endmodule
