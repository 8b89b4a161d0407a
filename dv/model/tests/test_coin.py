"""Cross-beam coincidence stage of the model, on lists worked out by hand from the specification."""

import numpy as np
import pytest

from mfb_model import ADDRESS, Build, COUNTERS, MfbModel, decode_candidate, decode_header
from mfb_model.records import CANDIDATE_FIELDS, HEADER_FIELDS, candidate_record, header_record, replace, trigger_beats

from helpers import noise_series, push_block, started_model, to_samples, with_pulse

OFF, FLAG, DROP = 0, 1, 2
VETO = 1 << 4
DIM = 12 << 8
BRIGHT = 30 << 8


def coin_model(build, mode, beams=None, veto=False, **registers):
    model = MfbModel(build)
    assert model.write_reg(ADDRESS["COIN_CTRL"], mode | (VETO if veto else 0)) == "OKAY"
    for name, value in registers.items():
        assert model.write_reg(ADDRESS[name], value) == "OKAY", name
    if beams is not None:
        assert model.write_reg(ADDRESS["ACTIVE"], beams | build.trials << 16) == "OKAY"
    assert model.write_reg(ADDRESS["RING_SIZE"], 4096) == "OKAY"
    assert model.write_reg(ADDRESS["CTRL"], 1) == "OKAY"
    return model


def record(beam, time, trial_lo, trial_hi=None, snr=DIM):
    trial_hi = trial_lo if trial_hi is None else trial_hi
    return candidate_record(toa=time << 4 | 3, snr=snr, beam=beam, trial=trial_lo, trial_lo=trial_lo,
                            trial_hi=trial_hi, members=2, span=1)


def arrive(model, beam, index, *records):
    model.list_arrives([header_record(index=index, count=len(records), beam=beam)] + list(records))


def disable_and_flush(model):
    assert model.write_reg(ADDRESS["CTRL"], 0) == "OKAY"
    model.flush()


def headers(model):
    return [decode_header(records[0]) for records in model.lists]


def masks(model, number):
    return [decode_candidate(record)["coin_mask"] for record in model.lists[number][1:]]


def flags(model, number):
    return [decode_candidate(record)["interference"] for record in model.lists[number][1:]]


def judged(original, mask, flag):
    return replace(CANDIDATE_FIELDS, original, coin_mask=mask, interference=flag)


def coincide_once(build, first, second, **registers):
    """Masks of two one-record lists of beams 0 and 1 at set index 0, in the flag mode."""
    model = coin_model(build, FLAG, **registers)
    arrive(model, 0, 0, first)
    arrive(model, 1, 0, second)
    assert len(model.lists) == 2
    return masks(model, 0)[0], masks(model, 1)[0]


# Coincidence rule

def test_two_beams_coincide_flag_mode():
    build = Build.small()
    model = coin_model(build, FLAG)
    first = record(0, 1000, 5)
    second = record(1, 1005, 6)
    arrive(model, 0, 0, first)
    # Beam 1 has no latest set index yet, so the list waits
    assert model.lists == []
    arrive(model, 1, 0, second)
    assert model.lists == [
        [replace(HEADER_FIELDS, header_record(index=0, count=1, beam=0), flagged=1), judged(first, 0b10, 1)],
        [replace(HEADER_FIELDS, header_record(index=0, count=1, beam=1), flagged=1), judged(second, 0b01, 1)],
    ]
    assert model.written == [True, True]
    counters = model.counters
    assert (counters["CNT_COIN_FLAG"], counters["CNT_COIN_DROP"], counters["CNT_COIN_PARTIAL"]) == (2, 0, 0)
    assert counters["CNT_LIST"] == 2 and counters["CNT_COIN_VETO"] == 0


