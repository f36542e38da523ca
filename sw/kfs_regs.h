#ifndef KFS_REGS_H
#define KFS_REGS_H

/* Identification and control */
#define KFS_ID                      0x0000u
#define KFS_BUILD                   0x0004u
#define KFS_CONTROL                 0x0008u
#define KFS_STATUS                  0x000Cu
#define KFS_COMMIT_SPECTRUM_LO      0x0010u
#define KFS_COMMIT_SPECTRUM_HI      0x0014u
#define KFS_CONFIG_COUNT            0x0018u
#define KFS_IRQ_STATUS              0x0020u
#define KFS_IRQ_ENABLE              0x0024u
#define KFS_FFT_OVERFLOW            0x0028u

#define KFS_ID_VALUE                0x4B460100u
#define KFS_BUILD_LOG2_POINTS_MASK  0x0000001Fu

#define KFS_CONTROL_START           (1u << 0)
#define KFS_CONTROL_START_PPS       (1u << 1)
#define KFS_CONTROL_STOP            (1u << 2)
#define KFS_CONTROL_ARM             (1u << 3)
#define KFS_CONTROL_STATS_CLEAR     (1u << 8)

#define KFS_STATUS_RUN_ACTIVE       (1u << 0)
#define KFS_STATUS_START_PENDING    (1u << 1)
#define KFS_STATUS_PPS_START_ARMED  (1u << 2)
#define KFS_STATUS_INGRESS_RUNNING  (1u << 3)
#define KFS_STATUS_CHAIN_BUSY       (1u << 4)
#define KFS_STATUS_COMMIT_PENDING   (1u << 5)
#define KFS_STATUS_COMMIT_ARMED     (1u << 6)
#define KFS_STATUS_COMMIT_TAKEN     (1u << 7)
#define KFS_STATUS_LATE_ARM         (1u << 8)
#define KFS_STATUS_PPS_LOCKED       (1u << 9)
#define KFS_STATUS_AXI_HALTED       (1u << 10)
#define KFS_STATUS_START_LOADING    (1u << 11)

#define KFS_COMMIT_SPECTRUM_HI_MASK 0x0000FFFFu

#define KFS_CONFIG_COUNT_INGRESS_SHIFT     0
#define KFS_CONFIG_COUNT_INGRESS_MASK      0x0000FFFFu
#define KFS_CONFIG_COUNT_FILTERBANK_SHIFT  16
#define KFS_CONFIG_COUNT_FILTERBANK_MASK   0xFFFF0000u

/* Interrupt status (W1C) and enable */
#define KFS_IRQ_RING0               (1u << 0)
#define KFS_IRQ_RING1               (1u << 1)
#define KFS_IRQ_COMMIT_DONE         (1u << 2)
#define KFS_IRQ_LATE_ARM            (1u << 3)
#define KFS_IRQ_PPS_MISSING         (1u << 4)
#define KFS_IRQ_PPS_DOUBLED         (1u << 5)
#define KFS_IRQ_PPS_ACCEPTED        (1u << 6)
#define KFS_IRQ_AXI_ERROR           (1u << 7)
#define KFS_IRQ_RECORD_DROPPED      (1u << 8)
#define KFS_IRQ_FFT_OVERFLOW        (1u << 9)
#define KFS_IRQ_SEARCH_REFUSED      (1u << 10)
#define KFS_IRQ_CANDIDATE           (1u << 11)
#define KFS_IRQ_ALL                 0x00000FFFu

#define KFS_FFT_OVERFLOW_MASK       0x0001FFFFu

/* Shadow registers, committed together */
#define KFS_FFT_SHIFT               0x0100u
#define KFS_STOKES_SHIFT            0x0104u
#define KFS_SK_M                    0x0108u
#define KFS_SK_S2_SHIFT             0x010Cu
#define KFS_SK_T_LO                 0x0110u
#define KFS_SK_T_HI                 0x0114u
#define KFS_INTEG_LENGTH            0x0118u
#define KFS_FB_CONTROL              0x011Cu
#define KFS_FB_TIME_SUM             0x0120u
#define KFS_DIODE_CONTROL           0x0124u
#define KFS_DIODE_PERIOD            0x0128u
#define KFS_DIODE_ON                0x012Cu
#define KFS_SOURCE_CONTROL          0x0130u
#define KFS_SOURCE_TONE_STEP        0x0134u
#define KFS_SEARCH_CONTROL          0x0138u
#define KFS_SEARCH_K0               0x013Cu
#define KFS_SEARCH_DK               0x0140u
#define KFS_SEARCH_THRESHOLD        0x0144u

