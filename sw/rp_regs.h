// =============================================================================
// rp_regs.h : Redpoll-FHE registers, codes and memory layouts
// =============================================================================

#ifndef RP_REGS_H
#define RP_REGS_H

// -----------------------------------------------------------------------------
// Register offsets (bytes, AXI4-Lite, 32-bit registers)
// -----------------------------------------------------------------------------

#define RP_REG_ID                       0x000u
#define RP_REG_VERSION                  0x004u
#define RP_REG_BUILD                    0x008u
#define RP_REG_GEOMETRY                 0x00Cu
#define RP_REG_CTRL                     0x010u
#define RP_REG_STATUS                   0x014u
#define RP_REG_CMD_BASE_LO              0x018u
#define RP_REG_CMD_BASE_HI              0x01Cu
#define RP_REG_CMD_SIZE                 0x020u
#define RP_REG_CMD_PROD                 0x024u
#define RP_REG_RETIRED                  0x028u
#define RP_REG_FETCH_ERR_INDEX          0x02Cu
#define RP_REG_CPL_BASE_LO              0x030u
#define RP_REG_CPL_BASE_HI              0x034u
#define RP_REG_IRQ_STATUS               0x040u
#define RP_REG_IRQ_ENABLE               0x044u
#define RP_REG_IRQ_THRESH               0x048u
#define RP_REG_ECC_CORR                 0x050u
#define RP_REG_ECC_UNCORR               0x054u
#define RP_REG_ECC_INJECT               0x058u
#define RP_REG_TIME_LO                  0x060u
#define RP_REG_TIME_HI                  0x064u
#define RP_REG_PERF_CTRL                0x068u
#define RP_REG_PERF_CYCLES_LO           0x070u
#define RP_REG_PERF_CYCLES_HI           0x074u
#define RP_REG_PERF_LANE_BUSY_LO        0x078u
#define RP_REG_PERF_LANE_BUSY_HI        0x07Cu
#define RP_REG_PERF_BFLY_LO             0x080u
#define RP_REG_PERF_BFLY_HI             0x084u
#define RP_REG_PERF_NTT_BUSY_LO         0x088u
#define RP_REG_PERF_NTT_BUSY_HI         0x08Cu
#define RP_REG_PERF_EW_BUSY_LO          0x090u
#define RP_REG_PERF_EW_BUSY_HI          0x094u
#define RP_REG_PERF_DMA_CT_BUSY_LO      0x098u
#define RP_REG_PERF_DMA_CT_BUSY_HI      0x09Cu
#define RP_REG_PERF_DMA_KEY_BUSY_LO     0x0A0u
#define RP_REG_PERF_DMA_KEY_BUSY_HI     0x0A4u
#define RP_REG_PERF_BCONV_BUSY_LO       0x0A8u
#define RP_REG_PERF_BCONV_BUSY_HI       0x0ACu
#define RP_REG_PERF_AUTO_BUSY_LO        0x0B0u
#define RP_REG_PERF_AUTO_BUSY_HI        0x0B4u
#define RP_REG_PERF_PRNG_BUSY_LO        0x0B8u
#define RP_REG_PERF_PRNG_BUSY_HI        0x0BCu
#define RP_REG_SET_VALID                0x0C0u
#define RP_REG_SET_INFO_BASE            0x0E0u
#define RP_REG_SET_INFO(set)            (RP_REG_SET_INFO_BASE + 4u * (unsigned)(set))
#define RP_REG_TILE                     0x100u
#define RP_REG_LINK_CTRL                0x104u
#define RP_REG_LINK_STATUS              0x108u
#define RP_REG_SEQ_BASE                 0x10Cu
#define RP_REG_SEQ_NEXT                 0x110u
#define RP_REG_HALT_AT                  0x114u
#define RP_REG_PERF_LINK_BUSY_LO        0x118u
#define RP_REG_PERF_LINK_BUSY_HI        0x11Cu

// A 64-bit counter is read LO first; that read latches the HI half.

// -----------------------------------------------------------------------------
// Register values and fields (masks in place)
// -----------------------------------------------------------------------------

#define RP_ID_VALUE                     0x52504648u
#define RP_VERSION_VALUE                0x00010300u

