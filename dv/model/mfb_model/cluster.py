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
    frontier: int = None           # highest member trial in the current set
    extents: dict = field(default_factory=dict)   # trial -> (lo, hi) for the frontier and the trial below
    carried: bool = False
    box: tuple = None              # (trial_lo, trial_hi, time_lo, time_hi) when carried
    forced: bool = False

    @classmethod
    def open(cls, member):
        return cls(best=member, tau=member.tau, count=1, trial_lo=member.trial, trial_hi=member.trial,
                   level_lo=member.level, level_hi=member.level, time_lo=member.time,
                   time_hi=member.time, frontier=member.trial,
                   extents={member.trial: (member.time, member.time)})

    @property
    def last_trial(self):
        trials = []
        if self.frontier is not None:
            trials.append(self.frontier)
        if self.box is not None:
            trials.append(self.box[1])
        return max(trials)

    def links(self, member, link):
        if not self.level_lo - 1 <= member.level <= self.level_hi + 1:
            return False
        time = member.time
        for trial, (low, high) in self.extents.items():
            if abs(trial - member.trial) <= 1 and within(time, low, high, link):
                return True
        if self.carried:
            trial_lo, trial_hi, low, high = self.box
            if trial_lo - 1 <= member.trial <= trial_hi + 1 and within(time, low, high, link):
                return True
        return False

    def carry(self):
        self.carried = True
        self.box = (self.trial_lo, self.trial_hi, self.time_lo, self.time_hi)
        self.frontier = None
        self.extents = {}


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

    # Frontier: the candidate's trial and the one below, each the union of the extents there
    extents = {member.trial: (member.time, member.time)}
    for cluster in clusters:
        for trial, extent in cluster.extents.items():
            if trial in (member.trial, member.trial - 1):
                extents[trial] = union_extent(extents.get(trial), extent)
    target.frontier = member.trial
    target.extents = extents

    boxes = [cluster.box for cluster in clusters if cluster.carried]
    if boxes:
        target.carried = True
        box = boxes[0]
        for other in boxes[1:]:
            box = (min(box[0], other[0]), max(box[1], other[1]),
                   earlier(box[2], other[2]), later(box[3], other[3]))
        target.box = box
    return target


class ClusterTable:
    """The open-cluster table. Closed clusters go to close_cluster(cluster, reason)."""

    def __init__(self, size, close_cluster):
        self.entries = [None] * size
        self.close_cluster = close_cluster

    def occupied(self):
        return [(index, entry) for index, entry in enumerate(self.entries) if entry is not None]

    def load(self, clusters):
        for cluster in clusters:
            self.entries[self.entries.index(None)] = cluster

    def insert(self, member, link):
        linked = [index for index, entry in self.occupied() if entry.links(member, link)]
        if linked:
            combine([self.entries[index] for index in linked], member)
            for index in linked[1:]:
                self.entries[index] = None
            return
        if None not in self.entries:
            victim = min(self.occupied(), key=lambda item: (item[1].last_trial, item[0]))[0]
            cluster = self.entries[victim]
            self.entries[victim] = None
            cluster.forced = True
            self.close_cluster(cluster, "early")
        self.entries[self.entries.index(None)] = Cluster.open(member)

    def take(self, predicate):
        """Remove and return, in index order, the entries that satisfy predicate."""
        taken = []
        for index, entry in self.occupied():
            if predicate(entry):
                taken.append(entry)
                self.entries[index] = None
        return taken


def top_k(clusters, k):
    ordered = sorted(clusters, key=lambda cluster: cluster.best.key)
    return ordered[:k], len(ordered) - len(ordered[:k])
