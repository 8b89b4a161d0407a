/* Murray-MFB FDMT front end register map, plan tables and spectrum stream */
#ifndef MFB_FDMT_REGS_H
#define MFB_FDMT_REGS_H

/* Build information */
#define MFB_FDMT_ID             0x000u
#define MFB_FDMT_SIZE0          0x004u
#define MFB_FDMT_SIZE1          0x008u
#define MFB_FDMT_SIZE2          0x00Cu

#define MFB_FDMT_ID_MAGIC_SHIFT      16
#define MFB_FDMT_ID_MAGIC            0x4644u
#define MFB_FDMT_ID_LARGE_SHIFT      8
#define MFB_FDMT_ID_VERSION_MASK     0xFFu
#define MFB_FDMT_SIZE0_BEAMS_MASK    0xFFu
#define MFB_FDMT_SIZE0_CHANNELS_SHIFT 8
#define MFB_FDMT_SIZE0_CHANNELS_MASK 0xFFFFu
#define MFB_FDMT_SIZE1_TRIALS_MASK   0xFFFFu
#define MFB_FDMT_SIZE1_BLOCK_SHIFT   16
#define MFB_FDMT_SIZE2_LEVELS_MASK   0xFFu
#define MFB_FDMT_SIZE2_SUBBANDS_SHIFT 8
#define MFB_FDMT_SIZE2_SUBBANDS_MASK 0xFFu
#define MFB_FDMT_SIZE2_CACHE_SHIFT   16

/* Control and status */
#define MFB_FDMT_CTRL           0x010u
#define MFB_FDMT_STATUS         0x014u

#define MFB_FDMT_CTRL_ENABLE    (1u << 0)
#define MFB_FDMT_CTRL_SWAP      (1u << 1)
#define MFB_FDMT_CTRL_CLEAR     (1u << 4)
#define MFB_FDMT_STATUS_IDLE    (1u << 0)
#define MFB_FDMT_STATUS_BANK    (1u << 1)
#define MFB_FDMT_STATUS_PENDING (1u << 2)
#define MFB_FDMT_STATUS_ENABLED (1u << 3)
#define MFB_FDMT_STATUS_PLAN    (1u << 4)
#define MFB_FDMT_STATUS_WERR    (1u << 5)
#define MFB_FDMT_STATUS_RERR    (1u << 6)

/* Run settings, writable only while idle. BASE is 4 KB aligned. */
#define MFB_FDMT_ACTIVE         0x018u
#define MFB_FDMT_OUT_OFFSET     0x01Cu
#define MFB_FDMT_OUT_SHIFT      0x020u
#define MFB_FDMT_FILL           0x024u
#define MFB_FDMT_BASE_LO        0x028u
#define MFB_FDMT_BASE_HI        0x02Cu

#define MFB_FDMT_ACTIVE_BEAMS_MASK   0xFu
#define MFB_FDMT_ACTIVE_TRIALS_SHIFT 16
#define MFB_FDMT_ACTIVE_TRIALS_MASK  0x7FFu
#define MFB_FDMT_OUT_OFFSET_MASK     0xFFFFFFu
#define MFB_FDMT_OUT_SHIFT_MASK      0x1Fu
#define MFB_FDMT_FILL_MASK           0xFFu
#define MFB_FDMT_BASE_ALIGN          4096u

/* Plan window, writable only while idle. PLAN_DATA stores at PLAN_INDEX and steps its entry. */
#define MFB_FDMT_PLAN_INDEX     0x030u
#define MFB_FDMT_PLAN_DATA      0x034u
#define MFB_FDMT_PLAN_WINDOW    0x038u
#define MFB_FDMT_PLAN_ROWS(m)   (0x040u + 4u * (unsigned)(m))

#define MFB_FDMT_PLAN_TABLE_SHIFT    16
#define MFB_FDMT_PLAN_ENTRY_MASK     0xFFFFu
#define MFB_FDMT_TABLE_INIT          0u
#define MFB_FDMT_TABLE_MERGE(m)      ((unsigned)(m))
#define MFB_FDMT_TABLE_ROW           8u
#define MFB_FDMT_TABLE_OFFSET        9u
#define MFB_FDMT_PLAN_INIT_MASK      0x7u
#define MFB_FDMT_PLAN_RATIO_MASK     0x1FFFFu
#define MFB_FDMT_PLAN_ROWS_SHIFT     17
#define MFB_FDMT_PLAN_ROWS_MASK      0x7FFu
#define MFB_FDMT_Q16_ONE             65536u
#define MFB_FDMT_INIT_MAX            4u
#define MFB_FDMT_ROW_TERMS           257u

/* Interrupts */
#define MFB_FDMT_IRQ_ENABLE     0x060u
#define MFB_FDMT_IRQ_STATUS     0x064u

#define MFB_FDMT_IRQ_PLAN       (1u << 0)
#define MFB_FDMT_IRQ_WERR       (1u << 1)
#define MFB_FDMT_IRQ_RERR       (1u << 2)
#define MFB_FDMT_IRQ_DROP       (1u << 3)
#define MFB_FDMT_IRQ_OVERFLOW   (1u << 4)
#define MFB_FDMT_IRQ_IDLE       (1u << 5)

/* Counters */
#define MFB_FDMT_CNT_SPECTRA        0x100u
#define MFB_FDMT_CNT_RESTART        0x104u
#define MFB_FDMT_CNT_GAP            0x108u
#define MFB_FDMT_CNT_SHORT          0x10Cu
#define MFB_FDMT_CNT_LONG           0x110u
#define MFB_FDMT_CNT_RANGE          0x114u
#define MFB_FDMT_CNT_DISCARD        0x118u
#define MFB_FDMT_CNT_OVERFLOW       0x11Cu
#define MFB_FDMT_CNT_SETS           0x120u
#define MFB_FDMT_CNT_DROP_RESTART   0x124u
#define MFB_FDMT_CNT_DROP_SWAP      0x128u
#define MFB_FDMT_CNT_DROP_OVERTAKE  0x12Cu
#define MFB_FDMT_CNT_DROP_ERROR     0x130u
#define MFB_FDMT_CNT_DROP_DISABLE   0x134u
#define MFB_FDMT_CNT_SATURATE       0x138u
#define MFB_FDMT_CNT_PLAN_ERR       0x13Cu
#define MFB_FDMT_CNT_AXI_WERR       0x140u
#define MFB_FDMT_CNT_AXI_RERR       0x144u

/* Mask window of the inactive bank, channels 32w to 32w+31 in word w */
#define MFB_FDMT_MASK(w)        (0x400u + 4u * (unsigned)(w))

/* Spectrum header beat, tuser bits */
#define MFB_FDMT_SPEC_HEADER_BIT     0
#define MFB_FDMT_SPEC_BEAM_SHIFT     1
#define MFB_FDMT_SPEC_BEAM_MASK      0x7u
#define MFB_FDMT_SPEC_RESTART_BIT    4

#endif
