"""Traffic, reservation protocol and release-rule model for the reorder buffer."""

import collections
import os
import random
import re

from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, ReadOnly, RisingEdge, Timer

SEQ_MOD = 4096
WINDOW = 64
FLOOR = 16
CELLS = 512
BANK_DEPTH = 64
BANKS = 8
SLOT_W = 9
SHARED = 256
PLANE_CREDITS = 5

# Longest test, about 7,500 cycles, with room to spare
CYCLE_LIMIT = 100_000
NUM_VCS = 2
NUM_CLASSES = 3
LANES = 4
DEPTH_W = 10
P, NP, CPL = 0, 1, 2
CLASS_NAMES = {P: "P", NP: "NP", CPL: "CPL"}

REQ_W = 21
RSP_W = 18
META_W = 49
CELL_W = 308
SAMPLE_W = 22


def sizes(num_ports):
    """Shared pool as the specification gives it, and the most that one (VC, class) can hold
    of it under the dynamic threshold, for every class alike."""
    spare = CELLS - num_ports * FLOOR
    shared = min(spare, SHARED)
    return shared, shared // 2, shared // 2


def threshold_fill(free, ncells):
    """Cells that one (VC, class) holding none takes from `free` shared cells with TLPs of
    `ncells`, when nothing is returned: each grant of n needs held + n <= free - n."""
    held = 0
    while held + ncells <= free - held - ncells:
        held += ncells
    return held


def read_int(signal):
    """Read a vector, taking unknown bits as zero."""
    value = signal.value
    try:
        return value.to_unsigned()
    except ValueError:
        text = str(value).lower().translate(str.maketrans("xzuwl-h", "0000001"))
        return int(text, 2)


def field(value, lsb, width):
    return (value >> lsb) & ((1 << width) - 1)


def pack_req(vc, cls, seq, ncells, retry):
    return (1 << 20) | (vc << 19) | (cls << 17) | ((seq % SEQ_MOD) << 5) | (ncells << 1) | retry


def unpack_rsp(value):
    return {
        "valid": field(value, 17, 1),
        "grant": field(value, 16, 1),
        "pool": field(value, 15, 1),
        "vc": field(value, 14, 1),
        "cls": field(value, 12, 2),
        "seq": field(value, 0, 12),
    }


def pack_meta(src, dst, vc, cls, seq, barrier, ro, ido, pool, ncells, dwords):
    return ((src << 45) | (dst << 41) | (vc << 40) | (cls << 38) | ((seq % SEQ_MOD) << 26)
            | ((barrier % SEQ_MOD) << 14) | (ro << 13) | (ido << 12) | (pool << 11)
            | (ncells << 7) | dwords)


def unpack_meta(value):
    return {
        "src": field(value, 45, 4),
        "dst": field(value, 41, 4),
        "vc": field(value, 40, 1),
        "cls": field(value, 38, 2),
        "seq": field(value, 26, 12),
        "barrier": field(value, 14, 12),
        "ro": field(value, 13, 1),
        "ido": field(value, 12, 1),
        "pool": field(value, 11, 1),
        "ncells": field(value, 7, 4),
        "dwords": field(value, 0, 7),
    }


def rid_hash(rid):
    return ((rid & 7) ^ ((rid >> 3) & 7) ^ ((rid >> 6) & 7) ^ ((rid >> 9) & 7)
            ^ ((rid >> 12) & 7) ^ ((rid >> 15) & 1))


def mix64(key):
    key = (key * 0x9E3779B97F4A7C15) & ((1 << 64) - 1)
    key ^= key >> 29
    key = (key * 0xBF58476D1CE4E5B9) & ((1 << 64) - 1)
    key ^= key >> 32
    return key


