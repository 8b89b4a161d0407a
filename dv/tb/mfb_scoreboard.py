"""Comparison of the block's lists, triggers and counters with the reference model."""

from mfb_driver import COUNTERS, record_count

# Counters that depend on the room in the ring or the trigger FIFO, reconciled separately
TIMING_COUNTERS = {"CNT_LIST", "CNT_LIST_DROP", "CNT_CAND_DROP", "CNT_TRIG", "CNT_TRIG_DROP"}


def describe(record, decode_header, decode_candidate):
    kind = (record >> 248) & 0xFF
    try:
        fields = decode_header(record) if kind == 1 else decode_candidate(record)
    except Exception as exc:  # the decoder may reject a malformed record
        return f"{record:#066x} (undecodable: {exc})"
    return f"{record:#066x} {fields}"


def field_diff(seen, expected, decode_header, decode_candidate):
    kind = (expected >> 248) & 0xFF
    decode = decode_header if kind == 1 else decode_candidate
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
            self.matched_lists.append(seen)
            position += 1
        self.dropped_lists += expected_lists[position:]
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
        for number, (beat0, beat1, _cycle) in enumerate(seen_triggers):
            start = position
            while position < len(expected) and expected[position] != (beat0, beat1):
                position += 1
            if position == len(expected):
                self.error(f"trigger {number} ({beat0:#018x}, {beat1:#018x}) matches no remaining model trigger")
                position = start
                continue
            self.dropped_triggers += expected[start:position]
            self.matched_triggers.append((beat0, beat1))
            position += 1
        self.dropped_triggers += expected[position:]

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
