"""The transaction-level model's framing, continuity, mask, drops and registers."""

import numpy as np
import pytest

from mfb_fdmt_model import (ADDRESS, CUT_OVERTAKE, CUT_READ_ERROR, MASK_WINDOW, OKAY, PLAN_ROWS, SLVERR, FdmtBuild,
                            FdmtModel, active_word, dedisperse_block, make_plan, spectrum_beats)

BUILD = FdmtBuild.small()
T = BUILD.block
SPAN = BUILD.block + BUILD.trials - 1


def enabled_model(top=BUILD.f_min, beams=2, fill=0):
    model = FdmtModel(BUILD)
    plan = make_plan(BUILD.channels, BUILD.trials, BUILD.levels, BUILD.block, top)
    for address, data in model.load_plan(plan):
        assert model.write(address, data) == OKAY
    model.write(ADDRESS["ACTIVE"], active_word(beams, BUILD.trials))
    model.write(ADDRESS["FILL"], fill)
    assert model.write(ADDRESS["CTRL"], 1) == OKAY
    return model, plan


def spectra_of(seed, count):
    return np.random.default_rng(seed).integers(0, 256, (BUILD.channels, count))


def feed(model, beam, first, data, restart_at=()):
    for column in range(data.shape[1]):
        index = first + column
        for beat in spectrum_beats(beam, index, data[:, column], index in restart_at):
            model.beat(*beat)


def feed_beams(model, first, datas):
    for column in range(datas[0].shape[1]):
        for beam, data in enumerate(datas):
            for beat in spectrum_beats(beam, first + column, data[:, column]):
                model.beat(*beat)


def test_blocks_equal_the_fdmt_of_their_spectra():
    model, plan = enabled_model()
    datas = [spectra_of(1, 3 * T), spectra_of(2, 3 * T)]
    feed_beams(model, 0, datas)
    assert [(item.beam, item.block) for item in model.sets] == [(0, 0), (1, 0), (0, 1), (1, 1)]
    assert model.closing(0) == T + BUILD.trials - 2 | 7
    for item in model.sets:
        data = datas[item.beam][:, item.index:item.index + SPAN]
        samples, _, _, _ = dedisperse_block(plan, data, BUILD.trials, BUILD.cache_beats)
        assert np.array_equal(item.samples, samples)
        assert item.first == (item.block == 0)
    assert model.counters["CNT_SPECTRA"] == 6 * T and model.counters["CNT_SETS"] == 4
    assert model.counters["CNT_RESTART"] == 2


def test_first_block_after_a_mid_block_start():
    model, _ = enabled_model(beams=1)
    feed(model, 0, 100, spectra_of(3, 3 * T))
    assert [(item.block, item.first) for item in model.sets] == [(1, True), (2, False)]


def test_gap_restarts_and_drops_the_straddling_block():
    model, _ = enabled_model(beams=1)
    feed(model, 0, 0, spectra_of(4, T + 40))
    feed(model, 0, 2 * T + 3, spectra_of(5, 2 * T + 20))
    assert [(item.block, item.first) for item in model.sets] == [(0, True), (3, True)]
    assert model.counters["CNT_GAP"] == 1 and model.counters["CNT_RESTART"] == 2
    assert model.counters["CNT_DROP_RESTART"] == 1


def test_restart_flag_without_a_gap():
    model, _ = enabled_model(beams=1)
    feed(model, 0, 0, spectra_of(6, 4 * T), restart_at={T + 5})
    assert model.counters["CNT_GAP"] == 0 and model.counters["CNT_RESTART"] == 2
    assert [(item.block, item.first) for item in model.sets] == [(2, True)]
    assert model.counters["CNT_DROP_RESTART"] == 2


def test_framing_counts():
    model, _ = enabled_model(beams=1, fill=0x5A)
    values = np.arange(BUILD.channels) % 256
    beats = spectrum_beats(0, 0, values)
    # short by tlast, then a long one, then stray beats, then a beam out of range
    for beat in beats[:3]:
        model.beat(beat[0], beat[1], 1 if beat is beats[2] else beat[2])
    for beat in spectrum_beats(0, 1, values) + beats[1:3]:
        model.beat(*beat)
    for beat in spectrum_beats(1, 2, values):
        model.beat(*beat)
    counters = model.counters
    assert (counters["CNT_SHORT"], counters["CNT_LONG"], counters["CNT_RANGE"]) == (1, 1, 1)
    assert counters["CNT_SPECTRA"] == 2


