"""RAM wrapper tests on the macro models against a model of a RAM."""
import random

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import ReadOnly, RisingEdge

ADDR_MAX = 12
WIDTH_MAX = 300

# Shapes as the harness lists them, with the macro each should be tiled on
SP_SHAPES = [(64, 256, "g_64x256", 1), (200, 70, "g_256x32", 3), (1000, 34, "g_256x34", 4),
             (4096, 39, "g_2048x39", 2), (300, 64, "g_128x64", 3), (16, 8, None, 0),
             (130, 300, "g_256x34", 9), (128, 32, None, 0)]
TP_SHAPES = [(128, 64, "g_128x64", 1), (100, 100, "g_128x64", 2), (64, 128, "g_64x64", 2),
             (96, 46, "g_32x46", 3), (20, 20, None, 0), (200, 50, "g_128x64", 2), (64, 64, None, 0)]


class RamModel:
    """A RAM whose read data appears the cycle after the read and holds until the next read."""

    def __init__(self, depth, width):
        self.depth = depth
        self.width = width
        self.mem = {}
        self.out = None

    def step(self, read_addr, write_addr, write_data):
        """One clock edge: the read sees the words as they were before this edge's write."""
        if read_addr is not None:
            self.out = self.mem.get(read_addr)
        if write_addr is not None:
            self.mem[write_addr] = write_data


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


def count_tiles(scope, kind):
    """Count the macros of one kind under a wrapper's tile blocks."""
    found = 0
    macro = scope.u_ram.g_macro
    for row in macro.g_row_tiles:
        for tile in row.g_tile:
            if hasattr(tile, kind):
                found += 1
    return found


def pick_address(rng, depth, recent):
    """Mostly random addresses, some repeated so that reads meet recent writes."""
    if recent and rng.random() < 0.4:
        return rng.choice(recent)
    if rng.random() < 0.1:
        return rng.choice([0, depth - 1])
    return rng.randrange(depth)


@cocotb.test()
async def tiling(dut):
    """Every shape over 4,096 bits sits on the expected macro kind and count, others on flops."""
    for i, (depth, width, kind, tiles) in enumerate(SP_SHAPES):
        scope = dut.g_sp[i]
        if kind is None:
            assert hasattr(scope.u_ram, "g_flops"), f"one-port {depth}x{width} is not on flops"
        else:
            found = count_tiles(scope, kind)
            assert found == tiles, f"one-port {depth}x{width}: {found} {kind} macros, expected {tiles}"
        dut._log.info("one-port %dx%d: %s", depth, width, f"{tiles} x {kind}" if kind else "flops")
    for i, (depth, width, kind, tiles) in enumerate(TP_SHAPES):
        scope = dut.g_tp[i]
        if kind is None:
            assert hasattr(scope.u_ram, "g_flops"), f"two-port {depth}x{width} is not on flops"
        else:
            found = count_tiles(scope, kind)
            assert found == tiles, f"two-port {depth}x{width}: {found} {kind} macros, expected {tiles}"
        dut._log.info("two-port %dx%d: %s", depth, width, f"{tiles} x {kind}" if kind else "flops")


@cocotb.test()
async def random_access(dut):
    """Random reads and writes on every shape, with reads of words written the same cycle."""
    cocotb.start_soon(Clock(dut.i_clk, 2500, unit="ps").start())
    rng = random.Random(3)
    sp_models = [RamModel(d, w) for d, w, _, _ in SP_SHAPES]
    tp_models = [RamModel(d, w) for d, w, _, _ in TP_SHAPES]
    sp_recent = [[] for _ in SP_SHAPES]
    tp_recent = [[] for _ in TP_SHAPES]
    checked = 0
    same_cycle = 0
    cycles = 4000

    for cycle in range(cycles):
        # One-port: one access a cycle, a read or a write
        sp_ce, sp_we, sp_addr, sp_data, sp_ops = [], [], [], [], []
        for i, model in enumerate(sp_models):
            op = rng.choice(["idle", "read", "read", "write", "write"])
            addr = pick_address(rng, model.depth, sp_recent[i])
            data = rng.getrandbits(model.width)
            sp_ce.append(int(op != "idle"))
            sp_we.append(int(op == "write"))
            sp_addr.append(addr)
            sp_data.append(data)
            sp_ops.append(op)
            if op == "write":
                sp_recent[i] = (sp_recent[i] + [addr])[-8:]

        # Two-port: a read and a write each cycle or not, sometimes at one address
        tp_re, tp_we, tp_raddr, tp_waddr, tp_data = [], [], [], [], []
        for i, model in enumerate(tp_models):
            read = rng.random() < 0.7
            write = rng.random() < 0.6
            waddr = pick_address(rng, model.depth, tp_recent[i])
            raddr = waddr if (read and write and rng.random() < 0.3) else \
                pick_address(rng, model.depth, tp_recent[i])
            if read and write and raddr == waddr:
                same_cycle += 1
            tp_re.append(int(read))
            tp_we.append(int(write))
            tp_raddr.append(raddr)
            tp_waddr.append(waddr)
            tp_data.append(rng.getrandbits(model.width))
            if write:
                tp_recent[i] = (tp_recent[i] + [waddr])[-8:]

        dut.i_sp_ce.value = pack(sp_ce, 1)
        dut.i_sp_we.value = pack(sp_we, 1)
        dut.i_sp_addr.value = pack(sp_addr, ADDR_MAX)
        dut.i_sp_wdata.value = pack(sp_data, WIDTH_MAX)
        dut.i_tp_re.value = pack(tp_re, 1)
        dut.i_tp_we.value = pack(tp_we, 1)
        dut.i_tp_raddr.value = pack(tp_raddr, ADDR_MAX)
        dut.i_tp_waddr.value = pack(tp_waddr, ADDR_MAX)
        dut.i_tp_wdata.value = pack(tp_data, WIDTH_MAX)
        await ReadOnly()

        # Check the data of the previous cycle's reads, held since
        sp_out = lanes(dut.o_sp_rdata.value, WIDTH_MAX, len(SP_SHAPES))
        tp_out = lanes(dut.o_tp_rdata.value, WIDTH_MAX, len(TP_SHAPES))
        for name, models, outs in (("one-port", sp_models, sp_out), ("two-port", tp_models, tp_out)):
            for i, model in enumerate(models):
                if model.out is not None:
                    got = outs[i]
                    assert got is not None and got & ((1 << model.width) - 1) == model.out, (
                        f"{name} {model.depth}x{model.width}, cycle {cycle}: read {got}, "
                        f"expected {model.out:#x}")
                    checked += 1

        await RisingEdge(dut.i_clk)
        for i, model in enumerate(sp_models):
            if sp_ops[i] == "read":
                model.step(sp_addr[i], None, None)
            elif sp_ops[i] == "write":
                model.step(None, sp_addr[i], sp_data[i])
        for i, model in enumerate(tp_models):
            model.step(tp_raddr[i] if tp_re[i] else None,
                       tp_waddr[i] if tp_we[i] else None, tp_data[i])
        if cycle % 1000 == 999:
            dut._log.info("%d cycles, %d read words checked", cycle + 1, checked)

    dut._log.info("%d read words checked, %d two-port reads of the word written that cycle",
                  checked, same_cycle)
    assert checked > cycles * 5, "too few reads were checked"
    assert same_cycle > 100, "too few reads met a write at one address"