def test_two_beams_coincide_drop_mode():
    build = Build.small()
    model = coin_model(build, DROP)
    arrive(model, 0, 0, record(0, 1000, 5))
    arrive(model, 1, 0, record(1, 1005, 6))
    assert [len(records) for records in model.lists] == [1, 1]
    for header in headers(model):
        assert (header["count"], header["flagged"], header["removed"], header["partial"]) == (0, 1, 1, 0)
    counters = model.counters
    assert (counters["CNT_COIN_FLAG"], counters["CNT_COIN_DROP"], counters["CNT_LIST"]) == (2, 2, 2)


@pytest.mark.parametrize("window,difference,match", [
    (16, 16, True), (16, 17, False), (16, -16, True), (16, -17, False),
    (100, 100, True), (100, 101, False), (0, 0, True), (0, 1, False),
    (0xFFFF, 0xFFFF, True), (0xFFFF, -0x10000, False),
])
def test_time_window_edge(window, difference, match):
    build = Build.small()
    mask0, mask1 = coincide_once(build, record(0, 5000, 3), record(1, 5000 + difference, 3), COIN_TIME=window)
    assert (mask0, mask1) == ((0b10, 0b01) if match else (0, 0))


def test_time_difference_wraps_modulo_2_32():
    # Integer times 2^32 - 4 and 8 are 12 apart as signed 32-bit numbers
    build = Build.small()
    assert coincide_once(build, record(0, (1 << 32) - 4, 3), record(1, (1 << 32) + 8, 3)) == (0b10, 0b01)


@pytest.mark.parametrize("widening", [0, 2, 5])
def test_trial_widening_edge(widening):
    build = Build.small()
    first = record(0, 700, 20, 22)
    # Above: the lowest trial may sit 2 * COIN_TRIAL above the other's highest
    for lowest, match in ((22 + 2 * widening, True), (23 + 2 * widening, False)):
        result = coincide_once(build, first, record(1, 700, lowest, lowest + 1), COIN_TRIAL=widening)
        assert result == ((0b10, 0b01) if match else (0, 0)), (lowest, widening)
    # Below: the highest trial may sit 2 * COIN_TRIAL under the other's lowest
    for highest, match in ((20 - 2 * widening, True), (19 - 2 * widening, False)):
        result = coincide_once(build, first, record(1, 700, 0, highest), COIN_TRIAL=widening)
        assert result == ((0b10, 0b01) if match else (0, 0)), (highest, widening)


@pytest.mark.parametrize("build", [Build.small(), Build.large()], ids=["small", "large"])
def test_set_index_window_edge(build):
    for step, match in ((build.block, True), (build.block + 1, False)):
        model = coin_model(build, FLAG, beams=2)
        arrive(model, 0, 1 << 20, record(0, 300, 4))
        arrive(model, 1, (1 << 20) + step, record(1, 300, 4))
        # The first list is judged by the second's pass, the second waits for beam 0 and the drain
        assert len(model.lists) == 1
        disable_and_flush(model)
        assert [masks(model, number) for number in (0, 1)] == ([[0b10], [0b01]] if match else [[0], [0]]), step
        assert [header["partial"] for header in headers(model)] == [0, 1]


def test_set_index_difference_is_unsigned():
    # Index 2^64 - 1 and index 0 are 2^64 - 1 apart, not one
    build = Build.small()
    model = coin_model(build, FLAG)
    arrive(model, 0, (1 << 64) - 1, record(0, 300, 4))
    arrive(model, 1, 0, record(1, 300, 4))
    disable_and_flush(model)
    assert [masks(model, number) for number in (0, 1)] == [[0], [0]]


def test_old_key_with_equal_time_modulo_2_32_does_not_match():
    build = Build.small()
    model = coin_model(build, FLAG)
    arrive(model, 0, 0, record(0, 1000, 7))
    key = model.coin.keys[0]
    assert not model.coin.expired(key)
    # Beam 1's record has the same low 32 time bits, 2^32 raw samples later, in a set 2^32 samples later
    arrive(model, 1, 1 << 32, record(1, (1 << 32) + 1000, 7))
    disable_and_flush(model)
    assert [masks(model, number) for number in (0, 1)] == [[0], [0]]
    assert model.counters["CNT_COIN_FLAG"] == 0


