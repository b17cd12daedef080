/* Sullana-XBAR register map, byte offsets from the block's APB base */

#ifndef SXB_REGS_H
#define SXB_REGS_H

/* Register offsets */
#define SXB_REG_ID 0x0000u
#define SXB_REG_CONFIG0 0x0004u
#define SXB_REG_CONFIG1 0x0008u
#define SXB_REG_CONFIG2 0x000Cu
#define SXB_REG_CTRL 0x0010u
#define SXB_REG_STATUS 0x0014u
#define SXB_REG_IRQ_RAW 0x0020u
#define SXB_REG_IRQ_ENABLE 0x0024u
#define SXB_REG_IRQ_STATUS 0x0028u
#define SXB_REG_GRP_INDEX 0x0030u
#define SXB_REG_GRP_CTRL 0x0034u
#define SXB_REG_GRP_DATA0 0x0040u
#define SXB_REG_PORT_EN0 0x0080u
#define SXB_REG_PORT_EN_ACTIVE0 0x0090u
#define SXB_REG_FLUSH_DONE0 0x00A0u
#define SXB_REG_WEIGHT0 0x00C0u
#define SXB_REG_THRESH0 0x00E0u
#define SXB_REG_ECC_CORR_LOG 0x0100u
#define SXB_REG_ECC_UNCORR_LOG 0x0104u
#define SXB_REG_DROP_LOG 0x0108u
#define SXB_REG_STATS_BASE 0x1000u
#define SXB_REG_STATS_STRIDE 0x0040u

/* Register arrays, k is the word, class or counter index */
#define SXB_REG_GRP_DATA(k) (SXB_REG_GRP_DATA0 + 4u * (unsigned)(k))
#define SXB_REG_PORT_EN(k) (SXB_REG_PORT_EN0 + 4u * (unsigned)(k))
#define SXB_REG_PORT_EN_ACTIVE(k) (SXB_REG_PORT_EN_ACTIVE0 + 4u * (unsigned)(k))
#define SXB_REG_FLUSH_DONE(k) (SXB_REG_FLUSH_DONE0 + 4u * (unsigned)(k))
#define SXB_REG_WEIGHT(k) (SXB_REG_WEIGHT0 + 4u * (unsigned)(k))
#define SXB_REG_THRESH(k) (SXB_REG_THRESH0 + 4u * (unsigned)(k))
#define SXB_REG_STAT(port, k) \
  (SXB_REG_STATS_BASE + SXB_REG_STATS_STRIDE * (unsigned)(port) + 4u * (unsigned)(k))

/* Port p sits in word SXB_PORT_WORD(p), bit SXB_PORT_BIT(p) */
#define SXB_PORT_WORD(p) ((unsigned)(p) / 32u)
#define SXB_PORT_BIT(p) ((unsigned)(p) % 32u)

#define SXB_ID_VALUE 0x58420100u
#define SXB_ID_MAGIC(id) (((unsigned)(id) >> 16) & 0xFFFFu)
#define SXB_ID_MAJOR(id) (((unsigned)(id) >> 8) & 0xFFu)
#define SXB_ID_MINOR(id) ((unsigned)(id) & 0xFFu)

/* CONFIG0 */
#define SXB_CONFIG0_RADIX_SHIFT 0u
#define SXB_CONFIG0_RADIX_MASK 0x000000FFu
#define SXB_CONFIG0_NUM_CLASSES_SHIFT 8u
#define SXB_CONFIG0_NUM_CLASSES_MASK 0x00000F00u
#define SXB_CONFIG0_ITERATIONS_SHIFT 12u
#define SXB_CONFIG0_ITERATIONS_MASK 0x0000F000u
#define SXB_CONFIG0_CELL_BEATS_SHIFT 16u
#define SXB_CONFIG0_CELL_BEATS_MASK 0x001F0000u
#define SXB_CONFIG0_BEAT_BYTES_SHIFT 24u
#define SXB_CONFIG0_BEAT_BYTES_MASK 0x3F000000u

