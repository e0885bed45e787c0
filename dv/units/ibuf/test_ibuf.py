"""Ingress buffer tests: ins_rx, ins_seq, the planes and ins_cfg are modelled around it."""
import os
import random
from collections import deque

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import ReadOnly, RisingEdge, Timer

NUM_PORTS = int(os.environ.get("IBUF_PORTS", "16"))
NUM_PLANES = int(os.environ.get("IBUF_PLANES", "4"))
PORT_ID = 5 % NUM_PORTS
CELLS_PER_BEAT = 4
NUM_SEGS = 2
MAX_TLP_CELLS = 9
CELL_W = 256
BANKS = 16
BANK_DEPTH = 64
MARGIN = (CELLS_PER_BEAT - 1) * BANK_DEPTH + BANKS - CELLS_PER_BEAT + 2
DROP_SLACK = NUM_SEGS * MAX_TLP_CELLS * 3
BUDGET = BANKS * BANK_DEPTH - MARGIN - DROP_SLACK
TLP_BUDGET = 256
IBUF_TAGS = 384
TAG_W = 9
BCAST_SLOTS = 8
TAG_LAG = 2 * NUM_PLANES + NUM_SEGS

# Header credits per VC, class order P, NP, CPL (Flow-control credits of the receive unit)
HDR_CREDITS = ((80, 64, 64), (16, 10, 8))
DEASSERTS = 4
DROP_HOLD = 4
BCAST_HOLD = 12
DESC_DELAY = 2
PLANE_GRANTS = 2

ACT_FWD, ACT_BCAST, ACT_LOCAL, ACT_UR, ACT_DROP = range(5)
CLS_P, CLS_NP, CLS_CPL = range(3)

RX_CELL = [("valid", 1), ("first", 1), ("last", 1), ("data", 256)]
RX_DESC = [("valid", 1), ("action", 3), ("egress", 4), ("dest_mask", 16), ("vc", 1), ("cls", 2),
           ("ro", 1), ("ido", 1), ("rid", 16), ("bucket", 8), ("ncells", 4), ("dwords", 7),
           ("data_credits", 5)]
CREDIT = [("hdr", 3), ("data", 7)]
VOQ = [("valid", 1), ("tag", TAG_W), ("egress", 4), ("vc", 1), ("cls", 2), ("ro", 1), ("ido", 1),
       ("rid_hash", 3), ("bucket", 8), ("ncells", 4), ("dwords", 7)]
META = [("src", 4), ("dst", 4), ("vc", 1), ("cls", 2), ("seq", 12), ("barrier", 12), ("ro", 1),
        ("ido", 1), ("pool", 1), ("ncells", 4), ("dwords", 7)]
READY = [("valid", 1), ("tag", TAG_W), ("plane", 2), ("meta", 49)]
CELL = [("valid", 1), ("first", 1), ("last", 1), ("meta", 49), ("data", 256)]
LOCAL = [("valid", 1), ("cls", 2), ("ur", 1), ("dwords", 7), ("data", 256)]


def width(fields):
    return sum(w for _, w in fields)


def pack(fields, values):
    word = 0
    for name, w in fields:
        word = (word << w) | (values.get(name, 0) & ((1 << w) - 1))
    return word


def unpack(fields, word):
    out = {}
    shift = width(fields)
    for name, w in fields:
        shift -= w
        out[name] = (word >> shift) & ((1 << w) - 1)
    return out


def bits(signal):
    """Bit string of a signal, least significant bit last."""
    return str(signal.value)


def field_of(text, index, size):
    """Slice item index of size bits out of a bit string; None if it is not all 0 and 1."""
    chunk = text[len(text) - (index + 1) * size:len(text) - index * size]
    if set(chunk) <= {"0", "1"}:
        return int(chunk, 2)
    return None


def rid_hash(rid):
    return ((rid & 7) ^ ((rid >> 3) & 7) ^ ((rid >> 6) & 7) ^ ((rid >> 9) & 7)
            ^ ((rid >> 12) & 7) ^ ((rid >> 15) & 1))


def copy_bucket(port, egress, ido, rid):
    """Bucket of one broadcast copy, from the balancer's definition of the bucket."""
    group = 256 // NUM_PORTS
    base = (egress - port - 1) % NUM_PORTS
    h = (base + rid_hash(rid)) % group if ido else base
    return port * group + h


def assertion_failures():
    results = os.environ.get("COCOTB_RESULTS_FILE")
    if not results:
        return 0
    log = os.path.join(os.path.dirname(results), "sim.log")
    if not os.path.exists(log):
        return 0
    with open(log, errors="replace") as handle:
        return sum(1 for line in handle if "ProcAssertFail" in line)


