/* =============================================================================
 * osd_regs.h : osd register offsets, fields and reset values
 * =============================================================================
 * Reset values that depend on the build (BUILD0, BUILD1, the slot table,
 * ACQ_WINDOW, STEPS, STEPS_16QAM, CMA_UPDATES and SYNC_UPDATES) are those of
 * the default build: four subcarriers, 8 symbols per
 * beat, 11 taps, 16 cycles per slot and a lead of 4 slots. BUILD0 and BUILD1
 * give the parameters of the build at hand.
 */

#ifndef OSD_REGS_H
#define OSD_REGS_H

/* -----------------------------------------------------------------------------
 * Pages
 * -------------------------------------------------------------------------- */
#define OSD_NUM_CTX                       4u
#define OSD_CTX_BASE(c)                   (0x100u * ((unsigned)(c) + 1u))

/* -----------------------------------------------------------------------------
 * Global page offsets
 * -------------------------------------------------------------------------- */
#define OSD_ID_OFFSET                     0x000u
#define OSD_BUILD0_OFFSET                 0x004u
#define OSD_BUILD1_OFFSET                 0x008u
#define OSD_TABLE_APPLY_OFFSET            0x00Cu
#define OSD_SLOT_TABLE0_OFFSET            0x010u
#define OSD_SLOT_TABLE1_OFFSET            0x014u
#define OSD_CAPS_OFFSET                   0x018u
#define OSD_BACKOFF_OFFSET                0x020u
#define OSD_ACQ_WINDOW_OFFSET             0x024u
#define OSD_WATCHDOG_OFFSET               0x028u
#define OSD_FOE_LIMIT_OFFSET              0x02Cu
#define OSD_FOE_THRESH_OFFSET             0x030u
#define OSD_SING_THRESH_OFFSET            0x034u
#define OSD_IRQ_STATUS_OFFSET             0x040u

/* -----------------------------------------------------------------------------
 * Context page offsets, relative to OSD_CTX_BASE(c)
 * -------------------------------------------------------------------------- */
#define OSD_CTX_CTRL_OFFSET               0x00u
#define OSD_CTX_APPLY_OFFSET              0x04u
#define OSD_CTX_STEPS_OFFSET              0x08u
#define OSD_CTX_TR_GAINS_OFFSET           0x0Cu
#define OSD_CTX_LOOP_GAINS_OFFSET         0x10u
#define OSD_CTX_CPR_OFFSET                0x14u
#define OSD_CTX_LLR_OFFSET                0x18u
#define OSD_CTX_SNR_THRESH_OFFSET         0x1Cu
#define OSD_CTX_CMA_THRESH_OFFSET         0x20u
#define OSD_CTX_CMA_UPDATES_OFFSET        0x24u
#define OSD_CTX_SYNC_UPDATES_OFFSET       0x28u
#define OSD_CTX_SYNC_THRESH_OFFSET        0x2Cu
#define OSD_CTX_TED_OFFSET                0x30u
#define OSD_CTX_STEPS_16QAM_OFFSET        0x34u
#define OSD_CTX_ROT_OFFSET                0x38u
#define OSD_CTX_STATE_OFFSET              0x40u
#define OSD_CTX_NCO_WORD_OFFSET           0x44u
#define OSD_CTX_FOE_WORD_OFFSET           0x48u
#define OSD_CTX_SNR_OFFSET                0x4Cu
#define OSD_CTX_SLIP_COUNT_OFFSET         0x50u
#define OSD_CTX_LOCK_COUNT_OFFSET         0x54u
#define OSD_CTX_ATTEMPTS_OFFSET           0x58u
#define OSD_CTX_INT_STATUS_OFFSET         0x60u
#define OSD_CTX_INT_ENABLE_OFFSET         0x64u

/* -----------------------------------------------------------------------------
 * Global fields
 * -------------------------------------------------------------------------- */
#define OSD_BUILD0_NSC_SHIFT              0u
#define OSD_BUILD0_NSC_MASK               0x00000007u
#define OSD_BUILD0_P_SHIFT                8u
#define OSD_BUILD0_P_MASK                 0x00000F00u
#define OSD_BUILD0_NTAPS_SHIFT            16u
#define OSD_BUILD0_NTAPS_MASK             0x001F0000u

#define OSD_BUILD1_SLOT_CYCLES_SHIFT      0u
#define OSD_BUILD1_SLOT_CYCLES_MASK       0x0000001Fu
#define OSD_BUILD1_LEAD_SHIFT             8u
#define OSD_BUILD1_LEAD_MASK              0x00000F00u

