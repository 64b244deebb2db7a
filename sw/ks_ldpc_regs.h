/* Kingsnake-LDPC registers */

#ifndef KS_LDPC_REGS_H
#define KS_LDPC_REGS_H

/*
 * Offsets are byte addresses in the APB window. Masks are in place, so a
 * field is (value & MASK) >> SHIFT. A register whose reset value depends on
 * the build has one value for the enterprise build (_ENT) and one for the
 * client build (_CLI). Write-only registers read 0. A register array has a
 * _COUNT of 32-bit registers from its _OFFSET on, one every 4 bytes.
 */

/* Identification and capabilities */
#define KS_LDPC_ID_OFFSET                    0x000u
#define KS_LDPC_ID_RESET                     0x4B534C44u

#define KS_LDPC_VERSION_OFFSET               0x004u
#define KS_LDPC_VERSION_RESET                0x00010002u
#define KS_LDPC_VERSION_MINOR_SHIFT          0u
#define KS_LDPC_VERSION_MINOR_MASK           0x0000FFFFu
#define KS_LDPC_VERSION_MAJOR_SHIFT          16u
#define KS_LDPC_VERSION_MAJOR_MASK           0xFFFF0000u

#define KS_LDPC_CAP0_OFFSET                  0x008u
#define KS_LDPC_CAP0_RESET_ENT               0x00803100u
#define KS_LDPC_CAP0_RESET_CLI               0x00201080u
#define KS_LDPC_CAP0_MAX_Z_SHIFT             0u
#define KS_LDPC_CAP0_MAX_Z_MASK              0x000001FFu
#define KS_LDPC_CAP0_NUM_HARD_DEC_SHIFT      12u
#define KS_LDPC_CAP0_NUM_HARD_DEC_MASK       0x0000F000u
#define KS_LDPC_CAP0_SOFT_LANES_SHIFT        16u
#define KS_LDPC_CAP0_SOFT_LANES_MASK         0xFFFF0000u

#define KS_LDPC_CAP1_OFFSET                  0x00Cu
#define KS_LDPC_CAP1_RESET_ENT               0x01102100u
#define KS_LDPC_CAP1_RESET_CLI               0x00501040u
#define KS_LDPC_CAP1_HOST_CTX_SHIFT          0u
#define KS_LDPC_CAP1_HOST_CTX_MASK           0x000003FFu
#define KS_LDPC_CAP1_MEMBER_CTX_DIV4_SHIFT   12u
#define KS_LDPC_CAP1_MEMBER_CTX_DIV4_MASK    0x0000F000u
#define KS_LDPC_CAP1_NUM_SLOTS_SHIFT         16u
#define KS_LDPC_CAP1_NUM_SLOTS_MASK          0x03FF0000u

#define KS_LDPC_CAP2_OFFSET                  0x010u
#define KS_LDPC_CAP2_RESET_ENT               0x03100080u
#define KS_LDPC_CAP2_RESET_CLI               0x03100020u
#define KS_LDPC_CAP2_NUM_DIES_SHIFT          0u
#define KS_LDPC_CAP2_NUM_DIES_MASK           0x000001FFu
#define KS_LDPC_CAP2_PROFILES_SHIFT          16u
#define KS_LDPC_CAP2_PROFILES_MASK           0x001F0000u
#define KS_LDPC_CAP2_PROGRAM_SHIFT           24u
#define KS_LDPC_CAP2_PROGRAM_MASK            0x01000000u
#define KS_LDPC_CAP2_HEALTH_SHIFT            25u
#define KS_LDPC_CAP2_HEALTH_MASK             0x02000000u

/* Control and status */
#define KS_LDPC_CONTROL_OFFSET               0x014u
#define KS_LDPC_CONTROL_RESET                0x00000001u
#define KS_LDPC_CONTROL_ENABLE_SHIFT         0u
#define KS_LDPC_CONTROL_ENABLE_MASK          0x00000001u

#define KS_LDPC_STATUS_OFFSET                0x018u
#define KS_LDPC_STATUS_RESET                 0x00000000u
#define KS_LDPC_STATUS_HOST_CTX_USED_SHIFT   0u
#define KS_LDPC_STATUS_HOST_CTX_USED_MASK    0x000003FFu
#define KS_LDPC_STATUS_HELD_CTX_SHIFT        16u
#define KS_LDPC_STATUS_HELD_CTX_MASK         0x03FF0000u

