"""Congestion unit tests against a cycle model written from its specification."""
import os
import random

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, ReadOnly, RisingEdge

PORTS = 16
PLANES = 4
VCS = 2
TARGETS = 8
DEPTH_W = 10
WAIT_W = 5
VENDOR = 0x1D5E
NOTICE_FORMAT = 0x1
ROLE_DOWN, ROLE_UP, ROLE_ISW = 0, 1, 2
ROUTE_ID, ROUTE_LOCAL = 0b010, 0b100


def next_state(state, level, threshold, hysteresis):
    if threshold == 0:
        return False
    if not state:
        return level >= threshold
    return not (level == 0 or level + hysteresis < threshold)


def notice_level(depth):
    return min(depth >> 3, 127)


def notice_data(target, egress, vc, hold, vendor, level=0, requester=0, route=ROUTE_ID):
    dw0 = (0b001 << 29) | (0b10 << 27) | (route << 24)
    dw1 = (requester << 16) | 0x7F
    dw2 = (target << 16) | vendor
    dw3 = (NOTICE_FORMAT << 28) | (egress << 24) | (vc << 23) | (level << 16) | hold
    return dw0 | (dw1 << 32) | (dw2 << 64) | (dw3 << 96)


def peer_accepted(notice, cfg):
    """A notice is ours when routed by ID, or locally on an inter-switch port, with our vendor and format."""
    port, data = notice
    if data >> 29 & 0b111 != 0b001 or data >> 27 & 0b11 != 0b10:
        return False
    route = data >> 24 & 0b111
    if route == ROUTE_LOCAL:
        routed = cfg["roles"][port] == ROLE_ISW
    else:
        routed = route == ROUTE_ID
    return routed and data >> 64 & 0xFFFF == cfg["vendor"] and data >> 124 & 0xF == NOTICE_FORMAT


class CongModel:
    """Registers of the unit as its specification describes them."""

    def __init__(self):
        self.depth = [[0] * VCS for _ in range(PORTS)]
        self.depth_in = [[0] * VCS for _ in range(PORTS)]
        self.hot = [[False] * VCS for _ in range(PORTS)]
        self.flag = [[False] * PORTS for _ in range(PLANES)]
        self.sample = [None] * PORTS
        self.chosen = None
        self.mask = (1 << PORTS) - 1
        self.targets = [None] * TARGETS
        self.ages = [0] * TARGETS
        self.next_target = 0
        self.global_wait = 0
        self.out = [None] * PORTS
        self.peer_hold = [0] * PORTS
        self.peer_event = [False] * PORTS
        self.sent = 0
        self.toggles = 0

    def arbitrate(self, req):
        masked = req & self.mask
        pick = masked if masked else req
        if not pick:
            return None
        idx = (pick & -pick).bit_length() - 1
        self.mask = ((1 << PORTS) - 1) if idx == PORTS - 1 else \
            (((1 << PORTS) - 1) & ~((1 << (idx + 1)) - 1))
        return idx

    def step(self, cfg, reseq, tx, samples, waiting, ready, notice):
        """Advance one clock edge from the inputs of the cycle."""
        candidates = 0
        for e in range(PORTS):
            smp = self.sample[e]
            if smp and (self.hot[e][smp[1]] or self.peer_hold[e]):
                candidates |= 1 << e
        idx = self.arbitrate(candidates)
        send = None
        if self.chosen is not None:
            egress, (src, vc, rid), level = self.chosen
            recent = any(self.targets[t] == rid and self.ages[t] for t in range(TARGETS))
            if not recent and self.global_wait == 0 and self.out[src] is None:
                send = (src, notice_data(rid, egress, vc, cfg["interval"], cfg["vendor"], level,
                                         cfg["ids"][src]), rid)
        self.chosen = None
        if idx is not None:
            level = notice_level(self.depth[idx][self.sample[idx][1]])
            self.chosen = (idx, self.sample[idx], level)
        # Clock edge
        for t in range(TARGETS):
            if self.ages[t]:
                self.ages[t] -= 1
        if self.global_wait:
            self.global_wait -= 1
        for p in range(PORTS):
            if ready[p]:
                self.out[p] = None
        if send:
            src, data, rid = send
            self.global_wait = cfg["global"]
            self.targets[self.next_target] = rid
            self.ages[self.next_target] = cfg["interval"]
            self.next_target = (self.next_target + 1) % TARGETS
            self.out[src] = data
            self.sent += 1
        for e in range(PORTS):
            for v in range(VCS):
                hot = next_state(self.hot[e][v], self.depth[e][v], cfg["threshold"],
                                 cfg["hysteresis"])
                self.toggles += hot != self.hot[e][v]
                self.hot[e][v] = hot
        for k in range(PLANES):
            for e in range(PORTS):
                self.flag[k][e] = next_state(self.flag[k][e], waiting[k][e], cfg["flag"],
                                             cfg["flag_hys"])
        # Both depths pass an input register before they are added
        self.depth = self.depth_in
        self.depth_in = [[reseq[e][v] + tx[e][v] for v in range(VCS)] for e in range(PORTS)]
        # Requests that carry one of the switch's own bridge IDs are never sampled
        self.sample = [s if s and s[2] not in cfg["ids"] else None for s in samples]
        ours = notice is not None and peer_accepted(notice, cfg)
        for p in range(PORTS):
            hit = ours and notice[0] == p
            self.peer_event[p] = hit
            if hit:
                self.peer_hold[p] = notice[1] >> 96 & 0xFFFF
            elif self.peer_hold[p]:
                self.peer_hold[p] -= 1


