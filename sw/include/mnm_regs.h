/* =============================================================================
 * mnm_regs.h : Menominee-GNSS registers and ring record layout
 * ============================================================================= */

#ifndef MNM_REGS_H
#define MNM_REGS_H

/* -----------------------------------------------------------------------------
 * Register offsets
 * ----------------------------------------------------------------------------- */
#define MNM_REG_ID                           0x000u
#define MNM_REG_CTRL                         0x004u
#define MNM_REG_STATUS                       0x008u
#define MNM_REG_IRQ_STATUS                   0x00Cu
#define MNM_REG_IRQ_ENABLE                   0x010u
#define MNM_REG_IRQ_COAL                     0x014u

#define MNM_REG_FE_CTRL                      0x040u
#define MNM_REG_BLANK_CFG                    0x044u
#define MNM_REG_AGC_WINDOW                   0x048u
#define MNM_REG_AGC_I_MAG                    0x04Cu
#define MNM_REG_AGC_I_POS                    0x050u
#define MNM_REG_AGC_Q_MAG                    0x054u
#define MNM_REG_AGC_Q_POS                    0x058u
#define MNM_REG_FE_GAPS                      0x05Cu
#define MNM_REG_FE_OVERFLOWS                 0x060u
#define MNM_REG_FE_BLANKED                   0x064u
#define MNM_REG_FE_START_LO                  0x068u
#define MNM_REG_FE_START_HI                  0x06Cu

#define MNM_REG_RXTIME_LO                    0x080u
#define MNM_REG_RXTIME_HI                    0x084u
#define MNM_REG_MEAS_CTRL                    0x088u
#define MNM_REG_MEAS_COUNT                   0x08Cu
#define MNM_REG_PPS_TIME_LO                  0x090u
#define MNM_REG_PPS_TIME_HI                  0x094u
#define MNM_REG_PPS_PERIOD                   0x098u
#define MNM_REG_PPS_CTRL                     0x09Cu
#define MNM_REG_TMARK_LO                     0x0A0u
#define MNM_REG_TMARK_HI                     0x0A4u
#define MNM_REG_TMARK_LOST                   0x0A8u
#define MNM_REG_SKIP_COUNT                   0x0ACu
#define MNM_REG_WAKE_T1_LO                   0x0B0u
#define MNM_REG_WAKE_T1_HI                   0x0B4u

#define MNM_REG_PWR_CTRL                     0x0C0u
#define MNM_REG_PWR_STATUS                   0x0C4u
#define MNM_REG_TICK_COUNT                   0x0C8u
#define MNM_REG_CAL_VALUE                    0x0CCu
#define MNM_REG_CYCLE_COUNT                  0x0D0u
#define MNM_REG_ENG0_ON                      0x0D4u
#define MNM_REG_ENG1_ON                      0x0D8u
#define MNM_REG_COUNT_CLEAR                  0x0DCu
#define MNM_REG_SLEEP_CTRL                   0x0E0u
#define MNM_REG_SLEEP_REQ                    0x0E4u
#define MNM_REG_SLEEP_TICKS                  0x0E8u
#define MNM_REG_WAKE_MS                      0x0ECu
#define MNM_REG_SLEEP_STATUS                 0x0F0u
#define MNM_REG_SLEEP_COUNT                  0x0F4u
#define MNM_REG_SLEEP_ELAPSED                0x0F8u
#define MNM_REG_SLEEP_RESUME                 0x0FCu

#define MNM_REG_JOB_PRN                      0x100u
#define MNM_REG_JOB_DOPPLER                  0x104u
#define MNM_REG_JOB_STEP                     0x108u
#define MNM_REG_JOB_BINS                     0x10Cu
#define MNM_REG_JOB_SEGMENT                  0x110u
#define MNM_REG_JOB_CONTROL                  0x114u
#define MNM_REG_JOB_THRESHOLD                0x118u
#define MNM_REG_JOB_PUSH                     0x11Cu
#define MNM_REG_ACQ_STATUS                   0x120u
#define MNM_REG_ACQ_ABORT                    0x124u
#define MNM_REG_SNAP_CTRL                    0x128u
#define MNM_REG_SNAP_TIME_LO                 0x12Cu
#define MNM_REG_SNAP_TIME_HI                 0x130u
#define MNM_REG_SNAP_T0_LO                   0x134u
#define MNM_REG_SNAP_T0_HI                   0x138u
#define MNM_REG_JOB_FOLD                     0x140u

#define MNM_REG_CH_PRN                       0x200u
#define MNM_REG_CH_CODE_CHIP                 0x204u
#define MNM_REG_CH_CODE_FRAC                 0x208u
#define MNM_REG_CH_CODE_RATE                 0x20Cu
#define MNM_REG_CH_CARR_PHASE                0x210u
#define MNM_REG_CH_CARR_FREQ                 0x214u
#define MNM_REG_CH_SPACING                   0x218u
#define MNM_REG_CH_MODE                      0x21Cu
#define MNM_REG_CH_COMMIT                    0x220u
#define MNM_REG_CH_STATUS                    0x224u
#define MNM_REG_CH_ENABLED                   0x228u
#define MNM_REG_CH_COMMIT_BLOCK              0x22Cu

