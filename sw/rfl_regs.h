/* =============================================================================
 * rfl_regs.h : Riffle-RDC register offsets, fields and reset values
 * ============================================================================= */

#ifndef RFL_REGS_H
#define RFL_REGS_H

/* =============================================================================
 * Offsets
 * ============================================================================= */

#define RFL_REG_ID                   0x000u
#define RFL_REG_BUILD                0x004u
#define RFL_REG_CTRL                 0x008u
#define RFL_REG_STATUS               0x00Cu
#define RFL_REG_IRQ_STATUS           0x010u
#define RFL_REG_IRQ_ENABLE           0x014u
#define RFL_REG_DESC_PUSH            0x018u
#define RFL_REG_DESC_LEVEL           0x01Cu
#define RFL_REG_CNT_SECTORS          0x020u
#define RFL_REG_CNT_OVERFLOW         0x024u
#define RFL_REG_CNT_TRUNC            0x028u
#define RFL_REG_CNT_SYNC_TIMEOUT     0x02Cu
#define RFL_REG_CNT_TA               0x030u
#define RFL_REG_CNT_DISCARD          0x034u
#define RFL_REG_SECTOR_BITS          0x040u
#define RFL_REG_SYNC_PATTERN         0x044u
#define RFL_REG_SYNC_CTRL            0x048u
#define RFL_REG_SYNC_WINDOW          0x04Cu
#define RFL_REG_ACQ_DFT              0x060u
#define RFL_REG_ACQ_TRACK            0x064u
#define RFL_REG_ACQ_LMS              0x068u
#define RFL_REG_ACQ_TA               0x06Cu
#define RFL_REG_ACQ_GEAR             0x070u
#define RFL_REG_OMEGA_NOM            0x080u
#define RFL_REG_LOOP_GAINS           0x084u
#define RFL_REG_LOCK_CTRL            0x088u
#define RFL_REG_ZPS_TRIM             0x08Cu
#define RFL_REG_TIM_NORM             0x090u
#define RFL_REG_TIM_SNR_THRESH       0x094u
#define RFL_REG_TIM_SNR_GAIN         0x098u
#define RFL_REG_AGC_TARGET           0x0A0u
#define RFL_REG_AGC_CTRL             0x0A4u
#define RFL_REG_DC_CTRL              0x0A8u
#define RFL_REG_TA_CTRL              0x0ACu
#define RFL_REG_TA_MAX               0x0B0u
#define RFL_REG_LMS_MU               0x0C0u
#define RFL_REG_TARGET               0x0C4u
#define RFL_REG_LLR_SCALE            0x0C8u
#define RFL_REG_TIM_SLOPE0           0x0E0u
#define RFL_REG_FIR_TAP0             0x100u
#define RFL_REG_FIR_ADAPT0           0x140u
#define RFL_REG_PDNP_PRED0           0x200u
#define RFL_REG_PDNP_WEIGHT0         0x220u
#define RFL_REG_BRANCH_M0            0x280u

/* Arrays, i below BUILD.TAPS for the FIR registers */
#define RFL_REG_FIR_TAP(i)           (RFL_REG_FIR_TAP0 + 4u * (unsigned)(i))
#define RFL_REG_FIR_ADAPT(i)         (RFL_REG_FIR_ADAPT0 + 4u * (unsigned)(i))
#define RFL_REG_PDNP_PRED(c)         (RFL_REG_PDNP_PRED0 + 4u * (unsigned)(c))
#define RFL_REG_PDNP_WEIGHT(c)       (RFL_REG_PDNP_WEIGHT0 + 4u * (unsigned)(c))
#define RFL_REG_BRANCH_M(t)          (RFL_REG_BRANCH_M0 + 4u * (unsigned)(t))
#define RFL_REG_TIM_SLOPE(r)         (RFL_REG_TIM_SLOPE0 + 4u * (unsigned)(r))

#define RFL_FIR_TAPS_MAX             16u
#define RFL_PDNP_CLASSES             8u
#define RFL_BRANCHES                 32u

/* =============================================================================
 * Fields
 * ============================================================================= */

#define RFL_BUILD_LANES_SHIFT        0u
#define RFL_BUILD_LANES_MASK         0x000000FFu
#define RFL_BUILD_TAPS_SHIFT         8u
#define RFL_BUILD_TAPS_MASK          0x0000FF00u
#define RFL_BUILD_DEPTH_SHIFT        16u
#define RFL_BUILD_DEPTH_MASK         0x00FF0000u

