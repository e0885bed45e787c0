"""Cell buffer tests against a model of its placement, arbitration and free lists."""
import os
import random

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import ReadOnly, RisingEdge

BANKS = 8
BANK_DEPTH = 128
WRITES = 4
READS = 4
FREES = 4
DATA_W = 256
INDEX_W = 7
ADDR_W = 10
CELLS = BANKS * BANK_DEPTH
MARGIN = (WRITES - 1) * BANK_DEPTH + BANKS - WRITES + 2


class CellBufModel:
    """Placement from the ranking of the previous cycle's counts, writes before reads."""

    def __init__(self):
        self.reset()

    def reset(self):
        self.free = [set(range(BANK_DEPTH)) for _ in range(BANKS)]
        self.order = list(range(WRITES))
        self.prio = 0
        self.mem = {}
        self.live = set()
        self.pending_reads = [None] * READS

    def total_free(self):
        return sum(len(f) for f in self.free)

    def rank(self):
        counts = [len(f) for f in self.free]
        ranked = sorted(range(BANKS), key=lambda b: (-counts[b], b))
        return ranked[:WRITES]

    def write_addrs(self, valid):
        addrs = []
        slot = 0
        for w in range(WRITES):
            if valid[w]:
                bank = self.order[slot]
                assert self.free[bank], f"model: bank {bank} has no free cell"
                addrs.append((bank << INDEX_W) | min(self.free[bank]))
                slot += 1
            else:
                addrs.append(None)
        return addrs

    def read_grants(self, reads, written_banks):
        grants = []
        for r, addr in enumerate(reads):
            if addr is None:
                grants.append(False)
                continue
            bank = addr >> INDEX_W
            my_rank = (r - self.prio) % READS
            ok = bank not in written_banks
            for q, other in enumerate(reads):
                if q != r and other is not None and (other >> INDEX_W) == bank:
                    if (q - self.prio) % READS < my_rank:
                        ok = False
            grants.append(ok)
        return grants

    def step(self, wr_addrs, wr_data, reads, grants, frees):
        next_order = self.rank()
        for addr, data in zip(wr_addrs, wr_data):
            if addr is not None:
                bank, index = addr >> INDEX_W, addr & (BANK_DEPTH - 1)
                self.free[bank].discard(index)
                self.mem[addr] = data
                self.live.add(addr)
        self.pending_reads = [
            (addr, self.mem[addr]) if g else None for addr, g in zip(reads, grants)
        ]
        for addr in frees:
            self.free[addr >> INDEX_W].add(addr & (BANK_DEPTH - 1))
            self.live.discard(addr)
        self.order = next_order
        self.prio = (self.prio + 1) % READS


def pack(values, width):
    word = 0
    for i, v in enumerate(values):
        word |= (v or 0) << (i * width)
    return word


def unpack(word, width, count):
    return [(word >> (i * width)) & ((1 << width) - 1) for i in range(count)]


def lanes(value, width, count):
    """Split a bus into lanes, None for a lane that is not all 0 and 1."""
    text = str(value)
    result = []
    for i in range(count):
        lane = text[len(text) - (i + 1) * width:len(text) - i * width]
        result.append(int(lane, 2) if set(lane) <= {"0", "1"} else None)
    return result


def idle(dut):
    dut.i_wr_valid.value = 0
    dut.i_wr_data.value = 0
    dut.i_rd_valid.value = 0
    dut.i_rd_addr.value = 0
    dut.i_free_valid.value = 0
    dut.i_free_addr.value = 0


async def reset(dut, model):
    dut.i_rst_n.value = 0
    idle(dut)
    for _ in range(3):
        await RisingEdge(dut.i_clk)
    dut.i_rst_n.value = 1
    model.reset()


def write_pattern(rng, count, sparse):
    """Valid lanes for count writes, packed from lane 0 unless sparse."""
    lanes = list(range(WRITES))
    if sparse:
        rng.shuffle(lanes)
    chosen = set(lanes[:count])
    return [w in chosen for w in range(WRITES)]


