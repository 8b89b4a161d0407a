"""Software view of the block: registers, bank loading and ring reading."""

from mfb_model.records import CANDIDATE_TYPE as RECORD_TYPE_CANDIDATE
from mfb_model.records import HEADER_TYPE as RECORD_TYPE_HEADER
from mfb_model.records import decode_header, record_type

RESP_OKAY = 0
RESP_SLVERR = 2
RESP_NAMES = {0: "OKAY", 1: "EXOKAY", 2: "SLVERR", 3: "DECERR"}

RECORD_BYTES = 32
WRAP_BIT = 1 << 20

# Address, access and reset value (None where the build sets it)
REGISTERS = {
    "ID": (0x000, "RO", None),
    "SIZE0": (0x004, "RO", None),
    "SIZE1": (0x008, "RO", None),
    "SIZE2": (0x00C, "RO", None),
    "CTRL": (0x010, "RW", 0),
    "STATUS": (0x014, "RO", 0x1),
    "EPOCH": (0x018, "RW", 0),
    "ACTIVE": (0x01C, "RW", None),
    "CTX_BASE_LO": (0x020, "RW", 0),
    "CTX_BASE_HI": (0x024, "RW", 0),
    "RING_BASE_LO": (0x028, "RW", 0),
    "RING_BASE_HI": (0x02C, "RW", 0),
    "RING_SIZE": (0x030, "RW", 0),
    "RING_HEAD": (0x034, "RO", 0),
    "RING_TAIL": (0x038, "RW", 0),
    "IRQ_ENABLE": (0x03C, "RW", 0),
    "IRQ_STATUS": (0x040, "W1C", 0),
    "COIN_CTRL": (0x050, "RW", 0),
    "COIN_TIME": (0x054, "RW", 16),
    "COIN_TRIAL": (0x058, "RW", 2),
    "COIN_BEAMS": (0x05C, "RW", None),
    "CNT_BLOCK": (0x100, "RO", 0),
    "CNT_GAP": (0x104, "RO", 0),
    "CNT_SHORT": (0x108, "RO", 0),
    "CNT_LONG": (0x10C, "RO", 0),
    "CNT_RANGE": (0x110, "RO", 0),
    "CNT_ORDER": (0x114, "RO", 0),
    "CNT_MISSING": (0x118, "RO", 0),
    "CNT_CTX_ERR": (0x11C, "RO", 0),
    "CNT_CTX_ABSENT": (0x120, "RO", 0),
    "CNT_CAND": (0x124, "RO", 0),
    "CNT_EARLY": (0x128, "RO", 0),
    "CNT_CARRY_FULL": (0x12C, "RO", 0),
    "CNT_FORCED": (0x130, "RO", 0),
    "CNT_DISCARD": (0x134, "RO", 0),
    "CNT_LIST": (0x138, "RO", 0),
    "CNT_LIST_DROP": (0x13C, "RO", 0),
    "CNT_CAND_DROP": (0x140, "RO", 0),
    "CNT_TRIG": (0x144, "RO", 0),
    "CNT_TRIG_DROP": (0x148, "RO", 0),
    "CNT_RING_ERR": (0x14C, "RO", 0),
    "CNT_COIN_FLAG": (0x150, "RO", 0),
    "CNT_COIN_DROP": (0x154, "RO", 0),
    "CNT_COIN_VETO": (0x158, "RO", 0),
    "CNT_COIN_PARTIAL": (0x15C, "RO", 0),
}
BANK_FIELDS = [("DET", 0x00A00), ("TRIG", 0x01400), ("LINK", 16), ("CLIPK", 3), ("SHIFT", 3), ("FLOOR", 16)]
for _bank, _base in ((0, 0x080), (1, 0x0A0)):
    for _slot, (_field, _reset) in enumerate(BANK_FIELDS):
        REGISTERS[f"{_field}{_bank}"] = (_base + 4 * _slot, "RW", _reset)

COUNTERS = [name for name in REGISTERS if name.startswith("CNT_")]
COIN_COUNTERS = [name for name in COUNTERS if name.startswith("CNT_COIN_")]

GD_BASE = 0x400
COEF_BASE = 0x800

# Status and control bits
CTRL_ENABLE = 1 << 0
CTRL_SWAP = 1 << 1
CTRL_CLEAR = 1 << 4
STATUS_IDLE = 1 << 0
STATUS_BANK = 1 << 1
STATUS_SWAP_PENDING = 1 << 2
STATUS_ENABLED = 1 << 3
COIN_OFF = 0
COIN_FLAG = 1
COIN_DROP = 2
COIN_VETO = 1 << 4
IRQ_BITS = {"list": 0, "list_drop": 1, "trig_drop": 2, "error": 3, "gap": 4, "idle": 5}