/* CONFIG1 */
#define SXB_CONFIG1_ING_CELLS_SHIFT 0u
#define SXB_CONFIG1_ING_CELLS_MASK 0x000003FFu
#define SXB_CONFIG1_EGR_CELLS_SHIFT 16u
#define SXB_CONFIG1_EGR_CELLS_MASK 0x03FF0000u

/* CONFIG2 */
#define SXB_CONFIG2_MAX_PKT_BYTES_SHIFT 0u
#define SXB_CONFIG2_MAX_PKT_BYTES_MASK 0x0000FFFFu
#define SXB_CONFIG2_MAX_PKT_CELLS_SHIFT 16u
#define SXB_CONFIG2_MAX_PKT_CELLS_MASK 0x01FF0000u

/* CTRL and STATUS */
#define SXB_CTRL_APPLY (1u << 0)
#define SXB_STATUS_APPLY_PENDING (1u << 0)
#define SXB_STATUS_GRP_BUSY (1u << 1)

/* GRP_INDEX and GRP_CTRL */
#define SXB_GRP_INDEX_MASK 0x000000FFu
#define SXB_GRP_CTRL_WRITE (1u << 0)
#define SXB_GRP_CTRL_READ (1u << 1)
#define SXB_GRP_CTRL_BUSY (1u << 31)

/* Interrupt bits of IRQ_RAW, IRQ_ENABLE and IRQ_STATUS */
#define SXB_IRQ_ECC_CORR (1u << 0)
#define SXB_IRQ_ECC_UNCORR (1u << 1)
#define SXB_IRQ_REINIT (1u << 2)
#define SXB_IRQ_DROP (1u << 3)
#define SXB_IRQ_FLUSH_DONE (1u << 4)
#define SXB_IRQ_EGR_ERR (1u << 5)
#define SXB_IRQ_ALL 0x0000003Fu

/* WEIGHT and THRESH */
#define SXB_WEIGHT_MASK 0x000000FFu
#define SXB_THRESH_MASK 0x000003FFu

/* ECC_CORR_LOG, ECC_UNCORR_LOG and DROP_LOG */
#define SXB_LOG_VALID (1u << 31)
#define SXB_LOG_MEM_SHIFT 24u
#define SXB_LOG_MEM_MASK 0x07000000u
#define SXB_LOG_PORT_SHIFT 16u
#define SXB_LOG_PORT_MASK 0x007F0000u
#define SXB_LOG_ADDR_SHIFT 0u
#define SXB_LOG_ADDR_MASK 0x000007FFu
#define SXB_LOG_REASON_SHIFT 0u
#define SXB_LOG_REASON_MASK 0x0000000Fu

/* Memories named by LOG_MEM */
#define SXB_MEM_DATA 0u
#define SXB_MEM_LINK 1u
#define SXB_MEM_HDR 2u
#define SXB_MEM_PKT 3u
#define SXB_MEM_MC 4u

/* Statistics counters, word index within a port's block */
#define SXB_STAT_RX_PKTS 0u
#define SXB_STAT_TX_PKTS 1u
#define SXB_STAT_DROP_RUNT 2u
#define SXB_STAT_DROP_GIANT 3u
#define SXB_STAT_DROP_KEEP 4u
#define SXB_STAT_DROP_DEST 5u
#define SXB_STAT_DROP_CLASS 6u
#define SXB_STAT_DROP_THRESH 7u
#define SXB_STAT_DROP_NOBUF 8u
#define SXB_STAT_DROP_DISABLED 9u
#define SXB_STAT_FLUSH_CELLS 10u
#define SXB_STAT_EGR_ERR_DROP 11u
#define SXB_STAT_ECC_CORR 12u
#define SXB_STAT_ECC_UNCORR 13u
#define SXB_STAT_MC_RETIRED 14u
#define SXB_STAT_EGR_DISCARD 15u
#define SXB_STAT_NUM 16u

#endif /* SXB_REGS_H */