#define KS_LDPC_SLOT_STATUS_OFFSET           0x01Cu
#define KS_LDPC_SLOT_STATUS_RESET_ENT        0x00000110u
#define KS_LDPC_SLOT_STATUS_RESET_CLI        0x00000050u
#define KS_LDPC_SLOT_STATUS_FREE_SHIFT       0u
#define KS_LDPC_SLOT_STATUS_FREE_MASK        0x000003FFu

/* Interrupts, write one to clear in IRQ_STATUS */
#define KS_LDPC_IRQ_STATUS_OFFSET            0x020u
#define KS_LDPC_IRQ_STATUS_RESET             0x00000000u
#define KS_LDPC_IRQ_ENABLE_OFFSET            0x024u
#define KS_LDPC_IRQ_ENABLE_RESET             0x00000000u
#define KS_LDPC_IRQ_LOG_ADDED                0x00000001u
#define KS_LDPC_IRQ_LOG_OVERFLOW             0x00000002u

/* Profile load window */
#define KS_LDPC_PROF_CMD_OFFSET              0x040u
#define KS_LDPC_PROF_CMD_RESET               0x00000000u
#define KS_LDPC_PROF_CMD_PROFILE_SHIFT       0u
#define KS_LDPC_PROF_CMD_PROFILE_MASK        0x0000000Fu
#define KS_LDPC_PROF_CMD_CMD_SHIFT           8u
#define KS_LDPC_PROF_CMD_CMD_MASK            0x00000300u
#define KS_LDPC_PROF_CMD_OPEN                1u
#define KS_LDPC_PROF_CMD_COMMIT              2u
#define KS_LDPC_PROF_CMD_ABORT               3u

#define KS_LDPC_PROF_GEOM_OFFSET             0x044u
#define KS_LDPC_PROF_GEOM_RESET              0x00000000u
#define KS_LDPC_PROF_GEOM_MB_SHIFT           0u
#define KS_LDPC_PROF_GEOM_MB_MASK            0x0000000Fu
#define KS_LDPC_PROF_GEOM_NB_SHIFT           8u
#define KS_LDPC_PROF_GEOM_NB_MASK            0x0000FF00u
#define KS_LDPC_PROF_GEOM_Z_SHIFT            16u
#define KS_LDPC_PROF_GEOM_Z_MASK             0x01FF0000u

#define KS_LDPC_PROF_ENTRY_OFFSET            0x048u
#define KS_LDPC_PROF_ENTRY_RESET             0x00000000u
#define KS_LDPC_PROF_ENTRY_ROW_SHIFT         0u
#define KS_LDPC_PROF_ENTRY_ROW_MASK          0x0000000Fu
#define KS_LDPC_PROF_ENTRY_COL_SHIFT         8u
#define KS_LDPC_PROF_ENTRY_COL_MASK          0x0000FF00u
#define KS_LDPC_PROF_ENTRY_SHIFT_SHIFT       16u
#define KS_LDPC_PROF_ENTRY_SHIFT_MASK        0x00FF0000u

#define KS_LDPC_PROF_STATUS_OFFSET           0x04Cu
#define KS_LDPC_PROF_STATUS_RESET            0x00000000u
#define KS_LDPC_PROF_STATUS_PROFILE_SHIFT    0u
#define KS_LDPC_PROF_STATUS_PROFILE_MASK     0x0000000Fu
#define KS_LDPC_PROF_STATUS_OPEN_SHIFT       4u
#define KS_LDPC_PROF_STATUS_OPEN_MASK        0x00000010u
#define KS_LDPC_PROF_STATUS_FAILED_SHIFT     5u
#define KS_LDPC_PROF_STATUS_FAILED_MASK      0x00000020u
#define KS_LDPC_PROF_STATUS_ENTRIES_SHIFT    16u
#define KS_LDPC_PROF_STATUS_ENTRIES_MASK     0x07FF0000u

