/* Murray-MFB voltage ring-buffer controller register map and dump stream */
#ifndef MFB_VRB_REGS_H
#define MFB_VRB_REGS_H

/* Build information */
#define MFB_VRB_ID              0x000u
#define MFB_VRB_SIZE0           0x004u
#define MFB_VRB_SIZE1           0x008u

#define MFB_VRB_ID_MAGIC_SHIFT      16
#define MFB_VRB_ID_MAGIC            0x5652u
#define MFB_VRB_ID_LARGE_SHIFT      8
#define MFB_VRB_ID_VERSION_MASK     0xFFu
#define MFB_VRB_SIZE0_BEAMS_MASK    0xFFu
#define MFB_VRB_SIZE0_CHANNELS_SHIFT 8
#define MFB_VRB_SIZE0_CHANNELS_MASK 0xFFFFu
#define MFB_VRB_SIZE0_SAMPLES_SHIFT 24
#define MFB_VRB_SIZE1_QUEUE_MASK    0xFFu
#define MFB_VRB_SIZE1_MAXP_SHIFT    8
#define MFB_VRB_SIZE1_AHEAD_SHIFT   16
#define MFB_VRB_SIZE1_BEATS_SHIFT   24

/* Control and status */
#define MFB_VRB_CTRL            0x010u
#define MFB_VRB_STATUS          0x014u
#define MFB_VRB_EPOCH           0x018u

#define MFB_VRB_CTRL_ENABLE     (1u << 0)
#define MFB_VRB_CTRL_CLEAR      (1u << 4)
#define MFB_VRB_STATUS_IDLE     (1u << 0)
#define MFB_VRB_STATUS_DRAINED  (1u << 1)
#define MFB_VRB_STATUS_DUMP     (1u << 2)
#define MFB_VRB_STATUS_ENABLED  (1u << 3)
#define MFB_VRB_STATUS_WAITING  (1u << 4)
#define MFB_VRB_EPOCH_MASK      0xFFFFu

/* Ring, writable only while drained. DATA_BASE is aligned to one packet and TAG_BASE to 16 bytes. */
#define MFB_VRB_F               0x01Cu
#define MFB_VRB_DATA_BASE_LO    0x020u
#define MFB_VRB_DATA_BASE_HI    0x024u
#define MFB_VRB_TAG_BASE_LO     0x028u
#define MFB_VRB_TAG_BASE_HI     0x02Cu

#define MFB_VRB_F_MIN           2u
#define MFB_VRB_F_MAX           24u
#define MFB_VRB_TAG_BYTES       16u

/* Windows and the delay table, writable only while idle */
#define MFB_VRB_RATIO           0x030u
#define MFB_VRB_OFFSET_LO       0x034u
#define MFB_VRB_OFFSET_HI       0x038u
#define MFB_VRB_PRE             0x03Cu
#define MFB_VRB_POST            0x040u
#define MFB_VRB_WAIT_LIMIT      0x044u
#define MFB_VRB_DELAY_INDEX     0x048u
#define MFB_VRB_DELAY_DATA      0x04Cu

#define MFB_VRB_RATIO_MASK      0xFFFFFFu
#define MFB_VRB_RATIO_ONE       0x100u
#define MFB_VRB_DELAY_MASK      0xFFFFFFu
#define MFB_VRB_DELAY_ONE       0x100u

/* Interrupts */
#define MFB_VRB_IRQ_ENABLE      0x050u
#define MFB_VRB_IRQ_STATUS      0x054u

#define MFB_VRB_IRQ_DUMP        (1u << 0)
#define MFB_VRB_IRQ_DROP        (1u << 1)
#define MFB_VRB_IRQ_ERROR       (1u << 2)

/* Counters */
#define MFB_VRB_CNT_PKT         0x100u
#define MFB_VRB_CNT_PKT_ROOM    0x104u
#define MFB_VRB_CNT_PKT_LATE    0x108u
#define MFB_VRB_CNT_PKT_GAP     0x10Cu
#define MFB_VRB_CNT_FRAMING     0x110u
#define MFB_VRB_CNT_PKT_IDLE    0x114u
#define MFB_VRB_CNT_TRIG        0x118u
#define MFB_VRB_CNT_TRIG_DROP   0x11Cu
#define MFB_VRB_CNT_DUMP        0x120u
#define MFB_VRB_CNT_VALID       0x124u
#define MFB_VRB_CNT_EXPIRED     0x128u
#define MFB_VRB_CNT_MISSING     0x12Cu
#define MFB_VRB_CNT_UNWRITTEN   0x130u
#define MFB_VRB_CNT_READ_ERROR  0x134u
#define MFB_VRB_CNT_WR_ERR      0x138u
#define MFB_VRB_CNT_RD_ERR      0x13Cu
#define MFB_VRB_CNT_CUT         0x140u

/* Dump stream beat kinds in tuser */
#define MFB_VRB_BEAT_DATA       0u
#define MFB_VRB_BEAT_HEADER     1u
#define MFB_VRB_BEAT_PACKET     2u
#define MFB_VRB_BEAT_TRAILER    3u

/* Packet states, bits 90:88 of a packet beat */
#define MFB_VRB_STATE_VALID      0u
#define MFB_VRB_STATE_EXPIRED    1u
#define MFB_VRB_STATE_MISSING    2u
#define MFB_VRB_STATE_UNWRITTEN  3u
#define MFB_VRB_STATE_READ_ERROR 4u
#define MFB_VRB_STATE_SHIFT      88
#define MFB_VRB_STATE_MASK       0x7u

/* Trailer beat: a 16-bit count per state from bit 0 up, the cut flag, and the dump sequence number */
#define MFB_VRB_TRAILER_COUNT_BITS   16
#define MFB_VRB_TRAILER_CUT_BIT      80
#define MFB_VRB_TRAILER_SEQUENCE_SHIFT 96

/* Ring tag, the constant in bits 127:112 */
#define MFB_VRB_TAG_MAGIC       0x5654u

#endif
