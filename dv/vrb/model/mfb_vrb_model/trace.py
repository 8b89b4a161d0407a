"""Port events of one test, each stamped with the clock edge at which the port accepted it."""

from dataclasses import dataclass, field


@dataclass
class Trace:
    volt: list = field(default_factory=list)  # (cycle, tdata, tuser)
    trig: list = field(default_factory=list)  # (cycle, tdata, tlast)
    reg_writes: list = field(default_factory=list)  # (accept cycle, response cycle, address, data, strb, resp)
    aw: list = field(default_factory=list)  # (cycle, address, len, size, burst, id)
    w: list = field(default_factory=list)  # (cycle, data, strb, last)
    b: list = field(default_factory=list)  # (cycle, resp)
    ar: list = field(default_factory=list)  # (cycle, address, len, size, burst, id)
    r: list = field(default_factory=list)  # (cycle, data, resp, last)
    dump: list = field(default_factory=list)  # (cycle, tdata, tuser, tlast)
    resets: list = field(default_factory=list)  # cycle at which rst_n fell