#define RP_BUILD_WORD_BITS_SHIFT        0u
#define RP_BUILD_WORD_BITS_MASK         0x000000FFu
#define RP_BUILD_LANES_SHIFT            8u
#define RP_BUILD_LANES_MASK             0x0000FF00u
#define RP_BUILD_BANKS_SHIFT            16u
#define RP_BUILD_BANKS_MASK             0x00FF0000u
#define RP_BUILD_LOG_N_MAX_SHIFT        24u
#define RP_BUILD_LOG_N_MAX_MASK         0x1F000000u
#define RP_BUILD_RESCALE_SHIFT          31u
#define RP_BUILD_RESCALE_MASK           0x80000000u

#define RP_GEOMETRY_ROWS_SHIFT          0u
#define RP_GEOMETRY_ROWS_MASK           0x0000FFFFu
#define RP_GEOMETRY_PRIMES_SHIFT        16u
#define RP_GEOMETRY_PRIMES_MASK         0x00FF0000u
#define RP_GEOMETRY_SETS_SHIFT          24u
#define RP_GEOMETRY_SETS_MASK           0x0F000000u

#define RP_CTRL_ENABLE_SHIFT            0u
#define RP_CTRL_ENABLE_MASK             0x00000001u
#define RP_CTRL_HALT_SHIFT              1u
#define RP_CTRL_HALT_MASK               0x00000002u
#define RP_CTRL_RESUME_SHIFT            2u
#define RP_CTRL_RESUME_MASK             0x00000004u
#define RP_CTRL_HALT_AT_SHIFT           3u
#define RP_CTRL_HALT_AT_MASK            0x00000008u

#define RP_STATUS_IDLE_SHIFT            0u
#define RP_STATUS_IDLE_MASK             0x00000001u
#define RP_STATUS_FETCH_ERROR_SHIFT     1u
#define RP_STATUS_FETCH_ERROR_MASK      0x00000002u
#define RP_STATUS_BUSY_SHIFT            2u
#define RP_STATUS_BUSY_MASK             0x00000004u
#define RP_STATUS_DRAINED_SHIFT         3u
#define RP_STATUS_DRAINED_MASK          0x00000008u
#define RP_STATUS_IN_FLIGHT_SHIFT       8u
#define RP_STATUS_IN_FLIGHT_MASK        0x00001F00u

#define RP_CMD_BASE_LO_BASE_SHIFT       6u
#define RP_CMD_BASE_LO_BASE_MASK        0xFFFFFFC0u
#define RP_CMD_BASE_HI_BASE_SHIFT       0u
#define RP_CMD_BASE_HI_BASE_MASK        0xFFFFFFFFu
#define RP_CMD_SIZE_LOG_SIZE_SHIFT      0u
#define RP_CMD_SIZE_LOG_SIZE_MASK       0x0000001Fu
#define RP_CMD_SIZE_LOG_MIN             4u
#define RP_CMD_SIZE_LOG_MAX             16u
#define RP_CPL_BASE_LO_BASE_SHIFT       4u
#define RP_CPL_BASE_LO_BASE_MASK        0xFFFFFFF0u
#define RP_CPL_BASE_HI_BASE_SHIFT       0u
#define RP_CPL_BASE_HI_BASE_MASK        0xFFFFFFFFu

#define RP_IRQ_STATUS_THRESHOLD_SHIFT   0u
#define RP_IRQ_STATUS_THRESHOLD_MASK    0x00000001u
#define RP_IRQ_STATUS_ERROR_SHIFT       1u
#define RP_IRQ_STATUS_ERROR_MASK        0x00000002u
#define RP_IRQ_STATUS_DRAINED_SHIFT     2u
#define RP_IRQ_STATUS_DRAINED_MASK      0x00000004u
#define RP_IRQ_STATUS_LINK_SHIFT        3u
#define RP_IRQ_STATUS_LINK_MASK         0x00000008u
#define RP_IRQ_ENABLE_SOURCES_SHIFT     0u
#define RP_IRQ_ENABLE_SOURCES_MASK      0x0000000Fu
#define RP_IRQ_THRESH_COUNT_SHIFT       0u
#define RP_IRQ_THRESH_COUNT_MASK        0x0000FFFFu

#define RP_ECC_INJECT_ARM_SINGLE_SHIFT  0u
#define RP_ECC_INJECT_ARM_SINGLE_MASK   0x00000001u
#define RP_ECC_INJECT_ARM_DOUBLE_SHIFT  1u
#define RP_ECC_INJECT_ARM_DOUBLE_MASK   0x00000002u
#define RP_ECC_INJECT_BANK_SHIFT        8u
#define RP_ECC_INJECT_BANK_MASK         0x00003F00u

