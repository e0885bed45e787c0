# Conservation, ordering and exit-bound checks

import collections
import itertools
import struct

from . import tlp as T
from .ordering import may_pass
from .routing import Route

EXIT_BOUND = 20000
CPL_UR = 1

# A broadcast takes its destination mask from the link states of the cycle three cycles after
# its last beat, and a change of i_link_up in cycle c is used from cycle c + 1 (interface
# specification, Routing). A broadcast whose last beat is BCAST_RESOLVE - 1 cycles or more
# before a link rises therefore misses that port, and one that ends later reaches it. The
# cycles within BCAST_SLACK of that boundary may go either way, which absorbs the testbench's
# one-cycle choice of which edge drives a beat or a link.
BCAST_RESOLVE = 3
BCAST_SLACK = 1


class Entry:
    __slots__ = ("uid", "ingress", "egress", "vc", "header", "raw", "first_in", "accept",
                 "withheld", "optional", "done", "kind")

    def __init__(self, uid, ingress, egress, vc, header, raw, first_in, kind):
        self.uid = uid
        self.ingress = ingress
        self.egress = egress
        self.vc = vc
        self.header = header
        self.raw = raw
        self.first_in = first_in
        self.accept = first_in
        self.withheld = 0
        self.optional = False
        self.done = False
        self.kind = kind


class PmeRound:
    """A gathered PME_TO_Ack that the host must see once, behind the posted TLPs ahead of each ack."""
    __slots__ = ("ahead", "ports", "cycle", "withheld")

    def __init__(self, ahead, ports, cycle, withheld):
        self.ahead = ahead
        self.ports = ports
        self.cycle = cycle
        self.withheld = withheld


class PmeGather:
    """The open PME_TO_Ack round at the upstream port.

    members are the downstream ports that a PME_Turn_Off of the round was sent to and that have
    not left it, maybe are ports that the broadcast may or may not have reached because their
    link rose as it was routed, and records holds, per port that answered, the posted TLPs that
    the port sent to the upstream port before its answer.
    """
    __slots__ = ("members", "maybe", "records", "opened")

    def __init__(self, opened):
        self.members = set()
        self.maybe = set()
        self.records = {}
        self.opened = opened


class Broadcast:
    """A broadcast whose destination mask may still take a link that rises as it is routed."""
    __slots__ = ("ingress", "header", "raw", "first", "last", "entries", "pme")

    def __init__(self, ingress, header, raw, first, entries, pme):
        self.ingress = ingress
        self.header = header
        self.raw = raw
        self.first = first
        self.last = None
        self.entries = entries
        self.pme = pme


