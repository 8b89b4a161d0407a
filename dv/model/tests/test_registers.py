"""Register access rules of the model."""

import pytest

from mfb_model import ADDRESS, Build, COUNTERS, MfbModel, decode_header
from mfb_model.registers import coef_address, gd_address

from mfb_model.stream import block_beats

from helpers import push_block, started_model


@pytest.mark.parametrize("build,ident", [(Build.small(), 0x4D460001), (Build.large(), 0x4D460101)])
def test_reset_values(build, ident):
    model = MfbModel(build)
    expected = {
        "ID": ident,
        "SIZE0": build.beams | build.trials << 8 | build.levels << 24,
        "SIZE1": build.block | build.templates << 16 | build.taps << 24,
        "SIZE2": build.K | 64 << 8 | len(build.taus) << 16 | 64 << 24,
        "CTRL": 0, "STATUS": 1, "EPOCH": 0, "ACTIVE": build.beams | build.trials << 16,
        "RING_SIZE": 0, "RING_HEAD": 0, "RING_TAIL": 0, "IRQ_STATUS": 0,
        "DET0": 0xA00, "TRIG0": 0x1400, "LINK0": 16, "CLIPK0": 3, "SHIFT0": 3, "FLOOR0": 16,
        "DET1": 0xA00, "TRIG1": 0x1400, "LINK1": 16, "CLIPK1": 3, "SHIFT1": 3, "FLOOR1": 16,
        "COIN_CTRL": 0, "COIN_TIME": 16, "COIN_TRIAL": 2, "COIN_BEAMS": 3 if build.name == "large" else 1,
    }
    for name, value in expected.items():
        assert model.read_reg(ADDRESS[name]) == (value, "OKAY"), name
    for name in COUNTERS:
        assert model.read_reg(ADDRESS[name]) == (0, "OKAY")


def test_unmapped_and_read_only():
    model = MfbModel(Build.small())
    for address in (0x044, 0x04C, 0x060, 0x098, 0x0B8, 0x160, 0x3FC, gd_address(4), coef_address(0, 16), coef_address(4, 0)):
        assert model.read_reg(address) == (0, "SLVERR"), hex(address)
        assert model.write_reg(address, 1) == "SLVERR"
    for name in ("ID", "STATUS", "RING_HEAD", "CNT_GAP"):
        before = model.read_reg(ADDRESS[name])
        assert model.write_reg(ADDRESS[name], 0xFFFFFFFF) == "SLVERR"
        assert model.read_reg(ADDRESS[name]) == before
    assert MfbModel(Build.large()).read_reg(coef_address(7, 31))[1] == "OKAY"


def test_idle_only_registers_and_ranges():
    model = MfbModel(Build.small())
    assert model.write_reg(ADDRESS["ACTIVE"], 3 | 16 << 16) == "SLVERR"
    assert model.write_reg(ADDRESS["ACTIVE"], 2 | 17 << 16) == "SLVERR"
    assert model.write_reg(ADDRESS["ACTIVE"], 0 | 4 << 16) == "SLVERR"
    assert model.write_reg(ADDRESS["ACTIVE"], 1 | 4 << 16) == "OKAY"
    assert model.write_reg(ADDRESS["RING_SIZE"], 1) == "SLVERR"
    assert model.write_reg(ADDRESS["RING_SIZE"], (1 << 20) + 1) == "SLVERR"
    assert model.write_reg(ADDRESS["RING_SIZE"], 1 << 20) == "OKAY"
    assert model.write_reg(ADDRESS["CTRL"], 1) == "OKAY"
    for name in ("EPOCH", "ACTIVE", "CTX_BASE_LO", "CTX_BASE_HI", "RING_BASE_LO", "RING_BASE_HI", "RING_SIZE"):
        assert model.write_reg(ADDRESS[name], 0) == "SLVERR", name
    assert model.read_reg(ADDRESS["ACTIVE"])[0] == 1 | 4 << 16