def test_same_beam_never_coincides():
    build = Build.small()
    model = coin_model(build, FLAG, beams=2)
    arrive(model, 0, 0, record(0, 1000, 5), record(0, 1001, 5))
    arrive(model, 0, 0, record(0, 1000, 5))
    arrive(model, 1, 0)
    assert [masks(model, number) for number in range(3)] == [[0, 0], [0], []]


# Key store

def test_key_store_frees_the_oldest_for_room():
    # Every list has set index 0, so no key expires and the store of 32 keys fills
    build = Build.small()
    assert build.coin_keys == 32

    def run(fillers):
        model = coin_model(build, FLAG)
        arrive(model, 0, 0, record(0, 1000, 1))
        for number in range(fillers):
            beam = (number + 1) % 2
            arrive(model, beam, 0, *[record(beam, 10000 + 100 * (4 * number + slot), 14) for slot in range(4)])
        arrive(model, 1, 0, record(1, 1000, 1))
        return model

    # One key and seven lists of four leave three places, so the partner still sees the first key
    model = run(7)
    assert masks(model, 8) == [0b01] and len(model.coin.keys) == 30
    # An eighth list frees the first key before its own four enter
    model = run(8)
    assert masks(model, 9) == [0] and masks(model, 0) == [0]
    assert len(model.coin.keys) == 32


def test_expired_keys_are_freed_from_the_oldest_end():
    build = Build.small()
    model = coin_model(build, FLAG)
    arrive(model, 0, 0, record(0, 100, 1), record(0, 150, 1))
    arrive(model, 1, 0, record(1, 400, 1))
    arrive(model, 1, 256, record(1, 500, 1))
    arrive(model, 1, 512, record(1, 600, 1))
    # Beam 1's latest index was 256 when this pass started, which is not above 0 + 256
    assert [(key.beam, key.index) for key in model.coin.keys] == [(0, 0), (0, 0), (1, 0), (1, 256), (1, 512)]
    arrive(model, 1, 768, record(1, 800, 1))
    assert [(key.beam, key.index) for key in model.coin.keys] == [(1, 0), (1, 256), (1, 512), (1, 768)]


def test_expired_key_takes_no_part_in_the_pass():
    # Beam 1 restarts at a lower index, inside the set-index window of beam 0's key, which has expired
    build = Build.small()
    model = coin_model(build, FLAG)
    arrive(model, 0, 0, record(0, 100, 1))
    arrive(model, 1, 512)
    assert model.coin.expired(model.coin.keys[0])
    arrive(model, 1, 200, record(1, 100, 1))
    disable_and_flush(model)
    assert [masks(model, number) for number in range(3)] == [[0], [], [0]]


def test_expired_key_stays_out_after_the_latest_index_falls():
    # Beam 1 restarts twice at lower indices. Beam 0's key expired once and stays out, and an older key of beam 1
    # keeps it from being freed
    build = Build.small()
    model = coin_model(build, FLAG)
    arrive(model, 1, 0, record(1, 900, 1))
    arrive(model, 0, 0, record(0, 100, 1))
    arrive(model, 1, 512)
    arrive(model, 1, 200, record(1, 100, 1))
    arrive(model, 1, 100, record(1, 100, 1))
    assert [(key.beam, key.index, key.expired) for key in model.coin.keys][:2] == [(1, 0, False), (0, 0, True)]
    disable_and_flush(model)
    assert [(header["beam"], header["index"]) for header in headers(model)] == [(1, 0), (0, 0), (1, 512), (1, 200),
                                                                              (1, 100)]
    assert [masks(model, number) for number in range(5)] == [[0], [0], [], [0], [0]]