#define KS_LDPC_PROF_VALID_OFFSET            0x050u
#define KS_LDPC_PROF_VALID_RESET             0x00000000u
#define KS_LDPC_PROF_VALID_VALID_SHIFT       0u
#define KS_LDPC_PROF_VALID_VALID_MASK        0x0000FFFFu
#define KS_LDPC_PROF_VALID_IN_USE_SHIFT      16u
#define KS_LDPC_PROF_VALID_IN_USE_MASK       0xFFFF0000u

/* Profiles whose parity part the encoder accepts */
#define KS_LDPC_PROF_ENCODABLE_OFFSET        0x054u
#define KS_LDPC_PROF_ENCODABLE_RESET         0x00000000u
#define KS_LDPC_PROF_ENCODABLE_ENCODABLE_SHIFT 0u
#define KS_LDPC_PROF_ENCODABLE_ENCODABLE_MASK  0x0000FFFFu

/* LLR table, index {profile, page type, bucket, seven strobes, soft index} */
#define KS_LDPC_LLR_ADDR_OFFSET              0x060u
#define KS_LDPC_LLR_ADDR_RESET               0x00000000u
#define KS_LDPC_LLR_ADDR_SOFT_INDEX_SHIFT    0u
#define KS_LDPC_LLR_ADDR_SOFT_INDEX_MASK     0x00000007u
#define KS_LDPC_LLR_ADDR_SEVEN_SHIFT         3u
#define KS_LDPC_LLR_ADDR_SEVEN_MASK          0x00000008u
#define KS_LDPC_LLR_ADDR_BUCKET_SHIFT        4u
#define KS_LDPC_LLR_ADDR_BUCKET_MASK         0x00000030u
#define KS_LDPC_LLR_ADDR_PAGE_TYPE_SHIFT     6u
#define KS_LDPC_LLR_ADDR_PAGE_TYPE_MASK      0x000000C0u
#define KS_LDPC_LLR_ADDR_PROFILE_SHIFT       8u
#define KS_LDPC_LLR_ADDR_PROFILE_MASK        0x00000F00u

#define KS_LDPC_LLR_DATA_OFFSET              0x064u
#define KS_LDPC_LLR_DATA_RESET               0x00000000u
#define KS_LDPC_LLR_DATA_VALUE_SHIFT         0u
#define KS_LDPC_LLR_DATA_VALUE_MASK          0x0000001Fu

/* Hard decoder and read settings */
#define KS_LDPC_HARD_CTRL_OFFSET             0x080u
#define KS_LDPC_HARD_CTRL_RESET              0x00000010u
#define KS_LDPC_HARD_CTRL_MAX_ITER_SHIFT     0u
#define KS_LDPC_HARD_CTRL_MAX_ITER_MASK      0x000000FFu

/* Threshold of degree d is at bits 4(d - 1) of HARD_THRESH0 for d = 1 to 8
 * and at bits 4(d - 9) of HARD_THRESH1 for d = 9 to 12 */
#define KS_LDPC_HARD_THRESH0_OFFSET          0x084u
#define KS_LDPC_HARD_THRESH0_RESET           0x87654322u
#define KS_LDPC_HARD_THRESH1_OFFSET          0x088u
#define KS_LDPC_HARD_THRESH1_RESET           0x0000CBA9u
#define KS_LDPC_HARD_THRESH_FIELD_MASK       0xFu

#define KS_LDPC_ERASED_THRESH_OFFSET         0x090u
#define KS_LDPC_ERASED_THRESH_RESET          0x00000100u
#define KS_LDPC_ERASED_THRESH_ZEROS_SHIFT    0u
#define KS_LDPC_ERASED_THRESH_ZEROS_MASK     0x0000FFFFu

#define KS_LDPC_READ_TIMEOUT_OFFSET          0x094u
#define KS_LDPC_READ_TIMEOUT_RESET           0x000003E8u
#define KS_LDPC_READ_TIMEOUT_UNITS_SHIFT     0u
#define KS_LDPC_READ_TIMEOUT_UNITS_MASK      0x00FFFFFFu