#define KFS_FFT_SHIFT_MASK          0x0001FFFFu
#define KFS_FFT_SHIFT_DEFAULT       0x00015554u
#define KFS_STOKES_SHIFT_MASK       0x0000001Fu
#define KFS_STOKES_SHIFT_DEFAULT    17u
#define KFS_SK_M_MASK               0x000001FFu
#define KFS_SK_M_DEFAULT            64u
#define KFS_SK_S2_SHIFT_MASK        0x0000001Fu
#define KFS_SK_S2_SHIFT_DEFAULT     10u
#define KFS_SK_T_MASK               0x0000FFFFu
#define KFS_SK_T_LO_DEFAULT         0x0000u
#define KFS_SK_T_HI_DEFAULT         0xFFFFu
#define KFS_INTEG_LENGTH_MASK       0x0001FFFFu
#define KFS_INTEG_LENGTH_DEFAULT    1024u

#define KFS_FB_CONTROL_ENABLE              (1u << 0)
#define KFS_FB_CONTROL_CHANNEL_LOG2_SHIFT  4
#define KFS_FB_CONTROL_CHANNEL_LOG2_MASK   0x00000070u
#define KFS_FB_CONTROL_BITS_SHIFT          8
#define KFS_FB_CONTROL_BITS_MASK           0x00000300u
#define KFS_FB_CONTROL_BITS_8              0u
#define KFS_FB_CONTROL_BITS_4              1u
#define KFS_FB_CONTROL_BITS_2              2u
#define KFS_FB_CONTROL_SHIFT_SHIFT         16
#define KFS_FB_CONTROL_SHIFT_MASK          0x001F0000u
#define KFS_FB_TIME_SUM_MASK               0x000001FFu
#define KFS_FB_TIME_SUM_DEFAULT            1u

#define KFS_DIODE_CONTROL_ENABLE           (1u << 0)
#define KFS_DIODE_CONTROL_SETTLE_SHIFT     8
#define KFS_DIODE_CONTROL_SETTLE_MASK      0x0000FF00u
#define KFS_DIODE_PERIOD_MASK              0x0000FFFFu
#define KFS_DIODE_PERIOD_DEFAULT           64u
#define KFS_DIODE_ON_MASK                  0x0000FFFFu
#define KFS_DIODE_ON_DEFAULT               32u

#define KFS_SOURCE_CONTROL_ENABLE          (1u << 0)
#define KFS_SOURCE_CONTROL_TONE_SHIFT      8
#define KFS_SOURCE_CONTROL_TONE_MASK       0x0000FF00u
#define KFS_SOURCE_CONTROL_NOISE_SHIFT     16
#define KFS_SOURCE_CONTROL_NOISE_MASK      0x00FF0000u

#define KFS_SEARCH_CONTROL_ENABLE          (1u << 0)
#define KFS_SEARCH_CONTROL_WIDTHS_SHIFT    4
#define KFS_SEARCH_CONTROL_WIDTHS_MASK     0x000000F0u
#define KFS_SEARCH_CONTROL_SHIFT_SHIFT     8
#define KFS_SEARCH_CONTROL_SHIFT_MASK      0x00000F00u
#define KFS_SEARCH_CONTROL_GROUPS_SHIFT    16
#define KFS_SEARCH_CONTROL_GROUPS_MASK     0x001F0000u
#define KFS_SEARCH_CONTROL_HOLD_SHIFT      24
#define KFS_SEARCH_CONTROL_HOLD_MASK       0xFF000000u
#define KFS_SEARCH_CONTROL_DEFAULT         0x08040880u
#define KFS_SEARCH_K0_MASK                 0x00FFFFFFu
#define KFS_SEARCH_DK_MASK                 0x0000FFFFu
#define KFS_SEARCH_DK_DEFAULT              16u
#define KFS_SEARCH_THRESHOLD_MASK          0x0000FFFFu
#define KFS_SEARCH_THRESHOLD_DEFAULT       0x0800u
#define KFS_SEARCH_THRESHOLD_FRACTION_BITS 8

/* Live ingress settings */
#define KFS_INGRESS_CONTROL                0x0200u
#define KFS_HISTOGRAM_CYCLES               0x0204u
#define KFS_HISTOGRAM_CONTROL              0x0208u

#define KFS_INGRESS_CONTROL_ALIGN_CHECK    (1u << 0)
#define KFS_INGRESS_CONTROL_OVERRANGE_SHIFT 8
#define KFS_INGRESS_CONTROL_OVERRANGE_MASK 0x0000FF00u
#define KFS_INGRESS_CONTROL_DEFAULT        0x00007F00u
#define KFS_HISTOGRAM_CYCLES_DEFAULT       65536u
#define KFS_HISTOGRAM_CONTROL_START        (1u << 0)

