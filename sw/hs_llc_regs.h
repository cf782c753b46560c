/* Halstead-LLC slice register map (byte offsets from the slice's APB base) */

#ifndef HS_LLC_REGS_H
#define HS_LLC_REGS_H

/* Identification */
#define HS_LLC_ID                      0x000u
#define HS_LLC_ID_RESET                0x48534C43u /* "HSLC" */

#define HS_LLC_VERSION                 0x004u
#define HS_LLC_VERSION_MINOR_SHIFT     0
#define HS_LLC_VERSION_MINOR_MASK      0x0000FFFFu
#define HS_LLC_VERSION_MAJOR_SHIFT     16
#define HS_LLC_VERSION_MAJOR_MASK      0xFFFF0000u
#define HS_LLC_VERSION_RESET           0x00010000u

/* Build parameters; the reset value is the full 2 MB build's */
#define HS_LLC_BUILD                   0x008u
#define HS_LLC_BUILD_POLICIES_SHIFT    0
#define HS_LLC_BUILD_POLICIES_MASK     0x0000000Fu
#define HS_LLC_BUILD_SET_BITS_SHIFT    8
#define HS_LLC_BUILD_SET_BITS_MASK     0x00000F00u
#define HS_LLC_BUILD_WAYS_SHIFT        16
#define HS_LLC_BUILD_WAYS_MASK         0x001F0000u
#define HS_LLC_BUILD_MSHRS_SHIFT       24
#define HS_LLC_BUILD_MSHRS_MASK        0x7F000000u
#define HS_LLC_BUILD_RESET             0x40100B04u

/* Control and status */
#define HS_LLC_CTRL                    0x010u
#define HS_LLC_CTRL_FORCE_LRU_SHIFT    0
#define HS_LLC_CTRL_FORCE_LRU_MASK     0x00000001u
#define HS_LLC_CTRL_RESEED_SHIFT       1
#define HS_LLC_CTRL_RESEED_MASK        0x00000002u /* write 1, reads 0 */
#define HS_LLC_CTRL_RESET              0x00000000u

#define HS_LLC_STATUS                  0x014u
#define HS_LLC_STATUS_INIT_DONE_SHIFT  0
#define HS_LLC_STATUS_INIT_DONE_MASK   0x00000001u
#define HS_LLC_STATUS_DRAIN_SHIFT      1
#define HS_LLC_STATUS_DRAIN_MASK       0x00000002u

#define HS_LLC_EPOCH                   0x018u
#define HS_LLC_EPOCH_RESET             0x00000000u

/* Leader sets and stealing; new counts take effect at the next re-seed */
#define HS_LLC_LEADERS_MIN             0x01Cu
#define HS_LLC_LEADERS_MIN_RESET       8u
#define HS_LLC_LEADERS(p)              (0x020u + 4u * (unsigned)(p))
#define HS_LLC_LEADERS_RESET           32u
#define HS_LLC_STEAL_THRESHOLD         0x038u
#define HS_LLC_STEAL_THRESHOLD_RESET   0x00000000u /* 0: stealing off */

/* Interrupt, one status bit per error kind and one for maintenance */
#define HS_LLC_IRQ_STATUS              0x030u
#define HS_LLC_IRQ_ENABLE              0x034u
#define HS_LLC_IRQ_DATA_CE             0x00000001u
#define HS_LLC_IRQ_DATA_UE             0x00000002u
#define HS_LLC_IRQ_TAG_CE              0x00000004u
#define HS_LLC_IRQ_TAG_UE              0x00000008u
#define HS_LLC_IRQ_FILL                0x00000010u
#define HS_LLC_IRQ_WRITEBACK           0x00000020u
#define HS_LLC_IRQ_STATE               0x00000040u
#define HS_LLC_IRQ_MAINT_DONE          0x00000100u
#define HS_LLC_IRQ_ALL                 0x0000017Fu
#define HS_LLC_IRQ_STATUS_RESET        0x00000000u
#define HS_LLC_IRQ_ENABLE_RESET        0x00000000u