#define OSD_TABLE_APPLY_APPLY_SHIFT       0u
#define OSD_TABLE_APPLY_APPLY_MASK        0x00000001u

/* Slot n of SLOT_TABLE0, or slot n + 8 of SLOT_TABLE1, n from 0 to 7 */
#define OSD_SLOT_RESERVED_SHIFT(n)        (4u * (unsigned)(n) + 3u)
#define OSD_SLOT_RESERVED_MASK(n)         (0x1u << OSD_SLOT_RESERVED_SHIFT(n))
#define OSD_SLOT_CTX_SHIFT(n)             (4u * (unsigned)(n))
#define OSD_SLOT_CTX_MASK(n)              (0x3u << OSD_SLOT_CTX_SHIFT(n))

#define OSD_CAPS_CAP_SHIFT(c)             (8u * (unsigned)(c))
#define OSD_CAPS_CAP_MASK(c)              (0x1Fu << OSD_CAPS_CAP_SHIFT(c))

#define OSD_BACKOFF_BASE_SHIFT            0u
#define OSD_BACKOFF_BASE_MASK             0x000000FFu
#define OSD_BACKOFF_LIMIT_SHIFT           8u
#define OSD_BACKOFF_LIMIT_MASK            0x00000F00u

#define OSD_ACQ_WINDOW_ROUNDS_SHIFT       0u
#define OSD_ACQ_WINDOW_ROUNDS_MASK        0x0000FFFFu
#define OSD_WATCHDOG_LIMIT_SHIFT          0u
#define OSD_WATCHDOG_LIMIT_MASK           0x0000FFFFu
#define OSD_FOE_LIMIT_CYCLES_SHIFT        0u
#define OSD_FOE_LIMIT_CYCLES_MASK         0x0000FFFFu
#define OSD_FOE_THRESH_VALUE_SHIFT        0u
#define OSD_FOE_THRESH_VALUE_MASK         0x0000FFFFu
#define OSD_SING_THRESH_VALUE_SHIFT       0u
#define OSD_SING_THRESH_VALUE_MASK        0x0000FFFFu

#define OSD_IRQ_STATUS_CTX_SHIFT(c)       ((unsigned)(c))
#define OSD_IRQ_STATUS_CTX_MASK(c)        (0x1u << OSD_IRQ_STATUS_CTX_SHIFT(c))

/* -----------------------------------------------------------------------------
 * Context fields
 * -------------------------------------------------------------------------- */
#define OSD_CTX_CTRL_ENABLE_SHIFT         0u
#define OSD_CTX_CTRL_ENABLE_MASK          0x00000001u
#define OSD_CTX_CTRL_MOD16_SHIFT          1u
#define OSD_CTX_CTRL_MOD16_MASK           0x00000002u
#define OSD_CTX_CTRL_SOFT_RESET_SHIFT     2u
#define OSD_CTX_CTRL_SOFT_RESET_MASK      0x00000004u

#define OSD_CTX_APPLY_APPLY_SHIFT         0u
#define OSD_CTX_APPLY_APPLY_MASK          0x00000001u

#define OSD_CTX_STEPS_STEP_CMA_SHIFT      0u
#define OSD_CTX_STEPS_STEP_CMA_MASK       0x0000001Fu
#define OSD_CTX_STEPS_STEP_RDE_SHIFT      8u
#define OSD_CTX_STEPS_STEP_RDE_MASK       0x00001F00u
#define OSD_CTX_STEPS_STEP_DD_SHIFT       16u
#define OSD_CTX_STEPS_STEP_DD_MASK        0x001F0000u

#define OSD_CTX_TR_GAINS_KP_SHIFT         0u
#define OSD_CTX_TR_GAINS_KP_MASK          0x0000001Fu
#define OSD_CTX_TR_GAINS_KI_SHIFT         8u
#define OSD_CTX_TR_GAINS_KI_MASK          0x00001F00u
#define OSD_CTX_TR_GAINS_KP_ACQ_SHIFT     16u
#define OSD_CTX_TR_GAINS_KP_ACQ_MASK      0x001F0000u
#define OSD_CTX_TR_GAINS_KI_ACQ_SHIFT     24u
#define OSD_CTX_TR_GAINS_KI_ACQ_MASK      0x1F000000u

#define OSD_CTX_LOOP_GAINS_CENT_KP_SHIFT  0u
#define OSD_CTX_LOOP_GAINS_CENT_KP_MASK   0x0000001Fu
#define OSD_CTX_LOOP_GAINS_TRK_STEP_SHIFT 8u
#define OSD_CTX_LOOP_GAINS_TRK_STEP_MASK  0x00001F00u
#define OSD_CTX_LOOP_GAINS_FT_SHIFT       16u
#define OSD_CTX_LOOP_GAINS_FT_MASK        0x001F0000u
#define OSD_CTX_LOOP_GAINS_CENT_KI_SHIFT  24u
#define OSD_CTX_LOOP_GAINS_CENT_KI_MASK   0x1F000000u