class Tlp:
    """One TLP as ins_rx delivers it."""

    count = 0

    def __init__(self, rng, action, profile):
        Tlp.count += 1
        self.index = Tlp.count
        self.action = action
        self.ncells = rng.randint(1, MAX_TLP_CELLS) if rng.random() < profile["long"] else rng.randint(1, 2)
        self.dwords = rng.randint(8 * (self.ncells - 1) + 1, min(8 * self.ncells, 69))
        self.cells = [rng.getrandbits(CELL_W) for _ in range(self.ncells)]
        self.vc = rng.randrange(2)
        self.cls = rng.choice([CLS_P, CLS_NP, CLS_CPL])
        if action == ACT_UR:
            self.cls = CLS_NP
        if action == ACT_BCAST:
            self.cls = CLS_P
        self.ro = rng.randrange(2)
        self.ido = rng.randrange(2)
        self.rid = rng.getrandbits(16)
        self.bucket = rng.getrandbits(8)
        self.dcred = rng.randrange(17)
        self.egress = rng.choice([e for e in range(NUM_PORTS) if e != PORT_ID])
        self.dest_mask = 0
        if action == ACT_BCAST and profile.get("bcast_all"):
            self.dest_mask = ((1 << NUM_PORTS) - 1) & ~(1 << PORT_ID)
            self.ncells = 1
            self.dwords = 4
            self.cells = self.cells[:1]
            self.dcred = 0
        if action == ACT_BCAST:
            while self.dest_mask == 0:
                for e in range(NUM_PORTS):
                    if e != PORT_ID and rng.random() < 0.4:
                        self.dest_mask |= 1 << e
        self.copies_left = bin(self.dest_mask).count("1") if action == ACT_BCAST else 1
        self.release_cycle = None
        self.banks = [None] * self.ncells

    def desc(self):
        return {"valid": 1, "action": self.action, "egress": self.egress,
                "dest_mask": self.dest_mask, "vc": self.vc, "cls": self.cls, "ro": self.ro,
                "ido": self.ido, "rid": self.rid, "bucket": self.bucket, "ncells": self.ncells,
                "dwords": self.dwords, "data_credits": self.dcred}