/* Error log */
#define HS_LLC_ERR_COUNT               0x040u
#define HS_LLC_ERR_STATUS              0x044u
#define HS_LLC_ERR_STATUS_VALID        0x00000001u
#define HS_LLC_ERR_STATUS_OVERFLOW     0x00000002u
#define HS_LLC_ERR_INFO                0x048u
#define HS_LLC_ERR_INFO_KIND_SHIFT     0
#define HS_LLC_ERR_INFO_KIND_MASK      0x00000007u
#define HS_LLC_ERR_INFO_SOURCE_SHIFT   4
#define HS_LLC_ERR_INFO_SOURCE_MASK    0x00000030u
#define HS_LLC_ERR_INFO_BEAT_SHIFT     8
#define HS_LLC_ERR_INFO_BEAT_MASK      0x00000100u
#define HS_LLC_ERR_INFO_WAY_SHIFT      12
#define HS_LLC_ERR_INFO_WAY_MASK       0x0000F000u
#define HS_LLC_ERR_INFO_SET_SHIFT      16
#define HS_LLC_ERR_INFO_SET_MASK       0x07FF0000u
#define HS_LLC_ERR_INFO_WORDS_SHIFT    28
#define HS_LLC_ERR_INFO_WORDS_MASK     0xF0000000u
#define HS_LLC_ERR_ADDR_LO             0x04Cu
#define HS_LLC_ERR_ADDR_HI             0x050u
#define HS_LLC_ERR_ADDR_HI_MASK        0x0000FFFFu

/* Error events of each kind k = 1 to 7 (HS_LLC_ERR_KIND_*), saturating */
#define HS_LLC_ERR_KIND_COUNT(k)       (0x0BCu + 4u * (unsigned)(k))

/* Maintenance: clean, invalidate, by address, by set and way, full flush */
#define HS_LLC_MAINT_CTRL              0x058u
#define HS_LLC_MAINT_CTRL_KIND_SHIFT   0
#define HS_LLC_MAINT_CTRL_KIND_MASK    0x00000003u
#define HS_LLC_MAINT_CTRL_MODE_SHIFT   2
#define HS_LLC_MAINT_CTRL_MODE_MASK    0x0000000Cu
#define HS_LLC_MAINT_CTRL_START        0x80000000u
#define HS_LLC_MAINT_KIND_CLEAN        1u
#define HS_LLC_MAINT_KIND_INVAL        2u
#define HS_LLC_MAINT_KIND_CLEAN_INVAL  3u
#define HS_LLC_MAINT_MODE_ADDR         0u
#define HS_LLC_MAINT_MODE_SETWAY       1u
#define HS_LLC_MAINT_MODE_FLUSH        2u
#define HS_LLC_MAINT_ADDR_LO           0x05Cu
#define HS_LLC_MAINT_ADDR_HI           0x060u
#define HS_LLC_MAINT_ADDR_HI_MASK      0x0000FFFFu
#define HS_LLC_MAINT_SETWAY            0x064u
#define HS_LLC_MAINT_SETWAY_SET_SHIFT  0
#define HS_LLC_MAINT_SETWAY_SET_MASK   0x000007FFu
#define HS_LLC_MAINT_SETWAY_WAY_SHIFT  16
#define HS_LLC_MAINT_SETWAY_WAY_MASK   0x000F0000u
#define HS_LLC_MAINT_STATUS            0x068u
#define HS_LLC_MAINT_STATUS_BUSY       0x00000001u
#define HS_LLC_MAINT_STATUS_DONE       0x00000002u
#define HS_LLC_MAINT_STATUS_ERROR      0x00000004u
#define HS_LLC_MAINT_RESET             0x00000000u
#define HS_LLC_MAINT_CTRL_VALUE(kind, mode) \
  ((((kind) << HS_LLC_MAINT_CTRL_KIND_SHIFT) & HS_LLC_MAINT_CTRL_KIND_MASK) | \
   (((mode) << HS_LLC_MAINT_CTRL_MODE_SHIFT) & HS_LLC_MAINT_CTRL_MODE_MASK))
#define HS_LLC_MAINT_SETWAY_VALUE(set, way) \
  ((((set) << HS_LLC_MAINT_SETWAY_SET_SHIFT) & HS_LLC_MAINT_SETWAY_SET_MASK) | \
   (((way) << HS_LLC_MAINT_SETWAY_WAY_SHIFT) & HS_LLC_MAINT_SETWAY_WAY_MASK))