def test_partial_strobes():
    model = MfbModel(Build.small())
    assert model.write_reg(ADDRESS["CTX_BASE_HI"], 0x11223344, strb=0b0101) == "OKAY"
    assert model.read_reg(ADDRESS["CTX_BASE_HI"])[0] == 0x00220044
    assert model.write_reg(ADDRESS["CTX_BASE_LO"], 0xFFFFFFFF, strb=0b0010) == "OKAY"
    assert model.read_reg(ADDRESS["CTX_BASE_LO"])[0] == 0x0000FC00
    assert model.write_reg(ADDRESS["CTRL"], 0x1, strb=0b0010) == "OKAY"
    assert model.read_reg(ADDRESS["STATUS"])[0] & 0x8 == 0


def test_coefficient_window_and_swaps():
    model = MfbModel(Build.small())
    assert model.write_reg(coef_address(1, 3), 0xABC) == "OKAY"
    assert model.write_reg(gd_address(2), 0x3FF) == "OKAY"
    assert model.read_reg(coef_address(1, 3))[0] == 0xABC
    assert model.read_reg(gd_address(2))[0] == 0x1FF
    # Idle swap: the written bank becomes active and the window shows the other one
    assert model.write_reg(ADDRESS["CTRL"], 0x2) == "OKAY"
    assert model.read_reg(ADDRESS["STATUS"])[0] == 0x3
    assert model.read_reg(coef_address(1, 3))[0] == 0
    assert model.coefficients[1][1][3] == 0xABC

    # Active threshold bank only while idle
    assert model.write_reg(ADDRESS["DET1"], 0x800) == "OKAY"
    model.write_reg(ADDRESS["CTRL"], 0x1)
    assert model.write_reg(ADDRESS["DET1"], 0x900) == "SLVERR"
    assert model.write_reg(ADDRESS["DET0"], 0x900) == "OKAY"


def test_swap_under_traffic_stays_pending_until_the_old_list_is_out():
    model = started_model(ACTIVE=1 | 2 << 16)
    quiet = [0] * 256
    push_block(model, 0, 0, 0, quiet)
    assert model.write_reg(ADDRESS["CTRL"], 0x3) == "OKAY"
    assert model.read_reg(ADDRESS["STATUS"])[0] & 0x6 == 0x4
    assert model.write_reg(ADDRESS["DET1"], 1) == "SLVERR"
    assert model.write_reg(coef_address(0, 0), 1) == "SLVERR"
    assert model.write_reg(ADDRESS["CTRL"], 0x3) == "OKAY"

    # The old set closes, and its list still holds the swap until the ring has it
    push_block(model, 0, 1, 0, quiet)
    assert len(model.lists) == 1
    assert model.read_reg(ADDRESS["STATUS"])[0] & 0x6 == 0x4
    assert model.write_reg(ADDRESS["DET1"], 1) == "SLVERR"
    push_block(model, 0, 0, 256, quiet)
    assert model.read_reg(ADDRESS["STATUS"])[0] & 0x6 == 0x4
    model.list_out(0)
    assert model.read_reg(ADDRESS["STATUS"])[0] & 0x6 == 0x0
    assert model.write_reg(ADDRESS["DET1"], 1) == "OKAY"
    banks = [decode_header(records[0])["bank"] for records in model.lists]
    assert banks == [1]
    assert model.open_set.bank == 0


def test_swap_with_only_lists_in_flight():
    model = started_model(ACTIVE=1 | 1 << 16)
    push_block(model, 0, 0, 0, [0] * 256)
    push_block(model, 0, 0, 256, [0] * 256)
    model.list_out(0)
    assert model.write_reg(ADDRESS["CTRL"], 0x3) == "OKAY"
    assert model.read_reg(ADDRESS["STATUS"])[0] & 0x6 == 0x4
    model.list_out(1)
    assert model.read_reg(ADDRESS["STATUS"])[0] & 0x6 == 0x0

    # With every list out the next swap settles at once
    assert model.write_reg(ADDRESS["CTRL"], 0x3) == "OKAY"
    assert model.read_reg(ADDRESS["STATUS"])[0] & 0x6 == 0x2