def pack(values, width):
    out = 0
    for i, value in enumerate(values):
        out |= value << (width * i)
    return out


class Bench:
    def __init__(self, dut, seed):
        self.dut = dut
        self.rng = random.Random(seed)
        self.model = CongModel()
        self.cfg = {"threshold": 100, "hysteresis": 20, "flag": 6, "flag_hys": 2, "interval": 0,
                    "global": 0, "vendor": VENDOR,
                    "roles": [ROLE_UP] + [self.rng.choice((ROLE_DOWN, ROLE_ISW)) for _ in range(PORTS - 1)],
                    "ids": [self.rng.getrandbits(16) for _ in range(PORTS)]}
        self.reseq = [[0] * VCS for _ in range(PORTS)]
        self.tx = [[0] * VCS for _ in range(PORTS)]
        self.waiting = [[0] * PORTS for _ in range(PLANES)]
        self.notices = 0
        self.cycle = 0

    async def reset(self):
        dut = self.dut
        await RisingEdge(dut.i_clk)
        dut.i_rst_n.value = 0
        self.drive([None] * PORTS, [1] * PORTS, None)
        for _ in range(3):
            await FallingEdge(dut.i_clk)
        dut.i_rst_n.value = 1
        self.model = CongModel()
        self.model.step(self.cfg, self.reseq, self.tx, [None] * PORTS, self.waiting, [1] * PORTS,
                        None)

    def drive(self, samples, ready, notice):
        dut = self.dut
        cfg = self.cfg
        dut.i_cong_threshold.value = cfg["threshold"]
        dut.i_cong_hysteresis.value = cfg["hysteresis"]
        dut.i_flag_threshold.value = cfg["flag"]
        dut.i_flag_hysteresis.value = cfg["flag_hys"]
        dut.i_notice_interval.value = cfg["interval"]
        dut.i_notice_global_interval.value = cfg["global"]
        dut.i_notice_vendor_id.value = cfg["vendor"]
        dut.i_role.value = pack(cfg["roles"], 2)
        dut.i_bridge_id.value = pack(cfg["ids"], 16)
        dut.i_reseq_depth.value = pack([d for row in self.reseq for d in row], DEPTH_W)
        dut.i_tx_depth.value = pack([d for row in self.tx for d in row], DEPTH_W)
        dut.i_waiting.value = pack([w for row in self.waiting for w in row], WAIT_W)
        dut.i_sample_valid.value = pack([int(s is not None) for s in samples], 1)
        dut.i_sample_src.value = pack([s[0] if s else 0 for s in samples], 4)
        dut.i_sample_vc.value = pack([s[1] if s else 0 for s in samples], 1)
        dut.i_sample_rid.value = pack([s[2] if s else 0 for s in samples], 16)
        dut.i_local_ready.value = pack(ready, 1)
        dut.i_notice_valid.value = int(notice is not None)
        dut.i_notice_port.value = notice[0] if notice else 0
        dut.i_notice_data.value = notice[1] if notice else 0

    async def step(self, samples, ready, notice=None):
        dut = self.dut
        await FallingEdge(dut.i_clk)
        self.cycle += 1
        self.drive(samples, ready, notice)
        await ReadOnly()
        model = self.model
        flags = int(dut.o_congested.value)
        for k in range(PLANES):
            for e in range(PORTS):
                got = (flags >> (k * PORTS + e)) & 1
                assert got == model.flag[k][e], f"cycle {self.cycle}: flag of plane {k} toward {e}"
        valid = int(dut.o_local_valid.value)
        data_bits = str(dut.o_local_data.value)
        for p in range(PORTS):
            got = (valid >> p) & 1
            want = model.out[p]
            assert got == (want is not None), f"cycle {self.cycle}: notice valid at port {p}"
            if got:
                top = len(data_bits) - 256 * p
                target = int(data_bits[top - 128:top], 2) >> 80 & 0xFFFF
                assert target not in self.cfg["ids"], \
                    f"cycle {self.cycle}: notice at port {p} addressed to bridge {target:04x}"
            if want is not None:
                top = len(data_bits) - 256 * p
                assert int(data_bits[top - 128:top], 2) == want, \
                    f"cycle {self.cycle}: notice contents at port {p}"
                assert (int(dut.o_local_dwords.value) >> (4 * p)) & 0xF == 4
                if ready[p]:
                    self.notices += 1
        events = int(dut.o_notice_event.value)
        for p in range(PORTS):
            assert ((events >> p) & 1) == model.peer_event[p], f"cycle {self.cycle}: peer event {p}"
        model.step(self.cfg, self.reseq, self.tx, samples, self.waiting, ready, notice)

    def random_samples(self, prob, rids):
        out = []
        for _ in range(PORTS):
            if self.rng.random() < prob:
                out.append((self.rng.randrange(PORTS), self.rng.randrange(VCS), self.rng.choice(rids)))
            else:
                out.append(None)
        return out


