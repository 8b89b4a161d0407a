"""Framing, block sets, verdicts and lists of the model."""

import numpy as np

from mfb_model import ADDRESS, Build, decode_header
from mfb_model.stream import block_beats, data_beats

from helpers import push_block, started_model

BUILD = Build.small()
QUIET = np.zeros(BUILD.block, dtype=np.int64)
BEATS = BUILD.block // 4


def full_set(model, beam, index, trials=None):
    for trial in trials if trials is not None else range(BUILD.trials):
        push_block(model, beam, trial, index, QUIET)


def test_block_sets_make_one_list_each():
    model = started_model()
    full_set(model, 0, 0)
    full_set(model, 1, 0)
    full_set(model, 0, 256)
    headers = [decode_header(records[0]) for records in model.lists]
    assert [(header["beam"], header["index"]) for header in headers] == [(0, 0), (1, 0), (0, 256)]
    assert all(header["count"] == 0 and header["type"] == 1 and header["bank"] == 1 for header in headers)
    assert model.counters["CNT_BLOCK"] == 3 * BUILD.trials
    assert model.counters["CNT_CTX_ABSENT"] == 2 * BUILD.trials
    assert model.counters["CNT_GAP"] == 0
    assert model.counters["CNT_LIST"] == 3


def test_short_block_by_tlast_then_gap():
    model = started_model(ACTIVE=1 | 1 << 16)
    push_block(model, 0, 0, 0, QUIET)
    beats = block_beats(0, 0, 256, QUIET)[:10]
    beats[-1] = (beats[-1][0], 0, True)
    for beat in beats:
        model.push_beat(*beat)
    push_block(model, 0, 0, 512, QUIET)
    assert model.counters["CNT_SHORT"] == 1
    assert model.counters["CNT_GAP"] == 1
    assert model.counters["CNT_BLOCK"] == 3
    assert decode_header(model.lists[2][0])["gap"] == 1


def test_short_block_by_header_and_long_block():
    model = started_model(ACTIVE=1 | 1 << 16)
    for beat in block_beats(0, 0, 0, QUIET)[:5]:
        model.push_beat(*beat)
    for beat in block_beats(0, 0, 256, QUIET) + data_beats(QUIET[:12]):
        model.push_beat(*beat)
    assert model.counters["CNT_SHORT"] == 1
    assert model.counters["CNT_LONG"] == 1
    assert model.counters["CNT_BLOCK"] == 2


def test_stray_beats_and_range_discard():
    model = started_model(ACTIVE=1 | 4 << 16)
    for beat in data_beats(QUIET[:16]):
        model.push_beat(*beat)
    assert model.counters["CNT_LONG"] == 1
    for beat in block_beats(1, 0, 0, QUIET) + block_beats(0, 4, 0, QUIET):
        model.push_beat(*beat)
    assert model.counters["CNT_RANGE"] == 2
    assert model.counters["CNT_LONG"] == 1
    assert model.counters["CNT_BLOCK"] == 0
    assert model.lists == []


def test_missing_trials_and_order_errors():
    model = started_model()
    full_set(model, 0, 0, trials=[0, 1, 4, 5])
    assert model.counters["CNT_MISSING"] == 2
    assert model.counters["CNT_ORDER"] == 0
    # Another beam breaks the open set
    full_set(model, 1, 0, trials=[2, 3])
    assert model.counters["CNT_ORDER"] == 1
    assert model.counters["CNT_MISSING"] == 2 + 10 + 2
    headers = [decode_header(records[0]) for records in model.lists]
    assert [(header["beam"], header["brk"]) for header in headers] == [(0, 0)]
    full_set(model, 1, 0, trials=range(4, BUILD.trials))
    headers = [decode_header(records[0]) for records in model.lists]
    assert [(header["beam"], header["brk"]) for header in headers] == [(0, 0), (1, 1)]
    assert model.counters["CNT_ORDER"] == 1


def test_first_flag_seeds_and_epoch_change_makes_records_absent():
    model = started_model(ACTIVE=1 | 1 << 16)
    push_block(model, 0, 0, 0, QUIET)
    push_block(model, 0, 0, 256, QUIET, first=True)
    push_block(model, 0, 0, 1000, QUIET)
    assert model.counters["CNT_CTX_ABSENT"] == 1
    assert model.counters["CNT_GAP"] == 1
    model.write_reg(ADDRESS["CTRL"], 0)
    model.flush()
    assert model.read_reg(ADDRESS["STATUS"])[0] & 1
    assert model.write_reg(ADDRESS["EPOCH"], 7) == "OKAY"
    model.write_reg(ADDRESS["CTRL"], 1)
    push_block(model, 0, 0, 1256, QUIET)
    assert model.counters["CNT_CTX_ABSENT"] == 2


