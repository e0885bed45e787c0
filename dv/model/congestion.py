# Congestion notices, queue states and plane flags

import struct
from dataclasses import dataclass

FMT_4DW_NO_DATA = 0b001
TYPE_MSG_ID = 0b10010
TYPE_MSG_LOCAL = 0b10100
MSG_VENDOR_1 = 0x7F
NOTICE_FORMAT = 0x1
RECENT_TARGETS = 8
NOTICE_BYTES = 16
LEVEL_CELLS = 8
LEVEL_MAX = 127

# Dword 3 fields as (shift, width)
DWORD3 = {
    "FORMAT": (28, 4),
    "EGRESS": (24, 4),
    "VC": (23, 1),
    "LEVEL": (16, 7),
    "HOLD": (0, 16),
}


def field_mask(name):
    shift, width = DWORD3[name]
    return ((1 << width) - 1) << shift


def get_field(dword, name):
    shift, width = DWORD3[name]
    return (dword >> shift) & ((1 << width) - 1)


def put_field(name, value):
    shift, width = DWORD3[name]
    return (value & ((1 << width) - 1)) << shift


def level_of(depth):
    """Queue depth in cells as a notice reports it."""
    return min(depth // LEVEL_CELLS, LEVEL_MAX)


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
    level: int
    hold: int
    size: int
    dword3: int = 0


def decode(raw):
    """Split a notice into the fields of its four header dwords."""
    dw0, dw1, dw2, dw3 = struct.unpack_from(">LLLL", raw + bytes(max(0, 16 - len(raw))), 0)
    return Notice(fmt=dw0 >> 29, type=(dw0 >> 24) & 0x1F, dw0_rest=dw0 & 0xFFFFFF,
                  requester=dw1 >> 16, tag=(dw1 >> 8) & 0xFF, code=dw1 & 0xFF,
                  destination=dw2 >> 16, vendor=dw2 & 0xFFFF,
                  format=get_field(dw3, "FORMAT"), egress=get_field(dw3, "EGRESS"), vc=get_field(dw3, "VC"),
                  level=get_field(dw3, "LEVEL"), hold=get_field(dw3, "HOLD"), size=len(raw), dword3=dw3)


def payload(egress, vc, level, hold, notice_format=NOTICE_FORMAT):
    """Dword 3 of a notice."""
    return (put_field("FORMAT", notice_format) | put_field("EGRESS", egress) | put_field("VC", vc)
            | put_field("LEVEL", level) | put_field("HOLD", hold))


def encode(requester, destination, vendor, egress, vc, hold, local=False, notice_format=NOTICE_FORMAT,
           level=0, data=None):
    """A notice as a peer switch sends it, ID-routed or with local routing, and with data when given."""
    msg_type = TYPE_MSG_LOCAL if local else TYPE_MSG_ID
    fmt = FMT_4DW_NO_DATA | (0b010 if data else 0)
    length = len(data) // 4 if data else 0
    dw0 = fmt << 29 | msg_type << 24 | length
    dw1 = requester << 16 | MSG_VENDOR_1
    dw2 = destination << 16 | vendor
    dw3 = payload(egress, vc, level, hold, notice_format)
    return struct.pack(">LLLL", dw0, dw1, dw2, dw3) + (data or b"")


def is_peer_notice(raw, vendor, local_allowed, bridge_ids):
    """Whether the switch terminates this message as a peer notice on a port.

    local_allowed says the port's active role is inter-switch, and bridge_ids are the IDs of every
    bridge of the switch.
    """
    if len(raw) != NOTICE_BYTES:
        return False
    dw0, dw1, dw2, dw3 = struct.unpack_from(">LLLL", raw, 0)
    if dw0 >> 29 != FMT_4DW_NO_DATA or dw1 & 0xFF != MSG_VENDOR_1:
        return False
    if dw2 & 0xFFFF != vendor or get_field(dw3, "FORMAT") != NOTICE_FORMAT:
        return False
    msg_type = (dw0 >> 24) & 0x1F
    if msg_type == TYPE_MSG_ID:
        return dw2 >> 16 in bridge_ids
    return msg_type == TYPE_MSG_LOCAL and local_allowed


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


class Levels:
    """Cycles at which the reported level of a queue changed."""

    def __init__(self):
        self.changes = [(0, 0)]

    def record(self, cycle, level):
        if level != self.changes[-1][1]:
            self.changes.append((cycle, level))

    def between(self, first, last):
        values = set()
        current = 0
        for when, value in self.changes:
            if when <= first:
                current = value
            elif when <= last:
                values.add(value)
        values.add(current)
        return values


class PeerCounters:
    """PEER_NOTICES and PEER_LAST of every port."""

    def __init__(self, num_ports):
        self.count = [0] * num_ports
        self.last = [0] * num_ports

    def terminate(self, port, dword3):
        self.count[port] = min(self.count[port] + 1, 0xFFFFFFFF)
        self.last[port] = dword3

    def clear(self):
        self.count = [0] * len(self.count)
        self.last = [0] * len(self.last)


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
        self.levels = {(e, v): Levels() for e in range(num_ports) for v in range(2)}
        self.peer_until = [0] * num_ports
        self.peer = PeerCounters(num_ports)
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
        self.levels[(egress, vc)].record(cycle, level_of(depth))

    def observe_waiting(self, cycle, plane, egress, waiting):
        s = self.settings
        flag = self.flags[(plane, egress)].update(waiting, s.flag_threshold, s.flag_hysteresis)
        self.flagged[(plane, egress)].record(cycle, flag)

    # Peer notices terminated on inter-switch ports
    def peer_notice(self, cycle, port, hold, dword3=None):
        self.peer_until[port] = cycle + hold
        if dword3 is not None:
            self.peer.terminate(port, dword3)

    def congested_between(self, egress, vc, first, last, peer_slack=0):
        if self.hot[(egress, vc)].any_between(first, last):
            return True
        return self.peer_until[egress] + peer_slack >= first

    # Checks of one received notice
    def check(self, notice, port, cycle, bridge_id, requester_port, window=160, own_bridge=False):
        """Return the fields of a received notice that break the rules, as text.

        own_bridge says that the destination is the ID of one of the switch's bridges.
        """
        s = self.settings
        faults = []
        if own_bridge:
            faults.append(f"destination {notice.destination:04x} is a bridge of the switch")
        if notice.size != NOTICE_BYTES:
            faults.append(f"{notice.size} bytes, expected a 4-dword header without data")
        if notice.fmt != FMT_4DW_NO_DATA or notice.type != TYPE_MSG_ID:
            faults.append(f"Fmt {notice.fmt:03b} Type {notice.type:05b}, expected 001 10010")
        if notice.dw0_rest:
            faults.append(f"dword 0 bits 23:0 are {notice.dw0_rest:#x}, expected TC 0, no attributes, length 0")
        if notice.requester != bridge_id:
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
            faults.append(f"notice format {notice.format:#x}, expected {NOTICE_FORMAT:#x}")
        if notice.egress >= self.num_ports or not self.congested_between(notice.egress, notice.vc,
                                                                         cycle - window, cycle, peer_slack=64):
            faults.append(f"egress {notice.egress} VC{notice.vc} was not congested in the {window} cycles before")
        elif notice.level not in self.levels[(notice.egress, notice.vc)].between(cycle - window, cycle):
            levels = sorted(self.levels[(notice.egress, notice.vc)].between(cycle - window, cycle))
            faults.append(f"level {notice.level}, but egress {notice.egress} VC{notice.vc} was at levels "
                          f"{levels[0]} to {levels[-1]} in the {window} cycles before")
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