async def start(dut):
    dut.i_rst_n.value = 0
    cocotb.start_soon(Clock(dut.i_clk, 2500, unit="ps").start())
    bench = Bench(dut, int(cocotb.RANDOM_SEED))
    await bench.reset()
    return bench


def check_assertions():
    """Fail on any design assertion reported in the simulator log so far."""
    results = os.environ.get("COCOTB_RESULTS_FILE")
    log = os.path.join(os.path.dirname(results), "sim.log") if results else ""
    if not log or not os.path.exists(log):
        return
    with open(log, errors="replace") as handle:
        failures = sum(1 for line in handle if "ProcAssertFail" in line or "Assertion failed" in line)
    assert failures == 0, "a design assertion failed, see the simulator log"


def walk(rng, value, top, step):
    return max(0, min(top, value + rng.randint(-step, step)))


@cocotb.test()
async def thresholds_and_hysteresis(dut):
    """Depths and backlogs wander across their thresholds; hot queues turn samples into notices."""
    b = await start(dut)
    rng = b.rng
    rids = [rng.getrandbits(16) for _ in range(40)]
    for cycle in range(3000):
        if cycle == 1500:
            dut._log.info("cycle %d: %d notices so far; reset in mid-traffic", cycle, b.notices)
            await b.reset()
            b.cfg.update(threshold=60, hysteresis=0, flag=3, flag_hys=3)
        for e in range(PORTS):
            for v in range(VCS):
                b.reseq[e][v] = walk(rng, b.reseq[e][v], 120, 6)
                b.tx[e][v] = walk(rng, b.tx[e][v], 60, 4) if e % 3 else 0
        for k in range(PLANES):
            for e in range(PORTS):
                b.waiting[k][e] = walk(rng, b.waiting[k][e], 15, 2)
        ready = [int(rng.random() < 0.7) for _ in range(PORTS)]
        await b.step(b.random_samples(0.3, rids), ready)
    dut._log.info("%d notices checked over 3000 cycles, %d queue state changes after the reset",
                  b.notices, b.model.toggles)
    assert b.notices > 100
    check_assertions()


@cocotb.test()
async def threshold_zero_disables(dut):
    """A zero threshold keeps every queue cool and every flag clear."""
    b = await start(dut)
    b.cfg.update(threshold=0, flag=0)
    for e in range(PORTS):
        b.reseq[e] = [500, 500]
    b.waiting = [[31] * PORTS for _ in range(PLANES)]
    for _ in range(200):
        await b.step(b.random_samples(0.5, [1, 2, 3]), [1] * PORTS)
    assert b.notices == 0
    dut._log.info("no notice and no flag with zero thresholds")
    check_assertions()


@cocotb.test()
async def rate_limits(dut):
    """Per-requester and global intervals space the notices."""
    b = await start(dut)
    rng = b.rng
    b.cfg.update(threshold=10, hysteresis=2, interval=40, **{"global": 6})
    for e in range(PORTS):
        b.reseq[e] = [50, 50]
    rids = [0x100 + i for i in range(12)]
    for _ in range(2000):
        await b.step(b.random_samples(0.4, rids), [int(rng.random() < 0.8) for _ in range(PORTS)])
    dut._log.info("%d notices in 2000 cycles with a 40-cycle requester and 6-cycle global interval",
                  b.notices)
    assert 100 < b.notices <= 2000 // 7 + 1
    check_assertions()


