"""Waiting cell buffer tests against a model of its bank placement rules."""
import os
import random

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import ReadOnly, RisingEdge

BANKS = 8
BANK_DEPTH = 64
WRITES = 4
READS = 4
FREES = 4
DATA_W = 256
INDEX_W = 6
ADDR_W = 9
CELLS = BANKS * BANK_DEPTH
URGENT_WAIT = 2
WAIT_BOUND = URGENT_WAIT + WRITES


class WaitCellBufModel:
    """Bank rules: one access per bank a cycle, reads first unless a write has waited two cycles."""

    def __init__(self):
        self.reset()

    def reset(self):
        self.free = [set(range(BANK_DEPTH)) for _ in range(BANKS)]
        self.mem = {}
        self.live = set()
        self.waited = [0] * WRITES
        self.waited_with_room = [0] * WRITES
        self.pending_reads = [None] * READS
        self.stats = {"writes": 0, "reads": 0, "denied": 0, "preempted": 0, "frees": 0,
                      "urgent": 0, "max_wait": 0, "min_free": CELLS, "stalls": 0}

    def total_free(self):
        return sum(len(f) for f in self.free)

    def check(self, offers, reads, frees, taken, addrs, grants):
        """Check one cycle's takes and grants against the rules, then apply it."""
        urgent = [offers[w] is not None and self.waited[w] >= URGENT_WAIT for w in range(WRITES)]
        read_wanted = {a >> INDEX_W for a in reads if a is not None}
        free_banks = {b for b in range(BANKS) if self.free[b]}
        idle_banks = free_banks - read_wanted

        # Writes go to free cells, one a bank
        written = {}
        for w in range(WRITES):
            if not taken[w]:
                continue
            assert offers[w] is not None, f"lane {w} taken without a write offered"
            addr = addrs[w]
            assert addr is not None, f"lane {w}: address is not 0 or 1"
            bank, index = addr >> INDEX_W, addr & (BANK_DEPTH - 1)
            assert index in self.free[bank], f"lane {w}: cell {addr:#x} written twice without a free"
            assert bank not in written, f"lanes {written.get(bank)} and {w} both write bank {bank}"
            written[bank] = w
            if not urgent[w]:
                assert bank not in read_wanted, (
                    f"lane {w} took bank {bank} from a reader before waiting {URGENT_WAIT} cycles")

        # Every bank that a waiting write could use is in use
        if any(offers[w] is not None and not taken[w] for w in range(WRITES)):
            missed = idle_banks - set(written)
            assert not missed, f"a write waits while banks {sorted(missed)} are free and unread"
        if any(urgent[w] and not taken[w] for w in range(WRITES)):
            for bank in free_banks:
                assert bank in written and urgent[written[bank]], (
                    f"an urgent write waits while bank {bank} has a free cell")

        # Reads take every bank that no write took, one reader a bank
        granted_banks = set()
        for r, addr in enumerate(reads):
            if grants[r]:
                assert addr is not None, f"reader {r} granted without a request"
                bank = addr >> INDEX_W
                assert bank not in written, f"reader {r} granted bank {bank}, which is written"
                assert bank not in granted_banks, f"two readers granted bank {bank}"
                granted_banks.add(bank)
        for bank in read_wanted - set(written):
            assert bank in granted_banks, f"no reader granted on bank {bank}, which is idle"

        # Bounded wait while the buffer holds a free cell
        room = self.total_free() > 0
        for w in range(WRITES):
            if offers[w] is not None and not taken[w] and room:
                self.waited_with_room[w] += 1
            else:
                self.waited_with_room[w] = 0
            assert self.waited_with_room[w] <= WAIT_BOUND, (
                f"lane {w} waited {self.waited_with_room[w]} cycles with free cells in the buffer")

        # Statistics
        stats = self.stats
        stats["writes"] += sum(taken)
        stats["urgent"] += sum(1 for w in range(WRITES) if taken[w] and urgent[w])
        stats["stalls"] += sum(1 for w in range(WRITES) if offers[w] is not None and not taken[w])
        stats["reads"] += sum(grants)
        stats["denied"] += sum(1 for a, g in zip(reads, grants) if a is not None and not g)
        stats["preempted"] += sum(1 for a, g in zip(reads, grants)
                                  if a is not None and not g and (a >> INDEX_W) in written)
        stats["frees"] += len(frees)
        stats["min_free"] = min(stats["min_free"], self.total_free())

        # Apply the cycle
        for w in range(WRITES):
            if taken[w]:
                addr = addrs[w]
                self.free[addr >> INDEX_W].discard(addr & (BANK_DEPTH - 1))
                self.mem[addr] = offers[w]
                self.live.add(addr)
                self.waited[w] = 0
            elif offers[w] is not None:
                self.waited[w] += 1
                stats["max_wait"] = max(stats["max_wait"], self.waited[w])
            else:
                self.waited[w] = 0
        self.pending_reads = [(a, self.mem[a]) if g else None for a, g in zip(reads, grants)]
        for addr in frees:
            self.free[addr >> INDEX_W].add(addr & (BANK_DEPTH - 1))
            self.live.discard(addr)


