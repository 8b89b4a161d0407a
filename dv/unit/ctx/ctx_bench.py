"""Context manager environment: AXI memory, header source, scheduler, fake units and scoreboard."""

import random
from collections import deque

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, RisingEdge, Timer
from cocotbext.axi import AxiBus, AxiRam
from mfb_model.records import (CONTEXT_FRAME_FIELDS, CONTEXT_MAGIC, context_frame, context_time, decode_context_frame,
                               decode_context_time, replace)

# Small build and record layout from the interface specification
TRIALS = 16
BLOCK = 256
BEATS = 64
BEAT_BYTES = 16
RECORD_BYTES = 1024
# The passing tests go at most about 1,600 cycles without a handshake, so a hang fails after 5,000
WATCHDOG_CYCLES = 5000
MAGIC = CONTEXT_MAGIC
MASK16 = (1 << 16) - 1
MASK64 = (1 << 64) - 1
MASK128 = (1 << 128) - 1

DESC_BEAM_LSB = 0
DESC_TRIAL_LSB = 3
DESC_INDEX_LSB = 13
DESC_VERDICT_LSB = 77
DESC_W = 83

VERDICT_CONT = 0
VERDICT_GAP = 1
VERDICT_SEED = 2

UNITS = ("norm", "fir", "peak", "time")
UNIT_BEATS = {
    "time": range(1, 2),
    "norm": range(2, 8),
    "fir": range(8, 32),
    "peak": range(32, 56),
}
OWNER = {beat: unit for unit, beats in UNIT_BEATS.items() for beat in beats}

# Clocks from the end of a series to the retire pulses of the units other than the normalizer
RETIRE_DELAY = {"fir": (1, 30), "peak": (1, 40), "time": (1, 40)}

# The one beat of a record that an injected read error hits
ERROR_BEAT = 5

# Check word in the last beat
MASK32 = (1 << 32) - 1
CRC_POLY = 0x04C11DB7
CRC_INIT = 0xFFFFFFFF


def series_number(beam, trial):
    return beam * TRIALS + trial


def make_desc(beam, trial, index, extra):
    desc = (beam << DESC_BEAM_LSB) | (trial << DESC_TRIAL_LSB) | ((index & MASK64) << DESC_INDEX_LSB)
    return desc | (extra << (DESC_VERDICT_LSB + 2))


def with_verdict(desc, verdict):
    return (desc & ~(3 << DESC_VERDICT_LSB)) | (verdict << DESC_VERDICT_LSB)


def frame_word(series, epoch, seq, with_epoch):
    return context_frame(series=series, sequence=seq, epoch=epoch if with_epoch else 0)


def crc32_mpeg2(data, crc=CRC_INIT):
    """CRC-32/MPEG-2: bytes in order, most significant bit first, no reflection, no final XOR."""
    for byte in data:
        crc ^= byte << 24
        for _ in range(8):
            crc = ((crc << 1) ^ CRC_POLY) if crc & 0x8000_0000 else crc << 1
            crc &= MASK32
    return crc


assert crc32_mpeg2(b"123456789") == 0x0376E6E7


def record_check(beats):
    """Check word of a record: the CRC of beats 0 to 62 in address order (byte b of a beat is bits 8b+7:8b)."""
    return crc32_mpeg2(b"".join(beat.to_bytes(BEAT_BYTES, "little") for beat in beats[:BEATS - 1]))


def stored_check(beats):
    return decode_context_frame(beats[BEATS - 1])["check"]


def seal(beats):
    """Write the check word of beats 0 to 62 into beat 63, in place."""
    beats[BEATS - 1] = replace(CONTEXT_FRAME_FIELDS, beats[BEATS - 1], check=record_check(beats))
    return beats


def record_present(beats, series, epoch):
    """Presence rule of the specification, without the error responses."""
    first = decode_context_frame(beats[0])
    last = decode_context_frame(beats[BEATS - 1])
    return first["magic"] == MAGIC and last["magic"] == MAGIC \
        and first["series"] == series and last["series"] == series \
        and first["epoch"] == epoch \
        and first["sequence"] == last["sequence"] \
        and stored_check(beats) == record_check(beats)


