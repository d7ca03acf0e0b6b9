/* Mweru-SpMV register and memory format definitions */

#ifndef MW_SPMV_REGS_H
#define MW_SPMV_REGS_H

#include <stdint.h>

/* Register offsets */
#define MW_REG_ID             0x000u
#define MW_REG_BUILD          0x004u
#define MW_REG_CTRL           0x008u
#define MW_REG_STATUS         0x00Cu
#define MW_REG_IRQ_STATUS     0x010u
#define MW_REG_IRQ_ENABLE     0x014u
#define MW_REG_DRING_BASE_LO  0x018u
#define MW_REG_DRING_BASE_HI  0x01Cu
#define MW_REG_DRING_SIZE     0x020u
#define MW_REG_DRING_PROD     0x024u
#define MW_REG_DRING_CONS     0x028u
#define MW_REG_CRING_BASE_LO  0x02Cu
#define MW_REG_CRING_BASE_HI  0x030u
#define MW_REG_CRING_SIZE     0x034u
#define MW_REG_CRING_WR       0x038u
#define MW_REG_CRING_RD       0x03Cu
#define MW_REG_AXI_ATTR       0x040u
#define MW_REG_TIMEOUT        0x044u
#define MW_REG_ECC_STATUS     0x048u
#define MW_REG_ECC_INJECT     0x04Cu
#define MW_REG_FATAL_TAG      0x050u
#define MW_REG_FATAL_STATUS   0x054u
#define MW_REG_ECC_ENTRY      0x058u
#define MW_REG_CNT_JOBS       0x060u
#define MW_REG_CNT_NNZ_LO     0x064u
#define MW_REG_CNT_NNZ_HI     0x068u
#define MW_REG_CNT_BUSY_LO    0x06Cu
#define MW_REG_CNT_BUSY_HI    0x070u
#define MW_REG_CNT_RD_BYTES_LO 0x074u
#define MW_REG_CNT_RD_BYTES_HI 0x078u
#define MW_REG_CNT_WR_BYTES_LO 0x07Cu
#define MW_REG_CNT_WR_BYTES_HI 0x080u
#define MW_REG_CNT_ECC_CORR   0x084u
#define MW_REG_CNT_ECC_UNCORR 0x088u
#define MW_REG_CNT_LANE_SEL   0x08Cu
#define MW_REG_CNT_LANE_BUSY  0x090u
#define MW_REG_CNT_LANE_NNZ   0x094u
#define MW_REG_CNT_LANE_STALL_X      0x098u
#define MW_REG_CNT_LANE_STALL_STREAM 0x09Cu
#define MW_REG_CNT_LANE_STALL_Y      0x0A0u

/* Reset values */
#define MW_ID_VALUE           0x4D570101u
#define MW_ATTR_RESET         0x00000033u
#define MW_TIMEOUT_RESET      0x00100000u

/* CTRL */
#define MW_CTRL_ENABLE        (1u << 0)
#define MW_CTRL_RESUME        (1u << 1)
#define MW_CTRL_SLEEP_EN      (1u << 2)
#define MW_CTRL_CNT_CLEAR     (1u << 3)

/* STATUS */
#define MW_STATUS_BUSY        (1u << 0)
#define MW_STATUS_HALTED      (1u << 1)
#define MW_STATUS_FATAL       (1u << 2)
#define MW_STATUS_LAST(v)     (((v) >> 8) & 0xFFu)
#define MW_STATUS_LAST_MASK   0xFF00u

/* IRQ_STATUS and IRQ_ENABLE */
#define MW_IRQ_DONE           (1u << 0)
#define MW_IRQ_ERROR          (1u << 1)
#define MW_IRQ_FATAL          (1u << 2)

/* FATAL_STATUS */
#define MW_FATAL_STATUS(v)    ((v) & 0xFFu)
#define MW_FATAL_SOURCE(v)    (((v) >> 8) & 0x3u)
#define MW_FATAL_SOURCE_JOB   0x0u
#define MW_FATAL_SOURCE_DESC  0x1u
#define MW_FATAL_SOURCE_WRITE 0x2u

