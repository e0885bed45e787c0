"""Round-robin order and fairness against a Python model."""
import random

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import ReadOnly, RisingEdge

N = 6


def model_grant(requests, last):
    for step in range(1, N + 1):
        index = (last + step) % N
        if requests >> index & 1:
            return index
    return None


@cocotb.test()
async def rotation(dut):
    """Random requests and advances, checked against the model."""
    cocotb.start_soon(Clock(dut.i_clk, 2500, unit="ps").start())
    rng = random.Random(11)
    dut.i_rst_n.value = 0
    dut.i_req.value = 0
    dut.i_advance.value = 0
    for _ in range(3):
        await RisingEdge(dut.i_clk)
    dut.i_rst_n.value = 1
    last = N - 1
    wins = [0] * N
    for cycle in range(3000):
        requests = rng.randrange(1 << N) if cycle % 3 else (1 << N) - 1
        advance = rng.random() < 0.7
        dut.i_req.value = requests
        dut.i_advance.value = int(advance)
        await ReadOnly()
        expected = model_grant(requests, last)
        if expected is None:
            assert int(dut.o_valid.value) == 0
            assert int(dut.o_grant.value) == 0
        else:
            assert int(dut.o_grant.value) == 1 << expected, f"cycle {cycle}"
            assert int(dut.o_grant_idx.value) == expected
            if advance:
                last = expected
                if requests == (1 << N) - 1:
                    wins[expected] += 1
        await RisingEdge(dut.i_clk)
    dut._log.info("wins in all-request cycles: %s", wins)

    # Check exact rotation with every input requesting
    wins = [0] * N
    dut.i_req.value = (1 << N) - 1
    dut.i_advance.value = 1
    for _ in range(N * 50):
        await ReadOnly()
        wins[int(dut.o_grant_idx.value)] += 1
        await RisingEdge(dut.i_clk)
    dut._log.info("wins under full load: %s", wins)
    assert wins == [50] * N