#define RP_PERF_CTRL_CLEAR_SHIFT        0u
#define RP_PERF_CTRL_CLEAR_MASK         0x00000001u

#define RP_SET_VALID_SETS_SHIFT         0u
#define RP_SET_VALID_SETS_MASK          0x000000FFu

#define RP_SET_INFO_LOG_N_SHIFT         0u
#define RP_SET_INFO_LOG_N_MASK          0x0000001Fu
#define RP_SET_INFO_Q_COUNT_SHIFT       8u
#define RP_SET_INFO_Q_COUNT_MASK        0x0000FF00u
#define RP_SET_INFO_P_COUNT_SHIFT       16u
#define RP_SET_INFO_P_COUNT_MASK        0x00FF0000u
#define RP_SET_INFO_A_COUNT_SHIFT       24u
#define RP_SET_INFO_A_COUNT_MASK        0xFF000000u

#define RP_TILE_INDEX_SHIFT             0u
#define RP_TILE_INDEX_MASK              0x0000003Fu
#define RP_TILE_COUNT_SHIFT             8u
#define RP_TILE_COUNT_MASK              0x00007F00u

#define RP_LINK_CTRL_ENABLE_SHIFT       0u
#define RP_LINK_CTRL_ENABLE_MASK        0x00000001u

#define RP_LINK_STATUS_UP_SHIFT         0u
#define RP_LINK_STATUS_UP_MASK          0x00000001u
#define RP_LINK_STATUS_DOWN_SHIFT       1u
#define RP_LINK_STATUS_DOWN_MASK        0x00000002u
#define RP_LINK_STATUS_PROTOCOL_SHIFT   2u
#define RP_LINK_STATUS_PROTOCOL_MASK    0x00000004u

#define RP_SEQ_BASE_SEQ_SHIFT           0u
#define RP_SEQ_BASE_SEQ_MASK            0x0000FFFFu
#define RP_SEQ_NEXT_SEQ_SHIFT           0u
#define RP_SEQ_NEXT_SEQ_MASK            0x0000FFFFu

#define RP_FIELD_GET(value,             field)   (((value) & field##_MASK) >> field##_SHIFT)
#define RP_FIELD_SET(field,             value)   (((unsigned)(value) << field##_SHIFT) & field##_MASK)

// -----------------------------------------------------------------------------
// Opcodes
// -----------------------------------------------------------------------------

#define RP_OP_BASIS                     0x01u
#define RP_OP_LOAD                      0x02u
#define RP_OP_STORE                     0x03u
#define RP_OP_NTT                       0x04u
#define RP_OP_INTT                      0x05u
#define RP_OP_ADD                       0x06u
#define RP_OP_SUB                       0x07u
#define RP_OP_MUL                       0x08u
#define RP_OP_MAC                       0x09u
#define RP_OP_KSW                       0x0Au
#define RP_OP_AUTO                      0x0Bu
#define RP_OP_RESCALE                   0x0Cu
#define RP_OP_TQSCALE                   0x0Du
#define RP_OP_MODUP                     0x0Eu
#define RP_OP_MODDOWN                   0x0Fu
#define RP_OP_FENCE                     0x10u
#define RP_OP_HOIST                     0x12u
#define RP_OP_HROT                      0x13u

// -----------------------------------------------------------------------------
// Completion status and invalid reasons
// -----------------------------------------------------------------------------

#define RP_ST_OK                        0x00u
#define RP_ST_INVALID                   0x01u
#define RP_ST_MEM_ERROR                 0x02u
#define RP_ST_ECC_ERROR                 0x03u
#define RP_ST_POISONED                  0x04u
#define RP_ST_UNSUPPORTED               0x05u
#define RP_ST_LINK_ERROR                0x06u

#define RP_INV_OPCODE                   0x01u
#define RP_INV_HANDLE                   0x02u
#define RP_INV_SET                      0x03u
#define RP_INV_LEVEL                    0x04u
#define RP_INV_REGION                   0x05u
#define RP_INV_DOMAIN                   0x06u
#define RP_INV_SHAPE                    0x07u
#define RP_INV_DNUM                     0x08u
#define RP_INV_T                        0x09u
#define RP_INV_BUILD                    0x0Au
#define RP_INV_ALIGN                    0x0Bu
#define RP_INV_WINDOW                   0x0Cu
#define RP_INV_AUTO_K                   0x0Du
#define RP_INV_OVERLAP                  0x0Eu
#define RP_INV_EXP                      0x0Fu