class LostRecord:
    """A ring slot whose write had an error response and whose data never landed. It equals any record."""

    def __eq__(self, other):
        return True

    def __ne__(self, other):
        return False

    __hash__ = None

    def __repr__(self):
        return "lost record"


LOST_RECORD = LostRecord()


def address_of(register):
    return REGISTERS[register][0] if isinstance(register, str) else register


def record_count(header):
    return decode_header(header)["count"]


def build_reset_values(build):
    """Reset values of the registers that depend on the build."""
    taus = len(build.taus)
    return {
        "ID": (0x4D46 << 16) | ((1 if build.name == "large" else 0) << 8) | 1,
        "SIZE0": build.beams | (build.trials << 8) | (build.levels << 24),
        "SIZE1": build.block | (build.templates << 16) | (build.taps << 24),
        "SIZE2": build.K | (build.open << 8) | (taus << 16) | (build.carry << 24),
        "ACTIVE": build.beams | (build.trials << 16),
        "COIN_BEAMS": 3 if build.name == "large" else 1,
    }


class Driver:
    def __init__(self, env, model=None, check_model=True):
        self.env = env
        self.axil = env.axil
        self.model = model
        self.check_model = check_model
        # With a feed, writes reach the model in the clock order of the ports (mfb_port_order)
        self.feed = None
        self.ring_base = 0
        self.ring_size = 0
        self.tail = 0
        self.records_seen = 0
        self.records = []
        self.lists = []
        self.partial = []
        # (cycle, records freed in all) after each tail write, which has taken effect by then
        self.tail_history = []
        self.freed = 0
        self.log = env.log

    # registers
    async def write(self, register, value, strb=0xF, mirror=True, expect=None):
        address = address_of(register)
        data = (value & 0xFFFFFFFF).to_bytes(4, "little")
        lanes = [lane for lane in range(4) if strb >> lane & 1]
        if not lanes:
            raise ValueError("a write needs at least one strobe")
        if lanes != list(range(lanes[0], lanes[-1] + 1)):
            raise ValueError("the bus master only makes contiguous strobes")
        issued = self.env.cycle
        response = await self.axil.write(address + lanes[0], data[lanes[0]:lanes[-1] + 1])
        resp = int(response.resp)
        if self.model is not None and mirror:
            if self.feed is not None:
                model_resp = await self.feed.mirror_write(address, value & 0xFFFFFFFF, strb, resp, issued)
            else:
                model_resp = self.model.write_reg(address, value & 0xFFFFFFFF, strb)
            model_resp = RESP_OKAY if model_resp == "OKAY" else RESP_SLVERR
            if self.check_model and model_resp != resp:
                self.env.error(f"write {register} = {value:#x}: block answered {RESP_NAMES[resp]}, "
                               f"model {RESP_NAMES[model_resp]}")
        if expect is not None and resp != expect:
            self.env.error(f"write {register} = {value:#x}: answered {RESP_NAMES[resp]}, "
                           f"expected {RESP_NAMES[expect]}")
        return resp

    async def read(self, register, expect=None):
        address = address_of(register)
        response = await self.axil.read(address, 4)
        value = int.from_bytes(response.data, "little")
        resp = int(response.resp)
        if expect is not None and resp != expect:
            self.env.error(f"read {register}: answered {RESP_NAMES[resp]}, expected {RESP_NAMES[expect]}")
        return value, resp

    async def read_value(self, register):
        value, resp = await self.read(register, expect=RESP_OKAY)
        return value

    async def counters(self):
        values = {}
        for name in COUNTERS:
            values[name] = await self.read_value(name)
        return values

    # setup
    async def load_coefficients(self, coefficients, group_delays, mirror=True):
        """Write one bank through the window, which always addresses the inactive bank."""
        for k, taps in enumerate(coefficients):
            await self.write(GD_BASE + 4 * k, group_delays[k] & 0x1FF, mirror=mirror, expect=RESP_OKAY)
            for j, value in enumerate(taps):
                await self.write(COEF_BASE + 4 * (32 * k + j), value & 0xFFF, mirror=mirror, expect=RESP_OKAY)

    async def load_thresholds(self, bank, values, mirror=True):
        for name, value in values.items():
            await self.write(f"{name}{bank}", value, mirror=mirror, expect=RESP_OKAY)

    async def configure(self, ctx_base, ring_base, ring_size, beams, trials, epoch=0, irq_enable=0x3F):
        await self.write("CTX_BASE_LO", ctx_base & 0xFFFFFFFF, expect=RESP_OKAY)
        await self.write("CTX_BASE_HI", ctx_base >> 32, expect=RESP_OKAY)
        await self.write("RING_BASE_LO", ring_base & 0xFFFFFFFF, expect=RESP_OKAY)
        await self.write("RING_BASE_HI", ring_base >> 32, expect=RESP_OKAY)
        await self.write("RING_SIZE", ring_size, expect=RESP_OKAY)
        await self.write("ACTIVE", beams | (trials << 16), expect=RESP_OKAY)
        await self.write("EPOCH", epoch, expect=RESP_OKAY)
        await self.write("IRQ_ENABLE", irq_enable, expect=RESP_OKAY)
        self.ring_base = ring_base
        self.ring_size = ring_size
        self.tail = 0
        self.records_seen = 0
        self.tail_history = []
        self.freed = 0
        self.env.ring_monitor.base = ring_base
        self.env.ring_monitor.size = ring_size
        self.env.ring_monitor.landed_records = 0

    async def swap_banks(self, enabled=False, mirror=True):
        return await self.write("CTRL", (CTRL_ENABLE if enabled else 0) | CTRL_SWAP, mirror=mirror,
                                expect=RESP_OKAY)

    async def enable(self):
        await self.write("CTRL", CTRL_ENABLE, expect=RESP_OKAY)

    async def disable_and_wait_idle(self, limit=400000, poll=64):
        await self.write("CTRL", 0, expect=RESP_OKAY)
        for _ in range(0, limit, poll):
            await self.env.wait_cycles(poll)
            await self.drain_ring()
            status = await self.read_value("STATUS")
            if status & STATUS_IDLE:
                await self.drain_ring()
                return status
        raise AssertionError(f"STATUS.idle did not rise within {limit} cycles of clearing enable")

    # ring
    def fill(self, head, tail):
        wraps_differ = (head ^ tail) & WRAP_BIT
        return (head & (WRAP_BIT - 1)) - (tail & (WRAP_BIT - 1)) + (self.ring_size if wraps_differ else 0)

    async def drain_ring(self, move_tail=True):
        """Read every record between tail and head and hand the tail back."""
        if self.ring_size == 0:
            return 0
        head = await self.read_value("RING_HEAD")
        fill = self.fill(head, self.tail)
        if not 0 <= fill <= self.ring_size:
            self.env.error(f"ring fill {fill} exceeds its size {self.ring_size} (head {head:#x}, tail {self.tail:#x})")
            return 0
        self.records_seen += fill
        landed = self.env.ring_monitor.landed_records
        if self.records_seen > landed:
            self.env.error(f"the head shows {self.records_seen} records, only {landed} have their write response")
        for step in range(fill):
            position = ((self.tail & (WRAP_BIT - 1)) + step) % self.ring_size
            address = self.ring_base + RECORD_BYTES * position
            if address in self.env.ring_mem.unwritten:
                self._take_record(LOST_RECORD)
                continue
            raw = self.env.ring_mem.read(address, RECORD_BYTES)
            self._take_record(int.from_bytes(raw, "little"))
        if fill and move_tail:
            new_tail = self.advance(self.tail, fill)
            resp = await self.write("RING_TAIL", new_tail, mirror=False, expect=RESP_OKAY)
            self.tail = new_tail
            if resp == RESP_OKAY:
                self.freed += fill
                self.tail_history.append((self.env.cycle, self.freed))
        return fill

    def freed_by(self, cycle):
        """Records that tail writes had certainly freed by the cycle."""
        freed = 0
        for written, total in self.tail_history:
            if written > cycle:
                break
            freed = total
        return freed

    def advance(self, index, count):
        position = (index & (WRAP_BIT - 1)) + count
        wrap = index & WRAP_BIT
        while position >= self.ring_size:
            position -= self.ring_size
            wrap ^= WRAP_BIT
        return wrap | position

    def _take_record(self, record):
        self.records.append(record)
        if record is LOST_RECORD:
            if self.partial:
                self.partial.append(record)
                self._end_list()
            else:
                self.env.error("a lost ring record stands where a list header belongs")
            return
        kind = record_type(record)
        if kind == RECORD_TYPE_HEADER:
            if self.partial:
                self.env.error(f"list header after a list short of {record_count(self.partial[0]) + 1 - len(self.partial)}"
                               " candidate records")
            self.partial = [record]
        elif kind == RECORD_TYPE_CANDIDATE and self.partial:
            self.partial.append(record)
        else:
            self.env.error(f"ring record of type {kind:#x} outside a list: {record:#066x}")
            return
        self._end_list()

    def _end_list(self):
        if len(self.partial) == record_count(self.partial[0]) + 1:
            self.lists.append(self.partial)
            self.partial = []
