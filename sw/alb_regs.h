// =============================================================================
// alb_regs.h : Alaotra-BF register offsets and field masks
// =============================================================================

#ifndef ALB_REGS_H
#define ALB_REGS_H

// Offsets are byte offsets from the block base. Masks are in place, so a
// field reads as (value & MASK) >> SHIFT. Define ALB_NUM_RINGS as 5 for the
// small build before including this file.

// =============================================================================
// Build
// =============================================================================

#ifndef ALB_NUM_RINGS
#define ALB_NUM_RINGS 8u
#endif

#if (ALB_NUM_RINGS != 8u) && (ALB_NUM_RINGS != 5u)
#error "ALB_NUM_RINGS must be 8 (large build) or 5 (small build)"
#endif

#define ALB_ZONES                  4u
#define ALB_PATTERNS               8u
#define ALB_PATTERN_CODE_WORDS     4u
#define ALB_PATTERN_CODES_PER_WORD 16u
#define ALB_FIR_BANKS              4u
#define ALB_FIR_PHASES             16u
#define ALB_FIR_TAPS               8u
#define ALB_CHIPS_MAX              16u
#define ALB_CHIP_LEN_MAX           16u
#define ALB_CHIP_TAPS              16u
#define ALB_SCAN_ENTRIES           512u
#define ALB_DOPPLER_MEMBERS_MAX    16u
#define ALB_DOPPLER_CELLS_MAX      512u
#define ALB_DOPPLER_TAPS           4u
#define ALB_COMPOUND_CELLS_MAX     1024u
#define ALB_COMPOUND_SHIFT_MAX     5u
#define ALB_GAIN_POINTS            33u

// =============================================================================
// Control, status and counters
// =============================================================================

#define ALB_ID_OFFSET                 0x0000u
#define ALB_ID_VALUE                  0x414C4246u

#define ALB_BUILD_OFFSET              0x0004u
#define ALB_BUILD_RINGS_SHIFT         0u
#define ALB_BUILD_RINGS_MASK          0x0000000Fu
#define ALB_BUILD_SPC_SHIFT           4u
#define ALB_BUILD_SPC_MASK            0x000000F0u
#define ALB_BUILD_VERSION_SHIFT       16u
#define ALB_BUILD_VERSION_MASK        0x00FF0000u
#define ALB_BUILD_MAJOR_SHIFT         20u
#define ALB_BUILD_MAJOR_MASK          0x00F00000u
#define ALB_BUILD_MINOR_SHIFT         16u
#define ALB_BUILD_MINOR_MASK          0x000F0000u
#define ALB_BLOCK_VERSION             0x16u

#define ALB_CTRL_OFFSET               0x0008u
#define ALB_CTRL_SCAN_ENABLE_SHIFT    0u
#define ALB_CTRL_SCAN_ENABLE_MASK     0x00000001u
#define ALB_CTRL_INDEX_PRESET_SHIFT   1u
#define ALB_CTRL_INDEX_PRESET_MASK    0x00000002u
#define ALB_CTRL_TP_ENABLE_SHIFT      2u
#define ALB_CTRL_TP_ENABLE_MASK       0x00000004u

#define ALB_CMD_OFFSET                0x000Cu
#define ALB_CMD_COMMIT_SHIFT          0u
#define ALB_CMD_COMMIT_MASK           0x00000001u
#define ALB_CMD_ENC_PRESET_SHIFT      1u
#define ALB_CMD_ENC_PRESET_MASK       0x00000002u

#define ALB_STATUS_OFFSET             0x0010u
#define ALB_STATUS_BUSY_SHIFT         0u
#define ALB_STATUS_BUSY_MASK          0x00000001u
#define ALB_STATUS_ARMED_SHIFT        1u
#define ALB_STATUS_ARMED_MASK         0x00000002u
#define ALB_STATUS_REFILL_SHIFT       2u
#define ALB_STATUS_REFILL_MASK        0x00000004u
#define ALB_STATUS_IN_FLIGHT_SHIFT    3u
#define ALB_STATUS_IN_FLIGHT_MASK     0x00000008u
#define ALB_STATUS_SCAN_ARMED_SHIFT   4u
#define ALB_STATUS_SCAN_ARMED_MASK    0x00000010u
#define ALB_STATUS_REVERSE_SHIFT      5u
#define ALB_STATUS_REVERSE_MASK       0x00000020u