def test_expired_key_of_a_waiting_list_stays_and_keeps_its_mask():
    # Beam 0's list waits behind beam 2's empty list, and its key expires before its judgement
    build = Build.large()
    model = coin_model(build, FLAG, beams=3)
    arrive(model, 2, 4096)
    first = record(0, 1000, 5)
    arrive(model, 0, 0, first)
    arrive(model, 1, 0, record(1, 1004, 5))
    for index in (1024, 2048, 3072):
        arrive(model, 1, index)
    assert model.lists == [] and [(key.beam, key.index, key.expired) for key in model.coin.keys] == [
        (0, 0, True), (1, 0, False)]
    disable_and_flush(model)
    assert [(header["beam"], header["index"]) for header in headers(model)][:2] == [(2, 4096), (0, 0)]
    assert model.lists[1][1] == judged(first, 0b010, 0)


# Judgement

def test_carried_partner_after_judgement_flags_only_the_later_record():
    build = Build.small()
    model = coin_model(build, FLAG)
    early = record(0, 250, 3)
    arrive(model, 0, 0, early)
    # Beam 1's partner was carried, so its set-0 list is empty and judges beam 0's list
    arrive(model, 1, 0)
    assert len(model.lists) == 2 and masks(model, 0) == [0]
    carried = record(1, 252, 3)
    arrive(model, 1, 256, carried)
    arrive(model, 0, 256)
    assert [(header["beam"], header["index"]) for header in headers(model)] == [(0, 0), (1, 0), (1, 256), (0, 256)]
    assert model.lists[0][1] == judged(early, 0, 0)
    assert model.lists[2][1] == judged(carried, 0b01, 1)
    assert model.counters["CNT_COIN_FLAG"] == 1 and model.counters["CNT_COIN_PARTIAL"] == 0


def test_rule_holds_but_waits_for_the_older_list():
    build = Build.large()
    model = coin_model(build, FLAG, beams=3)
    arrive(model, 0, 1024)
    arrive(model, 1, 0)
    arrive(model, 2, 0)
    # Beam 1's set 0 is complete, but beam 0's set 1024 still waits for beams 1 and 2
    assert model.lists == []
    arrive(model, 1, 1024)
    arrive(model, 2, 1024)
    assert [(header["beam"], header["index"]) for header in headers(model)] == [
        (0, 1024), (1, 0), (2, 0), (1, 1024), (2, 1024)]
    assert model.judged_by == [4, 4, 4, 4, 4]
    assert all(header["partial"] == 0 for header in headers(model))


def test_record_store_forces_partial_judgement_when_a_beam_stops():
    build = Build.small()
    assert (build.coin_records, build.coin_lists) == (20, 8)
    model = coin_model(build, FLAG)

    def four(beam, index):
        return [record(beam, index + 10 * slot, 2 * slot) for slot in range(4)]

    arrive(model, 0, 0, *four(0, 0))
    arrive(model, 1, 0)
    assert len(model.lists) == 2
    # Beam 1 stops. Four waiting lists of five records fill the store of 20
    for period in range(1, 5):
        arrive(model, 0, 256 * period, *four(0, 256 * period))
    assert len(model.lists) == 2
    arrive(model, 0, 256 * 5, *four(0, 256 * 5))
    assert len(model.lists) == 3 and headers(model)[2]["index"] == 256 and headers(model)[2]["partial"] == 1
    arrive(model, 0, 256 * 6, *four(0, 256 * 6))
    assert len(model.lists) == 4 and headers(model)[3]["index"] == 512
    assert model.judged_by[2:] == [6, 7]
    assert model.counters["CNT_COIN_PARTIAL"] == 2

    # The drain judges the other four in arrival order, all partial
    disable_and_flush(model)
    assert [header["index"] for header in headers(model)] == [0, 0] + [256 * period for period in range(1, 7)]
    assert [header["partial"] for header in headers(model)] == [0, 0] + [1] * 6
    assert model.judged_by[4:] == [None] * 4
    assert model.counters["CNT_COIN_PARTIAL"] == 6


