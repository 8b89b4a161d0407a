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

# Writable registers: (mask of stored bits, condition)
WRITABLE = {
    "CTRL": (0x13, None), "ACTIVE": (0x07FF000F, "idle"), "OUT_OFFSET": (0xFFFFFFFF, "idle"),
    "OUT_SHIFT": (0x1F, "idle"), "FILL": (0xFF, "idle"), "BASE_LO": (0xFFFFF000, "idle"),
    "BASE_HI": (0xFFFFFFFF, "idle"), "PLAN_INDEX": (0x000FFFFF, "idle"), "PLAN_DATA": (0x0FFFFFFF, "idle"),
    "PLAN_WINDOW": (0xFFFF, "idle"), "IRQ_ENABLE": (0x7, None), "IRQ_STATUS": (0x7, None),
}
RESET = {
    "CTRL": 0, "OUT_OFFSET": 0, "OUT_SHIFT": 0, "FILL": 0, "BASE_LO": 0, "BASE_HI": 0, "PLAN_INDEX": 0,
    "PLAN_WINDOW": 0, "IRQ_ENABLE": 0, "IRQ_STATUS": 0,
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
OKAY = 0
SLVERR = 2
COUNTER_MAX = (1 << 32) - 1


def active_word(beams, trials):
    return beams | trials << 16


def build_values(build):
    return {
        "ID": 0x4644 << 16 | (1 if build.large_build else 0) << 8 | 1,
        "SIZE0": build.beams | build.channels << 16,
        "SIZE1": build.trials | build.block << 16,
        "SIZE2": build.levels | build.subbands << 8 | build.cache_beats << 16,
        "ACTIVE": active_word(build.beams, build.trials),
    }