// ERROR and IRQ_ENABLE share the bit positions
#define ALB_ERROR_OFFSET              0x0014u
#define ALB_ERROR_CONFIG_SHIFT        0u
#define ALB_ERROR_CONFIG_MASK         0x00000001u
#define ALB_ERROR_DELAY_RANGE_SHIFT   1u
#define ALB_ERROR_DELAY_RANGE_MASK    0x00000002u
#define ALB_ERROR_OVERRANGE_SHIFT     2u
#define ALB_ERROR_OVERRANGE_MASK      0x00000004u
#define ALB_ERROR_SATURATION_SHIFT    3u
#define ALB_ERROR_SATURATION_MASK     0x00000008u
#define ALB_ERROR_TP_MISMATCH_SHIFT   4u
#define ALB_ERROR_TP_MISMATCH_MASK    0x00000010u
#define ALB_ERROR_ILLEGAL_SHIFT       5u
#define ALB_ERROR_ILLEGAL_MASK        0x00000020u
#define ALB_ERROR_REFUSED_SHIFT       6u
#define ALB_ERROR_REFUSED_MASK        0x00000040u
#define ALB_ERROR_DROPPED_SHIFT       7u
#define ALB_ERROR_DROPPED_MASK        0x00000080u
#define ALB_ERROR_LOCKED_SHIFT        8u
#define ALB_ERROR_LOCKED_MASK         0x00000100u
#define ALB_ERROR_FOCUS_SHIFT         9u
#define ALB_ERROR_FOCUS_MASK          0x00000200u
#define ALB_ERROR_PRI_LATE_SHIFT      10u
#define ALB_ERROR_PRI_LATE_MASK       0x00000400u
#define ALB_ERROR_ALL_MASK            0x000007FFu

#define ALB_IRQ_ENABLE_OFFSET         0x0018u
#define ALB_IRQ_ENABLE_MASK           0x000007FFu

#define ALB_CONFIG_CAUSE_OFFSET       0x001Cu
#define ALB_CAUSE_EMPTY_MASK_SHIFT    0u
#define ALB_CAUSE_EMPTY_MASK_MASK     0x00000001u
#define ALB_CAUSE_ZONE_ORDER_SHIFT    1u
#define ALB_CAUSE_ZONE_ORDER_MASK     0x00000002u
#define ALB_CAUSE_OVERLAP_SHIFT       2u
#define ALB_CAUSE_OVERLAP_MASK        0x00000004u
#define ALB_CAUSE_LENGTH_SHIFT        3u
#define ALB_CAUSE_LENGTH_MASK         0x00000008u
#define ALB_CAUSE_MODE_SHIFT          4u
#define ALB_CAUSE_MODE_MASK           0x00000010u
#define ALB_CAUSE_SCAN_SHIFT          5u
#define ALB_CAUSE_SCAN_MASK           0x00000020u
#define ALB_CAUSE_GEOMETRY_SHIFT      6u
#define ALB_CAUSE_GEOMETRY_MASK       0x00000040u
#define ALB_CAUSE_CODE_SHIFT          7u
#define ALB_CAUSE_CODE_MASK           0x00000080u
#define ALB_CAUSE_DOPPLER_SHIFT       8u
#define ALB_CAUSE_DOPPLER_MASK        0x00000100u
#define ALB_CAUSE_STA_SHIFT           9u
#define ALB_CAUSE_STA_MASK            0x00000200u
#define ALB_CAUSE_COMPOUND_SHIFT      10u
#define ALB_CAUSE_COMPOUND_MASK       0x00000400u
#define ALB_CAUSE_BMODE_SHIFT         11u
#define ALB_CAUSE_BMODE_MASK          0x00000800u

