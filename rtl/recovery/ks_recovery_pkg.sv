// Recovery sequencer internal types

package ks_recovery_pkg;
  import ks_pkg::*;

  typedef enum logic [3:0] {
    CtxIdle,
    CtxLookup,
    CtxWaitGrant,
    CtxWaitIssue,
    CtxReading,
    CtxDecoding,
    CtxWaitVerdict,
    CtxWaitPlace,
    CtxStripe,
    CtxFinished
  } ctx_state_e;

  // Valley search position: the kind of the last valley read
  typedef enum logic [1:0] {
    ValleyIdle,
    ValleyMinus,
    ValleyPlus,
    ValleyWalk
  } valley_e;

  typedef struct packed {
    ctx_state_e state;
    logic read_outstanding;
    logic finish_queued;
    logic finish_accepted;
    logic counted;
    logic aborted;
    logic soft_read;
    logic lookup_history;
    logic hist_read;
    logic rebuilt;
    seq_t seq;
    slot_t [MaxReadSlots-1:0] slot;
    logic [StrobeW-1:0] strobes;
    logic [SpacingW-1:0] spacing;
    logic [ReadsW-1:0] reads;
    logic [ReadsW-1:0] budget;
    step_e step;
    offsets_t offsets;
    offsets_t first_offsets;
    offsets_t hist_offsets;
    offsets_t best_offsets;
    logic [ScoreW-1:0] best_score;
    logic [ScoreW-1:0] balance;
    logic [ReadsW-1:0] retry_next;
    valley_e valley;
    logic valley_moved;
    logic valley_plus;
    logic [ReadsW-1:0] valley_reads;
    offsets_t valley_anchor;
    logic [IterW-1:0] iterations;
    logic [CorrW-1:0] corrected;
    logic [SyndW-1:0] final_weight;
    logic [BeatIndexW-1:0] plane_beats;
    logic [CwBitsW-1:0] cw_bits;
    job_t job;
  } ctx_entry_t;

  // Codeword size of a job, fixed when the job enters
  typedef struct packed {
    logic [CwBitsW-1:0] cw_bits;
    logic [BeatIndexW-1:0] plane_beats;
  } job_size_t;

  // Job with its size, as it leaves the input register
  typedef struct packed {
    job_t job;
    job_size_t size;
  } job_entry_t;

  localparam int unsigned SizeProductW = BlockColW + ZW;
  localparam int unsigned SizeBeatShift = $clog2(BeatW);

  // Size the codeword from the job's geometry. The product's top bit is
  // always zero, because nb x Z is at most 152 x 256.
  function automatic job_size_t size_job(logic [BlockColW-1:0] nb, z_t z);
    /* verilator lint_off UNUSEDSIGNAL */
    logic [SizeProductW-1:0] product;
    /* verilator lint_on UNUSEDSIGNAL */
    job_size_t size;
    product = SizeProductW'(nb) * SizeProductW'(z);
    size.cw_bits = CwBitsW'(product);
    size.plane_beats = BeatIndexW'(size.cw_bits >> SizeBeatShift) +
        BeatIndexW'(|size.cw_bits[SizeBeatShift-1:0]);
    return size;
  endfunction

  typedef enum logic [3:0] {
    EvJob,
    EvAnswer,
    EvGrant,
    EvIssued,
    EvReadDone,
    EvDrained,
    EvResult,
    EvSoftResult,
    EvVerdict,
    EvExpired,
    EvAccepted,
    EvAdmit,
    EvStripe,
    EvAbort
  } event_e;

  // Decode outcome shared by hard and soft results
  typedef struct packed {
    logic converged;
    logic [IterW-1:0] iterations;
    logic [CorrW-1:0] corrected;
    logic [SyndW-1:0] initial_weight;
    logic [SyndW-1:0] final_weight;
  } decode_t;

  typedef struct packed {
    event_e kind;
    ctx_t ctx;
    seq_t seq;
    job_t job;
    job_size_t size;
    slot_t [MaxReadSlots-1:0] slot;
    read_status_e status;
    logic erased;
    logic [ZeroCountW-1:0] zeros;
    logic hit;
    offsets_t offsets;
    decode_t result;
    logic crc_ok;
    logic write_ok;
    logic ok;
  } event_t;

  // Finish with the tracker update that must leave ahead of it. A member
  // finish marked health makes a decode event for the health monitor.
  typedef struct packed {
    logic health;
    logic update;
    trk_update_t trk;
    finish_t fin;
  } fin_entry_t;

  // Queue writes and counter steps of one event
  typedef struct packed {
    logic sreq;
    logic rel;
    logic rel_staging;
    logic disp;
    logic sdisp;
    logic fin;
    logic enq;
    logic timer;
    logic timer_arm;
    logic lookup;
    logic rb;
    logic err;
    logic held_up;
    logic held_down;
  } action_t;

  // Per-die recovery place operations
  typedef enum logic [1:0] {
    DieNone,
    DieEnter,
    DieWait,
    DieLeave
  } die_op_e;

  // Next read chosen by the escalation planner
  typedef enum logic [1:0] {
    PlanRetry,
    PlanValley,
    PlanEnd
  } plan_from_e;

  typedef struct packed {
    logic read;
    logic soft_read;
    step_e step;
    offsets_t offsets;
    logic [ReadsW-1:0] retry_next;
    valley_e valley;
    logic [ReadsW-1:0] valley_reads;
    offsets_t valley_anchor;
  } plan_t;

endpackage
