# Congestion-notice bench around the harness

import collections

import cocotb
from cocotb.triggers import RisingEdge, ReadOnly
from cocotbext.pcie.core import RootComplex, MemoryEndpoint
from cocotbext.pcie.core.tlp import Tlp, TlpType
from cocotbext.pcie.core.utils import PcieId

from model import congestion as C
from model.routing import ROLE_ISW
from tb import regs as R
from tb.stages import read, bit, CELL_VALID, CELL_FIRST

REG_PROF_WINDOW = 0x0040
REG_TOLERANCE = 0x0044
REG_CONG_THRESHOLD = 0x0050
REG_CONG_HYSTERESIS = 0x0054
REG_FLAG_THRESHOLD = 0x0058
REG_FLAG_HYSTERESIS = 0x005C
REG_NOTICE_INTERVAL = 0x0060
REG_NOTICE_GLOBAL_INTERVAL = 0x0064
REG_NOTICE_VENDOR_ID = 0x0068
VENDOR_ID = 0x1AB4
META_DST = 297
META_SRC = 301
META_VC = 296
SLACK = 16
NOTICE_WINDOW = 160

REGISTERS = {
    "threshold": REG_CONG_THRESHOLD,
    "hysteresis": REG_CONG_HYSTERESIS,
    "flag_threshold": REG_FLAG_THRESHOLD,
    "flag_hysteresis": REG_FLAG_HYSTERESIS,
    "interval": REG_NOTICE_INTERVAL,
    "global_interval": REG_NOTICE_GLOBAL_INTERVAL,
    "vendor": REG_NOTICE_VENDOR_ID,
}


