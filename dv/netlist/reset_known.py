"""Netlist reset check: every control output is known once reset ends."""
import fnmatch
import os

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import ClockCycles, FallingEdge

CLOCK_PS = 2500
RESET_CYCLES = int(os.environ.get("NETLIST_RESET_CYCLES", "8"))
CHECK_CYCLES = int(os.environ.get("NETLIST_CHECK_CYCLES", "4"))
UNKNOWN = set("xXzZuUwW-")


def find(top, path):
    """Return the instance under top that a dotted path names."""
    handle = top
    for name in path.split("."):
        handle = getattr(handle, name)
    return handle


def base_name(handle):
    """Return a port's name without escaping or bit index."""
    return handle._name.lstrip("\\").split("[")[0].strip()


def unknown_bits(handle):
    text = str(handle.value)
    return sum(1 for bit in text if bit in UNKNOWN), len(text)


@cocotb.test()
async def known_after_reset(dut):
    """Hold every input low and reset asserted, release reset, then read every output."""
    netlist = find(dut, os.environ.get("NETLIST_DUT", "u_dut"))
    control = os.environ.get("NETLIST_CONTROL", "o_*").split()

    # Drive the testbench inputs low and assert every reset
    inputs = [h for h in dut if h._name.startswith("i_") and h._name != "i_clk"]
    resets = [h for h in inputs if fnmatch.fnmatch(h._name, "i_*rst_n")]
    for handle in inputs:
        handle.value = 0
    cocotb.start_soon(Clock(dut.i_clk, CLOCK_PS, unit="ps").start())
    await ClockCycles(dut.i_clk, RESET_CYCLES)
    await FallingEdge(dut.i_clk)
    for handle in resets:
        handle.value = 1
    dut._log.info("netlist: reset released after %d cycles", RESET_CYCLES)

    # Read the netlist's outputs in the cycles after reset
    outputs = sorted((h for h in netlist if base_name(h).startswith("o_")), key=lambda h: h._name)
    assert outputs, f"no outputs found under {netlist._path}"
    failures = []
    for cycle in range(CHECK_CYCLES):
        await FallingEdge(dut.i_clk)
        for handle in outputs:
            unknown, width = unknown_bits(handle)
            if not unknown:
                continue
            is_control = any(fnmatch.fnmatch(base_name(handle), pattern) for pattern in control)
            kind = "control" if is_control else "data"
            dut._log.info("netlist: cycle %d after reset, %s output %s has %d of %d bits unknown",
                          cycle, kind, handle._name, unknown, width)
            if is_control:
                failures.append((cycle, handle._name))
    dut._log.info("netlist: %d outputs read over %d cycles, %d unknown control readings",
                  len(outputs), CHECK_CYCLES, len(failures))
    assert not failures, f"control outputs unknown after reset: {failures[:8]}"