class Env:
    """Drives the ingress buffer one cycle at a time and checks every output."""

    def __init__(self, dut, rng, profile):
        self.dut = dut
        self.rng = rng
        self.profile = profile
        self.cycle = 0
        self.clear()

    def clear(self):
        self.force_start = True
        self.current = None
        self.current_pos = 0
        self.descs = deque()
        self.in_use = []
        self.expect_enq = deque()
        self.live_tags = {}
        self.seq_pending = []
        self.lists = {(k, e): deque() for k in range(NUM_PLANES) for e in range(NUM_PORTS)}
        self.hidden = {key: 0 for key in self.lists}
        self.shown = set()
        self.lane_cells = []
        self.pause_left = [0] * NUM_PLANES
        self.min_free = BANKS * BANK_DEPTH
        self.busy_cycles = [0] * NUM_PLANES
        self.open_hist = [[0, 0, 0] for _ in range(NUM_PLANES)]
        self.plane_cells = [0] * NUM_PLANES
        self.plane_expect = [deque() for _ in range(NUM_PLANES)]
        self.plane_open = [0] * NUM_PLANES
        self.local_expect = [deque(), deque()]
        self.credit_due = {(v, c): [0, 0] for v in range(2) for c in range(3)}
        self.credit_back = {(v, c): [0, 0] for v in range(2) for c in range(3)}
        self.stats = {"tlps": 0, "cells": 0, "delivered": 0, "copies": 0, "local": 0,
                      "drops": 0, "bcast": 0, "max_in_use": 0, "read_latency": 99,
                      "enq_latency": 99}
        self.delivered = {}

    # ins_rx side

    def cells_in_use(self):
        return sum(t.ncells for t in self.in_use)

    def pick_action(self):
        weights = self.profile["actions"]
        return self.rng.choices(list(weights), weights=list(weights.values()))[0]

    def drive_rx(self):
        lanes = [{} for _ in range(CELLS_PER_BEAT)]
        self.lane_cells = [None] * CELLS_PER_BEAT
        firsts = lasts = 0
        want = self.rng.choice(self.profile["rate"])
        if self.force_start:
            want = CELLS_PER_BEAT
            self.force_start = False
        for lane in range(want):
            if self.current is None:
                if firsts == 2 or not self.profile.get("rx_on", True):
                    break
                if self.stats.get("made", 0) >= self.profile.get("max_tlps", 1 << 30):
                    break
                tlp = Tlp(self.rng, self.pick_action(), self.profile)
                if (self.cells_in_use() + tlp.ncells > BUDGET
                        or len(self.in_use) >= TLP_BUDGET):
                    break
                self.stats["made"] = self.stats.get("made", 0) + 1
                self.current, self.current_pos = tlp, 0
                self.in_use.append(tlp)
                firsts += 1
            tlp = self.current
            last = self.current_pos == tlp.ncells - 1
            if last and lasts == 2:
                break
            lanes[lane] = {"valid": 1, "first": int(self.current_pos == 0), "last": int(last),
                           "data": tlp.cells[self.current_pos]}
            self.lane_cells[lane] = (tlp, self.current_pos)
            self.current_pos += 1
            self.stats["cells"] += 1
            if last:
                lasts += 1
                self.current = None
                self.descs.append((tlp, self.cycle + DESC_DELAY))
        word = 0
        for lane in reversed(range(CELLS_PER_BEAT)):
            word = (word << width(RX_CELL)) | pack(RX_CELL, lanes[lane])
        self.dut.i_cell.value = word
        self.stats["max_in_use"] = max(self.stats["max_in_use"], self.cells_in_use())

    def drive_desc(self):
        out = []
        while self.descs and len(out) < NUM_SEGS:
            tlp, deadline = self.descs[0]
            if deadline > self.cycle and self.rng.random() > self.profile["desc_rate"]:
                break
            self.descs.popleft()
            out.append(tlp)
        word = 0
        for lane in reversed(range(NUM_SEGS)):
            word = (word << width(RX_DESC)) | (pack(RX_DESC, out[lane].desc()) if lane < len(out) else 0)
        self.dut.i_desc.value = word
        for tlp in out:
            self.accept(tlp)

    def accept(self, tlp):
        """Book what the descriptor's action means for every later check."""
        self.stats["tlps"] += 1
        tlp.desc_cycle = self.cycle
        if tlp.action == ACT_FWD:
            self.expect_enq.append((tlp, tlp.egress, tlp.bucket))
        elif tlp.action == ACT_BCAST:
            self.stats["bcast"] += 1
            for e in range(NUM_PORTS):
                if tlp.dest_mask >> e & 1:
                    self.expect_enq.append((tlp, e, copy_bucket(PORT_ID, e, tlp.ido, tlp.rid)))
        elif tlp.action in (ACT_LOCAL, ACT_UR):
            queue = 0 if (tlp.action == ACT_LOCAL and tlp.cls == CLS_P) else 1
            self.local_expect[queue].append(tlp)
        else:
            self.stats["drops"] += 1
            tlp.release_cycle = self.cycle + DROP_HOLD

    # ins_seq side

    def check_enq(self, text):
        size = width(VOQ)
        for lane in range(NUM_SEGS):
            valid = field_of(text, lane * size + size - 1, 1)
            assert valid is not None, f"enqueue lane {lane} valid is unknown"
            if not valid:
                continue
            word = field_of(text, lane, size)
            assert word is not None, f"enqueue lane {lane} carries unknown bits"
            enq = unpack(VOQ, word)
            assert self.expect_enq, "enqueue with no TLP waiting for it"
            tlp, egress, bucket = self.expect_enq.popleft()
            self.stats["enq_latency"] = min(self.stats["enq_latency"], self.cycle - tlp.desc_cycle)
            expect = {"egress": egress, "vc": tlp.vc, "cls": tlp.cls, "ro": tlp.ro, "ido": tlp.ido,
                      "rid_hash": rid_hash(tlp.rid), "bucket": bucket, "ncells": tlp.ncells,
                      "dwords": tlp.dwords}
            for name, value in expect.items():
                assert enq[name] == value, f"enqueue of TLP {tlp.index}: {name} {enq[name]}, expected {value}"
            assert enq["tag"] not in self.live_tags, f"tag {enq['tag']} reused while live"
            assert enq["tag"] < IBUF_TAGS, f"tag {enq['tag']} outside the tag space"
            assert lane == 0 or enq["tag"] % 2 == 1, f"lane 1 enqueued even tag {enq['tag']}"
            self.live_tags[enq["tag"]] = (tlp, egress)
            self.stats["max_live_tags"] = max(self.stats.get("max_live_tags", 0), len(self.live_tags))
            if lane == 0 and enq["tag"] % 2:
                self.stats["lane0_odd"] = self.stats.get("lane0_odd", 0) + 1
            self.seq_pending.append((enq["tag"], tlp, egress, self.cycle))
            self.stats["copies"] += 1

    def drive_ready(self):
        pushes = []
        ready = [p for p in self.seq_pending if p[3] < self.cycle]
        self.rng.shuffle(ready)
        for item in ready[:self.rng.choice([0, 1, 2, 2])]:
            self.seq_pending.remove(item)
            tag, tlp, egress, _ = item
            plane = self.rng.randrange(self.profile.get("planes", NUM_PLANES))
            meta = {"src": PORT_ID, "dst": egress, "vc": tlp.vc, "cls": tlp.cls,
                    "seq": self.rng.getrandbits(12), "barrier": self.rng.getrandbits(12),
                    "ro": tlp.ro, "ido": tlp.ido, "pool": self.rng.randrange(2),
                    "ncells": tlp.ncells, "dwords": tlp.dwords}
            pushes.append((tag, plane, meta, tlp))
        word = 0
        for lane in reversed(range(NUM_SEGS)):
            if lane < len(pushes):
                tag, plane, meta, _ = pushes[lane]
                value = pack(READY, {"valid": 1, "tag": tag, "plane": plane, "meta": pack(META, meta)})
            else:
                value = 0
            word = (word << width(READY)) | value
        self.dut.i_ready.value = word
        return pushes

    # Plane side

    def check_requests(self, req_text, cells_text):
        """A request shows the head of a non-empty list, hidden for at most one cycle at a time."""
        self.shown = set()
        for k in range(NUM_PLANES):
            for e in range(NUM_PORTS):
                lst = self.lists[(k, e)]
                req = field_of(req_text, k * NUM_PORTS + e, 1)
                if req:
                    assert lst, f"plane {k} requests egress {e} with an empty list"
                    cells = field_of(cells_text, k * NUM_PORTS + e, 4)
                    assert cells == lst[0][2]["ncells"], f"plane {k} egress {e}: {cells} cells shown"
                    self.shown.add((k, e))
                    self.hidden[(k, e)] = 0
                elif lst:
                    self.hidden[(k, e)] += 1
                    assert self.hidden[(k, e)] <= 1, \
                        f"plane {k} egress {e} hides a non-empty list for {self.hidden[(k, e)]} cycles"
                else:
                    self.hidden[(k, e)] = 0

    def drive_grants(self):
        grants = 0
        dsts = 0
        for k in range(NUM_PLANES):
            ready_lists = [e for e in range(NUM_PORTS)
                           if (k, e) in self.shown
                           and self.readable(self.lists[(k, e)][0][1])]
            if (ready_lists and self.plane_open[k] < PLANE_GRANTS
                    and self.rng.random() < self.profile["grant"]):
                e = self.rng.choice(ready_lists)
                grants |= 1 << k
                dsts |= e << (4 * k)
                tag, tlp, meta = self.lists[(k, e)].popleft()
                del self.live_tags[tag]
                self.plane_open[k] += 1
                for i, data in enumerate(tlp.cells):
                    self.plane_expect[k].append(
                        {"first": int(i == 0), "last": int(i == tlp.ncells - 1),
                         "meta": pack(META, meta), "data": data, "tlp": tlp,
                         "granted": self.cycle})
        self.dut.i_plane_grant.value = grants
        self.dut.i_plane_grant_dst.value = dsts

    def readable(self, tlp):
        """With a bank set in the profile, only TLPs held wholly in those banks are granted."""
        allowed = self.profile.get("bank_set")
        return allowed is None or all(bank in allowed for bank in tlp.banks)

    def plane_ready(self):
        """Random ready, or long pauses as when an output has no credit."""
        ready = 0
        for k in range(NUM_PLANES):
            if self.pause_left[k]:
                self.pause_left[k] -= 1
                continue
            if self.rng.random() < self.profile.get("pause", 0.0):
                self.pause_left[k] = self.rng.randint(20, 200)
                continue
            if self.rng.random() < self.profile["cell_ready"]:
                ready |= 1 << k
        return ready

    def check_cells(self, text, ready):
        size = width(CELL)
        for k in range(NUM_PLANES):
            valid = field_of(text, k * size + size - 1, 1)
            assert valid is not None, f"plane {k} cell valid is unknown"
            if not (valid and ready >> k & 1):
                continue
            word = field_of(text, k, size)
            assert word is not None, f"plane {k} cell carries unknown bits"
            cell = unpack(CELL, word)
            assert self.plane_expect[k], f"plane {k} got a cell it never asked for"
            expect = self.plane_expect[k].popleft()
            tlp = expect["tlp"]
            for name in ("first", "last", "meta", "data"):
                assert cell[name] == expect[name], (
                    f"plane {k}, TLP {tlp.index}: {name} differs")
            self.stats["delivered"] += 1
            self.plane_cells[k] += 1
            if cell["first"]:
                latency = self.cycle - expect["granted"]
                self.stats["read_latency"] = min(self.stats["read_latency"], latency)
            if cell["last"]:
                self.plane_open[k] -= 1
                self.copy_done(tlp)

    def copy_done(self, tlp):
        tlp.copies_left -= 1
        assert tlp.copies_left >= 0, f"TLP {tlp.index} delivered once too often"
        if tlp.copies_left == 0:
            self.credit_due[(tlp.vc, tlp.cls)][0] += 1
            self.credit_due[(tlp.vc, tlp.cls)][1] += tlp.dcred
            hold = BCAST_HOLD if tlp.action == ACT_BCAST else 0
            tlp.release_cycle = self.cycle + hold

    # ins_cfg side

    def check_local(self, texts):
        pops = [0, 0]
        for queue, text in enumerate(texts):
            head = field_of(text, 0, width(LOCAL))
            valid = int(text[0]) if text[0] in "01" else None
            assert valid is not None, f"local queue {queue} valid is unknown"
            if not valid:
                continue
            assert head is not None, f"local queue {queue} head carries unknown bits"
            head = unpack(LOCAL, head)
            assert self.local_expect[queue], f"local queue {queue} shows a TLP it never got"
            tlp = self.local_expect[queue][0]
            expect = {"cls": tlp.cls, "ur": int(tlp.action == ACT_UR), "dwords": tlp.dwords,
                      "data": tlp.cells[0]}
            for name, value in expect.items():
                assert head[name] == value, f"local queue {queue}, TLP {tlp.index}: {name} differs"
            if self.profile.get("local_on", True) and self.rng.random() < self.profile["local_pop"]:
                pops[queue] = 1
                self.local_expect[queue].popleft()
                self.credit_due[(tlp.vc, tlp.cls)][0] += 1
                self.credit_due[(tlp.vc, tlp.cls)][1] += tlp.dcred
                tlp.release_cycle = self.cycle + 1
                self.stats["local"] += 1
        self.dut.i_local_p_pop.value = pops[0]
        self.dut.i_local_np_pop.value = pops[1]

    # Credits

    def check_credits(self, text):
        for v in range(2):
            for c in range(3):
                word = field_of(text, v * 3 + c, width(CREDIT))
                assert word is not None, "credit return carries unknown bits"
                ret = unpack(CREDIT, word)
                back = self.credit_back[(v, c)]
                back[0] += ret["hdr"]
                back[1] += ret["data"]

    def check_credit_bound(self):
        """Credits may lead delivery by the read pipeline, never by a whole TLP more."""
        for key, back in self.credit_back.items():
            due = self.credit_due[key]
            slack = NUM_PLANES * 6 + 2
            assert back[0] <= due[0] + slack, f"credits {key} returned before their TLPs left"

    def release(self):
        self.in_use = [t for t in self.in_use
                       if t.release_cycle is None or t.release_cycle > self.cycle]

    # One clock cycle

    async def step(self, first=False):
        """One cycle; with first set, the cycle right after reset, which starts a TLP."""
        dut = self.dut
        if not first:
            await RisingEdge(dut.i_clk)
        await ReadOnly()
        enq_text = bits(dut.o_enq)
        req_text = bits(dut.o_plane_req)
        cells_text = bits(dut.o_plane_req_cells)
        cell_text = bits(dut.o_plane_cell)
        local_texts = [bits(dut.o_local_p), bits(dut.o_local_np)]
        credit_text = bits(dut.o_credit_ret)
        await Timer(1, unit="ps")

        self.cycle += 1
        self.check_credits(credit_text)
        self.check_enq(enq_text)
        self.check_requests(req_text, cells_text)
        ready = self.plane_ready()
        for k in range(NUM_PLANES):
            if self.plane_open[k] and ready >> k & 1:
                self.busy_cycles[k] += 1
                self.open_hist[k][self.plane_open[k]] += 1
        dut.i_plane_cell_ready.value = ready
        self.check_cells(cell_text, ready)
        self.check_local(local_texts)
        self.drive_grants()
        self.drive_rx()
        self.drive_desc()
        pushes = self.drive_ready()
        self.check_credit_bound()
        self.release()

        # Check plane emptiness with this cycle's pushes applied
        await ReadOnly()
        self.note_banks()
        empty = int(dut.o_plane_empty.value)
        for k in range(NUM_PLANES):
            pushed = any(p[1] == k for p in pushes)
            holds = pushed or self.plane_open[k] > 0 or any(
                self.lists[(k, e)] for e in range(NUM_PORTS))
            if empty >> k & 1:
                assert not holds, f"plane {k} reads empty while the port holds TLPs for it"

        for tag, plane, meta, tlp in pushes:
            self.lists[(plane, meta["dst"])].append((tag, tlp, meta))

    def note_banks(self):
        """Record the bank of every cell written, and the free cells left."""
        text = bits(self.dut.probe_wr_addr)
        for lane, item in enumerate(self.lane_cells):
            if item is not None:
                tlp, pos = item
                addr = field_of(text, lane, 10)
                tlp.banks[pos] = None if addr is None else addr // BANK_DEPTH
        free = int(self.dut.probe_free_cells.value)
        self.min_free = min(self.min_free, free)

    async def run(self, cycles):
        for _ in range(cycles):
            await self.step()

    async def drain(self, limit=4000):
        """Stop new traffic and run until everything has left."""
        saved = dict(self.profile)
        self.profile["rx_on"] = False
        self.profile["grant"] = max(self.profile["grant"], 0.5)
        self.profile["cell_ready"] = max(self.profile["cell_ready"], 0.5)
        self.profile["pause"] = 0.0
        self.profile.pop("bank_set", None)
        self.profile["local_on"] = True
        self.profile["local_pop"] = max(self.profile["local_pop"], 0.5)
        for _ in range(limit):
            await self.step()
            busy = (self.current or self.descs or self.expect_enq or self.seq_pending
                    or any(self.lists.values()) or any(self.plane_expect)
                    or any(self.local_expect))
            if not busy:
                break
        for _ in range(BCAST_HOLD + 4):
            await self.step()
        self.profile.clear()
        self.profile.update(saved)
        assert not busy, "traffic did not drain"
        for key in self.credit_due:
            assert self.credit_back[key] == self.credit_due[key], (
                f"credits for VC {key[0]} class {key[1]}: returned {self.credit_back[key]}, "
                f"expected {self.credit_due[key]}")

    def log(self, name):
        self.dut._log.info("%s: cycle %d, %s", name, self.cycle, self.stats)


