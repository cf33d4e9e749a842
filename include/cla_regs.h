/* Coloane-ACL registers, descriptors, completions and error log */
#ifndef CLA_REGS_H
#define CLA_REGS_H

#include <stdint.h>

/* Register offsets */
#define CLA_ID               0x000u
#define CLA_BUILD0           0x004u
#define CLA_BUILD1           0x008u
#define CLA_BUILD2           0x00Cu
#define CLA_CTRL             0x010u
#define CLA_STATUS           0x014u
#define CLA_INT_STATUS       0x018u
#define CLA_INT_ENABLE       0x01Cu
#define CLA_CMD_BASE_LO      0x020u
#define CLA_CMD_BASE_HI      0x024u
#define CLA_CMD_SIZE         0x028u
#define CLA_CMD_PROD         0x02Cu
#define CLA_CMD_CONS         0x030u
#define CLA_CPL_BASE_LO      0x034u
#define CLA_CPL_BASE_HI      0x038u
#define CLA_CPL_SIZE         0x03Cu
#define CLA_CPL_PROD         0x040u
#define CLA_CPL_CONS         0x044u
#define CLA_UPD_SHARE        0x048u
#define CLA_DEFAULT_ACTION   0x04Cu
#define CLA_FAIL_ACTION_LO   0x050u
#define CLA_FAIL_ACTION_HI   0x054u
#define CLA_FAIL_COUNTER     0x058u
#define CLA_ECC_INJECT       0x05Cu
#define CLA_GEN              0x060u
#define CLA_LIVE0            0x064u
#define CLA_LIVE1            0x068u
#define CLA_ERR_LOG_STATUS   0x06Cu
#define CLA_ERR_LOG_LO       0x070u
#define CLA_ERR_LOG_HI       0x074u
#define CLA_ECC_CORR_CNT     0x078u
#define CLA_ECC_UNCORR_CNT   0x07Cu
#define CLA_LOOKUP_CNT_LO    0x080u
#define CLA_LOOKUP_CNT_HI    0x084u
#define CLA_HIT_CNT_LO       0x088u
#define CLA_HIT_CNT_HI       0x08Cu
#define CLA_MISS_CNT_LO      0x090u
#define CLA_MISS_CNT_HI      0x094u
#define CLA_SAVED_CPL(i)     (0x0A0u + 4u * (uint32_t)(i))
#define CLA_SCRUB_CTRL       0x0B0u
#define CLA_SCRUB_PASS       0x0B4u
#define CLA_SCRUB_POS        0x0B8u
#define CLA_ECC_CORR_T(k)    (0x100u + 8u * (uint32_t)(k))
#define CLA_ECC_UNCORR_T(k)  (0x104u + 8u * (uint32_t)(k))
#define CLA_PROFILE(p, f)    (0x400u + 0x20u * (uint32_t)(p) + 4u * (uint32_t)(f))

#define CLA_ID_VALUE         0x434C4131u
#define CLA_UPD_SHARE_RESET  32u
#define CLA_NUM_PROFILES     8u
#define CLA_PROFILE_FIELDS   8u

/* Register fields as shift and mask of the shifted-down value */
#define CLA_FIELD_GET(reg, name) (((reg) >> name##_SHIFT) & name##_MASK)
#define CLA_FIELD_PUT(name, val) (((uint32_t)(val) & name##_MASK) << name##_SHIFT)

