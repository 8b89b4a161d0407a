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