def idle_inputs(dut):
    dut.i_port_id.value = PORT_ID
    dut.i_cell.value = 0
    dut.i_desc.value = 0
    dut.i_ready.value = 0
    dut.i_plane_grant.value = 0
    dut.i_plane_grant_dst.value = 0
    dut.i_plane_cell_ready.value = 0
    dut.i_local_p_pop.value = 0
    dut.i_local_np_pop.value = 0


async def reset(dut):
    dut.i_rst_n.value = 0
    idle_inputs(dut)
    for _ in range(3):
        await RisingEdge(dut.i_clk)
    dut.i_rst_n.value = 1


def profile(**changes):
    base = {
        "actions": {ACT_FWD: 70, ACT_BCAST: 4, ACT_LOCAL: 8, ACT_UR: 5, ACT_DROP: 13},
        "rate": [0, 1, 2, 3, 4, 4],
        "long": 0.5,
        "desc_rate": 0.5,
        "grant": 0.5,
        "cell_ready": 0.8,
        "local_pop": 0.3,
    }
    base.update(changes)
    return base


async def start(dut, seed, prof):
    dut.i_rst_n.value = 0
    idle_inputs(dut)
    cocotb.start_soon(Clock(dut.i_clk, 2500, unit="ps").start())
    await reset(dut)
    env = Env(dut, random.Random(seed), prof)
    await env.step(first=True)
    return env


