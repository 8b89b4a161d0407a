/* Murray-MFB register map */
#ifndef MFB_REGS_H
#define MFB_REGS_H

/* Build information */
#define MFB_ID              0x000u
#define MFB_SIZE0           0x004u
#define MFB_SIZE1           0x008u
#define MFB_SIZE2           0x00Cu

#define MFB_ID_MAGIC_SHIFT      16
#define MFB_ID_MAGIC            0x4D46u
#define MFB_ID_LARGE_SHIFT      8
#define MFB_ID_VERSION_MASK     0xFFu
#define MFB_SIZE0_BEAMS_MASK    0xFFu
#define MFB_SIZE0_TRIALS_SHIFT  8
#define MFB_SIZE0_TRIALS_MASK   0xFFFFu
#define MFB_SIZE0_LEVELS_SHIFT  24
#define MFB_SIZE1_BLOCK_MASK    0xFFFFu
#define MFB_SIZE1_TMPL_SHIFT    16
#define MFB_SIZE1_TAPS_SHIFT    24
#define MFB_SIZE2_TOPK_MASK     0xFFu
#define MFB_SIZE2_OPEN_SHIFT    8
#define MFB_SIZE2_TAUS_SHIFT    16
#define MFB_SIZE2_CARRY_SHIFT   24

/* Control and status */
#define MFB_CTRL            0x010u
#define MFB_STATUS          0x014u
#define MFB_EPOCH           0x018u
#define MFB_ACTIVE          0x01Cu

#define MFB_CTRL_ENABLE     (1u << 0)
#define MFB_CTRL_SWAP       (1u << 1)
#define MFB_CTRL_CLEAR      (1u << 4)
#define MFB_STATUS_IDLE     (1u << 0)
#define MFB_STATUS_BANK     (1u << 1)
#define MFB_STATUS_PENDING  (1u << 2)
#define MFB_STATUS_ENABLED  (1u << 3)
#define MFB_ACTIVE_BEAMS_MASK    0xFu
#define MFB_ACTIVE_TRIALS_SHIFT  16
#define MFB_ACTIVE_TRIALS_MASK   0x7FFu

/* Memory */
#define MFB_CTX_BASE_LO     0x020u
#define MFB_CTX_BASE_HI     0x024u
#define MFB_RING_BASE_LO    0x028u
#define MFB_RING_BASE_HI    0x02Cu
#define MFB_RING_SIZE       0x030u
#define MFB_RING_HEAD       0x034u
#define MFB_RING_TAIL       0x038u

#define MFB_CTX_RECORD_BYTES   1024u
#define MFB_RING_RECORD_BYTES  32u
#define MFB_RING_INDEX_MASK    0xFFFFFu
#define MFB_RING_WRAP          (1u << 20)

/* Interrupts */
#define MFB_IRQ_ENABLE      0x03Cu
#define MFB_IRQ_STATUS      0x040u

#define MFB_IRQ_LIST        (1u << 0)
#define MFB_IRQ_LIST_DROP   (1u << 1)
#define MFB_IRQ_TRIG_DROP   (1u << 2)
#define MFB_IRQ_ERROR       (1u << 3)
#define MFB_IRQ_GAP         (1u << 4)
#define MFB_IRQ_IDLE        (1u << 5)

/* Cross-beam coincidence, writable only while idle */
#define MFB_COIN_CTRL       0x050u
#define MFB_COIN_TIME       0x054u
#define MFB_COIN_TRIAL      0x058u
#define MFB_COIN_BEAMS      0x05Cu

#define MFB_COIN_MODE_MASK  0x3u
#define MFB_COIN_MODE_OFF   0u
#define MFB_COIN_MODE_FLAG  1u
#define MFB_COIN_MODE_DROP  2u
#define MFB_COIN_VETO       (1u << 4)
#define MFB_COIN_TIME_MASK  0xFFFFu
#define MFB_COIN_TRIAL_MASK 0x3FFu
#define MFB_COIN_BEAMS_MASK 0xFu

/* Threshold banks, bank b at MFB_THR_BANK(b) plus the field offset */
#define MFB_THR_BANK(b)     (0x080u + 0x20u * (b))
#define MFB_THR_DET         0x00u
#define MFB_THR_TRIG        0x04u
#define MFB_THR_LINK        0x08u
#define MFB_THR_CLIPK       0x0Cu
#define MFB_THR_SHIFT       0x10u
#define MFB_THR_FLOOR       0x14u

/* Counters */
#define MFB_CNT_BLOCK       0x100u
#define MFB_CNT_GAP         0x104u
#define MFB_CNT_SHORT       0x108u
#define MFB_CNT_LONG        0x10Cu
#define MFB_CNT_RANGE       0x110u
#define MFB_CNT_ORDER       0x114u
#define MFB_CNT_MISSING     0x118u
#define MFB_CNT_CTX_ERR     0x11Cu
#define MFB_CNT_CTX_ABSENT  0x120u
#define MFB_CNT_CAND        0x124u
#define MFB_CNT_EARLY       0x128u
#define MFB_CNT_CARRY_FULL  0x12Cu
#define MFB_CNT_FORCED      0x130u
#define MFB_CNT_DISCARD     0x134u
#define MFB_CNT_LIST        0x138u
#define MFB_CNT_LIST_DROP   0x13Cu
#define MFB_CNT_CAND_DROP   0x140u
#define MFB_CNT_TRIG        0x144u
#define MFB_CNT_TRIG_DROP   0x148u
#define MFB_CNT_RING_ERR    0x14Cu
#define MFB_CNT_COIN_FLAG    0x150u
#define MFB_CNT_COIN_DROP    0x154u
#define MFB_CNT_COIN_VETO    0x158u
#define MFB_CNT_COIN_PARTIAL 0x15Cu

/* Coefficient window onto the inactive bank */
#define MFB_GD(k)           (0x400u + 4u * (k))
#define MFB_COEF(k, j)      (0x800u + 4u * (32u * (k) + (j)))
#define MFB_GD_MASK         0x1FFu
#define MFB_COEF_MASK       0xFFFu

/* Ring records: four little-endian 64-bit words */
#define MFB_REC_TYPE_SHIFT  56
#define MFB_REC_HEADER      0x01u
#define MFB_REC_CANDIDATE   0x02u

/* Coincidence fields of a list header, in word 2 */
#define MFB_LH_PARTIAL          (1u << 4)
#define MFB_LH_FLAGGED_SHIFT    8
#define MFB_LH_FLAGGED_MASK     0xFFu
#define MFB_LH_REMOVED_SHIFT    16
#define MFB_LH_REMOVED_MASK     0xFFu

/* Coincidence fields of a candidate record, in word 3 */
#define MFB_CR_COIN_MASK_SHIFT  32
#define MFB_CR_COIN_MASK_MASK   0xFFu
#define MFB_CR_INTERFERENCE_SHIFT 40

#endif