def test_list_limit_forces_partial_judgement():
    # Beam 1 sends nothing, and eight empty lists of beam 0 fill the list limit
    build = Build.small()
    model = coin_model(build, FLAG)
    for period in range(8):
        arrive(model, 0, 256 * period)
    assert len(model.lists) == 0
    arrive(model, 0, 256 * 8)
    assert [(header["index"], header["partial"]) for header in headers(model)] == [(0, 1)]
    arrive(model, 0, 256 * 9)
    assert [(header["index"], header["partial"]) for header in headers(model)] == [(0, 1), (256, 1)]


def test_forced_list_whose_rule_holds_is_not_partial():
    build = Build.small()
    model = coin_model(build, FLAG)
    arrive(model, 1, 1 << 20)
    for period in range(7):
        arrive(model, 0, 256 * period)
    assert len(model.lists) == 0
    # The eighth of beam 0 forces beam 1's list out, and beam 0's lists, whose rule held, follow it
    arrive(model, 0, 256 * 7)
    assert [(header["beam"], header["partial"]) for header in headers(model)] == [(1, 1)] + [(0, 0)] * 8
    assert model.counters["CNT_COIN_PARTIAL"] == 1


def test_drain_judges_waiting_lists_in_arrival_order():
    build = Build.small()
    model = coin_model(build, FLAG)
    late = record(0, 400, 3)
    early = record(1, 60, 9)
    arrive(model, 0, 256, late)
    arrive(model, 1, 0, early)
    assert model.lists == []
    disable_and_flush(model)
    assert [(header["beam"], header["partial"]) for header in headers(model)] == [(0, 1), (1, 0)]
    assert model.lists[0][1] == judged(late, 0, 0) and model.lists[1][1] == judged(early, 0, 0)
    assert model.counters["CNT_COIN_PARTIAL"] == 1
    # Idle clears the key store and the latest indices
    assert model.idle and not model.coin.keys and not model.coin.latest and not model.coin.waiting


def test_new_run_after_idle_starts_afresh():
    build = Build.small()
    model = coin_model(build, FLAG)
    arrive(model, 0, 0, record(0, 1000, 5))
    arrive(model, 1, 0, record(1, 1000, 5))
    disable_and_flush(model)
    assert model.write_reg(ADDRESS["CTRL"], 1) == "OKAY"
    # Neither the old key nor beam 0's latest index survive
    arrive(model, 1, 0, record(1, 1000, 5))
    assert len(model.lists) == 2
    arrive(model, 0, 0)
    assert len(model.lists) == 4 and masks(model, 2) == [0]


def pulse_series(build, blocks, arrival, trials, seed):
    rng = np.random.default_rng(seed)
    series = {}
    for trial in range(build.trials):
        values = noise_series(rng, build, blocks)
        if trial in trials:
            values = with_pulse(values, arrival, 40, 1, 0, build.levels - 1)
        series[trial] = to_samples(values)
    return series


def send_periods(model, all_series, blocks):
    build = model.build
    for block in range(blocks):
        for beam, series in enumerate(all_series):
            for trial in range(build.trials):
                push_block(model, beam, trial, block * build.block,
                           series[trial][block * build.block:(block + 1) * build.block])


def test_flush_lists_after_the_drain_are_judged_after_their_own_pass():
    build = Build.small()
    model = started_model(build, COIN_CTRL=FLAG)
    arrival = 3 * build.block - 20.0
    series = [pulse_series(build, 3, arrival, {6, 7, 8}, seed=21 + beam) for beam in range(2)]
    send_periods(model, series, 3)
    assert model.carry[0] and model.carry[1]
    before = len(model.lists)
    disable_and_flush(model)
    flushed = [number for number, header in enumerate(headers(model)) if header["flush"]]
    assert [headers(model)[number]["beam"] for number in flushed] == [0, 1] and flushed[0] >= before

    def near(number):
        return [decode_candidate(item) for item in model.lists[number][1:]
                if abs(decode_candidate(item)["toa"] / 16 - arrival) < 32]
    first, second = near(flushed[0]), near(flushed[1])
    assert first and second
    # No list of beam 1 before the flush holds a record near the pulse, so beam 0's flush record meets no partner
    assert not any(near(number) for number in range(flushed[0]) if headers(model)[number]["beam"] == 1)
    assert all(item["coin_mask"] == 0 and item["interference"] == 0 for item in first)
    # Beam 1's flush list runs its pass with beam 0's flush record in the key store
    assert all(item["coin_mask"] == 0b01 and item["interference"] == 1 for item in second)
    assert headers(model)[flushed[0]]["partial"] == 0 and headers(model)[flushed[1]]["partial"] == 0