def pack(values, width):
    word = 0
    for i, v in enumerate(values):
        word |= (v or 0) << (i * width)
    return word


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


class Traffic:
    """Writers that hold each offer until taken, random readers and freers."""

    def __init__(self, rng):
        self.rng = rng
        self.offers = [None] * WRITES
        self.lane_writes = [0] * WRITES

    def drop(self):
        self.offers = [None] * WRITES

    def pick(self, model, mode):
        rng = self.rng
        live = sorted(model.live)
        free_count = model.total_free()

        # Offer new writes on idle lanes
        offer_rate = {"random": 0.5, "near_full": 0.9, "meet": 0.8, "fill": 1.0, "one_free": 1.0,
                      "drain": 0.0}[mode]
        for w in range(WRITES):
            if self.offers[w] is None and rng.random() < offer_rate:
                self.offers[w] = rng.getrandbits(DATA_W)

        # Free cells, few when the buffer is to stay near full
        if mode == "drain":
            count = FREES
        elif mode == "fill":
            count = 0
        elif mode == "one_free":
            count = 1
        elif mode == "near_full":
            count = rng.choice([0, 0, 0, 1, 2]) if free_count < 6 else 0
        elif mode == "meet":
            count = rng.choice([0, 1, 2, 3]) if free_count < 40 else rng.choice([0, 0, 1])
        else:
            count = rng.randrange(FREES + 1) if free_count < CELLS // 2 else rng.randrange(2)
        frees = rng.sample(live, min(len(live), count))
        free_set = set(frees)

        # Read cells that stay live, aimed at banks with free cells when reads meet writes
        readable = [a for a in live if a not in free_set]
        reads = [None] * READS
        if readable and mode not in ("drain", "fill"):
            target = [a for a in readable if model.free[a >> INDEX_W]]
            for r in range(READS):
                if rng.random() < 0.8:
                    pool = target if (mode in ("meet", "near_full", "one_free") and target) else readable
                    reads[r] = rng.choice(pool)
        return list(self.offers), reads, frees

    def taken(self, taken):
        for w in range(WRITES):
            if taken[w]:
                self.offers[w] = None
                self.lane_writes[w] += 1


async def cycle(dut, model, offers, reads, frees):
    """Drive one cycle, check it against the model and advance it."""
    dut.i_wr_valid.value = pack([int(d is not None) for d in offers], 1)
    dut.i_wr_data.value = pack(offers, DATA_W)
    dut.i_rd_valid.value = pack([int(a is not None) for a in reads], 1)
    dut.i_rd_addr.value = pack(reads, ADDR_W)
    dut.i_free_valid.value = pack([1] * len(frees), 1)
    dut.i_free_addr.value = pack(frees, ADDR_W)
    await ReadOnly()

    assert int(dut.o_free_cells.value) == model.total_free(), (
        f"free count {int(dut.o_free_cells.value)}, model {model.total_free()}")
    taken = [int(x) for x in lanes(dut.o_wr_taken.value, 1, WRITES)]
    addrs = lanes(dut.o_wr_addr.value, ADDR_W, WRITES)
    grants = [bool(x) for x in lanes(dut.o_rd_grant.value, 1, READS)]
    data_valid = lanes(dut.o_rd_data_valid.value, 1, READS)
    data = lanes(dut.o_rd_data.value, DATA_W, READS)
    for r, pending in enumerate(model.pending_reads):
        assert data_valid[r] == int(pending is not None), f"reader {r}: data valid wrong"
        if pending is not None:
            assert data[r] == pending[1], f"reader {r}: wrong data from cell {pending[0]:#x}"
    model.check(offers, reads, frees, taken, addrs, grants)

    await RisingEdge(dut.i_clk)
    return taken


