"""Context record layout, check word and the fields the testbench looks at."""

from mfb_model.records import CONTEXT_MAGIC, CONTEXT_NORM_FIELDS, context_time, decode_context_frame, pack

RECORD_BYTES = 1024
BEAT_BYTES = 16
RECORD_BEATS = RECORD_BYTES // BEAT_BYTES
CHECKED_BEATS = RECORD_BEATS - 1
MAGIC = CONTEXT_MAGIC
NORM_BEATS = 6
FIR_FIRST_BEAT = 8
FIR_LAST_BEAT = 31
PEAK_LAST_BEAT = 55
BEAT_MASK = (1 << 128) - 1

CRC_POLY = 0x04C11DB7
CRC_INIT = 0xFFFFFFFF
CRC_CHECK_VALUE = 0x0376E6E7


def _crc_table():
    table = []
    for byte in range(256):
        value = byte << 24
        for _ in range(8):
            value = ((value << 1) ^ CRC_POLY) if value & 0x80000000 else value << 1
            value &= 0xFFFFFFFF
        table.append(value)
    return table


CRC_TABLE = _crc_table()


def crc32_mpeg2(data):
    """CRC-32/MPEG-2: most significant bit first, no reflection and no final XOR."""
    crc = CRC_INIT
    for byte in data:
        crc = ((crc << 8) & 0xFFFFFFFF) ^ CRC_TABLE[(crc >> 24) ^ byte]
    return crc


def field(value, high, low):
    return (value >> low) & ((1 << (high - low + 1)) - 1)


def record_crc(beats):
    """CRC of beats 0 to 62 in address order, each beat's byte b being its bits 8b+7 to 8b."""
    data = b"".join(beat.to_bytes(BEAT_BYTES, "little") for beat in beats[:CHECKED_BEATS])
    return crc32_mpeg2(data)


def check_word(beats):
    return decode_context_frame(beats[RECORD_BEATS - 1])["check"]


def sequence(beats):
    return decode_context_frame(beats[0])["sequence"]


def record_errors(beats, series, epoch, build):
    """What is wrong with a record as written, by the specification's layout. Empty when nothing is."""
    errors = []
    first = decode_context_frame(beats[0])
    last = decode_context_frame(beats[RECORD_BEATS - 1])

    # framing beats
    if first["magic"] != MAGIC or last["magic"] != MAGIC:
        errors.append(f"magic {first['magic']:#x} and {last['magic']:#x}, expected {MAGIC:#x}")
    if first["series"] != series or last["series"] != series:
        errors.append(f"series {first['series']} and {last['series']}, expected {series}")
    if first["epoch"] != epoch:
        errors.append(f"epoch {first['epoch']}, expected {epoch}")
    if first["sequence"] != last["sequence"]:
        errors.append(f"sequence {first['sequence']} in beat 0 and {last['sequence']} in beat 63")
    expected_check = record_crc(beats)
    if check_word(beats) != expected_check:
        errors.append(f"check word {check_word(beats):#010x}, the CRC of beats 0 to 62 is {expected_check:#010x}")

    # unused bits
    zero_fields = [(0, 111, 48), (1, 127, 66), (RECORD_BEATS - 1, 31, 16), (RECORD_BEATS - 1, 63, 48),
                   (RECORD_BEATS - 1, 111, 96)]
    for level in range(NORM_BEATS):
        zero_fields.append((2 + level, 127, 89 if level < build.levels else 0))
    parts = history_beats(build)
    history_bits = 16 * (build.taps - 1)
    for level in range(build.levels):
        for part in range(parts):
            low = max(history_bits - 128 * part, 0)
            if low < 128:
                zero_fields.append((FIR_FIRST_BEAT + level * parts + part, 127, low))
    for beat in range(FIR_FIRST_BEAT + build.levels * parts, FIR_LAST_BEAT + 1):
        zero_fields.append((beat, 127, 0))
    for beat in range(PEAK_LAST_BEAT + 1, RECORD_BEATS - 1):
        zero_fields.append((beat, 127, 0))
    for beat, high, low in zero_fields:
        value = field(beats[beat], high, low)
        if value:
            errors.append(f"unused bits {high}:{low} of beat {beat} hold {value:#x}")
    return errors


def history_beats(build):
    return -(-16 * (build.taps - 1) // 128)


def model_beats(context, build):
    """Beats 1 to the last filter history beat of the record the model writes for a context.

    The peak look-back is left out."""
    beats = {1: context_time(expected=context.expected, continuous=int(context.continuous),
                             reseed=int(context.reseed))}
    for level, stats in enumerate(context.stats):
        beats[2 + level] = pack(CONTEXT_NORM_FIELDS, dict(baseline=stats.baseline, sigma=stats.sigma,
                                                          recip=stats.recip))
    parts = history_beats(build)
    for level, history in enumerate(context.history):
        value = 0
        for age in range(1, build.taps):
            value |= (int(history[-age]) & 0xFFFF) << (16 * (age - 1))
        for part in range(parts):
            beats[FIR_FIRST_BEAT + level * parts + part] = (value >> (128 * part)) & BEAT_MASK
    return beats