def test_flush_list_of_a_stopped_set_is_judged_partial_after_its_pass():
    # Beam 1 stops after two periods, so beam 0's last list and its flush list never see their rule hold
    build = Build.small()
    model = started_model(build, COIN_CTRL=FLAG)
    arrival = 3 * build.block - 20.0
    series = [pulse_series(build, 3, arrival, {6, 7, 8}, seed=23), pulse_series(build, 3, 0.0, set(), seed=24)]
    for block in range(3):
        for beam in range(2 if block < 2 else 1):
            for trial in range(build.trials):
                push_block(model, beam, trial, block * build.block,
                           series[beam][trial][block * build.block:(block + 1) * build.block])
    assert model.carry[0] and not model.carry[1]
    assert [(header["beam"], header["index"]) for header in headers(model)] == [(0, 0), (1, 0), (0, 256), (1, 256)]
    disable_and_flush(model)
    assert [(header["beam"], header["index"], header["flush"], header["partial"]) for header in headers(model)][4:] \
        == [(0, 512, 0, 1), (0, 512, 1, 1)]
    assert model.judged_by[4:] == [None, 5]
    assert model.counters["CNT_COIN_PARTIAL"] == 2 and model.idle


# Triggers

def test_veto_is_causal():
    build = Build.small()
    model = coin_model(build, FLAG, veto=True)
    first = record(0, 1000, 5, snr=BRIGHT)
    second = record(1, 1003, 5, snr=BRIGHT)
    arrive(model, 0, 0, first)
    # The first beam triggers at the end of its own pass, before its list is judged
    assert model.triggers == [trigger_beats(first)] and model.lists == []
    arrive(model, 1, 0, second)
    assert model.triggers == [trigger_beats(first)] and model.vetoed == [(trigger_beats(second), 1)]
    assert (model.counters["CNT_TRIG"], model.counters["CNT_COIN_VETO"]) == (1, 1)
    # The ring records carry the final masks
    assert model.lists[0][1] == judged(first, 0b10, 1) and model.lists[1][1] == judged(second, 0b01, 1)


def test_veto_counts_beams_at_the_end_of_the_own_pass():
    build = Build.large()
    model = coin_model(build, DROP, beams=5, veto=True)
    assert model.read_reg(ADDRESS["COIN_BEAMS"]) == (3, "OKAY")
    bright = [record(beam, 2000 + beam, 40, snr=BRIGHT) for beam in range(5)]
    for beam in range(5):
        arrive(model, beam, 0, bright[beam], record(beam, 9000 + 100 * beam, 40))
    # Beams 0, 1 and 2 see 0, 1 and 2 earlier beams, beams 3 and 4 see 3 and 4
    assert model.triggers == [trigger_beats(bright[beam]) for beam in range(3)]
    assert [number for _, number in model.vetoed] == [3, 4]
    assert (model.counters["CNT_TRIG"], model.counters["CNT_COIN_VETO"]) == (3, 2)
    # Every bright record has four beams at judgement and is removed, triggered or not
    for number in range(5):
        header = headers(model)[number]
        assert (header["count"], header["flagged"], header["removed"]) == (1, 1, 1)
        assert model.lists[number][1] == judged(record(number, 9000 + 100 * number, 40), 0, 0)


def test_without_veto_every_trigger_leaves():
    build = Build.small()
    model = coin_model(build, FLAG)
    first = record(0, 1000, 5, snr=BRIGHT)
    second = record(1, 1003, 5, snr=BRIGHT)
    arrive(model, 0, 0, first, record(0, 3000, 5, snr=(20 << 8) - 1))
    arrive(model, 1, 0, second)
    assert model.triggers == [trigger_beats(first), trigger_beats(second)] and model.trigger_lists == [0, 1]
    assert model.counters["CNT_COIN_VETO"] == 0