/* BUILD */
#define MW_BUILD_LANES(v)     ((v) & 0xFFu)
#define MW_BUILD_RD_PORTS(v)  (((v) >> 8) & 0xFFu)
#define MW_BUILD_LOG2_TILE(v) (((v) >> 16) & 0x1Fu)
#define MW_BUILD(lanes, rd_ports, log2_tile)                             \
  (((uint32_t)(lanes) & 0xFFu) | (((uint32_t)(rd_ports) & 0xFFu) << 8) | \
   (((uint32_t)(log2_tile) & 0x1Fu) << 16))

/* Ring registers */
#define MW_RING_BASE_LO_MASK  0xFFFFFFE0u
#define MW_RING_BASE_HI_MASK  0x0000FFFFu
#define MW_RING_INDEX_MASK    0x0000FFFFu

/* AXI_ATTR */
#define MW_ATTR(arcache, awcache, arprot, awprot, arqos, awqos)                \
  (((arcache) & 0xFu) | (((awcache) & 0xFu) << 4) | (((arprot) & 7u) << 8) | \
   (((awprot) & 7u) << 12) | (((arqos) & 0xFu) << 16) | (((awqos) & 0xFu) << 20))

/* ECC_STATUS, write one to clear */
#define MW_ECC_STAT_COUNT(v)  ((v) & 0xFFFFu)
#define MW_ECC_STAT_COUNT_MASK 0xFFFFu
#define MW_ECC_STAT_FAIL      (1u << 16)

/* ECC_INJECT */
#define MW_INJ_X_SINGLE       (1u << 0)
#define MW_INJ_X_DOUBLE       (1u << 1)
#define MW_INJ_Y_SINGLE       (1u << 2)
#define MW_INJ_Y_DOUBLE       (1u << 3)
#define MW_INJ_BIT0(b)        (((uint32_t)(b) & 0x7Fu) << 8)
#define MW_INJ_BIT1(b)        (((uint32_t)(b) & 0x7Fu) << 16)

/* ECC_ENTRY */
#define MW_ECC_ENTRY(e)       ((uint32_t)(e) & 0x7FFFu)
#define MW_ECC_ENTRY_MASK     0x7FFFu

/* CNT_LANE_SEL */
#define MW_CNT_LANE_SEL(l)    ((uint32_t)(l) & 0xFu)
#define MW_CNT_LANE_SEL_MASK  0xFu

/* Record detail of ECC_ERROR */
#define MW_ECC_DETAIL_ENTRY(d) ((uint32_t)(d) & 0x7FFFu)
#define MW_ECC_DETAIL_Y       (1u << 16)

/* Record detail of DESC_INVALID */
#define MW_DI_OPCODE          (1u << 0)
#define MW_DI_LANES           (1u << 1)
#define MW_DI_SIZE            (1u << 2)
#define MW_DI_TILE            (1u << 3)
#define MW_DI_ALIGN           (1u << 4)
#define MW_DI_ADDR            (1u << 5)
#define MW_DI_LANE_TABLE      (1u << 6)

/* Descriptor control word */
#define MW_OPCODE_SPMV        0x01u
#define MW_DESC_OPCODE_MASK   0xFFu
#define MW_DESC_PREC_B32      (1u << 8)
#define MW_DESC_FMT_BLOCK     (1u << 9)
#define MW_DESC_FENCE         (1u << 10)
#define MW_DESC_IRQ           (1u << 11)
#define MW_DESC_LANES(n)      (((uint32_t)(n) & 0xFFu) << 16)
#define MW_DESC_LANES_MASK    MW_DESC_LANES(0xFFu)