class CongBench:
    """Watches queue depths and plane backlogs, takes every notice the switch sends and checks it."""

    def __init__(self, h):
        self.h = h
        self.log = h.log
        top = h.dut.u_switch
        self.planes = []
        while len(self.planes) < 8:
            try:
                self.planes.append(top.g_plane[len(self.planes)].u_plane)
            except (IndexError, AttributeError, KeyError):
                break
        self.model = C.CongestionModel(h.num_ports, len(self.planes))
        self.depth = []
        for e in range(h.num_ports):
            port = top.g_port[e]
            self.depth.append(([port.u_reseq.o_depth[v] for v in range(2)],
                               [port.u_tx.o_depth[v] for v in range(2)]))
        self.notices = []
        self.delivered = []
        self.requesters = {}
        self.targets = collections.defaultdict(set)
        self.plane_starts = []
        self.watch_planes = False
        self.running = False
        self.check_layout()

    # The register header's notice fields against the layout the model decodes
    def check_layout(self):
        for name in C.DWORD3:
            header = R.reg(f"NOTICE_{name}_MASK")
            self.h.check(header == C.field_mask(name), f"INS_NOTICE_{name}_MASK is {header:#010x}, the "
                                                       f"notice layout puts the field at {C.field_mask(name):#010x}")
        self.h.check(R.reg("NOTICE_FORMAT") == C.NOTICE_FORMAT, "INS_NOTICE_FORMAT differs from the notice format")

    # Peer-notice registers of one port
    async def peer_registers(self, port):
        count = await self.h.reg_read(R.reg("PEER_NOTICES", port))
        last = await self.h.reg_read(R.reg("PEER_LAST", port))
        return count, last

    # Receivers: the root complex model on the upstream port, endpoint models downstream
    def attach_models(self):
        h = self.h
        self.rc = RootComplex()
        self.rc.register_rx_tlp_handler(TlpType.MSG_ID, self._model_handler("root complex", h.model.upstream))
        self.endpoints = {}
        for port in h.model.downstream_ports():
            function = MemoryEndpoint()
            function.register_rx_tlp_handler(TlpType.MSG_ID, self._model_handler(f"endpoint {port}", port))
            self.endpoints[port] = function
        for controller in h.controllers:
            previous = controller.on_receive
            controller.on_receive = (lambda raw, cycle, p=controller.port, before=previous:
                                     self._received(p, raw, cycle, before))

    def _model_handler(self, name, port):
        async def handler(tlp):
            self.delivered.append((name, port, tlp.notice_destination))
        return handler

    def _received(self, port, raw, cycle, before):
        if before is not None:
            before(raw, cycle)
        if not C.is_notice(raw):
            return
        notice = C.decode(raw)
        self.notices.append((cycle, port, notice, raw))
        self.log.info("cycle %d: notice out of port %d to %04x for egress %d VC%d level %d, requester ID %04x, "
                      "vendor %04x, hold %d", cycle, port, notice.destination, notice.egress, notice.vc,
                      notice.level, notice.requester, notice.vendor, notice.hold)

        # Hand it to the model behind the port; the TLP class packs no messages, so set the type by hand
        tlp = Tlp()
        tlp.fmt_type = TlpType.MSG_ID
        tlp.requester_id = PcieId.from_int(notice.requester)
        tlp.tag = notice.tag
        tlp.notice_destination = notice.destination
        receiver = self.rc if port == self.h.model.upstream else self.endpoints.get(port)
        if receiver is not None:
            cocotb.start_soon(receiver.handle_tlp(tlp))

    # Settings
    async def program(self, **fields):
        for name, value in fields.items():
            await self.h.reg_write(REGISTERS[name], value)
        self.model.program(self.h.cycle, **fields)

    # Per-cycle observation of depths and, when asked, plane inputs and backlogs
    def watch(self, planes=False):
        if planes:
            self.plane_cells = [[plane.i_cell[i] for i in range(self.h.num_ports)] for plane in self.planes]
            self.plane_waiting = [[plane.o_waiting[e] for e in range(self.h.num_ports)] for plane in self.planes]
            self.watch_planes = True
        self.running = True
        cocotb.start_soon(self._run())

    async def _run(self):
        clk = self.h.dut.i_clk
        while self.running:
            await RisingEdge(clk)
            await ReadOnly()
            cycle = self.h.cycle
            for e, (reseq, tx) in enumerate(self.depth):
                for v in range(2):
                    self.model.observe_depth(cycle, e, v, read(reseq[v]) + read(tx[v]))
            if not self.watch_planes:
                continue
            for k in range(len(self.planes)):
                for e in range(self.h.num_ports):
                    self.model.observe_waiting(cycle, k, e, read(self.plane_waiting[k][e]))
                for i in range(self.h.num_ports):
                    value = read(self.plane_cells[k][i])
                    if bit(value, CELL_VALID) and bit(value, CELL_FIRST):
                        self.plane_starts.append((cycle, k, (value >> META_SRC) & 0xF,
                                                  (value >> META_DST) & 0xF, bit(value, META_VC)))

    def depth_of(self, egress, vc):
        reseq, tx = self.depth[egress]
        return read(reseq[vc]) + read(tx[vc])

    # Stimulus that the checks know about
    def write(self, src, dst, length=256, tc=0, rid=None, tag=0, offset=0):
        rid = self.h.port_id(src) if rid is None else rid
        self.requesters[rid] = src
        self.targets[rid].add((dst, self.h.model.vc_of(tc)))
        return self.h.write(src, dst, offset, length, tag=tag, tc=tc, rid=rid)

    def peer_notice(self, port, destination, egress=0, vc=0, hold=1000, local=False, vendor=VENDOR_ID,
                    requester=0x4200, level=0, notice_format=C.NOTICE_FORMAT, data=None):
        """Send a peer notice, and tell the model when it has gone in if the switch must terminate it."""
        h = self.h
        raw = C.encode(requester, destination, vendor, egress, vc, hold, local=local, level=level,
                       notice_format=notice_format, data=data)
        bridges = {h.model.bridge_id(p) for p in range(h.num_ports)}
        terminated = C.is_peer_notice(raw, self.model.settings.vendor, h.model.roles[port] == ROLE_ISW, bridges)
        dword3 = C.payload(egress, vc, level, hold, notice_format)

        def arrived(item, cycle):
            if terminated:
                self.model.peer_notice(cycle, port, hold, dword3)
        h.controllers[port].send(raw, on_sent=arrived)
        return terminated

    # Checks
    def check_notices(self, since=0):
        h = self.h
        faults = 0
        for cycle, port, notice, raw in self.notices:
            if cycle < since:
                continue
            requester_port = self.requesters.get(notice.destination)
            if (notice.egress, notice.vc) not in self.targets[notice.destination]:
                requester_port = None
            bridge = h.model.bridge_id(port)
            problems = self.model.check(notice, port, cycle, bridge, requester_port, window=NOTICE_WINDOW,
                                        own_bridge=h.model.is_bridge_id(notice.destination))
            for text in problems:
                faults += 1
                h.fail(f"cycle {cycle} port {port}: notice {raw.hex()}: {text}")
        return faults

    def check_delivery(self):
        got = collections.Counter((port, dest) for _, port, dest in self.delivered)
        sent = collections.Counter((port, n.destination) for _, port, n, _ in self.notices)
        self.h.check(got == sent, f"the models received {sum(got.values())} notices, the ports sent "
                                  f"{sum(sent.values())}")
        by_model = collections.Counter(name for name, _, _ in self.delivered)
        self.log.info("notices received by the models: %s", dict(by_model))

    def notices_to(self, destination, since=0, until=None):
        return [(cycle, port, n) for cycle, port, n, _ in self.notices
                if n.destination == destination and cycle >= since and (until is None or cycle <= until)]

    def finish(self):
        self.running = False
        self.check_notices()
        self.check_delivery()
