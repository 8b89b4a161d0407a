"""Mask swaps under traffic: the boundary block dropped on every beam, and mask writes refused while pending."""

import cocotb

from fdmt_env import FdmtBench
from fdmt_stimulus import Spectra
from mfb_fdmt_model import MASK_WINDOW, SLVERR

CTRL_ENABLE = 0x1
CTRL_SWAP = 0x2
STATUS_BANK = 0x2
STATUS_PENDING = 0x4
FILL = 200


def mask_words(build, channels):
    words = [0] * (build.channels // 32)
    for channel in channels:
        words[channel // 32] |= 1 << channel % 32
    return words


async def load_mask(bench, words):
    for number, word in enumerate(words):
        await bench.write(MASK_WINDOW + 4 * number, word)


async def expect_swap_state(bench, bank, pending, when):
    status = await bench.read("STATUS")
    ctrl = await bench.read("CTRL")
    want = (STATUS_BANK if bank else 0) | (STATUS_PENDING if pending else 0)
    if status & (STATUS_BANK | STATUS_PENDING) != want:
        bench.error(f"STATUS reads {status:#x} {when}, expected bank {bank} and pending {int(pending)}")
    if bool(ctrl & CTRL_SWAP) != pending:
        bench.error(f"CTRL[1] reads {ctrl >> 1 & 1} {when}, expected the pending bit {int(pending)}")


@cocotb.test()
async def test_mask_swap_under_traffic(dut):
    """A swap requested while the newest index is 299 lands at 512, so block 1 of both beams is not sent and is
    counted. Blocks 0 and 2 on either side use one mask each and equal the model, whose masked channels carry the
    fill value far above the noise."""
    bench = FdmtBench(dut, seed=71)
    build = await bench.start()
    await bench.configure(top=5 * build.channels + 3, beams=2, fill=FILL)
    count = 3 * build.block + build.trials + 8
    spectra = Spectra(build, 71, count)
    masked = [1, 5, 17, 33] + list(range(40, 48)) + [build.channels - 1]
    await load_mask(bench, mask_words(build, masked))

    first = 300
    bench.send_indices(0, first, spectra)
    await bench.control(CTRL_ENABLE | CTRL_SWAP)
    await expect_swap_state(bench, 0, True, "after the request")
    boundary = (first - 1) // build.block * build.block + build.block
    bench.send_indices(first, count - first, spectra)
    await bench.drain()
    bench.compare()
    await bench.check_counters()
    await expect_swap_state(bench, 1, False, "after the boundary")

    dropped = boundary // build.block - 1
    sent = {(item["beam"], item["index"] // build.block) for item in bench.observed_sets()}
    for beam in range(bench.beams):
        if (beam, dropped) in sent:
            bench.error(f"block {dropped} of beam {beam}, which holds the swap boundary {boundary}, was sent")
        for block in (dropped - 1, dropped + 1):
            if (beam, block) not in sent:
                bench.miss(f"block {block} of beam {beam} beside the swap was not sent")
    swaps = await bench.read("CNT_DROP_SWAP")
    if swaps != bench.beams:
        bench.error(f"CNT_DROP_SWAP reads {swaps}, expected one per beam ({bench.beams})")
    old = [await bench.read(MASK_WINDOW + 4 * number) for number in range(build.channels // 32)]
    if any(old):
        bench.error("the mask window does not show the old, empty bank after the swap")
    bench.figure(f"swap requested at newest index {first - 1}, boundary {boundary}, block {dropped} dropped on "
                 f"{swaps} beams, block sets sent {sorted(sent)}")
    bench.report("mask swap under traffic")


@cocotb.test()
async def test_mask_write_while_pending(dut):
    """While a swap waits for its boundary, mask writes return SLVERR and change nothing, and a second request is
    ignored. The first spectrum at the boundary ends the wait, and the window takes writes again."""
    bench = FdmtBench(dut, seed=72)
    build = await bench.start()
    await bench.configure(top=50 * build.channels, beams=2, fill=FILL)
    count = 2 * build.block + build.trials + 8
    spectra = Spectra(build, 72, count)
    await load_mask(bench, mask_words(build, range(8, 16)))

    bench.send_indices(0, 100, spectra)
    await bench.control(CTRL_ENABLE | CTRL_SWAP)
    await expect_swap_state(bench, 0, True, "after the request")
    await bench.write(MASK_WINDOW, 0xFFFFFFFF, expect=SLVERR)
    if await bench.read(MASK_WINDOW) != 0xFF00:
        bench.error("a refused mask write changed the inactive bank")
    await bench.write("CTRL", CTRL_ENABLE | CTRL_SWAP)
    await expect_swap_state(bench, 0, True, "after a second request")

    # still short of the boundary at 256
    bench.send_indices(100, build.block - 100, spectra)
    await bench.wait_until(bench.source.idle, 10_000_000, "the input going in")
    await bench.cycles(16)
    await expect_swap_state(bench, 0, True, "with the newest index one below the boundary")
    await bench.write(MASK_WINDOW + 4, 1, expect=SLVERR)

    bench.send_indices(build.block, count - build.block, spectra)
    await bench.wait_until(bench.source.idle, 10_000_000, "the input going in")
    await bench.cycles(16)
    await expect_swap_state(bench, 1, False, "past the boundary")
    await bench.write(MASK_WINDOW + 4, 0x80000001)
    if await bench.read(MASK_WINDOW + 4) != 0x80000001:
        bench.error("the mask window did not take a write after the swap")
    await bench.drain()
    bench.compare()
    await bench.check_counters()
    bench.figure(f"block sets sent {len(bench.observed_sets())}, CNT_DROP_SWAP {bench.model.counters['CNT_DROP_SWAP']}")
    bench.report("mask write while a swap is pending")
