"""Random push and pop against a Python queue."""
import random
from collections import deque

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import ReadOnly, RisingEdge

DEPTH = 5


async def reset(dut):
    dut.i_rst_n.value = 0
    dut.i_push.value = 0
    dut.i_pop.value = 0
    dut.i_data.value = 0
    for _ in range(3):
        await RisingEdge(dut.i_clk)
    dut.i_rst_n.value = 1


@cocotb.test()
async def random_traffic(dut):
    """Pushes and pops at random, with resets in mid-traffic."""
    cocotb.start_soon(Clock(dut.i_clk, 2500, unit="ps").start())
    rng = random.Random(7)
    await reset(dut)
    model = deque()
    for cycle in range(4000):
        if cycle % 1000 == 999:
            dut._log.info("reset in mid-traffic at cycle %d", cycle)
            await reset(dut)
            model.clear()
        push = rng.random() < 0.5 and len(model) < DEPTH
        pop = rng.random() < 0.5 and len(model) > 0
        data = rng.randrange(256)
        dut.i_push.value = int(push)
        dut.i_pop.value = int(pop)
        dut.i_data.value = data
        await ReadOnly()
        assert int(dut.o_count.value) == len(model)
        assert int(dut.o_empty.value) == (len(model) == 0)
        assert int(dut.o_full.value) == (len(model) == DEPTH)
        if pop:
            assert int(dut.o_data.value) == model[0]
            model.popleft()
        if push:
            model.append(data)
        await RisingEdge(dut.i_clk)
    dut.i_push.value = 0
    dut.i_pop.value = 0
    dut._log.info("4000 cycles checked")