#define ALB_ENC_POSITION_OFFSET       0x0020u
#define ALB_ENC_PRESET_OFFSET         0x0024u
#define ALB_ENC_PRESET_MASK           0x00FFFFFFu
#define ALB_ENC_INDEX_POSITION_OFFSET 0x0028u
#define ALB_ENC_FILTER_OFFSET         0x002Cu
#define ALB_ENC_FILTER_MASK           0x0000000Fu
#define ALB_ENC_REVERSE_OFFSET        0x0030u
#define ALB_ENC_REVERSE_MASK          0x000000FFu
#define ALB_TIMESTAMP_OFFSET          0x0034u
#define ALB_LINE_NUMBER_OFFSET        0x0038u

#define ALB_CNT_FIRED_OFFSET          0x0040u
#define ALB_CNT_REFUSED_OFFSET        0x0044u
#define ALB_CNT_DROPPED_OFFSET        0x0048u
#define ALB_CNT_OVERRANGE_OFFSET      0x004Cu
#define ALB_CNT_ILLEGAL_OFFSET        0x0050u

#define ALB_CNT_CLEAR_OFFSET          0x0054u
#define ALB_CNT_CLEAR_FIRED_MASK      0x00000001u
#define ALB_CNT_CLEAR_REFUSED_MASK    0x00000002u
#define ALB_CNT_CLEAR_DROPPED_MASK    0x00000004u
#define ALB_CNT_CLEAR_OVERRANGE_MASK  0x00000008u
#define ALB_CNT_CLEAR_ILLEGAL_MASK    0x00000010u
#define ALB_CNT_CLEAR_TP_MASK         0x00000020u

#define ALB_TP_ERRORS_OFFSET(r)       (0x0060u + 4u * (r))
#define ALB_TP_ERRORS_MASK            0x0000FFFFu

// =============================================================================
// Shadowed line configuration
// =============================================================================

#define ALB_LINE_SAMPLES_OFFSET       0x0100u
#define ALB_LINE_SAMPLES_MASK         0x00001FFFu

#define ALB_LINE_MODE_OFFSET          0x0104u
#define ALB_LINE_MODE_IQ_SHIFT        0u
#define ALB_LINE_MODE_IQ_MASK         0x00000001u
#define ALB_LINE_MODE_DECIM_SHIFT     4u
#define ALB_LINE_MODE_DECIM_MASK      0x00000030u
#define ALB_LINE_MODE_DOPPLER_SHIFT   8u
#define ALB_LINE_MODE_DOPPLER_MASK    0x00000100u
#define ALB_LINE_MODE_STA_SHIFT       12u
#define ALB_LINE_MODE_STA_MASK        0x00001000u
#define ALB_LINE_MODE_COMPOUND_SHIFT  16u
#define ALB_LINE_MODE_COMPOUND_MASK   0x00010000u
#define ALB_LINE_MODE_BMODE_SHIFT     20u
#define ALB_LINE_MODE_BMODE_MASK      0x00100000u
#define ALB_DECIM_BY_2                0u
#define ALB_DECIM_BY_4                1u
#define ALB_DECIM_BY_8                2u

#define ALB_LINE_NCO_OFFSET           0x0108u
#define ALB_LINE_NCO_MASK             0x0000FFFFu
#define ALB_LINE_ZONE_MASK_OFFSET     0x010Cu
#define ALB_LINE_ZONE_MASK_MASK       0x0000000Fu
#define ALB_LINE_MIN_PERIOD_OFFSET    0x0110u
#define ALB_LINE_MIN_PERIOD_MASK      0x000FFFFFu
#define ALB_LINE_DEAD_TIME_OFFSET     0x0114u
#define ALB_LINE_DEAD_TIME_MASK       0x0000FFFFu
#define ALB_LINE_BLANK_GUARD_OFFSET   0x0118u
#define ALB_LINE_BLANK_GUARD_MASK     0x000000FFu