class Scoreboard:
    """Predicts every TLP the switch must send and checks what it sends."""

    def __init__(self, model, log, withheld=None, exit_bound=EXIT_BOUND):
        self.model = model
        self.log = log
        self.withheld = withheld or (lambda port, vc, cls: 0)
        self.exit_bound = exit_bound
        self.uids = itertools.count()
        self.pending = collections.defaultdict(lambda: collections.defaultdict(collections.deque))
        self.queues = collections.defaultdict(dict)
        self.domains = collections.defaultdict(list)
        self.switch_cpl = {}
        self.errors = []
        self.routes = collections.Counter()
        self.port_routes = collections.Counter()
        self.intercept = None
        self.cover = None
        self.delivered = collections.Counter()
        self.delivered_bytes = collections.Counter()
        self.generated = []
        self.latencies = []
        self.lost_in_reset = 0
        self.ignored_in_reset = 0
        self.last_progress = 0
        self.intx_sources = {}
        self.intx_root = {}
        self.max_errors = 20
        self.on_delivery = None
        self.now = 0
        self.pme_round = None
        self.pme_rounds = collections.deque()
        self.broadcasts = {}
        self.pme_acks = 0
        self.discarded = collections.Counter()
        self.worst_exit = (0, 0, None)

    # Error reporting
    def fail(self, text):
        self.errors.append(text)
        if len(self.errors) <= self.max_errors:
            self.log.error("%s", text)

    # Traffic into the switch
    def sent(self, ingress, raw, cycle, ended=True):
        """Record a TLP whose first beat entered on ingress; returns its route."""
        h = T.parse(raw)
        self.now = max(self.now, cycle)
        route = self.model.route(ingress, raw, ended)
        self.routes[route.action] += 1
        self.port_routes[(ingress, route.action)] += 1
        if route.action in ("malformed", "unexpected", "silent") or (route.action == "ur" and h.cls == T.CLS_P):
            self.port_routes[(ingress, "dropped")] += 1
        entries = []
        if route.action in ("fwd", "intx"):
            entries.append(self._expect(ingress, route.egress, h, route.raw, cycle, route.action))
        elif route.action == "bcast":
            for port in route.mask:
                entries.append(self._expect(ingress, port, h, route.raw, cycle, "fwd"))
        elif route.action == "ur" and h.cls == T.CLS_NP:
            self._expect_completion(ingress, h, "ur", cycle)
        elif route.action == "local":
            self._local(ingress, h, raw, cycle)
        if route.action in ("bcast", "silent") and h.kind == "msg" and h.msg_route == T.ROUTE_BCAST:
            pme = h.msg_code == T.MSG_PME_TURN_OFF
            self.broadcasts[id(entries)] = Broadcast(ingress, h, raw, cycle, entries, pme)
            if pme and route.action == "bcast":
                self._pme_turn_off(route.mask, cycle)
        if route.action == "intx":
            self._intx_source(ingress, h)
        return route, entries

    def accepted(self, entries, cycle):
        """Mark the cycle of a TLP's last beat in."""
        for entry in entries:
            entry.accept = cycle
            entry.withheld = self.withheld(entry.egress, entry.vc, entry.header.cls)
        record = self.broadcasts.get(id(entries))
        if record is not None:
            record.last = cycle
        self._forget_broadcasts(cycle)

    def _forget_broadcasts(self, cycle):
        """Drop the broadcasts whose masks no later link change can reach."""
        horizon = cycle - BCAST_RESOLVE - BCAST_SLACK - 2
        for key in [k for k, b in self.broadcasts.items() if b.last is not None and b.last < horizon]:
            del self.broadcasts[key]

    def head_lacks(self, egress, vc, cls, lacks):
        """True when a TLP that may be at the head of an output queue lacks its link credits.

        The specification leaves the order free between ingress ports, so the switch's head of
        an egress, VC and class can be the oldest expected TLP of any ingress, or a later posted
        TLP of that ingress that may pass every earlier one (RO, or IDO with another requester
        ID). lacks(entry) says whether the link partner lacks the credits of one TLP.
        """
        streams = {}
        for entry in self.queues[(egress, vc, cls)].values():
            earlier = streams.get(entry.ingress)
            if earlier is None:
                streams[entry.ingress] = {entry.header.order_id}
                if lacks(entry):
                    return True
                continue
            h = entry.header
            if cls == T.CLS_P and (h.ro or (h.ido and h.order_id not in earlier)):
                if lacks(entry):
                    return True
            earlier.add(h.order_id)
        return False

    def _unqueue(self, entry):
        self.queues[(entry.egress, entry.vc, entry.header.cls)].pop(entry.uid, None)

    def _expect(self, ingress, egress, h, raw, cycle, kind):
        entry = Entry(next(self.uids), ingress, egress, self.model.vc_of(h.tc), h, raw, cycle, kind)
        entry.optional = kind == "intx"
        self.pending[egress][raw].append(entry)
        self.queues[(egress, entry.vc, h.cls)][entry.uid] = entry
        self.domains[(ingress, egress, entry.vc)].append(entry)
        return entry

    def _local(self, ingress, h, raw, cycle):
        if h.kind in ("cfg0", "cfg1"):
            if h.kind == "cfg0" and h.fmt & 2:
                self.model.upstream_bus = h.target_id >> 8
            port = self.model.port_of_bridge_id(h.target_id)
            if h.kind == "cfg0":
                port = self.model.upstream
            if port is not None and h.fmt & 2:
                value, = struct.unpack_from("<L", raw, 12)
                first_be = raw[7] & 0xF
                self.model.config_write(port, h.address, value, first_be)
            self._expect_completion(ingress, h, "cfg", cycle)
        elif h.kind == "msg" and h.msg_code == T.MSG_PME_TO_ACK and ingress != self.model.upstream:
            self._pme_ack(ingress, h, cycle)

    def _expect_completion(self, port, h, kind, cycle, extra=0):
        """A completion the switch itself must send to port, timed from cycle against the exit bound.

        The bound grows by extra and by the cycles in which port withholds credits from now on.
        """
        vc = self.model.vc_of(h.tc)
        self.switch_cpl[(port, h.rid, h.tag)] = (kind, cycle, extra, (vc, self.withheld(port, vc, T.CLS_CPL), h.tc))

    def withdraw(self, entries):
        """Expect these TLPs to be dropped after all, for example on receiver overflow."""
        for entry in entries:
            self._unqueue(entry)
            queue = self.pending[entry.egress].get(entry.raw)
            if queue and entry in queue:
                queue.remove(entry)
                if not queue:
                    del self.pending[entry.egress][entry.raw]
            domain = self.domains[(entry.ingress, entry.egress, entry.vc)]
            if entry in domain:
                domain.remove(entry)

    def ignored(self, ingress, raw, route, entries):
        """A TLP that the core ignored because a beat of it arrived while the core was in reset."""
        self.ignored_in_reset += 1
        self.unsend(ingress, raw, route, entries)

    def unsend(self, ingress, raw, route, entries):
        """Forget every expectation that sending a TLP raised."""
        self.broadcasts.pop(id(entries), None)
        self.withdraw(entries)
        h = T.parse(raw)
        if route is not None and h.cls == T.CLS_NP and route.action in ("ur", "local"):
            self.switch_cpl.pop((ingress, h.rid, h.tag), None)

    # INTx wire tracking
    def _intx_source(self, ingress, h):
        pin = (h.msg_code - T.MSG_ASSERT_INTA) % 4
        asserted = h.msg_code < T.MSG_DEASSERT_INTA
        self.intx_sources[(ingress, pin)] = asserted

    def intx_expected_wires(self):
        wires = [False] * 4
        for (port, pin), asserted in self.intx_sources.items():
            if asserted:
                wires[self.model.intx_upstream_pin(port, pin)] = True
        return wires

    def _exit_check(self, waited, allowed, text):
        """Compare one TLP's time in the switch with the exit bound, and keep the closest."""
        if waited - allowed > self.worst_exit[0] - self.worst_exit[1] or not self.worst_exit[2]:
            self.worst_exit = (waited, allowed, text)
        if waited > allowed:
            self.fail(f"{text()} left {waited} cycles after it was accepted, above the bound of {allowed}")

    def link_rose(self, port, cycle):
        """Give a port whose link rose in this cycle the broadcasts routed after the change.

        The model routed every broadcast that started before this call with the link down. A
        broadcast that ends late enough must reach the port, and one that ends within the slack
        of the boundary may.
        """
        boundary = cycle - BCAST_RESOLVE + 1
        for record in list(self.broadcasts.values()):
            if record.ingress == port or any(e.egress == port for e in record.entries):
                continue
            last = record.last if record.last is not None else cycle
            if last < boundary - BCAST_SLACK:
                continue
            optional = last <= boundary + BCAST_SLACK
            entry = self._expect(record.ingress, port, record.header, record.raw, record.first, "fwd")
            entry.optional = optional
            if record.last is not None:
                entry.accept = record.last
                entry.withheld = self.withheld(port, entry.vc, entry.header.cls)
            record.entries.append(entry)
            if record.pme:
                self._pme_turn_off([port], cycle, maybe=optional)
            self.log.info("cycle %d: broadcast %s that ended at cycle %s %s reach port %d, whose link rose",
                          cycle, T.describe(record.raw), record.last, "may" if optional else "must", port)

    # PME_TO_Ack gathering
    def _pme_turn_off(self, ports, cycle, maybe=False):
        """Open a round, or join the open one, with the ports a PME_Turn_Off is sent to."""
        if self.pme_round is None:
            self.pme_round = PmeGather(cycle)
            self.log.info("PME_TO_Ack round opened at cycle %d with ports %s", cycle, sorted(ports))
        gather = self.pme_round
        for port in ports:
            if port == self.model.upstream:
                continue
            if maybe:
                if port not in gather.members:
                    gather.maybe.add(port)
            else:
                gather.members.add(port)
                gather.maybe.discard(port)

    def _pme_ack(self, ingress, h, cycle):
        gather = self.pme_round
        if gather is None or (ingress not in gather.members and ingress not in gather.maybe):
            self.log.info("cycle %d: PME_TO_Ack from port %d, which is in no open round, dropped", cycle, ingress)
            return
        if ingress in gather.maybe:
            gather.maybe.discard(ingress)
            gather.members.add(ingress)
        domain = self.domains[(ingress, self.model.upstream, self.model.vc_of(h.tc))]
        ahead = [e for e in domain if e.header.cls == T.CLS_P and not e.done and not e.optional]
        gather.records.setdefault(ingress, ahead)
        self._pme_round_check(cycle)

    def _pme_leave(self, port, cycle):
        """A member whose link falls leaves the round and does not rejoin it."""
        gather = self.pme_round
        if gather is None:
            return
        gather.members.discard(port)
        gather.maybe.discard(port)
        gather.records.pop(port, None)
        self._pme_round_check(cycle)

    def _pme_round_check(self, cycle):
        """End the round once every member still in it has answered.

        The switch sends its PME_TO_Ack if a member is left, and none if every member has gone.
        """
        gather = self.pme_round
        if gather is None or any(p not in gather.records for p in gather.members):
            return
        self.pme_round = None
        if not gather.members:
            self.log.info("PME_TO_Ack round opened at cycle %d ended at cycle %d with no member left",
                          gather.opened, cycle)
            return
        ahead = [e for port in gather.members for e in gather.records[port]]
        up = self.model.upstream
        self.pme_rounds.append(PmeRound(ahead, sorted(gather.members), cycle,
                                        self.withheld(up, self.model.vc_of(0), T.CLS_P)))
        self.log.info("PME_TO_Ack round closed at cycle %d by ports %s, %d posted TLPs ahead",
                      cycle, sorted(gather.members), len(ahead))

    def _received_pme_ack(self, egress, raw, h, cycle):
        self.pme_acks += 1
        self.generated.append((egress, cycle, T.describe(raw)))
        if egress != self.model.upstream:
            self.fail(f"cycle {cycle} port {egress}: PME_TO_Ack left a downstream port")
            return
        if not self.pme_rounds:
            answered = sorted(self.pme_round.records) if self.pme_round else []
            members = sorted(self.pme_round.members) if self.pme_round else []
            self.fail(f"cycle {cycle}: PME_TO_Ack reached the host with no round closed "
                      f"(early or duplicated), open round members {members}, answered {answered}")
            return
        round_ = self.pme_rounds.popleft()
        for entry in round_.ahead:
            if not entry.done and not entry.optional:
                self.fail(f"cycle {cycle}: PME_TO_Ack passed {T.describe(entry.raw)} from port "
                          f"{entry.ingress}, which was ahead of that port's ack")
        allowed = self.exit_bound + self.withheld(egress, self.model.vc_of(0), T.CLS_P) - round_.withheld
        self._exit_check(cycle - round_.cycle, allowed, lambda: "PME_TO_Ack (timed from its round's last ack)")

    # Traffic out of the switch
    def received(self, egress, raw, cycle):
        h = T.parse(raw)
        self.last_progress = cycle
        self.now = max(self.now, cycle)
        if self.intercept is not None and self.intercept(egress, raw, h, cycle):
            return
        bucket = self.pending[egress]
        if h.kind == "msg" and T.MSG_ASSERT_INTA <= h.msg_code < T.MSG_DEASSERT_INTA + 4:
            self._received_intx(egress, raw, h, cycle)
            return
        if h.kind == "msg" and h.msg_code == T.MSG_PME_TO_ACK:
            self._received_pme_ack(egress, raw, h, cycle)
            return
        queue = bucket.get(raw)
        if queue:
            entry = queue.popleft()
            if not queue:
                del bucket[raw]
            self._deliver(entry, h, cycle)
            return
        key = (egress, h.target_id, h.tag) if h.kind == "cpl" else None
        if key and key in self.switch_cpl:
            expected, accept, extra, (vc, snapshot, tc) = self.switch_cpl.pop(key)
            if expected == "ur" and h.cpl_status != CPL_UR:
                self.fail(f"port {egress}: completion for tag {h.tag} has status {h.cpl_status}, expected UR")
            if h.tc != tc:
                self.fail(f"port {egress}: completion for tag {h.tag} has TC {h.tc}, its request had TC {tc}")
            allowed = self.exit_bound + extra + self.withheld(egress, vc, T.CLS_CPL) - snapshot
            self._exit_check(cycle - accept, allowed, lambda: f"port {egress}: {expected} completion for tag {h.tag}")
            self.latencies.append((egress, egress, 0, cycle - accept))
            self.generated.append((egress, cycle, T.describe(raw)))
            return
        if h.kind == "msg" and h.msg_code == T.MSG_VENDOR_1 and h.msg_route == T.ROUTE_ID \
                and self.model.is_bridge_id(h.target_id):
            self.fail(f"cycle {cycle} port {egress}: notice to {h.target_id:04x}, a bridge of the switch "
                      f"({T.describe(raw)})")
            return
        if h.kind == "msg" and h.msg_code in (T.MSG_ERR_COR, T.MSG_ERR_NONFATAL, T.MSG_ERR_FATAL,
                                              T.MSG_VENDOR_1):
            self.generated.append((egress, cycle, T.describe(raw)))
            return
        self.fail(f"cycle {cycle} port {egress}: unexpected TLP ({T.describe(raw)}), "
                  "not sent by any ingress, duplicated or altered")

    def _deliver(self, entry, h, cycle):
        entry.done = True
        domain = self.domains[(entry.ingress, entry.egress, entry.vc)]
        for earlier in domain:
            if earlier is entry:
                break
            if not earlier.done and self.cover and h.cls == T.CLS_P and earlier.header.cls == T.CLS_P \
                    and (h.ro or h.ido):
                self.cover("ro_overtakes" if h.ro else "ido_overtakes")
            if not earlier.done and not earlier.optional and not may_pass(h, earlier.header):
                self.fail(f"cycle {cycle}: ordering violation from port {entry.ingress} to "
                          f"{entry.egress} VC{entry.vc}: {T.describe(entry.raw)} passed "
                          f"{T.describe(earlier.raw)}")
        domain.remove(entry)
        self._unqueue(entry)
        latency = cycle - entry.first_in
        allowed = self.exit_bound + self.withheld(entry.egress, entry.vc, h.cls) - entry.withheld
        self._exit_check(cycle - entry.accept, allowed,
                         lambda: f"port {entry.ingress} to {entry.egress}: {T.describe(entry.raw)}")
        self.latencies.append((entry.ingress, entry.egress, h.length * 4, latency))
        self.delivered[entry.egress] += 1
        self.delivered_bytes[entry.egress] += len(entry.raw)
        if self.on_delivery:
            self.on_delivery(entry, cycle)

    def _received_intx(self, egress, raw, h, cycle):
        if egress != self.model.upstream:
            self.fail(f"port {egress}: INTx message left a downstream port")
            return
        pin = (h.msg_code - T.MSG_ASSERT_INTA) % 4
        asserted = h.msg_code < T.MSG_DEASSERT_INTA
        if self.intx_root.get(pin, False) == asserted:
            self.fail(f"cycle {cycle}: INTx message for pin {pin} does not change the collapsed wire")
        self.intx_root[pin] = asserted
        for queue_raw, queue in list(self.pending[egress].items()):
            for entry in queue:
                if entry.kind == "intx":
                    swizzled = self.model.intx_upstream_pin(entry.ingress, (entry.header.msg_code - T.MSG_ASSERT_INTA) % 4)
                    same_value = (entry.header.msg_code < T.MSG_DEASSERT_INTA) == asserted
                    if swizzled == pin and same_value and entry.header.rid == h.rid:
                        queue.remove(entry)
                        self._deliver(entry, h, cycle)
                        if not queue:
                            del self.pending[egress][queue_raw]
                        return
        self.generated.append((egress, cycle, T.describe(raw)))

    # Link and reset events
    def link_down(self, port, strict=False):
        """TLPs queued for a port whose link fell are discarded, and non-posted ones get UR.

        With strict set, a discarded TLP that still leaves later is reported as unexpected.
        The port's INTx wires read as deasserted, and an open PME_TO_Ack round stops waiting for it.
        """
        for raw in list(self.pending[port]):
            queue = self.pending[port][raw]
            for entry in list(queue):
                if entry.optional:
                    continue
                if strict:
                    queue.remove(entry)
                    self._unqueue(entry)
                    domain = self.domains[(entry.ingress, entry.egress, entry.vc)]
                    if entry in domain:
                        domain.remove(entry)
                    self.discarded[entry.header.cls] += 1
                entry.optional = True
                if entry.header.cls == T.CLS_NP:
                    key = (entry.ingress, entry.header.rid, entry.header.tag)
                    if key not in self.switch_cpl:
                        extra = self.withheld(port, entry.vc, T.CLS_NP) - entry.withheld
                        self.switch_cpl[key] = ("ur", entry.accept, extra,
                                                (entry.vc, self.withheld(entry.ingress, entry.vc, T.CLS_CPL),
                                                 entry.header.tc))
            if not queue:
                del self.pending[port][raw]
        for key in self.intx_sources:
            if key[0] == port:
                self.intx_sources[key] = False
        if port == self.model.upstream:
            self.pme_round = None
            self.pme_rounds.clear()
        else:
            self._pme_leave(port, self.now)

    def core_reset(self):
        """Everything inside the core is lost at a core reset."""
        count = sum(len(q) for bucket in self.pending.values() for q in bucket.values())
        self.lost_in_reset += count
        self.pending.clear()
        self.queues.clear()
        self.domains.clear()
        self.switch_cpl.clear()
        self.pme_round = None
        self.pme_rounds.clear()
        self.broadcasts.clear()
        self.intx_sources.clear()
        self.intx_root.clear()
        self.model.upstream_bus = 0
        for bridge in self.model.bridges:
            bridge.regs.clear()

    # Queries
    def outstanding(self, include_optional=False):
        count = 0
        for bucket in self.pending.values():
            for queue in bucket.values():
                count += sum(1 for e in queue if include_optional or not e.optional)
        count += sum(1 for value in self.switch_cpl.values() if not value[0].endswith("optional"))
        return count + len(self.pme_rounds)

    def missing(self):
        result = []
        for egress, bucket in self.pending.items():
            for queue in bucket.values():
                for entry in queue:
                    if not entry.optional:
                        result.append(f"port {entry.ingress} to {egress}: {T.describe(entry.raw)}")
        for (port, rid, tag), (kind, *_) in self.switch_cpl.items():
            if not kind.endswith("optional"):
                result.append(f"port {port}: no {kind} completion for requester {rid:04x} tag {tag}")
        for round_ in self.pme_rounds:
            result.append(f"port {self.model.upstream}: no PME_TO_Ack for the round closed at cycle "
                          f"{round_.cycle} by ports {round_.ports}")
        return result

    def check_end(self):
        """Fail on anything still missing and on a wrong INTx wire state."""
        for text in self.missing()[:self.max_errors]:
            self.fail(f"lost: {text}")
        wires = self.intx_expected_wires()
        for pin in range(4):
            if self.intx_sources and self.intx_root.get(pin, False) != wires[pin]:
                self.fail(f"INTx pin {pin} at the root is {self.intx_root.get(pin, False)}, sources say {wires[pin]}")
        return not self.errors
