"""Register writes, input beats and ring lists handed to the model in the clock order seen at the ports."""

from collections import deque
from dataclasses import dataclass

from mfb_driver import RECORD_BYTES, RECORD_TYPE_HEADER, record_count, record_type
from mfb_handles import reader

# A swap stops pending at most this many clocks after the last write response of the old bank's list. A bank
# write accepted within them may go either way, and there the model follows the block's answer.
SWAP_SETTLE_CLOCKS = 8

HEADER_BANK_BIT = 131
REGISTER_ADDRESS_MASK = 0xFFC
THRESHOLD_BANKS = range(0x080, 0x0B8)
WINDOW_START = 0x400
NEVER = float("inf")


@dataclass
class AxilTransfer:
    """Clocks of one register access: accepted (address and, for a write, data taken), response first offered
    and response taken."""
    address: int
    accepted: int
    offered: int
    taken: int
    resp: int
    data: int = 0
    strb: int = 0
    claimed: bool = False


class AxilMonitor:
    """Every register write and read as the port saw it, in order."""

    def __init__(self, dut, ticker):
        self.dut = dut
        self.writes = []
        self.reads = []
        self._aw = deque()
        self._w = deque()
        self._ar = deque()
        self._b_offered = None
        self._r_offered = None
        self.port = {name: reader(getattr(dut, f"s_axil_{name}"))
                     for name in ("awvalid", "awready", "awaddr", "wvalid", "wready", "wdata", "wstrb", "arvalid",
                                  "arready", "araddr", "bvalid", "bready", "bresp", "rvalid", "rready", "rresp",
                                  "rdata")}
        ticker.add(self.step)

    def step(self, cycle, in_reset):
        port = self.port
        if in_reset:
            self._aw.clear()
            self._w.clear()
            self._ar.clear()
            self._b_offered = None
            self._r_offered = None
            return
        if port["awvalid"]() and port["awready"]():
            self._aw.append((cycle, port["awaddr"]()))
        if port["wvalid"]() and port["wready"]():
            self._w.append((cycle, port["wdata"](), port["wstrb"]()))
        if port["arvalid"]() and port["arready"]():
            self._ar.append((cycle, port["araddr"]()))

        if port["bvalid"]():
            if self._b_offered is None:
                self._b_offered = cycle
            if port["bready"]() and self._aw and self._w:
                aw_cycle, address = self._aw.popleft()
                w_cycle, data, strb = self._w.popleft()
                self.writes.append(AxilTransfer(address, max(aw_cycle, w_cycle), self._b_offered, cycle,
                                                port["bresp"](), data, strb))
                self._b_offered = None
        if port["rvalid"]():
            if self._r_offered is None:
                self._r_offered = cycle
            if port["rready"]() and self._ar:
                ar_cycle, address = self._ar.popleft()
                self.reads.append(AxilTransfer(address, ar_cycle, self._r_offered, cycle,
                                               port["rresp"](), port["rdata"]()))
                self._r_offered = None

    @staticmethod
    def _find(transfers, address, since):
        for transfer in reversed(transfers):
            if transfer.taken < since:
                return None
            if not transfer.claimed and transfer.address & REGISTER_ADDRESS_MASK == address & REGISTER_ADDRESS_MASK:
                transfer.claimed = True
                return transfer
        return None

    async def _wait_for(self, env, transfers, address, since):
        # The bus model may see the response a step before our own monitor does
        for _ in range(4):
            transfer = self._find(transfers, address, since)
            if transfer is not None:
                return transfer
            await env.wait_cycles(1)
        raise AssertionError(f"the register monitor never saw the access to {address:#05x} of cycle {since} on")

    async def write_of(self, env, address, since):
        """The write to the address whose response was taken at or after the clock since."""
        return await self._wait_for(env, self.writes, address, since)

    async def read_of(self, env, address, since):
        return await self._wait_for(env, self.reads, address, since)