def check_assertions():
    assert assertion_failures() == 0, "a design assertion failed, see the simulator log"


@cocotb.test()
async def random_traffic(dut):
    """Random TLPs of every action with random grants and backpressure, then a full drain."""
    env = await start(dut, 101, profile())
    for chunk in range(4):
        await env.run(500)
        env.log(f"random traffic, part {chunk + 1}")
    await env.drain()
    env.log("drained")
    assert env.stats["enq_latency"] == 3, "enqueue should follow the descriptor by three cycles"
    assert env.stats["read_latency"] == 2, "the first cell should follow its grant by two cycles"
    check_assertions()


@cocotb.test()
async def reset_mid_traffic(dut):
    """A reset with every queue busy, then traffic again from the first cycle after it."""
    env = await start(dut, 202, profile())
    await env.run(700)
    env.log("before reset")
    dut._log.info("reset in mid-traffic")
    await Timer(1, unit="ps")
    await reset(dut)
    env.clear()
    await env.step(first=True)
    await env.run(600)
    env.log("after reset")
    await env.drain()
    env.log("after reset, drained")
    check_assertions()


@cocotb.test()
async def near_full(dut):
    """The planes stop until the credit budget is used up, then traffic resumes at full rate."""
    env = await start(dut, 303, profile(rate=[4], grant=0.0, local_pop=0.0, long=0.8,
                                        actions={ACT_FWD: 85, ACT_LOCAL: 5, ACT_DROP: 10}))
    await env.run(600)
    env.log("filled")
    assert env.stats["max_in_use"] >= BUDGET - MAX_TLP_CELLS, "the budget was never reached"
    env.profile.update(grant=0.7, local_pop=0.5)
    await env.run(1500)
    env.log("at the budget")
    await env.drain()
    check_assertions()