#define MNM_REG_MRING_BASE                   0x300u
#define MNM_REG_MRING_SIZE                   0x304u
#define MNM_REG_MRING_RPTR                   0x308u
#define MNM_REG_MRING_WPTR                   0x30Cu
#define MNM_REG_MRING_CTRL                   0x310u
#define MNM_REG_MRING_STATUS                 0x314u
#define MNM_REG_MRING_DROPS                  0x318u
#define MNM_REG_BRING_BASE                   0x320u
#define MNM_REG_BRING_SIZE                   0x324u
#define MNM_REG_BRING_RPTR                   0x328u
#define MNM_REG_BRING_WPTR                   0x32Cu
#define MNM_REG_BRING_CTRL                   0x330u
#define MNM_REG_BRING_STATUS                 0x334u
#define MNM_REG_BRING_DROPS                  0x338u

#define MNM_REG_LOOP_CTRL                    0x400u
#define MNM_REG_PLL_K1                       0x404u
#define MNM_REG_PLL_K2                       0x408u
#define MNM_REG_PLL_K3                       0x40Cu
#define MNM_REG_FLL_K1                       0x410u
#define MNM_REG_FLL_K2                       0x414u
#define MNM_REG_DLL_K1                       0x418u
#define MNM_REG_DLL_K2                       0x41Cu
#define MNM_REG_CODE_AID                     0x420u
#define MNM_REG_PLOCK_THR                    0x424u
#define MNM_REG_CLOCK_THR                    0x428u
#define MNM_REG_PLL_BIT_K1                   0x42Cu
#define MNM_REG_PLL_BIT_K2                   0x430u
#define MNM_REG_PLL_BIT_K3                   0x434u
#define MNM_REG_FLL_BIT_K1                   0x438u
#define MNM_REG_FLL_BIT_K2                   0x43Cu

#define MNM_REG_BSYNC_CFG                    0x440u
#define MNM_REG_LOSS_CFG                     0x444u
#define MNM_REG_REACQ_STEP                   0x448u
#define MNM_REG_REACQ_BINS                   0x44Cu
#define MNM_REG_REACQ_SEGMENT                0x450u
#define MNM_REG_REACQ_CONTROL                0x454u
#define MNM_REG_REACQ_THRESHOLD              0x458u
#define MNM_REG_BSYNC_STATUS                 0x460u
#define MNM_REG_LOST_STATUS                  0x464u
#define MNM_REG_REACQ_PENDING                0x468u
#define MNM_REG_REACQ_PUSHED                 0x46Cu
#define MNM_REG_REACQ_REFUSED                0x470u
#define MNM_REG_REACQ_CANCELLED              0x474u
#define MNM_REG_POST_DROPS                   0x478u
#define MNM_REG_POST_CLEAR                   0x47Cu

#define MNM_ID_VALUE                         0x4D4E4D01u

/* -----------------------------------------------------------------------------
 * Block fields
 * ----------------------------------------------------------------------------- */
#define MNM_CTRL_FE_EN_SHIFT                 0u
#define MNM_CTRL_FE_EN_MASK                  0x00000001u

#define MNM_STATUS_FE_RUNNING_SHIFT          0u
#define MNM_STATUS_FE_RUNNING_MASK           0x00000001u
#define MNM_STATUS_ACQ_BUSY_SHIFT            1u
#define MNM_STATUS_ACQ_BUSY_MASK             0x00000002u
#define MNM_STATUS_SNAP_VALID_SHIFT          2u
#define MNM_STATUS_SNAP_VALID_MASK           0x00000004u
#define MNM_STATUS_CAPTURING_SHIFT           3u
#define MNM_STATUS_CAPTURING_MASK            0x00000008u
#define MNM_STATUS_COMMIT_PENDING_SHIFT      4u
#define MNM_STATUS_COMMIT_PENDING_MASK       0x00000010u
#define MNM_STATUS_MRING_RUN_SHIFT           5u
#define MNM_STATUS_MRING_RUN_MASK            0x00000020u
#define MNM_STATUS_BRING_RUN_SHIFT           6u
#define MNM_STATUS_BRING_RUN_MASK            0x00000040u

/* IRQ_STATUS and IRQ_ENABLE */
#define MNM_IRQ_MRING_SHIFT                  0u
#define MNM_IRQ_MRING_MASK                   0x00000001u
#define MNM_IRQ_BRING_SHIFT                  1u
#define MNM_IRQ_BRING_MASK                   0x00000002u
#define MNM_IRQ_MRING_ERR_SHIFT              2u
#define MNM_IRQ_MRING_ERR_MASK               0x00000004u
#define MNM_IRQ_BRING_ERR_SHIFT              3u
#define MNM_IRQ_BRING_ERR_MASK               0x00000008u
#define MNM_IRQ_MRING_DROP_SHIFT             4u
#define MNM_IRQ_MRING_DROP_MASK              0x00000010u
#define MNM_IRQ_BRING_DROP_SHIFT             5u
#define MNM_IRQ_BRING_DROP_MASK              0x00000020u
#define MNM_IRQ_ACQ_DONE_SHIFT               6u
#define MNM_IRQ_ACQ_DONE_MASK                0x00000040u
#define MNM_IRQ_LOSS_LOCK_SHIFT              7u
#define MNM_IRQ_LOSS_LOCK_MASK               0x00000080u
#define MNM_IRQ_AGC_SHIFT                    8u
#define MNM_IRQ_AGC_MASK                     0x00000100u
#define MNM_IRQ_TIMEMARK_SHIFT               9u
#define MNM_IRQ_TIMEMARK_MASK                0x00000200u
#define MNM_IRQ_WAKE_SHIFT                   10u
#define MNM_IRQ_WAKE_MASK                    0x00000400u

