"""Tau choice and the saturation flag at the top level of the default build."""

import os

import cocotb
from mfb_model import Build

from mfb_tau import BANDS, TauPlan, candidates, check_tau_choice, check_tau_lists, match, run_plan

# The long run (make measure) asks for this many scattered pulses below the saturation edge
LONG_PULSES = int(os.environ.get("MFB_MEASURE_PULSES", "0"))

# The short run must decide the 90% line in every S/N band. The tau holder is expected at 65 to 76% a band on this
# build, so 60 pulses a band give a standard error of about 6 points and put the line more than 2.5 errors away.
CI_PULSES = 240

# The gate-level run takes this case, so it stays at a few pulses on two series
SHORT_PULSES = 6

@cocotb.test()
async def test_tau_lists(dut):
    """Scattered pulses on the tau grid at S/N 15 to 128: every list equals the model's, and the tau table of the
    block is printed."""
    count = max(CI_PULSES, LONG_PULSES)
    await check_tau_lists(dut, Build.small(), 711, count, LONG_PULSES > 0, beams=2, trials=2)


@cocotb.test()
async def test_tau_choice(dut):
    """The chosen tau is the injected one in every S/N band, on the pulses of test_tau_lists through the model."""
    count = max(CI_PULSES, LONG_PULSES)
    check_tau_choice(dut._log, Build.small(), 711, count, LONG_PULSES > 0, beams=2, trials=2)


async def bright_and_plain(dut, seed, snrs):
    """Pulses of every level and tau state at the given S/N, one to a trial slot."""
    build = Build.small()
    plan = TauPlan(build, seed, [(2 * build.levels * build.tau_states, range(build.tau_states), [snrs])])
    bench, _ = await run_plan(dut, seed, plan)
    return bench, plan


@cocotb.test()
async def test_bright_pulse_sets_saturation(dut):
    """Pulses far above the saturation edge: the model and the block flag the cluster of each."""
    bench, plan = await bright_and_plain(dut, 721, (400.0, 600.0))
    found = candidates(bench.driver.lists)
    assert found, "no cluster was reported"
    clear = [item for item in plan.pulses if not (match(bench.build, item, found) or {}).get("saturated")]
    for item in clear:
        bench.env.log.info("not flagged: trial %d arrival %.2f level %d tau state %d S/N %.1f", item.trial,
                           item.arrival, item.level, item.tau_state, item.snr)
    assert not clear, f"{len(clear)} of {len(plan.pulses)} bright pulses were not flagged as saturated"


@cocotb.test()
async def test_ordinary_pulse_leaves_saturation_clear(dut):
    """Pulses at S/N 20 to 50: no record carries the saturation flag."""
    bench, plan = await bright_and_plain(dut, 731, (20.0, 50.0))
    found = candidates(bench.driver.lists)
    assert found, "no cluster was reported"
    flagged = [candidate for candidate in found if candidate["saturated"]]
    lost = [item for item in plan.pulses if match(bench.build, item, found) is None]
    assert not lost, f"{len(lost)} of {len(plan.pulses)} pulses were not reported"
    assert not flagged, f"{len(flagged)} of {len(found)} records are flagged as saturated"


@cocotb.test()
async def test_scattered_pulses_short(dut):
    """A few scattered pulses on the tau grid: every one reported, lists and tau fields equal to the model."""
    build = Build.small()
    plan = TauPlan(build, 741, [(SHORT_PULSES, range(1, build.tau_states), BANDS[1:3])], trials=2)
    bench, _ = await run_plan(dut, 741, plan)

    found = candidates(bench.driver.lists)
    expected = candidates(bench.model.lists)
    assert len(found) == len(expected), f"{len(found)} records at the ports, the model gives {len(expected)}"
    fields = ("toa", "trial_lo", "trial_hi", "template", "level", "tau_state", "tau_level", "tau8")
    scattered = 0
    for item in plan.pulses:
        seen = match(build, item, found)
        wanted = match(build, item, expected)
        label = f"pulse on trial {item.trial} at {item.arrival:.2f}, level {item.level}, S/N {item.snr:.1f}"
        assert wanted is not None, f"the model reports no cluster for the {label}"
        assert seen is not None, f"no cluster reported for the {label}"
        differ = [name for name in fields if seen[name] != wanted[name]]
        assert not differ, f"{label}: " + ", ".join(f"{name} {seen[name]} against {wanted[name]}" for name in differ)
        bench.env.log.info("%s, injected tau state %d: tau state %d at level %d, tau8 %d, as in the model", label,
                           item.tau_state, seen["tau_state"], seen["tau_level"], seen["tau8"])
        scattered += seen["tau_state"] != 0
    assert scattered, "no reported cluster carries a scattered tau"
