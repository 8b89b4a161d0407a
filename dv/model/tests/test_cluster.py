"""Clustering rules of the model."""

from dataclasses import replace

import numpy as np

from mfb_model import ADDRESS, Build, decode_candidate, decode_header
from mfb_model.cluster import Cluster, ClusterTable, Member, TauHolder, signed32, top_k
from mfb_model.records import encode_candidate

from helpers import noise_series, push_block, started_model, to_samples, with_pulse

LINK = 16


def member(trial, level, time, snr=1000, template=0):
    return Member(beam=0, trial=trial, level=level, template=template, snr=snr, toa=time << 4, tau_state=0,
                  tau8=0, gap=False)


def table():
    closed = []
    return ClusterTable(64, lambda cluster, reason: closed.append((cluster, reason))), closed


def test_link_rule_bounds():
    cluster = Cluster.open(member(5, 2, 1000))
    assert cluster.links(member(5, 2, 1000 + LINK), LINK)
    assert not cluster.links(member(5, 2, 1001 + LINK), LINK)
    assert cluster.links(member(6, 3, 1000 - LINK), LINK)
    assert not cluster.links(member(6, 3, 999 - LINK), LINK)
    assert not cluster.links(member(7, 2, 1000), LINK)
    assert not cluster.links(member(5, 4, 1000), LINK)
    assert cluster.links(member(4, 1, 1000), LINK)


def test_link_across_time_wrap():
    cluster = Cluster.open(member(0, 0, (1 << 32) - 4))
    assert cluster.links(member(0, 0, 8), LINK)
    assert signed32(8 - ((1 << 32) - 4)) == 12


def test_extents_kept_at_every_trial():
    entries, _ = table()
    entries.insert(member(0, 0, 100), LINK)
    entries.insert(member(1, 0, 110), LINK)
    entries.insert(member(2, 0, 120), LINK)
    cluster = entries.entries[0]
    assert cluster.last_trial == 2 and cluster.extents == {0: (100, 100), 1: (110, 110), 2: (120, 120)}
    assert cluster.count == 3 and (cluster.time_lo, cluster.time_hi) == (100, 120)
    # Each trial links through its own neighbours' extents only
    assert cluster.links(member(1, 0, 100 - LINK), LINK)
    assert not cluster.links(member(1, 0, 100 - LINK - 1), LINK)
    assert not cluster.links(member(4, 0, 120), LINK)


def test_bridge_merges_into_lowest_index():
    entries, _ = table()
    entries.insert(member(0, 0, 100, snr=500), LINK)
    entries.insert(member(0, 0, 130, snr=900), LINK)
    entries.insert(member(0, 0, 300, snr=700), LINK)
    assert all(entry is not None for entry in entries.entries[:3])
    entries.insert(member(1, 1, 115, snr=100), LINK)
    merged = entries.entries[0]
    assert entries.entries[1] is None and entries.entries[2] is not None
    assert merged.count == 3 and merged.best.snr == 900
    assert (merged.time_lo, merged.time_hi, merged.level_lo, merged.level_hi) == (100, 130, 0, 1)
    assert merged.last_trial == 1 and merged.extents == {1: (115, 115), 0: (100, 130)}
    # A new cluster takes the lowest free index
    entries.insert(member(1, 0, 1000), LINK)
    assert entries.entries[1].best.time == 1000


def test_full_table_closes_lowest_last_trial_early():
    entries, closed = table()
    for index in range(64):
        entries.insert(member(1 + index % 2, 0, 1000 * index), LINK)
    entries.insert(member(3, 0, 10 ** 6), LINK)
    assert len(closed) == 1
    cluster, reason = closed[0]
    assert reason == "early" and cluster.forced and cluster.best.time == 0
    assert entries.entries[0].best.time == 10 ** 6


def carried_entry(recorded, trials, times, levels=(0, 0)):
    cluster = Cluster.open(member(recorded[0][0], levels[0], recorded[0][1]))
    cluster.trial_lo, cluster.trial_hi = trials
    cluster.time_lo, cluster.time_hi = times
    cluster.level_lo, cluster.level_hi = levels
    cluster.recorded = list(recorded)
    cluster.carry()
    return cluster


def test_carried_entry_links_only_near_recorded_members():
    cluster = carried_entry([(4, 1000), (5, 1010)], (2, 9), (900, 1100))
    assert cluster.carried and cluster.last_trial == 5
    assert cluster.links(member(6, 0, 1020), LINK)
    assert not cluster.links(member(6, 0, 950), LINK)
    assert not cluster.links(member(8, 0, 1010), LINK)
    assert cluster.links(member(3, 1, 1000 - LINK), LINK)
    assert not cluster.links(member(3, 2, 1000), LINK)