#define CLA_BUILD0_NUM_TREES_SHIFT      0
#define CLA_BUILD0_NUM_TREES_MASK       0xFu
#define CLA_BUILD0_NODE_STAGES_SHIFT    8
#define CLA_BUILD0_NODE_STAGES_MASK     0x1Fu
#define CLA_BUILD0_BUCKET_STAGES_SHIFT  16
#define CLA_BUILD0_BUCKET_STAGES_MASK   0x1Fu
#define CLA_BUILD0_PROFILE_SHIFT        24
#define CLA_BUILD0_PROFILE_MASK         0x3u
#define CLA_BUILD1_OVF_ENTRIES_SHIFT    0
#define CLA_BUILD1_OVF_ENTRIES_MASK     0x3FFu
#define CLA_BUILD1_LATENCY_SHIFT        16
#define CLA_BUILD1_LATENCY_MASK         0xFFu
#define CLA_BUILD2_BUCKETS_SHIFT        0
#define CLA_BUILD2_BUCKETS_MASK         0xFFFFu
#define CLA_BUILD2_FIFO_DEPTH_SHIFT     16
#define CLA_BUILD2_FIFO_DEPTH_MASK      0xFFFFu

#define CLA_PROFILE_MIN   0u
#define CLA_PROFILE_IPV4  1u
#define CLA_PROFILE_IPV6  2u

#define CLA_CTRL_RING_EN  (1u << 0)
#define CLA_CTRL_RESUME   (1u << 1)

#define CLA_STATUS_CLEAR_DONE       (1u << 0)
#define CLA_STATUS_HALTED           (1u << 1)
#define CLA_STATUS_BUSY             (1u << 2)
#define CLA_STATUS_HALT_CODE_SHIFT  8
#define CLA_STATUS_HALT_CODE_MASK   0xFFu

#define CLA_INT_HALT        (1u << 0)
#define CLA_INT_CPL         (1u << 1)
#define CLA_INT_ECC_CORR    (1u << 2)
#define CLA_INT_ECC_UNCORR  (1u << 3)
#define CLA_INT_LOG_OVF     (1u << 4)
#define CLA_INT_CLEAR_DONE  (1u << 5)
#define CLA_INT_LOG         (1u << 6)
#define CLA_INT_ALL         0x7Fu

#define CLA_CMD_BASE_LO_MASK  0xFFFFFF80u
#define CLA_CPL_BASE_LO_MASK  0xFFFFFFF0u
#define CLA_INDEX_MASK        0xFFFFu
#define CLA_ACTION_IDX_MASK   0x1FFFu

#define CLA_ECC_INJECT_NONE    0u
#define CLA_ECC_INJECT_SINGLE  1u
#define CLA_ECC_INJECT_DOUBLE  2u

#define CLA_ERR_LOG_COUNT_SHIFT     0
#define CLA_ERR_LOG_COUNT_MASK      0x1Fu
#define CLA_ERR_LOG_OVERFLOW        (1u << 31)
#define CLA_ERR_LOG_DEPTH           16u
/* Corrected entries enter only while the log holds fewer than this */
#define CLA_ERR_LOG_CORR_LIMIT      8u

#define CLA_SCRUB_CTRL_ENABLE          (1u << 0)
#define CLA_SCRUB_CTRL_INTERVAL_SHIFT  16
#define CLA_SCRUB_CTRL_INTERVAL_MASK   0xFFFFu

#define CLA_SCRUB_POS_INDEX_SHIFT   0
#define CLA_SCRUB_POS_INDEX_MASK    0xFFFFu
#define CLA_SCRUB_POS_STAGE_SHIFT   16
#define CLA_SCRUB_POS_STAGE_MASK    0x1Fu
#define CLA_SCRUB_POS_GEN_SHIFT     21
#define CLA_SCRUB_POS_GEN_MASK      0x1u
#define CLA_SCRUB_POS_TREE_SHIFT    24
#define CLA_SCRUB_POS_TREE_MASK     0xFu
#define CLA_SCRUB_POS_TABLE_SHIFT   28
#define CLA_SCRUB_POS_TABLE_MASK    0xFu

#define CLA_PROFILE_OFFSET_SHIFT    0
#define CLA_PROFILE_OFFSET_MASK     0x1FFu
#define CLA_PROFILE_WIDTH_SHIFT     16
#define CLA_PROFILE_WIDTH_MASK      0xFFu

