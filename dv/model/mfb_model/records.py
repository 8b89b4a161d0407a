"""Record layouts: ring and trigger records as 256-bit integers (word 0 in bits 63:0), context beats of 128 bits."""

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
    ("partial", 132, 1, False),
    ("flagged", 136, 8, False),
    ("removed", 144, 8, False),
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
    ("saturated", 126, 1, False),
    ("members", 128, 16, False),
    ("trial_lo", 144, 10, False),
    ("trial_hi", 154, 10, False),
    ("level_lo", 164, 3, False),
    ("level_hi", 167, 3, False),
    ("span", 192, 32, False),
    ("coin_mask", 224, 8, False),
    ("interference", 232, 1, False),
    ("type", 248, 8, False),
)


# Context record beats, 128 bits each. Beat 0 and the last beat frame the record.
CONTEXT_FRAME_FIELDS = (
    ("series", 0, 16, False),
    ("epoch", 16, 16, False),
    ("sequence", 32, 16, False),
    ("check", 64, 32, False),
    ("magic", 112, 16, False),
)

CONTEXT_TIME_FIELDS = (
    ("expected", 0, 64, False),
    ("continuous", 64, 1, False),
    ("reseed", 65, 1, False),
)

CONTEXT_NORM_FIELDS = (
    ("baseline", 0, 32, True),
    ("sigma", 32, 32, False),
    ("recip", 64, 25, False),
)

CONTEXT_MAGIC = 0x4D46


def pack(fields, values):
    """A record from a dict of field values. Unnamed fields are zero."""
    names = {name for name, _, _, _ in fields}
    unknown = set(values) - names
    if unknown:
        raise KeyError(f"no field {sorted(unknown)} in this record")
    record = 0
    for name, lsb, width, _ in fields:
        record |= (int(values.get(name, 0)) & ((1 << width) - 1)) << lsb
    return record


def unpack(fields, record):
    """Every field of a record as a dict, signed fields sign-extended."""
    values = {}
    for name, lsb, width, signed in fields:
        value = (record >> lsb) & ((1 << width) - 1)
        if signed and value >> (width - 1):
            value -= 1 << width
        values[name] = value
    return values


def replace(fields, record, **values):
    """The record with the named fields set to new values and every other bit kept."""
    for name, lsb, width, _ in fields:
        if name in values:
            mask = ((1 << width) - 1) << lsb
            record = (record & ~mask) | ((int(values.pop(name)) << lsb) & mask)
    if values:
        raise KeyError(f"no field {sorted(values)} in this record")
    return record


def field_width(fields, name):
    return next(width for field, _, width, _ in fields if field == name)


def unused_bits(fields, width=256):
    """Mask of the bits that no field covers, which the specification leaves as zero."""
    used = 0
    for _, lsb, field_bits, _ in fields:
        used |= ((1 << field_bits) - 1) << lsb
    return ((1 << width) - 1) & ~used


def sat16(value):
    return min(value, MASK16)


def encode_header(index, count, beam, closed, discarded, forced, gap, brk, flush, bank):
    return pack(HEADER_FIELDS, dict(
        index=index, count=count, beam=beam, closed=sat16(closed), discarded=sat16(discarded),
        forced=sat16(forced), gap=gap, brk=brk, flush=flush, bank=bank, type=HEADER_TYPE))


def candidate_record(toa=None, **values):
    """A candidate record from field values, with the full ToA in sixteenths given as 'toa'."""
    if toa is not None:
        values.update(toa_int=(toa >> 4) & MASK64, toa_frac=toa & 15)
    values.setdefault("type", CANDIDATE_TYPE)
    return pack(CANDIDATE_FIELDS, values)


def header_record(**values):
    values.setdefault("type", HEADER_TYPE)
    return pack(HEADER_FIELDS, values)


def encode_candidate(cluster):
    best = cluster.best
    return candidate_record(
        toa=best.toa, snr=best.snr, level=best.level, template=best.template, tau_state=cluster.tau.tau_state,
        tau8=cluster.tau.tau8, trial=best.trial, beam=best.beam, gap=best.gap, carried=cluster.carried,
        forced=cluster.forced, tau_level=cluster.tau.level, saturated=cluster.saturated, members=cluster.count,
        trial_lo=cluster.trial_lo, trial_hi=cluster.trial_hi, level_lo=cluster.level_lo, level_hi=cluster.level_hi,
        span=(cluster.time_hi - cluster.time_lo) & MASK32)


def record_type(record):
    return (record >> 248) & 0xFF


def decode_header(record):
    """Fields of a list header record as a dict."""
    return unpack(HEADER_FIELDS, record)


def decode_candidate(record):
    """Fields of a candidate record as a dict, with the full ToA in sixteenths as 'toa'."""
    values = unpack(CANDIDATE_FIELDS, record)
    values["toa"] = (values["toa_int"] << 4) | values["toa_frac"]
    return values


def decode_record(record):
    """Fields of a header or candidate record, by its type field."""
    return decode_header(record) if record_type(record) == HEADER_TYPE else decode_candidate(record)


def record_words(record):
    return [(record >> (64 * word)) & MASK64 for word in range(4)]


def record_from_words(words):
    return sum((int(word) & MASK64) << (64 * index) for index, word in enumerate(words))


def trigger_beats(record):
    words = record_words(record)
    return words[0], words[1]


def trigger_frame(record):
    """The two beats of a record's trigger as one 128-bit integer, beat 0 in the low bits."""
    return record & ((1 << 128) - 1)


def decode_trigger(beat0, beat1):
    """Fields of a trigger, which carries words 0 and 1 of its candidate record."""
    values = decode_candidate(record_from_words([beat0, beat1]))
    return {name: value for name, value in values.items()
            if name == "toa" or next(lsb for field, lsb, _, _ in CANDIDATE_FIELDS if field == name) < 128}


def context_frame(**values):
    values.setdefault("magic", CONTEXT_MAGIC)
    return pack(CONTEXT_FRAME_FIELDS, values)


def decode_context_frame(beat):
    return unpack(CONTEXT_FRAME_FIELDS, beat)


def context_time(**values):
    return pack(CONTEXT_TIME_FIELDS, values)


def decode_context_time(beat):
    return unpack(CONTEXT_TIME_FIELDS, beat)


def decode_context_norm(beat):
    return unpack(CONTEXT_NORM_FIELDS, beat)