@cocotb.test()
async def crossing_to_notice(dut):
    """A notice is ready within a few cycles of the crossing when a request arrives."""
    b = await start(dut)
    for _ in range(10):
        await b.step([None] * PORTS, [0] * PORTS)
    b.reseq[5][1] = 150
    waited = None
    for cycle in range(20):
        samples = [None] * PORTS
        samples[5] = (9, 1, 0xBEEF)
        await b.step(samples, [0] * PORTS)
        if int(b.dut.o_local_valid.value) >> 9 & 1:
            waited = cycle
            break
    dut._log.info("notice at port 9 ready %s cycles after the depth crossed", waited)
    assert waited is not None and waited <= 5
    check_assertions()


@cocotb.test()
async def peer_notice(dut):
    """A peer notice raises the port event and makes the port count as congested for its hold time."""
    b = await start(dut)
    b.cfg.update(threshold=400)
    hold = 60
    payload = notice_data(0x0102, 3, 0, hold, VENDOR)
    await b.step([None] * PORTS, [1] * PORTS, notice=(7, payload))
    await b.step([None] * PORTS, [1] * PORTS, notice=(8, notice_data(1, 1, 0, 5, VENDOR ^ 1)))
    for _ in range(hold + 20):
        samples = [None] * PORTS
        samples[7] = (2, 0, 0x4444)
        await b.step(samples, [1] * PORTS)
    dut._log.info("%d notices sent toward requesters of the reported port", b.notices)
    assert b.notices >= 1
    check_assertions()


@cocotb.test()
async def peer_routing(dut):
    """Notices are terminated when routed by ID, or locally on an inter-switch port only."""
    b = await start(dut)
    b.cfg.update(threshold=400, interval=0, roles=[ROLE_UP, ROLE_DOWN, ROLE_ISW] + [ROLE_DOWN] * (PORTS - 3))
    hold = 30
    cases = [
        ("ID-routed on a downstream port", 1, ROUTE_ID, VENDOR, True),
        ("local on an inter-switch port", 2, ROUTE_LOCAL, VENDOR, True),
        ("local on a downstream port", 1, ROUTE_LOCAL, VENDOR, False),
        ("local on the upstream port", 0, ROUTE_LOCAL, VENDOR, False),
        ("ID-routed with a foreign vendor ID", 2, ROUTE_ID, VENDOR ^ 0x100, False),
        ("routed to the root", 2, 0b000, VENDOR, False),
    ]
    for label, port, route, vendor, expect in cases:
        payload = notice_data(0x0A0B, 5, 1, hold, vendor, level=17, requester=0x0300, route=route)
        await b.step([None] * PORTS, [1] * PORTS, notice=(port, payload))
        await b.step([None] * PORTS, [1] * PORTS)
        seen = (int(dut.o_notice_event.value) >> port) & 1
        sent = b.notices
        for _ in range(hold + 10):
            samples = [None] * PORTS
            samples[port] = (6, 0, 0x2222)
            await b.step(samples, [1] * PORTS)
        told = b.notices - sent
        dut._log.info("peer notice %s: event %d, %d notices to requesters sending to port %d",
                      label, seen, told, port)
        assert seen == int(expect), f"{label}: event {seen}"
        assert (told > 0) == expect, f"{label}: {told} notices"
    check_assertions()


@cocotb.test()
async def notice_contents(dut):
    """Requester ID of the bridge the notice leaves by, destination, vendor, level and hold."""
    b = await start(dut)
    b.cfg.update(threshold=64, hysteresis=8, interval=300, **{"global": 0})
    b.cfg["ids"] = [(0x41 << 8) if p == 0 else (0x42 << 8) | (p << 3) for p in range(PORTS)]
    for depth, src in ((70, 0), (300, 3), (1000, 12), (1023 + 500, 7)):
        for e in range(PORTS):
            b.reseq[e] = [0, 0]
            b.tx[e] = [0, 0]
        b.reseq[9][1] = min(depth, 1023)
        b.tx[9][1] = max(0, depth - 1023)
        for _ in range(4):
            await b.step([None] * PORTS, [0] * PORTS)
        samples = [None] * PORTS
        samples[9] = (src, 1, 0x1000 + depth)
        got = None
        for _ in range(8):
            await b.step(samples, [0] * PORTS)
            samples = [None] * PORTS
            if int(dut.o_local_valid.value) >> src & 1:
                data_bits = str(dut.o_local_data.value)
                top = len(data_bits) - 256 * src
                got = int(data_bits[top - 128:top], 2)
                break
        assert got is not None, f"no notice for depth {depth}"
        dut._log.info("depth %d from port %d: requester %04x, destination %04x, dword 3 %08x",
                      depth, src, got >> 48 & 0xFFFF, got >> 80 & 0xFFFF, got >> 96)
        assert got >> 48 & 0xFFFF == b.cfg["ids"][src]
        assert got >> 80 & 0xFFFF == 0x1000 + depth
        assert got >> 112 & 0x7F == min(depth >> 3, 127)
        await b.step([None] * PORTS, [1] * PORTS)
    check_assertions()


