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
  localparam int unsigned NumPageTypes = 4;
  localparam int unsigned NumRetry = 8;
  localparam int unsigned TrackerEntries = 4096;
  localparam int unsigned TrackerWays = 4;
  localparam int unsigned ReadBudgetMax = 12;
  localparam int unsigned ValleyMin = 4;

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
  localparam int unsigned SoftIndexW = 3;
  localparam int unsigned MsgW = 6;
  localparam int unsigned AppW = 10;
  localparam int unsigned NormW = 5;
  localparam int unsigned ScoreW = 16;
  localparam int unsigned SplitW = 5;
  localparam int unsigned PerDieW = 4;
  localparam int unsigned StatW = 32;
  localparam int unsigned ApbAddrW = 12;
  localparam int unsigned AxiIdW = 4;
  localparam int unsigned ErrInfoW = 24;
  localparam int unsigned StgReadLatency = 4;
  localparam int unsigned NumErrSources = 7;

  // Program path
  localparam int unsigned EncSlots = 2;
  localparam int unsigned EncFifoDepth = 192;
  localparam int unsigned AxiBurstMax = 16;
  localparam int unsigned CrcW = 32;

  // Media health monitor
  localparam int unsigned HealthWays = 4;
  localparam int unsigned BlockW = RowAddrW;
  localparam int unsigned SenseCountW = 20;
  localparam int unsigned HealthScoreW = 16;
  localparam int unsigned WeightW = 8;
  localparam int unsigned NumStepWeights = 8;
  localparam int unsigned RefreshDepth = 16;
  localparam int unsigned EraseQueueDepth = 8;
  localparam int unsigned HealthLostW = 13;

  // LLR adaptation
  localparam int unsigned MediaGroupW = 2;
  localparam int unsigned NumSoftIndex = 1 << SoftIndexW;
  localparam int unsigned AdaptKeyW = MediaGroupW + PageTypeW + BucketW + 1;
  localparam int unsigned BinW = 24;
  localparam int unsigned FrameCountW = 16;
  localparam int unsigned AdaptQueueDepth = 4;
  localparam int unsigned AdaptQueueW = $clog2(AdaptQueueDepth + 1);
  localparam int unsigned WindowW = 5;
  localparam int unsigned WindowMin = 12;
  localparam int unsigned WindowMax = 22;
  localparam int unsigned MinCountW = 20;
  localparam int unsigned GainW = 8;
  localparam int unsigned AdaptDropW = 3;

  // Fields of every AXI burst
  localparam logic [2:0] AxiBeatSize = 3'd5;
  localparam logic [1:0] AxiIncr = 2'b01;
  localparam logic [3:0] AxiCacheAttr = 4'b0011;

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
  localparam logic [ApbAddrW-1:0] AddrProfEncodable = 12'h054;
  localparam logic [ApbAddrW-1:0] AddrLlrAddr = 12'h060;
  localparam logic [ApbAddrW-1:0] AddrLlrData = 12'h064;
  localparam logic [ApbAddrW-1:0] AddrHardCtrl = 12'h080;
  localparam logic [ApbAddrW-1:0] AddrHardThresh0 = 12'h084;
  localparam logic [ApbAddrW-1:0] AddrHardThresh1 = 12'h088;
  localparam logic [ApbAddrW-1:0] AddrErasedThresh = 12'h090;
  localparam logic [ApbAddrW-1:0] AddrReadTimeout = 12'h094;
  localparam logic [ApbAddrW-1:0] AddrSlotReserve = 12'h098;
  localparam logic [ApbAddrW-1:0] AddrSoftCtrl = 12'h08C;
  localparam logic [ApbAddrW-1:0] AddrReadBudget = 12'h0A0;
  localparam logic [ApbAddrW-1:0] AddrRetryCount = 12'h0A4;
  localparam logic [ApbAddrW-1:0] AddrValleyCtrl = 12'h0A8;
  localparam logic [ApbAddrW-1:0] AddrValleyRange = 12'h0AC;
  localparam logic [ApbAddrW-1:0] AddrRecoveryPerDie = 12'h0B0;
  localparam logic [ApbAddrW-1:0] AddrSoftRead = 12'h0B4;
  localparam logic [ApbAddrW-1:0] AddrTrackerCtrl = 12'h0C0;
  localparam logic [ApbAddrW-1:0] AddrTrackerSplit = 12'h0C4;
  localparam logic [ApbAddrW-1:0] AddrTrackerStatus = 12'h0C8;
  localparam logic [ApbAddrW-1:0] AddrHealthCtrl = 12'h0D0;
  localparam logic [ApbAddrW-1:0] AddrHealthStatus = 12'h0D4;
  localparam logic [ApbAddrW-1:0] AddrHealthRdThresh = 12'h0D8;
  localparam logic [ApbAddrW-1:0] AddrHealthRetThresh = 12'h0DC;
  localparam logic [ApbAddrW-1:0] AddrHealthStepW0 = 12'h0E0;
  localparam logic [ApbAddrW-1:0] AddrHealthStepW1 = 12'h0E4;
  localparam logic [ApbAddrW-1:0] AddrHealthTermW = 12'h0E8;
  localparam logic [ApbAddrW-1:0] AddrHealthErase = 12'h0EC;
  localparam logic [ApbAddrW-1:0] AddrRetryTable = 12'h100;
  localparam logic [ApbAddrW-1:0] AddrAdaptCtrl = 12'h180;
  localparam logic [ApbAddrW-1:0] AddrAdaptStatus = 12'h184;
  localparam logic [ApbAddrW-1:0] AddrAdaptMask = 12'h188;
  localparam logic [ApbAddrW-1:0] AddrAdaptGroups = 12'h18C;
  localparam logic [ApbAddrW-1:0] AddrAdaptWindow = 12'h190;
  localparam logic [ApbAddrW-1:0] AddrAdaptMin = 12'h194;
  localparam logic [ApbAddrW-1:0] AddrAdaptGain = 12'h198;
  localparam logic [ApbAddrW-1:0] AddrAdaptBinAddr = 12'h1A0;
  localparam logic [ApbAddrW-1:0] AddrAdaptBinData = 12'h1A4;
  localparam logic [ApbAddrW-1:0] AddrErrlogData = 12'h200;
  localparam logic [ApbAddrW-1:0] AddrErrlogStatus = 12'h204;
  localparam logic [ApbAddrW-1:0] AddrStatCplBase = 12'h300;
  localparam logic [ApbAddrW-1:0] AddrStatStepBase = 12'h320;
  localparam logic [ApbAddrW-1:0] AddrStatReads = 12'h340;
  localparam logic [ApbAddrW-1:0] AddrStatSoftReads = 12'h344;
  localparam logic [ApbAddrW-1:0] AddrStatHardIter = 12'h348;
  localparam logic [ApbAddrW-1:0] AddrStatHardCorr = 12'h34C;
  localparam logic [ApbAddrW-1:0] AddrStatSoftIter = 12'h350;
  localparam logic [ApbAddrW-1:0] AddrStatSoftCorr = 12'h354;
  localparam logic [ApbAddrW-1:0] AddrStatRebuilds = 12'h358;
  localparam logic [ApbAddrW-1:0] AddrStatTrackerHits = 12'h35C;
  localparam logic [ApbAddrW-1:0] AddrStatTrackerMisses = 12'h360;
  localparam logic [ApbAddrW-1:0] AddrStatTimeouts = 12'h364;
  localparam logic [ApbAddrW-1:0] AddrStatProgCplBase = 12'h370;
  localparam logic [ApbAddrW-1:0] AddrStatRefreshRd = 12'h380;
  localparam logic [ApbAddrW-1:0] AddrStatRefreshRet = 12'h384;
  localparam logic [ApbAddrW-1:0] AddrStatRefreshLost = 12'h388;
  localparam logic [ApbAddrW-1:0] AddrStatErases = 12'h38C;
  localparam logic [ApbAddrW-1:0] AddrStatAdaptFrames = 12'h390;
  localparam logic [ApbAddrW-1:0] AddrStatAdaptDropped = 12'h394;
  localparam logic [ApbAddrW-1:0] AddrStatAdaptUpdates = 12'h398;
  localparam logic [ApbAddrW-1:0] AddrStatClear = 12'h3F0;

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
    ErrStripeMembers = 8'h08,
    ErrRebuildCrc = 8'h09,
    ErrProgRead = 8'h0A,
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
    DescBadStripe = 3'd4,
    DescNotEncodable = 3'd5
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

  // Program completion status
  typedef enum logic [1:0] {
    ProgOk = 2'd0,
    ProgDescError = 2'd1,
    ProgReadError = 2'd2
  } prog_status_e;

  // Program descriptor
  typedef struct packed {
    tag_t tag;
    profile_t profile;
    logic [AddrW-1:0] src;
    die_t die;
    logic [RowAddrW-1:0] row;
    logic [CwIndexW-1:0] cw_index;
    logic [PageTypeW-1:0] page_type;
  } prog_desc_t;

  // Program completion
  typedef struct packed {
    tag_t tag;
    prog_status_e status;
    logic [CrcW-1:0] crc;
  } prog_cpl_t;

  // Program request to the channel sequencers
  typedef struct packed {
    tag_t tag;
    die_t die;
    logic [RowAddrW-1:0] row;
    logic [CwIndexW-1:0] cw_index;
    logic [PageTypeW-1:0] page_type;
    logic [BeatIndexW-1:0] plane_beats;
  } prog_req_t;

  // Parity structure of an encodable profile
  typedef struct packed {
    shift_t shift_a;
    shift_t shift_b;
    block_row_t row_r;
  } parity_info_t;

  // Program acquire response: ok when the profile is valid and encodable
  typedef struct packed {
    logic ok;
    logic valid;
    logic encodable;
    gen_t gen;
    geom_t geom;
    parity_info_t parity;
  } enc_acquire_rsp_t;

  // Encoder job from intake to the encoding datapath
  typedef struct packed {
    profile_t profile;
    gen_t gen;
    geom_t geom;
    parity_info_t parity;
  } enc_job_t;

  // Payload or codeword beat inside the encoder
  typedef struct packed {
    logic  last;
    beat_t data;
  } enc_beat_t;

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
    logic [1:0] plane;
    logic [BeatIndexW-1:0] beat;
  } stg_read_t;

  // Post-decode verdict to recovery, sent after the frame's last write response
  typedef struct packed {
    ctx_t ctx;
    logic crc_ok;
    logic write_ok;
  } verdict_t;

  // Job end request from recovery to the completion queue. The address
  // fields feed the health monitor's decode event.
  typedef struct packed {
    ctx_t ctx;
    die_t die;
    logic [RowAddrW-1:0] row;
    logic [PageTypeW-1:0] page_type;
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


  // Soft decoder dispatch: bit-plane b of the soft index is in slot[b]
  typedef struct packed {
    ctx_t ctx;
    slot_t [MaxReadSlots-1:0] slot;
    logic [StrobeW-1:0] strobes;
    profile_t profile;
    gen_t gen;
    logic [PageTypeW-1:0] page_type;
    logic [BucketW-1:0] bucket;
  } soft_disp_t;

  typedef struct packed {
    ctx_t ctx;
    logic converged;
    logic [IterW-1:0] iterations;
    logic [CorrW-1:0] corrected;
    logic [SyndW-1:0] final_weight;
  } soft_result_t;

  // Circulant list beat, one per circulant in load order
  typedef struct packed {
    profile_t profile;
    gen_t gen;
    geom_t geom;
    block_row_t row;
    block_col_t col;
    shift_t shift;
    logic row_last;
    logic last;
  } circ_beat_t;

  // LLR set of one (profile, page type, bucket, strobe count)
  typedef struct packed {
    profile_t profile;
    logic [PageTypeW-1:0] page_type;
    logic [BucketW-1:0] bucket;
    logic seven;
  } llr_key_t;

  typedef logic signed [LlrW-1:0] llr_t;
  typedef llr_t [(1 << SoftIndexW)-1:0] llr_set_t;

  // Threshold tracker lookup, answer and update
  typedef struct packed {
    ctx_t ctx;
    die_t die;
    logic [RowAddrW-1:0] row;
    logic [PageTypeW-1:0] page_type;
  } trk_lookup_t;

  typedef struct packed {
    ctx_t ctx;
    logic hit;
    offsets_t offsets;
  } trk_answer_t;

  typedef struct packed {
    die_t die;
    logic [RowAddrW-1:0] row;
    logic [PageTypeW-1:0] page_type;
    offsets_t offsets;
  } trk_update_t;

  // Stripe member job from stripe rebuild to intake, and the context it got
  typedef struct packed {
    logic [MemberW-1:0] member;
    die_t die;
    logic [RowAddrW-1:0] row;
    logic [CwIndexW-1:0] cw_index;
    logic [PageTypeW-1:0] page_type;
    profile_t profile;
    logic [BucketW-1:0] bucket;
    offsets_t offsets;
  } member_req_t;

  typedef struct packed {
    logic [MemberW-1:0] member;
    ctx_t ctx;
  } member_gnt_t;

  // Member payload CRC outcome from the post-decode check
  typedef struct packed {
    ctx_t ctx;
    logic crc_ok;
  } member_crc_t;

  // Stripe rebuild outcome to recovery; a rebuilt payload follows an ok
  typedef struct packed {
    ctx_t ctx;
    logic ok;
  } stripe_result_t;

  // Valley search score
  typedef enum logic {
    ScoreSyndrome = 1'b0,
    ScoreBalance  = 1'b1
  } score_sel_e;

  typedef offsets_t [NumRetry-1:0] retry_page_t;
  typedef retry_page_t [NumPageTypes-1:0] retry_table_t;

  // Soft decoder settings
  typedef struct packed {
    logic [IterW-1:0] max_iter;
    logic [NormW-1:0] norm;
  } soft_cfg_t;

  // Recovery policy settings
  typedef struct packed {
    logic [ReadsW-1:0] read_budget;
    logic [ReadsW-1:0] retry_count;
    logic [ReadsW-1:0] valley_max;
    logic [OffsetW-1:0] valley_step;
    score_sel_e score_sel;
    offset_t offset_min;
    offset_t offset_max;
    logic [PerDieW-1:0] per_die;
    logic [StrobeW-1:0] soft_strobes;
    logic [SpacingW-1:0] soft_spacing;
    retry_table_t retry;
  } rec_cfg_t;

  // Threshold tracker settings
  typedef struct packed {
    logic enable;
    logic [SplitW-1:0] wl_bits;
    logic [SplitW-1:0] group_shift;
  } trk_cfg_t;

  // Media health monitor: reason of a refresh request
  typedef enum logic {
    ReasonReadDisturb = 1'b0,
    ReasonRetention   = 1'b1
  } refresh_reason_e;

  typedef logic [SenseCountW-1:0] sense_count_t;
  typedef logic [HealthScoreW-1:0] health_score_t;
  typedef logic [WeightW-1:0] weight_t;

  // Refresh request to the controller
  typedef struct packed {
    die_t die;
    logic [BlockW-1:0] block;
    logic [PageTypeW-1:0] page_type;
    refresh_reason_e reason;
    sense_count_t count;
    health_score_t score;
  } refresh_req_t;

  // Sense event: one per flash read request taken at the port
  typedef struct packed {
    die_t die;
    logic [RowAddrW-1:0] row;
    logic [PageTypeW-1:0] page_type;
    logic [StrobeW-1:0] strobes;
  } health_sense_t;

  // Decode event: the final outcome of a host job or a member's own decode
  typedef struct packed {
    die_t die;
    logic [RowAddrW-1:0] row;
    logic [PageTypeW-1:0] page_type;
    status_e status;
    step_e step;
    logic [IterW-1:0] iterations;
    logic [CorrW-1:0] corrected;
    offsets_t offsets;
  } health_decode_t;

  // Erase notification, also queued for the tracker
  typedef struct packed {
    die_t die;
    logic [BlockW-1:0] block;
  } health_erase_t;

  // Health monitor settings
  typedef struct packed {
    logic enable;
    sense_count_t rd_thresh;
    health_score_t ret_thresh;
    weight_t [NumStepWeights-1:0] step_weight;
    weight_t corr_weight;
    weight_t iter_weight;
    weight_t neg_weight;
    weight_t unc_weight;
  } health_cfg_t;

  // Health monitor status
  typedef struct packed {
    logic sweep_busy;
    sense_count_t floor_max;
  } health_status_t;

  // LLR adaptation: channel key, bit order {group, page type, bucket, seven}
  typedef logic [MediaGroupW-1:0] media_group_t;
  typedef logic [BinW-1:0] bin_t;
  typedef logic [FrameCountW-1:0] frame_count_t;

  typedef struct packed {
    media_group_t group;
    logic [PageTypeW-1:0] page_type;
    logic [BucketW-1:0] bucket;
    logic seven;
  } adapt_key_t;

  // Frame tag: a context has at most one soft frame between dispatch and verdict
  typedef struct packed {ctx_t ctx;} adapt_tag_t;

  // Dispatch tap, from the soft decoder's dispatch handshake
  typedef struct packed {
    adapt_tag_t tag;
    profile_t profile;
    logic [PageTypeW-1:0] page_type;
    logic [BucketW-1:0] bucket;
    logic seven;
  } adapt_disp_t;

  // Staging read tap: the row and bit-plane of a soft decoder read request
  typedef struct packed {
    logic [1:0] plane;
    logic [BeatIndexW-1:0] beat;
  } adapt_row_t;

  // Verdict tap, from the post-decode verdict handshake
  typedef struct packed {
    adapt_tag_t tag;
    logic pass;
  } adapt_verdict_t;

  // Counts of one frame or one key: bits of each soft index, and those decoded as 1
  typedef struct packed {
    frame_count_t [NumSoftIndex-1:0] ones;
    frame_count_t [NumSoftIndex-1:0] bits;
  } frame_counts_t;

  typedef struct packed {
    bin_t [NumSoftIndex-1:0] ones;
    bin_t [NumSoftIndex-1:0] bits;
  } bin_line_t;

  // Whole-set write of the LLR table; entries with a clear mask bit keep their value
  typedef struct packed {
    llr_key_t key;
    llr_set_t set;
    logic [NumSoftIndex-1:0] mask;
  } llr_write_t;

  // LLR adaptation settings
  typedef struct packed {
    logic enable;
    logic decay_clear;
    logic [NumProfiles-1:0] mask;
    media_group_t [NumProfiles-1:0] group;
    logic [WindowW-1:0] window;
    logic [MinCountW-1:0] min_count;
    logic [GainW-1:0] gain;
  } adapt_cfg_t;

  typedef struct packed {
    logic sweep_busy;
    logic update_busy;
    logic [AdaptQueueW-1:0] queued;
    logic [AdaptKeyW-1:0] last_key;
  } adapt_status_t;

  // Frames added, frames dropped and updates made in one cycle
  typedef struct packed {
    logic added;
    logic [AdaptDropW-1:0] dropped;
    logic update;
  } adapt_stat_t;

  // Statistics events of one cycle
  typedef struct packed {
    logic cpl;
    status_e status;
    step_e step;
    logic read;
    logic soft_read;
    logic hard_dec;
    logic soft_dec;
    logic [IterW-1:0] iterations;
    logic [CorrW-1:0] corrected;
    logic rebuild;
    logic tracker_hit;
    logic tracker_miss;
    logic read_timeout;
    logic prog_cpl;
    prog_status_e prog_status;
    logic refresh;
    refresh_reason_e refresh_reason;
    logic [HealthLostW-1:0] refresh_lost;
    logic erase;
    adapt_stat_t adapt;
  } stat_evt_t;

  // Decode statistics from recovery, one decode result a cycle at most
  typedef struct packed {
    logic hard_dec;
    logic soft_dec;
    logic [IterW-1:0] iterations;
    logic [CorrW-1:0] corrected;
    logic read_timeout;
  } rec_stat_t;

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