#define RFL_CTRL_ENABLE_SHIFT        0u
#define RFL_CTRL_ENABLE_MASK         0x00000001u
#define RFL_CTRL_ABORT_SHIFT         1u
#define RFL_CTRL_ABORT_MASK          0x00000002u
#define RFL_CTRL_FIR_RELOAD_SHIFT    2u
#define RFL_CTRL_FIR_RELOAD_MASK     0x00000004u
#define RFL_CTRL_CNT_CLEAR_SHIFT     3u
#define RFL_CTRL_CNT_CLEAR_MASK      0x00000008u

#define RFL_STATUS_BUSY_SHIFT        0u
#define RFL_STATUS_BUSY_MASK         0x00000001u
#define RFL_STATUS_LOCK_SHIFT        1u
#define RFL_STATUS_LOCK_MASK         0x00000002u
#define RFL_STATUS_CHAN_RESET_SHIFT  2u
#define RFL_STATUS_CHAN_RESET_MASK   0x00000004u
#define RFL_STATUS_CFG_LOCKED_SHIFT  3u
#define RFL_STATUS_CFG_LOCKED_MASK   0x00000008u
#define RFL_STATUS_SYNC_ERRS_SHIFT   4u
#define RFL_STATUS_SYNC_ERRS_MASK    0x00000030u

/* IRQ_STATUS and IRQ_ENABLE bits */
#define RFL_IRQ_READ_DONE            (1u << 0)
#define RFL_IRQ_NO_DESC              (1u << 1)
#define RFL_IRQ_DISCARD              (1u << 2)
#define RFL_IRQ_SYNC_TIMEOUT         (1u << 3)
#define RFL_IRQ_RG_DROP              (1u << 4)
#define RFL_IRQ_TA                   (1u << 5)
#define RFL_IRQ_OVERFLOW             (1u << 6)
#define RFL_IRQ_RATE_ERR             (1u << 7)
#define RFL_IRQ_ABORT                (1u << 8)
#define RFL_IRQ_MASK                 0x000001FFu

#define RFL_DESC_FRAG_BITS_SHIFT     0u
#define RFL_DESC_FRAG_BITS_MASK      0x00FFFFFFu
#define RFL_DESC_FIRST_SHIFT         24u
#define RFL_DESC_FIRST_MASK          0x01000000u
#define RFL_DESC_LAST_SHIFT          25u
#define RFL_DESC_LAST_MASK           0x02000000u
#define RFL_DESC_RESTART_SHIFT       26u
#define RFL_DESC_RESTART_MASK        0x04000000u

#define RFL_DESC_LEVEL_SHIFT         0u
#define RFL_DESC_LEVEL_MASK          0x0000000Fu

#define RFL_SECTOR_BITS_SHIFT        0u
#define RFL_SECTOR_BITS_MASK         0x0000FFFFu
#define RFL_SECTOR_BITS_MIN          4096u
#define RFL_SECTOR_BITS_MAX          40960u

#define RFL_SYNC_CTRL_SYNC_LEN_SHIFT 0u
#define RFL_SYNC_CTRL_SYNC_LEN_MASK  0x0000003Fu
#define RFL_SYNC_CTRL_SYNC_TOL_SHIFT 8u
#define RFL_SYNC_CTRL_SYNC_TOL_MASK  0x00000300u
#define RFL_SYNC_LEN_MIN             8u
#define RFL_SYNC_LEN_MAX             32u
#define RFL_SYNC_TOL_MAX             2u

/* SYNC_WINDOW and ACQ_DFT */
#define RFL_WINDOW_START_SHIFT       0u
#define RFL_WINDOW_START_MASK        0x0000FFFFu
#define RFL_WINDOW_END_SHIFT         16u
#define RFL_WINDOW_END_MASK          0xFFFF0000u

/* ACQ_TRACK, ACQ_LMS, ACQ_TA and ACQ_GEAR */
#define RFL_ACQ_VALUE_SHIFT          0u
#define RFL_ACQ_VALUE_MASK           0x0000FFFFu

#define RFL_OMEGA_NOM_SHIFT          0u
#define RFL_OMEGA_NOM_MASK           0x03FFFFFFu