#define KS_LDPC_SLOT_RESERVE_OFFSET          0x098u
#define KS_LDPC_SLOT_RESERVE_RESET           0x00080008u
#define KS_LDPC_SLOT_RESERVE_RECOVERY_SHIFT  0u
#define KS_LDPC_SLOT_RESERVE_RECOVERY_MASK   0x000001FFu
#define KS_LDPC_SLOT_RESERVE_MEMBER_SHIFT    16u
#define KS_LDPC_SLOT_RESERVE_MEMBER_MASK     0x01FF0000u

/* Soft decoder, the normalization factor is NORM / 16 */
#define KS_LDPC_SOFT_CTRL_OFFSET             0x08Cu
#define KS_LDPC_SOFT_CTRL_RESET              0x00000B14u
#define KS_LDPC_SOFT_CTRL_MAX_ITER_SHIFT     0u
#define KS_LDPC_SOFT_CTRL_MAX_ITER_MASK      0x000000FFu
#define KS_LDPC_SOFT_CTRL_NORM_SHIFT         8u
#define KS_LDPC_SOFT_CTRL_NORM_MASK          0x00001F00u
#define KS_LDPC_SOFT_CTRL_NORM_MAX           16u

/* Recovery policy */
#define KS_LDPC_READ_BUDGET_OFFSET           0x0A0u
#define KS_LDPC_READ_BUDGET_RESET            0x0000000Cu
#define KS_LDPC_READ_BUDGET_READS_SHIFT      0u
#define KS_LDPC_READ_BUDGET_READS_MASK       0x0000000Fu
#define KS_LDPC_READ_BUDGET_READS_MAX        12u

#define KS_LDPC_RETRY_COUNT_OFFSET           0x0A4u
#define KS_LDPC_RETRY_COUNT_RESET            0x00000008u
#define KS_LDPC_RETRY_COUNT_ENTRIES_SHIFT    0u
#define KS_LDPC_RETRY_COUNT_ENTRIES_MASK     0x0000000Fu
#define KS_LDPC_RETRY_COUNT_ENTRIES_MAX      8u

#define KS_LDPC_VALLEY_CTRL_OFFSET           0x0A8u
#define KS_LDPC_VALLEY_CTRL_RESET            0x00010208u
#define KS_LDPC_VALLEY_CTRL_MAX_SHIFT        0u
#define KS_LDPC_VALLEY_CTRL_MAX_MASK         0x0000000Fu
#define KS_LDPC_VALLEY_CTRL_STEP_SHIFT       8u
#define KS_LDPC_VALLEY_CTRL_STEP_MASK        0x0000FF00u
#define KS_LDPC_VALLEY_CTRL_SCORE_SHIFT      16u
#define KS_LDPC_VALLEY_CTRL_SCORE_MASK       0x00010000u
#define KS_LDPC_VALLEY_CTRL_STEP_MAX         127u
#define KS_LDPC_VALLEY_SCORE_SYNDROME        0u
#define KS_LDPC_VALLEY_SCORE_BALANCE         1u

/* Signed offset range of a valley read, MIN at most MAX */
#define KS_LDPC_VALLEY_RANGE_OFFSET          0x0ACu
#define KS_LDPC_VALLEY_RANGE_RESET           0x00003FC0u
#define KS_LDPC_VALLEY_RANGE_MIN_SHIFT       0u
#define KS_LDPC_VALLEY_RANGE_MIN_MASK        0x000000FFu
#define KS_LDPC_VALLEY_RANGE_MAX_SHIFT       8u
#define KS_LDPC_VALLEY_RANGE_MAX_MASK        0x0000FF00u

#define KS_LDPC_RECOVERY_PER_DIE_OFFSET      0x0B0u
#define KS_LDPC_RECOVERY_PER_DIE_RESET       0x00000004u
#define KS_LDPC_RECOVERY_PER_DIE_CONTEXTS_SHIFT 0u
#define KS_LDPC_RECOVERY_PER_DIE_CONTEXTS_MASK  0x0000000Fu

/* Soft read, STROBES is 3 or 7 */
#define KS_LDPC_SOFT_READ_OFFSET             0x0B4u
#define KS_LDPC_SOFT_READ_RESET              0x00000207u
#define KS_LDPC_SOFT_READ_STROBES_SHIFT      0u
#define KS_LDPC_SOFT_READ_STROBES_MASK       0x00000007u
#define KS_LDPC_SOFT_READ_SPACING_SHIFT      8u
#define KS_LDPC_SOFT_READ_SPACING_MASK       0x00000F00u

