"""Testbench parts for the sequencing unit: a fake egress, a fake balancer and a scoreboard."""
import random
from collections import defaultdict, deque

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, Timer

SEQ_MOD = 4096
WINDOW = 64
RESV_LATENCY = 3
BAL_LATENCY = 2
# Ingress tags as the package gives them (IBUF_TAGS, DESC_TAG_W)
NUM_TAGS = 384
TAG_W = 9
CLS_P, CLS_NP, CLS_CPL = 0, 1, 2

VOQ_DESC = [("valid", 1), ("tag", TAG_W), ("egress", 4), ("vc", 1), ("cls", 2), ("ro", 1), ("ido", 1),
            ("rid_hash", 3), ("bucket", 8), ("ncells", 4), ("dwords", 7)]
RESV_REQ = [("valid", 1), ("vc", 1), ("cls", 2), ("seq", 12), ("ncells", 4), ("retry", 1)]
RESV_RSP = [("valid", 1), ("grant", 1), ("pool", 1), ("vc", 1), ("cls", 2), ("seq", 12)]
BAL_REQ = [("valid", 1), ("bucket", 8), ("egress", 4), ("vc", 1)]
BAL_RSP = [("valid", 1), ("plane", 2)]
META = [("src", 4), ("dst", 4), ("vc", 1), ("cls", 2), ("seq", 12), ("barrier", 12), ("ro", 1),
        ("ido", 1), ("pool", 1), ("ncells", 4), ("dwords", 7)]
READY = [("valid", 1), ("tag", TAG_W), ("plane", 2)] + META


def width(fields):
    return sum(w for _, w in fields)


def pack(fields, values):
    word = 0
    for name, w in fields:
        word = (word << w) | (values.get(name, 0) & ((1 << w) - 1))
    return word


def unpack(fields, word):
    values = {}
    for name, w in reversed(fields):
        values[name] = word & ((1 << w) - 1)
        word >>= w
    return values


def pack_array(fields, items):
    w = width(fields)
    word = 0
    for i, item in enumerate(items):
        word |= pack(fields, item) << (i * w)
    return word


def unpack_array(fields, word, count):
    w = width(fields)
    return [unpack(fields, (word >> (i * w)) & ((1 << w) - 1)) for i in range(count)]


def read_array(fields, handle, count):
    """Read packed items; the valid bit must be known, and every bit of a valid item."""
    bits = str(handle.value)
    w = width(fields)
    items = []
    for i in range(count):
        chunk = bits[len(bits) - (i + 1) * w:len(bits) - i * w]
        assert chunk[0] in "01", f"{handle._name} item {i}: valid bit is {chunk[0]}"
        if chunk[0] == "1":
            assert all(c in "01" for c in chunk), f"{handle._name} item {i}: unknown bits {chunk}"
            items.append(unpack(fields, int(chunk, 2)))
        else:
            items.append(unpack(fields, 0))
    return items