#define RFL_LOOP_GAINS_KP_ACQ_SHIFT  0u
#define RFL_LOOP_GAINS_KP_ACQ_MASK   0x0000000Fu
#define RFL_LOOP_GAINS_KI_ACQ_SHIFT  4u
#define RFL_LOOP_GAINS_KI_ACQ_MASK   0x000000F0u
#define RFL_LOOP_GAINS_KP_TRK_SHIFT  8u
#define RFL_LOOP_GAINS_KP_TRK_MASK   0x00000F00u
#define RFL_LOOP_GAINS_KI_TRK_SHIFT  12u
#define RFL_LOOP_GAINS_KI_TRK_MASK   0x0000F000u

#define RFL_LOCK_CTRL_THRESH_SHIFT   0u
#define RFL_LOCK_CTRL_THRESH_MASK    0x000000FFu
#define RFL_LOCK_CTRL_COUNT_SHIFT    8u
#define RFL_LOCK_CTRL_COUNT_MASK     0x0000FF00u

#define RFL_ZPS_TRIM_SHIFT           0u
#define RFL_ZPS_TRIM_MASK            0x000000FFu

#define RFL_AGC_TARGET_SHIFT         0u
#define RFL_AGC_TARGET_MASK          0x0000FFFFu

#define RFL_AGC_CTRL_GAIN_INIT_SHIFT 0u
#define RFL_AGC_CTRL_GAIN_INIT_MASK  0x00000FFFu
#define RFL_AGC_CTRL_MU_PRE_SHIFT    16u
#define RFL_AGC_CTRL_MU_PRE_MASK     0x000F0000u
#define RFL_AGC_CTRL_MU_DD_SHIFT     20u
#define RFL_AGC_CTRL_MU_DD_MASK      0x00F00000u

#define RFL_DC_CTRL_MU_PRE_SHIFT     0u
#define RFL_DC_CTRL_MU_PRE_MASK      0x0000000Fu
#define RFL_DC_CTRL_MU_DD_SHIFT      4u
#define RFL_DC_CTRL_MU_DD_MASK       0x000000F0u

#define RFL_TA_CTRL_THRESH_SHIFT     0u
#define RFL_TA_CTRL_THRESH_MASK      0x000000FFu
#define RFL_TA_CTRL_ASSERT_SHIFT     8u
#define RFL_TA_CTRL_ASSERT_MASK      0x0000FF00u
#define RFL_TA_CTRL_RELEASE_SHIFT    16u
#define RFL_TA_CTRL_RELEASE_MASK     0x00FF0000u
#define RFL_TA_CTRL_ERASE_SHIFT      31u
#define RFL_TA_CTRL_ERASE_MASK       0x80000000u

#define RFL_TA_MAX_SHIFT             0u
#define RFL_TA_MAX_MASK              0x0000FFFFu

#define RFL_LMS_MU_SHIFT             0u
#define RFL_LMS_MU_MASK              0x0000000Fu

#define RFL_TARGET_G0_SHIFT          0u
#define RFL_TARGET_G0_MASK           0x0000003Fu
#define RFL_TARGET_G1_SHIFT          8u
#define RFL_TARGET_G1_MASK           0x00003F00u
#define RFL_TARGET_G2_SHIFT          16u
#define RFL_TARGET_G2_MASK           0x003F0000u

#define RFL_LLR_SCALE_SCALE_SHIFT    0u
#define RFL_LLR_SCALE_SCALE_MASK     0x0000000Fu
#define RFL_LLR_SCALE_REL_SHIFT_SHIFT 8u
#define RFL_LLR_SCALE_REL_SHIFT_MASK 0x00000700u

#define RFL_TIM_NORM_SNR_EN_SHIFT    0u
#define RFL_TIM_NORM_SNR_EN_MASK     0x00000001u
#define RFL_TIM_NORM_PAT_EN_SHIFT    1u
#define RFL_TIM_NORM_PAT_EN_MASK     0x00000002u
#define RFL_TIM_NORM_PD_MASK_SHIFT   2u
#define RFL_TIM_NORM_PD_MASK_MASK    0x00000004u
#define RFL_TIM_NORM_WINDOW_SHIFT    4u
#define RFL_TIM_NORM_WINDOW_MASK     0x00000030u
#define RFL_TIM_NORM_REF_SHIFT       8u
#define RFL_TIM_NORM_REF_MASK        0x0000FF00u
#define RFL_TIM_NORM_MIN_SHIFT       16u
#define RFL_TIM_NORM_MIN_MASK        0x00FF0000u
#define RFL_TIM_NORM_MAX_SHIFT       24u
#define RFL_TIM_NORM_MAX_MASK        0xFF000000u