/* Threshold tracker, a write of 1 to CLEAR invalidates every entry */
#define KS_LDPC_TRACKER_CTRL_OFFSET          0x0C0u
#define KS_LDPC_TRACKER_CTRL_RESET           0x00000001u
#define KS_LDPC_TRACKER_CTRL_ENABLE_SHIFT    0u
#define KS_LDPC_TRACKER_CTRL_ENABLE_MASK     0x00000001u
#define KS_LDPC_TRACKER_CTRL_CLEAR_SHIFT     1u
#define KS_LDPC_TRACKER_CTRL_CLEAR_MASK      0x00000002u

/* Row split of a tracker key, GROUP_SHIFT at most WL_BITS */
#define KS_LDPC_TRACKER_SPLIT_OFFSET         0x0C4u
#define KS_LDPC_TRACKER_SPLIT_RESET          0x0000030Au
#define KS_LDPC_TRACKER_SPLIT_WL_BITS_SHIFT  0u
#define KS_LDPC_TRACKER_SPLIT_WL_BITS_MASK   0x0000001Fu
#define KS_LDPC_TRACKER_SPLIT_GROUP_SHIFT_SHIFT 8u
#define KS_LDPC_TRACKER_SPLIT_GROUP_SHIFT_MASK  0x00001F00u
#define KS_LDPC_TRACKER_SPLIT_WL_BITS_MAX    23u

#define KS_LDPC_TRACKER_STATUS_OFFSET        0x0C8u
#define KS_LDPC_TRACKER_STATUS_RESET         0x00000000u
#define KS_LDPC_TRACKER_STATUS_BUSY_SHIFT    0u
#define KS_LDPC_TRACKER_STATUS_BUSY_MASK     0x00000001u

/* Media health monitor, a write of 1 to CLEAR sweeps the table */
#define KS_LDPC_HEALTH_CTRL_OFFSET           0x0D0u
#define KS_LDPC_HEALTH_CTRL_RESET            0x00000000u
#define KS_LDPC_HEALTH_CTRL_ENABLE_SHIFT     0u
#define KS_LDPC_HEALTH_CTRL_ENABLE_MASK      0x00000001u
#define KS_LDPC_HEALTH_CTRL_CLEAR_SHIFT      1u
#define KS_LDPC_HEALTH_CTRL_CLEAR_MASK       0x00000002u

#define KS_LDPC_HEALTH_STATUS_OFFSET         0x0D4u
#define KS_LDPC_HEALTH_STATUS_RESET          0x00000001u
#define KS_LDPC_HEALTH_STATUS_SWEEP_SHIFT    0u
#define KS_LDPC_HEALTH_STATUS_SWEEP_MASK     0x00000001u
#define KS_LDPC_HEALTH_STATUS_WALK_SHIFT     1u
#define KS_LDPC_HEALTH_STATUS_WALK_MASK      0x00000002u
#define KS_LDPC_HEALTH_STATUS_FLOOR_SHIFT    8u
#define KS_LDPC_HEALTH_STATUS_FLOOR_MASK     0x0FFFFF00u

#define KS_LDPC_HEALTH_RD_THRESH_OFFSET      0x0D8u
#define KS_LDPC_HEALTH_RD_THRESH_RESET       0x000186A0u
#define KS_LDPC_HEALTH_RD_THRESH_SENSES_SHIFT 0u
#define KS_LDPC_HEALTH_RD_THRESH_SENSES_MASK 0x000FFFFFu

#define KS_LDPC_HEALTH_RET_THRESH_OFFSET     0x0DCu
#define KS_LDPC_HEALTH_RET_THRESH_RESET      0x00000200u
#define KS_LDPC_HEALTH_RET_THRESH_SCORE_SHIFT 0u
#define KS_LDPC_HEALTH_RET_THRESH_SCORE_MASK 0x0000FFFFu

/* Step weight of step k is byte k % 4 of HEALTH_STEP_W0 for k = 0 to 3 and of
 * HEALTH_STEP_W1 for k = 4 to 7 */