def test_members_within_reach_take_one_log_word_per_entry_and_trial():
    closed = []
    entries = ClusterTable(64, lambda cluster, reason: closed.append(cluster), log_words=2)
    far = entries.insert(member(0, 0, 100), LINK, reach=False)
    first = entries.insert(member(0, 0, 5000), LINK, reach=True)
    entries.insert(member(1, 0, 5005), LINK, reach=True)
    assert far.recorded == [] and not far.incomplete and entries.words == 2
    # Both words are taken, but a member of a trial that already has a word is still recorded
    entries.insert(member(1, 1, 5012), LINK, reach=True)
    assert first.recorded == [(0, 5000), (1, 5005), (1, 5012)] and not first.incomplete and entries.words == 2
    third = entries.insert(member(1, 0, 9000), LINK, reach=True)
    assert third.recorded == [] and third.incomplete
    # A member that joins a carried entry is never recorded and never makes it incomplete
    entries.load([carried_entry([(3, 20000)], (2, 3), (19990, 20000))])
    carried = entries.insert(member(3, 0, 20010), LINK, reach=True)
    assert carried.carried and carried.recorded == [(3, 20000)] and not carried.incomplete
    assert entries.words == 0 and carried.count == 2
    assert carried.extents == {3: (20000, 20010)}


def test_merged_words_of_one_trial_stay_counted():
    entries, _ = table()
    entries.insert(member(2, 0, 1000), LINK, reach=True)
    entries.insert(member(2, 0, 1030), LINK, reach=True)
    merged = entries.insert(member(2, 0, 1015), LINK, reach=True)
    assert entries.entries[1] is None and merged.count == 3
    assert entries.words == 2 and sorted(merged.recorded) == [(2, 1000), (2, 1015), (2, 1030)]


def test_merge_with_a_carried_entry_is_carried_and_keeps_every_extent():
    entries, _ = table()
    entries.load([carried_entry([(2, 500), (3, 520)], (1, 3), (480, 520))])
    opened = entries.insert(member(1, 0, 540), LINK, reach=True)
    assert entries.entries[1] is opened and not opened.carried
    merged = entries.insert(member(2, 0, 530), LINK)
    assert entries.entries[1] is None
    assert merged.carried and merged.count == 3 and not merged.incomplete
    assert merged.recorded == [(2, 500), (3, 520), (1, 540)] and merged.last_trial == 3
    assert merged.extents == {1: (540, 540), 2: (500, 530), 3: (520, 520)}


def test_top_k_order_and_discards():
    # Equal S/N keeps the closing order, whatever the time or trial
    clusters = [Cluster.open(member(trial, 0, time, snr)) for trial, time, snr in
                [(3, 50, 10), (2, 40, 30), (1, 60, 30), (0, 70, 20), (0, 10, 30)]]
    kept, discarded = top_k(clusters, 4)
    assert discarded == 1
    assert [(cluster.best.snr, cluster.best.time) for cluster in kept] == [(30, 40), (30, 60), (30, 10), (20, 70)]


def test_top_k_specification_example():
    snrs = {"A": 5120, "B": 3840, "C": 5120, "D": 3200, "E": 3840, "F": 5120}
    clusters = [Cluster.open(member(0, 0, 100, snr)) for snr in snrs.values()]
    names = {id(cluster): name for cluster, name in zip(clusters, snrs)}
    kept, discarded = top_k(clusters, 4)
    assert [names[id(cluster)] for cluster in kept] == ["A", "C", "F", "B"] and discarded == 2


def pulse_series(build, blocks, arrival, level, snr, trials, seed):
    rng = np.random.default_rng(seed)
    series = {}
    for trial in range(build.trials):
        values = noise_series(rng, build, blocks)
        if trial in trials:
            values = with_pulse(values, arrival, snr, 1, 0, level)
        series[trial] = to_samples(values)
    return series


def send(model, series, blocks):
    build = model.build
    for block in range(blocks):
        for trial in range(build.trials):
            push_block(model, 0, trial, block * build.block,
                       series[trial][block * build.block:(block + 1) * build.block])


