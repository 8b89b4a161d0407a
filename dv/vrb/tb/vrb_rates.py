"""Rate figures printed beside the specification's budgets."""


def input_rate(bench, first, counters):
    env = bench.env
    accepted = env.trace.volt[first:]
    clocks = accepted[-1][0] - accepted[0][0] + 1
    rate = len(accepted) / clocks
    env.log.info("input rate (%s build): %d beats in %d clocks, %.3f beats a clock, %d dropped for room, tready low "
                 "for %d clocks, write-response latency %d; budget: one beat a clock with no drop",
                 bench.build.name, len(accepted), clocks, rate, counters["CNT_PKT_ROOM"], env.volt.not_ready,
                 env.write_latency)
    assert counters["CNT_PKT_ROOM"] == 0, f"{counters['CNT_PKT_ROOM']} packets dropped for room at full rate"
    assert env.volt.not_ready == 0, f"tready was low for {env.volt.not_ready} clocks"
    assert rate > 0.999, f"the source offered {rate:.3f} beats a clock, so the test did not run at full rate"


def dump_rate(bench, read_start):
    """R beats a clock from the first read of the measured dump to its last R beat."""
    env = bench.env
    reads = [event for event in env.trace.ar if event[0] >= read_start]
    beats = [event for event in env.trace.r if event[0] >= reads[0][0]]
    clocks = beats[-1][0] - reads[0][0] + 1
    rate = len(beats) / clocks
    env.log.info("dump rate (%s build): %d R beats in %d clocks from the first read, %.3f beats a clock, read "
                 "latency %d; budget: at least 0.90 of one R beat a clock", bench.build.name, len(beats), clocks,
                 rate, env.read_latency)
    return rate


class FifoRoom:
    """Least free room of the packet FIFO, read from its place flags through the hierarchy, because the FIFO's level
    is not visible at the ports. A header accepted at one edge is decided at the next, against the places left by
    the first, and a place freed at the edge that accepts the header is already free for it."""

    PLACES = 2

    def __init__(self, bench):
        self.env = bench.env
        unit = bench.dut.u_in
        self.used = unit.slot_used
        self.decided = unit.hdr_valid_s1
        self.alloc = unit.alloc_slot
        self.freed = [None] * self.PLACES
        self.last_used = 0
        self.least_any = self.PLACES
        self.least_header = None
        self.least_spare = None
        self.headers = 0
        self.env.ticker.add(self.step)

    def step(self, cycle, in_reset):
        if in_reset:
            return
        # the values read here are those left by the previous edge
        used = int(self.used.value)
        for place in range(self.PLACES):
            if self.last_used >> place & 1 and not used >> place & 1:
                self.freed[place] = cycle - 1
        self.last_used = used
        free = self.PLACES - bin(used).count("1")
        self.least_any = min(self.least_any, free)
        if int(self.decided.value):
            self.headers += 1
            self.least_header = free if self.least_header is None else min(self.least_header, free)
            freed = self.freed[int(self.alloc.value)]
            if free == 1 and freed is not None:
                spare = cycle - 1 - freed
                self.least_spare = spare if self.least_spare is None else min(self.least_spare, spare)

    def report(self, bench):
        beats = bench.build.data_beats
        spare = "no header found only one place" if self.least_spare is None else \
            f"a header that found one place free was accepted {self.least_spare} clocks after that place was freed"
        self.env.log.info("packet FIFO (%s build): size %d packets (%d data beats); least free room %d packets (%d "
                          "beats) at a header's decision over %d headers, %d packets at any clock; %s",
                          bench.build.name, self.PLACES, self.PLACES * beats, self.least_header or 0,
                          (self.least_header or 0) * beats, self.headers, self.least_any, spare)
        assert self.headers, "no header was decided while the FIFO was watched"
        assert self.least_header is not None and self.least_header >= 1, "a header found the packet FIFO full"