#define MNM_IRQ_COAL_COUNT_SHIFT             0u
#define MNM_IRQ_COAL_COUNT_MASK              0x000000FFu
#define MNM_IRQ_COAL_TIMEOUT_SHIFT           16u
#define MNM_IRQ_COAL_TIMEOUT_MASK            0xFFFF0000u

/* -----------------------------------------------------------------------------
 * Front-end fields
 * ----------------------------------------------------------------------------- */
#define MNM_FE_CTRL_MODE_2BIT_SHIFT          0u
#define MNM_FE_CTRL_MODE_2BIT_MASK           0x00000001u
#define MNM_FE_CTRL_MIX_SHIFT                1u
#define MNM_FE_CTRL_MIX_MASK                 0x00000006u
#define MNM_FE_CTRL_BLANK_EN_SHIFT           3u
#define MNM_FE_CTRL_BLANK_EN_MASK            0x00000008u
#define MNM_FE_CTRL_DEC4_THR_SHIFT           8u
#define MNM_FE_CTRL_DEC4_THR_MASK            0x00000F00u
#define MNM_FE_CTRL_DEC8_THR_SHIFT           16u
#define MNM_FE_CTRL_DEC8_THR_MASK            0x001F0000u

#define MNM_FE_MIX_NONE                      0u
#define MNM_FE_MIX_UP                        1u
#define MNM_FE_MIX_DOWN                      2u

#define MNM_BLANK_CFG_WINDOW_M1_SHIFT        0u
#define MNM_BLANK_CFG_WINDOW_M1_MASK         0x0000001Fu
#define MNM_BLANK_CFG_THRESHOLD_SHIFT        8u
#define MNM_BLANK_CFG_THRESHOLD_MASK         0x00003F00u
#define MNM_BLANK_CFG_HOLD_SHIFT             16u
#define MNM_BLANK_CFG_HOLD_MASK              0xFFFF0000u

#define MNM_AGC_WINDOW_SLOTS_SHIFT           0u
#define MNM_AGC_WINDOW_SLOTS_MASK            0x00FFFFFFu
#define MNM_AGC_COUNT_SHIFT                  0u
#define MNM_AGC_COUNT_MASK                   0x00FFFFFFu

#define MNM_FE_START_HI_TIME_SHIFT           0u
#define MNM_FE_START_HI_TIME_MASK            0x0000FFFFu

/* -----------------------------------------------------------------------------
 * Receiver time fields
 * ----------------------------------------------------------------------------- */
#define MNM_RXTIME_HI_TIME_SHIFT             0u
#define MNM_RXTIME_HI_TIME_MASK              0x0000FFFFu

#define MNM_MEAS_CTRL_MEAS_EN_SHIFT          0u
#define MNM_MEAS_CTRL_MEAS_EN_MASK           0x00000001u
#define MNM_MEAS_CTRL_PERIOD_MS_SHIFT        16u
#define MNM_MEAS_CTRL_PERIOD_MS_MASK         0xFFFF0000u

#define MNM_PPS_TIME_HI_TIME_SHIFT           0u
#define MNM_PPS_TIME_HI_TIME_MASK            0x0000FFFFu

#define MNM_PPS_CTRL_EN_SHIFT                0u
#define MNM_PPS_CTRL_EN_MASK                 0x00000001u
#define MNM_PPS_CTRL_OFFSET_SHIFT            4u
#define MNM_PPS_CTRL_OFFSET_MASK             0x00000070u
#define MNM_PPS_CTRL_WIDTH_SHIFT             8u
#define MNM_PPS_CTRL_WIDTH_MASK              0xFFFFFF00u

#define MNM_TMARK_HI_TIME_SHIFT              0u
#define MNM_TMARK_HI_TIME_MASK               0x0000FFFFu
#define MNM_TMARK_HI_PHASE_SHIFT             16u
#define MNM_TMARK_HI_PHASE_MASK              0x00070000u
#define MNM_TMARK_HI_VALID_SHIFT             31u
#define MNM_TMARK_HI_VALID_MASK              0x80000000u

#define MNM_SKIP_COUNT_EPOCHS_SHIFT          0u
#define MNM_SKIP_COUNT_EPOCHS_MASK           0x0000FFFFu
#define MNM_SKIP_COUNT_PULSES_SHIFT          16u
#define MNM_SKIP_COUNT_PULSES_MASK           0xFFFF0000u
#define MNM_WAKE_T1_HI_TIME_SHIFT            0u
#define MNM_WAKE_T1_HI_TIME_MASK             0x0000FFFFu

/* -----------------------------------------------------------------------------
 * Power fields
 * ----------------------------------------------------------------------------- */
#define MNM_PWR_CTRL_GATE_EN_SHIFT           0u
#define MNM_PWR_CTRL_GATE_EN_MASK            0x00000001u
#define MNM_PWR_CTRL_ACQ_KEEP_SHIFT          1u
#define MNM_PWR_CTRL_ACQ_KEEP_MASK           0x00000002u
#define MNM_PWR_CTRL_CAL_EN_SHIFT            8u
#define MNM_PWR_CTRL_CAL_EN_MASK             0x00000100u
#define MNM_PWR_CTRL_CAL_K_SHIFT             12u
#define MNM_PWR_CTRL_CAL_K_MASK              0x0000F000u
#define MNM_PWR_CTRL_CAL_AVG_SHIFT           16u
#define MNM_PWR_CTRL_CAL_AVG_MASK            0x00070000u