# Modes

def test_drop_mode_header_counts_and_empty_list():
    build = Build.large()
    model = coin_model(build, DROP, beams=4, COIN_TIME=40)
    common = {beam: record(beam, 5000 + 10 * beam, 100 + beam) for beam in range(4)}
    pair = {beam: record(beam, 20000, 300) for beam in (0, 1)}
    for beam in range(4):
        extra = [pair[beam]] if beam in pair else []
        arrive(model, beam, 0, common[beam], *extra)
    assert len(model.lists) == 4
    # The common record has three other beams and is removed, the pair's records have one and stay
    assert [(h["count"], h["flagged"], h["removed"]) for h in headers(model)] == [(1, 1, 1), (1, 1, 1), (0, 1, 1),
                                                                                  (0, 1, 1)]
    assert model.lists[0][1] == judged(pair[0], 0b0010, 0)
    assert model.lists[1][1] == judged(pair[1], 0b0001, 0)
    assert [len(records) for records in model.lists] == [2, 2, 1, 1]
    counters = model.counters
    assert (counters["CNT_COIN_FLAG"], counters["CNT_COIN_DROP"], counters["CNT_LIST"]) == (4, 4, 4)


def test_single_active_beam():
    build = Build.large()
    model = coin_model(build, FLAG, beams=1, COIN_BEAMS=1)
    for period in range(3):
        arrive(model, 0, 1024 * period, record(0, 100 + 1024 * period, 3))
        # Judged right after its own pass, and every earlier key has expired
        assert len(model.lists) == period + 1
        assert [key.index for key in model.coin.keys] == [1024 * period]
    assert all(header["partial"] == 0 and header["flagged"] == 0 for header in headers(model))
    assert all(masks(model, number) == [0] for number in range(3))


def traffic(model, seed):
    """Two beams with pulses at the same time and trials in periods 1 and 2, and one pulse in beam 0 alone."""
    build = model.build
    rng = np.random.default_rng(seed)
    series = {}
    for beam in range(2):
        for trial in range(build.trials):
            values = noise_series(rng, build, 4)
            if trial in (4, 5, 6):
                values = with_pulse(values, build.block + 100.0, 30, 0, 0, 1)
                values = with_pulse(values, 2 * build.block + 60.0, 40, 1, 0, 2)
            if beam == 0 and trial == 11:
                values = with_pulse(values, 3 * build.block + 130.0, 35, 0, 0, 0)
            series[(beam, trial)] = to_samples(values)
    for block in range(4):
        for beam in range(2):
            for trial in range(build.trials):
                samples = series[(beam, trial)][block * build.block:(block + 1) * build.block]
                push_block(model, beam, trial, block * build.block, samples)
    assert model.write_reg(ADDRESS["CTRL"], 0) == "OKAY"
    model.flush()


def clear_coin_fields(lists):
    cleared = []
    for records in lists:
        header = replace(HEADER_FIELDS, records[0], partial=0, flagged=0, removed=0)
        cleared.append([header] + [replace(CANDIDATE_FIELDS, item, coin_mask=0, interference=0)
                                   for item in records[1:]])
    return cleared


