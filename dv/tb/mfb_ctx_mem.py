"""AXI4 memory for the context port with a fixed read latency and random backpressure."""

import random
from collections import deque

from mfb_handles import reader

BEAT_BYTES = 16
RESP_OKAY = 0
RESP_SLVERR = 2
RESP_DECERR = 3


class ContextMemory:
    def __init__(self, dut, ticker, prefix="m_axi_ctx", read_latency=20, write_latency=20,
                 seed=0, ready_probability=0.8, data_probability=0.9):
        self.dut = dut
        self.prefix = prefix
        self.read_latency = read_latency
        self.write_latency = write_latency
        self.ready_probability = ready_probability
        self.data_probability = data_probability
        self.random = random.Random(seed)
        self.mem = {}
        self._ports = {}
        self._driven = {}
        self.fill_random = True
        self.errors = []

        # hooks
        self.read_error_addresses = set()
        # beat address -> response of the next read of that beat
        self.read_faults = {}
        self.write_error_addresses = set()
        # burst address -> (response, beats that land), used by the next write burst to that address. The beats
        # that land are a count from beat 0 or a set of beat numbers.
        self.write_faults = {}
        self.after_write = []
        # burst address -> every beat of the last complete write burst, landed or not
        self.last_write = {}
        # Called with the address and beats of every complete write burst, returns a list of faults
        self.write_check = None
        self.writes_checked = 0

        # statistics
        self.cycle = 0
        self.read_bursts = []
        self.write_bursts = []
        self.outstanding_reads = 0
        self.outstanding_writes = 0

        self._reset_state()
        for name in ("arready", "awready", "wready", "rvalid", "bvalid"):
            self.signal(name).value = 0
        self._readers = {name: reader(self.signal(name))
                     for name in ("arvalid", "arready", "araddr", "arlen", "arsize", "arburst", "arid",
                                  "awvalid", "awready", "awaddr", "awlen", "awsize", "awburst", "awid",
                                  "wvalid", "wready", "wstrb", "wdata", "wlast", "rready", "bready")}
        ticker.add(self.step)

    def signal(self, name):
        port = self._ports.get(name)
        if port is None:
            port = self._ports[name] = getattr(self.dut, f"{self.prefix}_{name}")
        return port

    def _reset_state(self):
        self.ar_queue = deque()
        self.aw_queue = deque()
        self.w_queue = deque()
        self.b_queue = deque()
        self.r_current = None
        self.r_valid_out = False
        self.w_current = None
        self.w_beats = []
        self.b_valid_out = False

    # byte storage, 16-byte words, random where never written
    def read_word(self, address):
        word = address & ~(BEAT_BYTES - 1)
        if word not in self.mem:
            self.mem[word] = self.random.getrandbits(128) if self.fill_random else 0
        return self.mem[word]

    def write_word(self, address, data):
        self.mem[address & ~(BEAT_BYTES - 1)] = data

    def read_bytes(self, address, length):
        out = bytearray()
        for offset in range(0, length, BEAT_BYTES):
            out += self.read_word(address + offset).to_bytes(BEAT_BYTES, "little")
        return bytes(out[:length])

    def _check(self, condition, message):
        if not condition:
            self.errors.append(f"cycle {self.cycle}: {message}")

    def _check_burst(self, kind, address, length, size, burst, ident):
        self._check(size == 4, f"{kind} size {size}, expected 16-byte beats")
        self._check(burst == 1, f"{kind} burst type {burst}, expected INCR")
        self._check(ident == 0, f"{kind} id {ident}, expected 0")
        self._check(address % BEAT_BYTES == 0, f"{kind} address {address:#x} not beat aligned")
        end = address + (length + 1) * BEAT_BYTES - 1
        self._check(address >> 12 == end >> 12, f"{kind} burst at {address:#x} crosses 4 KB")

    def step(self, cycle, in_reset):
        self.cycle = cycle
        if in_reset:
            self._drop_in_flight()
            if self._driven:
                for name in ("arready", "awready", "wready", "rvalid", "bvalid"):
                    self.signal(name).value = 0
                self._driven = {}
            return

        self._sample_ar()
        self._sample_aw()
        self._sample_w()
        self._sample_r()
        self._sample_b()

        self._drive_ready(self.signal("arready"), len(self.ar_queue) < 4)
        self._drive_ready(self.signal("awready"), len(self.aw_queue) < 4)
        self._drive_ready(self.signal("wready"), len(self.w_queue) < 128)
        self._drive_r()
        self._drive_b()

    def _drop_in_flight(self):
        # Transactions cut by the reset are abandoned, as the interconnect would be reset with the block
        self._reset_state()
        self.outstanding_reads = 0
        self.outstanding_writes = 0

    def _drive_ready(self, port, room):
        value = int(room and self.random.random() < self.ready_probability)
        if self._driven.get(port._name) != value:
            port.value = value
            self._driven[port._name] = value

    def _drive_low(self, port):
        name = port._name.rsplit("_", 1)[-1]
        if self._driven.get(name) != 0:
            port.value = 0
            self._driven[name] = 0

    def _sample_ar(self):
        read = self._readers
        if read["arvalid"]() and read["arready"]():
            address = read["araddr"]()
            length = read["arlen"]()
            self._check_burst("read", address, length, read["arsize"](), read["arburst"](), read["arid"]())
            self.ar_queue.append((self.cycle + self.read_latency, address, length))
            self.read_bursts.append((self.cycle, address, length))
            self.outstanding_reads += 1

    def _sample_aw(self):
        read = self._readers
        if read["awvalid"]() and read["awready"]():
            address = read["awaddr"]()
            length = read["awlen"]()
            self._check_burst("write", address, length, read["awsize"](), read["awburst"](), read["awid"]())
            self.aw_queue.append((address, length))
            self.write_bursts.append((self.cycle, address, length))
            self.outstanding_writes += 1

    def _sample_w(self):
        read = self._readers
        if read["wvalid"]() and read["wready"]():
            self._check(read["wstrb"]() == 0xFFFF, "write strobes not all set")
            self.w_queue.append((read["wdata"](), read["wlast"]()))

        # Write data lands as soon as its address is known, before the response
        while self.w_queue and (self.w_current is not None or self.aw_queue):
            if self.w_current is None:
                address, length = self.aw_queue.popleft()
                resp, landed = self.write_faults.pop(address, (RESP_OKAY, length + 1))
                self.w_current = [address, length, 0, resp, landed]
                self.w_beats = []
            data, last = self.w_queue.popleft()
            address, length, beat, resp, landed = self.w_current
            beat_address = address + beat * BEAT_BYTES
            lands = beat in landed if isinstance(landed, (set, frozenset)) else beat < landed
            if lands:
                self.write_word(beat_address, data)
            self.w_beats.append(data)
            if beat_address in self.write_error_addresses:
                self.write_error_addresses.discard(beat_address)
                resp = RESP_SLVERR
            self._check(bool(last) == (beat == length), f"wlast {last} on beat {beat} of {length + 1}")
            beat += 1
            self.w_current = [address, length, beat, resp, landed]
            if beat > length:
                self.b_queue.append((self.cycle + self.write_latency, address, resp))
                self.w_current = None
                self._finish_write(address, self.w_beats)

    def _finish_write(self, address, beats):
        self.last_write[address] = beats
        if self.write_check is not None:
            self.writes_checked += 1
            for fault in self.write_check(address, beats):
                self.errors.append(f"cycle {self.cycle}: write burst at {address:#x}: {fault}")

    def _sample_r(self):
        if self.r_valid_out and self._readers["rready"]():
            self.r_valid_out = False
            address, length, beat = self.r_current
            beat += 1
            if beat > length:
                self.r_current = None
                self.outstanding_reads -= 1
            else:
                self.r_current = (address, length, beat)

    def _drive_r(self):
        sig = self.signal
        if self.r_current is None and self.ar_queue and self.ar_queue[0][0] <= self.cycle:
            _, address, length = self.ar_queue.popleft()
            self.r_current = (address, length, 0)
        if self.r_valid_out:
            return
        if self.r_current is None or self.random.random() >= self.data_probability:
            self._drive_low(sig("rvalid"))
            return
        address, length, beat = self.r_current
        beat_address = address + beat * BEAT_BYTES
        sig("rdata").value = self.read_word(beat_address)
        # An injected read error hits once
        error = beat_address in self.read_error_addresses
        self.read_error_addresses.discard(beat_address)
        sig("rresp").value = self.read_faults.pop(beat_address, RESP_SLVERR if error else RESP_OKAY)
        sig("rlast").value = int(beat == length)
        sig("rid").value = 0
        sig("rvalid").value = 1
        self._driven["rvalid"] = 1
        self.r_valid_out = True

    def _sample_b(self):
        if self.b_valid_out and self._readers["bready"]():
            self.b_valid_out = False
            _, address, _ = self.b_queue.popleft()
            self.outstanding_writes -= 1
            for hook in list(self.after_write):
                hook(address)

    def _drive_b(self):
        sig = self.signal
        if self.b_valid_out:
            return
        if self.b_queue and self.b_queue[0][0] <= self.cycle and self.random.random() < self.data_probability:
            _, _, resp = self.b_queue[0]
            sig("bresp").value = resp
            sig("bid").value = 0
            sig("bvalid").value = 1
            self._driven["bvalid"] = 1
            self.b_valid_out = True
        else:
            self._drive_low(sig("bvalid"))
