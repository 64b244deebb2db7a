// Statistics counters

`include "ks_assert.svh"

module ks_regs_stat
  import ks_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input stat_evt_t stat_i,
    input logic      clear_i,

    input  logic [ApbAddrW-1:0] addr_i,
    output logic                mapped_o,
    output logic [        31:0] rdata_o
);

  localparam int unsigned NumStatus = 6;
  localparam int unsigned NumSteps = 7;
  localparam int unsigned StepBase = NumStatus;
  localparam int unsigned ReadsIdx = StepBase + NumSteps;
  localparam int unsigned SoftReadsIdx = ReadsIdx + 1;
  localparam int unsigned HardIterIdx = ReadsIdx + 2;
  localparam int unsigned HardCorrIdx = ReadsIdx + 3;
  localparam int unsigned SoftIterIdx = ReadsIdx + 4;
  localparam int unsigned SoftCorrIdx = ReadsIdx + 5;
  localparam int unsigned RebuildsIdx = ReadsIdx + 6;
  localparam int unsigned HitsIdx = ReadsIdx + 7;
  localparam int unsigned MissesIdx = ReadsIdx + 8;
  localparam int unsigned TimeoutsIdx = ReadsIdx + 9;
  localparam int unsigned NumProgStatus = 3;
  localparam int unsigned ProgBase = TimeoutsIdx + 1;
  localparam int unsigned RefreshRdIdx = ProgBase + NumProgStatus;
  localparam int unsigned RefreshRetIdx = RefreshRdIdx + 1;
  localparam int unsigned RefreshLostIdx = RefreshRdIdx + 2;
  localparam int unsigned ErasesIdx = RefreshRdIdx + 3;
  localparam int unsigned AdaptFramesIdx = ErasesIdx + 1;
  localparam int unsigned AdaptDroppedIdx = AdaptFramesIdx + 1;
  localparam int unsigned AdaptUpdatesIdx = AdaptFramesIdx + 2;
  localparam int unsigned NumCounters = AdaptUpdatesIdx + 1;
  localparam int unsigned IncW = CorrW;
  localparam int unsigned IndexW = $clog2(NumCounters);

  // Address of a counter after the step counters
  function automatic logic [ApbAddrW-1:0] counter_addr(int unsigned index);
    return AddrStatReads + ApbAddrW'(4 * (index - ReadsIdx));
  endfunction

  // Address of a health or adaptation counter
  function automatic logic [ApbAddrW-1:0] health_addr(int unsigned index);
    return AddrStatRefreshRd + ApbAddrW'(4 * (index - RefreshRdIdx));
  endfunction

  // Register the events, because they come from handshakes across the top
  stat_evt_t stat_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stat_q <= '0;
    end else begin
      stat_q <= stat_i;
    end
  end

  // Map each event to its counters
  logic [NumCounters-1:0][IncW-1:0] inc;

  always_comb begin
    inc = '0;
    for (int unsigned s = 0; s < NumStatus; s++) begin
      inc[s] = IncW'(stat_q.cpl && stat_q.status == status_e'(s));
    end
    for (int unsigned k = 0; k < NumSteps; k++) begin
      inc[StepBase+k] = IncW'(stat_q.cpl && stat_q.status == StatusOk && stat_q.step == step_e'(k));
    end
    inc[ReadsIdx] = IncW'(stat_q.read);
    inc[SoftReadsIdx] = IncW'(stat_q.soft_read);
    inc[HardIterIdx] = stat_q.hard_dec ? IncW'(stat_q.iterations) : '0;
    inc[HardCorrIdx] = stat_q.hard_dec ? stat_q.corrected : '0;
    inc[SoftIterIdx] = stat_q.soft_dec ? IncW'(stat_q.iterations) : '0;
    inc[SoftCorrIdx] = stat_q.soft_dec ? stat_q.corrected : '0;
    inc[RebuildsIdx] = IncW'(stat_q.rebuild);
    inc[HitsIdx] = IncW'(stat_q.tracker_hit);
    inc[MissesIdx] = IncW'(stat_q.tracker_miss);
    inc[TimeoutsIdx] = IncW'(stat_q.read_timeout);
    for (int unsigned s = 0; s < NumProgStatus; s++) begin
      inc[ProgBase+s] = IncW'(stat_q.prog_cpl && stat_q.prog_status == prog_status_e'(s));
    end
    inc[RefreshRdIdx] = IncW'(stat_q.refresh && stat_q.refresh_reason == ReasonReadDisturb);
    inc[RefreshRetIdx] = IncW'(stat_q.refresh && stat_q.refresh_reason == ReasonRetention);
    inc[RefreshLostIdx] = IncW'(stat_q.refresh_lost);
    inc[ErasesIdx] = IncW'(stat_q.erase);
    inc[AdaptFramesIdx] = IncW'(stat_q.adapt.added);
    inc[AdaptDroppedIdx] = IncW'(stat_q.adapt.dropped);
    inc[AdaptUpdatesIdx] = IncW'(stat_q.adapt.update);
  end

  // Add and saturate, with the clear winning
  logic [NumCounters-1:0][StatW-1:0] count_d, count_q;

  for (genvar k = 0; k < NumCounters; k++) begin : g_counter
    logic [StatW:0] sum;

    assign sum = {1'b0, count_q[k]} + (StatW + 1)'(inc[k]);

    always_comb begin
      if (clear_i) begin
        count_d[k] = '0;
      end else if (sum[StatW]) begin
        count_d[k] = '1;
      end else begin
        count_d[k] = sum[StatW-1:0];
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      count_q <= '0;
    end else begin
      count_q <= count_d;
    end
  end

  // Select a counter by address
  logic [IndexW-1:0] index;

  always_comb begin
    mapped_o = 1'b1;
    index = '0;
    if (addr_i >= AddrStatCplBase && addr_i < AddrStatCplBase + ApbAddrW'(4 * NumStatus)) begin
      index = IndexW'((addr_i - AddrStatCplBase) >> 2);
    end else if (addr_i >= AddrStatStepBase &&
                 addr_i < AddrStatStepBase + ApbAddrW'(4 * NumSteps)) begin
      index = IndexW'(StepBase) + IndexW'((addr_i - AddrStatStepBase) >> 2);
    end else if (addr_i >= AddrStatReads && addr_i <= AddrStatTimeouts) begin
      index = IndexW'(ReadsIdx) + IndexW'((addr_i - AddrStatReads) >> 2);
    end else if (addr_i >= AddrStatProgCplBase &&
                 addr_i < AddrStatProgCplBase + ApbAddrW'(4 * NumProgStatus)) begin
      index = IndexW'(ProgBase) + IndexW'((addr_i - AddrStatProgCplBase) >> 2);
    end else if (addr_i >= AddrStatRefreshRd && addr_i <= AddrStatAdaptUpdates) begin
      index = IndexW'(RefreshRdIdx) + IndexW'((addr_i - AddrStatRefreshRd) >> 2);
    end else begin
      mapped_o = 1'b0;
    end
    if (addr_i[1:0] != 2'b00) begin
      mapped_o = 1'b0;
    end
  end

  assign rdata_o = mapped_o ? count_q[index] : '0;

  // Check the event contract and the address map
  `KS_ASSERT(one_decode_a, !(stat_i.hard_dec && stat_i.soft_dec))
  `KS_ASSERT_KNOWN(stat_known_a, {stat_i.cpl, stat_i.read, stat_i.soft_read, stat_i.hard_dec,
                                  stat_i.soft_dec, stat_i.rebuild, stat_i.tracker_hit,
                                  stat_i.tracker_miss, stat_i.read_timeout, stat_i.prog_cpl,
                                  stat_i.refresh, stat_i.refresh_lost, stat_i.erase, stat_i.adapt})
  `KS_ASSERT_KNOWN(clear_known_a, clear_i)
  `KS_ASSERT_INIT(
      g_map_check, AddrStatSoftReads == counter_addr(SoftReadsIdx
      ) && AddrStatHardIter == counter_addr(HardIterIdx) && AddrStatHardCorr == counter_addr(
      HardCorrIdx) && AddrStatSoftIter == counter_addr(SoftIterIdx
      ) && AddrStatSoftCorr == counter_addr(SoftCorrIdx) && AddrStatRebuilds == counter_addr(
      RebuildsIdx) && AddrStatTrackerHits == counter_addr(HitsIdx
      ) && AddrStatTrackerMisses == counter_addr(MissesIdx) && AddrStatTimeouts == counter_addr(
      TimeoutsIdx))
  `KS_ASSERT_INIT(g_health_map_check, AddrStatRefreshRet == health_addr(RefreshRetIdx
                  ) && AddrStatRefreshLost == health_addr(RefreshLostIdx
                  ) && AddrStatErases == health_addr(ErasesIdx
                  ) && AddrStatAdaptFrames == health_addr(AdaptFramesIdx
                  ) && AddrStatAdaptDropped == health_addr(AdaptDroppedIdx
                  ) && AddrStatAdaptUpdates == health_addr(AdaptUpdatesIdx))

endmodule
