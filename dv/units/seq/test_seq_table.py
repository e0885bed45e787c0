"""Tag table tests: two banks by tag parity, link writes held per slot, reads taken forward."""
import random
from collections import deque

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge

from seq_model import NUM_TAGS, TAG_W

WIDTH = 28
SLOTS = 6
SLOT_W = 3


def flat(values, width):
    word = 0
    for i, v in enumerate(values):
        word |= (v & ((1 << width) - 1)) << (i * width)
    return word


class TableBench:
    """Drives both slotted tables of the harness like streams of links, and checks every read.

    Each slot behaves as a stream: a turn of the slot on lane l brings a new tag of parity l,
    and, if the slot has a newest tag, a link written at that tag. The model holds the link
    that cannot take the lane's bank, exactly as the table must.
    """

    def __init__(self, dut, seed):
        self.dut = dut
        self.rng = random.Random(seed)
        self.log = dut._log
        self.links = {}          # tag -> (slot, data) of every link presented and not dropped
        self.newest = [None] * SLOTS
        self.held = [None] * SLOTS
        self.free = [deque(range(0, NUM_TAGS, 2)), deque(range(1, NUM_TAGS, 2))]
        self.live = deque()      # tags in use, oldest first
        self.expect = {"one": [None, None], "two": [None, None]}
        self.reads = 0
        self.held_count = 0
        self.held_reads = 0
        self.most_held = 0
        self.drops = 0
        self.cycle = 0

    async def start(self):
        dut = self.dut
        dut.i_port_id.value = 1
        dut.i_enq_flat.value = 0
        dut.i_rsp_flat.value = 0
        dut.i_bal_rsp_flat.value = 0
        self._drive([], [], [], [])
        dut.i_rst_n.value = 0
        cocotb.start_soon(Clock(dut.i_clk, 2500, unit="ps").start())
        for _ in range(4):
            await FallingEdge(dut.i_clk)
        dut.i_rst_n.value = 1
        self.log.info("tag table harness out of reset, %d tags, %d slots", NUM_TAGS, SLOTS)

    def _drive(self, turns, drops, reads_one, reads_two):
        dut = self.dut
        we = turn = bank = 0
        addrs, datas, slots = [0, 0], [0, 0], [0, 0]
        for lane, t in enumerate(turns):
            if t is None:
                continue
            turn |= 1 << lane
            bank |= (t["tag"] & 1) << lane
            slots[lane] = t["slot"]
            if t["link"] is not None:
                we |= 1 << lane
                addrs[lane], datas[lane] = t["link"]
        dut.i_tbl_we.value = we
        dut.i_tbl_wturn.value = turn
        dut.i_tbl_wbank.value = bank
        dut.i_tbl_waddr_flat.value = flat(addrs, TAG_W)
        dut.i_tbl_wdata_flat.value = flat(datas, WIDTH)
        dut.i_tbl_wslot_flat.value = flat(slots, SLOT_W)
        dut.i_tbl_drop.value = sum(1 << k for k in range(len(drops)))
        dut.i_tbl_drop_slot_flat.value = flat(([d[0] for d in drops] + [0, 0])[:2], SLOT_W)
        dut.i_tbl_drop_addr_flat.value = flat(([d[1] for d in drops] + [0, 0])[:2], TAG_W)
        for name, reads in (("one", reads_one), ("two", reads_two)):
            getattr(dut, f"i_tbl_re_{name}").value = (1 << len(reads)) - 1
            getattr(dut, f"i_tbl_raddr_{name}_flat").value = flat((list(reads) + [0, 0])[:2], TAG_W)
            getattr(dut, f"i_tbl_rslot_{name}_flat").value = flat(
                ([self.links[t][0] for t in reads] + [0, 0])[:2], SLOT_W)

    def _retire(self, tag):
        """Free a tag, dropping a link held at it, as a grant does."""
        drop = None
        for s in range(SLOTS):
            if self.held is not None and self.held[s] is not None and self.held[s][0] == tag:
                drop = (s, tag)
                self.held[s] = None
            if self.newest[s] == tag:
                self.newest[s] = None
        self.links.pop(tag, None)
        self.free[tag & 1].append(tag)
        return drop

    def _turn(self, lane, slot, with_link=True):
        """Take a new tag of the lane's parity for a slot, and the link at the slot's newest tag."""
        tag = self.free[lane].popleft()
        self.live.append(tag)
        link = None
        if with_link and self.newest[slot] is not None:
            link = (self.newest[slot], self.rng.getrandbits(WIDTH))
        return dict(slot=slot, tag=tag, link=link)

    def _resolve(self, t):
        """Write the held link or the new one, whichever lies on the lane's bank, hold the other."""
        bank = t["tag"] & 1
        held = self.held[t["slot"]]
        new = t["link"]
        if held is not None and new is not None:
            assert held[0] & 1 != new[0] & 1, "model: held and new link on one bank"
        keep = None
        for link in (held, new):
            if link is not None and link[0] & 1 != bank:
                keep = link
        self.held[t["slot"]] = keep
        if new is not None:
            self.links[new[0]] = (t["slot"], new[1])
            if keep is new:
                self.held_count += 1
        self.newest[t["slot"]] = t["tag"]

    async def cycle_with(self, turns=(), retire=0, reads=0, recent=()):
        """Present one cycle: slot turns (lane 0 even tag, lane 1 odd), tags retired, reads."""
        dut = self.dut
        await FallingEdge(dut.i_clk)
        self.cycle += 1
        self._check()
        drops = []
        for _ in range(retire):
            # Retire the oldest tag but the slots' newest, which stay in use as a stream's tail does
            if len(self.live) > 8:
                tag = next(t for t in self.live if t not in self.newest)
                self.live.remove(tag)
                d = self._retire(tag)
                if d is not None:
                    drops.append(d)
                    self.drops += 1
        # Reads see the links presented in earlier cycles only
        known = [t for t in recent if t in self.links] + list(self.rng.sample(
            sorted(self.links), min(reads, len(self.links))))
        reads_two = known[:2]
        reads_one = []
        for t in known:
            if all(t & 1 != r & 1 for r in reads_one):
                reads_one.append(t)
        reads_one = reads_one[:2]
        for name, rd in (("one", reads_one), ("two", reads_two)):
            for lane in range(2):
                if lane < len(rd):
                    self.expect[name][lane] = (rd[lane], self.links[rd[lane]][1])
                    self.reads += 1
                    slot = self.links[rd[lane]][0]
                    if self.held[slot] is not None and self.held[slot][0] == rd[lane]:
                        self.held_reads += 1
                else:
                    self.expect[name][lane] = None
        lane_turns = [None, None]
        for lane, t in enumerate(turns):
            if t is not None:
                lane_turns[lane] = t
        self._drive(lane_turns, drops, reads_one, reads_two)
        for t in lane_turns:
            if t is not None:
                self._resolve(t)
        self.most_held = max(self.most_held, sum(h is not None for h in self.held))

    def _check(self):
        for name in ("one", "two"):
            bits = str(getattr(self.dut, f"o_tbl_rdata_{name}_flat").value)
            for lane in range(2):
                exp = self.expect[name][lane]
                if exp is None:
                    continue
                field = bits[len(bits) - (lane + 1) * WIDTH:len(bits) - lane * WIDTH]
                assert set(field) <= {"0", "1"}, f"cycle {self.cycle}: table {name} read {lane} unknown"
                got = int(field, 2)
                assert got == exp[1], (f"cycle {self.cycle}: table {name} read {lane} of tag {exp[0]} "
                                       f"gave {got:#x}, expected {exp[1]:#x}")
            self.expect[name] = [None, None]

    async def flush(self):
        await self.cycle_with()
        await self.cycle_with()

    def report(self, what):
        self.log.info("%s: %d reads checked, %d of a held link; %d links held, at most %d of %d slots "
                      "at once; %d held links dropped", what, self.reads, self.held_reads, self.held_count,
                      self.most_held, SLOTS, self.drops)