#define KS_LDPC_HEALTH_STEP_W0_OFFSET        0x0E0u
#define KS_LDPC_HEALTH_STEP_W0_RESET         0x30201000u
#define KS_LDPC_HEALTH_STEP_W1_OFFSET        0x0E4u
#define KS_LDPC_HEALTH_STEP_W1_RESET         0xFFC08060u
#define KS_LDPC_HEALTH_STEP_W_FIELD_MASK     0xFFu

#define KS_LDPC_HEALTH_TERM_W_OFFSET         0x0E8u
#define KS_LDPC_HEALTH_TERM_W_RESET          0xFF040810u
#define KS_LDPC_HEALTH_TERM_W_CORR_SHIFT     0u
#define KS_LDPC_HEALTH_TERM_W_CORR_MASK      0x000000FFu
#define KS_LDPC_HEALTH_TERM_W_ITER_SHIFT     8u
#define KS_LDPC_HEALTH_TERM_W_ITER_MASK      0x0000FF00u
#define KS_LDPC_HEALTH_TERM_W_NEG_SHIFT      16u
#define KS_LDPC_HEALTH_TERM_W_NEG_MASK       0x00FF0000u
#define KS_LDPC_HEALTH_TERM_W_UNC_SHIFT      24u
#define KS_LDPC_HEALTH_TERM_W_UNC_MASK       0xFF000000u

/* Erase notification, a die of NUM_DIES or more is refused */
#define KS_LDPC_HEALTH_ERASE_OFFSET          0x0ECu
#define KS_LDPC_HEALTH_ERASE_RESET           0x00000000u
#define KS_LDPC_HEALTH_ERASE_DIE_SHIFT       0u
#define KS_LDPC_HEALTH_ERASE_DIE_MASK        0x0000007Fu
#define KS_LDPC_HEALTH_ERASE_BLOCK_SHIFT     8u
#define KS_LDPC_HEALTH_ERASE_BLOCK_MASK      0xFFFFFF00u

/* Retry table, entry e of page type p is register 8p + e, offset i in byte i */
#define KS_LDPC_RETRY_TABLE_OFFSET           0x100u
#define KS_LDPC_RETRY_TABLE_RESET            0x00000000u
#define KS_LDPC_RETRY_TABLE_COUNT            32u
#define KS_LDPC_RETRY_TABLE_PAGE_ENTRIES     8u
#define KS_LDPC_RETRY_TABLE_OFFSET0_SHIFT    0u
#define KS_LDPC_RETRY_TABLE_OFFSET0_MASK     0x000000FFu
#define KS_LDPC_RETRY_TABLE_OFFSET1_SHIFT    8u
#define KS_LDPC_RETRY_TABLE_OFFSET1_MASK     0x0000FF00u
#define KS_LDPC_RETRY_TABLE_OFFSET2_SHIFT    16u
#define KS_LDPC_RETRY_TABLE_OFFSET2_MASK     0x00FF0000u
#define KS_LDPC_RETRY_TABLE_OFFSET3_SHIFT    24u
#define KS_LDPC_RETRY_TABLE_OFFSET3_MASK     0xFF000000u

/* Error log, a read of ERRLOG_DATA removes the entry */
#define KS_LDPC_ERRLOG_DATA_OFFSET           0x200u
#define KS_LDPC_ERRLOG_DATA_RESET            0x00000000u
#define KS_LDPC_ERRLOG_DATA_CODE_SHIFT       0u
#define KS_LDPC_ERRLOG_DATA_CODE_MASK        0x000000FFu
#define KS_LDPC_ERRLOG_DATA_INFO_SHIFT       8u
#define KS_LDPC_ERRLOG_DATA_INFO_MASK        0xFFFFFF00u

#define KS_LDPC_ERRLOG_STATUS_OFFSET         0x204u
#define KS_LDPC_ERRLOG_STATUS_RESET          0x00000000u
#define KS_LDPC_ERRLOG_STATUS_HELD_SHIFT     0u
#define KS_LDPC_ERRLOG_STATUS_HELD_MASK      0x0000003Fu
#define KS_LDPC_ERRLOG_STATUS_LOST_SHIFT     16u
#define KS_LDPC_ERRLOG_STATUS_LOST_MASK      0xFFFF0000u