class Tlp:
    """One TLP of a stream, numbered by its absolute index in the stream."""

    def __init__(self, src, vc, cls, index, ncells, ro=0, ido=0, rid=0, epoch=0):
        self.src = src
        self.vc = vc
        self.cls = cls
        self.index = index
        self.ncells = ncells
        self.ro = ro
        self.ido = ido
        self.rid = rid
        self.epoch = epoch
        self.arrival_barrier = 0
        self.barrier = 0
        self.id_barrier = 0
        self.pool = 0
        self.plane = None
        self.granted_at = None
        self.released_at = None
        self.last_in = None
        self.first_out = None

    @property
    def seq(self):
        return self.index % SEQ_MOD

    @property
    def key(self):
        return (self.src, self.vc, self.cls, self.index)

    def barrier_field(self):
        if self.cls == P:
            return self.id_barrier if self.ido else 0
        return self.barrier

    def cell_data(self, cell):
        base = mix64((self.epoch << 48) ^ (self.src << 40) ^ (self.vc << 38) ^ (self.cls << 36)
                     ^ (self.index << 8) ^ cell)
        data = 0
        for part in range(4):
            data |= mix64(base + part) << (64 * part)
        if cell == 0:
            data &= ~(0xFFFF << 48)
            data |= self.rid << 48
        return data

    def __repr__(self):
        return f"{CLASS_NAMES[self.cls]}(src {self.src} vc {self.vc} idx {self.index})"


class Stream:
    """Ingress side of the reservation protocol for one stream."""

    def __init__(self, src, vc, cls):
        self.src = src
        self.vc = vc
        self.cls = cls
        self.tlps = []
        self.next_req = 0
        self.granted = 0
        self.outstanding = 0
        self.retry_pos = None
        self.backoff_until = 0