// -----------------------------------------------------------------------------
// Descriptor (64 bytes, eight little-endian 64-bit words)
// -----------------------------------------------------------------------------
// Each field is given by its word, its bit offset in that word and its mask
// in place.

#define RP_DESC_BYTES                   64u
#define RP_DESC_WORDS                   8u

#define RP_DESC_OPCODE_WORD             0u
#define RP_DESC_OPCODE_SHIFT            0u
#define RP_DESC_OPCODE_MASK             0x00000000000000FFull
#define RP_DESC_DST_WORD                0u
#define RP_DESC_DST_SHIFT               8u
#define RP_DESC_DST_MASK                0x000000000000FF00ull
#define RP_DESC_SRC_A_WORD              0u
#define RP_DESC_SRC_A_SHIFT             16u
#define RP_DESC_SRC_A_MASK              0x0000000000FF0000ull
#define RP_DESC_SRC_B_WORD              0u
#define RP_DESC_SRC_B_SHIFT             24u
#define RP_DESC_SRC_B_MASK              0x00000000FF000000ull
#define RP_DESC_SCRATCH_WORD            0u
#define RP_DESC_SCRATCH_SHIFT           32u
#define RP_DESC_SCRATCH_MASK            0x000000FF00000000ull
#define RP_DESC_SET_WORD                0u
#define RP_DESC_SET_SHIFT               40u
#define RP_DESC_SET_MASK                0x0000070000000000ull
#define RP_DESC_LEVEL_WORD              0u
#define RP_DESC_LEVEL_SHIFT             48u
#define RP_DESC_LEVEL_MASK              0x00FF000000000000ull
#define RP_DESC_EVAL_WORD               0u
#define RP_DESC_EVAL_SHIFT              56u
#define RP_DESC_EVAL_MASK               0x0100000000000000ull
#define RP_DESC_EXT0_WORD               0u
#define RP_DESC_EXT0_SHIFT              57u
#define RP_DESC_EXT0_MASK               0x0200000000000000ull
#define RP_DESC_POLYS_WORD              0u
#define RP_DESC_POLYS_SHIFT             58u
#define RP_DESC_POLYS_MASK              0x0C00000000000000ull
#define RP_DESC_CREATE_WORD             0u
#define RP_DESC_CREATE_SHIFT            60u
#define RP_DESC_CREATE_MASK             0x1000000000000000ull
#define RP_DESC_EXT1_WORD               0u
#define RP_DESC_EXT1_SHIFT              61u
#define RP_DESC_EXT1_MASK               0x2000000000000000ull
#define RP_DESC_INT_WORD                0u
#define RP_DESC_INT_SHIFT               62u
#define RP_DESC_INT_MASK                0x4000000000000000ull
#define RP_DESC_DST_ROW_WORD            1u
#define RP_DESC_DST_ROW_SHIFT           0u
#define RP_DESC_DST_ROW_MASK            0x000000000000FFFFull
#define RP_DESC_SCRATCH_ROW_WORD        1u
#define RP_DESC_SCRATCH_ROW_SHIFT       16u
#define RP_DESC_SCRATCH_ROW_MASK        0x00000000FFFF0000ull
#define RP_DESC_SEL_D_WORD              1u
#define RP_DESC_SEL_D_SHIFT             32u
#define RP_DESC_SEL_D_MASK              0x0000000300000000ull
#define RP_DESC_SEL_A_WORD              1u
#define RP_DESC_SEL_A_SHIFT             34u
#define RP_DESC_SEL_A_MASK              0x0000000C00000000ull
#define RP_DESC_SEL_B_WORD              1u
#define RP_DESC_SEL_B_SHIFT             36u
#define RP_DESC_SEL_B_MASK              0x0000003000000000ull
#define RP_DESC_DNUM_WORD               1u
#define RP_DESC_DNUM_SHIFT              48u
#define RP_DESC_DNUM_MASK               0x00FF000000000000ull
#define RP_DESC_ADDR_WORD               2u
#define RP_DESC_ADDR_SHIFT              0u
#define RP_DESC_ADDR_MASK               0xFFFFFFFFFFFFFFFFull
#define RP_DESC_GROUP_WORD              3u
#define RP_DESC_GROUP_SHIFT             0u
#define RP_DESC_GROUP_MASK              0x00000000000000FFull
#define RP_DESC_WINDOW_WORD             3u
#define RP_DESC_WINDOW_SHIFT            8u
#define RP_DESC_WINDOW_MASK             0x000000000000FF00ull
#define RP_DESC_E_WORD                  3u
#define RP_DESC_E_SHIFT                 16u
#define RP_DESC_E_MASK                  0x0000000000FF0000ull
#define RP_DESC_DROP_WORD               3u
#define RP_DESC_DROP_SHIFT              24u
#define RP_DESC_DROP_MASK               0x00000000FF000000ull
#define RP_DESC_TPRIMES_WORD            3u
#define RP_DESC_TPRIMES_SHIFT           24u
#define RP_DESC_TPRIMES_MASK            0x00000000FF000000ull
#define RP_DESC_K_WORD                  3u
#define RP_DESC_K_SHIFT                 32u
#define RP_DESC_K_MASK                  0xFFFFFFFF00000000ull
#define RP_DESC_T_WORD                  4u
#define RP_DESC_T_SHIFT                 0u
#define RP_DESC_T_MASK                  0xFFFFFFFFFFFFFFFFull