def test_short_spectra_ended_by_the_next_header():
    fill = 0x5A
    model, _ = enabled_model(fill=fill)
    whole, _ = enabled_model(fill=fill)
    count = SPAN + 8
    datas = [spectra_of(30, count), spectra_of(31, count)]
    shorts = 0
    for index in range(count):
        for beam, data in enumerate(datas):
            values = data[:, index].copy()
            beats = spectrum_beats(beam, index, values)
            # every fifth spectrum of beam 1 stops after 0 to 7 data beats with no tlast
            if beam == 1 and index % 5 == 0 and index < count - 1:
                kept = index // 5 % 8
                beats = beats[:1 + kept]
                values[8 * kept:] = fill
                shorts += 1
            for beat in beats:
                model.beat(*beat)
            for beat in spectrum_beats(beam, index, values):
                whole.beat(*beat)
    assert [(item.beam, item.block) for item in model.sets] == [(0, 0), (1, 0)]
    for mine, other in zip(model.sets, whole.sets):
        assert np.array_equal(mine.samples, other.samples)
    counters = model.counters
    assert counters["CNT_SHORT"] == shorts and counters["CNT_SPECTRA"] == 2 * count
    assert (counters["CNT_LONG"], counters["CNT_RESTART"], counters["CNT_GAP"]) == (0, 2, 0)


def test_swap_counts_a_header_whose_spectrum_is_still_open():
    model, _ = enabled_model(beams=1)
    data = spectra_of(32, 2 * T + 8)

    # the first spectrum is admitted at its header, so the swap waits for its boundary
    beats = spectrum_beats(0, 0, data[:, 0])
    for beat in beats[:3]:
        model.beat(*beat)
    model.write(ADDRESS["CTRL"], 0x3)
    assert model.swap_at == T and model.read(ADDRESS["STATUS"]) & 0x6 == 0x4
    feed(model, 0, 1, data[:, 1:T + 2])
    assert model.read(ADDRESS["STATUS"]) & 0x6 == 0x2

    # index T + 2 is in while its data beats are still coming, so it sets the boundary
    for beat in spectrum_beats(0, T + 2, data[:, T + 2])[:4]:
        model.beat(*beat)
    model.write(ADDRESS["CTRL"], 0x3)
    assert model.swap_at == 2 * T
    feed(model, 0, T + 3, data[:, T + 3:2 * T])
    assert model.read(ADDRESS["STATUS"]) & 0x6 == 0x6


def test_disabled_input_is_discarded_and_counted():
    model = FdmtModel(BUILD)
    feed(model, 0, 0, spectra_of(7, 5))
    assert model.counters["CNT_DISCARD"] == 5 and model.counters["CNT_SPECTRA"] == 0


