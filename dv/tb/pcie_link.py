# Link between a cocotbext-pcie port and a port controller

import logging

from cocotbext.pcie.core.port import SimPort
from cocotbext.pcie.core.tlp import Tlp

from model import tlp as T


class ControllerPort(SimPort):
    """The far end of a cocotbext-pcie link, handing TLPs to and from one port controller."""

    def __init__(self, controller, *args, **kwargs):
        super().__init__(*args, **kwargs)
        self.controller = controller
        self.rx_handler = self._from_model
        self.log.setLevel(logging.WARNING)
        self.unconverted = 0
        controller.on_receive = self._from_switch

    async def _from_model(self, tlp):
        raw = bytes(tlp.pack())
        self.controller.send(raw)
        tlp.release_fc()

    def _from_switch(self, raw, cycle):
        # Messages have no encoding in the TLP class, so only the monitors see them
        h = T.parse(raw)
        if h.kind == "msg":
            self.unconverted += 1
            return
        import cocotb
        cocotb.start_soon(self.send(Tlp.unpack(bytearray(raw))))


def attach(controller, far_port):
    """Connect a cocotbext-pcie port (root port or endpoint upstream port) to a controller."""
    near = ControllerPort(controller)
    far_port.connect(near)
    return near