async def run(dut, model, rng, cycles, mode, hold_banks=()):
    """Drive one phase of traffic and check every output against the model."""
    stats = {"writes": 0, "reads": 0, "denied": 0, "frees": 0, "min_free": CELLS}
    for _ in range(cycles):
        live = sorted(model.live)

        # Pick frees first, so that writes can use their room next cycle
        if mode == "drain":
            frees = live[:FREES]
        elif mode == "imbalance":
            candidates = [a for a in live if (a >> INDEX_W) not in hold_banks]
            frees = candidates[:FREES]
        elif mode == "near_full":
            frees = rng.sample(live, min(len(live), rng.choice([0, 0, 1, 2, 4])))
        else:
            frees = rng.sample(live, min(len(live), rng.randrange(FREES + 1)))
        free_set = set(frees)

        # Keep the margin held back
        room = model.total_free() - MARGIN
        if mode == "drain":
            count = 0
        elif mode in ("near_full", "imbalance"):
            count = min(WRITES, room)
        else:
            target = rng.randrange(WRITES + 1)
            if CELLS - model.total_free() > CELLS // 2:
                target = rng.randrange(3)
            count = min(target, room)
        count = max(count, 0)
        valid = write_pattern(rng, count, sparse=(mode == "random" and rng.random() < 0.3))
        data = [rng.getrandbits(DATA_W) if v else 0 for v in valid]
        wr_addrs = model.write_addrs(valid)
        written_banks = {a >> INDEX_W for a in wr_addrs if a is not None}

        # Pick reads, aimed at written banks when conflicts are forced
        readable = [a for a in live if a not in free_set]
        reads = [None] * READS
        if readable:
            for r in range(READS):
                if rng.random() < 0.7:
                    if mode == "conflict":
                        pool = [a for a in readable if (a >> INDEX_W) in written_banks]
                        if not pool or rng.random() < 0.3:
                            bank = rng.randrange(BANKS)
                            pool = [a for a in readable if (a >> INDEX_W) == bank] or readable
                        reads[r] = rng.choice(pool)
                    else:
                        reads[r] = rng.choice(readable)
        grants = model.read_grants(reads, written_banks)

        # Drive the cycle
        dut.i_wr_valid.value = pack([int(v) for v in valid], 1)
        dut.i_wr_data.value = pack(data, DATA_W)
        dut.i_rd_valid.value = pack([int(a is not None) for a in reads], 1)
        dut.i_rd_addr.value = pack(reads, ADDR_W)
        dut.i_free_valid.value = pack([1] * len(frees), 1)
        dut.i_free_addr.value = pack(frees, ADDR_W)
        await ReadOnly()

        # Check against the model
        assert int(dut.o_free_cells.value) == model.total_free(), "free count differs"
        got_addrs = lanes(dut.o_wr_addr.value, ADDR_W, WRITES)
        for w in range(WRITES):
            if valid[w]:
                assert got_addrs[w] == wr_addrs[w], (
                    f"write lane {w}: address {got_addrs[w]:#x}, expected {wr_addrs[w]:#x}")
        got_grants = unpack(int(dut.o_rd_grant.value), 1, READS)
        assert got_grants == [int(g) for g in grants], f"grants {got_grants}, expected {grants}"
        got_valid = unpack(int(dut.o_rd_data_valid.value), 1, READS)
        got_data = lanes(dut.o_rd_data.value, DATA_W, READS)
        for r, pending in enumerate(model.pending_reads):
            assert got_valid[r] == int(pending is not None), f"reader {r} data valid"
            if pending is not None:
                assert got_data[r] == pending[1], f"reader {r}: wrong data from {pending[0]:#x}"

        stats["writes"] += count
        stats["reads"] += sum(grants)
        stats["denied"] += sum(1 for a, g in zip(reads, grants) if a is not None and not g)
        stats["frees"] += len(frees)
        stats["min_free"] = min(stats["min_free"], model.total_free())
        await RisingEdge(dut.i_clk)
        model.step(wr_addrs, data, reads, grants, frees)
    idle(dut)
    return stats


def assertion_failures():
    """Count the design's assertion failures in the simulator log written so far."""
    results = os.environ.get("COCOTB_RESULTS_FILE")
    if not results:
        return 0
    log = os.path.join(os.path.dirname(results), "sim.log")
    if not os.path.exists(log):
        return 0
    with open(log, errors="replace") as handle:
        return sum(1 for line in handle if "ProcAssertFail" in line)


def check_assertions():
    assert assertion_failures() == 0, "a design assertion failed, see the simulator log"


def log_stats(dut, name, stats):
    dut._log.info(
        "%s: %d writes, %d reads granted, %d denied, %d frees, lowest free count %d",
        name, stats["writes"], stats["reads"], stats["denied"], stats["frees"], stats["min_free"])


async def start(dut):
    cocotb.start_soon(Clock(dut.i_clk, 2500, unit="ps").start())
    model = CellBufModel()
    await reset(dut, model)
    return model


@cocotb.test()
async def random_traffic(dut):
    """Random writes, reads and frees, sparse write lanes, then a reset in mid-traffic."""
    model = await start(dut)
    rng = random.Random(11)
    log_stats(dut, "random", await run(dut, model, rng, 1500, "random"))
    dut._log.info("reset in mid-traffic")
    await reset(dut, model)
    log_stats(dut, "after reset", await run(dut, model, rng, 800, "random"))
    check_assertions()


@cocotb.test()
async def near_full(dut):
    """Occupancy held at capacity less the margin, four writes a cycle whenever room allows."""
    model = await start(dut)
    rng = random.Random(23)
    stats = await run(dut, model, rng, 2500, "near_full")
    log_stats(dut, "near full", stats)
    assert stats["min_free"] == MARGIN, "the test never reached the margin"
    check_assertions()


@cocotb.test()
async def bank_imbalance(dut):
    """Frees only from three banks, so the other five fill up and the placement is cornered."""
    model = await start(dut)
    rng = random.Random(31)
    for hold in [(3, 4, 5, 6, 7), (0, 1, 2, 3, 4), (0, 2, 4, 6, 7)]:
        stats = await run(dut, model, rng, 1200, "imbalance", hold_banks=hold)
        counts = [len(f) for f in model.free]
        log_stats(dut, f"imbalance, banks {hold} held", stats)
        dut._log.info("free cells per bank: %s", counts)
        assert stats["min_free"] <= MARGIN + WRITES, "the test never came near the margin"
        held_free = sum(counts[b] for b in hold)
        assert held_free <= 3 * len(hold), f"held banks still have {held_free} free cells"
        while model.live:
            await run(dut, model, rng, 1, "drain")
    check_assertions()


@cocotb.test()
async def forced_conflicts(dut):
    """Reads aimed at banks written in the same cycle and at one bank from several readers."""
    model = await start(dut)
    rng = random.Random(47)
    stats = await run(dut, model, rng, 2000, "conflict")
    log_stats(dut, "conflicts", stats)
    assert stats["denied"] > 500, "too few conflicts were forced"
    check_assertions()
