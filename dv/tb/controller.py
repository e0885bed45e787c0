# PCIe controller model of one switch port

import collections
import random

from model import tlp as T
from model.credits import TYPES, field_bits, may_send, within_limit, type_names
from tb.beats import Reassembler, to_segments, last_dword, SEG_BITS

MAX_PAYLOAD_CREDITS = 16


def value_of(handle):
    """Integer value of a signal, with unknown bits read as zero."""
    value = handle.value
    try:
        return int(value)
    except ValueError:
        text = str(value).lower()
        return int("".join("1" if ch == "1" else "0" for ch in text), 2)


class Item:
    __slots__ = ("raw", "vc", "cls", "data_credits", "segments", "ignore_credits", "drop_end",
                 "entries", "route", "first_cycle", "on_sent", "in_reset")

    def __init__(self, raw, vc, ignore_credits=False, drop_end=False, on_sent=None):
        h = T.parse(raw)
        self.raw = raw
        self.vc = vc
        self.cls = h.cls
        self.data_credits = h.data_credits
        self.segments = to_segments(raw)
        self.ignore_credits = ignore_credits
        self.drop_end = drop_end
        self.entries = []
        self.route = None
        self.first_cycle = 0
        self.on_sent = on_sent
        self.in_reset = False


class PortController:
    """Drives one receive interface and takes one transmit interface of the switch."""

    def __init__(self, harness, port):
        dut = harness.dut
        self.harness = harness
        self.port = port
        self.log = harness.log
        self.rx_valid = dut.i_rx_valid[port]
        self.rx_data = dut.i_rx_data[port]
        self.rx_sop = dut.i_rx_sop[port]
        self.rx_eop = dut.i_rx_eop[port]
        self.rx_eop_dw = dut.i_rx_eop_dw[port]
        self.fc_out = {t: [getattr(dut, f"o_rx_fc_{t}")[port][vc] for vc in range(2)] for t in TYPES}
        self.fc_hold = dut.o_fc_hold[port]
        self.tx_valid = dut.o_tx_valid[port]
        self.tx_data = dut.o_tx_data[port]
        self.tx_sop = dut.o_tx_sop[port]
        self.tx_eop = dut.o_tx_eop[port]
        self.tx_eop_dw = dut.o_tx_eop_dw[port]
        self.tx_ready = dut.i_tx_ready[port]
        self.limit_in = {t: [getattr(dut, f"i_tx_fc_{t}_limit")[port][vc] for vc in range(2)] for t in TYPES}
        self.infinite_in = {t: getattr(dut, f"i_tx_fc_{t}_infinite")[port] for t in TYPES}
        self.link_up_in = dut.i_link_up[port]
        self.hot_reset = dut.o_hot_reset[port]

        # Sending side
        self.queue = collections.deque()
        self.current = None
        self.current_index = 0
        self.link_up = False
        self.limits = {t: [0, 0] for t in TYPES}
        self.consumed = {t: [0, 0] for t in TYPES}
        self.blocked = None
        self.rate = None
        self.tokens = 0.0
        self.gap_chance = 0.0
        self.driven_valid = 0
        self.sent_tlps = 0
        self.sent_bytes = 0
        self.paused = False
        self.follow_hot_reset = False
        self.hot_reset_seen = False
        self.hot_reset_count = 0
        self.rng = random.Random(harness.seed * 131 + port)

        # Receiving side, acting as the link partner
        self.reassembler = Reassembler(port, self.log)
        self.partner_init = {"ph": 64, "pd": 1024, "nph": 64, "npd": 64, "cplh": 64, "cpld": 1024}
        self.partner_limit = {t: [0, 0] for t in TYPES}
        self.partner_received = {t: [0, 0] for t in TYPES}
        self.partner_infinite = {t: 0 for t in TYPES}
        self.hold = {t: False for t in TYPES}
        self.releases = [collections.deque() for _ in range(3)]
        self.release_delay = 4
        self.ready_chance = 1.0
        self.ready = 1
        self.withheld = [[0, 0, 0], [0, 0, 0]]
        self.starved = False
        self.received_tlps = 0
        self.received_bytes = 0
        self.first_beats = []
        self.on_receive = None
        self.pending_up = False
        self.rise_cycle = None
        self.resample = 0
        self.beats_while_down = 0

    # Setup
    def drive_idle(self):
        self.rx_valid.value = 0
        self.rx_sop.value = 0
        self.rx_eop.value = 0
        self.rx_eop_dw.value = 0
        self.rx_data.value = 0
        self.tx_ready.value = 1
        self.link_up_in.value = 0
        self.harness.dut.i_link_speed[self.port].value = 5
        self.harness.dut.i_link_width[self.port].value = 8
        self.driven_valid = 0
        self.write_partner_limits(reset=True)

    def write_partner_limits(self, reset=False):
        for t in TYPES:
            mask = (1 << field_bits(t)) - 1
            if reset:
                self.partner_limit[t] = [self.partner_init[t] & mask, self.partner_init[t] & mask]
                self.partner_received[t] = [0, 0]
            for vc in range(2):
                self.limit_in[t][vc].value = self.partner_limit[t][vc]
            self.infinite_in[t].value = self.partner_infinite[t]
        self._update_starved()

    def _update_starved(self):
        """Note whether some type lacks the credits of a largest TLP, the only case in which a TLP can wait for credits."""
        starved = False
        for t in TYPES:
            bits = field_bits(t)
            need = 1 if t.endswith("h") else MAX_PAYLOAD_CREDITS
            for vc in range(2):
                if self.partner_infinite[t] >> vc & 1:
                    continue
                if (self.partner_limit[t][vc] - self.partner_received[t][vc]) % (1 << bits) < need:
                    starved = True
                    if self.hold[t]:
                        self.harness.cover(f"egress_{t}_held")
        self.starved = starved

    def send(self, raw, vc=None, **options):
        if vc is None:
            vc = self.harness.model.vc_of(T.parse(raw).tc)
        item = Item(raw, vc, **options)
        self.queue.append(item)
        return item

    @property
    def idle(self):
        return not self.queue and self.current is None

    # Flow-control start
    def sample_init_fc(self):
        for t in TYPES:
            for vc in range(2):
                self.limits[t][vc] = value_of(self.fc_out[t][vc])
                self.consumed[t][vc] = 0

    async def start_link(self):
        """Bring the link up under the hold rule, sampling InitFC before DL_Up."""
        from cocotb.triggers import RisingEdge, ReadOnly
        clk = self.harness.dut.i_clk

        # Wait out the cycle in which o_fc_hold rises after a fall
        for _ in range(2):
            await RisingEdge(clk)
        for _ in range(20000):
            await ReadOnly()
            if self.harness.core_running(self.harness.cycle) and not value_of(self.fc_hold) \
                    and not value_of(self.hot_reset):
                break
            await RisingEdge(clk)
        else:
            self.harness.fail(f"port {self.port}: o_fc_hold or o_hot_reset still high after 20000 cycles")
            return
        self.sample_init_fc()
        self.pending_up = True
        while self.pending_up:
            await RisingEdge(clk)
        self.log.info("port %d: link up, InitFC %s", self.port,
                      " ".join(f"{t}={self.limits[t][0]}/{self.limits[t][1]}" for t in TYPES))

    def _raise_link(self):
        self.pending_up = False
        self.reassembler.reset()
        self.write_partner_limits(reset=True)
        self.link_up_in.value = 1
        self.link_up = True
        self.harness.model.link_up[self.port] = True
        self.rise_cycle = self.harness.cycle
        self.harness.scoreboard.link_rose(self.port, self.harness.cycle)

    def drop_link(self, strict=False):
        # The switch cuts a TLP that is open when the link falls, so expect none of it
        if self.current is not None:
            self.harness.scoreboard.withdraw(self.current.entries)
            self.current = None
        self.link_up_in.value = 0
        self.link_up = False
        self.harness.model.link_up[self.port] = False
        self.harness.scoreboard.link_down(self.port, strict=strict)
        for releases in self.releases:
            releases.clear()
        self.log.info("port %d: link down", self.port)

    # Per-cycle drive, after the rising edge
    def drive(self, cycle):
        if self.hot_reset_seen and (self.link_up or self.pending_up):
            self._hot_reset_down(cycle)
        if self.pending_up:
            self._raise_link()
        if self.rate is not None:
            self.tokens = min(self.tokens + self.rate, 1024.0)
        beat = self._next_beat(cycle) if self.link_up else None
        if beat is None:
            if self.driven_valid:
                self.rx_valid.value = 0
                self.driven_valid = 0
        else:
            data, sop, eop, eop_dw = beat
            self.rx_valid.value = 1
            self.rx_data.value = data
            self.rx_sop.value = sop
            self.rx_eop.value = eop
            self.rx_eop_dw.value = eop_dw
            self.driven_valid = 1

        # Partner side: credit returns and ready
        changed = False
        for releases in self.releases:
            while releases and releases[0][0] <= cycle:
                _, hdr, dat, vc, count = releases[0]
                if self.hold[hdr] or (count and self.hold[dat]):
                    break
                releases.popleft()
                self.partner_limit[hdr][vc] = (self.partner_limit[hdr][vc] + 1) % 256
                self.partner_limit[dat][vc] = (self.partner_limit[dat][vc] + count) % 4096
                self.limit_in[hdr][vc].value = self.partner_limit[hdr][vc]
                if count:
                    self.limit_in[dat][vc].value = self.partner_limit[dat][vc]
                changed = True
        if changed:
            self._update_starved()
        ready = 1 if self.ready_chance >= 1.0 else int(self.rng.random() < self.ready_chance)
        if ready != self.ready:
            self.tx_ready.value = ready
            self.ready = ready
        self._count_withheld(ready)
        return changed

    def _count_withheld(self, ready):
        """Count the cycles in which the TLP at the head of each output queue lacks link credits.

        The ports do not show which TLP heads an output queue, and the order between ingress
        ports is free, so a cycle counts when any TLP that may be at the head lacks its credits
        (the scoreboard's head_lacks). Non-posted requests and completions also wait for the
        posted TLPs ahead of them, so they count the cycles in which the posted head of their
        VC is withheld as well.
        """
        if not ready:
            for counts in self.withheld:
                for cls in range(3):
                    counts[cls] += 1
            return
        if not self.starved:
            return
        head_lacks = self.harness.scoreboard.head_lacks
        for vc in range(2):
            counts = self.withheld[vc]
            posted = False
            for cls in range(3):
                if not self._short(vc, cls):
                    continue
                if not head_lacks(self.port, vc, cls, lambda entry, vc=vc, cls=cls: self._lacks(entry, vc, cls)):
                    continue
                counts[cls] += 1
                if cls == 0:
                    posted = True
            if posted:
                counts[1] += 1
                counts[2] += 1

    def _short(self, vc, cls):
        """True when the partner lacks a header credit, or the data credits of a largest TLP."""
        hdr, dat = type_names(cls)
        for ctype, need in ((hdr, 1), (dat, MAX_PAYLOAD_CREDITS)):
            if self.partner_infinite[ctype] >> vc & 1:
                continue
            if (self.partner_limit[ctype][vc] - self.partner_received[ctype][vc]) % (1 << field_bits(ctype)) < need:
                return True
        return False

    def _lacks(self, entry, vc, cls):
        hdr, dat = type_names(cls)
        for ctype, need in ((hdr, 1), (dat, entry.header.data_credits)):
            if not need or self.partner_infinite[ctype] >> vc & 1:
                continue
            bits = field_bits(ctype)
            if (self.partner_limit[ctype][vc] - self.partner_received[ctype][vc]) % (1 << bits) < need:
                return True
        return False

    def _hot_reset_down(self, cycle):
        """Take the link down on a hot reset, as a peer switch's port does, and keep what was not sent.

        A TLP cut by the fall is sent again in full once the link is back.
        """
        self.hot_reset_seen = False
        self.hot_reset_count += 1
        if self.current is not None:
            item = self.current
            self.harness.scoreboard.unsend(self.port, item.raw, item.route, item.entries)
            item.in_reset = False
            item.entries = []
            self.queue.appendleft(item)
            self.current = None
        self.pending_up = False
        self.link_up_in.value = 0
        self.link_up = False
        self.blocked = None
        self.harness.model.link_up[self.port] = False
        self.reassembler.reset()
        for releases in self.releases:
            releases.clear()
        self.log.info("port %d: hot reset seen at cycle %d, link down, %d TLPs kept", self.port, cycle,
                      len(self.queue))
        import cocotb
        cocotb.start_soon(self.start_link())

    def _next_beat(self, cycle):
        if self.gap_chance and self.rng.random() < self.gap_chance:
            return None
        data = sop = eop = eop_dw = 0
        used = False
        for seg in range(2):
            if self.current is None:
                item = self._start(cycle)
                if item is None:
                    break
                sop |= 1 << seg
            item = self.current
            if self.harness.core_ignores(cycle):
                item.in_reset = True
            data |= item.segments[self.current_index] << (SEG_BITS * seg)
            used = True
            self.current_index += 1
            if self.current_index == len(item.segments):
                if not item.drop_end:
                    eop |= 1 << seg
                    eop_dw |= last_dword(item.raw) << (4 * seg)
                self.current = None
                if item.in_reset:
                    self.harness.scoreboard.ignored(self.port, item.raw, item.route, item.entries)
                self.harness.scoreboard.accepted(item.entries, cycle)
                self.sent_tlps += 1
                self.sent_bytes += len(item.raw)
                if item.on_sent:
                    item.on_sent(item, cycle)
        return (data, sop, eop, eop_dw) if used else None

    def _start(self, cycle):
        if not self.queue or self.paused:
            return None
        item = self.queue[0]
        if self.rate is not None and self.tokens < 0:
            return None
        hdr, dat = type_names(item.cls)
        vc = item.vc
        header_room = may_send(self.limits[hdr][vc], self.consumed[hdr][vc], 1, 8)
        data_room = may_send(self.limits[dat][vc], self.consumed[dat][vc], item.data_credits, 12)
        if not header_room:
            self.harness.cover(f"ingress_{hdr}_vc{vc}_exhausted")
        if not data_room:
            self.harness.cover(f"ingress_{dat}_vc{vc}_exhausted")
        if not item.ignore_credits and not (header_room and data_room):
            self.blocked = (hdr, dat, vc)
            return None
        self.blocked = None
        self.consumed[hdr][vc] = (self.consumed[hdr][vc] + 1) % 256
        self.consumed[dat][vc] = (self.consumed[dat][vc] + item.data_credits) % 4096
        if self.rate is not None:
            self.tokens -= len(item.raw) + 8
        self.queue.popleft()
        self.current = item
        self.current_index = 0
        item.first_cycle = cycle
        item.route, item.entries = self.harness.scoreboard.sent(self.port, item.raw, cycle,
                                                                ended=not item.drop_end)
        return item

    # Per-cycle sample, in the read-only phase
    def sample(self, cycle):
        if self.follow_hot_reset and (self.link_up or self.pending_up) and value_of(self.hot_reset):
            self.hot_reset_seen = True
        if self.resample:
            self.resample -= 1
            for t in TYPES:
                for vc in range(2):
                    self.limits[t][vc] = value_of(self.fc_out[t][vc])
        if self.blocked is not None:
            hdr, dat, vc = self.blocked
            self.limits[hdr][vc] = value_of(self.fc_out[hdr][vc])
            self.limits[dat][vc] = value_of(self.fc_out[dat][vc])
        if not value_of(self.tx_valid):
            return

        # Check that no beat is presented while DL_Up is low
        if not value_of(self.link_up_in):
            self.beats_while_down += 1
            self.harness.fail(f"port {self.port} cycle {cycle}: o_tx_valid high while i_link_up is low"
                              f"{' and i_tx_ready high' if self.ready else ''}")
            return
        if not self.ready or not self.link_up:
            return
        done = self.reassembler.beat(value_of(self.tx_data), value_of(self.tx_sop),
                                     value_of(self.tx_eop), value_of(self.tx_eop_dw), cycle)
        for raw, first_cycle in done:
            self._received(raw, first_cycle, cycle)

    def _received(self, raw, first_cycle, cycle):
        h = T.parse(raw)
        vc = self.harness.model.vc_of(h.tc)
        hdr, dat = type_names(h.cls)

        # Check the switch against the limits given to it
        for ctype, count in ((hdr, 1), (dat, h.data_credits)):
            if not count:
                continue
            self.partner_received[ctype][vc] = (self.partner_received[ctype][vc] + count) % (1 << field_bits(ctype))
            if not self.partner_infinite[ctype] >> vc & 1 and \
                    not within_limit(self.partner_limit[ctype][vc], self.partner_received[ctype][vc], field_bits(ctype)):
                self.harness.fail(f"port {self.port} cycle {cycle}: {ctype} credits of VC{vc} overrun "
                                  f"(limit {self.partner_limit[ctype][vc]}, used {self.partner_received[ctype][vc]})")
        self._update_starved()
        self.releases[h.cls].append((cycle + self.release_delay, hdr, dat, vc, h.data_credits))
        self.received_tlps += 1
        self.received_bytes += len(raw)
        self.first_beats.append((first_cycle, raw))
        if len(self.first_beats) > 64:
            self.first_beats.pop(0)
        self.harness.scoreboard.received(self.port, raw, first_cycle)
        if self.on_receive:
            self.on_receive(raw, first_cycle)

    def throttle(self, headers=2, data=64):
        """Start the link with small limits so that a hold stops the switch quickly."""
        for t in self.partner_init:
            self.partner_init[t] = headers if t.endswith("h") else data

    def set_hold(self, types, held):
        for t in types:
            self.hold[t] = held

    def grant(self, ctype, vc, count):
        """Return extra credits of one type to the switch."""
        mask = (1 << field_bits(ctype)) - 1
        self.partner_limit[ctype][vc] = (self.partner_limit[ctype][vc] + count) & mask
        self.limit_in[ctype][vc].value = self.partner_limit[ctype][vc]
        self._update_starved()
