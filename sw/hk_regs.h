/* ============================================================================
 * hk_regs.h  Hokitika-HN maintenance register map
 * ============================================================================ */

#ifndef HK_REGS_H
#define HK_REGS_H

#include <stdint.h>

/* ---- Bus timing --------------------------------------------------------- */
/* Every APB access takes exactly one wait state, reads and writes alike. A
 * write takes effect as its access completes, so the next access sees it, and
 * a write answered with PSLVERR changes nothing. */
#define HK_APB_WAIT_STATES       1u

/* ---- Register offsets --------------------------------------------------- */
#define HK_ID                    0x000u
#define HK_CONFIG                0x004u
#define HK_SCRUB_CTRL            0x010u
#define HK_SCRUB_INTERVAL        0x014u
#define HK_SCRUB_STATUS          0x018u
#define HK_WALK_START_LO         0x020u
#define HK_WALK_START_HI         0x024u
#define HK_WALK_END_LO           0x028u
#define HK_WALK_END_HI           0x02Cu
#define HK_WALK_CMD              0x030u
#define HK_WALK_STATUS           0x034u
#define HK_WALK_PROGRESS         0x038u
#define HK_WALK_RECALLS          0x03Cu
#define HK_FENCE_SEQ             0x040u
#define HK_FLUSH_DONE            0x044u
#define HK_STASH_CTRL            0x050u
#define HK_STASH_ACCEPTED        0x054u
#define HK_STASH_DECLINED        0x058u
#define HK_STASH_DROPPED         0x05Cu
#define HK_ERR_STATUS            0x080u
#define HK_ERR_ENABLE            0x084u
#define HK_ERR_QUEUE             0x088u
#define HK_ERR_POP               0x08Cu
#define HK_ERR_CLEAR             0x090u
#define HK_ERR_HEAD_INFO         0x0A0u
#define HK_ERR_HEAD_ADDR_LO      0x0A4u
#define HK_ERR_HEAD_ADDR_HI      0x0A8u
#define HK_ERR_HEAD_CODE         0x0ACu
#define HK_ERR_COUNT(c)          (0x0C0u + 4u * (uint32_t)(c))
#define HK_QOS_MAP               0x100u
#define HK_QOS_PART(c)           (0x110u + 4u * (uint32_t)(c))
#define HK_QOS_HELD              0x120u
#define HK_QOS_CTRL              0x124u
#define HK_QOS_RETRY(c)          (0x130u + 4u * (uint32_t)(c))

/* ---- Field access ------------------------------------------------------- */
#define HK_FIELD_GET(reg, name)  (((reg) & name##_MASK) >> name##_SHIFT)
#define HK_FIELD_SET(name, val)  (((uint32_t)(val) << name##_SHIFT) & name##_MASK)

/* HK_ID */
#define HK_ID_MAGIC_SHIFT        16u
#define HK_ID_MAGIC_MASK         0xFFFF0000u
#define HK_ID_MAGIC_VALUE        0x484Eu
#define HK_ID_VERSION_SHIFT      8u
#define HK_ID_VERSION_MASK       0x0000FF00u
#define HK_ID_VERSION_VALUE      0x03u
#define HK_ID_VARIANT_SHIFT      0u
#define HK_ID_VARIANT_MASK       0x00000001u
#define HK_VARIANT_FM32          0u
#define HK_VARIANT_LP64          1u

/* HK_CONFIG */
#define HK_CONFIG_LOG_DEPTH_SHIFT   28u
#define HK_CONFIG_LOG_DEPTH_MASK    0xF0000000u
#define HK_CONFIG_RECALL_TRK_SHIFT  24u
#define HK_CONFIG_RECALL_TRK_MASK   0x0F000000u
#define HK_CONFIG_TRACKERS_SHIFT    16u
#define HK_CONFIG_TRACKERS_MASK     0x00FF0000u
#define HK_CONFIG_SET_BITS_SHIFT    12u
#define HK_CONFIG_SET_BITS_MASK     0x0000F000u
#define HK_CONFIG_WAYS_SHIFT        8u
#define HK_CONFIG_WAYS_MASK         0x00000F00u
#define HK_CONFIG_AGENTS_SHIFT      0u
#define HK_CONFIG_AGENTS_MASK       0x000000FFu

