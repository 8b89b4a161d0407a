"""Register addresses, fields and reset values."""

ADDRESS = {
    "ID": 0x000,
    "SIZE0": 0x004,
    "SIZE1": 0x008,
    "SIZE2": 0x00C,
    "CTRL": 0x010,
    "STATUS": 0x014,
    "EPOCH": 0x018,
    "ACTIVE": 0x01C,
    "CTX_BASE_LO": 0x020,
    "CTX_BASE_HI": 0x024,
    "RING_BASE_LO": 0x028,
    "RING_BASE_HI": 0x02C,
    "RING_SIZE": 0x030,
    "RING_HEAD": 0x034,
    "RING_TAIL": 0x038,
    "IRQ_ENABLE": 0x03C,
    "IRQ_STATUS": 0x040,
    "COIN_CTRL": 0x050,
    "COIN_TIME": 0x054,
    "COIN_TRIAL": 0x058,
    "COIN_BEAMS": 0x05C,
}

THRESHOLD_FIELDS = (
    # name, offset in the bank, width, reset
    ("DET", 0x00, 20, 0x00A00),
    ("TRIG", 0x04, 20, 0x01400),
    ("LINK", 0x08, 16, 16),
    ("CLIPK", 0x0C, 4, 3),
    ("SHIFT", 0x10, 4, 3),
    ("FLOOR", 0x14, 16, 16),
)
THRESHOLD_BANK_BASE = (0x080, 0x0A0)

for _bank, _base in enumerate(THRESHOLD_BANK_BASE):
    for _name, _offset, _width, _reset in THRESHOLD_FIELDS:
        ADDRESS[f"{_name}{_bank}"] = _base + _offset

COUNTERS = (
    "CNT_BLOCK",
    "CNT_GAP",
    "CNT_SHORT",
    "CNT_LONG",
    "CNT_RANGE",
    "CNT_ORDER",
    "CNT_MISSING",
    "CNT_CTX_ERR",
    "CNT_CTX_ABSENT",
    "CNT_CAND",
    "CNT_EARLY",
    "CNT_CARRY_FULL",
    "CNT_FORCED",
    "CNT_DISCARD",
    "CNT_LIST",
    "CNT_LIST_DROP",
    "CNT_CAND_DROP",
    "CNT_TRIG",
    "CNT_TRIG_DROP",
    "CNT_RING_ERR",
    "CNT_COIN_FLAG",
    "CNT_COIN_DROP",
    "CNT_COIN_VETO",
    "CNT_COIN_PARTIAL",
)
for _number, _name in enumerate(COUNTERS):
    ADDRESS[_name] = 0x100 + 4 * _number

# Counters whose value depends on the ring fill, the trigger FIFO or bus responses. The model
# counts as if every list fitted, every trigger was taken and no bus error happened. The
# coincidence counters are exact, because a vetoed trigger never reaches the FIFO.
TIMING_DEPENDENT = ("CNT_LIST", "CNT_LIST_DROP", "CNT_CAND_DROP", "CNT_TRIG", "CNT_TRIG_DROP",
                    "CNT_RING_ERR", "RING_HEAD", "IRQ_STATUS")

GD_BASE = 0x400
COEF_BASE = 0x800
COEF_ROW = 32

CTRL_ENABLE = 1 << 0
CTRL_SWAP = 1 << 1
CTRL_CLEAR = 1 << 4

STATUS_IDLE = 1 << 0
STATUS_BANK = 1 << 1
STATUS_PENDING = 1 << 2
STATUS_ENABLED = 1 << 3

IRQ_LIST = 1 << 0
IRQ_LIST_DROP = 1 << 1
IRQ_TRIG_DROP = 1 << 2
IRQ_ERROR = 1 << 3
IRQ_GAP = 1 << 4
IRQ_IDLE = 1 << 5
IRQ_MASK = 0x3F

COIN_MODE_OFF = 0
COIN_MODE_FLAG = 1
COIN_MODE_DROP = 2
COIN_MODE_MASK = 0x3
COIN_VETO = 1 << 4
COIN_TIME_RESET = 16
COIN_TIME_MASK = 0xFFFF
COIN_TRIAL_RESET = 2
COIN_TRIAL_MASK = 0x3FF
COIN_BEAMS_MASK = 0xF

RING_INDEX_MASK = (1 << 20) - 1
RING_WRAP = 1 << 20
RING_MASK = (1 << 21) - 1

COUNTER_MAX = (1 << 32) - 1


def strobe_mask(strb):
    return sum(0xFF << (8 * byte) for byte in range(4) if strb >> byte & 1)


def gd_address(template):
    return GD_BASE + 4 * template


def coef_address(template, tap):
    return COEF_BASE + 4 * (COEF_ROW * template + tap)