#define OSD_CTX_CPR_WINDOW_SHIFT          0u
#define OSD_CTX_CPR_WINDOW_MASK           0x0000003Fu
#define OSD_CTX_CPR_SLIP_PILOTS_SHIFT     8u
#define OSD_CTX_CPR_SLIP_PILOTS_MASK      0x00000F00u
#define OSD_CTX_CPR_MISS_LIMIT_SHIFT      16u
#define OSD_CTX_CPR_MISS_LIMIT_MASK       0x000F0000u

#define OSD_CTX_LLR_SCALE_QPSK_SHIFT      0u
#define OSD_CTX_LLR_SCALE_QPSK_MASK       0x000000FFu
#define OSD_CTX_LLR_HDR_THRESH_SHIFT      8u
#define OSD_CTX_LLR_HDR_THRESH_MASK       0x0000FF00u
#define OSD_CTX_LLR_SCALE_16QAM_SHIFT     16u
#define OSD_CTX_LLR_SCALE_16QAM_MASK      0x00FF0000u

#define OSD_CTX_SNR_THRESH_VALUE_SHIFT    0u
#define OSD_CTX_SNR_THRESH_VALUE_MASK     0x0000FFFFu
#define OSD_CTX_CMA_THRESH_VALUE_SHIFT    0u
#define OSD_CTX_CMA_THRESH_VALUE_MASK     0x0000FFFFu
#define OSD_CTX_CMA_UPDATES_VALUE_SHIFT   0u
#define OSD_CTX_CMA_UPDATES_VALUE_MASK    0x00000FFFu

#define OSD_CTX_SYNC_UPDATES_RDE_SHIFT    0u
#define OSD_CTX_SYNC_UPDATES_RDE_MASK     0x00000FFFu
#define OSD_CTX_SYNC_UPDATES_DD_SHIFT     16u
#define OSD_CTX_SYNC_UPDATES_DD_MASK      0x0FFF0000u

#define OSD_CTX_SYNC_THRESH_VALUE_SHIFT   0u
#define OSD_CTX_SYNC_THRESH_VALUE_MASK    0x0000007Fu

#define OSD_CTX_TED_WINDOW_SHIFT          0u
#define OSD_CTX_TED_WINDOW_MASK           0x0000003Fu
#define OSD_CTX_TED_DET_SHIFT_SHIFT       8u
#define OSD_CTX_TED_DET_SHIFT_MASK        0x00001F00u

#define OSD_CTX_STEPS_16QAM_STEP_CMA_SHIFT 0u
#define OSD_CTX_STEPS_16QAM_STEP_CMA_MASK  0x0000001Fu
#define OSD_CTX_STEPS_16QAM_STEP_DD_SHIFT  16u
#define OSD_CTX_STEPS_16QAM_STEP_DD_MASK   0x001F0000u
#define OSD_CTX_STEPS_16QAM_TRK_STEP_SHIFT 24u
#define OSD_CTX_STEPS_16QAM_TRK_STEP_MASK  0x1F000000u

#define OSD_CTX_ROT_STEP_SHIFT            0u
#define OSD_CTX_ROT_STEP_MASK             0x0000001Fu
#define OSD_CTX_ROT_LEAK_SHIFT            8u
#define OSD_CTX_ROT_LEAK_MASK             0x00001F00u

#define OSD_CTX_STATE_STATE_SHIFT         0u
#define OSD_CTX_STATE_STATE_MASK          0x00000007u
#define OSD_CTX_STATE_FRAMED_SHIFT        4u
#define OSD_CTX_STATE_FRAMED_MASK         0x00000010u

#define OSD_CTX_SNR_VALUE_SHIFT           0u
#define OSD_CTX_SNR_VALUE_MASK            0x0000FFFFu
#define OSD_CTX_SLIP_COUNT_VALUE_SHIFT    0u
#define OSD_CTX_SLIP_COUNT_VALUE_MASK     0x0000FFFFu
#define OSD_CTX_LOCK_COUNT_LOCK_SHIFT     0u
#define OSD_CTX_LOCK_COUNT_LOCK_MASK      0x0000FFFFu
#define OSD_CTX_LOCK_COUNT_LOL_SHIFT      16u
#define OSD_CTX_LOCK_COUNT_LOL_MASK       0xFFFF0000u
#define OSD_CTX_ATTEMPTS_ATTEMPTS_SHIFT   0u
#define OSD_CTX_ATTEMPTS_ATTEMPTS_MASK    0x0000FFFFu
#define OSD_CTX_ATTEMPTS_FAILURES_SHIFT   16u
#define OSD_CTX_ATTEMPTS_FAILURES_MASK    0xFFFF0000u

