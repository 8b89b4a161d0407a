"""Register map of the front end and the access rules that do not depend on the rest of the block."""

ADDRESS = {
    "ID": 0x000, "SIZE0": 0x004, "SIZE1": 0x008, "SIZE2": 0x00C, "CTRL": 0x010, "STATUS": 0x014, "ACTIVE": 0x018,
    "OUT_OFFSET": 0x01C, "OUT_SHIFT": 0x020, "FILL": 0x024, "BASE_LO": 0x028, "BASE_HI": 0x02C,
    "PLAN_INDEX": 0x030, "PLAN_DATA": 0x034, "PLAN_WINDOW": 0x038, "IRQ_ENABLE": 0x060, "IRQ_STATUS": 0x064,
}
PLAN_ROWS = 0x040
MASK_WINDOW = 0x400
COUNTERS = [
    "CNT_SPECTRA", "CNT_RESTART", "CNT_GAP", "CNT_SHORT", "CNT_LONG", "CNT_RANGE", "CNT_DISCARD", "CNT_OVERFLOW",
    "CNT_SETS", "CNT_DROP_RESTART", "CNT_DROP_SWAP", "CNT_DROP_OVERTAKE", "CNT_DROP_ERROR", "CNT_DROP_DISABLE",
    "CNT_SATURATE", "CNT_PLAN_ERR", "CNT_AXI_WERR", "CNT_AXI_RERR",
]
for _number, _name in enumerate(COUNTERS):
    ADDRESS[_name] = 0x100 + 4 * _number
NAME = {address: name for name, address in ADDRESS.items()}

READ_ONLY = {"ID", "SIZE0", "SIZE1", "SIZE2", "STATUS"} | set(COUNTERS)
IDLE_ONLY = {"ACTIVE", "OUT_OFFSET", "OUT_SHIFT", "FILL", "BASE_LO", "BASE_HI", "PLAN_INDEX", "PLAN_DATA",
             "PLAN_WINDOW"}
# Stored bits of the read-write registers
MASKS = {
    "ACTIVE": 0x07FF000F, "OUT_OFFSET": 0xFFFFFF, "OUT_SHIFT": 0x1F, "FILL": 0xFF, "BASE_LO": 0xFFFFF000,
    "BASE_HI": 0xFFFFFFFF, "PLAN_INDEX": 0x000F_FFFF, "PLAN_WINDOW": 0xFFFF, "IRQ_ENABLE": 0x3F, "IRQ_STATUS": 0x3F,
}
RESET = {
    "OUT_OFFSET": 0, "OUT_SHIFT": 0, "FILL": 0, "BASE_LO": 0, "BASE_HI": 0, "PLAN_INDEX": 0, "PLAN_WINDOW": 0,
    "IRQ_ENABLE": 0, "IRQ_STATUS": 0,
}

CTRL_ENABLE = 1 << 0
CTRL_SWAP = 1 << 1
CTRL_CLEAR = 1 << 4
STATUS_IDLE = 1 << 0
STATUS_BANK = 1 << 1
STATUS_SWAP = 1 << 2
STATUS_ENABLED = 1 << 3
STATUS_PLAN = 1 << 4
STATUS_WERR = 1 << 5
STATUS_RERR = 1 << 6
IRQ_PLAN = 1 << 0
IRQ_WERR = 1 << 1
IRQ_RERR = 1 << 2
IRQ_DROP = 1 << 3
IRQ_OVERFLOW = 1 << 4
IRQ_IDLE = 1 << 5
OKAY = 0
SLVERR = 2
COUNTER_MAX = (1 << 32) - 1


def active_word(beams, trials):
    return beams | trials << 16


def build_values(build):
    return {
        "ID": 0x4644 << 16 | (1 if build.large_build else 0) << 8 | 1,
        "SIZE0": build.beams | build.channels << 8,
        "SIZE1": build.trials | build.block << 16,
        "SIZE2": build.levels | build.subbands << 8 | build.cache_beats << 16,
        "ACTIVE": active_word(build.beams, build.trials),
    }


def merge_strobes(old, data, strobe):
    mask = 0
    for lane in range(4):
        if strobe >> lane & 1:
            mask |= 0xFF << (8 * lane)
    return (old & ~mask) | (data & mask)
