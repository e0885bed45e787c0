"""Tag table tests: two banks by tag parity, writes that wait for their bank, reads taken forward."""
import random

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, Timer

from seq_model import NUM_TAGS, TAG_W

WIDTH = 28
WAITS = 4


class TableBench:
    """Drives both table instances of the harness and checks every read against a model."""

    def __init__(self, dut, seed):
        self.dut = dut
        self.rng = random.Random(seed)
        self.log = dut._log
        self.mem = {}
        self.queued = [0, 0]
        self.max_queued = [0, 0]
        self.waits = 0
        self.reads = 0
        self.next_cycle_reads = 0
        self.expect = {"one": [None, None], "two": [None, None]}
        self.cycle = 0

    async def start(self):
        dut = self.dut
        dut.i_port_id.value = 1
        dut.i_enq_flat.value = 0
        dut.i_rsp_flat.value = 0
        dut.i_bal_rsp_flat.value = 0
        self._idle()
        dut.i_rst_n.value = 0
        cocotb.start_soon(Clock(dut.i_clk, 2500, unit="ps").start())
        for _ in range(4):
            await FallingEdge(dut.i_clk)
        dut.i_rst_n.value = 1
        self.log.info("tag table harness out of reset, %d tags, %d waits a bank", NUM_TAGS, WAITS)

    def _idle(self):
        dut = self.dut
        dut.i_tbl_we.value = 0
        dut.i_tbl_re_one.value = 0
        dut.i_tbl_re_two.value = 0
        dut.i_tbl_waddr_flat.value = 0
        dut.i_tbl_wdata_flat.value = 0
        dut.i_tbl_raddr_one_flat.value = 0
        dut.i_tbl_raddr_two_flat.value = 0

    def room(self, bank, pushes):
        """Whether the bank's queue takes `pushes` more writes this cycle."""
        return max(self.queued[bank] - 1, 0) + pushes <= WAITS

    @staticmethod
    def _flat(values, width):
        word = 0
        for i, v in enumerate(values):
            word |= (v & ((1 << width) - 1)) << (i * width)
        return word

    async def cycle_with(self, writes=(), reads_one=(), reads_two=()):
        """Present writes and reads for one cycle, then check the data of the reads before."""
        dut = self.dut
        await FallingEdge(dut.i_clk)
        self.cycle += 1
        self._check()
        assert len(writes) <= 2 and len(reads_one) <= 2 and len(reads_two) <= 2
        if len(writes) == 2:
            assert writes[0][0] != writes[1][0]
        if len(reads_one) == 2:
            assert reads_one[0] % 2 != reads_one[1] % 2, "one copy reads two banks at most"
        we = 0
        addrs = [0, 0]
        datas = [0, 0]
        for lane, (tag, data) in enumerate(writes):
            we |= 1 << lane
            addrs[lane] = tag
            datas[lane] = data
        # Reads see the writes presented in earlier cycles
        for name, reads, prefix in (("one", reads_one, "one"), ("two", reads_two, "two")):
            re = 0
            raddrs = [0, 0]
            for lane, tag in enumerate(reads):
                re |= 1 << lane
                raddrs[lane] = tag
                self.expect[name][lane] = (tag, self.mem.get(tag))
                self.reads += 1
            getattr(dut, f"i_tbl_re_{prefix}").value = re
            getattr(dut, f"i_tbl_raddr_{prefix}_flat").value = self._flat(raddrs, TAG_W)
            for lane in range(len(reads), 2):
                self.expect[name][lane] = None
        dut.i_tbl_we.value = we
        dut.i_tbl_waddr_flat.value = self._flat(addrs, TAG_W)
        dut.i_tbl_wdata_flat.value = self._flat(datas, WIDTH)
        # Track the queues the way the table fills them
        pushes = [0, 0]
        for tag, data in writes:
            pushes[tag % 2] += 1
            self.mem[tag] = data
        for b in range(2):
            assert self.room(b, pushes[b]), f"bank {b} queue over {WAITS}"
            self.queued[b] = max(self.queued[b] - 1, 0) + pushes[b]
            self.max_queued[b] = max(self.max_queued[b], self.queued[b])
            if self.queued[b] > 1:
                self.waits += 1

    def _check(self):
        for name in ("one", "two"):
            bits = str(getattr(self.dut, f"o_tbl_rdata_{name}_flat").value)
            for lane in range(2):
                exp = self.expect[name][lane]
                if exp is None or exp[1] is None:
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


