"""Port timelines written by hand, as a block that follows the specification would show them."""

from mfb_vrb_model import ADDRESS, TAG_MAGIC, Trace, VrbBuild
from mfb_vrb_model.window import MASK64

DATA_BASE = 0x1000_0000
TAG_BASE = 0x2000_0000


def header(beam, channel, frame, build, restart=False):
    return (frame * build.samples & MASK64) | channel << 64 | beam << 80 | int(restart) << 88


def payload(beam, channel, frame, build):
    return [(beam << 120 | channel << 96 | frame << 32 | beat) for beat in range(build.data_beats)]


class Timeline:
    def __init__(self, build=None, f=2):
        self.build = build or VrbBuild.small()
        self.trace = Trace()
        self.cycle = 10
        self.f = f
        self.epoch = 0
        self.restarts = {}

    def tick(self, cycles=1):
        self.cycle += cycles
        return self.cycle

    def write(self, name, value, resp=0, strb=0xF):
        accept = self.tick()
        self.trace.reg_writes.append((accept, accept + 1, ADDRESS[name], value, strb, resp))
        self.tick(2)

    def configure(self, epoch=5, ratio=0x100, pre=0, post=0, wait_limit=1000, delays=None):
        self.epoch = epoch
        self.write("EPOCH", epoch)
        self.write("F", self.f)
        self.write("DATA_BASE_LO", DATA_BASE)
        self.write("TAG_BASE_LO", TAG_BASE)
        self.write("RATIO", ratio)
        self.write("PRE", pre)
        self.write("POST", post)
        self.write("WAIT_LIMIT", wait_limit)
        self.write("DELAY_INDEX", 0)
        for channel in range(self.build.channels):
            self.write("DELAY_DATA", 0 if delays is None else delays[channel])
        self.write("CTRL", 1)

    def slot(self, beam, channel, frame):
        return (beam * (1 << self.f) + frame % (1 << self.f)) * self.build.channels + channel

    def send(self, beam, channel, frame, restart=False, beats=None):
        build = self.build
        self.trace.volt.append((self.tick(), header(beam, channel, frame, build, restart), 1))
        data = payload(beam, channel, frame, build) if beats is None else beats
        for beat in data:
            self.trace.volt.append((self.tick(), beat, 0))
        if restart:
            self.restarts[beam] = self.restarts.get(beam, 0) + 1
        return data

    def store(self, beam, channel, frame, data_resp=0, tag_resp=0):
        """Data burst, its response, then the tag burst and its response."""
        build = self.build
        slot = self.slot(beam, channel, frame)
        self.trace.aw.append((self.tick(), DATA_BASE + slot * build.packet_bytes, build.data_beats - 1, 4, 1, 0))
        for number, beat in enumerate(payload(beam, channel, frame, build)):
            self.trace.w.append((self.tick(), beat, 0xFFFF, int(number == build.data_beats - 1)))
        self.trace.b.append((self.tick(), data_resp))
        if data_resp:
            return
        self.trace.aw.append((self.tick(), TAG_BASE + slot * 16, 0, 4, 1, 0))
        self.trace.w.append((self.tick(), self.tag(beam, channel, frame), 0xFFFF, 1))
        self.trace.b.append((self.tick(), tag_resp))

    def tag(self, beam, channel, frame, epoch=None, restarts=None):
        restarts = self.restarts.get(beam, 0) if restarts is None else restarts
        return (frame * self.build.samples | channel << 64 | beam << 80 | (self.epoch if epoch is None else epoch) << 88
                | restarts << 104 | TAG_MAGIC << 112)

    def send_and_store(self, beam, frames, channels=None):
        for frame in frames:
            for channel in range(self.build.channels) if channels is None else channels:
                self.send(beam, channel, frame)
                self.store(beam, channel, frame)

    def trigger(self, word0, word1):
        self.trace.trig.append((self.tick(), word0, 0))
        self.trace.trig.append((self.tick(), word1, 1))

    def read(self, beam, channel, frame, tag=None, resp=0):
        build = self.build
        slot = self.slot(beam, channel, frame)
        self.trace.ar.append((self.tick(), TAG_BASE + slot * 16, 0, 4, 1, 0))
        self.trace.ar.append((self.tick(), DATA_BASE + slot * build.packet_bytes, build.data_beats - 1, 4, 1, 0))
        self.trace.r.append((self.tick(), self.tag(beam, channel, frame) if tag is None else tag, 0, 1))
        data = payload(beam, channel, frame, build)
        for number, beat in enumerate(data):
            self.trace.r.append((self.tick(), beat, resp if number == 1 else 0, int(number == build.data_beats - 1)))
        return data

    def dump_beat(self, data, kind, last=0):
        self.trace.dump.append((self.tick(), data, kind, last))

    def packet_beat(self, beam, channel, frame, state, data=()):
        self.dump_beat(frame * self.build.samples | channel << 64 | beam << 80 | state << 88, 2)
        for beat in data:
            self.dump_beat(beat, 0)

    def trailer(self, counts, sequence=0, cut=False):
        value = sum(count << (16 * number) for number, count in enumerate(counts)) | int(cut) << 80 | sequence << 96
        self.dump_beat(value, 3, 1)