#define MNM_PWR_STATUS_ACQ_REQ_SHIFT         0u
#define MNM_PWR_STATUS_ACQ_REQ_MASK          0x00000001u
#define MNM_PWR_STATUS_ACQ_ACK_SHIFT         1u
#define MNM_PWR_STATUS_ACQ_ACK_MASK          0x00000002u
#define MNM_PWR_STATUS_ACQ_ISO_SHIFT         2u
#define MNM_PWR_STATUS_ACQ_ISO_MASK          0x00000004u
#define MNM_PWR_STATUS_SNAP_REQ_SHIFT        3u
#define MNM_PWR_STATUS_SNAP_REQ_MASK         0x00000008u
#define MNM_PWR_STATUS_SNAP_ACK_SHIFT        4u
#define MNM_PWR_STATUS_SNAP_ACK_MASK         0x00000010u
#define MNM_PWR_STATUS_SNAP_ISO_SHIFT        5u
#define MNM_PWR_STATUS_SNAP_ISO_MASK         0x00000020u
#define MNM_PWR_STATUS_CAL_VALID_SHIFT       8u
#define MNM_PWR_STATUS_CAL_VALID_MASK        0x00000100u
#define MNM_PWR_STATUS_WAKE_REQ_SHIFT        9u
#define MNM_PWR_STATUS_WAKE_REQ_MASK         0x00000200u

#define MNM_SLEEP_CTRL_DUTY_EN_SHIFT         0u
#define MNM_SLEEP_CTRL_DUTY_EN_MASK          0x00000001u
#define MNM_SLEEP_CTRL_ACQ_RETAIN_SHIFT      1u
#define MNM_SLEEP_CTRL_ACQ_RETAIN_MASK       0x00000002u
#define MNM_SLEEP_TICKS_MASK                 0x00FFFFFFu
#define MNM_WAKE_MS_MASK                     0x0000FFFFu
#define MNM_SLEEP_STATUS_STATE_SHIFT         0u
#define MNM_SLEEP_STATUS_STATE_MASK          0x0000000Fu
#define MNM_SLEEP_STATUS_TIME_UNKNOWN_SHIFT  8u
#define MNM_SLEEP_STATUS_TIME_UNKNOWN_MASK   0x00000100u
#define MNM_SLEEP_STATUS_NOMINAL_SHIFT       9u
#define MNM_SLEEP_STATUS_NOMINAL_MASK        0x00000200u

#define MNM_SLEEP_STATE_AWAKE                0u
#define MNM_SLEEP_STATE_ACQ_STOP             1u
#define MNM_SLEEP_STATE_TRK_STOP             2u
#define MNM_SLEEP_STATE_TIME_STOP            3u
#define MNM_SLEEP_STATE_DRAIN                4u
#define MNM_SLEEP_STATE_NOTE                 5u
#define MNM_SLEEP_STATE_ASLEEP               6u
#define MNM_SLEEP_STATE_WAKE_TIME            7u
#define MNM_SLEEP_STATE_PROPAGATE            8u
#define MNM_SLEEP_STATE_RESUME               9u

/* -----------------------------------------------------------------------------
 * Acquisition fields
 * ----------------------------------------------------------------------------- */
#define MNM_JOB_PRN_G2_INIT_SHIFT            0u
#define MNM_JOB_PRN_G2_INIT_MASK             0x000003FFu
#define MNM_JOB_PRN_TAG_SHIFT                16u
#define MNM_JOB_PRN_TAG_MASK                 0x00FF0000u

#define MNM_JOB_BINS_COUNT_SHIFT             0u
#define MNM_JOB_BINS_COUNT_MASK              0x000000FFu

#define MNM_JOB_SEGMENT_LENGTH_SHIFT         0u
#define MNM_JOB_SEGMENT_LENGTH_MASK          0x00007FFFu
#define MNM_JOB_SEGMENT_COUNT_SHIFT          16u
#define MNM_JOB_SEGMENT_COUNT_MASK           0x00FF0000u

#define MNM_JOB_CONTROL_MODE_SHIFT           0u
#define MNM_JOB_CONTROL_MODE_MASK            0x00000003u
#define MNM_JOB_CONTROL_FRESH_SHIFT          2u
#define MNM_JOB_CONTROL_FRESH_MASK           0x00000004u
#define MNM_JOB_CONTROL_ENERGY_SHIFT_SHIFT   8u
#define MNM_JOB_CONTROL_ENERGY_SHIFT_MASK    0x00000F00u
#define MNM_JOB_CONTROL_CHECKPOINT_SHIFT     16u
#define MNM_JOB_CONTROL_CHECKPOINT_MASK      0x00FF0000u

#define MNM_JOB_MODE_EXHAUSTIVE              0u
#define MNM_JOB_MODE_TWO_STEP                1u
#define MNM_JOB_MODE_FOLD                    2u

#define MNM_JOB_THRESHOLD_COARSE_SHIFT       0u
#define MNM_JOB_THRESHOLD_COARSE_MASK        0x0000FFFFu
#define MNM_JOB_THRESHOLD_FINE_SHIFT         16u
#define MNM_JOB_THRESHOLD_FINE_MASK          0xFFFF0000u
#define MNM_JOB_THRESHOLD_RESET              0x02800220u

