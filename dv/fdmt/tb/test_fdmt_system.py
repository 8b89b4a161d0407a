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
    """At least MIN_PULSES pulses over trials, beams and blocks 1 on (block 0 seeds the bank), far enough apart
    that each has its own peak."""
    build = front.build
    placed = []
    per_block = -(-MIN_PULSES // ((blocks - 1) * front.beams))
    spacing = build.block // per_block
    for block in range(1, blocks):
        for beam in range(front.beams):
            for slot in range(per_block):
                trial = int(rng.integers(0, front.trials))
                arrival = block * build.block + slot * spacing + 12 + float(rng.uniform(0, spacing - 40))
                spectra.add_pulse(beam, front.band_top, trial, arrival, height=float(rng.uniform(40, 120)))
                placed.append((beam, trial, arrival))
    return placed


@cocotb.test()
async def test_pulses_through_the_bank(dut):
    """Pulses at every trial and across the band positions of four blocks go through both blocks. The front end's
    output equals its model, the bank's lists equal the bank's model fed with that output, each pulse is found by
    the bank at its trial or a neighbour, and the sensitivity figure is printed."""
    for name in FRONT_INPUTS:
        getattr(dut, "fdmt_" + name).value = 0
    dut.u_bank.u_rst_sync.sync_q.value = 0b11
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
    front.compare()
    await front.check_counters()
    for item in front.model.sets:
        for trial in range(front.trials):
            for beat in block_beats(item.index, item.beam, trial, item.first, item.samples[trial]):
                bank.model.push_beat(*beat)
    await bank.finish()

    # candidates of each pulse: a record of its beam within two samples of its arrival
    candidates = []
    for records in bank.driver.lists:
        candidates += [decode_candidate(record) for record in records[1:]]
    found = 0
    sigma = np.sqrt(((2 * 8 + 1) ** 2 - 1) / 12)
    ratios = []
    for beam, trial, arrival in placed:
        near = [item for item in candidates if item["beam"] == beam and abs(item["toa"] / 16 - arrival) <= 4]
        best = max(near, key=lambda item: item["snr"], default=None)
        if best is not None and abs(best["trial"] - trial) <= 1:
            found += 1
        else:
            front.miss(f"pulse of trial {trial} on beam {beam} at {arrival:.1f}: bank candidate "
                       f"{None if best is None else (best['trial'], best['toa'] / 16)}")

        # sensitivity of the front end's output against the float dedispersion of the same spectra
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
    front.figure(f"{len(placed)} pulses, {found} found by the bank at their trial or a neighbour, "
                 f"{len(bank.driver.lists)} lists")
    front.figure(f"sensitivity: {sum(1 for r in ratios if r >= RATIO_TARGET)} of {len(ratios)} pulses at >= "
                 f"{RATIO_TARGET:.0%} of the float S/N (min {min(ratios):.1%}, median {np.median(ratios):.1%})")
    front.report("front end into the bank")