async def run(dut, model, traffic, cycles, mode):
    for _ in range(cycles):
        offers, reads, frees = traffic.pick(model, mode)
        taken = await cycle(dut, model, offers, reads, frees)
        traffic.taken(taken)
    idle(dut)


async def drain(dut, model, traffic):
    """Finish the offered writes, free every live cell and check that none was lost."""
    while model.live or any(d is not None for d in traffic.offers):
        await run(dut, model, traffic, 1, "drain")
    await cycle(dut, model, [None] * WRITES, [None] * READS, [])
    assert model.total_free() == CELLS
    dut._log.info("drained: all %d cells free again", CELLS)


def log_stats(dut, name, model):
    s = model.stats
    dut._log.info(
        "%s: %d writes (%d urgent), %d write stalls, longest wait %d, %d reads granted, "
        "%d denied (%d to urgent writes), %d frees, lowest free count %d",
        name, s["writes"], s["urgent"], s["stalls"], s["max_wait"], s["reads"], s["denied"],
        s["preempted"], s["frees"], s["min_free"])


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


async def start(dut):
    cocotb.start_soon(Clock(dut.i_clk, 2500, unit="ps").start())
    model = WaitCellBufModel()
    await reset(dut, model)
    return model


@cocotb.test()
async def random_traffic(dut):
    """Random writes, reads and frees, then a reset in mid-traffic and a write right after it."""
    model = await start(dut)
    traffic = Traffic(random.Random(5))
    await run(dut, model, traffic, 2000, "random")
    log_stats(dut, "random", model)
    dut._log.info("reset in mid-traffic")
    await reset(dut, model)
    traffic.drop()
    await run(dut, model, traffic, 1500, "random")
    log_stats(dut, "after reset", model)
    await drain(dut, model, traffic)
    check_assertions()


@cocotb.test()
async def near_full(dut):
    """Occupancy held within a few cells of full, four writers offering nearly every cycle."""
    model = await start(dut)
    traffic = Traffic(random.Random(17))
    await run(dut, model, traffic, 3000, "near_full")
    log_stats(dut, "near full", model)
    assert model.stats["min_free"] == 0, "the buffer never filled"
    assert model.stats["stalls"] > 1000, "too few writes waited"
    await drain(dut, model, traffic)
    check_assertions()


@cocotb.test()
async def reads_meet_writes(dut):
    """Reads aimed at the banks that still have free cells, so writes wait and then take them."""
    model = await start(dut)
    traffic = Traffic(random.Random(29))
    await run(dut, model, traffic, 3000, "meet")
    log_stats(dut, "reads meet writes", model)
    assert model.stats["urgent"] > 100, "too few writes waited two cycles"
    assert model.stats["preempted"] > 100, "too few reads gave way to waiting writes"
    await drain(dut, model, traffic)
    check_assertions()


@cocotb.test()
async def lanes_take_turns(dut):
    """A full buffer gets one cell back a cycle while all four lanes offer, so lanes take turns."""
    model = await start(dut)
    traffic = Traffic(random.Random(41))
    while model.total_free() > 0:
        await run(dut, model, traffic, 1, "fill")
    dut._log.info("buffer full")
    traffic.lane_writes = [0] * WRITES
    await run(dut, model, traffic, 600, "one_free")
    log_stats(dut, "one free cell a cycle", model)
    dut._log.info("writes per lane: %s", traffic.lane_writes)
    assert min(traffic.lane_writes) >= 100, f"a lane was starved: {traffic.lane_writes}"
    await drain(dut, model, traffic)
    check_assertions()