def test_enable_refused_while_draining():
    model = started_model(ACTIVE=1 | 2 << 16)
    push_block(model, 0, 0, 0, [0] * 256)
    assert model.write_reg(ADDRESS["CTRL"], 0x0) == "OKAY"
    assert model.read_reg(ADDRESS["STATUS"])[0] & 0x9 == 0x0
    bank = model.bank
    blocks = model.counters["CNT_BLOCK"]
    assert model.write_reg(ADDRESS["CTRL"], 0x13) == "SLVERR"
    assert model.write_reg(ADDRESS["CTRL"], 0x1) == "SLVERR"
    assert model.bank == bank and model.counters["CNT_BLOCK"] == blocks
    assert model.read_reg(ADDRESS["CTRL"])[0] == 0

    # A write that leaves the enable clear is taken while draining
    assert model.write_reg(ADDRESS["IRQ_ENABLE"], 0x20) == "OKAY"
    assert model.write_reg(ADDRESS["CTRL"], 0x0) == "OKAY"
    model.flush()
    assert model.read_reg(ADDRESS["STATUS"])[0] & 0x9 == 0x1
    assert model.irq
    assert model.write_reg(ADDRESS["CTRL"], 0x1) == "OKAY"
    assert model.read_reg(ADDRESS["STATUS"])[0] & 0x9 == 0x8


def test_ring_tail_and_irq():
    model = started_model(ACTIVE=1 | 1 << 16)
    assert model.write_reg(ADDRESS["IRQ_ENABLE"], 0x3F) == "OKAY"
    push_block(model, 0, 0, 0, [0] * 256)
    assert model.read_reg(ADDRESS["RING_HEAD"])[0] == 1
    assert model.irq
    assert model.write_reg(ADDRESS["RING_TAIL"], 2) == "SLVERR"
    assert model.write_reg(ADDRESS["RING_TAIL"], 1) == "OKAY"
    assert model.write_reg(ADDRESS["IRQ_STATUS"], 0x3F) == "OKAY"
    assert not model.irq


def test_full_ring_drops_whole_lists_and_triggers_still_go():
    model = started_model(ACTIVE=1 | 1 << 16, TRIG1=0)
    model.write_reg(ADDRESS["CTRL"], 0)
    model.flush()
    model.write_reg(ADDRESS["RING_SIZE"], 2)
    model.write_reg(ADDRESS["CTRL"], 1)
    loud = [0] * 256
    loud[100] = 2000
    for block, samples in enumerate(([0] * 256, [0] * 256, loud)):
        push_block(model, 0, 0, 256 * block, samples)
    assert model.written == [True, True, False]
    assert model.counters["CNT_LIST"] == 2
    assert model.counters["CNT_LIST_DROP"] == 1
    dropped = len(model.lists[2]) - 1
    assert dropped > 0
    assert model.counters["CNT_CAND_DROP"] == dropped
    assert len(model.triggers) == dropped == model.counters["CNT_TRIG"]


def test_clear_counters():
    model = started_model(ACTIVE=1 | 1 << 16)
    push_block(model, 0, 0, 0, [0] * 256)
    assert model.counters["CNT_BLOCK"] == 1
    model.write_reg(ADDRESS["CTRL"], 0x11)
    assert all(value == 0 for value in model.counters.values())
    assert model.read_reg(ADDRESS["CTRL"])[0] == 1


def cut_block(model, beam, trial, index, beats):
    """A header and its first few data beats, with no tlast, so the next header ends the block short."""
    for beat in block_beats(beam, trial, index, [0] * 256)[:1 + beats]:
        model.push_beat(beat[0], beat[1], False)


