# Link between a cocotbext-pcie port and a port controller

import logging

import cocotb

from cocotbext.pcie.core.port import SimPort
from cocotbext.pcie.core.tlp import Tlp, CplStatus

from model import tlp as T


class ControllerPort(SimPort):
    """The far end of a cocotbext-pcie link, handing TLPs to and from one port controller."""

    def __init__(self, controller, *args, **kwargs):
        super().__init__(*args, **kwargs)
        self.controller = controller
        self.rx_handler = self._from_model
        self.log.setLevel(logging.WARNING)
        self.unconverted = 0
        self.device_functions = None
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

        # The device model drops requests for functions it lacks, so answer them with UR here
        if h.kind == "cfg0" and self.device_functions is not None \
                and (h.target_id & 0xFF) not in self.device_functions:
            self.controller.send(T.completion(h.rid, h.target_id, h.tag, status=CplStatus.UR))
            return

        cocotb.start_soon(self.send(Tlp.unpack(bytearray(raw))))


def attach(controller, far_port, functions=None):
    """Connect a cocotbext-pcie port (root port or endpoint upstream port) to a controller.

    For an endpoint, functions lists its device and function numbers (device << 3 | function).
    """
    near = ControllerPort(controller)
    near.device_functions = functions
    far_port.connect(near)
    return near