class SeqBench:
    """Drives enqueues, answers requests and lookups, and checks every output."""

    def __init__(self, dut, ports, planes, seed, port_id=1):
        self.dut = dut
        self.ports = ports
        self.planes = planes
        self.group = 256 // ports
        self.port_id = port_id
        self.rng = random.Random(seed)
        self.log = dut._log
        self.cycle = 0
        # Egress behaviour, changed by the tests
        self.deny_prob = 0.0
        self.deny_classes = set()
        self.release_prob = 1.0
        self.plane_choice = None
        # Denies forced on given requests: (egress, vc, class, seq) -> denies still to give
        self.forced_denies = {}
        # Pair the enqueues of a cycle so that the links they write meet on a table bank
        self.force_link_conflicts = False
        self.clear()

    def clear(self):
        """Forget everything, as after a reset."""
        # The ingress buffer's tag rule: lane 0 takes an even tag, or an odd one when no even
        # tag is free and lane 1 then waits, and lane 1 takes an odd tag
        self.free_tags = [deque(range(0, NUM_TAGS, 2)), deque(range(1, NUM_TAGS, 2))]
        self.tails = {}
        self.link_conflicts = 0
        self.pending = []
        self.tlps = {}
        self.next_seq = defaultdict(int)
        self.posted_enq = defaultdict(int)
        self.id_bar = defaultdict(int)
        self.granted_p = defaultdict(list)
        self.egress = {}
        self.rsp_due = defaultdict(dict)
        self.bal_due = {}
        self.bound = 0
        self.enqueued = 0
        self.requests = 0
        self.denies = 0
        self.retries = 0
        self.double_binds = 0
        self.double_requests = 0
        self.last_bound_seq = {}
        self.timings = []
        self.answer_log = []
        self.request_log = []
        self._answers_now = [None, None]
        self._ready_now = []

    # Stimulus

    def new_tlp(self, egress=None, vc=None, cls=None, ro=None, ido=None, rid_hash=None, ncells=None):
        rng = self.rng
        egress = rng.randrange(self.ports) if egress is None else egress
        vc = rng.randrange(2) if vc is None else vc
        cls = rng.choice([CLS_P, CLS_P, CLS_NP, CLS_CPL]) if cls is None else cls
        ro = (rng.random() < 0.2) if ro is None else ro
        ido = (cls == CLS_P and rng.random() < 0.3) if ido is None else ido
        rid_hash = rng.randrange(8) if rid_hash is None else rid_hash
        ncells = rng.randint(1, 9) if ncells is None else ncells
        base = (egress - self.port_id - 1) % self.ports
        h = (base + rid_hash) % self.group if ido else base
        return dict(egress=egress, vc=vc, cls=cls, ro=int(ro), ido=int(ido), rid_hash=rid_hash,
                    bucket=self.port_id * self.group + h, ncells=ncells,
                    dwords=min(69, ncells * 8 - rng.randrange(8)))

    def queue(self, tlp):
        self.pending.append(tlp)

    def _enqueue(self, tlp, tag):
        """Number the TLP and work out its barrier the way the specification states."""
        stream = (tlp["egress"], tlp["vc"], tlp["cls"])
        self.tails[stream] = tag
        domain = (tlp["egress"], tlp["vc"])
        t = dict(tlp)
        t.update(tag=tag, seq=self.next_seq[stream] % SEQ_MOD, order=self.next_seq[stream],
                 posted_before=self.posted_enq[domain], granted=False, bound=False,
                 enq_cycle=self.cycle)
        self.next_seq[stream] += 1
        if t["cls"] == CLS_P:
            t["id_bar"] = self.id_bar[(domain, t["rid_hash"])]
            self.id_bar[(domain, t["rid_hash"])] = (t["seq"] + 1) % SEQ_MOD
            self.posted_enq[domain] += 1
        self.tlps[tag] = t
        self.enqueued += 1
        return t

    # Clock and reset

    async def start(self, reset_cycles=4):
        self.dut.i_port_id.value = self.port_id
        self.dut.i_rst_n.value = 0
        self.dut.i_enq_flat.value = 0
        self.dut.i_rsp_flat.value = 0
        self.dut.i_bal_rsp_flat.value = 0
        # Hold the harness's lone tag tables idle
        for name in ("i_tbl_we", "i_tbl_waddr_flat", "i_tbl_wdata_flat", "i_tbl_wturn", "i_tbl_wslot_flat",
                     "i_tbl_wbank", "i_tbl_drop", "i_tbl_drop_slot_flat", "i_tbl_drop_addr_flat",
                     "i_tbl_re_one", "i_tbl_raddr_one_flat", "i_tbl_rslot_one_flat", "i_tbl_re_two",
                     "i_tbl_raddr_two_flat", "i_tbl_rslot_two_flat"):
            getattr(self.dut, name).value = 0
        cocotb.start_soon(Clock(self.dut.i_clk, 2500, unit="ps").start())
        for _ in range(reset_cycles):
            await FallingEdge(self.dut.i_clk)
        self.dut.i_rst_n.value = 1
        self.log.info("sequencer at %d ports and %d planes out of reset", self.ports, self.planes)

    async def reset(self, cycles):
        """Reset in mid-traffic and check that nothing leaves while reset is asserted."""
        self.dut.i_rst_n.value = 0
        self.dut.i_enq_flat.value = 0
        self.dut.i_rsp_flat.value = 0
        self.dut.i_bal_rsp_flat.value = 0
        for _ in range(cycles):
            await FallingEdge(self.dut.i_clk)
            self.cycle += 1
        self.dut.i_rst_n.value = 1
        for item in read_array(READY, self.dut.o_ready_flat, 2):
            assert not item["valid"], "ready push out of reset"
        self.clear()
        self.log.info("reset released at cycle %d, model cleared", self.cycle)

    # One cycle

    async def step(self):
        await FallingEdge(self.dut.i_clk)
        self.cycle += 1
        self._check_requests()
        self._check_lookups()
        self._present_lookup_answers()
        self._drive_enqueues()
        self._drive_answers()
        await Timer(500, unit="ps")
        self._check_ready()
        self._check_bind_pending()

    async def run(self, cycles, stimulus=None):
        for _ in range(cycles):
            if stimulus:
                stimulus(self)
            await self.step()

    async def drain(self, limit):
        """Run without new traffic until every TLP is bound or the watchdog fires."""
        for _ in range(limit):
            if not self.pending and all(t["bound"] or self._stuck(t) for t in self.tlps.values()):
                return
            await self.step()
        left = [t for t in self.tlps.values() if not t["bound"] and not self._stuck(t)]
        if left:
            t = left[0]
            s = (t["egress"] * 2 + t["vc"]) * 4 + t["cls"]
            u = self.dut.u_dut
            try:
                self.log.error("stream %d: count %s sent %s stale %s retry %s met %s req_ptr %s", s,
                               u.count_r[s].value, u.sent_r[s].value, u.stale_r[s].value,
                               u.retry_r[s].value, u.met_cnt_r[s].value, u.req_ptr_r[s].value)
            except AttributeError:
                pass
        raise AssertionError(f"watchdog: {len(left)} TLPs not bound after {limit} cycles, first {left[:2]}")

    def _stuck(self, t):
        return t["cls"] in self.deny_classes

    # Enqueue side

    def _tail_parity(self, tlp):
        """Parity of the tag that a TLP's links go behind, or None when its stream is empty."""
        tag = self.tails.get((tlp["egress"], tlp["vc"], tlp["cls"]))
        if tag is None or tag not in self.tlps or self.tlps[tag]["granted"]:
            return None
        return tag & 1

    def _pick_pair(self):
        """Move a pending TLP to the front pair whose stream tail shares the parity of the first's."""
        if len(self.pending) < 2:
            return
        first = self._tail_parity(self.pending[0])
        if first is None:
            return
        stream0 = (self.pending[0]["egress"], self.pending[0]["vc"], self.pending[0]["cls"])
        for i in range(1, len(self.pending)):
            t = self.pending[i]
            if (t["egress"], t["vc"], t["cls"]) != stream0 and self._tail_parity(t) == first:
                self.pending.insert(1, self.pending.pop(i))
                self.link_conflicts += 1
                return

    def _drive_enqueues(self):
        lanes = []
        if self.force_link_conflicts:
            self._pick_pair()
        for lane in range(2):
            if not self.pending:
                break
            if lane == 0:
                pool = self.free_tags[0] or self.free_tags[1]
            else:
                pool = self.free_tags[1] if lanes[0]["tag"] % 2 == 0 else None
            if not pool:
                break
            t = self._enqueue(self.pending.pop(0), pool.popleft())
            lanes.append(dict(valid=1, **{k: t[k] for k in ("tag", "egress", "vc", "cls", "ro", "ido",
                                                             "rid_hash", "bucket", "ncells", "dwords")}))
        while len(lanes) < 2:
            lanes.append({})
        self.dut.i_enq_flat.value = pack_array(VOQ_DESC, lanes)

    # Fake egress

    def _egress(self, e, vc, cls):
        key = (e, vc, cls)
        if key not in self.egress:
            self.egress[key] = dict(next_grant=0, denied=None, unreleased=deque())
        return self.egress[key]

    def _find(self, e, vc, cls, seq):
        for t in self.tlps.values():
            if (t["egress"], t["vc"], t["cls"], t["seq"]) == (e, vc, cls, seq) and not t["granted"]:
                return t
        raise AssertionError(f"request for no queued TLP: egress {e} vc {vc} class {cls} seq {seq}")

    def _grants_before(self, domain, cycle):
        return sum(1 for c in self.granted_p[domain] if c <= cycle)

    def _check_requests(self):
        reqs = read_array(RESV_REQ, self.dut.o_req_flat, self.ports)
        active = [e for e, r in enumerate(reqs) if r["valid"]]
        assert len(active) <= 2, f"cycle {self.cycle}: {len(active)} requests in one cycle"
        if len(active) == 2:
            self.double_requests += 1
        for e in active:
            r = reqs[e]
            self.requests += 1
            t = self._find(e, r["vc"], r["cls"], r["seq"])
            t.setdefault("request_cycle", self.cycle)
            self.request_log.append((self.cycle, (e, r["vc"], r["cls"]), r["seq"], r["retry"]))
            assert r["ncells"] == t["ncells"], f"request cell count {r['ncells']} for {t}"
            domain = (e, r["vc"])
            if r["cls"] != CLS_P and not (r["cls"] == CLS_CPL and t["ro"]):
                # Every earlier posted TLP of the domain must be granted first
                granted = self._grants_before(domain, self.cycle - 1)
                assert granted >= t["posted_before"], (
                    f"cycle {self.cycle}: class {r['cls']} seq {r['seq']} requested with "
                    f"{granted} of {t['posted_before']} earlier posted TLPs granted")
                t["restamp"] = self._grants_before(domain, self.cycle - 2) % SEQ_MOD
            answer = self._decide(e, r, t)
            self.rsp_due[self.cycle + RESV_LATENCY][e] = answer
            self.answer_log.append((self.cycle + RESV_LATENCY, (e, r["vc"], r["cls"]), r["seq"],
                                    answer["grant"]))

    def _decide(self, e, r, t):
        state = self._egress(e, r["vc"], r["cls"])
        answer = dict(valid=1, grant=0, pool=0, vc=r["vc"], cls=r["cls"], seq=r["seq"])
        if state["denied"] is not None:
            if not r["retry"]:
                return answer
            assert r["seq"] == state["denied"], f"retry names seq {r['seq']}, denied {state['denied']}"
            state["denied"] = None
            self.retries += 1
        else:
            assert not r["retry"], f"retry without a deny: {r}"
        assert r["seq"] == state["next_grant"] % SEQ_MOD, (
            f"egress {e} stream ({r['vc']},{r['cls']}): request seq {r['seq']}, "
            f"expected {state['next_grant'] % SEQ_MOD}")
        oldest = state["unreleased"][0] if state["unreleased"] else state["next_grant"]
        forced = (e, r["vc"], r["cls"], r["seq"])
        deny = (state["next_grant"] - oldest >= WINDOW or r["cls"] in self.deny_classes
                or self.rng.random() < self.deny_prob or self.forced_denies.get(forced, 0) > 0)
        if self.forced_denies.get(forced, 0) > 0:
            self.forced_denies[forced] -= 1
        if deny:
            state["denied"] = r["seq"]
            self.denies += 1
            return answer
        answer.update(grant=1, pool=self.rng.randrange(2))
        state["unreleased"].append(state["next_grant"])
        state["next_grant"] += 1
        return answer

    def _drive_answers(self):
        answers = self.rsp_due.pop(self.cycle, {})
        items = []
        for e in range(self.ports):
            a = answers.get(e, {})
            items.append(a)
            if a.get("grant"):
                t = self._find(e, a["vc"], a["cls"], a["seq"])
                t["granted"] = True
                t["pool"] = a["pool"]
                if a["cls"] == CLS_P:
                    self.granted_p[(e, a["vc"])].append(self.cycle)
        self.dut.i_rsp_flat.value = pack_array(RESV_RSP, items)
        # Release granted TLPs in order, slowly when a test asks for it
        for state in self.egress.values():
            if state["unreleased"] and self.rng.random() < self.release_prob:
                state["unreleased"].popleft()

    # Fake balancer

    def _check_lookups(self):
        reqs = read_array(BAL_REQ, self.dut.o_bal_req_flat, 2)
        for lane, r in enumerate(reqs):
            if r["valid"]:
                plane = self.rng.randrange(self.planes) if self.plane_choice is None else self.plane_choice
                self.bal_due[(self.cycle + BAL_LATENCY, lane)] = dict(valid=1, plane=plane, req=r)
        if reqs[1]["valid"]:
            assert reqs[0]["valid"], "lookup on lane 1 without lane 0"

    def _check_bind_pending(self):
        expect = 0
        for a in self._answers_now:
            if a:
                expect |= 1 << a["plane"]
        for item in self._ready_now:
            if item["valid"]:
                expect |= 1 << item["plane"]
        got = int(self.dut.o_bind_pending.value)
        assert got == expect, f"cycle {self.cycle}: bind pending {got:b}, expected {expect:b}"

    # Ready pushes

    def _present_lookup_answers(self):
        self._answers_now = [self.bal_due.pop((self.cycle, lane), None) for lane in range(2)]
        self.dut.i_bal_rsp_flat.value = pack_array(BAL_RSP, [
            dict(valid=1, plane=a["plane"]) if a else {} for a in self._answers_now])

    def _check_ready(self):
        items = read_array(READY, self.dut.o_ready_flat, 2)
        self._ready_now = items
        if items[0]["valid"] and items[1]["valid"]:
            self.double_binds += 1
        # Each lookup answer is pushed in its own cycle, on its own lane
        given = self._answers_now
        for lane in range(2):
            assert bool(items[lane]["valid"]) == bool(given[lane]), (
                f"cycle {self.cycle} lane {lane}: push {items[lane]['valid']} for answer {given[lane]}")
            if given[lane]:
                self._check_push(items[lane], given[lane])

    def _check_push(self, item, answer):
        tag = item["tag"]
        assert tag in self.tlps, f"push of unknown tag {tag}"
        t = self.tlps[tag]
        assert t["granted"] and not t["bound"], f"push of tag {tag} granted {t['granted']} bound {t['bound']}"
        expect = dict(src=self.port_id, dst=t["egress"], vc=t["vc"], cls=t["cls"], seq=t["seq"],
                      ro=t["ro"], ido=t["ido"], pool=t["pool"], ncells=t["ncells"], dwords=t["dwords"],
                      plane=answer["plane"])
        for key, value in expect.items():
            assert item[key] == value, f"push of tag {tag}: {key} {item[key]}, expected {value} ({t})"
        r = answer["req"]
        assert (r["bucket"], r["egress"], r["vc"]) == (t["bucket"], t["egress"], t["vc"]), (
            f"lookup {r} for tag {tag} ({t})")
        if t["cls"] == CLS_P and t["ido"]:
            assert item["barrier"] == t["id_bar"], f"ID barrier {item['barrier']}, expected {t['id_bar']}"
        elif t["cls"] == CLS_CPL and t["ro"]:
            assert item["barrier"] == t["posted_before"] % SEQ_MOD, "CPL with RO barrier"
        elif t["cls"] != CLS_P:
            assert item["barrier"] == t["restamp"], (
                f"restamped barrier {item['barrier']}, expected {t['restamp']} for {t}")
        stream = (t["egress"], t["vc"], t["cls"])
        last = self.last_bound_seq.get(stream)
        assert last is None or t["order"] == last + 1, f"stream {stream} bound {t['order']} after {last}"
        self.last_bound_seq[stream] = t["order"]
        t["bound"] = True
        self.bound += 1
        self.timings.append((t["request_cycle"] - t["enq_cycle"], self.cycle - t["enq_cycle"]))
        del self.tlps[tag]
        self.free_tags[tag % 2].append(tag)

    def summary(self):
        try:
            self.log.info("most link writes held at once since reset: order %d, two ahead %d",
                          int(self.dut.order_deepest.value), int(self.dut.skip_deepest.value))
        except (AttributeError, ValueError):
            pass
        self.log.info("cycle %d: %d enqueued, %d requests, %d denies, %d retries, %d bound, "
                      "%d cycles with two requests, %d with two binds", self.cycle, self.enqueued,
                      self.requests, self.denies, self.retries, self.bound, self.double_requests,
                      self.double_binds)
