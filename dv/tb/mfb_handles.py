"""Cheap reads of port values, for monitors that run every clock."""


def reader(handle):
    """A function that returns the handle's value as an unsigned integer.

    It parses the simulator's bit string, which costs far less per clock than building a LogicArray. An unknown or
    high-impedance bit raises ValueError, as int() of the value does."""
    read = handle._handle.get_signal_val_binstr
    return lambda: int(read(), 2)


def known_bits(text):
    """Integer of a bit string with unknown bits as zero, and whether every bit was known."""
    if not text.strip("01"):
        return int(text, 2), True
    return int("".join("1" if bit == "1" else "0" for bit in text), 2), False
