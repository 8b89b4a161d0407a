"""Ring record packing: 256-bit integers, word 0 in bits 63:0."""

HEADER_TYPE = 0x01
CANDIDATE_TYPE = 0x02

MASK16 = (1 << 16) - 1
MASK32 = (1 << 32) - 1
MASK64 = (1 << 64) - 1
TOA_MASK = (1 << 68) - 1

# (name, lsb, width, signed) over the whole 256-bit record
HEADER_FIELDS = (
    ("index", 0, 64, False),
    ("count", 64, 8, False),
    ("beam", 72, 3, False),
    ("closed", 80, 16, False),
    ("discarded", 96, 16, False),
    ("forced", 112, 16, False),
    ("gap", 128, 1, False),
    ("brk", 129, 1, False),
    ("flush", 130, 1, False),
    ("bank", 131, 1, False),
    ("type", 248, 8, False),
)

CANDIDATE_FIELDS = (
    ("toa_int", 0, 64, False),
    ("toa_frac", 64, 4, False),
    ("snr", 68, 20, True),
    ("level", 88, 3, False),
    ("template", 91, 3, False),
    ("tau_state", 94, 2, False),
    ("tau8", 96, 8, True),
    ("trial", 104, 10, False),
    ("beam", 114, 3, False),
    ("gap", 120, 1, False),
    ("carried", 121, 1, False),
    ("forced", 122, 1, False),
    ("tau_level", 123, 3, False),
    ("members", 128, 16, False),
    ("trial_lo", 144, 10, False),
    ("trial_hi", 154, 10, False),
    ("level_lo", 164, 3, False),
    ("level_hi", 167, 3, False),
    ("span", 192, 32, False),
    ("type", 248, 8, False),
)


def _pack(fields, values):
    record = 0
    for name, lsb, width, _ in fields:
        record |= (int(values.get(name, 0)) & ((1 << width) - 1)) << lsb
    return record


def _unpack(fields, record):
    values = {}
    for name, lsb, width, signed in fields:
        value = (record >> lsb) & ((1 << width) - 1)
        if signed and value >> (width - 1):
            value -= 1 << width
        values[name] = value
    return values


def sat16(value):
    return min(value, MASK16)


def encode_header(index, count, beam, closed, discarded, forced, gap, brk, flush, bank):
    return _pack(HEADER_FIELDS, dict(
        index=index, count=count, beam=beam, closed=sat16(closed), discarded=sat16(discarded),
        forced=sat16(forced), gap=gap, brk=brk, flush=flush, bank=bank, type=HEADER_TYPE))


def encode_candidate(cluster):
    best = cluster.best
    return _pack(CANDIDATE_FIELDS, dict(
        toa_int=best.toa >> 4, toa_frac=best.toa & 15, snr=best.snr, level=best.level,
        template=best.template, tau_state=cluster.tau.tau_state, tau8=cluster.tau.tau8, trial=best.trial,
        beam=best.beam, gap=best.gap, carried=cluster.carried, forced=cluster.forced, tau_level=cluster.tau.level,
        members=cluster.count, trial_lo=cluster.trial_lo, trial_hi=cluster.trial_hi,
        level_lo=cluster.level_lo, level_hi=cluster.level_hi,
        span=(cluster.time_hi - cluster.time_lo) & MASK32, type=CANDIDATE_TYPE))


def decode_header(record):
    """Fields of a list header record as a dict."""
    return _unpack(HEADER_FIELDS, record)


def decode_candidate(record):
    """Fields of a candidate record as a dict, with the full ToA in sixteenths as 'toa'."""
    values = _unpack(CANDIDATE_FIELDS, record)
    values["toa"] = (values["toa_int"] << 4) | values["toa_frac"]
    return values


def record_words(record):
    return [(record >> (64 * word)) & MASK64 for word in range(4)]


def record_from_words(words):
    return sum((int(word) & MASK64) << (64 * index) for index, word in enumerate(words))


def trigger_beats(record):
    words = record_words(record)
    return words[0], words[1]