/* Error kinds (ERR_INFO.KIND) and sources (ERR_INFO.SOURCE) */
#define HS_LLC_ERR_KIND_DATA_CE        1u
#define HS_LLC_ERR_KIND_DATA_UE        2u
#define HS_LLC_ERR_KIND_TAG_CE         3u
#define HS_LLC_ERR_KIND_TAG_UE         4u
#define HS_LLC_ERR_KIND_FILL           5u
#define HS_LLC_ERR_KIND_WRITEBACK      6u
#define HS_LLC_ERR_KIND_STATE          7u
#define HS_LLC_ERR_SOURCE_TAG_PIPE     0u
#define HS_LLC_ERR_SOURCE_DATA_ARRAY   1u
#define HS_LLC_ERR_SOURCE_MSHR_FILE    2u
#define HS_LLC_ERR_SOURCE_EVICT        3u

/* Write 1 to clear the event counters, ERR_COUNT and ERR_KIND_COUNT(k) */
#define HS_LLC_CNT_CLEAR               0x03Cu
#define HS_LLC_CNT_CLEAR_ALL           0x00000001u

/* Partition way masks */
#define HS_LLC_PART_MASK(n)            (0x080u + 4u * (unsigned)(n))
#define HS_LLC_PART_COUNT              16u
#define HS_LLC_PART_MASK_RESET         0x0000FFFFu

/* Event counters, 64 bits as LO then HI; reading LO latches HI */
#define HS_LLC_CNT_LO(n)               (0x100u + 8u * (unsigned)(n))
#define HS_LLC_CNT_HI(n)               (0x104u + 8u * (unsigned)(n))
#define HS_LLC_CNT_CYCLES              0u
#define HS_LLC_CNT_PRED_HIT            1u
#define HS_LLC_CNT_PRED_MISS           2u
#define HS_LLC_CNT_PRED_BYPASS         3u
#define HS_LLC_CNT_PRED_NOALLOC        4u
#define HS_LLC_CNT_WRITE_HIT           5u
#define HS_LLC_CNT_WRITE_MISS          6u
#define HS_LLC_CNT_WRITE_AROUND        7u
#define HS_LLC_CNT_DIRTY_VICTIM        8u
#define HS_LLC_CNT_WRITEBACK           9u
#define HS_LLC_CNT_ERROR_RESP          10u
#define HS_LLC_CNT_FILL_INVAL          11u
#define HS_LLC_CNT_COUNT               12u

/* Policy blocks; blocks of unbuilt policies read as zero */
#define HS_LLC_MAX_POLICIES            4u
#define HS_LLC_POLICY_BASE(p)          (0x400u + 0x100u * (unsigned)(p))
#define HS_LLC_POL_FEAT(p, f)          (HS_LLC_POLICY_BASE(p) + 4u * (unsigned)(f))
#define HS_LLC_POL_PC_TABLES(p)        (HS_LLC_POLICY_BASE(p) + 0x28u)
#define HS_LLC_POL_T_BYPASS(p)         (HS_LLC_POLICY_BASE(p) + 0x2Cu)
#define HS_LLC_POL_T_REVIVE(p)         (HS_LLC_POLICY_BASE(p) + 0x30u)
#define HS_LLC_POL_THETA(p)            (HS_LLC_POLICY_BASE(p) + 0x34u)
#define HS_LLC_POL_F_INSERT(p)         (HS_LLC_POLICY_BASE(p) + 0x38u)
#define HS_LLC_POL_PI_HIT(p, i)        (HS_LLC_POLICY_BASE(p) + 0x3Cu + 4u * (unsigned)(i))
#define HS_LLC_POL_TAU_HIT(p)          (HS_LLC_POLICY_BASE(p) + 0x4Cu)
#define HS_LLC_POL_PI_INS(p, i)        (HS_LLC_POLICY_BASE(p) + 0x50u + 4u * (unsigned)(i))
#define HS_LLC_POL_TAU_INS(p)          (HS_LLC_POLICY_BASE(p) + 0x5Cu)
#define HS_LLC_POL_SAMPLE_OFFSET(p)    (HS_LLC_POLICY_BASE(p) + 0x60u)
#define HS_LLC_POL_FEATURES            10u

/* Feature descriptor fields */
#define HS_LLC_FEAT_KIND_SHIFT         0
#define HS_LLC_FEAT_KIND_MASK          0x00000007u
#define HS_LLC_FEAT_ASSOC_SHIFT        8
#define HS_LLC_FEAT_ASSOC_MASK         0x00003F00u
#define HS_LLC_FEAT_SHIFT_SHIFT        16
#define HS_LLC_FEAT_SHIFT_MASK         0x000F0000u
#define HS_LLC_FEAT_HIST_SHIFT         24
#define HS_LLC_FEAT_HIST_MASK          0x0F000000u
#define HS_LLC_FEAT_XOR_SHIFT          31
#define HS_LLC_FEAT_XOR_MASK           0x80000000u