def unit_result(unit, beat, old, series, index, verdict):
    """What a fake unit leaves in its bank after a block, chained through its loaded state."""
    if unit == "time":
        return context_time(expected=index + BLOCK, continuous=1)
    base = 0 if verdict == VERDICT_SEED else old
    mixed = (base * 0x9E3779B97F4A7C15 + series * 0x1000193 + index * 31 + beat * 0x10001 + len(unit)) & MASK128
    return mixed ^ (mixed >> 61)


class Series:
    def __init__(self, beam, trial, index):
        self.beam = beam
        self.trial = trial
        self.number = series_number(beam, trial)
        self.index = index


class CtxBench:
    def __init__(self, dut, seed=1, epoch=0x5A17, base=0x0000_0001_FFFF_8000):
        self.dut = dut
        self.random = random.Random(seed)
        self.epoch = epoch
        self.base = base
        self.errors = []

        # memory behaviour
        self.ram = AxiRam(AxiBus.from_prefix(dut, "m_axi_ctx"), dut.clk, dut.rst_n,
                          reset_active_level=False, size=2 ** 20)
        self.read_error_addresses = set()
        self.write_error_addresses = set()
        self._wrap_memory()

        # stimulus settings
        self.series_length = (60, 200)
        self.norm_tail = (10, 80)
        self.header_gap = (0, 0)
        self.ser_stall = 0.0

        # header source
        self.headers = deque()
        self.hdr_current = None
        self.hdr_taken = False
        self.hdr_wait = 0
        self.sent_descs = []

        # scheduler and units
        self.sched_busy = 0
        self.retire_events = []
        self.verdict_events = []
        self.banks = {unit: [dict(), dict()] for unit in UNITS}
        self.loaded = [dict(), dict()]
        self.running = [None, None]
        self.given_verdict = [None, None]
        self.wb_request = None

        # scoreboard
        self.expected_records = {}
        self.pending_writes = {}
        self.aw_queue = deque()
        self.fetched = {}
        self.acked = {}
        self.started = []
        self.written = []
        self.fetch_order = deque()
        self.absent_expected = 0
        self.error_expected = 0
        self.absent_seen = 0
        self.error_seen = 0
        self.loads = []
        self.w_beats = []
        self.w_checked = 0
        self.strict = True
        self.in_reset = False
        self.cycle = 0
        self.last_progress = 0

    # memory with error injection
    def _wrap_memory(self):
        read_if = self.ram.read_if
        write_if = self.ram.write_if
        original_read = read_if._read
        original_write = write_if._write

        async def read(address, length):
            record = (address & ~(RECORD_BYTES - 1)) & MASK64
            if record in self.read_error_addresses and address - record == ERROR_BEAT * BEAT_BYTES:
                raise IOError("injected read error")
            return await original_read(address, length)

        async def write(address, data):
            if (address & ~(RECORD_BYTES - 1)) & MASK64 in self.write_error_addresses:
                raise IOError("injected write error")
            return await original_write(address, data)

        read_if._read = read
        write_if._write = write

    def record_address(self, series):
        return (self.base + series * RECORD_BYTES) & MASK64

    def ram_address(self, series):
        return self.record_address(series) % self.ram.size

    def read_record(self, series):
        raw = self.ram.read(self.ram_address(series), RECORD_BYTES)
        return [int.from_bytes(raw[i * BEAT_BYTES:(i + 1) * BEAT_BYTES], "little") for i in range(BEATS)]

    def write_record(self, series, beats):
        raw = b"".join(beat.to_bytes(BEAT_BYTES, "little") for beat in beats)
        self.ram.write(self.ram_address(series), raw)

    def good_record(self, series, seq, fill):
        beats = [0] * BEATS
        for beat in OWNER:
            beats[beat] = fill(beat)
        beats[0] = frame_word(series, self.epoch, seq, True)
        beats[BEATS - 1] = frame_word(series, self.epoch, seq, False)
        return seal(beats)

    def set_pauses(self, read=0.0, read_address=0.0, write=0.0, write_address=0.0, response=0.0, hold=(1, 1)):
        def pauses(probability):
            while True:
                if self.random.random() < probability:
                    for _ in range(self.random.randint(*hold)):
                        yield 1
                else:
                    yield 0

        self.ram.read_if.r_channel.set_pause_generator(pauses(read))
        self.ram.read_if.ar_channel.set_pause_generator(pauses(read_address))
        self.ram.write_if.w_channel.set_pause_generator(pauses(write))
        self.ram.write_if.aw_channel.set_pause_generator(pauses(write_address))
        self.ram.write_if.b_channel.set_pause_generator(pauses(response))

    def check(self, condition, message):
        if not condition:
            self.errors.append(f"cycle {self.cycle}: {message}")

    # start-up
    async def start(self, reset_cycles=5):
        dut = self.dut
        # an edge on rst_n, so the asynchronous reset acts before the first clock edge
        dut.clk.value = 0
        dut.rst_n.value = 1
        await Timer(1, unit="ns")
        dut.rst_n.value = 0
        await Timer(1, unit="ns")
        Clock(dut.clk, 10, unit="ns").start()
        dut.regs_ctx_base.value = self.base
        dut.regs_epoch.value = self.epoch
        self._drive_idle()
        for _ in range(reset_cycles):
            await RisingEdge(dut.clk)
        dut.rst_n.value = 1
        cocotb.start_soon(self._run())

    def _drive_idle(self):
        dut = self.dut
        dut.ingest_hdr_valid.value = 0
        dut.ingest_hdr_desc.value = 0
        dut.ingest_hdr_first.value = 0
        dut.time_verdict_valid.value = 0
        dut.time_verdict.value = 0
        dut.ctx_ser_ready.value = 0
        for unit in UNITS:
            getattr(dut, f"{unit}_retire_valid").value = 0
            getattr(dut, f"{unit}_retire_bank").value = 0
            getattr(dut, f"{unit}_wb_data").value = 0

    def queue_blocks(self, series_list, blocks, first_flag=False):
        """Headers in stream order: every series once per block period."""
        for block in range(blocks):
            for series in series_list:
                extra = self.random.getrandbits(DESC_W - DESC_VERDICT_LSB - 2)
                desc = make_desc(series.beam, series.trial, series.index, extra)
                self.headers.append((series, series.index, desc, first_flag and block == 0))
                series.index = (series.index + BLOCK) & MASK64

    async def reset(self, cycles=4):
        """Block reset in mid-traffic, with the memory port reset alongside."""
        dut = self.dut
        await FallingEdge(dut.clk)
        dut.rst_n.value = 0
        self.in_reset = True
        self.strict = False
        for _ in range(cycles):
            await FallingEdge(dut.clk)
            self._check_quiet()
        dut.rst_n.value = 1
        self.in_reset = False

        # nothing survives but memory
        self.hdr_current = None
        self.sched_busy = 0
        self.retire_events = []
        self.verdict_events = []
        self.running = [None, None]
        self.given_verdict = [None, None]
        self.wb_request = None
        self.loaded = [dict(), dict()]
        self.pending_writes = {}
        self.aw_queue.clear()
        self.w_beats = []
        self.fetch_order.clear()
        self.sent_descs = []
        self.hdr_taken = False
        for series in list(self.fetched):
            self.acked[series] = self.fetched[series]
        self._drive_idle()

    def _check_quiet(self):
        dut = self.dut
        for name in ("m_axi_ctx_arvalid", "m_axi_ctx_awvalid", "m_axi_ctx_wvalid", "m_axi_ctx_rready",
                     "m_axi_ctx_bready", "ingest_hdr_ready", "ctx_ser_valid", "ctx_ld_valid",
                     "ctx_chk_valid", "ctx_wb_valid"):
            self.check(int(getattr(dut, name).value) == 0, f"{name} high during reset")

    # one pass per clock, between rising edges
    async def _run(self):
        dut = self.dut
        while True:
            await FallingEdge(dut.clk)
            self.cycle += 1
            if self.in_reset:
                continue
            self._sample_axi()
            self._load_bus()
            self._verdicts()
            self._writeback_bus()
            self._scheduler()
            self._retires()
            self._headers()
            self._counters()

    def _sample_axi(self):
        dut = self.dut
        for prefix in ("ar", "r", "aw", "w", "b"):
            if int(getattr(dut, f"m_axi_ctx_{prefix}valid").value) and int(getattr(dut, f"m_axi_ctx_{prefix}ready").value):
                self.last_progress = self.cycle
        if int(dut.m_axi_ctx_arvalid.value) and int(dut.m_axi_ctx_arready.value):
            address = int(dut.m_axi_ctx_araddr.value)
            self.check(int(dut.m_axi_ctx_arlen.value) == BEATS - 1, "read burst length")
            self.check(int(dut.m_axi_ctx_arsize.value) == 4, "read beat size")
            self.check(int(dut.m_axi_ctx_arburst.value) == 1, "read burst type")
            self.check((address - self.base) % RECORD_BYTES == 0, f"read address {address:#x} not a record")
            series = ((address - self.base) & MASK64) // RECORD_BYTES
            # ordering: every earlier block of this series written and answered
            self.check(self.fetched.get(series, 0) == self.acked.get(series, 0),
                       f"fetch of series {series} before its writeback was answered")
            self.fetched[series] = self.fetched.get(series, 0) + 1
            self.fetch_order.append(series)
        if int(dut.m_axi_ctx_awvalid.value) and int(dut.m_axi_ctx_awready.value):
            address = int(dut.m_axi_ctx_awaddr.value)
            self.check(int(dut.m_axi_ctx_awlen.value) == BEATS - 1, "write burst length")
            self.check(int(dut.m_axi_ctx_awsize.value) == 4, "write beat size")
            self.check((address - self.base) % RECORD_BYTES == 0, f"write address {address:#x} not a record")
            self.aw_queue.append(((address - self.base) & MASK64) // RECORD_BYTES)
        if int(dut.m_axi_ctx_wvalid.value) and int(dut.m_axi_ctx_wready.value):
            self.check(int(dut.m_axi_ctx_wstrb.value) == 0xFFFF, "write strobes")
            self.w_beats.append(int(dut.m_axi_ctx_wdata.value))
            if int(dut.m_axi_ctx_wlast.value):
                beats, self.w_beats = self.w_beats, []
                self.check(len(beats) == BEATS, f"write burst of {len(beats)} beats")
                if len(beats) == BEATS:
                    self.check(stored_check(beats) == record_check(beats),
                               f"written check word {stored_check(beats):#010x}, "
                               f"CRC of the written beats {record_check(beats):#010x}")
                    self.w_checked += 1
        if int(dut.m_axi_ctx_bvalid.value) and int(dut.m_axi_ctx_bready.value):
            if not self.aw_queue:
                self.check(False, "write response with no write outstanding")
                return
            series = self.aw_queue.popleft()
            error = int(dut.m_axi_ctx_bresp.value) & 2
            if error:
                self.error_expected += 1
            expected = self.pending_writes.pop(series, None)
            if expected is not None and not error:
                actual = self.read_record(series)
                for beat in range(BEATS):
                    self.check(actual[beat] == expected[beat],
                               f"series {series} writeback beat {beat}: {actual[beat]:#x} "
                               f"expected {expected[beat]:#x}")
                self.expected_records[series] = expected
            elif error:
                self.expected_records.pop(series, None)
            self.acked[series] = self.acked.get(series, 0) + 1
            self.written.append(series)

    def _load_bus(self):
        dut = self.dut
        if not int(dut.ctx_ld_valid.value):
            return
        bank = int(dut.ctx_ld_bank.value)
        beat = int(dut.ctx_ld_beat.value)
        data = int(dut.ctx_ld_data.value)
        if beat == 0:
            self.loaded[bank] = {}
        self.loaded[bank][beat] = data
        unit = OWNER.get(beat)
        if unit is not None:
            self.check(self.running[bank] is None or self.running[bank][3] == "written",
                       f"bank {bank} loaded while in use")
            self.banks[unit][bank][beat] = data

    def _verdicts(self):
        dut = self.dut
        for event in list(self.verdict_events):
            if event[0] == self.cycle:
                self.verdict_events.remove(event)
                dut.time_verdict_valid.value = 1
                dut.time_verdict.value = event[1]
                break
        else:
            dut.time_verdict_valid.value = 0
        if not int(dut.ctx_chk_valid.value):
            return
        bank = int(dut.ctx_chk_bank.value)
        present = int(dut.ctx_chk_present.value)
        first = int(dut.ctx_chk_first.value)
        index = int(dut.ctx_chk_index.value)
        if not self.fetch_order:
            self.check(False, "verdict request with no fetch")
            return
        series = self.fetch_order.popleft()
        beats = [self.loaded[bank].get(beat) for beat in range(BEATS)]
        self.check(None not in beats, f"bank {bank} load of series {series} missed beats")
        if None in beats:
            return
        read_error = self.record_address(series) in self.read_error_addresses
        expected_present = record_present(beats, series, self.epoch) and not read_error
        if read_error:
            self.error_expected += 1
        self.check(present == expected_present, f"series {series} present {present} expected {expected_present}")
        if not expected_present:
            self.absent_expected += 1
        if self.strict:
            if series in self.expected_records and not read_error:
                expected = self.expected_records[series]
                self.check(beats == expected, f"series {series} fetch is not its last writeback")
        self.loads.append((series, present))

        # time unit verdict from its own bank
        expect = decode_context_time(self.banks["time"][bank].get(1, 0))
        if not present or first:
            verdict = VERDICT_SEED
        elif not expect["continuous"] or expect["expected"] != index:
            verdict = VERDICT_GAP
        else:
            verdict = VERDICT_CONT
        self.given_verdict[bank] = (verdict, present, decode_context_frame(beats[0])["sequence"], series)
        self.verdict_events.append((self.cycle + 2, verdict))

    def _writeback_bus(self):
        dut = self.dut
        if self.wb_request is not None:
            bank, beat = self.wb_request
            unit = OWNER.get(beat)
            for name in UNITS:
                value = self.banks[name][bank].get(beat, 0) if name == unit else 0
                getattr(dut, f"{name}_wb_data").value = value
        else:
            for name in UNITS:
                getattr(dut, f"{name}_wb_data").value = 0
        if int(dut.ctx_wb_valid.value):
            bank = int(dut.ctx_wb_bank.value)
            beat = int(dut.ctx_wb_beat.value)
            self.check(self.running[bank] is not None and self.running[bank][3] == "retired",
                       f"writeback read of bank {bank} before every unit retired")
            self.wb_request = (bank, beat)
            if beat == BEATS - 1 and self.running[bank] is not None:
                self.running[bank][3] = "written"
        else:
            self.wb_request = None

    def _scheduler(self):
        dut = self.dut
        if self.sched_busy > 0:
            self.sched_busy -= 1
            if self.sched_busy == 0:
                self._series_end()
        ready = self.sched_busy == 0 and self.random.random() >= self.ser_stall
        valid = int(dut.ctx_ser_valid.value)
        dut.ctx_ser_ready.value = 1 if ready else 0
        if valid and ready:
            bank = int(dut.ctx_ser_bank.value)
            desc = int(dut.ctx_ser_desc.value)
            given = self.given_verdict[bank]
            self.check(given is not None, f"series started on bank {bank} with no verdict")
            if given is None:
                return
            verdict, present, seq, series = given
            beam = (desc >> DESC_BEAM_LSB) & 7
            trial = (desc >> DESC_TRIAL_LSB) & 0x3FF
            index = (desc >> DESC_INDEX_LSB) & MASK64
            self.check(series_number(beam, trial) == series, f"bank {bank} started series {beam}/{trial}, "
                       f"fetched {series}")
            self.check((desc >> DESC_VERDICT_LSB) & 3 == verdict, f"descriptor verdict of series {series}")
            self.check(self.started_desc_ok(desc), f"descriptor of series {series} changed on the way")
            self.started.append((series, verdict))
            self.running[bank] = [series, index, verdict, "running", present, seq, {}]
            self.sched_busy = self.random.randint(*self.series_length)
            self.sched_bank = bank

    def started_desc_ok(self, desc):
        for entry in list(self.sent_descs):
            if with_verdict(entry, 0) == with_verdict(desc, 0):
                self.sent_descs.remove(entry)
                return True
        return False

    def _series_end(self):
        bank = self.sched_bank
        now = self.cycle
        for unit, delay in RETIRE_DELAY.items():
            self.retire_events.append((now + self.random.randint(*delay), unit, bank))
        self.retire_events.append((now + self.random.randint(*self.norm_tail), "norm", bank))

    def _retires(self):
        dut = self.dut
        pulses = {unit: None for unit in UNITS}
        for event in list(self.retire_events):
            when, unit, bank = event
            if when <= self.cycle and pulses[unit] is None:
                self.retire_events.remove(event)
                pulses[unit] = bank
        for unit in UNITS:
            bank = pulses[unit]
            getattr(dut, f"{unit}_retire_valid").value = 0 if bank is None else 1
            getattr(dut, f"{unit}_retire_bank").value = 0 if bank is None else bank
            if bank is None:
                continue
            entry = self.running[bank]
            series, index, verdict = entry[0], entry[1], entry[2]
            for beat in UNIT_BEATS[unit]:
                old = self.banks[unit][bank].get(beat, 0)
                self.banks[unit][bank][beat] = unit_result(unit, beat, old, series, index, verdict)
            entry[6][unit] = True
            if len(entry[6]) == len(UNITS):
                entry[3] = "retired"
                present, seq = entry[4], entry[5]
                new_seq = (seq + 1) & MASK16 if present else 0
                record = [0] * BEATS
                for beat, owner in OWNER.items():
                    record[beat] = self.banks[owner][bank][beat]
                record[0] = frame_word(series, self.epoch, new_seq, True)
                record[BEATS - 1] = frame_word(series, self.epoch, new_seq, False)
                self.pending_writes[series] = seal(record)

    def _headers(self):
        dut = self.dut
        if self.hdr_taken:
            self.hdr_current = None
            self.hdr_taken = False
            self.hdr_wait = self.random.randint(*self.header_gap)
        if self.hdr_current is None and self.hdr_wait > 0:
            self.hdr_wait -= 1
        if self.hdr_current is None and self.hdr_wait == 0 and self.headers:
            self.hdr_current = self.headers.popleft()
            self.sent_descs.append(self.hdr_current[2])
        if self.hdr_current is None:
            dut.ingest_hdr_valid.value = 0
            return
        dut.ingest_hdr_valid.value = 1
        dut.ingest_hdr_desc.value = self.hdr_current[2]
        dut.ingest_hdr_first.value = 1 if self.hdr_current[3] else 0
        # taken at the next rising edge
        self.hdr_taken = bool(int(dut.ingest_hdr_ready.value))

    def _counters(self):
        dut = self.dut
        self.absent_seen += int(dut.ctx_cnt_absent.value)
        self.error_seen += int(dut.ctx_cnt_axi_err.value)

    # completion
    async def drain(self, limit=200000):
        dut = self.dut
        for _ in range(limit):
            await RisingEdge(dut.clk)
            if not self.headers and self.hdr_current is None and self.sched_busy == 0 \
                    and not self.retire_events and not self.pending_writes and not self.aw_queue \
                    and int(dut.ctx_idle.value):
                break

            # cycle watchdog: a hang shows as no bus handshake for a long time
            if self.cycle - self.last_progress > WATCHDOG_CYCLES:
                self.check(False, f"no context bus handshake for {WATCHDOG_CYCLES} cycles")
                break
        for _ in range(8):
            await RisingEdge(dut.clk)
        self.check(int(dut.ctx_idle.value) == 1, "context manager never went idle")
        self.check(not self.headers and self.hdr_current is None, "headers left over")

    def finish(self):
        self.check(self.absent_seen == self.absent_expected,
                   f"absent count {self.absent_seen}, expected {self.absent_expected}")
        self.check(self.error_seen == self.error_expected,
                   f"error count {self.error_seen}, expected {self.error_expected}")
        assert not self.errors, "\n".join(self.errors[:20])