/* Descriptor field offsets */
#define MW_DESC_CTRL          0x00u
#define MW_DESC_TAG           0x04u
#define MW_DESC_M             0x08u
#define MW_DESC_N             0x0Cu
#define MW_DESC_H             0x10u
#define MW_DESC_W             0x14u
#define MW_DESC_ALPHA         0x20u
#define MW_DESC_BETA          0x28u
#define MW_DESC_X_ADDR        0x30u
#define MW_DESC_Y_ADDR        0x38u
#define MW_DESC_LANE_TABLE    0x40u
#define MW_DESC_TILE_TABLE    0x48u
#define MW_DESC_BYTES         128u

/* Lane table entry offsets */
#define MW_LT_VALUES          0x00u
#define MW_LT_INDICES         0x08u
#define MW_LT_STRUCTURE       0x10u
#define MW_LT_ENTRY_BYTES     32u

/* Completion record offsets */
#define MW_REC_TAG            0x00u
#define MW_REC_STATUS         0x04u
#define MW_REC_UNIT           0x05u
#define MW_REC_FLAGS          0x06u
#define MW_REC_DETAIL         0x08u
#define MW_REC_CYCLES         0x10u
#define MW_REC_NONZEROS       0x18u
#define MW_RECORD_BYTES       32u

/* Structure stream entries */
#define MW_SE_CONT            0x8000u
#define MW_SE_ROW(len)        ((uint16_t)((len) & 0x7FFFu))
#define MW_SE_BLOCK(len)      ((uint16_t)(MW_SE_CONT | ((len) & 0xFu)))
#define MW_SE_EMPTY_RUN(n)    ((uint16_t)(0xC000u | ((n) & 0x3FFFu)))
#define MW_SE_MAX_RUN         16383u
#define MW_SE_BLOCK_MAX       8u
#define MW_SE_IS_RUN(e)       (((e) & 0xC000u) == 0xC000u)
#define MW_SE_IS_CONT(e)      (((e) & 0xC000u) == MW_SE_CONT)
#define MW_SE_LENGTH(e)       ((uint32_t)(e) & 0x7FFFu)
#define MW_SE_RUN_ROWS(e)     ((uint32_t)(e) & 0x3FFFu)

/* Status codes */
#define MW_ST_OK                0x00u
#define MW_ST_DESC_INVALID      0x01u
#define MW_ST_READ_ERROR        0x02u
#define MW_ST_WRITE_ERROR       0x03u
#define MW_ST_COLUMN_RANGE      0x04u
#define MW_ST_LENGTH_MISMATCH   0x05u
#define MW_ST_ECC_ERROR         0x06u
#define MW_ST_TIMEOUT           0x07u
#define MW_ST_PRIOR_WRITE_ERROR 0x08u

/* Descriptor, 128 bytes */
struct mw_desc {
  uint32_t ctrl;
  uint32_t tag;
  uint32_t m;
  uint32_t n;
  uint32_t h;
  uint32_t w;
  uint64_t reserved0;
  uint64_t alpha;
  uint64_t beta;
  uint64_t x_addr;
  uint64_t y_addr;
  uint64_t lane_table;
  uint64_t tile_table;
  uint64_t reserved1[6];
};

/* Lane table entry, 32 bytes */
struct mw_lane_entry {
  uint64_t values;
  uint64_t indices;
  uint64_t structure;
  uint64_t reserved;
};

/* Tile table word, one per lane and tile */
#define MW_TT_WORD(nnz, entries) (((uint64_t)(entries) << 32) | (uint32_t)(nnz))
#define MW_TT_NNZ(word)       ((uint32_t)(word))
#define MW_TT_ENTRIES(word)   ((uint32_t)((uint64_t)(word) >> 32))
#define MW_TT_WORD_BYTES      8u

/* Completion record, 32 bytes */
struct mw_record {
  uint32_t tag;
  uint8_t status;
  uint8_t unit;
  uint16_t flags; /* bit 15 set in every record */
  uint64_t detail;
  uint64_t cycles;
  uint64_t nonzeros;
};

#define MW_RECORD_VALID 0x8000u

#endif