#define MNM_JOB_FOLD_RATIO_SHIFT             0u
#define MNM_JOB_FOLD_RATIO_MASK              0x00000007u

#define MNM_ACQ_STATUS_QUEUE_LEVEL_SHIFT     0u
#define MNM_ACQ_STATUS_QUEUE_LEVEL_MASK      0x0000000Fu
#define MNM_ACQ_STATUS_BUSY_SHIFT            4u
#define MNM_ACQ_STATUS_BUSY_MASK             0x00000010u
#define MNM_ACQ_STATUS_CAPTURING_SHIFT       5u
#define MNM_ACQ_STATUS_CAPTURING_MASK        0x00000020u
#define MNM_ACQ_STATUS_SNAP_VALID_SHIFT      6u
#define MNM_ACQ_STATUS_SNAP_VALID_MASK       0x00000040u
#define MNM_ACQ_STATUS_SNAP_ID_SHIFT         8u
#define MNM_ACQ_STATUS_SNAP_ID_MASK          0x0000FF00u

#define MNM_ACQ_ABORT_ABORT_SHIFT            0u
#define MNM_ACQ_ABORT_ABORT_MASK             0x00000001u
#define MNM_ACQ_ABORT_FLUSH_SHIFT            1u
#define MNM_ACQ_ABORT_FLUSH_MASK             0x00000002u
#define MNM_ACQ_ABORT_CAPTURE_SHIFT          2u
#define MNM_ACQ_ABORT_CAPTURE_MASK           0x00000004u

#define MNM_SNAP_CTRL_CAPTURE_SHIFT          0u
#define MNM_SNAP_CTRL_CAPTURE_MASK           0x00000001u
#define MNM_SNAP_CTRL_AT_TIME_SHIFT          1u
#define MNM_SNAP_CTRL_AT_TIME_MASK           0x00000002u
#define MNM_SNAP_CTRL_RETAIN_SHIFT           2u
#define MNM_SNAP_CTRL_RETAIN_MASK            0x00000004u

#define MNM_SNAP_TIME_HI_TIME_SHIFT          0u
#define MNM_SNAP_TIME_HI_TIME_MASK           0x0000FFFFu

#define MNM_SNAP_T0_HI_TIME_SHIFT            0u
#define MNM_SNAP_T0_HI_TIME_MASK             0x0000FFFFu
#define MNM_SNAP_T0_HI_SNAP_ID_SHIFT         24u
#define MNM_SNAP_T0_HI_SNAP_ID_MASK          0xFF000000u

/* -----------------------------------------------------------------------------
 * Channel fields
 * ----------------------------------------------------------------------------- */
#define MNM_CH_PRN_G2_INIT_SHIFT             0u
#define MNM_CH_PRN_G2_INIT_MASK              0x000003FFu

#define MNM_CH_CODE_CHIP_INDEX_SHIFT         0u
#define MNM_CH_CODE_CHIP_INDEX_MASK          0x000003FFu

#define MNM_CH_SPACING_EARLY_SHIFT           0u
#define MNM_CH_SPACING_EARLY_MASK            0x000000FFu
#define MNM_CH_SPACING_VERY_EARLY_SHIFT      16u
#define MNM_CH_SPACING_VERY_EARLY_MASK       0x01FF0000u

#define MNM_CH_MODE_HOST_LOOP_SHIFT          0u
#define MNM_CH_MODE_HOST_LOOP_MASK           0x00000001u
#define MNM_CH_MODE_SBAS_SHIFT               1u
#define MNM_CH_MODE_SBAS_MASK                0x00000002u
#define MNM_CH_MODE_REACQ_EN_SHIFT           2u
#define MNM_CH_MODE_REACQ_EN_MASK            0x00000004u

#define MNM_CH_COMMIT_CHANNEL_SHIFT          0u
#define MNM_CH_COMMIT_CHANNEL_MASK           0x0000001Fu
#define MNM_CH_COMMIT_KIND_SHIFT             8u
#define MNM_CH_COMMIT_KIND_MASK              0x00000300u

#define MNM_COMMIT_FULL                      0u
#define MNM_COMMIT_RATE                      1u
#define MNM_COMMIT_DISABLE                   2u

#define MNM_CH_STATUS_PENDING_SHIFT          0u
#define MNM_CH_STATUS_PENDING_MASK           0x00000001u
#define MNM_CH_STATUS_CHANNEL_SHIFT          8u
#define MNM_CH_STATUS_CHANNEL_MASK           0x00001F00u

#define MNM_CH_ENABLED_CHANNELS_SHIFT        0u
#define MNM_CH_ENABLED_CHANNELS_MASK         0x00FFFFFFu

/* -----------------------------------------------------------------------------
 * Loop fields
 * ----------------------------------------------------------------------------- */
#define MNM_LOOP_CTRL_FLL_EN_SHIFT           0u
#define MNM_LOOP_CTRL_FLL_EN_MASK            0x00000001u
#define MNM_LOOP_CTRL_DLL_ORDER2_SHIFT       1u
#define MNM_LOOP_CTRL_DLL_ORDER2_MASK        0x00000002u
#define MNM_LOOP_CTRL_BIT_UPDATE_SHIFT       2u
#define MNM_LOOP_CTRL_BIT_UPDATE_MASK        0x00000004u
#define MNM_LOOP_CTRL_LOCK_SHIFT_SHIFT       8u
#define MNM_LOOP_CTRL_LOCK_SHIFT_MASK        0x00000F00u
#define MNM_LOOP_CTRL_CN0_LOG_SHIFT          16u
#define MNM_LOOP_CTRL_CN0_LOG_MASK           0x000F0000u