// handle and destination fields use bits [5:0]
#define RP_HANDLE_MASK                  0x3Fu

// -----------------------------------------------------------------------------
// Key record of ksw, auto, hoist and hrot (64 bytes, eight little-endian words)
// -----------------------------------------------------------------------------
// The addresses ignore bits [5:0]. A hybrid key has beta and tprimes 0 and
// uses the seed; a decomposed key has both at 1 or more and uses the group
// table in place of the seed.

#define RP_KEY_RECORD_BYTES             64u

#define RP_KEY_IMAGE_WORD               0u
#define RP_KEY_IMAGE_SHIFT              0u
#define RP_KEY_IMAGE_MASK               0xFFFFFFFFFFFFFFFFull
#define RP_KEY_SEED_WORD                1u
#define RP_KEY_SEED_WORDS               4u
#define RP_KEY_DNUM_WORD                5u
#define RP_KEY_DNUM_SHIFT               0u
#define RP_KEY_DNUM_MASK                0x00000000000000FFull
#define RP_KEY_ALPHA_WORD               5u
#define RP_KEY_ALPHA_SHIFT              8u
#define RP_KEY_ALPHA_MASK               0x000000000000FF00ull
#define RP_KEY_LEVEL_WORD               5u
#define RP_KEY_LEVEL_SHIFT              16u
#define RP_KEY_LEVEL_MASK               0x0000000000FF0000ull
#define RP_KEY_BETA_WORD                5u
#define RP_KEY_BETA_SHIFT               24u
#define RP_KEY_BETA_MASK                0x00000000FF000000ull
#define RP_KEY_TPRIMES_WORD             5u
#define RP_KEY_TPRIMES_SHIFT            32u
#define RP_KEY_TPRIMES_MASK             0x000000FF00000000ull
#define RP_KEY_DIGIT_TABLE_WORD         6u
#define RP_KEY_DIGIT_TABLE_SHIFT        0u
#define RP_KEY_DIGIT_TABLE_MASK         0xFFFFFFFFFFFFFFFFull
#define RP_KEY_GROUP_TABLE_WORD         7u
#define RP_KEY_GROUP_TABLE_SHIFT        0u
#define RP_KEY_GROUP_TABLE_MASK         0xFFFFFFFFFFFFFFFFull

// Digit- and group-constant tables: one entry per level l at (l - 1) x 65,536
// bytes. A decomposed key has at most 127 key positions per digit and half.
#define RP_KEY_LEVEL_BYTES              65536u
#define RP_KEY_POSITIONS_MAX            127u

// -----------------------------------------------------------------------------
// Completion record (16 bytes, two little-endian 64-bit words)
// -----------------------------------------------------------------------------

#define RP_CPL_BYTES                    16u