/* Rings, r = 0 integrator, r = 1 filterbank */
#define KFS_RING_BASE(r)                   (0x0300u + 0x40u * (r))
#define KFS_RING_CONTROL(r)                (KFS_RING_BASE(r) + 0x00u)
#define KFS_RING_BASE_LO(r)                (KFS_RING_BASE(r) + 0x04u)
#define KFS_RING_BASE_HI(r)                (KFS_RING_BASE(r) + 0x08u)
#define KFS_RING_SIZE(r)                   (KFS_RING_BASE(r) + 0x0Cu)
#define KFS_RING_TAIL(r)                   (KFS_RING_BASE(r) + 0x10u)
#define KFS_RING_HEAD(r)                   (KFS_RING_BASE(r) + 0x14u)
#define KFS_RING_IRQ_COUNT(r)              (KFS_RING_BASE(r) + 0x18u)
#define KFS_RING_IRQ_TIMEOUT(r)            (KFS_RING_BASE(r) + 0x1Cu)

#define KFS_RING_CONTROL_ENABLE            (1u << 0)
#define KFS_RING_BASE_LO_MASK              0xFFFFF000u
#define KFS_RING_SIZE_MASK                 0xFFFFF000u
#define KFS_RING_IRQ_COUNT_MASK            0x0000FFFFu
#define KFS_RING_IRQ_COUNT_DEFAULT         1u

/* Statistics counters, 32-bit saturating */
#define KFS_STAT_SPECTRA                   0x0400u
#define KFS_STAT_PUBLISHED0                0x0404u
#define KFS_STAT_PUBLISHED1                0x0408u
#define KFS_STAT_DROPPED0                  0x040Cu
#define KFS_STAT_DROPPED1                  0x0410u
#define KFS_STAT_AXI_ERRORS                0x0414u
#define KFS_STAT_ZERO_FILLED               0x0418u
#define KFS_STAT_OVERRANGE                 0x041Cu
#define KFS_STAT_PATTERN_ERRORS            0x0420u
#define KFS_STAT_PPS_MISSING               0x0424u
#define KFS_STAT_PPS_DOUBLED               0x0428u
#define KFS_STAT_FFT_OVERFLOW              0x042Cu
#define KFS_STAT_SATURATION                0x0430u
#define KFS_STAT_FLAGGED                   0x0434u
#define KFS_STAT_CANDIDATES_DROPPED        0x0438u
#define KFS_STAT_COUNT                     15u

/* PPS checker, time base and latch */
#define KFS_PPS_PERIOD                     0x0500u
#define KFS_PPS_TOLERANCE                  0x0504u
#define KFS_PPS_LATCH_SPECTRUM_LO          0x0508u
#define KFS_PPS_LATCH_SPECTRUM_HI          0x050Cu
#define KFS_PPS_LATCH_OFFSET               0x0510u
#define KFS_PPS_LATCH_COUNT                0x0514u
#define KFS_PPS_COUNT                      0x0518u

#define KFS_PPS_TOLERANCE_MASK             0x0000FFFFu
#define KFS_PPS_LATCH_SPECTRUM_HI_MASK     0x0000FFFFu
#define KFS_PPS_LATCH_VALID                (1u << 31)

/* Table windows, the index advances after every access without error */
#define KFS_PFB_COEF_INDEX                 0x0600u
#define KFS_PFB_COEF_DATA                  0x0604u
#define KFS_FB_GAIN_INDEX                  0x0608u
#define KFS_FB_GAIN_DATA                   0x060Cu
#define KFS_HISTOGRAM_INDEX                0x0610u
#define KFS_HISTOGRAM_DATA                 0x0614u
#define KFS_SEARCH_CURVE_INDEX             0x0618u
#define KFS_SEARCH_CURVE_DATA              0x061Cu

#define KFS_TABLE_INDEX_MASK               0x000FFFFFu
#define KFS_SEARCH_CURVE_DATA_MASK         0x0000FFFFu

/* Transient search status, curve channel count and candidate queue */
#define KFS_SEARCH_STATUS                  0x0700u
#define KFS_SEARCH_CURVE_COUNT             0x0704u
#define KFS_CANDIDATE_LEVEL                0x0708u
#define KFS_CANDIDATE_DATA0                0x0710u
#define KFS_CANDIDATE_DATA1                0x0714u
#define KFS_CANDIDATE_DATA2                0x0718u
#define KFS_CANDIDATE_DATA3                0x071Cu

