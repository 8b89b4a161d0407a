"""Flush of an open set that already holds closed clusters, and series that seed again after a short seed block."""

import numpy as np

from mfb_model import ADDRESS, CONTINUOUS, SEED, Build, decode_candidate, decode_header
from mfb_model.stream import block_beats
from mfb_model.templates import raw_pulse

from helpers import push_block, started_model, to_samples

BUILD = Build.small()
START = 1 << 20
SIGMA = 100.0
AREA = 6000.0


def gaussian(centre):
    # FWHM 1 at level 1 is FWHM 2 raw samples
    return AREA * raw_pulse(BUILD.block, centre, 0, 0, 1)


def noise_block(rng):
    return rng.normal(0.0, SIGMA, BUILD.block)


def send_sets(model, rng, periods, trials, pulses=None):
    """Block sets of beam 0 at START + 256 p, with pulses given as {(period, trial): offset in the block}."""
    pulses = pulses or {}
    for period in periods:
        for trial in range(trials):
            values = noise_block(rng)
            if (period, trial) in pulses:
                values = values + gaussian(pulses[(period, trial)])
            push_block(model, 0, trial, START + period * BUILD.block, to_samples(values))


def stopped_set(coin=False, carried=False, seed=5):
    settings = dict(ACTIVE=1 | 3 << 16)
    if coin:
        settings["COIN_CTRL"] = 1
    model = started_model(BUILD, **settings)
    rng = np.random.default_rng(seed)
    if carried:
        send_sets(model, rng, range(3), 3, {(2, 0): BUILD.block - 25.0})
        assert model.carry[0], "the pulse at the end of the third set was not carried"
        send_sets(model, rng, [3], 2)
    else:
        send_sets(model, rng, range(3), 3)
        send_sets(model, rng, [3], 2, {(3, 0): 100.3})
    return model


def check_flush_of_stopped_set(model, carried):
    current = model.open_set
    assert current is not None and current.index == START + 3 * BUILD.block and current.last_trial == 1
    assert current.closed, "no cluster was closed into the open set at the end event of trial 1"
    assert any(cluster.carried for cluster in current.closed) == carried
    closed = list(current.closed)
    lists_before = len(model.lists)

    assert model.write_reg(ADDRESS["CTRL"], 0) == "OKAY"
    model.flush()
    assert len(model.lists) == lists_before + 1
    header = decode_header(model.lists[-1][0])
    assert header["index"] == START + 3 * BUILD.block and header["flush"] == 0
    assert header["closed"] == len(closed) and header["count"] == min(len(closed), BUILD.K)
    assert model.counters["CNT_LIST"] == 4
    status, _ = model.read_reg(ADDRESS["STATUS"])
    irq_status, _ = model.read_reg(ADDRESS["IRQ_STATUS"])
    assert status & 1 and irq_status & 0x20
    return [decode_candidate(record) for record in model.lists[-1][1:]]


def test_flush_reports_a_cluster_swept_at_an_end_event():
    model = stopped_set()
    records = check_flush_of_stopped_set(model, carried=False)
    assert any(abs(record["toa"] / 16 - (START + 3 * BUILD.block + 100.3)) < 2 and record["trial"] == 0
               for record in records)
    assert model.triggers, "the pulse at S/N above the trigger threshold sent no trigger"


def test_flush_reports_a_carried_cluster_swept_at_an_end_event():
    model = stopped_set(carried=True)
    records = check_flush_of_stopped_set(model, carried=True)
    carried = [record for record in records if record["carried"]]
    assert len(carried) == 1 and carried[0]["forced"] == 0
    assert abs(carried[0]["toa"] / 16 - (START + 3 * BUILD.block - 25.0)) < 4


def test_flush_in_flag_mode_judges_the_list_after_its_pass():
    model = stopped_set(coin=True)
    check_flush_of_stopped_set(model, carried=False)
    assert decode_header(model.lists[-1][0])["partial"] == 0
    assert not model.coin.waiting and not model.coin.keys
    assert model.judged_by[-1] == len(model.lists) - 1