@cocotb.test()
async def bank_conflicts(dut):
    """Every plane reads at full rate while rx writes four cells a cycle, so readers lose banks."""
    env = await start(dut, 404, profile(rate=[4], grant=1.0, cell_ready=1.0, long=1.0,
                                        actions={ACT_FWD: 100}))
    denied = [0] * NUM_PLANES
    asked = [0] * NUM_PLANES
    for _ in range(2000):
        await env.step()
        valid = int(dut.u_dut.rd_valid.value)
        grant = int(dut.u_dut.rd_grant.value)
        for k in range(NUM_PLANES):
            if valid >> (2 * k) & 1:
                asked[k] += 1
                if not grant >> (2 * k) & 1:
                    denied[k] += 1
    env.log("conflicts")
    dut._log.info("reads asked per plane %s, denied %s", asked, denied)
    for k in range(NUM_PLANES):
        assert denied[k] > 20, f"reader {k} lost its bank only {denied[k]} times"
    await env.drain()
    check_assertions()


@cocotb.test()
async def broadcast_and_local(dut):
    """Mostly broadcast, local and UR TLPs, with slow local pops."""
    env = await start(dut, 505, profile(
        actions={ACT_FWD: 30, ACT_BCAST: 30, ACT_LOCAL: 20, ACT_UR: 10, ACT_DROP: 10},
        local_pop=0.1, grant=0.7, rate=[0, 1, 2]))
    await env.run(1500)
    env.log("broadcast and local")
    await env.drain()
    check_assertions()


