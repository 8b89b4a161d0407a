"""Comparison of the block's lists, triggers and counters with the reference model."""

from mfb_driver import COUNTERS, record_count
from mfb_model.records import HEADER_TYPE, record_type

# Counters that depend on the room in the ring or the trigger FIFO, reconciled separately
TIMING_COUNTERS = {"CNT_LIST", "CNT_LIST_DROP", "CNT_CAND_DROP", "CNT_TRIG", "CNT_TRIG_DROP"}

TRIGGER_FIFO_DEPTH = 16

# A trigger sent within this many clocks of another trigger's earliest offer still counts as waiting
TRIGGER_SLACK = 2


def describe(record, decode_header, decode_candidate):
    if not isinstance(record, int):
        return repr(record)
    kind = record_type(record)
    try:
        fields = decode_header(record) if kind == HEADER_TYPE else decode_candidate(record)
    except Exception as exc:  # the decoder may reject a malformed record
        return f"{record:#066x} (undecodable: {exc})"
    return f"{record:#066x} {fields}"


def field_diff(seen, expected, decode_header, decode_candidate):
    kind = record_type(expected)
    decode = decode_header if kind == HEADER_TYPE else decode_candidate
    try:
        a = decode(seen)
        b = decode(expected)
    except Exception:
        return "records differ"
    a = a if isinstance(a, dict) else vars(a)
    b = b if isinstance(b, dict) else vars(b)
    parts = [f"{name}: seen {a.get(name)} expected {b[name]}" for name in b if a.get(name) != b[name]]
    return ", ".join(parts) or "records differ outside the decoded fields"


class Scoreboard:
    def __init__(self, env, model, decode_header, decode_candidate):
        self.env = env
        self.model = model
        self.decode_header = decode_header
        self.decode_candidate = decode_candidate
        self.matched_lists = []
        self.dropped_lists = []
        self.matched_triggers = []
        self.dropped_triggers = []
        # (model number, ring or stream position and cycle, or None when dropped) in model order
        self.list_outcomes = []
        self.trigger_outcomes = []

    def error(self, message):
        self.env.error(message)

    def compare_lists(self, seen_lists):
        """Every list read from the ring must be the next model list, or the model lists skipped were dropped."""
        expected_lists = self.model.lists
        position = 0
        for number, seen in enumerate(seen_lists):
            start = position
            while position < len(expected_lists) and expected_lists[position] != seen:
                position += 1
            if position == len(expected_lists):
                self.error(f"ring list {number} matches no remaining model list")
                self._explain_list(seen, expected_lists[start] if start < len(expected_lists) else None)
                position = start
                continue
            self.dropped_lists += expected_lists[start:position]
            self.list_outcomes += [(skipped, None) for skipped in range(start, position)]
            self.list_outcomes.append((position, number))
            self.matched_lists.append(seen)
            position += 1
        self.dropped_lists += expected_lists[position:]
        self.list_outcomes += [(skipped, None) for skipped in range(position, len(expected_lists))]
        return len(seen_lists), len(self.dropped_lists)

    def _explain_list(self, seen, expected):
        env = self.env
        for line in range(len(seen)):
            env.log.error("  seen     %s", describe(seen[line], self.decode_header, self.decode_candidate))
        if expected is None:
            env.log.error("  no model list left")
            return
        for line in range(len(expected)):
            env.log.error("  expected %s", describe(expected[line], self.decode_header, self.decode_candidate))
        for line, (a, b) in enumerate(zip(seen, expected)):
            if a != b:
                self.error(f"  record {line}: " + field_diff(a, b, self.decode_header, self.decode_candidate))
        if len(seen) != len(expected):
            self.error(f"  list lengths differ: seen {len(seen)}, expected {len(expected)}")

    def compare_triggers(self, seen_triggers):
        """Triggers seen must be the model's in order, less whole triggers dropped by the FIFO."""
        expected = [(int(a), int(b)) for a, b in self.model.triggers]
        position = 0
        for number, (beat0, beat1, cycle) in enumerate(seen_triggers):
            start = position
            while position < len(expected) and expected[position] != (beat0, beat1):
                position += 1
            if position == len(expected):
                self.error(f"trigger {number} ({beat0:#018x}, {beat1:#018x}) matches no remaining model trigger")
                position = start
                continue
            self.dropped_triggers += expected[start:position]
            self.trigger_outcomes += [(skipped, None) for skipped in range(start, position)]
            self.trigger_outcomes.append((position, cycle))
            self.matched_triggers.append((beat0, beat1))
            position += 1
        self.dropped_triggers += expected[position:]
        self.trigger_outcomes += [(skipped, None) for skipped in range(position, len(expected))]

    def check_list_drops(self, ring_size, freed_by, earliest_cycle):
        """A list may be dropped only while the ring lacks room for all of it.

        The room is bounded from the software side. Every earlier list that reached the ring counts as still
        in it, less the records that tail writes completed by the list's earliest close had freed, so the
        bound never exceeds the room that the block saw when it decided.
        """
        written = 0
        checked = 0
        for number, seen in self.list_outcomes:
            records = len(self.model.lists[number])
            if seen is not None:
                written += records
                continue
            start = earliest_cycle(number)
            freed = freed_by(start)
            free = ring_size - (written - freed)
            checked += 1
            self.env.log.info("list %d of %d records dropped, at most %d of %d ring records free", number, records,
                              max(free, 0), ring_size)
            if free >= records:
                self.error(f"model list {number} of {records} records was dropped with at least {free} of "
                           f"{ring_size} ring records free ({written} written before it, {freed} freed by "
                           f"cycle {start})")
        return checked

    def check_trigger_drops(self, earliest_cycle, depth=TRIGGER_FIFO_DEPTH):
        """A trigger may be dropped only while the FIFO holds depth earlier triggers not yet sent whole."""
        checked = 0
        for position, (number, sent) in enumerate(self.trigger_outcomes):
            if sent is not None:
                continue
            checked += 1
            start = earliest_cycle(self.model.trigger_lists[number])
            waiting = sum(1 for _, cycle in self.trigger_outcomes[:position]
                          if cycle is not None and cycle >= start - TRIGGER_SLACK)
            if waiting < depth:
                self.error(f"model trigger {number} was dropped while at most {waiting} earlier triggers could "
                           f"be in the FIFO of {depth} (earliest offer at cycle {start})")
        return checked

    def reconcile_counters(self, counters, seen_lists, seen_triggers):
        model_counters = self.model.counters
        for name in COUNTERS:
            if name in TIMING_COUNTERS:
                continue
            if name not in model_counters:
                self.error(f"the model has no counter {name}")
                continue
            if counters[name] != model_counters[name]:
                self.error(f"{name} is {counters[name]}, the model counts {model_counters[name]}")

        dropped_candidates = sum(record_count(dropped[0]) for dropped in self.dropped_lists)
        checks = [
            ("CNT_LIST", counters["CNT_LIST"], len(seen_lists)),
            ("CNT_LIST_DROP", counters["CNT_LIST_DROP"], len(self.dropped_lists)),
            ("CNT_CAND_DROP", counters["CNT_CAND_DROP"], dropped_candidates),
            ("CNT_TRIG", counters["CNT_TRIG"], len(seen_triggers)),
            ("CNT_TRIG_DROP", counters["CNT_TRIG_DROP"], len(self.dropped_triggers)),
        ]
        for name, value, expected in checks:
            if value != expected:
                self.error(f"{name} is {value}, the outputs account for {expected}")