/* PLL_K1 to CODE_AID, PLL_BIT_K1 to FLL_BIT_K2 */
#define MNM_LOOP_COEF_M_SHIFT                0u
#define MNM_LOOP_COEF_M_MASK                 0x0000FFFFu
#define MNM_LOOP_COEF_S_SHIFT                16u
#define MNM_LOOP_COEF_S_MASK                 0x001F0000u

#define MNM_PLOCK_THR_ON_SHIFT               0u
#define MNM_PLOCK_THR_ON_MASK                0x000000FFu
#define MNM_PLOCK_THR_OFF_SHIFT              16u
#define MNM_PLOCK_THR_OFF_MASK               0x00FF0000u
#define MNM_CLOCK_THR_ON_SHIFT               0u
#define MNM_CLOCK_THR_ON_MASK                0x00000FFFu
#define MNM_CLOCK_THR_OFF_SHIFT              16u
#define MNM_CLOCK_THR_OFF_MASK               0x0FFF0000u

#define MNM_BSYNC_CFG_COUNT_SHIFT            0u
#define MNM_BSYNC_CFG_COUNT_MASK             0x0000003Fu
#define MNM_BSYNC_CFG_MARGIN_SHIFT           8u
#define MNM_BSYNC_CFG_MARGIN_MASK            0x00003F00u
#define MNM_BSYNC_CFG_PLOCK_REQ_SHIFT        16u
#define MNM_BSYNC_CFG_PLOCK_REQ_MASK         0x00010000u

#define MNM_LOSS_CFG_CN0_MIN_SHIFT           0u
#define MNM_LOSS_CFG_CN0_MIN_MASK            0x0000FFFFu
#define MNM_LOSS_CFG_COUNT_SHIFT             16u
#define MNM_LOSS_CFG_COUNT_MASK              0xFFFF0000u

#define MNM_REACQ_BINS_COUNT_SHIFT           0u
#define MNM_REACQ_BINS_COUNT_MASK            0x000000FFu
#define MNM_REACQ_SEGMENT_LENGTH_SHIFT       0u
#define MNM_REACQ_SEGMENT_LENGTH_MASK        0x00007FFFu
#define MNM_REACQ_SEGMENT_COUNT_SHIFT        16u
#define MNM_REACQ_SEGMENT_COUNT_MASK         0x00FF0000u
#define MNM_REACQ_CONTROL_ENERGY_SHIFT_SHIFT 8u
#define MNM_REACQ_CONTROL_ENERGY_SHIFT_MASK  0x00000F00u
#define MNM_REACQ_CONTROL_CHECKPOINT_SHIFT   16u
#define MNM_REACQ_CONTROL_CHECKPOINT_MASK    0x00FF0000u
#define MNM_REACQ_THRESHOLD_COARSE_SHIFT     0u
#define MNM_REACQ_THRESHOLD_COARSE_MASK      0x0000FFFFu
#define MNM_REACQ_THRESHOLD_FINE_SHIFT       16u
#define MNM_REACQ_THRESHOLD_FINE_MASK        0xFFFF0000u

#define MNM_REACQ_TAG_BASE                   0x80u

/* -----------------------------------------------------------------------------
 * Ring fields, the same for both rings
 * ----------------------------------------------------------------------------- */
#define MNM_RING_BASE_ADDR_SHIFT             5u
#define MNM_RING_BASE_ADDR_MASK              0xFFFFFFE0u
#define MNM_RING_SIZE_RECORDS_SHIFT          0u
#define MNM_RING_SIZE_RECORDS_MASK           0x0000FFFFu
#define MNM_RING_RPTR_INDEX_SHIFT            0u
#define MNM_RING_RPTR_INDEX_MASK             0x0000FFFFu
#define MNM_RING_WPTR_INDEX_SHIFT            0u
#define MNM_RING_WPTR_INDEX_MASK             0x0000FFFFu
#define MNM_RING_CTRL_EN_SHIFT               0u
#define MNM_RING_CTRL_EN_MASK                0x00000001u

#define MNM_RING_STATUS_RUN_SHIFT            0u
#define MNM_RING_STATUS_RUN_MASK             0x00000001u
#define MNM_RING_STATUS_ERROR_SHIFT          1u
#define MNM_RING_STATUS_ERROR_MASK           0x00000002u
#define MNM_RING_STATUS_FULL_DROP_SHIFT      2u
#define MNM_RING_STATUS_FULL_DROP_MASK       0x00000004u
#define MNM_RING_STATUS_STOP_DROP_SHIFT      3u
#define MNM_RING_STATUS_STOP_DROP_MASK       0x00000008u
#define MNM_RING_STATUS_FIFO_DROP_SHIFT      4u
#define MNM_RING_STATUS_FIFO_DROP_MASK       0x00000010u

#define MNM_RING_MIN_SIZE                    2u

/* -----------------------------------------------------------------------------
 * Records
 * ----------------------------------------------------------------------------- */
#define MNM_RECORD_BYTES                     32u
#define MNM_RECORD_WORDS                     8u