@cocotb.test()
async def broadcast_flood(dut):
    """Broadcasts among one- and two-cell TLPs at full rate, with the TLP count at its limit."""
    env = await start(dut, 606, profile(
        actions={ACT_FWD: 50, ACT_BCAST: 50}, rate=[4], long=0.0, grant=1.0, cell_ready=1.0,
        desc_rate=1.0))
    highest = 0
    for _ in range(1500):
        await env.step()
        highest = max(highest, int(dut.u_dut.u_enq.pend_total.value))
    env.log("broadcast flood")
    dut._log.info("highest pending count %d of 256", highest)
    assert highest > 64, "the flood never built a backlog"
    await env.drain()
    check_assertions()


@cocotb.test()
async def held_link_reads(dut):
    """One-cell TLPs granted at full rate, so that links are read the cycle after their write is held."""
    env = await start(dut, 1111, profile(rate=[2, 3, 4], grant=1.0, cell_ready=1.0, long=0.0,
                                         actions={ACT_FWD: 100}, planes=2))
    forwarded = 0
    for _ in range(1500):
        await env.step()
        forwarded += bin(int(dut.u_dut.u_ready.forward.value)).count("1")
    env.log("held link reads")
    dut._log.info("links taken from a held write: %d", forwarded)
    assert forwarded > 0, "no link was read while its write was held"
    await env.drain()
    check_assertions()


@cocotb.test()
async def tags_near_full(dut):
    """The planes stop while short TLPs and then eight broadcasts fill the TLP bound, so tags run low."""
    env = await start(dut, 1212, profile(
        actions={ACT_FWD: 100}, bcast_all=True, rate=[4], long=0.0, grant=0.0, desc_rate=1.0,
        local_pop=0.0, max_tlps=TLP_BUDGET - BCAST_SLOTS))
    await env.run(300)
    env.profile.update(actions={ACT_BCAST: 100}, max_tlps=TLP_BUDGET)
    await env.run(200)
    env.log("tags held")
    live = env.stats["max_live_tags"]
    dut._log.info("most tags held %d of %d, lane 0 took an odd tag %d times", live, IBUF_TAGS,
                  env.stats.get("lane0_odd", 0))
    assert live == TLP_BUDGET + BCAST_SLOTS * (NUM_PORTS - 2), "the tags were not all taken"
    assert env.stats.get("lane0_odd", 0) > 0, "lane 0 never had to take an odd tag"
    env.profile.update(grant=1.0)
    await env.drain()
    check_assertions()