async def start(dut, seed):
    bench = TableBench(dut, seed)
    await bench.start()
    return bench


@cocotb.test()
async def test_table_bank_waits(dut):
    """Both writes of a cycle on one bank: the second waits, and a read in the next cycle takes it."""
    bench = await start(dut, 21)
    rng = bench.rng
    evens = list(range(0, NUM_TAGS, 2))
    odds = list(range(1, NUM_TAGS, 2))
    for i in range(2000):
        bank = rng.randrange(2)
        pool = evens if bank == 0 else odds
        writes = []
        if bench.room(bank, 2):
            a, b = rng.sample(pool, 2)
            writes = [(a, rng.getrandbits(WIDTH)), (b, rng.getrandbits(WIDTH))]
        elif bench.room(1 - bank, 1):
            other = odds if bank == 0 else evens
            writes = [(rng.choice(other), rng.getrandbits(WIDTH))]
        await bench.cycle_with(writes)
        # Read the written entries in the next cycle, the waiting one included
        if writes:
            tags = [t for t, _ in writes]
            one = tags[:1] if len(tags) == 1 or tags[0] % 2 == tags[1] % 2 else tags
            await bench.cycle_with(reads_one=one, reads_two=tags)
            bench.next_cycle_reads += len(tags)
    await bench.flush()
    bench.log.info("%d reads checked, %d of them in the cycle after their write; %d cycles with a write "
                   "waiting; deepest queues %s of %d", bench.reads, bench.next_cycle_reads, bench.waits,
                   bench.max_queued, WAITS)
    assert bench.waits > 500, f"only {bench.waits} waits"
    assert max(bench.max_queued) >= 2


@cocotb.test()
async def test_table_queue_full(dut):
    """Writes pile up on one bank to the queue's depth, and reads of every queued entry come forward."""
    bench = await start(dut, 22)
    rng = bench.rng
    for round_ in range(200):
        bank = round_ % 2
        pool = list(range(bank, NUM_TAGS, 2))
        tags = rng.sample(pool, 2 * (WAITS - 1))
        written = []
        for i in range(0, len(tags), 2):
            pair = [(tags[i], rng.getrandbits(WIDTH)), (tags[i + 1], rng.getrandbits(WIDTH))]
            if not bench.room(bank, 2):
                break
            # Read the entries written so far while the queue still holds them
            one = [written[-1]] if written else []
            two = written[-2:]
            await bench.cycle_with(pair, reads_one=one, reads_two=two)
            written += [t for t, _ in pair]
        for i in range(0, len(written), 2):
            await bench.cycle_with(reads_one=written[i:i + 1], reads_two=written[i:i + 2])
    await bench.flush()
    bench.log.info("%d reads checked, deepest queues %s of %d", bench.reads, bench.max_queued, WAITS)
    assert max(bench.max_queued) == WAITS


@cocotb.test()
async def test_table_near_full(dut):
    """Every tag written, then rewritten in random order with reads of both banks each cycle."""
    bench = await start(dut, 23)
    rng = bench.rng
    evens = list(range(0, NUM_TAGS, 2))
    odds = list(range(1, NUM_TAGS, 2))
    for e, o in zip(evens, odds):
        await bench.cycle_with([(e, rng.getrandbits(WIDTH)), (o, rng.getrandbits(WIDTH))])
    await bench.flush()
    bench.log.info("all %d tags written", NUM_TAGS)
    last = []
    for _ in range(3000):
        writes = []
        lanes = rng.sample([0, 1, 0, 1], 2)
        for bank in lanes:
            if rng.random() < 0.8 and bench.room(bank, 1 + sum(1 for t, _ in writes if t % 2 == bank)):
                pool = evens if bank == 0 else odds
                tag = rng.choice(pool)
                if all(tag != t for t, _ in writes):
                    writes.append((tag, rng.getrandbits(WIDTH)))
        reads_two = [rng.randrange(NUM_TAGS) for _ in range(2)]
        if last:
            reads_two[0] = last[0]
        first = rng.choice(evens)
        reads_one = [first, rng.choice(odds)]
        if last:
            reads_one[last[0] % 2] = last[0]
        await bench.cycle_with(writes, reads_one=reads_one, reads_two=reads_two)
        last = [t for t, _ in writes]
    await bench.flush()
    bench.log.info("%d reads checked over every tag, %d cycles with a write waiting, deepest queues %s",
                   bench.reads, bench.waits, bench.max_queued)
    assert bench.waits > 100