#define ALB_SCAN_CONFIG_OFFSET        0x011Cu
#define ALB_SCAN_CONFIG_COUNT_SHIFT   0u
#define ALB_SCAN_CONFIG_COUNT_MASK    0x000003FFu
#define ALB_SCAN_CONFIG_BIDIR_SHIFT   16u
#define ALB_SCAN_CONFIG_BIDIR_MASK    0x00010000u

#define ALB_DOPPLER_CONFIG_OFFSET     0x0120u
#define ALB_DOPPLER_ENSEMBLE_SHIFT    0u
#define ALB_DOPPLER_ENSEMBLE_MASK     0x0000001Fu
#define ALB_DOPPLER_GATE_SHIFT        8u
#define ALB_DOPPLER_GATE_MASK         0x00000300u
#define ALB_DOPPLER_WALL_SHIFT        12u
#define ALB_DOPPLER_WALL_MASK         0x00003000u
#define ALB_DOPPLER_PRI_OFFSET        0x0124u
#define ALB_DOPPLER_PRI_MASK          0x000FFFFFu
#define ALB_DOPPLER_TAP_OFFSET(j)     (0x0128u + 4u * (j))
#define ALB_DOPPLER_TAP_MASK          0x0000FFFFu

// Mask bits of rings the build does not have read as 0
#define ALB_LINE_STA_OFFSET           0x0138u
#define ALB_LINE_STA_MASK_SHIFT       0u
#define ALB_LINE_STA_MASK_MASK        0x000000FFu
#define ALB_LINE_STA_RINGS_MASK       ((1u << ALB_NUM_RINGS) - 1u)
#define ALB_LINE_STA_SHIFT_SHIFT      8u
#define ALB_LINE_STA_SHIFT_MASK       0x00000300u

// M and the PRI of a compound line are those of DOPPLER_CONFIG and DOPPLER_PRI
#define ALB_COMPOUND_OFFSET           0x013Cu
#define ALB_COMPOUND_W0_SHIFT         0u
#define ALB_COMPOUND_W0_MASK          0x000003FFu
#define ALB_COMPOUND_W1_SHIFT         16u
#define ALB_COMPOUND_W1_MASK          0x07FF0000u
#define ALB_COMPOUND_SHIFT_SHIFT      28u
#define ALB_COMPOUND_SHIFT_MASK       0x70000000u
#define ALB_COMPOUND_ROTATE_OFF_SHIFT 31u
#define ALB_COMPOUND_ROTATE_OFF_MASK  0x80000000u

#define ALB_DESKEW_OFFSET(r)          (0x0140u + 4u * (r))
#define ALB_DESKEW_MASK               0x0000001Fu

#define ALB_BMODE_OFFSET              0x0160u
#define ALB_BMODE_SLOPE_SHIFT         0u
#define ALB_BMODE_SLOPE_MASK          0x00000FFFu
#define ALB_BMODE_FLOOR_SHIFT         16u
#define ALB_BMODE_FLOOR_MASK          0xFFFF0000u

// =============================================================================
// Shadowed tables
// =============================================================================

#define ALB_RING_OFFSET(r)            (0x0200u + 16u * (r))
#define ALB_RING_RHO_SQ_OFFSET(r)     (ALB_RING_OFFSET(r) + 0x0u)
#define ALB_RING_RHO_SQ_MASK          0x00FFFFFFu
#define ALB_RING_SAG_OFFSET(r)        (ALB_RING_OFFSET(r) + 0x4u)
#define ALB_RING_SAG_MASK             0x0000FFFFu
#define ALB_RING_JOIN_OFFSET(r)       (ALB_RING_OFFSET(r) + 0x8u)
#define ALB_RING_JOIN_MASK            0x00000FFFu
#define ALB_RING_RAMP_OFFSET(r)       (ALB_RING_OFFSET(r) + 0xCu)
#define ALB_RING_RAMP_MASK            0x00000FFFu

