"""Register map and the access rules that do not depend on the rest of the block."""

ADDRESS = {
    "ID": 0x000, "SIZE0": 0x004, "SIZE1": 0x008, "CTRL": 0x010, "STATUS": 0x014, "EPOCH": 0x018, "F": 0x01C,
    "DATA_BASE_LO": 0x020, "DATA_BASE_HI": 0x024, "TAG_BASE_LO": 0x028, "TAG_BASE_HI": 0x02C,
    "RATIO": 0x030, "OFFSET_LO": 0x034, "OFFSET_HI": 0x038, "PRE": 0x03C, "POST": 0x040, "WAIT_LIMIT": 0x044,
    "DELAY_INDEX": 0x048, "DELAY_DATA": 0x04C, "IRQ_ENABLE": 0x050, "IRQ_STATUS": 0x054,
}
COUNTERS = [
    "CNT_PKT", "CNT_PKT_ROOM", "CNT_PKT_LATE", "CNT_PKT_GAP", "CNT_FRAMING", "CNT_PKT_IDLE", "CNT_TRIG",
    "CNT_TRIG_DROP", "CNT_DUMP", "CNT_VALID", "CNT_EXPIRED", "CNT_MISSING", "CNT_UNWRITTEN", "CNT_READ_ERROR",
    "CNT_WR_ERR", "CNT_RD_ERR", "CNT_CUT",
]
for _number, _name in enumerate(COUNTERS):
    ADDRESS[_name] = 0x100 + 4 * _number
NAME = {address: name for name, address in ADDRESS.items()}

# Writable registers: (mask of stored bits, condition)
WRITABLE = {
    "CTRL": (0x11, None), "EPOCH": (0xFFFF, "drained"), "F": (0x1F, "drained"),
    "DATA_BASE_LO": (0xFFFFFFFF, "drained"), "DATA_BASE_HI": (0xFFFFFFFF, "drained"),
    "TAG_BASE_LO": (0xFFFFFFF0, "drained"), "TAG_BASE_HI": (0xFFFFFFFF, "drained"),
    "RATIO": (0xFFFFFF, "idle"), "OFFSET_LO": (0xFFFFFFFF, "idle"), "OFFSET_HI": (0xFFFFFFFF, "idle"),
    "PRE": (0xFFFFFFFF, "idle"), "POST": (0xFFFFFFFF, "idle"), "WAIT_LIMIT": (0xFFFFFFFF, "idle"),
    "DELAY_INDEX": (0xFFFF, "idle"), "DELAY_DATA": (0xFFFFFF, "idle"), "IRQ_ENABLE": (0x7, None),
    "IRQ_STATUS": (0x7, None),
}
RESET = {
    "CTRL": 0, "EPOCH": 0, "F": 2, "DATA_BASE_LO": 0, "DATA_BASE_HI": 0, "TAG_BASE_LO": 0, "TAG_BASE_HI": 0,
    "RATIO": 0x100, "OFFSET_LO": 0, "OFFSET_HI": 0, "PRE": 0, "POST": 0, "WAIT_LIMIT": 0x10000, "DELAY_INDEX": 0,
    "IRQ_ENABLE": 0, "IRQ_STATUS": 0,
}

CTRL_ENABLE = 1 << 0
CTRL_CLEAR = 1 << 4
STATUS_IDLE = 1 << 0
STATUS_DRAINED = 1 << 1
STATUS_DUMP = 1 << 2
STATUS_ENABLED = 1 << 3
STATUS_WAITING = 1 << 4
IRQ_DUMP = 1 << 0
IRQ_DROP = 1 << 1
IRQ_ERROR = 1 << 2
OKAY = 0
SLVERR = 2
COUNTER_MAX = (1 << 32) - 1


def build_values(build):
    return {
        "ID": 0x5652 << 16 | (1 if build.name == "large" else 0) << 8 | 1,
        "SIZE0": build.beams | build.channels << 8 | build.samples << 24,
        "SIZE1": build.trigger_queue | build.max_packets << 8 | build.read_ahead << 16 | build.data_beats << 24,
    }


def merge_strobes(old, data, strb):
    mask = 0
    for lane in range(4):
        if strb >> lane & 1:
            mask |= 0xFF << (8 * lane)
    return (old & ~mask) | (data & mask)