#define HS_LLC_FEAT_PC                 0u
#define HS_LLC_FEAT_TAG                1u
#define HS_LLC_FEAT_INSERT             2u
#define HS_LLC_FEAT_BURST              3u
#define HS_LLC_FEAT_LASTMISS           4u
#define HS_LLC_FEAT_BIAS               5u
#define HS_LLC_FEAT_OFFSET             6u

#define HS_LLC_FEAT(kind, assoc, shift, hist, xor_pc)                    \
  (((unsigned)(kind) << HS_LLC_FEAT_KIND_SHIFT) |                       \
   ((unsigned)(assoc) << HS_LLC_FEAT_ASSOC_SHIFT) |                     \
   ((unsigned)(shift) << HS_LLC_FEAT_SHIFT_SHIFT) |                     \
   ((unsigned)(hist) << HS_LLC_FEAT_HIST_SHIFT) |                       \
   ((unsigned)(xor_pc) << HS_LLC_FEAT_XOR_SHIFT))

/* Signed thresholds are 13 bits and read back sign-extended */
#define HS_LLC_YOUT_MASK               0x00001FFFu
#define HS_LLC_PC_TABLES_EN_MASK       0x00000001u
#define HS_LLC_TAU1_SHIFT              0
#define HS_LLC_TAU2_SHIFT              8
#define HS_LLC_TAU3_SHIFT              16
#define HS_LLC_TAU_MASK                0x1Fu
#define HS_LLC_SAMPLE_OFFSET_MASK      0x000007FFu

/* Policy reset values, the same for every policy except the sample offset */
#define HS_LLC_FEAT0_RESET  HS_LLC_FEAT(HS_LLC_FEAT_PC, 16, 0, 0, 0)
#define HS_LLC_FEAT1_RESET  HS_LLC_FEAT(HS_LLC_FEAT_PC, 8, 2, 1, 1)
#define HS_LLC_FEAT2_RESET  HS_LLC_FEAT(HS_LLC_FEAT_PC, 12, 0, 2, 1)
#define HS_LLC_FEAT3_RESET  HS_LLC_FEAT(HS_LLC_FEAT_PC, 20, 1, 4, 1)
#define HS_LLC_FEAT4_RESET  HS_LLC_FEAT(HS_LLC_FEAT_TAG, 16, 4, 0, 1)
#define HS_LLC_FEAT5_RESET  HS_LLC_FEAT(HS_LLC_FEAT_TAG, 6, 0, 1, 0)
#define HS_LLC_FEAT6_RESET  HS_LLC_FEAT(HS_LLC_FEAT_OFFSET, 16, 0, 0, 1)
#define HS_LLC_FEAT7_RESET  HS_LLC_FEAT(HS_LLC_FEAT_INSERT, 20, 0, 0, 1)
#define HS_LLC_FEAT8_RESET  HS_LLC_FEAT(HS_LLC_FEAT_BIAS, 20, 0, 0, 1)
#define HS_LLC_FEAT9_RESET  HS_LLC_FEAT(HS_LLC_FEAT_LASTMISS, 16, 0, 0, 0)

#define HS_LLC_PC_TABLES_RESET         1u
#define HS_LLC_T_BYPASS_RESET          96
#define HS_LLC_T_REVIVE_RESET          16
#define HS_LLC_THETA_RESET             64
#define HS_LLC_F_INSERT_RESET          (-4096)
#define HS_LLC_PI_HIT0_RESET           96
#define HS_LLC_PI_HIT1_RESET           64
#define HS_LLC_PI_HIT2_RESET           32
#define HS_LLC_PI_HIT3_RESET           16
#define HS_LLC_TAU_HIT_RESET           0x0004080Cu /* tau1 12, tau2 8, tau3 4 */
#define HS_LLC_PI_INS0_RESET           64
#define HS_LLC_PI_INS1_RESET           32
#define HS_LLC_PI_INS2_RESET           8
#define HS_LLC_TAU_INS_RESET           0x00080C0Fu /* tau1 15, tau2 12, tau3 8 */
#define HS_LLC_SAMPLE_OFFSET_RESET(p)  (2u * (unsigned)(p) + 1u)

#endif
