// Kingsnake-LDPC shared definitions

package ks_pkg;

  // Build limits of the enterprise build; every struct is sized for it
  localparam int unsigned MaxZ = 256;
  localparam int unsigned MaxRows = 12;
  localparam int unsigned MaxCols = 152;
  localparam int unsigned MaxEntries = MaxRows * MaxCols;
  localparam int unsigned MaxHostCtx = 256;
  localparam int unsigned MaxMemberCtx = 8;
  localparam int unsigned MaxCtx = MaxHostCtx + MaxMemberCtx;
  localparam int unsigned MaxSlots = 272;
  localparam int unsigned MaxDies = 128;
  localparam int unsigned NumProfiles = 16;
  localparam int unsigned NumOffsets = 4;
  localparam int unsigned MaxStripe = 32;
  localparam int unsigned MaxCircPerCol = 4;
  localparam int unsigned MaxReadSlots = 3;

  // Widths
  localparam int unsigned BeatW = 256;
  localparam int unsigned BeatBytes = BeatW / 8;
  localparam int unsigned TagW = 16;
  localparam int unsigned CtxW = 9;
  localparam int unsigned SeqW = 4;
  localparam int unsigned DieW = 7;
  localparam int unsigned RowAddrW = 24;
  localparam int unsigned CwIndexW = 2;
  localparam int unsigned PageTypeW = 2;
  localparam int unsigned ProfileW = 4;
  localparam int unsigned GenW = 8;
  localparam int unsigned BucketW = 2;
  localparam int unsigned AddrW = 64;
  localparam int unsigned OffsetW = 8;
  localparam int unsigned StripeWidthW = 6;
  localparam int unsigned MemberW = 5;
  localparam int unsigned SlotW = $clog2(MaxSlots);
  localparam int unsigned BeatIndexW = 8;
  localparam int unsigned PlaneIndexW = 3;
  localparam int unsigned StrobeW = 3;
  localparam int unsigned SpacingW = 4;
  localparam int unsigned BlockRowW = 4;
  localparam int unsigned BlockColW = 8;
  localparam int unsigned ShiftW = 8;
  localparam int unsigned ZW = 9;
  localparam int unsigned DegreeW = 4;
  localparam int unsigned IterW = 8;
  localparam int unsigned SyndW = 12;
  localparam int unsigned CorrW = 16;
  localparam int unsigned ReadsW = 4;
  localparam int unsigned CwBitsW = 16;
  localparam int unsigned PayloadBytesW = 13;
  localparam int unsigned ZeroCountW = 16;
  localparam int unsigned ThreshW = 4;
  localparam int unsigned LlrW = 5;
  localparam int unsigned ApbAddrW = 12;
  localparam int unsigned AxiIdW = 4;
  localparam int unsigned ErrInfoW = 24;
  localparam int unsigned StgReadLatency = 4;
  localparam int unsigned NumErrSources = 5;

  // Register addresses
  localparam logic [ApbAddrW-1:0] AddrId = 12'h000;
  localparam logic [ApbAddrW-1:0] AddrVersion = 12'h004;
  localparam logic [ApbAddrW-1:0] AddrCap0 = 12'h008;
  localparam logic [ApbAddrW-1:0] AddrCap1 = 12'h00C;
  localparam logic [ApbAddrW-1:0] AddrCap2 = 12'h010;
  localparam logic [ApbAddrW-1:0] AddrControl = 12'h014;
  localparam logic [ApbAddrW-1:0] AddrStatus = 12'h018;
  localparam logic [ApbAddrW-1:0] AddrSlotStatus = 12'h01C;
  localparam logic [ApbAddrW-1:0] AddrIrqStatus = 12'h020;
  localparam logic [ApbAddrW-1:0] AddrIrqEnable = 12'h024;
  localparam logic [ApbAddrW-1:0] AddrProfCmd = 12'h040;
  localparam logic [ApbAddrW-1:0] AddrProfGeom = 12'h044;
  localparam logic [ApbAddrW-1:0] AddrProfEntry = 12'h048;
  localparam logic [ApbAddrW-1:0] AddrProfStatus = 12'h04C;
  localparam logic [ApbAddrW-1:0] AddrProfValid = 12'h050;
  localparam logic [ApbAddrW-1:0] AddrLlrAddr = 12'h060;
  localparam logic [ApbAddrW-1:0] AddrLlrData = 12'h064;
  localparam logic [ApbAddrW-1:0] AddrHardCtrl = 12'h080;
  localparam logic [ApbAddrW-1:0] AddrHardThresh0 = 12'h084;
  localparam logic [ApbAddrW-1:0] AddrHardThresh1 = 12'h088;
  localparam logic [ApbAddrW-1:0] AddrErasedThresh = 12'h090;
  localparam logic [ApbAddrW-1:0] AddrReadTimeout = 12'h094;
  localparam logic [ApbAddrW-1:0] AddrSlotReserve = 12'h098;
  localparam logic [ApbAddrW-1:0] AddrErrlogData = 12'h200;
  localparam logic [ApbAddrW-1:0] AddrErrlogStatus = 12'h204;

  typedef logic [TagW-1:0] tag_t;
  typedef logic [CtxW-1:0] ctx_t;
  typedef logic [SeqW-1:0] seq_t;
  typedef logic [DieW-1:0] die_t;
  typedef logic [SlotW-1:0] slot_t;
  typedef logic [ProfileW-1:0] profile_t;
  typedef logic [GenW-1:0] gen_t;
  typedef logic signed [OffsetW-1:0] offset_t;
  typedef offset_t [NumOffsets-1:0] offsets_t;
  typedef logic [BlockRowW-1:0] block_row_t;
  typedef logic [BlockColW-1:0] block_col_t;
  typedef logic [ShiftW-1:0] shift_t;
  typedef logic [ZW-1:0] z_t;
  typedef logic [BeatW-1:0] beat_t;

  // Completion status
  typedef enum logic [2:0] {
    StatusOk = 3'd0,
    StatusErased = 3'd1,
    StatusUncorrectable = 3'd2,
    StatusDescError = 3'd3,
    StatusFlashError = 3'd4,
    StatusWriteError = 3'd5
  } status_e;

  // Recovery step that ended the job
  typedef enum logic [2:0] {
    StepFirstRead = 3'd0,
    StepHistory = 3'd1,
    StepRetry = 3'd2,
    StepValley = 3'd3,
    StepSoftRead = 3'd4,
    StepSoftDecode = 3'd5,
    StepStripe = 3'd6,
    StepNone = 3'd7
  } step_e;

  // Reservation classes of staging slots
  typedef enum logic [1:0] {
    ClassNormal   = 2'd0,
    ClassRecovery = 2'd1,
    ClassMember   = 2'd2
  } slot_class_e;

  // Error log codes
  typedef enum logic [7:0] {
    ErrNone = 8'h00,
    ErrStaleBeat = 8'h01,
    ErrUnexpectedBeat = 8'h02,
    ErrPlaneLength = 8'h03,
    ErrFlashResponse = 8'h04,
    ErrReadTimeout = 8'h05,
    ErrWriteResponse = 8'h06,
    ErrDescriptor = 8'h07,
    ErrProfileBusy = 8'h10,
    ErrProfileGeometry = 8'h11,
    ErrProfileEntry = 8'h12,
    ErrProfileDuplicate = 8'h13,
    ErrProfileOrder = 8'h14,
    ErrProfileEmptyRow = 8'h15,
    ErrProfileState = 8'h16,
    ErrApbUnmapped = 8'h20,
    ErrApbReadOnly = 8'h21,
    ErrApbValue = 8'h22
  } err_code_e;

  // Causes of a DESC_ERROR, reported in the error log info field
  typedef enum logic [2:0] {
    DescOk = 3'd0,
    DescBadProfile = 3'd1,
    DescBadDie = 3'd2,
    DescBadAlign = 3'd3,
    DescBadStripe = 3'd4
  } desc_cause_e;

  // Staging outcome of a read
  typedef enum logic [1:0] {
    ReadOk = 2'd0,
    ReadLengthError = 2'd1,
    ReadFlashError = 2'd2
  } read_status_e;

  // Job descriptor
  typedef struct packed {
    tag_t tag;
    die_t die;
    logic [RowAddrW-1:0] row;
    logic [CwIndexW-1:0] cw_index;
    logic [PageTypeW-1:0] page_type;
    profile_t profile;
    logic [BucketW-1:0] bucket;
    logic [AddrW-1:0] dest;
    offsets_t offsets;
    logic [StripeWidthW-1:0] stripe_width;
    logic [MemberW-1:0] member_index;
    die_t stripe_first_die;
  } desc_t;

  // Completion
  typedef struct packed {
    tag_t tag;
    status_e status;
    step_e step;
    logic [ReadsW-1:0] reads;
    logic [IterW-1:0] iterations;
    logic [CorrW-1:0] corrected;
    offsets_t offsets;
    logic [SyndW-1:0] syndrome_weight;
  } cpl_t;

  // Flash read request and data
  typedef struct packed {
    ctx_t ctx;
    seq_t seq;
  } read_tag_t;

  typedef struct packed {
    read_tag_t read_tag;
    die_t die;
    logic [RowAddrW-1:0] row;
    logic [CwIndexW-1:0] cw_index;
    logic [PageTypeW-1:0] page_type;
    offsets_t offsets;
    logic [StrobeW-1:0] strobes;
    logic [SpacingW-1:0] spacing;
    logic [BeatIndexW-1:0] plane_beats;
  } flash_req_t;

  typedef struct packed {
    logic error;
    logic [PlaneIndexW-1:0] plane;
    read_tag_t read_tag;
  } flash_user_t;

  // Profile geometry
  typedef struct packed {
    logic [BlockRowW-1:0] mb;
    logic [BlockColW-1:0] nb;
    z_t z;
  } geom_t;

  // Column map word: the circulants of one block column, packed from entry 0
  typedef struct packed {
    logic [DegreeW-1:0] degree;
    block_row_t [MaxRows-1:0] row;
    shift_t [MaxRows-1:0] shift;
  } colmap_t;

  // Column map response beat, one per block column in order
  typedef struct packed {
    profile_t profile;
    gen_t gen;
    geom_t geom;
    block_col_t col;
    logic last;
    colmap_t map;
  } colmap_beat_t;

  // Profile acquire response
  typedef struct packed {
    logic  ok;
    gen_t  gen;
    geom_t geom;
  } acquire_rsp_t;

  // Job handed from intake to recovery
  typedef struct packed {
    ctx_t ctx;
    die_t die;
    logic [RowAddrW-1:0] row;
    logic [CwIndexW-1:0] cw_index;
    logic [PageTypeW-1:0] page_type;
    profile_t profile;
    gen_t gen;
    geom_t geom;
    logic [BucketW-1:0] bucket;
    offsets_t offsets;
    logic [StripeWidthW-1:0] stripe_width;
    logic [MemberW-1:0] member_index;
    die_t stripe_first_die;
  } job_t;

  // Context release from recovery to intake
  typedef struct packed {ctx_t ctx;} ctx_release_t;

  // Descriptor store lookup used by the post-decode check
  typedef struct packed {
    tag_t tag;
    logic [AddrW-1:0] dest;
  } ctx_info_t;

  // Slot reservation request from recovery
  typedef struct packed {
    ctx_t ctx;
    seq_t seq;
    slot_class_e slot_class;
    logic [1:0] slots;
    logic [StrobeW-1:0] strobes;
    logic [BeatIndexW-1:0] plane_beats;
    logic [CwBitsW-1:0] cw_bits;
  } slot_req_t;

  // Staging events to recovery
  typedef enum logic [1:0] {
    StgGrant = 2'd0,
    StgReadDone = 2'd1,
    StgDrained = 2'd2
  } stg_event_e;

  typedef struct packed {
    stg_event_e kind;
    ctx_t ctx;
    seq_t seq;
    slot_t [2:0] slot;
    read_status_e status;
    logic [ZeroCountW-1:0] zeros;
  } stg_event_t;

  // Hard decoder dispatch, result and payload
  typedef struct packed {
    ctx_t ctx;
    slot_t slot;
    profile_t profile;
    gen_t gen;
  } hard_disp_t;

  typedef struct packed {
    ctx_t ctx;
    logic converged;
    logic [IterW-1:0] iterations;
    logic [CorrW-1:0] corrected;
    logic [SyndW-1:0] initial_weight;
    logic [SyndW-1:0] final_weight;
  } hard_result_t;

  typedef struct packed {
    ctx_t ctx;
    logic [PayloadBytesW-1:0] bytes;
    logic last;
    beat_t data;
  } payload_beat_t;

  // Staging read port of a decoder
  typedef struct packed {
    slot_t slot;
    logic [BeatIndexW-1:0] beat;
  } stg_read_t;

  // Post-decode verdict to recovery, sent after the frame's last write response
  typedef struct packed {
    ctx_t ctx;
    logic crc_ok;
    logic write_ok;
  } verdict_t;

  // Job end request from recovery to the completion queue
  typedef struct packed {
    ctx_t ctx;
    status_e status;
    step_e step;
    logic [ReadsW-1:0] reads;
    logic [IterW-1:0] iterations;
    logic [CorrW-1:0] corrected;
    offsets_t offsets;
    logic [SyndW-1:0] syndrome_weight;
  } finish_t;

  // Immediate completion of a rejected descriptor
  typedef struct packed {
    tag_t tag;
    desc_cause_e cause;
  } desc_reject_t;

  // Error log entry
  typedef struct packed {
    err_code_e code;
    logic [ErrInfoW-1:0] info;
  } err_t;

  // Register access forwarded from the APB slave to a unit window
  typedef struct packed {
    logic write;
    logic [ApbAddrW-1:0] addr;
    logic [31:0] wdata;
  } reg_req_t;

  typedef struct packed {
    logic error;
    logic [31:0] rdata;
  } reg_rsp_t;

  // Settings driven by the register file
  typedef struct packed {
    logic enable;
    logic [IterW-1:0] hard_max_iter;
    logic [MaxRows-1:0][ThreshW-1:0] hard_thresh;
    logic [ZeroCountW-1:0] erased_thresh;
    logic [23:0] read_timeout;
    logic [SlotW-1:0] recovery_reserve;
    logic [SlotW-1:0] member_reserve;
  } cfg_t;

  // Status gathered by the register file
  typedef struct packed {
    logic [CtxW:0] host_ctx_used;
    logic [CtxW:0] held_ctx;
    logic [SlotW:0] free_slots;
    logic intake_ready;
  } status_t;

endpackage
