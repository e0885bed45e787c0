# Enumeration by the root complex model

import cocotb
from cocotb.triggers import with_timeout
from cocotbext.pcie.core import RootComplex, Device, MemoryEndpoint

from tb.harness import Harness
from tb.pcie_link import attach

ENDPOINT_PORTS = (1, 6, 11, 15)


@cocotb.test()
async def test_enumeration(dut):
    """The root complex model enumerates the switch and reaches endpoint models behind it."""
    h = Harness(dut)
    await h.start()

    # Attach the root complex and endpoints
    rc = RootComplex()
    attach(h.controllers[0], rc.make_port())
    endpoints = {}
    for port in ENDPOINT_PORTS:
        function = MemoryEndpoint()
        function.vendor_id = 0x1234
        function.device_id = 0x1000 + port
        function.add_mem_region(1024 * 1024)
        device = Device(function)
        attach(h.controllers[port], device.upstream_port, functions=[0])
        endpoints[port] = function
    h.watchdog_limit = 20000

    # Enumerate through the upstream port
    h.log.info("enumerating through port 0")
    await with_timeout(rc.enumerate(), 2, "ms")
    h.log.info("enumeration done at cycle %d", h.cycle)

    # Check what the root complex found
    found = 0
    for port, function in endpoints.items():
        device = rc.find_device(function.pcie_id)
        h.check(device is not None, f"endpoint on port {port} not found")
        if device is None:
            continue
        found += 1
        h.check(device.vendor_id == 0x1234 and device.device_id == 0x1000 + port,
                f"port {port}: wrong IDs {device.vendor_id:#x}:{device.device_id:#x}")
    h.log.info("%d of %d endpoints found", found, len(endpoints))

    # Write and read every endpoint's BAR
    for port, function in endpoints.items():
        device = rc.find_device(function.pcie_id)
        if device is None:
            continue
        await device.enable_device()
        await device.set_master()
        bar = device.bar_window[0]
        data = bytes((port * 7 + i) & 0xFF for i in range(64))
        await bar.write(0x100, data)
        await h.cycles(64)
        readback = await with_timeout(bar.read(0x100, len(data)), 100, "us")
        h.check(readback == data, f"port {port}: BAR read returned other data")
        h.log.info("port %d: BAR at %#x written and read back", port, bar.get_absolute_address(0))
    await h.wait_idle()
    h.finish()