def test_invalidated_record_is_a_seed():
    model = started_model(ACTIVE=1 | 1 << 16)
    push_block(model, 0, 0, 0, QUIET)
    model.invalidate_context(0, error=True)
    push_block(model, 0, 0, 256, QUIET)
    assert model.counters["CNT_CTX_ABSENT"] == 2
    assert model.counters["CNT_CTX_ERR"] == 1
    assert model.counters["CNT_GAP"] == 0
    assert model.read_reg(ADDRESS["IRQ_STATUS"])[0] & 0x8


def test_flush_closes_open_set_and_goes_idle():
    model = started_model()
    full_set(model, 0, 0, trials=[0, 1])
    assert model.lists == []
    model.write_reg(ADDRESS["CTRL"], 0)
    model.flush()
    assert len(model.lists) == 1
    assert model.read_reg(ADDRESS["STATUS"])[0] & 1
    assert model.read_reg(ADDRESS["IRQ_STATUS"])[0] & 0x20


def test_order_break_at_trial_zero_flags_the_new_set():
    model = started_model()
    full_set(model, 0, 0, trials=[0, 1])
    full_set(model, 1, 0)
    headers = [decode_header(records[0]) for records in model.lists]
    assert [(header["beam"], header["brk"]) for header in headers] == [(0, 0), (1, 1)]
    assert model.counters["CNT_ORDER"] == 1
    assert model.counters["CNT_MISSING"] == BUILD.trials - 2


def test_random_framing_keeps_every_candidate_accounted():
    rng = np.random.default_rng(77)
    model = started_model(DET1=4 * 256)
    values = rng.normal(0.0, 40.0, (BUILD.beams, BUILD.trials, 6 * BUILD.block))
    for block in range(6):
        for beam in range(BUILD.beams):
            for trial in range(BUILD.trials):
                if rng.random() < 0.05 or (block == 3 and beam == 0 and trial > 8):
                    continue
                samples = np.round(values[beam, trial, block * BUILD.block:(block + 1) * BUILD.block])
                beats = block_beats(beam, trial, block * BUILD.block, samples.astype(np.int64))
                if rng.random() < 0.03:
                    beats = beats[:int(rng.integers(1, BEATS))]
                if rng.random() < 0.03:
                    beats = beats + data_beats(samples[:8])
                for beat in beats:
                    model.push_beat(*beat)
    model.write_reg(ADDRESS["CTRL"], 0)
    model.flush()
    assert model.counters["CNT_CAND"] > 100
    assert model.counters["CNT_ORDER"] > 0 and model.counters["CNT_SHORT"] > 0 and model.counters["CNT_LONG"] > 0
    assert sum(cluster.count for cluster in model.closed) == model.counters["CNT_CAND"]
    kept = sum(len(records) - 1 for records in model.lists)
    assert kept + model.counters["CNT_DISCARD"] == len(model.closed)
    assert not any(model.carry) and model.open_set is None


def test_context_write_errors():
    model = started_model(ACTIVE=1 | 3 << 16)
    for index in (0, 256):
        for trial in range(3):
            push_block(model, 0, trial, index, QUIET)
    model.context_write_error(0, memory="new")
    model.context_write_error(1, memory="old")
    model.context_write_error(2, memory="torn")
    for trial in range(3):
        push_block(model, 0, trial, 512, QUIET)
    assert model.counters["CNT_CTX_ERR"] == 3
    assert model.counters["CNT_GAP"] == 1
    assert model.counters["CNT_CTX_ABSENT"] == 3 + 1
    assert model.read_reg(ADDRESS["IRQ_STATUS"])[0] & 0x8


def test_range_discard_lasts_through_a_flush():
    model = started_model(ACTIVE=1 | 4 << 16)
    full_set(model, 0, 0, trials=range(4))
    beats = block_beats(0, 6, 256, QUIET)
    for beat in beats[:10]:
        model.push_beat(*beat)
    model.write_reg(ADDRESS["CTRL"], 0)
    model.flush()
    model.write_reg(ADDRESS["CTRL"], 1)
    for beat in beats[10:]:
        model.push_beat(*beat)
    assert model.counters["CNT_RANGE"] == 1
    assert model.counters["CNT_LONG"] == 0
    full_set(model, 0, 256, trials=range(4))
    assert model.counters["CNT_BLOCK"] == 8 and model.counters["CNT_GAP"] == 0
    assert model.counters["CNT_LONG"] == 0