#define KS_LDPC_ERRLOG_DEPTH                 32u

/* Statistics, 32-bit saturating counters. STAT_CPL is indexed by completion
 * status, STAT_STEP by the step of an OK completion and STAT_PROG_CPL by
 * program completion status. */
#define KS_LDPC_STAT_CPL_OFFSET              0x300u
#define KS_LDPC_STAT_CPL_RESET               0x00000000u
#define KS_LDPC_STAT_CPL_COUNT               6u
#define KS_LDPC_STAT_STEP_OFFSET             0x320u
#define KS_LDPC_STAT_STEP_RESET              0x00000000u
#define KS_LDPC_STAT_STEP_COUNT              7u
#define KS_LDPC_STAT_READS_OFFSET            0x340u
#define KS_LDPC_STAT_READS_RESET             0x00000000u
#define KS_LDPC_STAT_SOFT_READS_OFFSET       0x344u
#define KS_LDPC_STAT_SOFT_READS_RESET        0x00000000u
#define KS_LDPC_STAT_HARD_ITER_OFFSET        0x348u
#define KS_LDPC_STAT_HARD_ITER_RESET         0x00000000u
#define KS_LDPC_STAT_HARD_CORR_OFFSET        0x34Cu
#define KS_LDPC_STAT_HARD_CORR_RESET         0x00000000u
#define KS_LDPC_STAT_SOFT_ITER_OFFSET        0x350u
#define KS_LDPC_STAT_SOFT_ITER_RESET         0x00000000u
#define KS_LDPC_STAT_SOFT_CORR_OFFSET        0x354u
#define KS_LDPC_STAT_SOFT_CORR_RESET         0x00000000u
#define KS_LDPC_STAT_REBUILDS_OFFSET         0x358u
#define KS_LDPC_STAT_REBUILDS_RESET          0x00000000u
#define KS_LDPC_STAT_TRACKER_HITS_OFFSET     0x35Cu
#define KS_LDPC_STAT_TRACKER_HITS_RESET      0x00000000u
#define KS_LDPC_STAT_TRACKER_MISSES_OFFSET   0x360u
#define KS_LDPC_STAT_TRACKER_MISSES_RESET    0x00000000u
#define KS_LDPC_STAT_TIMEOUTS_OFFSET         0x364u
#define KS_LDPC_STAT_TIMEOUTS_RESET          0x00000000u
#define KS_LDPC_STAT_PROG_CPL_OFFSET         0x370u
#define KS_LDPC_STAT_PROG_CPL_RESET          0x00000000u
#define KS_LDPC_STAT_PROG_CPL_COUNT          3u

/* Health monitor counters, STAT_REFRESH_LOST a sum */
#define KS_LDPC_STAT_REFRESH_RD_OFFSET       0x380u
#define KS_LDPC_STAT_REFRESH_RD_RESET        0x00000000u
#define KS_LDPC_STAT_REFRESH_RET_OFFSET      0x384u
#define KS_LDPC_STAT_REFRESH_RET_RESET       0x00000000u
#define KS_LDPC_STAT_REFRESH_LOST_OFFSET     0x388u
#define KS_LDPC_STAT_REFRESH_LOST_RESET      0x00000000u
#define KS_LDPC_STAT_ERASES_OFFSET           0x38Cu
#define KS_LDPC_STAT_ERASES_RESET            0x00000000u

/* A write of 1 to ALL clears every counter */
#define KS_LDPC_STAT_CLEAR_OFFSET            0x3F0u
#define KS_LDPC_STAT_CLEAR_RESET             0x00000000u
#define KS_LDPC_STAT_CLEAR_ALL_SHIFT         0u
#define KS_LDPC_STAT_CLEAR_ALL_MASK          0x00000001u