#define MNM_REC_DUMP                         0x01u
#define MNM_REC_DISC                         0x02u
#define MNM_REC_MEAS_HDR                     0x03u
#define MNM_REC_MEAS                         0x04u
#define MNM_REC_ACQ                          0x05u
#define MNM_REC_EVENT                        0x06u
#define MNM_REC_BITS                         0x07u

/* Word 0 of every record */
#define MNM_REC_TYPE_SHIFT                   0u
#define MNM_REC_TYPE_MASK                    0x000000FFu
#define MNM_REC_CHANNEL_SHIFT                8u
#define MNM_REC_CHANNEL_MASK                 0x00001F00u
#define MNM_REC_GEN_SHIFT                    16u
#define MNM_REC_GEN_MASK                     0x00FF0000u
#define MNM_REC_TAG_SHIFT                    16u
#define MNM_REC_TAG_MASK                     0x00FF0000u
#define MNM_REC_SEQ_SHIFT                    24u
#define MNM_REC_SEQ_MASK                     0xFF000000u

/* DUMP, and word 1 of DISC */
#define MNM_REC_DUMP_BLOCK_WORD              1u
#define MNM_REC_DUMP_BLOCK_SHIFT             0u
#define MNM_REC_DUMP_BLOCK_MASK              0x0000FFFFu
#define MNM_REC_DUMP_POSITION_SHIFT          16u
#define MNM_REC_DUMP_POSITION_MASK           0x003F0000u

/* Accumulator k occupies bits 18k to 18k + 17 counted from bit 0 of word 2 */
#define MNM_REC_DUMP_ACC_WORD                2u
#define MNM_REC_DUMP_ACC_BITS                18u
#define MNM_REC_DUMP_ACC_P_I                 0u
#define MNM_REC_DUMP_ACC_P_Q                 1u
#define MNM_REC_DUMP_ACC_E_I                 2u
#define MNM_REC_DUMP_ACC_E_Q                 3u
#define MNM_REC_DUMP_ACC_L_I                 4u
#define MNM_REC_DUMP_ACC_L_Q                 5u
#define MNM_REC_DUMP_ACC_VE_I                6u
#define MNM_REC_DUMP_ACC_VE_Q                7u
#define MNM_REC_DUMP_ACC_VL_I                8u
#define MNM_REC_DUMP_ACC_VL_Q                9u

/* DISC */
#define MNM_REC_DISC_FLL_VALID_SHIFT         13u
#define MNM_REC_DISC_FLL_VALID_MASK          0x00002000u
#define MNM_REC_DISC_LOOP_WORD               2u
#define MNM_REC_DISC_PLL_SHIFT               0u
#define MNM_REC_DISC_PLL_MASK                0x0000FFFFu
#define MNM_REC_DISC_FLL_SHIFT               16u
#define MNM_REC_DISC_FLL_MASK                0xFFFF0000u
#define MNM_REC_DISC_DLL_WORD                3u
#define MNM_REC_DISC_DLL_SHIFT               0u
#define MNM_REC_DISC_DLL_MASK                0x0000FFFFu
#define MNM_REC_DISC_PROMPT_MAG_WORD         4u
#define MNM_REC_DISC_PROMPT_MAG_MASK         0x0007FFFFu

/* MEAS_HDR */
#define MNM_REC_MEAS_HDR_TIME_LO_WORD        1u
#define MNM_REC_MEAS_HDR_TIME_HI_WORD        2u
#define MNM_REC_MEAS_HDR_TIME_HI_SHIFT       0u
#define MNM_REC_MEAS_HDR_TIME_HI_MASK        0x0000FFFFu
#define MNM_REC_MEAS_HDR_EPOCH_SHIFT         16u
#define MNM_REC_MEAS_HDR_EPOCH_MASK          0xFFFF0000u
#define MNM_REC_MEAS_HDR_CHANNELS_WORD       3u
#define MNM_REC_MEAS_HDR_CHANNELS_SHIFT      0u
#define MNM_REC_MEAS_HDR_CHANNELS_MASK       0x00FFFFFFu

/* MEAS */
#define MNM_REC_MEAS_CODE_EPOCHS_WORD        1u
#define MNM_REC_MEAS_CHIP_WORD               2u
#define MNM_REC_MEAS_CHIP_SHIFT              0u
#define MNM_REC_MEAS_CHIP_MASK               0x000003FFu
#define MNM_REC_MEAS_CODE_FRAC_WORD          3u
#define MNM_REC_MEAS_CARR_CYCLES_WORD        4u
#define MNM_REC_MEAS_CARR_PHASE_WORD         5u
#define MNM_REC_MEAS_CARR_FREQ_WORD          6u
#define MNM_REC_MEAS_EPOCH_WORD              7u
#define MNM_REC_MEAS_EPOCH_SHIFT             0u
#define MNM_REC_MEAS_EPOCH_MASK              0x0000FFFFu
#define MNM_REC_MEAS_PHASE_LOCK_SHIFT        13u
#define MNM_REC_MEAS_PHASE_LOCK_MASK         0x00002000u
#define MNM_REC_MEAS_CODE_LOCK_SHIFT         14u
#define MNM_REC_MEAS_CODE_LOCK_MASK          0x00004000u
#define MNM_REC_MEAS_BIT_SYNC_SHIFT          15u
#define MNM_REC_MEAS_BIT_SYNC_MASK           0x00008000u
#define MNM_REC_MEAS_CN0_SHIFT               16u
#define MNM_REC_MEAS_CN0_MASK                0xFFFF0000u