/* Interrupt causes, in INT_STATUS and INT_ENABLE */
#define OSD_INT_TRACK_MASK                0x00000001u
#define OSD_INT_LOSS_OF_LOCK_MASK         0x00000002u
#define OSD_INT_BACKOFF_MASK              0x00000004u
#define OSD_INT_BUF_ERROR_MASK            0x00000008u
#define OSD_INT_WATCHDOG_MASK             0x00000010u
#define OSD_INT_SLIP_MASK                 0x00000020u
#define OSD_INT_ALL_MASK                  0x0000003Fu

/* Lock states in CTX_STATE */
#define OSD_STATE_OFF                     0u
#define OSD_STATE_CMA                     1u
#define OSD_STATE_FOE                     2u
#define OSD_STATE_SYNC                    3u
#define OSD_STATE_TRACK                   4u
#define OSD_STATE_BACKOFF                 5u

/* -----------------------------------------------------------------------------
 * Reset values
 * -------------------------------------------------------------------------- */
#define OSD_ID_VALUE                      0x4F534401u
#define OSD_BUILD0_RESET                  0x000B0804u
#define OSD_BUILD1_RESET                  0x00000410u
#define OSD_TABLE_APPLY_RESET             0x00000000u
#define OSD_SLOT_TABLE0_RESET             0x0000BA98u
#define OSD_SLOT_TABLE1_RESET             0x0000BA98u
#define OSD_CAPS_RESET                    0x08080808u
#define OSD_BACKOFF_RESET                 0x00000604u
#define OSD_ACQ_WINDOW_RESET              0x00000040u
#define OSD_WATCHDOG_RESET                0x00001000u
#define OSD_FOE_LIMIT_RESET               0x00000800u
#define OSD_FOE_THRESH_RESET              0x00000800u
#define OSD_SING_THRESH_RESET             0x00001999u
#define OSD_IRQ_STATUS_RESET              0x00000000u

/* ACQ_WINDOW reset of any build, ceil(8192 / (slot_cycles * p)) rounds, with
 * p from BUILD0 and slot_cycles from BUILD1 */
#define OSD_ACQ_WINDOW_RESET_OF(p, slot_cycles) \
  ((8191u + (unsigned)(p) * (unsigned)(slot_cycles)) / ((unsigned)(p) * (unsigned)(slot_cycles)))

#define OSD_CTX_CTRL_RESET                0x00000000u
#define OSD_CTX_APPLY_RESET               0x00000000u
#define OSD_CTX_STEPS_RESET               0x00070605u
#define OSD_CTX_TR_GAINS_RESET            0x100B110Cu
#define OSD_CTX_LOOP_GAINS_RESET          0x090A0804u
#define OSD_CTX_CPR_RESET                 0x00040320u
#define OSD_CTX_LLR_RESET                 0x00806020u
#define OSD_CTX_SNR_THRESH_RESET          0x00000A00u
#define OSD_CTX_CMA_THRESH_RESET          0x00003600u
#define OSD_CTX_CMA_UPDATES_RESET         0x000000C8u
#define OSD_CTX_SYNC_UPDATES_RESET        0x019000C8u
#define OSD_CTX_SYNC_THRESH_RESET         0x00000030u
#define OSD_CTX_TED_RESET                 0x00000C20u
#define OSD_CTX_STEPS_16QAM_RESET         0x09070004u
#define OSD_CTX_ROT_RESET                 0x00000C00u
#define OSD_CTX_INT_STATUS_RESET          0x00000000u
#define OSD_CTX_INT_ENABLE_RESET          0x00000000u

/* CMA steps, settle count and SYNC counts of any build, with p and ntaps
 * from BUILD0 */
#define OSD_CTX_STEPS_RESET_OF(p)         ((p) == 8u ? 0x00070605u : 0x00070606u)
#define OSD_CTX_STEPS_16QAM_RESET_OF(p, ntaps) \
  ((p) == 8u && (ntaps) <= 15u ? 0x09070004u : 0x09070005u)
#define OSD_CTX_CMA_UPDATES_RESET_OF(p)   ((p) == 8u ? 0x000000C8u : 0x00000320u)
#define OSD_CTX_SYNC_UPDATES_RESET_OF(p)  ((p) == 8u ? 0x019000C8u : 0x00C800C8u)

#endif /* OSD_REGS_H */