/* Fixed sizes */
#define CLA_NODES_PER_TREE   4096u
#define CLA_LEAVES_PER_TREE  8192u
#define CLA_RULE_SLOTS       49152u
#define CLA_ACTIONS          8192u
#define CLA_DESC_BYTES       128u
#define CLA_CPL_BYTES        16u
#define CLA_RDBK_BYTES       64u

/* Opcodes */
#define CLA_OP_NOP      0x00u
#define CLA_OP_NODE_WR  0x01u
#define CLA_OP_LEAF_WR  0x02u
#define CLA_OP_RULE_WR  0x03u
#define CLA_OP_ROOT_WR  0x04u
#define CLA_OP_OVF_WR   0x05u
#define CLA_OP_ACT_WR   0x06u
#define CLA_OP_COMMIT   0x07u
#define CLA_OP_CTR_RD   0x08u
#define CLA_OP_TBL_RD   0x09u

/* Table codes of TBL_RD */
#define CLA_TBL_NODE     0u
#define CLA_TBL_BASE     1u
#define CLA_TBL_LEAF     2u
#define CLA_TBL_ROOT     3u
#define CLA_TBL_SLOT     4u
#define CLA_TBL_VIS      5u
#define CLA_TBL_ACTION   6u
#define CLA_TBL_OVF      7u
#define CLA_TBL_COUNTER  8u
#define CLA_NUM_TABLES   9u

/* Counter copies, the stage of a counter TBL_RD */
#define CLA_CTR_COPY_A  0u
#define CLA_CTR_COPY_B  1u

/* Completion status */
#define CLA_ST_OK         0x00u
#define CLA_ST_OPCODE     0x01u
#define CLA_ST_RANGE      0x02u
#define CLA_ST_LIVE_GEN   0x03u
#define CLA_ST_NOT_BUILT  0x04u

/* Error log codes, also STATUS.HALT_CODE */
#define CLA_LOG_DESC_OPCODE    0x01u
#define CLA_LOG_DESC_RANGE     0x02u
#define CLA_LOG_DESC_LIVE_GEN  0x03u
#define CLA_LOG_FETCH_AXI      0x06u
#define CLA_LOG_CPL_AXI        0x07u
#define CLA_LOG_RDBK_AXI       0x08u
#define CLA_LOG_LOOKUP_ECC     0x10u
#define CLA_LOG_LOOKUP_BAD     0x11u
#define CLA_LOG_ACTION_ECC     0x12u
#define CLA_LOG_LOOKUP_CORR    0x13u
#define CLA_LOG_COUNTER_ECC    0x14u
#define CLA_LOG_READ_ECC       0x20u
#define CLA_LOG_READ_CORR      0x21u
#define CLA_LOG_SCRUB_CORR     0x30u
#define CLA_LOG_SCRUB_ECC      0x31u

/* Descriptor header, first 64-bit word (bits [63:0]) */
#define CLA_DESC_OPCODE_SHIFT   0
#define CLA_DESC_OPCODE_MASK    0xFFull
#define CLA_DESC_TREE_SHIFT     8
#define CLA_DESC_TREE_MASK      0x7ull
#define CLA_DESC_GEN_SHIFT      11
#define CLA_DESC_GEN_MASK       0x1ull
#define CLA_DESC_WRITE_A_SHIFT  12
#define CLA_DESC_WRITE_A_MASK   0x1ull
#define CLA_DESC_WRITE_B_SHIFT  13
#define CLA_DESC_WRITE_B_MASK   0x1ull
#define CLA_DESC_CLEAR_SHIFT    14
#define CLA_DESC_CLEAR_MASK     0x1ull
#define CLA_DESC_TABLE_SHIFT    16
#define CLA_DESC_TABLE_MASK     0xFull
#define CLA_DESC_STAGE_SHIFT    20
#define CLA_DESC_STAGE_MASK     0x1Full
#define CLA_DESC_INDEX_SHIFT    32
#define CLA_DESC_INDEX_MASK     0xFFFFull