/* HK_SCRUB_CTRL, HK_SCRUB_INTERVAL, HK_SCRUB_STATUS */
#define HK_SCRUB_CTRL_ENABLE_SHIFT       0u
#define HK_SCRUB_CTRL_ENABLE_MASK        0x00000001u
#define HK_SCRUB_INTERVAL_CYCLES_SHIFT   0u
#define HK_SCRUB_INTERVAL_CYCLES_MASK    0x00FFFFFFu
#define HK_SCRUB_INTERVAL_MIN            16u
#define HK_SCRUB_STATUS_ROUNDS_SHIFT     16u
#define HK_SCRUB_STATUS_ROUNDS_MASK      0xFFFF0000u
#define HK_SCRUB_STATUS_NEXT_SET_SHIFT   0u
#define HK_SCRUB_STATUS_NEXT_SET_MASK    0x000007FFu

/* HK_WALK_START_*, HK_WALK_END_*: address bits 31:6 and 47:32 */
#define HK_WALK_ADDR_LO_MASK     0xFFFFFFC0u
#define HK_WALK_ADDR_HI_MASK     0x0000FFFFu

/* HK_WALK_CMD */
#define HK_WALK_CMD_RANGE        0x00000001u
#define HK_WALK_CMD_SWEEP        0x00000002u
#define HK_WALK_CMD_CLEAR        0x00000004u

/* HK_WALK_STATUS */
#define HK_WALK_STATUS_BUSY          0x00000001u
#define HK_WALK_STATUS_DONE          0x00000002u
#define HK_WALK_STATUS_FENCE_MET     0x00000004u
#define HK_WALK_STATUS_CLEARED       0x00000008u
#define HK_WALK_STATUS_OP_SHIFT      4u
#define HK_WALK_STATUS_OP_MASK       0x00000030u
#define HK_WALK_OP_NONE              0u
#define HK_WALK_OP_RANGE             1u
#define HK_WALK_OP_SWEEP             2u
#define HK_WALK_STATUS_LINE_MODE     0x00000040u

/* HK_WALK_PROGRESS, HK_WALK_RECALLS */
#define HK_WALK_PROGRESS_SET_SHIFT   0u
#define HK_WALK_PROGRESS_SET_MASK    0x000007FFu
#define HK_WALK_RECALLS_COUNT_SHIFT  0u
#define HK_WALK_RECALLS_COUNT_MASK   0x00FFFFFFu

/* HK_FENCE_SEQ */
#define HK_FENCE_SEQ_FLUSHED_SHIFT   16u
#define HK_FENCE_SEQ_FLUSHED_MASK    0xFFFF0000u
#define HK_FENCE_SEQ_CURRENT_SHIFT   0u
#define HK_FENCE_SEQ_CURRENT_MASK    0x0000FFFFu

/* ---- Stashing ----------------------------------------------------------- */
/* HK_STASH_CTRL: ENABLE is sampled by each I/O write at its AW handshake.
 * Writing CLEAR as 1 zeroes the three counts; it reads as 0. */
#define HK_STASH_CTRL_ENABLE     0x00000001u
#define HK_STASH_CTRL_CLEAR      0x00000002u

/* HK_STASH_ACCEPTED, HK_STASH_DECLINED, HK_STASH_DROPPED: saturating at FFFF */
#define HK_STASH_COUNT_SHIFT     0u
#define HK_STASH_COUNT_MASK      0x0000FFFFu

/* ---- Tracker partition --------------------------------------------------- */
/* The partition takes a written map, reserve or limit into its decisions from
 * the second cycle after the clock edge that ends the write's access. */
#define HK_QOS_NUM_VALUES        16u
#define HK_QOS_NUM_CLASSES       4u

/* HK_QOS_MAP: the class of QoS value v in bits 2v+1:2v */
#define HK_QOS_MAP_CLASS_SHIFT(v)  (2u * (uint32_t)(v))
#define HK_QOS_MAP_CLASS_MASK(v)   (0x3u << HK_QOS_MAP_CLASS_SHIFT(v))

/* HK_QOS_PART(c): a write is refused with PSLVERR, and changes nothing, when
 * LIMIT is 0 or above HK_QOS_LIMIT_MAX, RESERVE exceeds LIMIT, or the reserves
 * of all classes would sum to more than HK_QOS_RESERVE_SUM_MAX. */
#define HK_QOS_PART_LIMIT_SHIFT    16u
#define HK_QOS_PART_LIMIT_MASK     0x003F0000u
#define HK_QOS_PART_RESERVE_SHIFT  0u
#define HK_QOS_PART_RESERVE_MASK   0x0000003Fu
#define HK_QOS_LIMIT_MAX           56u
#define HK_QOS_RESERVE_SUM_MAX     52u