#define ALB_ZONE_OFFSET(z)            (0x0300u + 64u * (z))
#define ALB_ZONE_PATTERN_OFFSET(z)    (ALB_ZONE_OFFSET(z) + 0x00u)
#define ALB_ZONE_PATTERN_MASK         0x00000007u
#define ALB_ZONE_START_OFFSET(z)      (ALB_ZONE_OFFSET(z) + 0x04u)
#define ALB_ZONE_START_MASK           0x00000FFFu
#define ALB_ZONE_BLEND_OFFSET(z)      (ALB_ZONE_OFFSET(z) + 0x08u)
#define ALB_ZONE_BLEND_MASK           0x00000FFFu
#define ALB_ZONE_RX_ORIGIN_OFFSET(z)  (ALB_ZONE_OFFSET(z) + 0x0Cu)
#define ALB_ZONE_RX_ORIGIN_MASK       0x00000FFFu
#define ALB_ZONE_CODE_OFFSET(z)       (ALB_ZONE_OFFSET(z) + 0x10u)
#define ALB_ZONE_CODE_CODED_SHIFT     0u
#define ALB_ZONE_CODE_CODED_MASK      0x00000001u
#define ALB_ZONE_CODE_PAIR_SHIFT      1u
#define ALB_ZONE_CODE_PAIR_MASK       0x00000002u
#define ALB_ZONE_CODE_INVERT_SHIFT    2u
#define ALB_ZONE_CODE_INVERT_MASK     0x00000004u
#define ALB_ZONE_CODE_CHIPS_SHIFT     4u
#define ALB_ZONE_CODE_CHIPS_MASK      0x000001F0u
#define ALB_ZONE_CODE_CHIP_LEN_SHIFT  12u
#define ALB_ZONE_CODE_CHIP_LEN_MASK   0x0001F000u
#define ALB_ZONE_CODE_SHIFT_SHIFT     24u
#define ALB_ZONE_CODE_SHIFT_MASK      0x0F000000u
#define ALB_ZONE_CODE_A_OFFSET(z)     (ALB_ZONE_OFFSET(z) + 0x14u)
#define ALB_ZONE_CODE_B_OFFSET(z)     (ALB_ZONE_OFFSET(z) + 0x18u)
#define ALB_ZONE_CHIP_SHIFT(j)        (2u * (j))
#define ALB_ZONE_CHIP_MASK(j)         (0x3u << ALB_ZONE_CHIP_SHIFT(j))
#define ALB_ZONE_TX_DELAY_OFFSET(z, r) (ALB_ZONE_OFFSET(z) + 0x20u + 4u * (r))
#define ALB_ZONE_TX_DELAY_MASK        0x000003FFu

#define ALB_PATTERN_OFFSET(p)         (0x0400u + 32u * (p))
#define ALB_PATTERN_LENGTH_OFFSET(p)  (ALB_PATTERN_OFFSET(p) + 0x00u)
#define ALB_PATTERN_LENGTH_MASK       0x0000007Fu
#define ALB_PATTERN_CODE_OFFSET(p, w) (ALB_PATTERN_OFFSET(p) + 0x10u + 4u * (w))
#define ALB_PATTERN_CODE_SHIFT(i)     (2u * (i))
#define ALB_PATTERN_CODE_MASK(i)      (0x3u << ALB_PATTERN_CODE_SHIFT(i))
#define ALB_PULSE_OFF                 0u
#define ALB_PULSE_POSITIVE            1u
#define ALB_PULSE_NEGATIVE            3u

#define ALB_CHIP_OFFSET(z, t)         (0x0500u + 64u * (z) + 4u * (t))
#define ALB_CHIP_MASK                 0x0000FFFFu

// Gain j applies at depth 128 j samples, two's complement
#define ALB_GAIN_OFFSET(j)            (0x0600u + 4u * (j))
#define ALB_GAIN_MASK                 0x0000FFFFu

#define ALB_FIR_OFFSET(b, p, t)       (0x1000u + 4u * (128u * (b) + 8u * (p) + (t)))
#define ALB_FIR_MASK                  0x0000FFFFu

#define ALB_SCAN_OFFSET(i)            (0x2000u + 4u * (i))
#define ALB_SCAN_MASK                 0x00FFFFFFu

#endif