/* Byte offsets inside a descriptor */
#define CLA_DESC_HDR_OFF        0u
#define CLA_DESC_RDBK_ADDR_OFF  8u
#define CLA_DESC_DATA_A_OFF     16u
#define CLA_DESC_DATA_A_BYTES   64u
#define CLA_DESC_DATA_B_OFF     80u
#define CLA_DESC_DATA_B_BYTES   8u

/* Completion, first 64-bit word (bits [63:0]) */
#define CLA_CPL_DESC_INDEX_SHIFT   0
#define CLA_CPL_DESC_INDEX_MASK    0xFFFFull
#define CLA_CPL_OPCODE_SHIFT       16
#define CLA_CPL_OPCODE_MASK        0xFFull
#define CLA_CPL_STATUS_SHIFT       24
#define CLA_CPL_STATUS_MASK        0xFFull
#define CLA_CPL_ECC_CORR_SHIFT     32
#define CLA_CPL_ECC_CORR_MASK      0x1ull
#define CLA_CPL_ECC_UNCORR_SHIFT   33
#define CLA_CPL_ECC_UNCORR_MASK    0x1ull
/* Counter sums: packets at completion bits [79:40], bytes at [127:80] */
#define CLA_CPL_PACKETS_LSB        40
#define CLA_CPL_PACKETS_BITS       40
#define CLA_CPL_BYTES_LSB          80
#define CLA_CPL_BYTES_BITS         48

/* Error log entry (ERR_LOG_HI:ERR_LOG_LO) */
#define CLA_LOG_CODE_SHIFT        0
#define CLA_LOG_CODE_MASK         0xFFull
#define CLA_LOG_TREE_SHIFT        8
#define CLA_LOG_TREE_MASK         0xFull
#define CLA_LOG_TABLE_SHIFT       12
#define CLA_LOG_TABLE_MASK        0xFull
#define CLA_LOG_STAGE_SHIFT       16
#define CLA_LOG_STAGE_MASK        0x1Full
#define CLA_LOG_GEN_SHIFT         21
#define CLA_LOG_GEN_MASK          0x1ull
#define CLA_LOG_INDEX_SHIFT       24
#define CLA_LOG_INDEX_MASK        0xFFFFull
#define CLA_LOG_DESC_INDEX_SHIFT  40
#define CLA_LOG_DESC_INDEX_MASK   0xFFFFull
#define CLA_LOG_SYNDROME_SHIFT    56
#define CLA_LOG_SYNDROME_MASK     0xFFull

#define CLA_GET64(word, name) (((uint64_t)(word) >> name##_SHIFT) & name##_MASK)
#define CLA_PUT64(name, val)  (((uint64_t)(val) & name##_MASK) << name##_SHIFT)

/* First header word of a descriptor */
static inline uint64_t cla_desc_header(uint32_t opcode, uint32_t tree, uint32_t gen,
                                       int write_a, int write_b, uint32_t table,
                                       uint32_t stage, uint32_t index)
{
    return CLA_PUT64(CLA_DESC_OPCODE, opcode) | CLA_PUT64(CLA_DESC_TREE, tree) |
           CLA_PUT64(CLA_DESC_GEN, gen) | CLA_PUT64(CLA_DESC_WRITE_A, write_a != 0) |
           CLA_PUT64(CLA_DESC_WRITE_B, write_b != 0) | CLA_PUT64(CLA_DESC_TABLE, table) |
           CLA_PUT64(CLA_DESC_STAGE, stage) | CLA_PUT64(CLA_DESC_INDEX, index);
}

static inline uint32_t cla_profile_reg(uint32_t offset, uint32_t width)
{
    return CLA_FIELD_PUT(CLA_PROFILE_OFFSET, offset) | CLA_FIELD_PUT(CLA_PROFILE_WIDTH, width);
}

/* Ring index after i in a ring of size entries */
static inline uint32_t cla_ring_next(uint32_t i, uint32_t size)
{
    return i + 1u == size ? 0u : i + 1u;
}

#endif