@cocotb.test()
async def broadcast_burst(dut):
    """Back-to-back broadcasts to every other port, one for every posted header credit."""
    need = sum(map(sum, HDR_CREDITS)) + DEASSERTS + BCAST_SLOTS * (NUM_PORTS - 2) + TAG_LAG
    dut._log.info("tag space %d, needed %d", IBUF_TAGS, need)
    assert need <= IBUF_TAGS, "the tag space does not cover the credits and broadcast copies"
    burst = HDR_CREDITS[0][CLS_P] + HDR_CREDITS[1][CLS_P]
    env = await start(dut, 1010, profile(
        actions={ACT_BCAST: 100}, bcast_all=True, rate=[4], grant=0.0, cell_ready=1.0,
        desc_rate=1.0, max_tlps=burst))
    await env.run(200)
    env.log("burst held")
    assert env.stats["tlps"] == burst, "the burst did not reach the buffer"
    copies = BCAST_SLOTS * (NUM_PORTS - 1)
    assert env.stats["copies"] == copies, f"{env.stats['copies']} copies enqueued, {copies} slots hold"
    env.profile.update(grant=1.0)
    await env.drain()
    env.log("burst drained")
    assert env.stats["copies"] == burst * (NUM_PORTS - 1), "a broadcast copy is missing"
    assert env.stats["max_live_tags"] <= IBUF_TAGS - TAG_LAG
    check_assertions()


@cocotb.test()
async def near_full_few_banks(dut):
    """At the credit budget, cells are freed from one bank only while rx writes four a cycle."""
    env = await start(dut, 707, profile(rate=[4], grant=0.0, local_pop=0.0, long=1.0,
                                        cell_ready=1.0, actions={ACT_FWD: 100}))
    await env.run(400)
    env.log("filled")
    assert env.stats["max_in_use"] >= BUDGET - MAX_TLP_CELLS, "the budget was never reached"
    for bank in (0, 5, 11):
        env.profile.update(grant=1.0, long=0.0, bank_set={bank})
        await env.run(600)
        env.log(f"freeing from bank {bank} only")
    dut._log.info("fewest free cells seen %d, margin %d, budget %d", env.min_free, MARGIN, BUDGET)
    assert env.min_free >= MARGIN, "the free count fell below the margin"
    assert env.min_free <= MARGIN + DROP_SLACK + 2 * MAX_TLP_CELLS, "the buffer never came near full"
    await env.drain()
    check_assertions()


@cocotb.test()
async def reader_supply(dut):
    """Four writes a cycle and three planes reading at full rate force bank losses; supply is measured."""
    active = min(3, NUM_PLANES)
    env = await start(dut, 808, profile(rate=[4], grant=1.0, cell_ready=1.0, long=1.0,
                                        actions={ACT_FWD: 100}, planes=active))
    asked = [0] * NUM_PLANES
    lost = [0] * NUM_PLANES
    for _ in range(3000):
        await env.step()
        valid = int(dut.u_dut.rd_valid.value)
        grant = int(dut.u_dut.rd_grant.value)
        for k in range(NUM_PLANES):
            for port in (2 * k, 2 * k + 1):
                if valid >> port & 1:
                    asked[k] += 1
                    if not grant >> port & 1:
                        lost[k] += 1
    env.log("supply")
    supplies = []
    for k in range(active):
        supply = env.plane_cells[k] / max(env.busy_cycles[k], 1)
        dut._log.info("reader %d: %d reads asked, %d lost to writes and other readers, "
                      "%d cells in %d busy cycles (%d with two TLPs granted), "
                      "supply %.3f cells a cycle",
                      k, asked[k], lost[k], env.plane_cells[k], env.busy_cycles[k],
                      env.open_hist[k][2], supply)
        supplies.append(supply)
    for k in range(active):
        assert lost[k] > 100, f"reader {k} lost only {lost[k]} reads"
        assert supplies[k] >= 0.84, f"reader {k} supplies {supplies[k]:.3f} cells a cycle"
    await env.drain()
    check_assertions()


@cocotb.test()
async def credit_pause(dut):
    """Plane outputs without credit hold cell ready low for up to 200 cycles at a time."""
    env = await start(dut, 909, profile(pause=0.02, cell_ready=0.9, grant=0.7))
    for chunk in range(3):
        await env.run(700)
        env.log(f"credit pauses, part {chunk + 1}")
    await env.drain()
    check_assertions()