#define RP_CPL_SEQ_WORD                 0u
#define RP_CPL_SEQ_SHIFT                0u
#define RP_CPL_SEQ_MASK                 0x00000000FFFFFFFFull
#define RP_CPL_OPCODE_WORD              0u
#define RP_CPL_OPCODE_SHIFT             32u
#define RP_CPL_OPCODE_MASK              0x000000FF00000000ull
#define RP_CPL_STATUS_WORD              0u
#define RP_CPL_STATUS_SHIFT             40u
#define RP_CPL_STATUS_MASK              0x0000FF0000000000ull
#define RP_CPL_DETAIL_WORD              0u
#define RP_CPL_DETAIL_SHIFT             48u
#define RP_CPL_DETAIL_MASK              0x00FF000000000000ull
#define RP_CPL_DST_WORD                 0u
#define RP_CPL_DST_SHIFT                56u
#define RP_CPL_DST_MASK                 0xFF00000000000000ull
#define RP_CPL_START_CYCLE_WORD         1u
#define RP_CPL_START_CYCLE_SHIFT        0u
#define RP_CPL_START_CYCLE_MASK         0x00000000FFFFFFFFull
#define RP_CPL_RETIRE_CYCLE_WORD        1u
#define RP_CPL_RETIRE_CYCLE_SHIFT       32u
#define RP_CPL_RETIRE_CYCLE_MASK        0xFFFFFFFF00000000ull

#define RP_LAYOUT_GET(words, field) \
  (((words)[field##_WORD] & field##_MASK) >> field##_SHIFT)

// -----------------------------------------------------------------------------
// Parameter-set table (64-bit word offsets)
// -----------------------------------------------------------------------------

#define RP_TBL_WORDS                    8192u
#define RP_TBL_HEADER                   0u
#define RP_TBL_T                        1u
#define RP_TBL_PRIME                    64u
#define RP_TBL_QINV                     128u
#define RP_TBL_R2                       192u
#define RP_TBL_HALF                     256u
#define RP_TBL_SEED                     512u
#define RP_TBL_SEED_STRIDE              32u
#define RP_TBL_SEED_INV                 16u
#define RP_TBL_CONV                     2560u
#define RP_TBL_RECIP                    2560u
#define RP_TBL_MD_YINV                  2688u
#define RP_TBL_MD_CORR                  2752u
#define RP_TBL_MD_PINV                  2816u
#define RP_TBL_TQ_LAMBDA                2880u
#define RP_TBL_TQ_THETA                 2944u
#define RP_TBL_MD_MAC                   3072u
#define RP_TBL_TQ_OMEGA                 4096u
#define RP_TBL_RS_QINV                  5120u

#define RP_TBL_HEADER_LOG_N_SHIFT       0u
#define RP_TBL_HEADER_LOG_N_MASK        0x000000000000001Full
#define RP_TBL_HEADER_Q_COUNT_SHIFT     8u
#define RP_TBL_HEADER_Q_COUNT_MASK      0x000000000000FF00ull
#define RP_TBL_HEADER_P_COUNT_SHIFT     16u
#define RP_TBL_HEADER_P_COUNT_MASK      0x0000000000FF0000ull
#define RP_TBL_HEADER_A_COUNT_SHIFT     24u
#define RP_TBL_HEADER_A_COUNT_MASK      0x00000000FF000000ull

// Partitioned sets: word 2, and byte t of the 64 bytes from word 8 (Q) and
// word 16 (P) gives the first prime of tile t
#define RP_TBL_PART                     2u
#define RP_TBL_Q_SHARE                  8u
#define RP_TBL_P_SHARE                  16u
#define RP_TBL_PART_TILES_SHIFT         0u
#define RP_TBL_PART_TILES_MASK          0x000000000000007Full
#define RP_TBL_PART_Q_SHARE_MAX_SHIFT   8u
#define RP_TBL_PART_Q_SHARE_MAX_MASK    0x000000000000FF00ull
#define RP_TBL_PART_P_SHARE_MAX_SHIFT   16u
#define RP_TBL_PART_P_SHARE_MAX_MASK    0x0000000000FF0000ull

// -----------------------------------------------------------------------------
// Conversion table of modup (64-bit word offsets)
// -----------------------------------------------------------------------------

#define RP_CONV_YINV                    64u
#define RP_CONV_CORR                    128u
#define RP_CONV_MAC                     256u

// Integer-only tables of modup int and tqscale int. Target b has its
// constants at RP_CONV_CORR + b and RP_CONV_AUX + b; the Shenoy-Kumaresan
// part of a tqscale int table starts RP_CONV_SK_WORD words after its base.
#define RP_CONV_AUX                     192u
#define RP_CONV_SK_WORD                 2048u

// Extension of a handle (load descriptor bits 61 and 57)
#define RP_EXT_NONE                     0u
#define RP_EXT_P                        1u
#define RP_EXT_A                        2u

// Exponent range of the input-side modulus of modup int
#define RP_LIFT_E_MIN                   16u
#define RP_LIFT_E_MAX                   32u

#endif  // RP_REGS_H
