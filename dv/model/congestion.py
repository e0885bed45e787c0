# Congestion notices, queue states and plane flags

import struct
from dataclasses import dataclass

FMT_4DW_NO_DATA = 0b001
TYPE_MSG_ID = 0b10010
TYPE_MSG_LOCAL = 0b10100
MSG_VENDOR_1 = 0x7F
NOTICE_FORMAT = 0x01
RECENT_TARGETS = 8
NOTICE_BYTES = 16


@dataclass
class Notice:
    fmt: int
    type: int
    dw0_rest: int
    requester: int
    tag: int
    code: int
    destination: int
    vendor: int
    format: int
    egress: int
    vc: int
    reserved: int
    hold: int
    size: int


def decode(raw):
    """Split a notice into the fields of its four header dwords."""
    dw0, dw1, dw2, dw3 = struct.unpack_from(">LLLL", raw + bytes(max(0, 16 - len(raw))), 0)
    return Notice(fmt=dw0 >> 29, type=(dw0 >> 24) & 0x1F, dw0_rest=dw0 & 0xFFFFFF,
                  requester=dw1 >> 16, tag=(dw1 >> 8) & 0xFF, code=dw1 & 0xFF,
                  destination=dw2 >> 16, vendor=dw2 & 0xFFFF,
                  format=dw3 >> 24, egress=(dw3 >> 20) & 0xF, vc=(dw3 >> 19) & 1,
                  reserved=(dw3 >> 16) & 7, hold=dw3 & 0xFFFF, size=len(raw))


def encode(requester, destination, vendor, egress, vc, hold, local=False, notice_format=NOTICE_FORMAT):
    """A notice as a peer switch sends it, ID-routed or with local routing."""
    msg_type = TYPE_MSG_LOCAL if local else TYPE_MSG_ID
    dw0 = FMT_4DW_NO_DATA << 29 | msg_type << 24
    dw1 = requester << 16 | MSG_VENDOR_1
    dw2 = destination << 16 | vendor
    dw3 = notice_format << 24 | (egress & 0xF) << 20 | (vc & 1) << 19 | (hold & 0xFFFF)
    return struct.pack(">LLLL", dw0, dw1, dw2, dw3)


def is_notice(raw):
    if len(raw) < 16:
        return False
    dw0, dw1 = struct.unpack_from(">LL", raw, 0)
    return (dw0 >> 27) & 0x3 == 0b10 and (dw0 >> 24) & 0x18 == 0x10 and dw1 & 0xFF == MSG_VENDOR_1


@dataclass
class Settings:
    threshold: int = 256
    hysteresis: int = 64
    flag_threshold: int = 4
    flag_hysteresis: int = 2
    interval: int = 1024
    global_interval: int = 64
    vendor: int = 0


class Hysteresis:
    """A level that turns on at the threshold and off below threshold less hysteresis, or at zero."""

    def __init__(self):
        self.on = False

    def update(self, level, threshold, hysteresis):
        if threshold == 0:
            self.on = False
        elif level >= threshold:
            self.on = True
        elif level == 0 or level + hysteresis < threshold:
            self.on = False
        return self.on


class History:
    """Cycles at which a boolean state changed, to ask whether it held within a span."""

    def __init__(self):
        self.changes = [(0, False)]

    def record(self, cycle, value):
        if value != self.changes[-1][1]:
            self.changes.append((cycle, value))

    def value_at(self, cycle):
        value = False
        for when, state in self.changes:
            if when > cycle:
                break
            value = state
        return value

    def any_between(self, first, last):
        value = self.value_at(first)
        if value:
            return True
        return any(state for when, state in self.changes if first <= when <= last)

    def time_on(self, until):
        total = 0
        for (when, state), (after, _) in zip(self.changes, self.changes[1:] + [(until, None)]):
            if state:
                total += max(0, min(after, until) - when)
        return total

    def all_between(self, first, last):
        if not self.value_at(first):
            return False
        return not any(not state for when, state in self.changes if first <= when <= last)