/* HK_QOS_HELD: general trackers held by class c in bits 8c+5:8c */
#define HK_QOS_HELD_SHIFT(c)       (8u * (uint32_t)(c))
#define HK_QOS_HELD_MASK(c)        (0x3Fu << HK_QOS_HELD_SHIFT(c))

/* HK_QOS_CTRL: MEM_QOS is the AWQOS and ARQOS of victim recalls, claims and
 * walk recalls, taken when the recall tracker is allocated. Writing CLEAR as 1
 * zeroes the four Retry counts; it reads as 0. */
#define HK_QOS_CTRL_MEM_QOS_SHIFT  0u
#define HK_QOS_CTRL_MEM_QOS_MASK   0x0000000Fu
#define HK_QOS_CTRL_CLEAR          0x00000100u

/* HK_QOS_RETRY(c): Retries of class c, saturating at FFFF */
#define HK_QOS_RETRY_COUNT_SHIFT   0u
#define HK_QOS_RETRY_COUNT_MASK    0x0000FFFFu

/* ---- Error log ---------------------------------------------------------- */
/* Classes: bit c of HK_ERR_STATUS and HK_ERR_ENABLE, counter HK_ERR_COUNT(c) */
#define HK_ERR_CLASS_CORR        0u
#define HK_ERR_CLASS_UNCORR      1u
#define HK_ERR_CLASS_MEM_RD      2u
#define HK_ERR_CLASS_MEM_WR      3u
#define HK_ERR_CLASS_POISON      4u
#define HK_ERR_CLASS_PROTO       5u
#define HK_ERR_CLASS_FENCE       6u
#define HK_ERR_NUM_CLASSES       7u
#define HK_ERR_CLASS_ALL         0x0000007Fu

/* DETAIL of class PROTO */
#define HK_PROTO_OPCODE          0u
#define HK_PROTO_SLICE           1u
#define HK_PROTO_OWNER           2u
#define HK_PROTO_STRAY           3u
#define HK_PROTO_SENDER          4u
#define HK_PROTO_CREDIT          5u

/* HK_ERR_QUEUE */
#define HK_ERR_QUEUE_OVERFLOW_SHIFT  16u
#define HK_ERR_QUEUE_OVERFLOW_MASK   0xFFFF0000u
#define HK_ERR_QUEUE_COUNT_SHIFT     0u
#define HK_ERR_QUEUE_COUNT_MASK      0x0000000Fu
#define HK_ERR_LOG_DEPTH             8u

/* HK_ERR_CLEAR */
#define HK_ERR_CLEAR_OVERFLOW        0x00010000u
#define HK_ERR_CLEAR_COUNTERS_MASK   0x0000007Fu

/* HK_ERR_HEAD_INFO */
#define HK_ERR_HEAD_INFO_VALID            0x80000000u
#define HK_ERR_HEAD_INFO_SRC_VALID        0x40000000u
#define HK_ERR_HEAD_INFO_LOC_VALID        0x20000000u
#define HK_ERR_HEAD_INFO_SET_SHIFT        16u
#define HK_ERR_HEAD_INFO_SET_MASK         0x07FF0000u
#define HK_ERR_HEAD_INFO_WAY_SHIFT        8u
#define HK_ERR_HEAD_INFO_WAY_MASK         0x00000F00u
#define HK_ERR_HEAD_INFO_DETAIL_SHIFT     4u
#define HK_ERR_HEAD_INFO_DETAIL_MASK      0x00000070u
#define HK_ERR_HEAD_INFO_CLASS_SHIFT      0u
#define HK_ERR_HEAD_INFO_CLASS_MASK       0x00000007u

/* HK_ERR_HEAD_ADDR_LO, HK_ERR_HEAD_ADDR_HI: line address bits 31:6 and 47:32 */
#define HK_ERR_HEAD_ADDR_LO_MASK          0xFFFFFFC0u
#define HK_ERR_HEAD_ADDR_HI_MASK          0x0000FFFFu

/* HK_ERR_HEAD_CODE */
#define HK_ERR_HEAD_CODE_SRC_SHIFT        16u
#define HK_ERR_HEAD_CODE_SRC_MASK         0x00FF0000u
#define HK_ERR_HEAD_CODE_SYNDROME_SHIFT   0u
#define HK_ERR_HEAD_CODE_SYNDROME_MASK    0x000000FFu

/* HK_ERR_COUNT(c) */
#define HK_ERR_COUNT_MASK                 0x0000FFFFu

#endif /* HK_REGS_H */