class RingListMonitor:
    """Lists whose every record has its write response, each with the clock of the last response.

    Every record is a burst of its own and the ring has one ID, so responses come in record order and a list is a
    header record followed by its count of candidate records.
    """

    def __init__(self, dut, ticker, memory):
        self.dut = dut
        self.memory = memory
        self.lists = []
        self._addresses = deque()
        self._header = None
        self._remaining = 0
        self.port = {name: reader(getattr(dut, f"m_axi_ring_{name}"))
                     for name in ("awvalid", "awready", "awaddr", "bvalid", "bready")}
        ticker.add(self.step)

    def step(self, cycle, in_reset):
        port = self.port
        if in_reset:
            self._addresses.clear()
            self._header = None
            self._remaining = 0
            return
        if port["awvalid"]() and port["awready"]():
            self._addresses.append(port["awaddr"]())
        if not (port["bvalid"]() and port["bready"]()) or not self._addresses:
            return
        address = self._addresses.popleft()
        if self._header is None:
            record = int.from_bytes(self.memory.read(address, RECORD_BYTES), "little")
            if record_type(record) != RECORD_TYPE_HEADER:
                return
            self._header = record
            self._remaining = record_count(record)
        else:
            self._remaining -= 1
        if self._remaining == 0:
            self.lists.append((cycle, self._header))
            self._header = None


def monitors_of(env):
    """One register and one ring monitor per environment, shared by every feed."""
    if not hasattr(env, "port_order_monitors"):
        env.port_order_monitors = (AxilMonitor(env.dut, env.ticker),
                                   RingListMonitor(env.dut, env.ticker, env.ring_mem))
    return env.port_order_monitors


def is_bank_write(address):
    address &= REGISTER_ADDRESS_MASK
    return address in THRESHOLD_BANKS or address >= WINDOW_START


class PortOrderFeed:
    """Hands the model what the ports saw, in clock order.

    A register write reaches the model in the clock in which its response is first offered, after the beats
    accepted in earlier clocks and before those accepted in that clock or later. A list counts as out for a write
    accepted after the clock of the list's last write response. A bench that hands the model its beats when they
    are queued, as the older tests do, queues none here, and only its writes and lists are ordered.
    """

    def __init__(self, env, model):
        self.env = env
        self.model = model
        self.axil, self.ring = monitors_of(env)
        self.beats = deque()
        self.list_start = len(self.ring.lists)
        self.lists_matched = 0
        self.model_position = 0
        self.last_transfer = None

    def queue(self, first_number, beats):
        for offset, beat in enumerate(beats):
            self.beats.append((first_number + offset, beat))

    def sync(self, beats_before=NEVER, lists_before=NEVER):
        """Give the model every beat accepted before beats_before and every list out before lists_before."""
        accepted = self.env.stream_monitor.accepted
        while self.beats:
            number, (tdata, tuser, tlast) = self.beats[0]
            if number >= len(accepted) or accepted[number] >= beats_before:
                break
            self.beats.popleft()
            self.model.push_beat(tdata, tuser, bool(tlast))
        self._lists_out(lists_before)

    def _lists_out(self, before):
        lists = self.ring.lists
        model_lists = self.model.lists
        while self.list_start + self.lists_matched < len(lists):
            cycle, header = lists[self.list_start + self.lists_matched]
            if cycle >= before:
                return
            match = next((number for number in range(self.model_position, len(model_lists))
                          if model_lists[number][0] == header), None)
            if match is None:
                return
            # Lists of the model skipped on the way were dropped before this one was written
            for number in range(self.model_position, match + 1):
                self.model.list_out(number)
            self.model_position = match + 1
            self.lists_matched += 1

    def list_cycles(self):
        """(clock of the last write response, header) of every list written since the feed started."""
        return self.ring.lists[self.list_start:]

    async def mirror_write(self, address, value, strb, resp, since):
        """Apply a register write to the model at its own clocks and return the model's answer."""
        transfer = await self.axil.write_of(self.env, address, since)
        self.last_transfer = transfer
        self.sync(beats_before=transfer.offered, lists_before=transfer.accepted - SWAP_SETTLE_CLOCKS)
        pending_before = self.model.swap_pending
        self.sync(beats_before=transfer.offered, lists_before=transfer.accepted)
        if is_bank_write(address) and pending_before != self.model.swap_pending:
            # Inside the settling clocks the model takes the block's answer, and a refused write changes nothing
            self.env.log.info("bank write to %#05x accepted at cycle %d, %d clocks after the old bank's last list, "
                              "answered %d", address, transfer.accepted, transfer.accepted - self.last_list_cycle(),
                              resp)
            if resp:
                return "SLVERR"
        return self.model.write_reg(address, value, strb)

    def last_list_cycle(self):
        lists = self.list_cycles()
        return lists[self.lists_matched - 1][0] if self.lists_matched else 0