def test_mode_off_is_the_model_without_the_stage():
    build = Build.small()
    plain = started_model(build, TRIG0=25 << 8, TRIG1=25 << 8)
    traffic(plain, 31)
    # Mode off with every other coincidence register changed, the veto bit included
    off = started_model(build, TRIG0=25 << 8, TRIG1=25 << 8, COIN_CTRL=VETO, COIN_TIME=1000, COIN_TRIAL=9)
    traffic(off, 31)
    assert off.lists == plain.lists and off.triggers == plain.triggers and off.counters == plain.counters
    assert off.written == plain.written and off.trigger_lists == plain.trigger_lists
    assert all(off.counters[name] == 0 for name in COUNTERS if name.startswith("CNT_COIN"))
    assert clear_coin_fields(off.lists) == off.lists
    assert plain.triggers and any(len(records) > 1 for records in plain.lists)

    # The flag mode adds only the coincidence fields, in the same list order, with the same triggers
    flagged = started_model(build, TRIG0=25 << 8, TRIG1=25 << 8, COIN_CTRL=FLAG)
    traffic(flagged, 31)
    assert clear_coin_fields(flagged.lists) == plain.lists and flagged.triggers == plain.triggers
    assert flagged.counters["CNT_COIN_FLAG"] > 0
    lone = [decode_candidate(item) for records in flagged.lists for item in records[1:]
            if abs(decode_candidate(item)["toa"] / 16 - (3 * build.block + 130)) < 32]
    assert lone and all(item["coin_mask"] == 0 for item in lone)


# Registers

@pytest.mark.parametrize("build", [Build.small(), Build.large()], ids=["small", "large"])
def test_coincidence_registers(build):
    model = MfbModel(build)

    def read(name):
        return model.read_reg(ADDRESS[name])[0]

    assert [read(name) for name in ("COIN_CTRL", "COIN_TIME", "COIN_TRIAL", "COIN_BEAMS")] == [
        0, 16, 2, 3 if build.name == "large" else 1]

    # Refused values change nothing
    assert model.write_reg(ADDRESS["COIN_CTRL"], 3) == "SLVERR" and read("COIN_CTRL") == 0
    assert model.write_reg(ADDRESS["COIN_CTRL"], 0x12) == "OKAY" and read("COIN_CTRL") == 0x12
    assert model.write_reg(ADDRESS["COIN_CTRL"], 0xFFFFFFF1) == "OKAY" and read("COIN_CTRL") == 0x11
    for value in (0, build.beams, 0xF):
        assert model.write_reg(ADDRESS["COIN_BEAMS"], value) == "SLVERR"
    assert model.write_reg(ADDRESS["COIN_BEAMS"], build.beams - 1) == "OKAY" and read("COIN_BEAMS") == build.beams - 1
    assert model.write_reg(ADDRESS["COIN_TIME"], 0x12345) == "OKAY" and read("COIN_TIME") == 0x2345
    assert model.write_reg(ADDRESS["COIN_TRIAL"], 0xFFFF) == "OKAY" and read("COIN_TRIAL") == 0x3FF
    assert model.write_reg(ADDRESS["COIN_TIME"], 0xAB00, strb=0b0010) == "OKAY" and read("COIN_TIME") == 0xAB45

    # Writable only while idle
    assert model.write_reg(ADDRESS["CTRL"], 1) == "OKAY"
    for name in ("COIN_CTRL", "COIN_TIME", "COIN_TRIAL", "COIN_BEAMS"):
        before = read(name)
        assert model.write_reg(ADDRESS[name], 1) == "SLVERR" and read(name) == before, name
    for name in ("CNT_COIN_FLAG", "CNT_COIN_DROP", "CNT_COIN_VETO", "CNT_COIN_PARTIAL"):
        assert model.write_reg(ADDRESS[name], 1) == "SLVERR" and read(name) == 0


def test_counter_clear_reaches_the_coincidence_counters():
    model = coin_model(Build.small(), FLAG, veto=True)
    arrive(model, 0, 0, record(0, 1000, 5, snr=BRIGHT))
    arrive(model, 1, 0, record(1, 1000, 5, snr=BRIGHT))
    arrive(model, 0, 256)
    arrive(model, 0, 512)
    disable_and_flush(model)
    assert [model.counters[name] for name in ("CNT_COIN_FLAG", "CNT_COIN_VETO", "CNT_COIN_PARTIAL")] == [2, 1, 2]
    assert model.write_reg(ADDRESS["CTRL"], 1 << 4) == "OKAY"
    assert all(model.counters[name] == 0 for name in COUNTERS)