def test_header_ending_a_block_short_takes_the_bank_of_its_block_start():
    model = started_model(ACTIVE=2 | 2 << 16)
    push_block(model, 0, 0, 0, [0] * 256)
    cut_block(model, 0, 1, 0, 10)

    # The header of beam 1 is taken before the swap, but its block starts after it
    beats = block_beats(1, 0, 0, [0] * 256)
    model.push_beat(*beats[0])
    assert model.counters["CNT_SHORT"] == 1
    assert model.write_reg(ADDRESS["CTRL"], 0x3) == "OKAY"
    for beat in beats[1:]:
        model.push_beat(*beat)
    assert (model.open_set.beam, model.open_set.bank) == (1, 0)

    # A header taken between blocks keeps the bank of its own clock
    model.list_out(0)
    push_block(model, 1, 1, 0, [0] * 256)
    model.list_out(1)
    assert model.read_reg(ADDRESS["STATUS"])[0] & 0x6 == 0x0
    beats = block_beats(0, 0, 256, [0] * 256)
    model.push_beat(*beats[0])
    assert model.write_reg(ADDRESS["CTRL"], 0x3) == "OKAY"
    for beat in beats[1:]:
        model.push_beat(*beat)
    assert (model.open_set.beam, model.open_set.bank) == (0, 0)
    banks = [decode_header(records[0])["bank"] for records in model.lists]
    assert banks == [1, 0]


def test_header_held_while_disabled_takes_the_bank_and_active_of_the_enable():
    model = started_model(ACTIVE=2 | 2 << 16)
    push_block(model, 0, 0, 0, [0] * 256)
    cut_block(model, 0, 1, 0, 10)
    assert model.write_reg(ADDRESS["CTRL"], 0x0) == "OKAY"

    # The header ends the block short and waits through the drain, the flush and an idle swap
    beats = block_beats(1, 1, 0, [0] * 256)
    model.push_beat(*beats[0])
    model.flush()
    assert model.idle and model.held is not None
    assert model.counters["CNT_SHORT"] == 1 and model.counters["CNT_ORDER"] == 0
    assert model.write_reg(ADDRESS["CTRL"], 0x2) == "OKAY"
    assert model.read_reg(ADDRESS["STATUS"])[0] & 0x7 == 0x1

    # Enabling starts its block on the new bank, as an order error against ACTIVE as it stands then
    assert model.write_reg(ADDRESS["ACTIVE"], 2 | 4 << 16) == "OKAY"
    assert model.write_reg(ADDRESS["CTRL"], 0x1) == "OKAY"
    assert model.held is None
    assert (model.open_set.beam, model.open_set.bank, model.open_set.brk) == (1, 0, True)
    assert model.counters["CNT_ORDER"] == 1 and model.counters["CNT_MISSING"] == 1
    for beat in beats[1:]:
        model.push_beat(*beat)
    for trial in (2, 3):
        push_block(model, 1, trial, 0, [0] * 256)
    assert [decode_header(records[0])["bank"] for records in model.lists] == [1, 0]
    assert model.counters["CNT_BLOCK"] == 5


def test_held_header_checked_against_active_at_the_enable():
    model = started_model(ACTIVE=2 | 4 << 16)
    cut_block(model, 0, 0, 0, 3)
    assert model.write_reg(ADDRESS["CTRL"], 0x0) == "OKAY"
    beats = block_beats(1, 3, 0, [0] * 256)
    model.push_beat(*beats[0])
    model.flush()
    assert model.counters["CNT_RANGE"] == 0
    assert model.write_reg(ADDRESS["ACTIVE"], 2 | 2 << 16) == "OKAY"
    assert model.write_reg(ADDRESS["CTRL"], 0x1) == "OKAY"
    assert model.counters["CNT_RANGE"] == 1 and model.open_set is None
    for beat in beats[1:]:
        model.push_beat(*beat)
    assert model.counters["CNT_LONG"] == 0 and model.counters["CNT_BLOCK"] == 1


def test_held_header_is_lost_in_a_reset():
    model = started_model(ACTIVE=2 | 2 << 16)
    cut_block(model, 0, 0, 0, 3)
    assert model.write_reg(ADDRESS["CTRL"], 0x0) == "OKAY"
    model.push_beat(*block_beats(1, 0, 0, [0] * 256)[0])
    assert model.held is not None
    model.reset()
    assert model.held is None and model.block is None