/* Four 8-bit entries per word, entry i at bits 8i + 7 to 8i */
#define RFL_TIM_SNR_ENTRY_SHIFT(i)   (8u * (unsigned)(i))
#define RFL_TIM_SNR_ENTRY_MASK(i)    (0xFFu << RFL_TIM_SNR_ENTRY_SHIFT(i))

/* Slope entry i = 8 * slot(yhat_k) + slot(yhat_k-1) is in TIM_SLOPE(i / 8) */
#define RFL_TIM_SLOPE_ENTRY_SHIFT(i) (4u * ((unsigned)(i) % 8u))
#define RFL_TIM_SLOPE_ENTRY_MASK(i)  (0xFu << RFL_TIM_SLOPE_ENTRY_SHIFT(i))

#define RFL_FIR_TAP_SHIFT            0u
#define RFL_FIR_TAP_MASK             0x000003FFu

#define RFL_PDNP_PRED_P1_SHIFT       0u
#define RFL_PDNP_PRED_P1_MASK        0x000000FFu
#define RFL_PDNP_PRED_P2_SHIFT       8u
#define RFL_PDNP_PRED_P2_MASK        0x0000FF00u

#define RFL_PDNP_WEIGHT_WSHIFT_SHIFT 0u
#define RFL_PDNP_WEIGHT_WSHIFT_MASK  0x00000007u
#define RFL_PDNP_WEIGHT_WADD_SHIFT   3u
#define RFL_PDNP_WEIGHT_WADD_MASK    0x00000008u
#define RFL_PDNP_WEIGHT_BIAS_SHIFT   8u
#define RFL_PDNP_WEIGHT_BIAS_MASK    0x0000FF00u

#define RFL_BRANCH_M_SHIFT           0u
#define RFL_BRANCH_M_MASK            0x000000FFu

/* =============================================================================
 * Reset values
 * ============================================================================= */

/* BUILD depends on the build, FIR_TAP resets to 0 except at the cursor tap
 * BUILD.TAPS / 2 - 1, and BRANCH_M to the noiseless level of each branch. */
#define RFL_ID_VALUE                 0x52464C01u
#define RFL_CTRL_RESET               0x00000000u
#define RFL_STATUS_RESET             0x00000004u
#define RFL_IRQ_STATUS_RESET         0x00000000u
#define RFL_IRQ_ENABLE_RESET         0x00000000u
#define RFL_DESC_LEVEL_RESET         0x00000000u
#define RFL_SECTOR_BITS_RESET        0x00008000u
#define RFL_SYNC_PATTERN_RESET       0x0000A1B7u
#define RFL_SYNC_CTRL_RESET          0x00000210u
#define RFL_SYNC_WINDOW_RESET        0x02400100u
#define RFL_ACQ_DFT_RESET            0x01000010u
#define RFL_ACQ_TRACK_RESET          0x00000100u
#define RFL_ACQ_LMS_RESET            0x00000200u
#define RFL_ACQ_TA_RESET             0x00000010u
#define RFL_ACQ_GEAR_RESET           0x00000280u
#define RFL_OMEGA_NOM_RESET          0x01000000u
#define RFL_LOOP_GAINS_RESET         0x0000A765u
#define RFL_LOCK_CTRL_RESET          0x00002010u
#define RFL_ZPS_TRIM_RESET           0x00000000u
#define RFL_AGC_TARGET_RESET         0x00000100u
#define RFL_AGC_CTRL_RESET           0x00440200u
#define RFL_DC_CTRL_RESET            0x00000064u
#define RFL_TA_CTRL_RESET            0x00040410u
#define RFL_TA_MAX_RESET             0x00000400u
#define RFL_LMS_MU_RESET             0x0000000Cu
#define RFL_TARGET_RESET             0x00081008u
#define RFL_LLR_SCALE_RESET          0x00000505u
#define RFL_TIM_NORM_RESET           0x06005807u
#define RFL_TIM_SNR_THRESH_RESET     0x4A443E38u
#define RFL_TIM_SNR_GAIN_RESET       0xFCFDFEFFu
#define RFL_TIM_SLOPE_RESET(r)       \
  ((r) == 0 ? 0x000000F0u : (r) == 1 ? 0x00F0007Eu : \
   (r) == 4 ? 0x00F00080u : (r) == 5 ? 0x007E00EFu : 0x00000000u)
#define RFL_FIR_TAP_CURSOR_RESET     0x00000100u
#define RFL_PDNP_PRED_RESET          0x00000000u
#define RFL_PDNP_WEIGHT_RESET        0x00000002u

#endif /* RFL_REGS_H */