class Env:
    """Drives the unit and checks it against the release and reservation rules."""

    def __init__(self, dut, seed, num_ports=16, num_planes=4, port_id=5):
        self.dut = dut
        self.log = dut._log
        self.rng = random.Random(seed)
        self.num_ports = num_ports
        self.num_planes = num_planes
        self.port_id = port_id
        self.shared, self.cap, self.np_cap = sizes(num_ports)
        self.cycle = 0
        self.epoch = 0
        self.errors = []
        self.max_outstanding = 4
        self.backoff = (1, 8)
        self.plane_delay = (0, 6)
        self.gap_rate = 0.1
        self.plane_choice = None
        self.plane_stall = [0] * num_planes
        self.tx_cap = [[64] * NUM_CLASSES for _ in range(NUM_VCS)]
        self.tx_drain = [[4] * NUM_CLASSES for _ in range(NUM_VCS)]
        self.tx_ready_rate = 1.0
        self.tx_ready_burst = None
        self.credit_delay = [(0, 0)] * num_planes
        self.credit_hold = [0] * num_planes
        self.send_period = None
        self.request_log = []
        self.expect_rsp = {}
        self.assertions_at_start = self.design_assertions()
        self._clear_state()

    # State that a reset clears
    def _clear_state(self):
        self.streams = {}
        for src in range(self.num_ports):
            for vc in range(NUM_VCS):
                for cls in range(NUM_CLASSES):
                    self.streams[(src, vc, cls)] = Stream(src, vc, cls)
        self.posted_generated = collections.defaultdict(int)
        self.posted_granted = collections.defaultdict(int)
        self.last_by_hash = {}
        self.inflight_req = {}
        self.plane_queue = [collections.deque() for _ in range(self.num_planes)]
        self.plane_cur = [None] * self.num_planes
        self.credits = [PLANE_CREDITS] * self.num_planes
        self.credit_line = [collections.deque() for _ in range(self.num_planes)]
        self.pauses = 0
        self.tx_stalls = 0
        self.write_waits = 0
        self.reads_lost = 0
        self.min_free = CELLS
        self.meetings = 0
        self.held_cells = {}
        self.bank_held = [0] * BANKS
        self.tx_held = [[0] * NUM_CLASSES for _ in range(NUM_VCS)]
        self.rx_tlp = None
        self.released_posted = collections.defaultdict(set)
        self.frontier = collections.defaultdict(int)
        self.class_next = collections.defaultdict(int)
        self.live = {}
        self.delivered = 0
        self.released = 0
        self.cells_out = 0
        self.cells_in = 0
        self.granted_count = 0
        self.denies = 0
        self.in_cells = collections.deque()
        self.depth_in = [0, 0]
        self.depth_out = [0, 0]
        self.cells_in_hist = collections.deque([[0, 0], [0, 0]], maxlen=2)
        self.sample_hist = collections.deque([None, None], maxlen=2)
        self.floor_used = [0] * self.num_ports
        self.shared_used = 0
        self.class_used = [[0] * NUM_CLASSES for _ in range(NUM_VCS)]
        self.recent_returns = collections.deque()
        self.latency = []

    def error(self, text):
        self.log.error("cycle %d: %s", self.cycle, text)
        self.errors.append(text)

    # ------------------------------------------------------------------
    # Traffic
    def add_tlp(self, src, vc, cls, ncells, ro=0, ido=0, rid=None, plane=None):
        stream = self.streams[(src, vc, cls)]
        if rid is None:
            rid = (src << 8) | self.rng.randrange(256)
        tlp = Tlp(src, vc, cls, len(stream.tlps), ncells, ro, ido, rid, self.epoch)
        tlp.plane = plane
        domain = (src, vc)
        if cls == P:
            if ido:
                last = self.last_by_hash.get((src, vc, rid_hash(rid)))
                tlp.id_barrier = 0 if last is None else last + 1
            self.last_by_hash[(src, vc, rid_hash(rid))] = tlp.index
            self.posted_generated[domain] += 1
        else:
            tlp.arrival_barrier = self.posted_generated[domain]
        stream.tlps.append(tlp)
        return tlp

    def add_random(self, count, sources=None, classes=(P, NP, CPL), vcs=(0, 1),
                   ro_rate=0.0, ido_rate=0.0, max_cells=9):
        sources = list(range(self.num_ports)) if sources is None else sources
        for _ in range(count):
            src = self.rng.choice(sources)
            cls = self.rng.choice(classes)
            vc = self.rng.choice(vcs)
            ncells = self.rng.randint(1, max_cells)
            ro = int(self.rng.random() < ro_rate) if cls != NP else 0
            ido = int(self.rng.random() < ido_rate)
            rid = (src << 8) | self.rng.randrange(8)
            self.add_tlp(src, vc, cls, ncells, ro=ro, ido=ido, rid=rid)

    def total_tlps(self):
        return sum(len(s.tlps) for s in self.streams.values())

    # ------------------------------------------------------------------
    # Clock and reset
    async def start(self):
        Clock(self.dut.clk, 2.5, unit="ns").start()
        self.dut.rst_n.value = 0
        self.dut.resv_req.value = 0
        self.dut.cells.value = 0
        self.dut.tx_room.value = 0
        self.dut.tx_ready.value = 1
        for _ in range(4):
            await RisingEdge(self.dut.clk)
        await FallingEdge(self.dut.clk)
        self.dut.rst_n.value = 1

    async def reset(self, cycles=5):
        self.log.info("cycle %d: reset asserted with %d TLPs still in flight", self.cycle,
                      len(self.live) + sum(len(q) for q in self.plane_queue))
        self.dut.rst_n.value = 0
        self.dut.resv_req.value = 0
        self.dut.cells.value = 0
        for count in range(cycles):
            await FallingEdge(self.dut.clk)
            self.cycle += 1
            if count >= 1:
                tx = read_int(self.dut.tx_cells)
                rsp = read_int(self.dut.resv_rsp)
                for lane in range(LANES):
                    if field(tx, lane * CELL_W + CELL_W - 1, 1):
                        self.error("cell sent to the output queue during reset")
                for src in range(self.num_ports):
                    if field(rsp, src * RSP_W + RSP_W - 1, 1):
                        self.error("reservation answer during reset")
        self.epoch += 1
        self._clear_state()
        self.dut.rst_n.value = 1
        self.log.info("cycle %d: reset released", self.cycle)

    # ------------------------------------------------------------------
    # One cycle at the falling edge
    async def step(self, requests=True):
        await FallingEdge(self.dut.clk)
        self.cycle += 1
        if self.cycle > CYCLE_LIMIT:
            self.error(f"test still running after {CYCLE_LIMIT} cycles (watchdog)")
            raise AssertionError(f"cycle watchdog: {CYCLE_LIMIT} cycles")
        self._read_responses()
        self._check_depth_sample()
        room = self._room_now()
        self._read_credits()
        ready = self.rng.random() < self.tx_ready_rate
        if self.tx_ready_burst is not None:
            low, high = self.tx_ready_burst
            ready = self.cycle % (low + high) >= low
        self.dut.tx_ready.value = int(ready)
        if ready:
            self._read_tx()
        else:
            self.tx_stalls += 1
        self._drive_room(room)
        req_word = self._issue_requests() if requests else 0
        self.dut.resv_req.value = req_word
        self.dut.cells.value = self._drive_planes()

        # Read the probes once this cycle's inputs have settled, because an arriving cell can
        # be written in its arrival cycle
        await ReadOnly()
        waits = bin(read_int(self.dut.write_wait)).count("1")
        lost = bin(read_int(self.dut.read_lost)).count("1")
        self.write_waits += waits
        self.reads_lost += lost
        if waits and lost:
            self.meetings += 1
        self._track_cells()
        self.min_free = min(self.min_free, read_int(self.dut.free_cells))

        # Leave the read-only phase well before the rising edge, so that callers can drive
        await Timer(1, unit="ps")

    async def run(self, cycles, requests=True):
        for _ in range(cycles):
            await self.step(requests)

    async def park_in_half_the_banks(self, limit=3000):
        """Fill every source floor with 1-cell NP reads on VC 1, and the shared pool with 1-cell
        TLPs of posted VC 0, then the completion queues and posted VC 1, each (VC, class) up
        to its threshold in turn, behind closed output queues. The floor TLPs and the others are sent in alternate batches of one cell per
        plane, four cycles apart, so that the placement (most free cells first) puts the floors
        in one half of the banks and the rest in the other half. Posted VC 0 is the queue that
        the test opens afterwards, so its cells and all free cells are then in that half."""
        self.plane_stall = [CYCLE_LIMIT] * self.num_planes
        floors = []
        for src in range(self.num_ports):
            for _ in range(FLOOR):
                floors.append(self.add_tlp(src, 1, NP, 1))
        await self._run_until(lambda: all(t.granted_at is not None for t in floors), limit, "floors")
        # Fill the shared pool one (VC, class) after another, each to its threshold
        rest = []
        free = self.shared
        for vc, cls in ((0, P), (1, CPL), (0, CPL), (1, P)):
            count = threshold_fill(free, 1)
            free -= count
            batch = [self.add_tlp(index % self.num_ports, vc, cls, 1) for index in range(count)]
            await self._run_until(lambda: all(t.granted_at is not None for t in batch), limit,
                                  f"shared VC {vc} {CLASS_NAMES[cls]}")
            rest += batch

        # Send floor and other TLPs in alternate batches, each stream in order on its plane
        queued = sorted((t for q in self.plane_queue for _, t in q),
                        key=lambda t: (t.granted_at, t.src))
        lower = [t for t in queued if t.vc == 1 and t.cls == NP]
        upper = [t for t in queued if not (t.vc == 1 and t.cls == NP)]
        self.plane_queue = [collections.deque() for _ in range(self.num_planes)]
        for index in range(max(len(lower), len(upper))):
            for group in (lower, upper):
                if index < len(group):
                    tlp = group[index]
                    tlp.plane = index % self.num_planes
                    self.plane_queue[tlp.plane].append((0, tlp))
        self.send_period = 4
        self.plane_stall = [0] * self.num_planes
        await self._run_until(lambda: not any(self.plane_queue) and not any(self.plane_cur),
                              limit, "batches")
        self.send_period = None
        await self.run(8)
        self.log.info("parked %d cells, cells held per bank %s", len(self.held_cells),
                      self.bank_held)

    async def _run_until(self, condition, limit, label):
        start = self.cycle
        while not condition():
            if self.cycle - start > limit:
                self.error(f"{label}: not reached after {limit} cycles (watchdog)")
                raise AssertionError(f"{label}: not reached after {limit} cycles")
            await self.step()

    async def drain(self, limit, label):
        start = self.cycle
        while not self.done():
            if self.cycle - start > limit:
                self.error(f"{label}: {self.outstanding_text()} after {limit} cycles (watchdog)")
                return False
            await self.step()
        for _ in range(8):
            await self.step()
        self.log.info("%s: drained in %d cycles, %d TLPs released", label,
                      self.cycle - start, self.released)
        free = read_int(self.dut.free_cells)
        if self.held_cells or free != CELLS:
            self.error(f"{label}: {len(self.held_cells)} cells still held and {free} free after "
                       f"the drain, expected none held and {CELLS} free")
        return True

    def _track_cells(self):
        """Keep the testbench's own map of held cells from the write and free probes."""
        written = read_int(self.dut.cell_written)
        written_addr = read_int(self.dut.cell_written_addr)
        for plane in range(self.num_planes):
            if field(written, plane, 1):
                addr = field(written_addr, plane * SLOT_W, SLOT_W)
                if addr in self.held_cells:
                    self.error(f"cell {addr} written again while it holds the cell of cycle "
                               f"{self.held_cells[addr]}")
                self.held_cells[addr] = self.cycle
                self.bank_held[addr // BANK_DEPTH] += 1
        freed = read_int(self.dut.cell_freed)
        freed_addr = read_int(self.dut.cell_freed_addr)
        for lane in range(LANES):
            if field(freed, lane, 1):
                addr = field(freed_addr, lane * SLOT_W, SLOT_W)
                if self.held_cells.pop(addr, None) is None:
                    self.error(f"cell {addr} freed but not held")
                else:
                    self.bank_held[addr // BANK_DEPTH] -= 1

    def done(self):
        for stream in self.streams.values():
            if stream.granted < len(stream.tlps):
                return False
        return not self.live and not any(self.plane_queue) and not any(self.plane_cur)

    def outstanding_text(self):
        waiting = sum(len(s.tlps) - s.granted for s in self.streams.values())
        return f"{waiting} TLPs not granted, {len(self.live)} granted and not released"

    # ------------------------------------------------------------------
    # Reservations
    def _issue_requests(self):
        word = 0
        for src in range(self.num_ports):
            choices = []
            for vc in range(NUM_VCS):
                for cls in range(NUM_CLASSES):
                    stream = self.streams[(src, vc, cls)]
                    if self._can_request(stream):
                        choices.append(stream)
            if not choices:
                continue
            stream = self.rng.choice(choices)
            retry = 0
            if stream.retry_pos is not None:
                retry = 1
                stream.retry_pos = None
            tlp = stream.tlps[stream.next_req]
            stream.next_req += 1
            stream.outstanding += 1
            if tlp.cls != P:
                tlp.barrier = self.posted_granted[(src, tlp.vc)]
            word |= pack_req(tlp.vc, tlp.cls, tlp.seq, tlp.ncells, retry) << (src * REQ_W)
            self.inflight_req[(src, self.cycle + 3)] = (stream, tlp, retry, False)
            self.request_log.append((self.cycle, src, tlp, retry))
        return word

    def _can_request(self, stream):
        if stream.next_req >= len(stream.tlps):
            return False
        if stream.outstanding >= self.max_outstanding or self.cycle < stream.backoff_until:
            return False
        if stream.retry_pos is not None and stream.outstanding:
            return False
        tlp = stream.tlps[stream.next_req]
        if tlp.cls != P and not (tlp.cls == CPL and tlp.ro):
            if self.posted_granted[(stream.src, stream.vc)] < tlp.arrival_barrier:
                return False
        return True

    def _read_responses(self):
        word = read_int(self.dut.resv_rsp)
        for src in range(self.num_ports):
            rsp = unpack_rsp(field(word, src * RSP_W, RSP_W))
            entry = self.inflight_req.pop((src, self.cycle), None)
            if entry is None:
                if rsp["valid"]:
                    self.error(f"answer to source {src} with no request")
                continue
            stream, tlp, retry, _ = entry
            if not rsp["valid"] or rsp["seq"] != tlp.seq or rsp["vc"] != tlp.vc or \
                    rsp["cls"] != tlp.cls:
                self.error(f"bad answer for {tlp}: {rsp}")
                continue
            stream.outstanding -= 1
            expect = self.expect_rsp.pop((src, tlp.cls, tlp.vc, tlp.index), None)
            if expect is not None and (rsp["grant"], rsp["pool"] if rsp["grant"] else 0) != expect:
                self.error(f"{tlp}: answer grant {rsp['grant']} pool {rsp['pool']}, "
                           f"expected grant {expect[0]} pool {expect[1]}")
            if tlp.index != stream.granted or stream.retry_pos is not None and \
                    tlp.index > stream.retry_pos:
                # Dropped after an earlier deny
                if rsp["grant"]:
                    self.error(f"{tlp} granted after an earlier deny of its stream")
                continue
            if rsp["grant"]:
                self._check_grant(tlp, rsp["pool"])
                tlp.pool = rsp["pool"]
                tlp.granted_at = self.cycle
                stream.granted += 1
                self.granted_count += 1
                if tlp.cls == P:
                    self.posted_granted[(src, tlp.vc)] += 1
                self._send_to_plane(tlp)
            else:
                self._check_deny(tlp, retry)
                self.denies += 1
                stream.retry_pos = tlp.index
                stream.next_req = tlp.index
                stream.backoff_until = self.cycle + self.rng.randint(*self.backoff)

    def _check_grant(self, tlp, pool):
        if pool == 0:
            self.floor_used[tlp.src] += tlp.ncells
            if self.floor_used[tlp.src] > FLOOR:
                self.error(f"{tlp}: source floor overrun ({self.floor_used[tlp.src]} cells)")
        else:
            self.shared_used += tlp.ncells
            self.class_used[tlp.vc][tlp.cls] += tlp.ncells
            if self.shared_used > self.shared:
                self.error(f"{tlp}: shared pool overrun ({self.shared_used} cells)")
            # A grant leaves its (VC, class) holding no more than the free cells, so never more
            # than half the pool. The testbench sees grants late and returns early, so it
            # never counts more than the unit.
            if self.class_used[tlp.vc][tlp.cls] > self.shared // 2:
                self.error(f"{tlp}: (VC, class) holds {self.class_used[tlp.vc][tlp.cls]} shared "
                           f"cells, above half the pool")
        if tlp.cls == P:
            ahead = tlp.index - self.frontier[(tlp.src, tlp.vc)]
        else:
            ahead = tlp.index - self.class_next[(tlp.src, tlp.vc, tlp.cls)]
        if ahead >= WINDOW + 2 * LANES * 4:
            self.error(f"{tlp}: granted {ahead} past the next TLP to release")

    def _check_deny(self, tlp, retry):
        if tlp.cls == P:
            ahead = tlp.index - self.frontier[(tlp.src, tlp.vc)]
        else:
            ahead = tlp.index - self.class_next[(tlp.src, tlp.vc, tlp.cls)]
        # Space comes back to the accounting two cycles after the last cell leaves
        decided = self.cycle - 2
        late = sum(r.ncells for cycle, r in self.recent_returns
                   if cycle >= decided - 1 and r.src == tlp.src and r.pool == 0)
        floor_room = FLOOR - self.floor_used[tlp.src] - late
        if ahead < WINDOW and tlp.ncells <= floor_room:
            self.error(f"{tlp}: denied with room in the source floor inside the window")

    def _return_space(self, tlp):
        self.recent_returns.append((self.cycle, tlp))
        while self.recent_returns and self.recent_returns[0][0] < self.cycle - 4:
            self.recent_returns.popleft()
        if tlp.pool == 0:
            self.floor_used[tlp.src] -= tlp.ncells
        else:
            self.shared_used -= tlp.ncells
            self.class_used[tlp.vc][tlp.cls] -= tlp.ncells

    # ------------------------------------------------------------------
    # Planes
    def _send_to_plane(self, tlp):
        if tlp.plane is None:
            if self.plane_choice is not None:
                tlp.plane = self.plane_choice(tlp)
            else:
                tlp.plane = self.rng.randrange(self.num_planes)
        ready = self.cycle + self.rng.randint(*self.plane_delay)
        self.plane_queue[tlp.plane].append((ready, tlp))
        self.live[tlp.key] = tlp

    def _read_credits(self):
        """Collect the credits that the unit returns, each after the plane's return delay."""
        word = read_int(self.dut.plane_credit)
        for plane in range(self.num_planes):
            line = self.credit_line[plane]
            if field(word, plane, 1):
                line.append(self.cycle + self.rng.randint(*self.credit_delay[plane]))
            while line and line[0] <= self.cycle and self.cycle >= self.credit_hold[plane]:
                line.popleft()
                self.credits[plane] += 1
                if self.credits[plane] > PLANE_CREDITS:
                    self.error(f"plane {plane}: more credits returned than cells sent")

    def _drive_planes(self):
        word = 0
        counts = [0, 0]
        sample = None
        for plane in range(self.num_planes):
            if self.send_period and self.cycle % self.send_period:
                continue
            if self.plane_cur[plane] is None:
                queue = self.plane_queue[plane]
                if queue and queue[0][0] <= self.cycle and self.cycle >= self.plane_stall[plane]:
                    self.plane_cur[plane] = [queue.popleft()[1], 0]
            cur = self.plane_cur[plane]
            if cur is None or self.cycle < self.plane_stall[plane]:
                continue
            if self.credits[plane] == 0:
                # The connection pauses at the plane input until a credit comes back
                self.pauses += 1
                continue
            if self.rng.random() < self.gap_rate:
                continue
            self.credits[plane] -= 1
            tlp, index = cur
            meta = pack_meta(tlp.src, self.port_id, tlp.vc, tlp.cls, tlp.seq, tlp.barrier_field(),
                             tlp.ro, tlp.ido, tlp.pool, tlp.ncells,
                             min(127, tlp.ncells * 8 - 2))
            first = int(index == 0)
            last = int(index == tlp.ncells - 1)
            cell = (1 << 307) | (first << 306) | (last << 305) | (meta << 256) | \
                tlp.cell_data(index)
            word |= cell << (plane * CELL_W)
            counts[tlp.vc] += 1
            self.cells_in += 1
            if first and tlp.cls != CPL and sample is None:
                sample = (tlp.src, tlp.vc, tlp.rid)
            cur[1] += 1
            if last:
                tlp.last_in = self.cycle
                self.plane_cur[plane] = None
                self.delivered += 1
        self.cells_in_hist.append(counts)
        self.sample_hist.append(sample)
        return word

    # ------------------------------------------------------------------
    # Output queue
    def _room_now(self):
        room = []
        for vc in range(NUM_VCS):
            for cls in range(NUM_CLASSES):
                free = self.tx_cap[vc][cls] - self.tx_held[vc][cls]
                room.append(max(0, min(free, (1 << DEPTH_W) - 1)))
        return room

    def _drive_room(self, room):
        word = 0
        for queue, value in enumerate(room):
            word |= value << (queue * DEPTH_W)
        self.dut.tx_room.value = word
        for vc in range(NUM_VCS):
            for cls in range(NUM_CLASSES):
                self.tx_held[vc][cls] = max(0, self.tx_held[vc][cls] - self.tx_drain[vc][cls])

    def _read_tx(self):
        word = read_int(self.dut.tx_cells)
        for lane in range(LANES):
            cell = field(word, lane * CELL_W, CELL_W)
            if not field(cell, 307, 1):
                continue
            first = field(cell, 306, 1)
            last = field(cell, 305, 1)
            meta = unpack_meta(field(cell, 256, META_W))
            data = field(cell, 0, 256)
            self.depth_out[meta["vc"]] += 1
            self.tx_held[meta["vc"]][meta["cls"]] += 1
            if self.tx_held[meta["vc"]][meta["cls"]] > self.tx_cap[meta["vc"]][meta["cls"]]:
                self.error(f"output queue VC {meta['vc']} {CLASS_NAMES[meta['cls']]} overfilled")
            if first:
                if self.rx_tlp is not None:
                    self.error("new TLP started before the last one ended")
                self.rx_tlp = [self._find_live(meta), 0, meta]
                if self.rx_tlp[0] is not None:
                    self.rx_tlp[0].first_out = self.cycle
            if self.rx_tlp is None:
                self.error("cell outside a TLP")
                continue
            tlp, index, first_meta = self.rx_tlp
            if meta != first_meta:
                self.error("metadata changed inside a TLP")
            if tlp is not None:
                if data != tlp.cell_data(index):
                    self.error(f"{tlp}: cell {index} data corrupted")
                if bool(last) != (index == tlp.ncells - 1):
                    self.error(f"{tlp}: last flag on cell {index} of {tlp.ncells}")
            self.rx_tlp[1] += 1
            if last:
                if tlp is not None:
                    self._release(tlp)
                self.rx_tlp = None

    def _find_live(self, meta):
        stream = self.streams.get((meta["src"], meta["vc"], meta["cls"]))
        if stream is None:
            self.error(f"released TLP of unknown stream {meta}")
            return None
        for tlp in self.live.values():
            if (tlp.src, tlp.vc, tlp.cls, tlp.seq) == (meta["src"], meta["vc"], meta["cls"],
                                                       meta["seq"]):
                return tlp
        self.error(f"released TLP that is not in the buffer: {meta}")
        return None

    # Release rules
    def _release(self, tlp):
        domain = (tlp.src, tlp.vc)
        released = self.released_posted[domain]
        front = self.frontier[domain]
        if tlp.cls == P:
            if not tlp.ro:
                need = tlp.id_barrier if tlp.ido else tlp.index
                if front < need:
                    self.error(f"{tlp} passed posted TLP {front} (needs all below {need})")
            released.add(tlp.index)
            while front in released:
                released.discard(front)
                front += 1
            self.frontier[domain] = front
        else:
            key = (tlp.src, tlp.vc, tlp.cls)
            if tlp.index != self.class_next[key]:
                self.error(f"{tlp} left ahead of {CLASS_NAMES[tlp.cls]} "
                           f"{self.class_next[key]} of its stream")
            self.class_next[key] = tlp.index + 1
            if not (tlp.cls == CPL and tlp.ro) and front < tlp.barrier:
                self.error(f"{tlp} passed posted TLP {front} below its barrier {tlp.barrier}")
        del self.live[tlp.key]
        tlp.released_at = self.cycle
        self.latency.append(self.cycle - tlp.granted_at)
        self.released += 1
        self.cells_out += tlp.ncells
        self._return_space(tlp)

    # ------------------------------------------------------------------
    # Depth and sample
    def _check_depth_sample(self):
        depth_word = read_int(self.dut.depth)
        oldest = self.cells_in_hist[0]
        for vc in range(NUM_VCS):
            self.depth_in[vc] += oldest[vc]
            expect = self.depth_in[vc] - self.depth_out[vc]
            got = field(depth_word, vc * DEPTH_W, DEPTH_W)
            if got != expect:
                self.error(f"depth VC {vc}: {got}, expected {expect}")
        sample = field(read_int(self.dut.sample), 0, SAMPLE_W)
        expect = self.sample_hist[0]
        got = None
        if field(sample, 21, 1):
            got = (field(sample, 17, 4), field(sample, 16, 1), field(sample, 0, 16))
        if got != expect:
            self.error(f"sample {got}, expected {expect}")

    def design_assertions(self):
        """Count failed design assertions reported in the simulation log so far."""
        results = os.environ.get("COCOTB_RESULTS_FILE")
        if not results:
            return 0
        log = os.path.join(os.path.dirname(results), "sim.log")
        if not os.path.exists(log):
            return 0
        pattern = re.compile(r"^\s*%?error\b.*assert", re.IGNORECASE)
        with open(log, errors="replace") as handle:
            return sum(1 for line in handle if pattern.search(line))

    def finish(self, label):
        failed = self.design_assertions() - self.assertions_at_start
        assert failed == 0, f"{label}: {failed} design assertion failures in the simulation log"
        if self.latency:
            self.latency.sort()
            worst = self.latency[-1]
            self.log.info("%s: %d TLPs, grant-to-release latency median %d, worst %d cycles",
                          label, len(self.latency), self.latency[len(self.latency) // 2], worst)
        assert not self.errors, f"{label}: {len(self.errors)} errors, first: {self.errors[0]}"