# Reseed after a short seed block

def short_seed_model(trials=1):
    model = started_model(BUILD, ACTIVE=1 | trials << 16)
    return model, np.random.default_rng(9)


def push_short(model, trial, index, samples, beats, tlast):
    sent = block_beats(0, trial, index, samples)[:1 + beats]
    if tlast:
        sent[-1] = (sent[-1][0], sent[-1][1], True)
    for beat in sent:
        model.push_beat(*beat)


def context_of(model, series):
    return model.contexts[model._record_address(series)]


def test_short_seed_block_sets_the_reseed_bit_and_the_next_block_seeds():
    model, rng = short_seed_model()
    push_short(model, 0, START, to_samples(noise_block(rng)), 20, tlast=True)
    context = context_of(model, 0)
    assert context.reseed and not context.continuous
    floor = model.thresholds[1]["FLOOR"]
    assert all(stats.baseline == 0 and stats.sigma == floor for stats in context.stats)

    model.trace = []
    push_block(model, 0, 0, START + BUILD.block, to_samples(noise_block(rng)))
    assert model.trace[-1]["verdict"] == SEED
    context = context_of(model, 0)
    assert not context.reseed and context.continuous
    assert all(stats.sigma > 16 * SIGMA // 2 for stats in context.stats)
    assert model.counters["CNT_GAP"] == 0 and model.counters["CNT_CTX_ABSENT"] == 1
    assert not model.read_reg(ADDRESS["IRQ_STATUS"])[0] & 0x10


def test_reseed_wins_over_a_gap_and_repeats_while_blocks_stay_short():
    model, rng = short_seed_model()
    model.trace = []
    push_short(model, 0, START, to_samples(noise_block(rng)), 5, tlast=True)
    # Another short block at an index that does not follow, so a gap but for the reseed bit
    push_short(model, 0, START + 5 * BUILD.block, to_samples(noise_block(rng)), 40, tlast=True)
    assert context_of(model, 0).reseed
    push_block(model, 0, 0, START + 9 * BUILD.block, to_samples(noise_block(rng)))
    push_block(model, 0, 0, START + 10 * BUILD.block, to_samples(noise_block(rng)))
    assert [entry["verdict"] for entry in model.trace] == [SEED, SEED, SEED, CONTINUOUS]
    assert model.counters["CNT_GAP"] == 0 and model.counters["CNT_CTX_ABSENT"] == 1
    assert model.counters["CNT_SHORT"] == 2
    assert not decode_header(model.lists[-1][0])["gap"]


def test_short_block_after_a_whole_seed_is_still_a_gap():
    model, rng = short_seed_model()
    push_block(model, 0, 0, START, to_samples(noise_block(rng)))
    push_short(model, 0, START + BUILD.block, to_samples(noise_block(rng)), 20, tlast=True)
    assert not context_of(model, 0).reseed
    push_block(model, 0, 0, START + 2 * BUILD.block, to_samples(noise_block(rng)))
    assert model.counters["CNT_GAP"] == 1


def test_white_noise_after_a_short_seed_block_gives_no_candidate():
    for beats, tlast in ((5, True), (29, False), (54, True)):
        model, rng = short_seed_model(trials=2)
        push_short(model, 0, START, to_samples(noise_block(rng)), beats, tlast)
        push_block(model, 0, 1, START, to_samples(noise_block(rng)))
        for period in range(1, 4):
            for trial in range(2):
                push_block(model, 0, trial, START + period * BUILD.block, to_samples(noise_block(rng)))
        model.write_reg(ADDRESS["CTRL"], 0)
        model.flush()
        assert model.counters["CNT_CAND"] == 0 and not model.triggers
        assert model.counters["CNT_SHORT"] == 1 and model.counters["CNT_GAP"] == 0
        assert model.counters["CNT_CTX_ABSENT"] == 2
