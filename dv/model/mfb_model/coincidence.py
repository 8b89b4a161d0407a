"""Cross-beam coincidence stage between top-K and the ring writer."""

from collections import deque
from dataclasses import dataclass, field

from .cluster import MASK32, signed32

MASK64 = (1 << 64) - 1


@dataclass(eq=False)
class Key:
    """One candidate record of a list in the key store. The mask is the record's own mask."""
    beam: int
    index: int
    time: int
    trial_lo: int
    trial_hi: int
    owner: "ArrivingList" = None
    mask: int = 0
    expired: bool = False


@dataclass(eq=False)
class ArrivingList:
    number: int
    beam: int
    index: int
    header: int
    records: list
    bank: int
    keys: list = field(default_factory=list)
    pass_masks: list = None
    masks: list = None
    judged: bool = False
    partial: bool = False
    # Arrival number of the list whose pass ended just before this list was judged, None at the drain
    closer: int = None

    @property
    def size(self):
        return 1 + len(self.records)


def popcount(value):
    return bin(value).count("1")


class CoincidenceStage:
    def __init__(self, build):
        self.build = build
        self.active_beams = build.beams
        self.time_window = 0
        self.trial_widening = 0
        self.clear()

    def clear(self):
        """Idle state: no key, no latest set index, nothing waiting and no drain."""
        self.keys = deque()
        self.latest = {}
        self.waiting = deque()
        self.draining = False

    def configure(self, active_beams, time_window, trial_widening):
        self.active_beams = active_beams
        self.time_window = time_window
        self.trial_widening = trial_widening

    def others(self, beam):
        return [other for other in range(self.active_beams) if other != beam]

    # Rules

    def coincide(self, new, stored):
        block = self.build.block
        widening = 2 * self.trial_widening
        return (abs(new.index - stored.index) <= block
                and abs(signed32(new.time - stored.time)) <= self.time_window
                and new.trial_lo <= stored.trial_hi + widening
                and stored.trial_lo <= new.trial_hi + widening)

    def expired(self, key):
        limit = (key.index + self.build.block) & MASK64
        return all(self.latest.get(other) is not None and self.latest[other] > limit
                   for other in self.others(key.beam))

    def rule_holds(self, waiting):
        return all(self.latest.get(other) is not None and self.latest[other] >= waiting.index
                   for other in self.others(waiting.beam))

    # Arrival

    def arrive(self, arriving, time_of, trials_of):
        """Run the compare pass of an arriving list and return the lists it lets be judged, in arrival order.

        time_of and trials_of take a candidate record and give its integer time and (lowest, highest) trial.
        """
        beam = arriving.beam
        arriving.keys = []
        for record in arriving.records:
            trial_lo, trial_hi = trials_of(record)
            arriving.keys.append(Key(beam, arriving.index, time_of(record) & MASK32, trial_lo, trial_hi, arriving))

        # Compare pass, with expiry decided before it. An expired key stays out of every later pass.
        for key in self.keys:
            key.expired = key.expired or self.expired(key)
        for key in self.keys:
            if key.expired or key.beam == beam:
                continue
            for new in arriving.keys:
                if self.coincide(new, key):
                    new.mask |= 1 << key.beam
                    key.mask |= 1 << beam
        arriving.pass_masks = [key.mask for key in arriving.keys]

        # Free the expired keys at the oldest end up to the first key of a waiting list, then the oldest for room
        while self.keys and self.keys[0].expired and self.keys[0].owner.judged:
            self.keys.popleft()
        while len(self.keys) + len(arriving.keys) > self.build.coin_keys:
            victim = self.keys.popleft()
            if not victim.owner.judged:
                raise AssertionError(f"key of list {victim.owner.number} freed for room before its judgement")
        self.keys.extend(arriving.keys)
        self.latest[beam] = arriving.index
        return self._judge_after_pass(arriving)

    def _judge(self, waiting, closer, judged):
        waiting.partial = not self.rule_holds(waiting)
        waiting.judged = True
        waiting.closer = closer
        waiting.masks = [key.mask for key in waiting.keys]
        judged.append(waiting)

    def _judge_after_pass(self, arriving):
        judged = []
        if self.draining:
            self.waiting.append(arriving)
            while self.waiting:
                self._judge(self.waiting.popleft(), arriving.number, judged)
            return judged

        # Room in the record store, forcing the oldest waiting lists out first
        build = self.build
        while self.waiting and (sum(waiting.size for waiting in self.waiting) + arriving.size > build.coin_records
                                or len(self.waiting) + 1 > build.coin_lists):
            self._judge(self.waiting.popleft(), arriving.number, judged)
        self.waiting.append(arriving)

        while self.waiting and self.rule_holds(self.waiting[0]):
            self._judge(self.waiting.popleft(), arriving.number, judged)
        return judged

    def drain(self):
        """The drain point: every waiting list is judged, and later lists right after their own pass."""
        judged = []
        while self.waiting:
            self._judge(self.waiting.popleft(), None, judged)
        self.draining = True
        return judged

    def lose_waiting(self):
        """A reset empties the stores. The lists still waiting are lost."""
        lost = list(self.waiting)
        self.clear()
        return lost