def bridge_ids(captured_bus, secondary_bus, upstream=0):
    """Upstream bridge at its captured bus, downstream bridge d at (secondary bus, d, 0)."""
    return [(captured_bus << 8) if p == upstream else (secondary_bus << 8) | (p << 3)
            for p in range(PORTS)]


def ready_port(dut):
    valid = int(dut.o_local_valid.value)
    return [p for p in range(PORTS) if valid >> p & 1]


@cocotb.test()
async def own_requests_not_sampled(dut):
    """Requests carrying a bridge ID of the switch start no notice, take no turn and fill no table slot."""
    b = await start(dut)
    b.cfg.update(threshold=4, hysteresis=0, interval=0, roles=[ROLE_UP] + [ROLE_DOWN] * (PORTS - 1),
                 ids=bridge_ids(1, 2), **{"global": 0})
    for e in range(PORTS):
        b.reseq[e] = [50, 50]
    for _ in range(4):
        await b.step([None] * PORTS, [1] * PORTS)

    # Send the Deassert_INTx of bridge 1 toward the hot upstream queue
    for _ in range(40):
        samples = [None] * PORTS
        samples[0] = (1, 0, 0x0208)
        await b.step(samples, [1] * PORTS)
    dut._log.info("%d notices for 40 requests from bridge 1", b.notices)
    assert b.notices == 0

    # Offer every bridge ID on eight egresses beside one outside requester
    b.cfg.update(interval=200, **{"global": 20})
    for _ in range(4):
        await b.step([None] * PORTS, [1] * PORTS)
    waited = None
    for cycle in range(12):
        samples = [(b.rng.randrange(PORTS), 0, b.rng.choice(b.cfg["ids"])) for _ in range(8)]
        samples += [None] * (PORTS - 8)
        samples[9] = (4, 0, 0x0A00)
        await b.step(samples, [0] * PORTS)
        if 4 in ready_port(dut):
            waited = cycle
            break
    dut._log.info("outside requester's notice ready %s cycles after its first request", waited)
    assert waited is not None and waited <= 3
    await b.step([None] * PORTS, [1] * PORTS)

    # Offer eight bridge IDs, then the same outside requester within its interval
    b.cfg["global"] = 0
    sent = b.notices
    for p in range(8):
        samples = [None] * PORTS
        samples[p] = (p, 1, b.cfg["ids"][p + 1])
        await b.step(samples, [1] * PORTS)
    for _ in range(10):
        samples = [None] * PORTS
        samples[9] = (4, 0, 0x0A00)
        await b.step(samples, [1] * PORTS)
    dut._log.info("%d notices after eight bridge requests and a repeat within the interval",
                  b.notices - sent)
    assert b.notices == sent

    # Mark port 3 congested by a peer and send a bridge request to it
    b.cfg.update(threshold=400, interval=0)
    await b.step([None] * PORTS, [1] * PORTS, notice=(3, notice_data(0x0100, 2, 0, 40, VENDOR)))
    for _ in range(30):
        samples = [None] * PORTS
        samples[3] = (5, 0, 0x0228)
        await b.step(samples, [1] * PORTS)
    dut._log.info("%d notices for bridge 5 sending to port 3 while a peer marks it congested",
                  b.notices - sent)
    assert b.notices == sent

    # Move the secondary bus, so the old bridge 1 ID belongs to an outside requester
    b.cfg.update(threshold=4, ids=bridge_ids(1, 5))
    for _ in range(10):
        samples = [None] * PORTS
        samples[0] = (1, 0, 0x0508)
        samples[2] = (6, 1, 0x0208)
        await b.step(samples, [1] * PORTS)
    dut._log.info("%d notices after the bus change, all to the old ID", b.notices - sent)
    assert b.notices > sent
    check_assertions()
