"""Friends-of-friends clustering, carry store and top-K of one beam's block sets."""

from dataclasses import dataclass, field

MASK32 = (1 << 32) - 1
COUNT_MAX = (1 << 16) - 1


def signed32(value):
    value &= MASK32
    return value - (1 << 32) if value >> 31 else value


def earlier(first, second):
    return first if signed32(first - second) <= 0 else second


def later(first, second):
    return first if signed32(first - second) >= 0 else second


@dataclass
class Member:
    beam: int
    trial: int
    level: int
    template: int
    snr: int
    toa: int
    tau_state: int
    tau8: int
    gap: bool
    tau_class: int = 0
    saturated: bool = False

    @property
    def tau(self):
        return TauHolder(self.tau_class, self.snr, self.level, self.tau_state, self.tau8)

    @property
    def time(self):
        return (self.toa >> 4) & MASK32

    @property
    def key(self):
        # Smaller is better: higher S/N, then lower ToA, trial, level and template
        return (-self.snr, self.toa, self.trial, self.level, self.template)


@dataclass(frozen=True)
class TauHolder:
    tau_class: int
    snr: int
    level: int
    tau_state: int
    tau8: int

    @property
    def key(self):
        # Larger is better: class, then S/N, then lower tau8, tau state and level
        return (self.tau_class, self.snr, -self.tau8, -self.tau_state, -self.level)


@dataclass
class Cluster:
    best: Member
    tau: TauHolder
    count: int
    trial_lo: int
    trial_hi: int
    level_lo: int
    level_hi: int
    time_lo: int
    time_hi: int
    # trial -> (lo, hi) over the members of the current set and the recorded members brought from the last one
    extents: dict = field(default_factory=dict)
    recorded: list = field(default_factory=list)   # (trial, time) of members within reach, carried with the entry
    carried: bool = False
    incomplete: bool = False
    forced: bool = False
    saturated: bool = False

    @classmethod
    def open(cls, member):
        return cls(best=member, tau=member.tau, count=1, trial_lo=member.trial, trial_hi=member.trial,
                   level_lo=member.level, level_hi=member.level, time_lo=member.time,
                   time_hi=member.time, extents={member.trial: (member.time, member.time)},
                   saturated=member.saturated)

    @property
    def last_trial(self):
        return max(self.extents) if self.extents else -1

    def links(self, member, link):
        if not self.level_lo - 1 <= member.level <= self.level_hi + 1:
            return False
        for trial in (member.trial - 1, member.trial, member.trial + 1):
            extent = self.extents.get(trial)
            if extent is not None and within(member.time, extent[0], extent[1], link):
                return True
        return False

    def carry(self):
        """Into the carry store. In the next set only the recorded members give extents."""
        self.carried = True
        extents = {}
        for trial, time in self.recorded:
            extents[trial] = union_extent(extents.get(trial), (time, time))
        self.extents = extents


def within(time, low, high, link):
    return signed32(time - low) >= -link and signed32(time - high) <= link


def union_extent(first, second):
    if first is None:
        return second
    if second is None:
        return first
    return (earlier(first[0], second[0]), later(first[1], second[1]))


def combine(clusters, member):
    """Merge the linked clusters and the new member into the first cluster."""
    target = clusters[0]
    target.best = min([cluster.best for cluster in clusters] + [member], key=lambda item: item.key)
    target.tau = max([cluster.tau for cluster in clusters] + [member.tau], key=lambda item: item.key)
    target.count = min(sum(cluster.count for cluster in clusters) + 1, COUNT_MAX)
    target.trial_lo = min([cluster.trial_lo for cluster in clusters] + [member.trial])
    target.trial_hi = max([cluster.trial_hi for cluster in clusters] + [member.trial])
    target.level_lo = min([cluster.level_lo for cluster in clusters] + [member.level])
    target.level_hi = max([cluster.level_hi for cluster in clusters] + [member.level])
    time_lo, time_hi = member.time, member.time
    for cluster in clusters:
        time_lo = earlier(time_lo, cluster.time_lo)
        time_hi = later(time_hi, cluster.time_hi)
    target.time_lo, target.time_hi = time_lo, time_hi

    extents = {member.trial: (member.time, member.time)}
    for cluster in clusters:
        for trial, extent in cluster.extents.items():
            extents[trial] = union_extent(extents.get(trial), extent)
    target.extents = extents
    target.recorded = [entry for cluster in clusters for entry in cluster.recorded]
    target.carried = any(cluster.carried for cluster in clusters)
    target.incomplete = any(cluster.incomplete for cluster in clusters)
    target.saturated = member.saturated or any(cluster.saturated for cluster in clusters)
    return target


class ClusterTable:
    """The open-cluster table. Closed clusters go to close_cluster(cluster, reason)."""

    def __init__(self, size, close_cluster, log_words=256):
        self.entries = [None] * size
        self.close_cluster = close_cluster
        self.log_words = log_words
        self.words = 0

    def occupied(self):
        return [(index, entry) for index, entry in enumerate(self.entries) if entry is not None]

    def load(self, clusters):
        """Open a block set with the beam's carried clusters."""
        self.words = 0
        for cluster in clusters:
            self.entries[self.entries.index(None)] = cluster

    def insert(self, member, link, reach=False):
        """Link, merge or open, then record the member if it is within reach of the next block."""
        linked = [index for index, entry in self.occupied() if entry.links(member, link)]
        # A merged entry that already holds a word of the member's trial lends it
        has_word = any(trial == member.trial for index in linked for trial, _ in self.entries[index].recorded)
        if linked:
            target = combine([self.entries[index] for index in linked], member)
            for index in linked[1:]:
                self.entries[index] = None
        else:
            if None not in self.entries:
                victim = min(self.occupied(), key=lambda item: (item[1].last_trial, item[0]))[0]
                cluster = self.entries[victim]
                self.entries[victim] = None
                cluster.forced = True
                self.close_cluster(cluster, "early")
            target = Cluster.open(member)
            self.entries[self.entries.index(None)] = target
        if reach and not target.carried:
            if has_word or self.words < self.log_words:
                target.recorded.append((member.trial, member.time))
                self.words += 0 if has_word else 1
            else:
                target.incomplete = True
        return target

    def take(self, predicate):
        """Remove and return, in index order, the entries that satisfy predicate."""
        taken = []
        for index, entry in self.occupied():
            if predicate(entry):
                taken.append(entry)
                self.entries[index] = None
        return taken


def top_k(clusters, k):
    """The k clusters of highest S/N, clusters of equal S/N in closing order, and the number left out."""
    ranked = sorted(enumerate(clusters), key=lambda item: (-item[1].best.snr, item[0]))
    kept = [cluster for _, cluster in ranked[:k]]
    return kept, len(clusters) - len(kept)