/* Error log codes */
#define KS_LDPC_ERR_STALE_BEAT               0x01u
#define KS_LDPC_ERR_UNEXPECTED_BEAT          0x02u
#define KS_LDPC_ERR_PLANE_LENGTH             0x03u
#define KS_LDPC_ERR_FLASH_RESPONSE           0x04u
#define KS_LDPC_ERR_READ_TIMEOUT             0x05u
#define KS_LDPC_ERR_WRITE_RESPONSE           0x06u
#define KS_LDPC_ERR_DESCRIPTOR               0x07u
#define KS_LDPC_ERR_STRIPE_MEMBERS           0x08u
#define KS_LDPC_ERR_REBUILD_CRC              0x09u
#define KS_LDPC_ERR_PROG_READ                0x0Au
#define KS_LDPC_ERR_PROFILE_BUSY             0x10u
#define KS_LDPC_ERR_PROFILE_GEOMETRY         0x11u
#define KS_LDPC_ERR_PROFILE_ENTRY            0x12u
#define KS_LDPC_ERR_PROFILE_DUPLICATE        0x13u
#define KS_LDPC_ERR_PROFILE_ORDER            0x14u
#define KS_LDPC_ERR_PROFILE_EMPTY_ROW        0x15u
#define KS_LDPC_ERR_PROFILE_STATE            0x16u
#define KS_LDPC_ERR_APB_UNMAPPED             0x20u
#define KS_LDPC_ERR_APB_READ_ONLY            0x21u
#define KS_LDPC_ERR_APB_VALUE                0x22u

/* Info of ErrDescriptor, PROGRAM set for a program descriptor */
#define KS_LDPC_DESC_INFO_TAG_SHIFT          0u
#define KS_LDPC_DESC_INFO_TAG_MASK           0x0000FFFFu
#define KS_LDPC_DESC_INFO_CAUSE_SHIFT        16u
#define KS_LDPC_DESC_INFO_CAUSE_MASK         0x00070000u
#define KS_LDPC_DESC_INFO_PROGRAM_SHIFT      19u
#define KS_LDPC_DESC_INFO_PROGRAM_MASK       0x00080000u

/* Causes of a DESC_ERROR */
#define KS_LDPC_DESC_CAUSE_PROFILE           1u
#define KS_LDPC_DESC_CAUSE_DIE               2u
#define KS_LDPC_DESC_CAUSE_ALIGN             3u
#define KS_LDPC_DESC_CAUSE_STRIPE            4u
#define KS_LDPC_DESC_CAUSE_NOT_ENCODABLE     5u

/* Info of ErrProgRead, the rresp of the first failing beat */
#define KS_LDPC_PROG_READ_INFO_TAG_SHIFT     0u
#define KS_LDPC_PROG_READ_INFO_TAG_MASK      0x0000FFFFu
#define KS_LDPC_PROG_READ_INFO_RRESP_SHIFT   16u
#define KS_LDPC_PROG_READ_INFO_RRESP_MASK    0x00030000u

/* Completion status */
#define KS_LDPC_CPL_STATUS_OK                0u
#define KS_LDPC_CPL_STATUS_ERASED            1u
#define KS_LDPC_CPL_STATUS_UNCORRECTABLE     2u
#define KS_LDPC_CPL_STATUS_DESC_ERROR        3u
#define KS_LDPC_CPL_STATUS_FLASH_ERROR       4u
#define KS_LDPC_CPL_STATUS_WRITE_ERROR       5u

/* Program completion status */
#define KS_LDPC_PROG_STATUS_OK               0u
#define KS_LDPC_PROG_STATUS_DESC_ERROR       1u
#define KS_LDPC_PROG_STATUS_READ_ERROR       2u

/* Reason of a refresh request */
#define KS_LDPC_REFRESH_REASON_READ_DISTURB  0u
#define KS_LDPC_REFRESH_REASON_RETENTION     1u

/* Recovery step of a completion */
#define KS_LDPC_CPL_STEP_FIRST_READ          0u
#define KS_LDPC_CPL_STEP_HISTORY             1u
#define KS_LDPC_CPL_STEP_RETRY               2u
#define KS_LDPC_CPL_STEP_VALLEY              3u
#define KS_LDPC_CPL_STEP_SOFT_READ           4u
#define KS_LDPC_CPL_STEP_SOFT_DECODE         5u
#define KS_LDPC_CPL_STEP_STRIPE              6u
#define KS_LDPC_CPL_STEP_NONE                7u

#endif /* KS_LDPC_REGS_H */
