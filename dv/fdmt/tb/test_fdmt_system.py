"""The small front end drives the small bank: dispersed pulses in the spectra come out as the bank's candidates."""

import cocotb
import numpy as np

from fdmt_env import FdmtBench
from fdmt_stimulus import NOISE_MEAN, Spectra
from mfb_fdmt_model import block_beats, path_terms, trial_path
from mfb_fdmt_model.reference import float_dedisperse, snr

from mfb_bench import Bench
from mfb_model import decode_candidate

RATIO_TARGET = 0.90
MIN_PULSES = 40
# Front end inputs in the wrapper, held at zero until its bench takes them over
FRONT_INPUTS = [
    "s_axis_spec_tdata", "s_axis_spec_tuser", "s_axis_spec_tvalid", "s_axis_spec_tlast",
    "m_axi_awready", "m_axi_wready", "m_axi_bid", "m_axi_bresp", "m_axi_bvalid",
    "m_axi_arready", "m_axi_rid", "m_axi_rdata", "m_axi_rresp", "m_axi_rlast", "m_axi_rvalid",
    "s_axil_awaddr", "s_axil_awprot", "s_axil_awvalid", "s_axil_wdata", "s_axil_wstrb", "s_axil_wvalid",
    "s_axil_bready", "s_axil_araddr", "s_axil_arprot", "s_axil_arvalid", "s_axil_rready",
]


def place_pulses(front, spectra, blocks, rng):
    """Blocks 1 on (block 0 seeds the bank). The bank's filters reach about a block, so beam 0 gets one pulse a block,
    which the bank must find at its trial. Beam 1 gets pulses 25 samples apart for the sensitivity figure, which the
    bank joins into clusters and which only its model comparison covers."""
    build = front.build
    placed = []
    per_block = -(-MIN_PULSES // (blocks - 1))
    spacing = build.block // per_block
    for block in range(1, blocks):
        trial = int(rng.integers(0, front.trials))
        arrival = block * build.block + float(rng.uniform(40, build.block - 40))
        spectra.add_pulse(0, front.band_top, trial, arrival, height=float(rng.uniform(40, 120)))
        placed.append((0, trial, arrival))
        for slot in range(per_block):
            trial = int(rng.integers(0, front.trials))
            arrival = block * build.block + slot * spacing + 4 + float(rng.uniform(0, spacing - 22))
            spectra.add_pulse(1, front.band_top, trial, arrival, height=float(rng.uniform(30, 120)))
            placed.append((1, trial, arrival))
    return placed


async def run_system(dut):
    """Pulses at random trials and block positions of four blocks through both blocks, and the bank's model fed
    with the front end's model output."""
    for name in FRONT_INPUTS:
        getattr(dut, "fdmt_" + name).value = 0
    dut.u_bank.u_rst_sync.sync_q.value = 0b11
    dut.u_fdmt.u_rst_sync.sync_q.value = 0b11
    bank = Bench(dut, seed=61, trigger_ready=1.0)
    await bank.start()
    front = FdmtBench(dut, seed=62, prefix="fdmt_", watch_output=True)
    build = await front.start(ticker=bank.env.ticker)
    rng = np.random.default_rng(61)
    top = 7 * build.channels + 5
    await front.configure(top=top, offset=NOISE_MEAN * build.channels, enable=False)

    # the bank's model takes the front end's model output, block set by block set, once the run is over
    await bank.enable()
    await front.write("CTRL", 1)
    blocks = 5
    count = blocks * build.block + front.trials + 8
    spectra = Spectra(build, 61, count)
    placed = place_pulses(front, spectra, blocks, rng)
    front.send_indices(0, count, spectra)
    await front.drain()
    for item in front.model.sets:
        for trial in range(front.trials):
            for beat in block_beats(item.index, item.beam, trial, item.first, item.samples[trial]):
                bank.model.push_beat(*beat)
    return bank, front, spectra, placed, top


def bank_candidates(bank):
    out = []
    for records in bank.driver.lists:
        out += [decode_candidate(record) for record in records[1:]]
    return out


@cocotb.test()
async def test_pulses_through_the_bank(dut):
    """The front end's output equals its model, the bank's lists equal the bank's model fed with the front end's
    model output, and every pulse meets the sensitivity figure at the front end's output."""
    bank, front, spectra, placed, top = await run_system(dut)
    build = front.build
    front.compare()
    await front.check_counters()
    try:
        await bank.finish()
    except AssertionError as failure:
        front.error(f"the bank's lists differ from its model fed with the front end's model output: {failure}")

    # sensitivity of the front end's output against the float dedispersion of the same spectra
    sigma = np.sqrt(((2 * 8 + 1) ** 2 - 1) / 12)
    ratios = []
    for beam, trial, arrival in placed:
        k = int(arrival) // build.block
        around = int(arrival) - k * build.block
        item = next(item for item in front.model.sets if item.beam == beam and item.block == k)
        scores = [snr(item.samples[d] + NOISE_MEAN * build.channels, path_terms(trial_path(front.plan, d)),
                      NOISE_MEAN, sigma, around) for d in range(front.trials)]
        peak = int(np.argmax(scores))
        window = np.stack([spectra(beam, k * build.block + i) for i in range(build.block + front.trials - 1)], axis=1)
        reference, terms = float_dedisperse(window.astype(np.float64), top, trial)
        ratio = scores[peak] / snr(reference, terms, NOISE_MEAN, sigma, around)
        ratios.append(ratio)
        if abs(peak - trial) > 1 or ratio < RATIO_TARGET:
            front.miss(f"pulse of trial {trial} on beam {beam} at {arrival:.1f}: peak S/N at trial {peak}, "
                       f"{ratio:.1%} of the float dedispersion's")
    front.figure(f"{len(bank.driver.lists)} lists from the bank")
    front.figure(f"sensitivity: {sum(1 for r in ratios if r >= RATIO_TARGET)} of {len(ratios)} pulses at >= "
                 f"{RATIO_TARGET:.0%} of the float S/N (min {min(ratios):.1%}, median {np.median(ratios):.1%})")
    front.report("front end into the bank")


@cocotb.test()
async def test_single_pulses_at_their_trial(dut):
    """Every single pulse is reported by the bank within four samples, by a candidate whose trial is the pulse's
    or a neighbour. The lists are left to test_pulses_through_the_bank."""
    bank, front, _, placed, _ = await run_system(dut)
    await bank.finish(compare=False)

    # the strongest record of the pulse's beam within four samples of its arrival
    candidates = bank_candidates(bank)
    found = 0
    single = 0
    for beam, trial, arrival in placed:
        if beam != 0:
            continue
        single += 1
        near = [item for item in candidates if item["beam"] == beam and abs(item["toa"] / 16 - arrival) <= 4]
        best = max(near, key=lambda item: item["snr"], default=None)
        if best is not None and abs(best["trial"] - trial) <= 1:
            found += 1
        else:
            front.miss(f"pulse of trial {trial} on beam {beam} at {arrival:.1f}: bank candidate "
                       f"{None if best is None else (best['trial'], best['toa'] / 16)}")
    front.figure(f"{found} of {single} single pulses found by the bank at their trial or a neighbour and within "
                 f"four samples, {len(bank.driver.lists)} lists")
    assert single and found == single, f"{single - found} of {single} single pulses missed, first: {(front.misses or ['none'])[0]}"