#define KFS_SEARCH_STATUS_SEARCHING        (1u << 0)
#define KFS_SEARCH_STATUS_REFUSED          (1u << 1)
#define KFS_SEARCH_STATUS_REASON_SHIFT     4
#define KFS_SEARCH_STATUS_REASON_MASK      0x00000070u
#define KFS_SEARCH_REASON_FILTERBANK       1u
#define KFS_SEARCH_REASON_CHANNELS         2u
#define KFS_SEARCH_REASON_CURVE            3u
#define KFS_SEARCH_REASON_DIODE            4u
#define KFS_SEARCH_REASON_DELAY            5u
#define KFS_SEARCH_REASON_FIT              6u
#define KFS_SEARCH_REASON_RATE             7u
#define KFS_SEARCH_CURVE_COUNT_MASK        0x00001FFFu
#define KFS_CANDIDATE_LEVEL_MASK           0x0000007Fu
#define KFS_CANDIDATE_DEPTH                64u

/* Candidate entry, CANDIDATE_DATA3 is read last because its read pops */
#define KFS_CANDIDATE_SPECTRUM_HI_MASK     0x0000FFFFu
#define KFS_CANDIDATE_TRIAL_SHIFT          16
#define KFS_CANDIDATE_TRIAL_MASK           0x00FF0000u
#define KFS_CANDIDATE_MERGED_SHIFT         24
#define KFS_CANDIDATE_MERGED_MASK          0xFF000000u
#define KFS_CANDIDATE_SIGMA_MASK           0x0FFFFFFFu
#define KFS_CANDIDATE_WIDTH_SHIFT          28
#define KFS_CANDIDATE_WIDTH_MASK           0x70000000u
#define KFS_CANDIDATE_FRACTION_BITS        8

/* Record header, word offsets from the start of a record */
#define KFS_HEADER_BYTES                   128u
#define KFS_HEADER_MAGIC                   0x4B46u
#define KFS_HEADER_VERSION                 1u
#define KFS_RECORD_TYPE_INTEGRATOR         0u
#define KFS_RECORD_TYPE_FILTERBANK         1u

#define KFS_HEADER_WORD_TYPE               0u
#define KFS_HEADER_WORD_LENGTH             1u
#define KFS_HEADER_WORD_FIRST_SPECTRUM_LO  2u
#define KFS_HEADER_WORD_FIRST_SPECTRUM_HI  3u
#define KFS_HEADER_WORD_FLAGS              3u
#define KFS_HEADER_WORD_PPS_COUNT          4u
#define KFS_HEADER_WORD_SAMPLE_OFFSET      5u
#define KFS_HEADER_WORD_CONFIG_COUNT       6u
#define KFS_HEADER_WORD_FORMAT             6u
#define KFS_HEADER_WORD_DROP_COUNT         7u
#define KFS_HEADER_WORD_OVERFLOW_SPECTRA   8u
#define KFS_HEADER_WORD_SATURATION_COUNT   9u
#define KFS_HEADER_WORD_FLAGGED_BLOCKS     10u
#define KFS_HEADER_WORD_BLANKED_BLOCKS     11u
#define KFS_HEADER_WORD_SPECTRA            12u
#define KFS_HEADER_WORD_MASKED_CHANNELS    13u
#define KFS_HEADER_WORD_BLOCK(c)           (16u + (c))

#define KFS_HEADER_TYPE_MASK               0x000000FFu
#define KFS_HEADER_VERSION_SHIFT           8
#define KFS_HEADER_VERSION_MASK            0x0000FF00u
#define KFS_HEADER_MAGIC_SHIFT             16
#define KFS_HEADER_MAGIC_MASK              0xFFFF0000u
#define KFS_HEADER_FIRST_SPECTRUM_HI_MASK  0x0000FFFFu
#define KFS_HEADER_FLAG_DIODE_ON           (1u << 16)
#define KFS_HEADER_FLAG_ZERO_FILLED        (1u << 17)
#define KFS_HEADER_FLAG_DIODE_TRANSITION   (1u << 18)
#define KFS_HEADER_FLAG_FFT_OVERFLOW       (1u << 19)
#define KFS_HEADER_FLAG_SATURATION         (1u << 20)
#define KFS_HEADER_FLAG_RESTART            (1u << 21)
#define KFS_HEADER_CONFIG_COUNT_MASK       0x0000FFFFu
#define KFS_HEADER_FORMAT_SHIFT            16
#define KFS_HEADER_FORMAT_MASK             0xFFFF0000u
#define KFS_HEADER_BLOCK_DIODE_ON_MASK     0x0001FFFFu
#define KFS_HEADER_BLOCK_BLANKED_SHIFT     17
#define KFS_HEADER_BLOCK_BLANKED_MASK      0xFFFE0000u

#endif