def test_pulse_straddling_a_block_end_is_reported_once():
    build = Build.small()
    model = started_model(build, ACTIVE=1 | build.trials << 16)
    arrival = 3 * build.block - 20.0
    series = pulse_series(build, 5, arrival, build.levels - 1, 40, {6, 7, 8}, seed=11)
    send(model, series, 5)
    model.write_reg(ADDRESS["CTRL"], 0)
    model.flush()
    hits = [decode_candidate(record) for record in model.candidates()
            if abs(decode_candidate(record)["toa"] / 16 - arrival) < 32]
    assert len(hits) == 1
    assert hits[0]["carried"] == 1 and hits[0]["forced"] == 0
    assert hits[0]["trial_lo"] <= 6 and hits[0]["trial_hi"] >= 8
    assert model.counters["CNT_FORCED"] == 0 and model.counters["CNT_CARRY_FULL"] == 0
    # Reported with the block set after the one it started in
    owner = next(records for records in model.lists if any(
        abs(decode_candidate(record)["toa"] / 16 - arrival) < 32 for record in records[1:]))
    assert decode_header(owner[0])["index"] == 3 * build.block


def test_record_limit_closes_the_entry_forced():
    build = replace(Build.small(), log_words=1)
    model = started_model(build, ACTIVE=1 | build.trials << 16)
    arrival = 3 * build.block - 20.0
    series = pulse_series(build, 4, arrival, build.levels - 1, 40, {6, 7, 8}, seed=11)
    send(model, series, 4)
    # The second trial's member finds no log word left, so the cluster closes forced in its own set
    assert model.counters["CNT_CARRY_FULL"] == 1 and model.counters["CNT_FORCED"] == 0
    owner = [decode_candidate(record) for records in model.lists for record in records[1:]
             if decode_header(records[0])["index"] == 2 * build.block
             and abs(decode_candidate(record)["toa"] / 16 - arrival) < 32]
    assert len(owner) == 1 and owner[0]["forced"] == 1 and owner[0]["carried"] == 0


def test_flush_reports_carried_clusters_in_a_flush_list():
    build = Build.small()
    model = started_model(build, ACTIVE=1 | build.trials << 16)
    arrival = 3 * build.block - 20.0
    series = pulse_series(build, 3, arrival, build.levels - 1, 40, {2, 3}, seed=12)
    send(model, series, 3)
    assert model.carry[0]
    model.write_reg(ADDRESS["CTRL"], 0)
    model.flush()
    header = decode_header(model.lists[-1][0])
    assert header["flush"] == 1 and header["index"] == 2 * build.block and header["count"] >= 1
    assert not model.carry[0]


def scattered(trial, level, time, snr, state, tau8, tau_class):
    return Member(beam=0, trial=trial, level=level, template=2 * state, snr=snr, toa=time << 4, tau_state=state,
                  tau8=tau8, gap=False, tau_class=tau_class)


def test_tau_holder_prefers_class_then_snr():
    entries, _ = table()
    entries.insert(scattered(0, 1, 100, 900, 3, 24, 1), LINK)
    entries.insert(scattered(0, 2, 102, 700, 2, 26, 2), LINK)
    entries.insert(scattered(0, 3, 104, 800, 0, 0, 0), LINK)
    cluster = entries.entries[0]
    assert cluster.count == 3 and cluster.best.snr == 900
    assert (cluster.tau.level, cluster.tau.tau_state, cluster.tau.tau8) == (2, 2, 26)
    entries.insert(scattered(0, 2, 103, 750, 2, 21, 2), LINK)
    assert cluster.tau.tau8 == 21 and cluster.tau.snr == 750


def test_tau_holder_ties():
    # Equal class and S/N fall to the lower tau8, then the lower state, then the lower level
    first = Cluster.open(scattered(0, 1, 100, 500, 2, 20, 2))
    second = Cluster.open(scattered(1, 2, 101, 500, 2, 12, 2))
    assert max(first.tau, second.tau, key=lambda holder: holder.key).tau8 == 12
    third = Cluster.open(scattered(1, 2, 101, 500, 2, 20, 2))
    assert max(first.tau, third.tau, key=lambda holder: holder.key).level == 1


def test_tau_holder_survives_merges_and_reaches_the_record():
    entries, _ = table()
    entries.insert(scattered(0, 0, 100, 600, 1, 0, 2), LINK)
    entries.insert(scattered(0, 0, 130, 900, 3, 16, 1), LINK)
    assert entries.entries[1] is not None
    entries.insert(scattered(1, 1, 115, 300, 0, 0, 0), LINK)
    merged = entries.entries[0]
    assert entries.entries[1] is None and merged.count == 3
    assert merged.best.snr == 900 and merged.tau.tau8 == 0 and merged.tau.tau_class == 2

    fields = decode_candidate(encode_candidate(merged))
    assert (fields["template"], fields["level"], fields["snr"]) == (6, 0, 900)
    assert (fields["tau_state"], fields["tau8"], fields["tau_level"]) == (1, 0, 0)
    merged.tau = TauHolder(2, 100, 5, 3, 56)
    fields = decode_candidate(encode_candidate(merged))
    assert (fields["tau_state"], fields["tau8"], fields["tau_level"]) == (3, 56, 5)