/* ACQ */
#define MNM_REC_ACQ_STATUS_SHIFT             13u
#define MNM_REC_ACQ_STATUS_MASK              0x0000E000u
#define MNM_ACQ_DETECTED                     0u
#define MNM_ACQ_NOT_DETECTED                 1u
#define MNM_ACQ_ABORTED                      2u
#define MNM_ACQ_REJECTED                     3u
#define MNM_REC_ACQ_RESULT_WORD              1u
#define MNM_REC_ACQ_CODE_PHASE_SHIFT         0u
#define MNM_REC_ACQ_CODE_PHASE_MASK          0x000007FFu
#define MNM_REC_ACQ_BIN_SHIFT                11u
#define MNM_REC_ACQ_BIN_MASK                 0x0007F800u
#define MNM_REC_ACQ_SEGMENTS_SHIFT           19u
#define MNM_REC_ACQ_SEGMENTS_MASK            0x07F80000u
#define MNM_REC_ACQ_STEP_SHIFT               27u
#define MNM_REC_ACQ_STEP_MASK                0x18000000u
#define MNM_REC_ACQ_FACTOR_SHIFT             29u
#define MNM_REC_ACQ_FACTOR_MASK              0xE0000000u
#define MNM_REC_ACQ_INFO_WORD                2u
#define MNM_REC_ACQ_SNAP_ID_SHIFT            0u
#define MNM_REC_ACQ_SNAP_ID_MASK             0x000000FFu
#define MNM_REC_ACQ_CYCLES_SHIFT             8u
#define MNM_REC_ACQ_CYCLES_MASK              0xFFFFFF00u
#define MNM_REC_ACQ_ENERGY_WORD              3u

/* EVENT */
#define MNM_REC_EVENT_CODE_WORD              1u
#define MNM_REC_EVENT_CODE_SHIFT             0u
#define MNM_REC_EVENT_CODE_MASK              0x000000FFu
#define MNM_REC_EVENT_TIMEMARK               1u
#define MNM_REC_EVENT_CAPTURE                2u
#define MNM_REC_EVENT_SKIPPED                3u
#define MNM_REC_EVENT_LOSS_LOCK              4u
#define MNM_REC_EVENT_TIME_LO_WORD           2u
#define MNM_REC_EVENT_TIME_HI_WORD           3u
#define MNM_REC_EVENT_TIME_HI_SHIFT          0u
#define MNM_REC_EVENT_TIME_HI_MASK           0x0000FFFFu
#define MNM_REC_EVENT_PHASE_SHIFT            16u
#define MNM_REC_EVENT_PHASE_MASK             0x00070000u
#define MNM_REC_EVENT_SNAP_ID_WORD           4u
#define MNM_REC_EVENT_SNAP_ID_SHIFT          0u
#define MNM_REC_EVENT_SNAP_ID_MASK           0x000000FFu
#define MNM_REC_EVENT_LOSS_WORD              4u
#define MNM_REC_EVENT_LOSS_CN0_SHIFT         0u
#define MNM_REC_EVENT_LOSS_CN0_MASK          0x0000FFFFu
#define MNM_REC_EVENT_LOSS_CN0_VALID_SHIFT   16u
#define MNM_REC_EVENT_LOSS_CN0_VALID_MASK    0x00010000u
#define MNM_REC_EVENT_LOSS_PHASE_LOCK_SHIFT  17u
#define MNM_REC_EVENT_LOSS_PHASE_LOCK_MASK   0x00020000u
#define MNM_REC_EVENT_LOSS_REACQ_SHIFT       18u
#define MNM_REC_EVENT_LOSS_REACQ_MASK        0x00040000u
#define MNM_REC_EVENT_LOST_SHIFT             8u
#define MNM_REC_EVENT_LOST_MASK              0x00000100u
#define MNM_REC_EVENT_LOST_COUNT_SHIFT       16u
#define MNM_REC_EVENT_LOST_COUNT_MASK        0x00FF0000u
#define MNM_REC_EVENT_SKIP_EPOCHS_SHIFT      0u
#define MNM_REC_EVENT_SKIP_EPOCHS_MASK       0x0000FFFFu
#define MNM_REC_EVENT_SKIP_PULSES_SHIFT      16u
#define MNM_REC_EVENT_SKIP_PULSES_MASK       0xFFFF0000u
#define MNM_REC_EVENT_SKIP_T0_LO_WORD        5u
#define MNM_REC_EVENT_SKIP_T0_HI_WORD        6u

/* BITS, on the bit ring */
#define MNM_REC_BITS_SBAS_SHIFT              13u
#define MNM_REC_BITS_SBAS_MASK               0x00002000u
#define MNM_REC_BITS_NUMBER_WORD             1u
#define MNM_REC_BITS_TIME_LO_WORD            2u
#define MNM_REC_BITS_TIME_HI_WORD            3u
#define MNM_REC_BITS_TIME_HI_SHIFT           0u
#define MNM_REC_BITS_TIME_HI_MASK            0x0000FFFFu
#define MNM_REC_BITS_DATA_WORD               4u
#define MNM_REC_BITS_COUNT_WORD              5u
#define MNM_REC_BITS_COUNT_SHIFT             0u
#define MNM_REC_BITS_COUNT_MASK              0x0000003Fu
#define MNM_REC_BITS_PER_RECORD              32u

#endif /* MNM_REGS_H */