async def start(dut, seed):
    bench = TableBench(dut, seed)
    await bench.start()
    return bench


@cocotb.test()
async def test_table_held_writes(dut):
    """Both links of a cycle on one bank: one is written, the other held, and read the next cycle."""
    bench = await start(dut, 21)
    # Give slots 0 and 1 an even newest tag
    await bench.cycle_with([bench._turn(0, 0)])
    await bench.cycle_with([bench._turn(0, 1)])
    for i in range(600):
        # Lane 0 links at slot 0's newest tag, lane 1 at slot 1's; after a few rounds the tails
        # of both fall on any parity, so every combination of held and new links occurs
        a, b = (0, 1) if i % 2 == 0 else (1, 0)
        t0 = bench._turn(0, a)
        t1 = bench._turn(1, b)
        links = [t["link"][0] for t in (t0, t1) if t["link"] is not None]
        await bench.cycle_with([t0, t1], retire=2 if len(bench.live) > 40 else 0)
        await bench.cycle_with(recent=links)
    await bench.flush()
    bench.report("paired turns of two slots")
    assert bench.held_count > 200 and bench.held_reads > 50


@cocotb.test()
async def test_table_same_slot(dut):
    """Both lanes of a cycle in one slot, as two enqueues of one stream, with reads right behind."""
    bench = await start(dut, 22)
    recent = []
    for i in range(800):
        slot = bench.rng.randrange(SLOTS)
        if bench.rng.random() < 0.5:
            turns = [bench._turn(0, slot), bench._turn(1, slot, with_link=False)]
            turns[1]["link"] = (turns[0]["tag"], bench.rng.getrandbits(WIDTH))
        else:
            turns = [bench._turn(0, slot), bench._turn(1, (slot + 1) % SLOTS)]
        await bench.cycle_with(turns, retire=2 if len(bench.live) > 60 else 0, recent=recent)
        recent = [t["link"][0] for t in turns if t["link"] is not None]
    await bench.flush()
    bench.report("one slot on both lanes")
    assert bench.held_count > 100


@cocotb.test()
async def test_table_near_full(dut):
    """Every tag in use, random turns, drops and reads of held, staged and written links."""
    bench = await start(dut, 23)
    rng = bench.rng
    recent = []
    for _ in range(4000):
        turns = [None, None]
        for lane in range(2):
            if rng.random() < 0.8 and bench.free[lane] and (lane == 0 or turns[0] is None or
                                                            turns[0]["tag"] & 1 == 0):
                slot = rng.randrange(SLOTS)
                if turns[0] is not None and turns[0]["slot"] == slot:
                    t = bench._turn(lane, slot, with_link=False)
                    t["link"] = (turns[0]["tag"], rng.getrandbits(WIDTH))
                else:
                    t = bench._turn(lane, slot)
                turns[lane] = t
        full = len(bench.live) > NUM_TAGS - 8
        await bench.cycle_with(turns, retire=2 if full or rng.random() < 0.45 else 0, reads=2,
                               recent=recent)
        recent = [t["link"][0] for t in turns if t is not None and t["link"] is not None]
    await bench.flush()
    bench.report("random turns over every tag")
    assert bench.held_count > 500 and bench.drops > 0 and bench.held_reads > 100