def test_mask_swap_lands_on_a_block_boundary():
    model, plan = enabled_model(beams=1, fill=7)
    data = spectra_of(8, 4 * T)
    for word in range(BUILD.channels // 32):
        assert model.write(MASK_WINDOW + 4 * word, 0xF0F0F0F0) == OKAY
    feed(model, 0, 0, data[:, :T + 10])
    model.write(ADDRESS["CTRL"], 0x3)
    assert model.read(ADDRESS["STATUS"]) & 0x4
    assert model.write(MASK_WINDOW, 0) == SLVERR
    feed(model, 0, T + 10, data[:, T + 10:])
    assert [item.block for item in model.sets] == [0, 2]
    assert model.counters["CNT_DROP_SWAP"] == 1
    masked = data[:, 2 * T:2 * T + SPAN].copy()
    bits = [0xF0F0F0F0 >> (c % 32) & 1 for c in range(BUILD.channels)]
    masked[np.array(bits, dtype=bool)] = 7
    samples, _, _, _ = dedisperse_block(plan, masked, BUILD.trials, BUILD.cache_beats)
    assert np.array_equal(model.sets[1].samples, samples)
    assert not model.read(ADDRESS["STATUS"]) & 0x4 and model.read(ADDRESS["STATUS"]) & 0x2


def test_plan_that_does_not_fit_is_refused():
    model = FdmtModel(BUILD)
    plan = make_plan(BUILD.channels, BUILD.trials, BUILD.levels, BUILD.block, BUILD.f_min)
    for address, data in model.load_plan(plan):
        model.write(address, data)
    model.write(ADDRESS["PLAN_WINDOW"], BUILD.cache_beats + 1)
    model.write(ADDRESS["IRQ_ENABLE"], 1)
    assert model.write(ADDRESS["CTRL"], 1) == SLVERR
    assert model.read(ADDRESS["STATUS"]) & 0x10 and not model.read(ADDRESS["STATUS"]) & 0x8 and model.irq()
    model.write(ADDRESS["PLAN_WINDOW"], plan.window)
    model.write(PLAN_ROWS, 0)
    assert model.write(ADDRESS["CTRL"], 1) == SLVERR
    model.write(PLAN_ROWS, plan.totals[0])
    assert model.write(ADDRESS["CTRL"], 1) == OKAY


def test_idle_only_registers_refused_while_enabled():
    model, _ = enabled_model()
    for name in ("ACTIVE", "OUT_OFFSET", "OUT_SHIFT", "FILL", "BASE_LO", "BASE_HI", "PLAN_INDEX", "PLAN_DATA",
                 "PLAN_WINDOW"):
        assert model.write(ADDRESS[name], 1) == SLVERR, name
    assert model.write(ADDRESS["IRQ_ENABLE"], 7) == OKAY


def test_write_error_drops_the_sets_that_read_the_tile():
    model, _ = enabled_model(beams=1)
    model.write_error(0, (T + 8) // 8)
    feed(model, 0, 0, spectra_of(9, 4 * T))
    assert [item.block for item in model.sets] == [2]
    assert model.counters["CNT_DROP_ERROR"] == 2 and model.counters["CNT_AXI_WERR"] == 1
    assert model.beams[0].lost_range is None


def test_cuts_are_counted_by_cause():
    model, _ = enabled_model(beams=1)
    feed(model, 0, 0, spectra_of(10, 4 * T))
    model.cut(0, 0, 5, CUT_OVERTAKE)
    model.cut(0, 1, 0, CUT_READ_ERROR)
    assert model.sets[0].trials == 5 and model.sets[1].trials == 0
    assert model.counters["CNT_DROP_OVERTAKE"] == 1 and model.counters["CNT_DROP_ERROR"] == 1
    assert model.counters["CNT_AXI_RERR"] == 1


def test_output_scaling_saturates_and_counts():
    model = FdmtModel(BUILD)
    plan = make_plan(BUILD.channels, BUILD.trials, BUILD.levels, BUILD.block, BUILD.f_min)
    for address, data in model.load_plan(plan):
        model.write(address, data)
    model.write(ADDRESS["ACTIVE"], active_word(1, BUILD.trials))
    model.write(ADDRESS["OUT_OFFSET"], 0xFFFFFF)
    model.write(ADDRESS["CTRL"], 1)
    feed(model, 0, 0, np.zeros((BUILD.channels, 2 * T), dtype=np.int64))
    assert model.counters["CNT_SATURATE"] == BUILD.trials * T
    assert (model.sets[0].samples == -32768).all()


def test_spec_restart_example():
    model, _ = enabled_model(beams=1)
    feed(model, 0, 0, spectra_of(11, 1001))
    feed(model, 0, 1100, spectra_of(12, 3 * T))
    assert [(item.block, item.first) for item in model.sets] == [(0, True), (1, False), (2, False), (5, True),
                                                                     (6, False)]
    assert model.counters["CNT_DROP_RESTART"] == 1 and model.drops == [(0, 3, "restart")]


def test_spec_swap_example():
    model, _ = enabled_model(beams=2)
    feed_beams(model, 0, [spectra_of(13, 1001), spectra_of(14, 1001)])
    model.write(ADDRESS["CTRL"], 0x3)
    assert model.swap_at == 1024 and model.read(ADDRESS["CTRL"]) == 0x3
    feed_beams(model, 1001, [spectra_of(15, 2 * T), spectra_of(16, 2 * T)])
    assert [(item.beam, item.block) for item in model.sets][-4:] == [(0, 2), (1, 2), (0, 4), (1, 4)]
    assert model.counters["CNT_DROP_SWAP"] == 2 and model.read(ADDRESS["STATUS"]) & 0x6 == 0x2


def test_swap_before_any_spectrum_is_immediate():
    model, _ = enabled_model()
    model.write(ADDRESS["CTRL"], 0x3)
    assert model.read(ADDRESS["STATUS"]) & 0x6 == 0x2


def test_register_refusals():
    model = FdmtModel(BUILD)
    assert model.write(ADDRESS["ID"], 0) == SLVERR
    assert model.write(ADDRESS["CNT_SETS"], 0) == SLVERR
    assert model.write(0x0F0, 0) == SLVERR
    assert model.write(PLAN_ROWS + 4 * (BUILD.levels + 1), 1) == SLVERR
    assert model.write(MASK_WINDOW + 4 * (BUILD.channels // 32), 1) == SLVERR
    assert model.write(ADDRESS["ACTIVE"], active_word(3, 16)) == SLVERR
    assert model.write(ADDRESS["ACTIVE"], active_word(1, 17)) == SLVERR
    assert model.write(ADDRESS["ACTIVE"], active_word(1, 0)) == SLVERR
    assert model.read(ADDRESS["ACTIVE"]) == 0x00100002
    model.write(ADDRESS["PLAN_INDEX"], 0 << 16 | 63)
    assert model.write(ADDRESS["PLAN_DATA"], 5) == SLVERR
    assert model.write(ADDRESS["PLAN_DATA"], 0) == SLVERR
    assert model.read(ADDRESS["PLAN_INDEX"]) == 63
    assert model.write(ADDRESS["PLAN_DATA"], 4) == OKAY and model.read(ADDRESS["PLAN_INDEX"]) == 64
    assert model.write(ADDRESS["PLAN_DATA"], 1) == SLVERR
    model.write(ADDRESS["PLAN_INDEX"], 3 << 16)
    assert model.write(ADDRESS["PLAN_DATA"], 251 << 17) == SLVERR
    assert model.write(ADDRESS["PLAN_DATA"], 250 << 17 | 65536) == OKAY
    model.write(ADDRESS["PLAN_INDEX"], 5 << 16)
    assert model.write(ADDRESS["PLAN_DATA"], 1) == SLVERR
    model.write(ADDRESS["PLAN_INDEX"], 9 << 16)
    assert model.write(ADDRESS["PLAN_DATA"], 65537) == SLVERR
    assert model.read(ADDRESS["STATUS"]) == 0x1


def test_cut_set_is_not_counted_as_sent():
    model, _ = enabled_model(beams=1)
    feed(model, 0, 0, spectra_of(17, 2 * T))
    assert model.counters["CNT_SETS"] == 1
    model.cut(0, 0, 3, CUT_OVERTAKE)
    assert model.counters["CNT_SETS"] == 0 and model.counters["CNT_DROP_OVERTAKE"] == 1
    assert model.registers["IRQ_STATUS"] & 0x8


def test_block_waits_for_its_tile_to_close():
    model, _ = enabled_model(beams=1)
    last = T + BUILD.trials - 2
    feed(model, 0, 0, spectra_of(18, last + 1))
    assert model.sets == []
    feed(model, 0, last + 1, spectra_of(19, (last | 7) - last))
    assert [item.block for item in model.sets] == [0]


def test_restart_flush_makes_a_complete_block_ready():
    model, _ = enabled_model(beams=1)
    last = T + BUILD.trials - 2
    feed(model, 0, 0, spectra_of(20, last + 1))
    feed(model, 0, last + 50, spectra_of(21, 10))
    assert [item.block for item in model.sets] == [0]
    assert model.counters["CNT_DROP_RESTART"] == 1


def test_spec_leftovers_example():
    model, _ = enabled_model(beams=1)
    data = spectra_of(12, 1400 + 7 * T)
    feed(model, 0, 0, data[:, :612])
    model.restart_context(0, begun=1)
    feed(model, 0, 700, data[:, 700:1300])
    assert [item.block for item in model.sets] == [0, 1, 3, 4]
    model.restart_context(0, begun=1, undrained=True)
    feed(model, 0, 1400, data[:, 1400:7 * T + BUILD.trials + 8])
    assert [item.block for item in model.sets] == [0, 6]
    assert model.sets[1].first
    model.cut(0, 0, 1, "restart")
    assert model.counters["CNT_DROP_RESTART"] == 6 and model.counters["CNT_SETS"] == 1


def test_lower_restart_drops_ready_sets_not_begun():
    model, _ = enabled_model(beams=1)
    data = spectra_of(13, 4 * T)
    feed(model, 0, 0, data[:, :3 * T + 40])
    assert [item.block for item in model.sets] == [0, 1, 2]
    model.restart_context(0, begun=1)
    feed(model, 0, 10, data[:, :T + BUILD.trials + 8])
    assert [item.block for item in model.sets] == [0]
    assert model.counters["CNT_DROP_RESTART"] == 3 and model.counters["CNT_SETS"] == 1