class CongestionModel:
    """Queue states per egress and VC, plane flags, peer holds and the notice rules."""

    def __init__(self, num_ports, num_planes):
        self.num_ports = num_ports
        self.num_planes = num_planes
        self.settings = Settings()
        self.queues = {(e, v): Hysteresis() for e in range(num_ports) for v in range(2)}
        self.hot = {(e, v): History() for e in range(num_ports) for v in range(2)}
        self.crossings = {(e, v): [] for e in range(num_ports) for v in range(2)}
        self.flags = {(k, e): Hysteresis() for k in range(num_planes) for e in range(num_ports)}
        self.flagged = {(k, e): History() for k in range(num_planes) for e in range(num_ports)}
        self.peer_until = [0] * num_ports
        self.vendor_history = [(0, 0)]

    # Settings as programmed
    def program(self, cycle, **fields):
        for name, value in fields.items():
            setattr(self.settings, name, value)
        if "vendor" in fields:
            self.vendor_history.append((cycle, fields["vendor"]))

    def vendors_between(self, first, last):
        values = set()
        current = 0
        for when, value in self.vendor_history:
            if when <= first:
                current = value
            elif when <= last:
                values.add(value)
        values.add(current)
        return values

    # Observed depths and backlogs, one call per cycle
    def observe_depth(self, cycle, egress, vc, depth):
        s = self.settings
        queue = self.queues[(egress, vc)]
        before = queue.on
        after = queue.update(depth, s.threshold, s.hysteresis)
        if after and not before:
            self.crossings[(egress, vc)].append(cycle)
        self.hot[(egress, vc)].record(cycle, after)

    def observe_waiting(self, cycle, plane, egress, waiting):
        s = self.settings
        flag = self.flags[(plane, egress)].update(waiting, s.flag_threshold, s.flag_hysteresis)
        self.flagged[(plane, egress)].record(cycle, flag)

    # Peer notices terminated on inter-switch ports
    def peer_notice(self, cycle, port, hold):
        self.peer_until[port] = cycle + hold

    def congested_between(self, egress, vc, first, last, peer_slack=0):
        if self.hot[(egress, vc)].any_between(first, last):
            return True
        return self.peer_until[egress] + peer_slack >= first

    # Checks of one received notice
    def check(self, notice, port, cycle, bridge_id, requester_port, window=160, check_requester=True):
        """Return the fields of a received notice that break the rules, as text."""
        s = self.settings
        faults = []
        if notice.size != NOTICE_BYTES:
            faults.append(f"{notice.size} bytes, expected a 4-dword header without data")
        if notice.fmt != FMT_4DW_NO_DATA or notice.type != TYPE_MSG_ID:
            faults.append(f"Fmt {notice.fmt:03b} Type {notice.type:05b}, expected 001 10010")
        if notice.dw0_rest:
            faults.append(f"dword 0 bits 23:0 are {notice.dw0_rest:#x}, expected TC 0, no attributes, length 0")
        if check_requester and notice.requester != bridge_id:
            faults.append(f"requester ID {notice.requester:04x}, expected the sending bridge {bridge_id:04x}")
        if notice.tag:
            faults.append(f"tag {notice.tag}, expected 0")
        if notice.code != MSG_VENDOR_1:
            faults.append(f"message code {notice.code:#x}, expected 0x7f")
        if requester_port is None:
            faults.append(f"destination {notice.destination:04x} sent no request to a congested queue")
        elif requester_port != port:
            faults.append(f"left by port {port}, but destination {notice.destination:04x} is behind port "
                          f"{requester_port}")
        vendors = self.vendors_between(cycle - window, cycle)
        if notice.vendor not in vendors:
            faults.append(f"vendor ID {notice.vendor:04x}, expected one of "
                          f"{', '.join(f'{v:04x}' for v in sorted(vendors))}")
        if notice.format != NOTICE_FORMAT:
            faults.append(f"notice format {notice.format:#x}, expected 0x01")
        if notice.reserved:
            faults.append(f"dword 3 bits 18:16 are {notice.reserved}, expected 0")
        if notice.egress >= self.num_ports or not self.congested_between(notice.egress, notice.vc,
                                                                         cycle - window, cycle, peer_slack=64):
            faults.append(f"egress {notice.egress} VC{notice.vc} was not congested in the {window} cycles before")
        if notice.hold != s.interval:
            faults.append(f"hold time {notice.hold}, expected NOTICE_INTERVAL {s.interval}")
        return faults


def spacing_faults(notices, interval, slack, per_destination=True, table=RECENT_TARGETS):
    """Pairs of notices closer than the rate limits allow, given output timing slack.

    notices is a list of (cycle, destination). Per destination, a pair is checked only
    when fewer than table other destinations were notified between them, because the
    unit remembers the last table destinations only.
    """
    faults = []
    if not interval:
        return faults
    ordered = sorted(notices)
    if not per_destination:
        for (first, _), (second, _) in zip(ordered, ordered[1:]):
            if second - first < interval - slack:
                faults.append(f"notices at cycles {first} and {second}, {second - first} apart, "
                              f"global interval {interval}")
        return faults
    last_seen = {}
    for index, (cycle, destination) in enumerate(ordered):
        if destination in last_seen:
            previous_index, previous = last_seen[destination]
            others = {d for _, d in ordered[previous_index + 1:index]} - {destination}
            if len(others) < table and cycle - previous < interval - slack:
                faults.append(f"destination {destination:04x} notified at cycles {previous} and {cycle}, "
                              f"{cycle - previous} apart, interval {interval}")
        last_seen[destination] = (index, cycle)
    return faults
